package sea_host_selftest_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;
  import sea_devmem_tb_pkg::*;

  `include "sea_selftest_memory.svh"
  `include "sea_device_dmem.svh"
  `include "sea_device_standin.svh"

endpackage
