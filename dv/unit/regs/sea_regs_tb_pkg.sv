package sea_regs_tb_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;

  typedef class sea_regs_env;

  `include "sea_apb_driver.svh"
  `include "sea_maint_bank.svh"
  `include "sea_maint_unit_model.svh"
  `include "sea_regs_map.svh"
  `include "sea_maint_tests.svh"
  `include "sea_regs_tests.svh"
  `include "sea_regs_env.svh"
endpackage
