// a home much faster than T_stage keeps link data flowing into one bank while device-bias lines
// of that bank fill from device memory and the second agent reads and writes host-bias pages;
// every line at the read data stage against T_stage, every HostRd and HostWr against its
// service bound
class sea_test_dir_stage extends sea_test_rnd_bias;

  localparam int unsigned HOME_LATENCY = 2;

  function new(sea_tb_env env);
    super.new(env);
    budget = 600000;
    stream_lines = 3000;
    initial_bias = 8'b0101_0101;
  endfunction

  virtual function void configure();
    env.host.home.fixed_latency = 1'b1;
    env.host.home.latency = HOME_LATENCY;
    env.host.home.grant_e_percent = 100;
    env.host.peer.issue_percent = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].rready_pct = 100;
      env.masters[p].id_count   = 16;
      env.masters[p].max_reads  = 24;
    end
  endfunction

  virtual task body();
    open_device_window();
    void'(sea_tb_report::check(
        HOME_LATENCY * 2 < spec_stage_bound(),
        "dir_stage",
        $sformatf(
            "home latency %0d is not well below T_stage %0d", HOME_LATENCY, spec_stage_bound())
    ));
    stream_bank = sea_tb_cfg::banks - 1;
    bounded_phase();
    finish();
    void'(sea_tb_report::check(
        phase_fills == 128 / sea_tb_cfg::banks && phase_host_reads > 10,
        "dir_stage",
        $sformatf(
            "thin run: %0d device fills, %0d HostRd", phase_fills, phase_host_reads)
    ));
  endtask
endclass
