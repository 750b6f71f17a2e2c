// handles to the top-level interfaces, set by the testbench top
class sea_tb_vifs;
  static virtual sea_axi_tb_if  axi  [MAX_PORTS];
  static virtual sea_apb_tb_if  apb;
  static virtual sea_link_tb_if link;
  static virtual sea_ctrl_tb_if ctrl;
endclass

// build parameters of the design under test
class sea_tb_cfg;
  static int unsigned capacity;
  static int unsigned ways;
  static int unsigned banks;
  static int unsigned ports;
  static int unsigned mshrs;
  static int unsigned stride_engines;
  static int unsigned walkers;
  static bit device_mem;

  static function int unsigned sets();
    return capacity / LINE_BYTES / ways / banks;
  endfunction
endclass

// line counts seen on the link, for the measured targets
class sea_link_counts;
  longint unsigned cycles;
  longint unsigned h2d_data_beats;
  longint unsigned d2h_data_beats;
  longint unsigned d2h_requests;
  longint unsigned snoops;
endclass

// initial image from the home's memory
class sea_home_source extends sea_mem_source;
  sea_home_model home;

  function new(sea_home_model home);
    this.home = home;
  endfunction

  virtual function logic [LINE_W-1:0] initial_line(logic [LINE_ADDR_W-1:0] line);
    return home.read_memory(line);
  endfunction
endclass

