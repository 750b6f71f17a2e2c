package sea_pf_walker_ref_pkg;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  `include "sea_pf_walker_ref.svh"
  `include "sea_pf_walker_check.svh"
endpackage
