package sea_pf_walker_tb_pkg;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  `include "sea_pf_walker_model.svh"
  `include "sea_pf_walker_env.svh"
endpackage