class sea_tb_env;
  int unsigned ports;
  sea_axi_master masters[$];
  sea_apb_driver apb;
  sea_ref_model model;
  sea_host_env host;
  sea_home_source source;
  longint unsigned seed;
  sea_link_counts counts;
  sea_link_watch watch;
  virtual sea_ctrl_tb_if ctrl;
  virtual sea_link_tb_if link;

  // host window: pages 0x100 up to 4 GiB
  logic [PAGE_W-1:0] window_base = PAGE_W'(36'h100);
  logic [PAGE_W-1:0] window_limit = PAGE_W'(36'h10_0000);
  logic [AXI_ADDR_W-1:0] pool_base = 48'h0000_1000_0000;
  int unsigned link_up_timeout = 20000;
  bit started;

  function new(longint unsigned seed);
    this.seed = seed;
    ports = sea_tb_cfg::ports;
    ctrl = sea_tb_vifs::ctrl;
    link = sea_tb_vifs::link;
    apb = new(sea_tb_vifs::apb);
    model = new();
    counts = new();
    watch = new(link);
    for (int unsigned p = 0; p < ports; p++) begin
      sea_axi_master master;
      master = new(sea_tb_vifs::axi[p], p);
      master.model = model;
      masters.push_back(master);
    end
    model.window_base = window_base;
    model.window_limit = window_limit;
    host = new(link, seed, sea_tb_cfg::banks, sea_tb_cfg::mshrs, model);
    source = new(host.home);
    model.source = source;
  endfunction

  // line addresses: contiguous lines for bursts, one conflicting set for evictions
  function logic [LINE_ADDR_W-1:0] contiguous_line(int unsigned index);
    return pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(index);
  endfunction

  function logic [LINE_ADDR_W-1:0] conflict_line(int unsigned index, int unsigned bank = 0,
                                                 int unsigned set = 0);
    return pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(64'(index + 1) * sea_tb_cfg::sets() *
                                                             sea_tb_cfg::banks +
                                                             set * sea_tb_cfg::banks + bank);
  endfunction

  function int unsigned bank_of(logic [LINE_ADDR_W-1:0] line);
    return int'(line % sea_tb_cfg::banks);
  endfunction

  task hold_reset(int unsigned cycles);
    ctrl.rst_n <= 1'b0;
    foreach (masters[p]) begin
      masters[p].in_reset = 1'b1;
      masters[p].abort_all();
    end
    apb.drive_idle();
    repeat (cycles) @(posedge ctrl.clk);
    ctrl.rst_n <= 1'b1;

    // two resynchronization cycles; a caller's next access lands in the first cycle after them
    @(posedge ctrl.clk);
    foreach (masters[p]) begin
      masters[p].in_reset = 1'b0;
    end
  endtask

  task start();
    if (!started) begin
      started = 1'b1;
      foreach (masters[p]) begin
        automatic int unsigned port = p;
        fork
          masters[port].run();
        join_none
      end
      fork
        count_link();
        watch.run();
        host.run();
      join_none
    end
  endtask

  // reset, link up, host window
  task bring_up();
    start();
    hold_reset(16);
    apb.init(window_base, window_limit, link_up_timeout);
  endtask

  task count_link();
    forever begin
      @(negedge ctrl.clk);
      counts.cycles++;
      if (link.h2d_data_valid === 1'b1) begin
        counts.h2d_data_beats++;
      end
      if (link.d2h_data_valid === 1'b1) begin
        counts.d2h_data_beats++;
      end
      if (link.d2h_req_valid === 1'b1) begin
        counts.d2h_requests++;
      end
      if (link.h2d_snp_valid === 1'b1) begin
        counts.snoops++;
      end
    end
  endtask

  task wait_ports_idle(int unsigned timeout_cycles = 100000);
    longint start_cycle;
    start_cycle = longint'(sea_tb_report::cycle);
    foreach (masters[p]) begin
      while (masters[p].outstanding() != 0) begin
        @(posedge ctrl.clk);
        if (longint'(sea_tb_report::cycle) - start_cycle > longint'(timeout_cycles)) begin
          sea_tb_report::error("env", $sformatf(
                               "port %0d still has %0d transactions after %0d cycles: %s",
                               p,
                               masters[p].outstanding(),
                               timeout_cycles,
                               masters[p].describe_outstanding()
                               ));
          return;
        end
      end
    end
  endtask

  // stop the peer and wait until the link is quiet
  task quiesce(int unsigned timeout_cycles = 20000);
    wait_ports_idle();
    host.drain(timeout_cycles);
    if (host.peer.outstanding() != 0 || !host.home.idle()) begin
      sea_tb_report::error("env", $sformatf(
                           "host side not idle %0d cycles after the last access", timeout_cycles));
    end
  endtask

  // every touched line read back through every port, then by the peer and in home memory
  task final_readback(logic [LINE_ADDR_W-1:0] lines[$]);
    host.home.snoop_race_percent = 0;
    quiesce();
    model.final_phase = 1'b1;
    foreach (masters[p]) begin
      foreach (lines[i]) begin
        sea_axi_item item;
        item = load_item({lines[i], 6'd0}, 2);
        masters[p].post(item);
      end
    end
    wait_ports_idle();
    foreach (lines[i]) begin
      host.peer.start(lines[i], PEER_LOAD);
    end
    quiesce();
    foreach (lines[i]) begin
      if (host.home.device_state(
              lines[i]
          ) != MESI_M && host.peer.state_of(
              lines[i]
          ) != MESI_M && !host.home.read_poison(
              lines[i]
          )) begin
        model.check_image(lines[i], host.home.read_memory(lines[i]), "home memory");
      end
    end
  endtask

  function void report();
    model.report();
    host.final_report();
    sea_tb_report::info("env", $sformatf(
                        "link: %0d cycles, %0d h2d data beats, %0d d2h data beats, %0d requests, %0d snoops",
                        counts.cycles,
                        counts.h2d_data_beats,
                        counts.d2h_data_beats,
                        counts.d2h_requests,
                        counts.snoops
                        ));
  endfunction

  // helpers for directed tests
  function sea_axi_item load_item(logic [AXI_ADDR_W-1:0] addr, int unsigned beats = 1);
    sea_axi_item item;
    item = new();
    item.kind = AXI_READ;
    item.addr = addr;
    item.len = 8'(beats - 1);
    return item;
  endfunction

  function sea_axi_item store_item(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data,
                                   logic [AXI_STRB_W-1:0] strb = '1);
    sea_axi_item item;
    item = new();
    item.kind = AXI_WRITE;
    item.addr = addr;
    item.len = 8'd0;
    item.wdata.push_back(data);
    item.wstrb.push_back(strb & item.beat_lanes(0));
    return item;
  endfunction

  function sea_axi_item atomic_item(write_op_e opcode, logic [AXI_ADDR_W-1:0] addr, bit wide,
                                    logic [63:0] operand, logic [63:0] compare = '0);
    sea_axi_item item;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    int unsigned lane;
    item = new();
    item.kind = AXI_ATOMIC;
    item.opcode = opcode;
    item.addr = addr;
    item.size = wide ? 3'd3 : 3'd2;
    item.len = 8'd0;
    lane = int'(addr % BEAT_BYTES);
    data = '0;
    strb = '0;
    for (int unsigned i = 0; i < item.operand_bytes(); i++) begin
      data[(lane+i)*8+:8] = operand[i*8+:8];
      data[((lane^16)+i)*8+:8] = compare[i*8+:8];
      strb[lane+i] = 1'b1;
      if (opcode == WOP_CMP_SWAP) begin
        strb[(lane^16)+i] = 1'b1;
      end
    end
    item.wdata.push_back(data);
    item.wstrb.push_back(strb);
    return item;
  endfunction

  task run_item(int unsigned port, sea_axi_item item);
    masters[port].post(item);
    item.wait_done();
  endtask

  // old value of a completed atomic
  function logic [63:0] atomic_old(sea_axi_item item);
    logic [63:0] value;
    int unsigned lane;
    lane  = int'(item.addr % BEAT_BYTES);
    value = '0;
    for (int unsigned i = 0; i < item.operand_bytes(); i++) begin
      value[i*8+:8] = item.rdata[0][(lane+i)*8+:8];
    end
    return value;
  endfunction

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge ctrl.clk);
  endtask
endclass
