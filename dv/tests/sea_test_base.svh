virtual class sea_test_base;
  sea_tb_env env;
  longint budget = 200000;
  logic [LINE_ADDR_W-1:0] touched[$];

  function new(sea_tb_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  // knobs that must be set before bring-up
  virtual function void configure();
  endfunction

  task run();
    configure();
    env.ctrl.cycle_budget = budget;
    env.bring_up();
    body();
    env.report();
  endtask

  function void touch(logic [LINE_ADDR_W-1:0] line);
    foreach (touched[i]) begin
      if (touched[i] == line) begin
        return;
      end
    end
    touched.push_back(line);
  endfunction

  function void figure(string name, real value, string unit);
    $display("figure: %s %0.3f %s", name, value, unit);
  endfunction

  function int unsigned port_of(int unsigned index);
    return index % env.ports;
  endfunction

  function logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] value;
    for (int unsigned i = 0; i < AXI_DATA_W / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function logic [LINE_W-1:0] random_line();
    return {random_beat(), random_beat()};
  endfunction

  // a line the test has not touched: in a given bank, away from the pool
  function logic [LINE_ADDR_W-1:0] fresh_line(int unsigned index, int unsigned bank = 0);
    return env.pool_base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(48'h10_0000) +
        LINE_ADDR_W'(index * sea_tb_cfg::banks + bank);
  endfunction

  task load_line(int unsigned port, logic [LINE_ADDR_W-1:0] line, output sea_axi_item item);
    item = env.load_item({line, 6'd0}, 2);
    env.run_item(port, item);
    touch(line);
  endtask

  task store_line(int unsigned port, logic [LINE_ADDR_W-1:0] line, logic [LINE_W-1:0] data,
                  output sea_axi_item item);
    item = new();
    item.kind = AXI_WRITE;
    item.addr = {line, 6'd0};
    item.len = 8'd1;
    item.wdata.push_back(data[255:0]);
    item.wdata.push_back(data[511:256]);
    item.wstrb.push_back('1);
    item.wstrb.push_back('1);
    env.run_item(port, item);
    touch(line);
  endtask

  // error registers
  task error_counts(output logic [31:0] ce, output logic [31:0] ue);
    env.apb.read_ok(REG_ERR_CE_COUNT, ce);
    env.apb.read_ok(REG_ERR_UE_COUNT, ue);
  endtask

  task clear_error_log();
    env.apb.write_ok(REG_ERR_STATUS, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h7);
  endtask

  task inject(bit data_target, bit double_bit, bit both, int unsigned bit0, int unsigned bit1,
              int unsigned bank, int unsigned word);
    logic [31:0] value;
    value = 32'h1;
    value[1] = data_target;
    value[2] = double_bit;
    value[3] = both;
    value[10:4] = 7'(bit0);
    value[18:12] = 7'(bit1);
    value[22:20] = 3'(bank);
    value[27:24] = 4'(word);
    env.apb.write_ok(REG_ERR_INJECT, value);
  endtask

  task wait_injected(output bit applied, input int unsigned timeout_cycles = 2000);
    logic [31:0] value;
    longint start;
    start   = longint'(sea_tb_report::cycle);
    applied = 1'b0;
    while (longint'(sea_tb_report::cycle) - start < timeout_cycles) begin
      env.apb.read_ok(REG_ERR_INJECT, value);
      if (!value[0]) begin
        applied = 1'b1;
        return;
      end
    end
  endtask

  // the first error record must name this type and line
  task expect_error_record(err_type_e kind, logic [LINE_ADDR_W-1:0] line, string what);
    logic [31:0] status;
    logic [31:0] type_value;
    logic [31:0] address_low;
    logic [31:0] address_high;
    logic [31:0] location;
    env.apb.read_ok(REG_ERR_STATUS, status);
    env.apb.read_ok(REG_ERR_TYPE, type_value);
    env.apb.read_ok(REG_ERR_ADDR_LO, address_low);
    env.apb.read_ok(REG_ERR_ADDR_HI, address_high);
    env.apb.read_ok(REG_ERR_LOC, location);
    void'(sea_tb_report::check(status[0], "test", $sformatf("%s: error log not valid", what)));
    void'(sea_tb_report::check(
        status[2] == ((kind inside {ERR_TAG_CE, ERR_DATA_CE}) ? 1'b0 : 1'b1),
        "test",
        $sformatf(
            "%s: ERR_STATUS.UE is %0d for type %s", what, status[2], kind.name())
    ));
    void'(sea_tb_report::check(
        type_value[3:0] == kind,
        "test",
        $sformatf(
            "%s: ERR_TYPE %0d, expected %0d", what, type_value[3:0], kind)
    ));
    if (kind != ERR_TAG_UE) begin
      void'(sea_tb_report::check(
          {address_high[15:0], address_low[31:6]} == line,
          "test",
          $sformatf(
              "%s: ERR_ADDR line 0x%0h, expected 0x%0h",
              what,
              {
                address_high[15:0], address_low[31:6]
              },
              line)
      ));
    end
    void'(sea_tb_report::check(
        location[6:4] == 3'(env.bank_of(
            line
        )),
        "test",
        $sformatf(
            "%s: ERR_LOC bank %0d, expected %0d", what, location[6:4], env.bank_of(line))
    ));
  endtask
endclass

// shared steps of the directed tests
class sea_test_steps;
  // the first snoop to a line that arrived at or after a cycle
  static task wait_snoop(sea_tb_env env, logic [LINE_ADDR_W-1:0] line, longint since,
                         int unsigned timeout_cycles, output int index);
    longint start;
    start = longint'(sea_tb_report::cycle);
    index = -1;
    while (longint'(sea_tb_report::cycle) - start < timeout_cycles) begin
      foreach (env.watch.snoops[i]) begin
        if (env.watch.snoops[i].line == line && env.watch.snoops[i].arrival >= since &&
            env.watch.snoops[i].answered >= 0) begin
          index = i;
          return;
        end
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  // every snoop that names a grant already received is answered within the bound of arrival
  static function int unsigned stale_grant_pending(sea_tb_env env, output int unsigned late);
    int unsigned count;
    late  = 0;
    count = 0;
    foreach (env.watch.snoops[i]) begin
      watch_snoop_t snoop;
      bit stale;
      snoop = env.watch.snoops[i];
      if (!snoop.grant_pending) begin
        continue;
      end
      stale = 1'b1;
      foreach (env.watch.requests[r]) begin
        if (env.watch.requests[r].tag == snoop.grant_tag &&
            env.watch.requests[r].line == snoop.line &&
            env.watch.requests[r].cycle <= snoop.arrival &&
            (env.watch.requests[r].answered < 0 ||
             env.watch.requests[r].answered >= snoop.arrival)) begin
          stale = 1'b0;
        end
      end
      if (stale) begin
        count++;
        if (snoop.answered < 0 || snoop.answered - snoop.arrival > SNOOP_BOUND_CYCLES) begin
          late++;
          sea_tb_report::error("test", $sformatf(
                               "snoop id %0d line 0x%0h names stale tag %s, arrived %0d, answered %0d",
                               snoop.id,
                               snoop.line,
                               tag_name(
                                   snoop.grant_tag
                               ),
                               snoop.arrival,
                               snoop.answered
                               ));
        end
      end
    end
    return count;
  endfunction
endclass
