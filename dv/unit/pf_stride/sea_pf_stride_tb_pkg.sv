package sea_pf_stride_tb_pkg;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  `include "sea_pf_stride_model.svh"
  `include "sea_pf_stride_env.svh"
endpackage
