package sea_pf_stride_ref_pkg;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  `include "sea_pf_stride_ref.svh"
  `include "sea_pf_stride_check.svh"
endpackage
