// cycles of the master's reads of each line and of its bias table writes
class sea_dclosure_devmem_log extends sea_devmem_observer;
  sea_home_device device;
  longint unsigned read_issued[devmem_line_t];
  longint unsigned read_done[devmem_line_t];
  longint unsigned table_writes[$];
  int unsigned table_read_errors;
  int unsigned table_reads;

  function new(sea_home_device device);
    this.device = device;
  endfunction

  // cycles on the testbench's count, which the link watch uses too
  virtual function void devmem_event(devmem_event_t item);
    bit table_access;
    longint unsigned cycle;
    cycle = sea_tb_report::cycle;
    table_access = device.table_line(longint'(item.line) << 6);
    case (item.kind)
      DEVMEM_READ_ISSUED: begin
        if (table_access) begin
          table_reads++;
        end else begin
          read_issued[item.line] = cycle;
        end
      end
      DEVMEM_READ_DONE: begin
        if (table_access && item.response != RESP_OKAY) begin
          table_read_errors++;
        end else if (!table_access) begin
          read_done[item.line] = cycle;
        end
      end
      DEVMEM_WRITE_ISSUED: begin
        if (table_access) begin
          table_writes.push_back(cycle);
        end
      end
      default: begin
      end
    endcase
  endfunction
endclass

// steps shared by the flip, failed page and fill snoop tests below
virtual class sea_test_dclosure_base extends sea_test_dbuild_base;
  string test_name;
  sea_dclosure_devmem_log memory_log;

  function new(sea_tb_env env, string test_name);
    super.new(env);
    this.test_name = test_name;
    memory_log = new(device);
    devmem.observers.push_back(memory_log);
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.peer.evict_percent = 0;
    env.host.home.snoop_race_percent = 0;
  endfunction

  function devmem_line_t memory_line(logic [LINE_ADDR_W-1:0] line);
    return devmem_line_t'(device.offset_of(line) >> 6);
  endfunction

  function devmem_line_t table_memory_line();
    return devmem_line_t'(TABLE_OFFSET >> 6);
  endfunction

  function longint now();
    return longint'(sea_tb_report::cycle);
  endfunction

  // an AXI access that must end within a number of cycles
  task wait_item(sea_axi_item item, int unsigned timeout_cycles, string what);
    repeat (timeout_cycles) begin
      if (item.done) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error(test_name, $sformatf(
                         "%s not complete after %0d cycles", what, timeout_cycles));
  endtask

  task peer_wait(int unsigned timeout_cycles, string what);
    repeat (timeout_cycles) begin
      if (env.host.peer.outstanding() == 0) begin
        return;
      end
      env.wait_cycles(1);
    end
    sea_tb_report::error(test_name, $sformatf(
                         "%s: the second agent still waits after %0d cycles", what, timeout_cycles));
  endtask

  // the first device request of a kind for a line on d2h REQ at or after a cycle
  task wait_request(d2h_req_op_e op, logic [LINE_ADDR_W-1:0] line, longint since,
                    int unsigned timeout_cycles, output int index);
    index = -1;
    repeat (timeout_cycles) begin
      foreach (env.watch.requests[i]) begin
        if (env.watch.requests[i].op == op && env.watch.requests[i].line == line &&
            env.watch.requests[i].cycle >= since) begin
          index = i;
          return;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // the home's host request for a line, once it is on h2d REQ
  task wait_host_request(logic [LINE_ADDR_W-1:0] line, int unsigned timeout_cycles,
                         output longint issued);
    issued = -1;
    repeat (timeout_cycles) begin
      foreach (device.requests[tag]) begin
        if (device.requests[tag].sent && device.requests[tag].line == line) begin
          issued = longint'(device.requests[tag].issued);
          return;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // FLIP_STATUS once DONE is set, which is then cleared; ended is the cycle the read that saw
  // DONE started, at most one register read after the flip ended
  task flip_end(int unsigned timeout_cycles, output logic [31:0] status, output longint ended);
    longint poll;
    longint start;
    bit slverr;
    ended = -1;
    status = '0;
    start = now();
    while (now() - start <= longint'(timeout_cycles)) begin
      poll = now();
      env.apb.read(REG_FLIP_STATUS, status, slverr);
      if (status[1]) begin
        ended = poll;
        env.apb.write(REG_FLIP_STATUS, 32'h6, slverr);
        return;
      end
    end
  endtask

  function int unsigned link_requests_of(logic [LINE_ADDR_W-1:0] line, longint since);
    int unsigned count;
    foreach (env.watch.requests[i]) begin
      if (env.watch.requests[i].line == line && env.watch.requests[i].cycle >= since) begin
        count++;
      end
    end
    return count;
  endfunction
endclass

// A software flip to device bias of a failed page while a miss of that page waits at the home.
// The page's table read fails on the miss, so the miss goes to the home as RdShared, and the home
// holds its HostRd 60 cycles while software flips the page to device bias. The flip must end
// within T_flip plus the home's BiasAcquire-to-BiasGrant time, with the table in device bias, and
// the load must complete with the model's data.
class sea_test_dir_flip_failed_miss extends sea_test_dclosure_base;
  localparam int unsigned PAGE = 2;
  localparam int unsigned LINE_INDEX = 13;
  localparam int unsigned HOME_WAIT = 60;
  localparam int unsigned WATCH_CYCLES = 8000;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_failed_miss");
    initial_bias = 8'b0000_0100;
  endfunction

  virtual task body();
    sea_axi_item load;
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    longint since;
    longint started;
    longint ended;
    longint unsigned bound;
    int index;
    int unsigned acquires_before;
    open_device_window();
    line = device_line(PAGE, LINE_INDEX);

    // the bias cache is empty and the first table read fails
    env.apb.write_ok(REG_BIAS_BASE_LO, 32'(TABLE_OFFSET));
    devmem.inject_error(table_memory_line(), RESP_SLVERR, 1'b1, 1'b0, 1);
    device.table_error_pages[DEV_BASE+PAGE] = 1'b1;
    device.grant_read_delay = HOME_WAIT;
    acquires_before = device.bias_grants;

    since = now();
    load = env.load_item({line, 6'd0}, 2);
    env.masters[0].post(load);
    touch(line);
    wait_request(DREQ_RD_SHARED, line, since, 2000, index);
    void'(sea_tb_report::check(
        index >= 0, test_name, "the miss to the failed page did not go to the home as RdShared"
    ));
    flip(PAGE, 1'b1, started);

    flip_end(WATCH_CYCLES, status, ended);
    wait_item(load, WATCH_CYCLES, "load of the failed page's line");
    device.grant_read_delay = 0;
    void'(sea_tb_report::check(
        ended >= 0,
        test_name,
        $sformatf(
            "flip to device bias not done %0d cycles after FLIP_CMD (cycle %0d)",
            WATCH_CYCLES,
            started)
    ));
    if (ended < 0) begin
      return;
    end
    void'(sea_tb_report::check(
        load.done && load.rresp[0] == RESP_OKAY,
        test_name,
        "load of the failed page's line did not get OKAY"
    ));
    void'(sea_tb_report::check(
        memory_log.table_read_errors == 1,
        test_name,
        $sformatf(
            "%0d table reads failed, 1 injected", memory_log.table_read_errors)
    ));

    // the update's table read succeeds, so the flip ends without ERROR and the page is no
    // longer failed
    bound = spec_flip_bound(LATENCY, LATENCY, LATENCY) + device.acquire_last;
    figure("dir_flip_failed_miss_flip", real'(ended - started), "cycles");
    figure("dir_flip_failed_miss_bound", real'(bound), "cycles");
    void'(sea_tb_report::check(
        device.bias_grants == acquires_before + 1 && !status[2] && table_bit(
            PAGE
        ),
        test_name,
        $sformatf(
            "flip ended with FLIP_STATUS 0x%0h, %0d BiasGrant, table bit %0d",
            status,
            device.bias_grants - acquires_before,
            table_bit(
                PAGE
            ))
    ));
    void'(sea_tb_report::check(
        longint'(ended - started) <= bound,
        test_name,
        $sformatf(
            "flip took %0d cycles, T_flip plus BiasAcquire to BiasGrant (%0d) is %0d",
            ended - started,
            device.acquire_last,
            bound)
    ));
    device.table_error_pages.delete(DEV_BASE + PAGE);

    // device bias from here: the engines read and write the page, the missed line included
    for (int unsigned i = 0; i < 4; i++) begin
      load_line(port_of(i), device_line(PAGE, i), item);
    end
    store_line(0, line, random_line(), item);
    load_line(0, line, item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_OKAY, test_name, "load after the flip did not get OKAY"
    ));
    finish();
  endtask
