package sea_devmem_tb_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;

  `include "sea_devmem_model.svh"
  `include "sea_devmem_driver.svh"
  `include "sea_devmem_bias_observer.svh"

  // the testbench top's device memory interface, and in the d build the slave that answers
  // on it from time zero
  class sea_devmem_vifs;
    static virtual sea_devmem_tb_if devmem;
    static sea_devmem_model model;
  endclass

endpackage
