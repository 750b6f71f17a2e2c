package sea_devmem_tb_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;

  // handle to the testbench top's device memory interface
  class sea_devmem_vifs;
    static virtual sea_devmem_tb_if devmem;
  endclass

  `include "sea_devmem_model.svh"
  `include "sea_devmem_driver.svh"
  `include "sea_devmem_bias_observer.svh"

endpackage
