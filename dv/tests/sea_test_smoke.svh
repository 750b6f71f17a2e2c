class sea_test_smoke extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 60000;
  endfunction

  virtual function void configure();
    env.ctrl.check_reset_outputs = 1'b1;
  endfunction

  task check_config();
    logic [31:0] config0;
    logic [31:0] config1;
    logic [31:0] status;
    logic [31:0] data;
    bit slverr;
    env.apb.read_ok(REG_CONFIG0, config0);
    env.apb.read_ok(REG_CONFIG1, config1);
    env.apb.read_ok(REG_STATUS, status);
    void'(sea_tb_report::check(
        config0[2:0] == 3'($clog2(
            sea_tb_cfg::capacity / 65536
        )) && config0[5:4] == 2'($clog2(
            sea_tb_cfg::ways
        ) - 2) && config0[10:8] == 3'($clog2(
            sea_tb_cfg::banks
        )) && config0[14:12] == 3'(sea_tb_cfg::ports - 1) && config0[16] == sea_tb_cfg::device_mem,
        "smoke",
        $sformatf(
            "CONFIG0 reads 0x%08h", config0)
    ));
    void'(sea_tb_report::check(
        config1[7:0] == 8'(sea_tb_cfg::mshrs) &&
                               config1[13:8] == 6'(sea_tb_cfg::stride_engines) &&
                               config1[19:16] == 4'(sea_tb_cfg::walkers),
        "smoke",
        $sformatf(
            "CONFIG1 reads 0x%08h", config1)
    ));
    void'(sea_tb_report::check(
        status[1:0] == 2'b11, "smoke", $sformatf("STATUS reads 0x%08h", status)
    ));

    // unmapped offset and read-only register
    env.apb.read(12'hffc, data, slverr);
    void'(sea_tb_report::check(
        slverr && data == '0,
        "smoke",
        $sformatf(
            "unmapped read: pslverr %0d data 0x%08h", slverr, data)
    ));
    env.apb.write(REG_ID, 32'h0, slverr);
    void'(sea_tb_report::check(slverr, "smoke", "write to ID without pslverr"));
    env.apb.read_ok(REG_ID, data);
    void'(sea_tb_report::check(data == SEA_ID_VALUE, "smoke", "ID changed by a write"));
  endtask

  task port_basics(int unsigned port);
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    for (int unsigned i = 0; i < 4; i++) begin
      line = env.contiguous_line(port * 4 + i);
      store_line(port, line, random_line(), item);
      void'(sea_tb_report::check(
          item.bresp == 2'(RESP_OKAY),
          "smoke",
          $sformatf(
              "store %s got %0d", item.describe(), item.bresp)
      ));
      load_line(port, line, item);
      void'(sea_tb_report::check(
          item.rresp[0] == 2'(RESP_OKAY),
          "smoke",
          $sformatf(
              "load %s got %0d", item.describe(), item.rresp[0])
      ));
    end
    line = env.contiguous_line(port * 4);

    // narrow and partial accesses
    item = env.store_item({line, 6'd36}, random_beat(), 32'h0000_00f0);
    item.size = 3'd2;
    env.run_item(port, item);
    item = env.load_item({line, 6'd38});
    item.size = 3'd1;
    env.run_item(port, item);

    // atomics
    item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'd5);
    env.run_item(port, item);
    item = env.atomic_item(WOP_SWAP, {line, 6'd16}, 1'b0, 64'h1234_5678);
    env.run_item(port, item);
    item = env.atomic_item(WOP_CMP_SWAP, {line, 6'd16}, 1'b0, 64'h5555_aaaa, 64'h1234_5678);
    env.run_item(port, item);
    void'(sea_tb_report::check(
        env.atomic_old(
            item
        ) == 64'h1234_5678,
        "smoke",
        $sformatf(
            "compare-swap read 0x%0h after a swap of 0x12345678", env.atomic_old(item))
    ));
    item = env.atomic_item(WOP_CMP_SWAP, {line, 6'd16}, 1'b0, 64'h0, 64'h1234_5678);
    env.run_item(port, item);
    load_line(port, line, item);
    void'(sea_tb_report::check(
        item.rdata[0][159:128] == 32'h5555_aaaa,
        "smoke",
        $sformatf(
            "word 4 reads 0x%08h after the compare-swaps", item.rdata[0][159:128])
    ));
  endtask

  task error_responses(int unsigned port);
    sea_axi_item item;
    logic [LINE_ADDR_W-1:0] line;
    line = env.contiguous_line(port * 4 + 1);

    // outside the host window
    item = env.load_item(48'h0000_0000_0040);
    env.run_item(port, item);
    item = env.store_item(48'h0000_0000_0040, random_beat());
    env.run_item(port, item);

    // malformed atomic, reserved opcode, fixed burst
    item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd4}, 1'b1, 64'd1);
    env.run_item(port, item);
    item = env.store_item({line, 6'd0}, random_beat());
    item.opcode = write_op_e'(3'd5);
    env.run_item(port, item);
    item = env.load_item({line, 6'd0}, 2);
    item.burst = 2'b00;
    env.run_item(port, item);
    item = env.load_item({line, 6'd32}, 2);
    item.burst = 2'(AXI_BURST_WRAP);
    item.addr = {line, 6'd8};
    env.run_item(port, item);
  endtask

  virtual task body();
    check_config();
    for (int unsigned p = 0; p < env.ports; p++) begin
      port_basics(p);
      error_responses(p);
    end
    env.final_readback(touched);
  endtask
endclass
