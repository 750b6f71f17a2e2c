package sea_tests_pkg;
  import sea_pkg::*;
  import sea_tb_report_pkg::*;
  import sea_host_tb_pkg::*;
  import sea_tb_pkg::*;
  import sea_devmem_tb_pkg::*;

  `include "sea_test_base.svh"
  `include "sea_test_smoke.svh"
  `include "sea_test_random.svh"
  `include "sea_test_snoop.svh"
  `include "sea_test_order.svh"
  `include "sea_test_error.svh"
  `include "sea_test_perf.svh"
  `include "sea_test_rework.svh"
  `include "sea_test_planned.svh"
  `include "sea_test_fairness.svh"
  `include "sea_maint_outcome.svh"
  `include "sea_test_maint.svh"
  `include "sea_test_ecc.svh"
  `include "sea_test_h2.svh"
  `include "sea_test_errburst.svh"
  `include "sea_test_dbuild.svh"
  `include "sea_test_prefetch.svh"
  `include "sea_test_mutant_kills.svh"
  `include "sea_test_dmaint.svh"
  `include "sea_test_holes.svh"
  `include "sea_test_cover.svh"
  `include "sea_test_stray.svh"
  `include "sea_test_cover_points.svh"
  `include "sea_test_perf_stores.svh"
  `include "sea_test_dreset.svh"
  `include "sea_test_dclosure.svh"
  `include "sea_test_list.svh"

endpackage