endclass

// A host read waiting for the busy host flip context, then a software flip of its page to the
// device bias the page already has. Page Q's host-triggered flip holds the context while the
// memory stalls its writes. The second agent's load of line X of page P then waits, and engine
// stores to X, a dirty line of P, complete meanwhile. The software flip of P is written a swept
// number of cycles from the start of the load's wait, or from Q's table write, which ends Q's
// flip one write latency later. The load must return the engines' last store, and no line may be
// valid on both sides with either copy writable.
class sea_test_dir_flip_same_bias_wait extends sea_test_dclosure_base;
  localparam int unsigned PAGE_P = 0;
  localparam int unsigned PAGE_Q = 1;
  localparam int unsigned LINE_INDEX = 21;
  localparam int unsigned Q_DIRTY_LINES = 4;
  localparam int unsigned Q_LOAD_INDEX = 40;
  // rounds with the flip this many cycles after Q's table write, one a cycle
  localparam int LATE_FIRST = 20;
  localparam int LATE_LAST = 64;
  localparam int unsigned STALL_CYCLES = 120;

  int unsigned early_rounds;
  int unsigned late_rounds;

  function new(sea_tb_env env);
    super.new(env, "dir_flip_same_bias_wait");
    budget = 600000;
    initial_bias = 8'b0000_0011;
  endfunction

  // both pages back in device bias, nothing of them held by the second agent
  task restore();
    longint started;
    for (int unsigned page = PAGE_P; page <= PAGE_Q; page++) begin
      if (!table_bit(page)) begin
        flip(page, 1'b1, started);
        wait_flip();
      end
    end
  endtask

  // one race; early selects an offset from the load's HostRd, otherwise from Q's table write
  task race(int round, bit early, int offset);
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    longint issued_q;
    longint issued_p;
    longint ended;
    int unsigned table_writes;
    bit slverr;
    string what;
    what = $sformatf("round %0d (flip %0d cycles after %s)", round, offset,
                     early ? "the load's HostRd" : "Q's table write");
    sea_tb_report::info(test_name, what);
    line = device_line(PAGE_P, LINE_INDEX);
    restore();
    for (int unsigned i = 0; i < Q_DIRTY_LINES; i++) begin
      store_line(port_of(i), device_line(PAGE_Q, i), random_line(), item);
    end
    store_line(0, line, random_line(), item);
    env.apb.write(REG_FLIP_PAGE_LO, 32'(DEV_BASE + PAGE_P), slverr);
    env.apb.write(REG_FLIP_PAGE_HI, 32'((DEV_BASE + PAGE_P) >> 32), slverr);

    // Q's host-triggered flip holds the host context while writes stall
    devmem.ready_percent[0] = 0;
    env.host.peer.start(device_line(PAGE_Q, Q_LOAD_INDEX), PEER_LOAD);
    touch(device_line(PAGE_Q, Q_LOAD_INDEX));
    wait_host_request(device_line(PAGE_Q, Q_LOAD_INDEX), 2000, issued_q);
    env.wait_cycles(40);
    env.host.peer.start(line, PEER_LOAD);
    wait_host_request(line, 2000, issued_p);
    void'(sea_tb_report::check(
        issued_q >= 0 && issued_p >= 0, test_name, $sformatf("%s: a HostRd was not sent", what)
    ));
    store_line(1 % env.ports, line, random_line(), item);
    table_writes = memory_log.table_writes.size();

    if (early) begin
      env.wait_cycles(offset);
      env.apb.write(REG_FLIP_CMD, 32'h8000_0001, slverr);
      env.wait_cycles(STALL_CYCLES);
      devmem.ready_percent[0] = 100;
    end else begin
      env.wait_cycles(STALL_CYCLES);
      devmem.ready_percent[0] = 100;
      repeat (4000) begin
        if (memory_log.table_writes.size() != table_writes) begin
          break;
        end
        env.wait_cycles(1);
      end
      void'(sea_tb_report::check(
          memory_log.table_writes.size() != table_writes,
          test_name,
          $sformatf(
              "%s: Q's flip wrote no table", what)
      ));
      env.wait_cycles(offset);
      env.apb.write(REG_FLIP_CMD, 32'h8000_0001, slverr);
    end
    sea_tb_report::info(test_name, $sformatf(
                        "%s: FLIP_CMD written by cycle %0d, the load's HostRd sent at %0d", what,
                        now(), issued_p));
    void'(sea_tb_report::check(!slverr, test_name, $sformatf("%s: FLIP_CMD answered PSLVERR", what)));
    flip_end(4000, status, ended);
    void'(sea_tb_report::check(
        ended >= 0, test_name, $sformatf("%s: software flip not done", what)
    ));

    // a late flip can meet the host-triggered flip of P, which the specification leaves open
    void'(sea_tb_report::check(
        !early || !status[2],
        test_name,
        $sformatf(
            "%s: software flip ended with FLIP_STATUS 0x%0h", what, status)
    ));

    // the load returns the engines' last store (the model judges it); then an engine store and
    // a second load of the second agent, which must see it
    peer_wait(8000, what);
    store_line(0, line, random_line(), item);
    env.host.peer.start(line, PEER_LOAD);
    peer_wait(8000, {what, ", second load"});
    void'(sea_tb_report::check(
        !table_bit(PAGE_P) && !table_bit(PAGE_Q),
        test_name,
        $sformatf(
            "%s: table bits P %0d Q %0d after the second agent's loads, expected host bias",
            what,
            table_bit(
                PAGE_P
            ),
            table_bit(
                PAGE_Q
            ))
    ));
  endtask

  virtual task body();
    int round;
    int early[$] = '{5, 30, 60, 90};
    open_device_window();
    round = 0;
    // rounds with the flip during the wait, at these cycles after the load's HostRd
    foreach (early[i]) begin
      race(round++, 1'b1, early[i]);
      early_rounds++;
    end
    for (int offset = LATE_FIRST; offset <= LATE_LAST; offset++) begin
      race(round++, 1'b0, offset);
      late_rounds++;
    end
    figure("dir_flip_same_bias_wait_rounds", real'(early_rounds + late_rounds), "rounds");
    figure("dir_flip_same_bias_wait_peer_loads", real'(env.model.peer_loads_checked), "loads");
    void'(sea_tb_report::check(
        env.model.peer_loads_checked >= 2 * (early_rounds + late_rounds),
        test_name,
        $sformatf(
            "%0d loads of the second agent judged", env.model.peer_loads_checked)
    ));
    finish();
  endtask
endclass

// A snoop to a device-bias line whose fill from device memory is in flight. The faulty home mode
// snoops the line a swept number of cycles around the read data's arrival, so that the device holds
// it in a fill buffer entry, or still waits for it, or has just installed it. Every snoop is a
// protocol error or, while the device holds nothing, may be answered as to an absent line: it is
// answered RspI without data, logs at most one ERR_PROTOCOL event naming the line, and changes
// nothing. The load completes with device memory's data, the line is installed as the device's,
// and a later load and store hit without a device memory read or a link request. A snoop that
// arrives 8 or more cycles after the read data must log exactly one event.
class sea_test_dir_snoop_device_fill extends sea_test_dclosure_base;
  localparam int unsigned PAGE = 0;
  localparam int unsigned READ_LATENCY = 120;
  localparam int SWEEP_FIRST = -14;
  localparam int SWEEP_LAST = 14;
  localparam int unsigned HELD_CYCLES = 8;

  sea_home_faults faults;
  sea_protocol_log log;
  int unsigned logged_rounds;
  int unsigned held_rounds;

  function new(sea_tb_env env);
    super.new(env, "dir_snoop_device_fill");
    budget = 300000;
    initial_bias = 8'b0000_0001;
    faults = env.host.attach_faults();
    log = new(env, test_name);
  endfunction

  // one round: snoop the line offset cycles after its read data is due
  task round(int index, int offset);
    sea_axi_item load;
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    logic [31:0] status;
    logic [31:0] type_value;
    logic [31:0] address_low;
    logic [31:0] address_high;
    logic [31:0] ce;
    logic [31:0] ue;
    longint since;
    longint issued;
    longint due;
    int snoop;
    string what;
    h2d_snp_op_e op;
    line = device_line(PAGE, index);
    op = index % 2 ? SNP_SHARED : SNP_INV;
    what = $sformatf("%s %0d cycles from the read data of line 0x%0h", op.name(), offset, line);
    sea_tb_report::info(test_name, what);
    log.clear();
    env.model.init_line(line);
    since = now();
    load = env.load_item({line, 6'd0}, 2);
    env.masters[port_of(index)].post(load);
    touch(line);

    // the read is out; the snoop leaves so that it arrives about offset cycles from its data
    repeat (2000) begin
      if (memory_log.read_issued.exists(memory_line(line))) begin
        break;
      end
      env.wait_cycles(1);
    end
    if (!memory_log.read_issued.exists(memory_line(line))) begin
      sea_tb_report::error(test_name, $sformatf("%s: no device memory read", what));
      return;
    end
    issued = longint'(memory_log.read_issued[memory_line(line)]);
    due = issued + longint'(READ_LATENCY) + longint'(offset) - 2;
    while (now() < due) begin
      env.wait_cycles(1);
    end
    void'(sea_tb_report::check(faults.stray_snoop(line, op), test_name, "no snoop id free"));
    sea_test_steps::wait_snoop(env, line, since, 400, snoop);
    wait_item(load, 2000, what);
    if (snoop < 0 || !load.done) begin
      sea_tb_report::error(test_name, $sformatf("%s: snoop %0d or load not answered", what, snoop));
      return;
    end
    void'(sea_tb_report::check(
        env.watch.snoops[snoop].answer == SRSP_I,
        test_name,
        $sformatf(
            "%s: answered %s, expected RspI", what, snoop_response_name(
            env.watch.snoops[snoop].answer))
    ));
    void'(sea_tb_report::check(
        load.rresp[0] == RESP_OKAY, test_name, $sformatf("%s: load did not get OKAY", what)
    ));

    // at most one protocol error naming the line; exactly one once the data had arrived
    env.wait_cycles(64);
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    env.apb.read_ok(REG_ERR_ADDR_LO, address_low);
    env.apb.read_ok(REG_ERR_ADDR_HI, address_high);
    log.counts(ce, ue);
    if (memory_log.read_done.exists(memory_line(line)) &&
        env.watch.snoops[snoop].arrival >= longint'(memory_log.read_done[memory_line(line)]) +
        HELD_CYCLES) begin
      held_rounds++;
      void'(sea_tb_report::check(
          status[0], test_name, $sformatf("%s: no error logged for a held line", what)
      ));
    end
    if (status[0]) begin
      logged_rounds++;
      void'(sea_tb_report::check(
          type_value[3:0] == ERR_PROTOCOL && status[2] && !status[1] &&
                             {address_high[15:0], address_low[31:6]} == line &&
                             ue == log.ue_base + 1 && ce == log.ce_base,
          test_name,
          $sformatf(
              "%s: ERR_STATUS 0x%0h ERR_TYPE %0d line 0x%0h, UE count %0d after %0d",
              what,
              status,
              type_value[3:0],
              {
                address_high[15:0], address_low[31:6]
              },
              ue,
              log.ue_base)
      ));
    end else begin
      void'(sea_tb_report::check(
          ue == log.ue_base && ce == log.ce_base,
          test_name,
          $sformatf(
              "%s: error counts moved without a record", what)
      ));
    end

    // nothing changed: the line is the device's, and a load and a store hit
    load_line(port_of(index), line, item);
    store_line(port_of(index), line, random_line(), item);
    load_line(port_of(index), line, item);
    void'(sea_tb_report::check(
        item.rresp[0] == RESP_OKAY, test_name, $sformatf("%s: load after the store failed", what)
    ));
    void'(sea_tb_report::check(
        link_requests_of(
            line, since
        ) == 0 && memory_log.read_issued[memory_line(
            line
        )] == issued,
        test_name,
        $sformatf(
            "%s: %0d link requests for the line, device memory read again %0d",
            what,
            link_requests_of(
                line, since
            ),
            memory_log.read_issued[memory_line(
                line
            )] != issued)
    ));
    log.clear();
  endtask

  virtual task body();
    int index;
    open_device_window();
    devmem.read_latency = READ_LATENCY;

    // the device still waits for the data, then the sweep across its arrival
    index = 0;
    round(index++, -int'(READ_LATENCY) / 2);
    round(index++, -int'(READ_LATENCY) / 2);
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
      round(index++, offset);
    end
    devmem.read_latency = LATENCY;
    figure("dir_snoop_device_fill_logged", real'(logged_rounds), "rounds");
    figure("dir_snoop_device_fill_held", real'(held_rounds), "rounds");
    void'(sea_tb_report::check(
        held_rounds != 0 && faults.snoop_strays == index,
        test_name,
        $sformatf(
            "%0d snoops sent in %0d rounds, %0d after the data arrived", faults.snoop_strays, index,
            held_rounds)
    ));
    finish();
  endtask
endclass
