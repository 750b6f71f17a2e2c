package sea_host_tb_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;

  typedef class sea_peer_agent;
  typedef class sea_home_device;
  typedef class sea_coherence_checker;
  typedef class sea_home_faults;
  typedef class sea_link_protocol_monitor;

  `include "sea_host_types.svh"
  `include "sea_host_random.svh"
  `include "sea_mem_observer.svh"
  `include "sea_home_model.svh"
  `include "sea_home_device.svh"
  `include "sea_peer_agent.svh"
  `include "sea_coherence_checker.svh"
  `include "sea_snoop_latency_checker.svh"
  `include "sea_link_protocol_monitor.svh"
  `include "sea_home_faults.svh"
  `include "sea_host_env.svh"

endpackage
