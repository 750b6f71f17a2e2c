package sea_tb_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;

  typedef class sea_tb_env;

  `include "sea_axi_item.svh"
  `include "sea_ref_model.svh"
  `include "sea_axi_master.svh"
  `include "sea_apb_driver.svh"
  `include "sea_link_watch.svh"
  `include "sea_tb_env.svh"
  `include "sea_traffic.svh"

endpackage
