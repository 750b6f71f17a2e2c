// host side of the link: the home, the peer and the link checkers, stepped once a clock edge
class sea_host_env;

  virtual sea_link_tb_if    vif;
  sea_home_model            home;
  sea_peer_agent            peer;
  sea_coherence_checker     coherence;
  sea_snoop_latency_checker snoop_latency;
  sea_link_protocol_monitor protocol;

  // clock edges since run() started; also kept in sea_tb_report::cycle
  longint unsigned          cycle;
  bit                       reset_seen;

  function new(virtual sea_link_tb_if vif, longint unsigned seed, int unsigned banks,
               int unsigned mshrs, sea_mem_observer observer = null);
    this.vif = vif;
    home = new(vif, seed, observer);
    peer = new(home, seed, observer);
    coherence = new(home, peer);
    snoop_latency = new();
    protocol = new(banks, mshrs);
  endfunction

  // the faulty home mode, for tests of the device's link protocol errors
  function sea_home_faults attach_faults();
    if (home.faults == null) begin
      home.faults = new(home, protocol);
    end
    return home.faults;
  endfunction

  function link_cycle_t sample ();
    link_cycle_t value;
    value.cycle = cycle;
    value.reset = !vif.rst_n;
    value.d2h_req_valid = vif.d2h_req_valid;
    value.d2h_req.op = d2h_req_op_e'(vif.d2h_req_opcode);
    value.d2h_req.tag = vif.d2h_req_tag;
    value.d2h_req.line = vif.d2h_req_line;
    value.d2h_snprsp_valid = vif.d2h_snprsp_valid;
    value.d2h_snprsp.op = d2h_snprsp_op_e'(vif.d2h_snprsp_opcode);
    value.d2h_snprsp.id = vif.d2h_snprsp_id;
    value.d2h_data_valid = vif.d2h_data_valid;
    value.d2h_data.kind = d2h_data_kind_e'(vif.d2h_data_kind);
    value.d2h_data.tag = vif.d2h_data_tag;
    value.d2h_data.beat = vif.d2h_data_beat;
    value.d2h_data.poison = vif.d2h_data_poison;
    value.d2h_data.data = vif.d2h_data_data;
    value.d2h_rsp_valid = vif.d2h_rsp_valid;
    value.d2h_rsp.op = d2h_rsp_op_e'(vif.d2h_rsp_opcode);
    value.d2h_rsp.tag = vif.d2h_rsp_tag;
    value.h2d_rsp_valid = vif.h2d_rsp_valid;
    value.h2d_rsp.op = h2d_rsp_op_e'(vif.h2d_rsp_opcode);
    value.h2d_rsp.with_data = vif.h2d_rsp_with_data;
    value.h2d_rsp.tag = vif.h2d_rsp_tag;
    value.h2d_snp_valid = vif.h2d_snp_valid;
    value.h2d_snp.op = h2d_snp_op_e'(vif.h2d_snp_opcode);
    value.h2d_snp.id = vif.h2d_snp_id;
    value.h2d_snp.grant_pending = vif.h2d_snp_grant_pending;
    value.h2d_snp.grant_tag = vif.h2d_snp_grant_tag;
    value.h2d_snp.line = vif.h2d_snp_line;
    value.h2d_data_valid = vif.h2d_data_valid;
    value.h2d_data.kind = h2d_data_kind_e'(vif.h2d_data_kind);
    value.h2d_data.tag = vif.h2d_data_tag;
    value.h2d_data.beat = vif.h2d_data_beat;
    value.h2d_data.poison = vif.h2d_data_poison;
    value.h2d_data.mask = vif.h2d_data_mask;
    value.h2d_data.data = vif.h2d_data_data;
    value.h2d_req_valid = vif.h2d_req_valid;
    value.h2d_req.op = h2d_req_op_e'(vif.h2d_req_opcode);
    value.h2d_req.tag = vif.h2d_req_tag;
    value.h2d_req.line = vif.h2d_req_line;
    value.d2h_credit = {
      vif.d2h_rsp_credit, vif.d2h_data_credit, vif.d2h_snprsp_credit, vif.d2h_req_credit
    };
    value.h2d_credit = {
      vif.h2d_req_credit, vif.h2d_data_credit, vif.h2d_snp_credit, vif.h2d_rsp_credit
    };
    return value;
  endfunction

  // one clock edge: check what was on the link, let the home and the peer act, drive
  function void step();
    link_cycle_t value;
    cycle++;
    sea_tb_report::cycle = cycle;
    home.cycle = cycle;
    value = sample ();

    // outputs of the design are meaningless before its first reset
    if (value.reset) begin
      reset_seen = 1'b1;
    end
    if (!reset_seen) begin
      home.transmit();
      return;
    end
    protocol.observe(value);
    if (home.faults != null) begin
      value = home.faults.hide_strays(value);
    end
    coherence.observe(value);
    snoop_latency.observe(value);
    home.receive(value);
    peer.step();
    coherence.check();
    if (home.device != null) begin
      home.device.cycle = cycle;
      home.device.step();
    end
    home.transmit();
  endfunction

  // the home's device memory side, for the D build
  function sea_home_device attach_device(line_t window_base, line_t window_limit,
                                         longint unsigned table_offset);
    sea_home_device device;
    device = new(home, window_base, window_limit, table_offset);
    device.coherence = coherence;
    protocol.device_memory = 1'b1;
    return device;
  endfunction

  task run();
    home.drive_idle();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  // stop new host operations and wait until the link is quiet
  task drain(int unsigned limit = 20000);
    peer.enabled = 1'b0;
    repeat (limit) begin
      @(posedge vif.clk);
      if (peer.outstanding() == 0 && home.idle()) begin
        break;
      end
    end
  endtask

  function void final_report();
    home.drain_check();
    protocol.final_report();
    if (home.device != null) begin
      home.device.final_report();
    end
    coherence.final_report();
    snoop_latency.final_report();
    sea_tb_report::info(home.name, home.statistics());
    sea_tb_report::info(peer.name, peer.statistics());
  endfunction

endclass
