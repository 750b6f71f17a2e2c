package sea_devmem_tb_pkg;
  import sea_pkg::*;
  import sea_devmem_pkg::*;

  `include "sea_devmem_agents.svh"
  `include "sea_devmem_env.svh"
endpackage
