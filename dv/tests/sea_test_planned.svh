// an access presented on every port in the first cycle after each reset is accepted in the first
// cycle of link up; apb works during the sweep
class sea_test_dir_reset_first_access extends sea_test_base;
  int unsigned resets = 3;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.ctrl.check_reset_outputs = 1'b1;
    env.host.peer.issue_percent  = 0;
    foreach (env.masters[p]) begin
      env.masters[p].ar_gap_pct = 0;
      env.masters[p].aw_gap_pct = 0;
    end
  endfunction

  function sea_axi_item first_access(int unsigned round, int unsigned port);
    logic [LINE_ADDR_W-1:0] line;
    line = fresh_line(4000 + round * MAX_PORTS + port, port % sea_tb_cfg::banks);
    env.model.init_line(line);
    touch(line);
    case ((round + port) % 3)
      0: return env.load_item({line, 6'd0}, 2);
      1: return env.store_item({line, 6'd32}, random_beat(), $urandom);
      default: return env.atomic_item(WOP_FETCH_ADD, {line, 6'd8}, 1'b1, 64'(port + 1));
    endcase
  endfunction

  virtual task body();
    for (int unsigned round = 0; round < resets; round++) begin
      sea_axi_item first[$];
      logic [31:0] status;
      logic [31:0] swept_early;
      logic [31:0] swept_late;
      longint released;
      bit up;
      env.hold_reset(8 + round * 5);
      released = longint'(sea_tb_report::cycle);
      for (int unsigned p = 0; p < env.ports; p++) begin
        sea_axi_item item;
        item = first_access(round, p);
        env.masters[p].post(item);
        first.push_back(item);
      end

      // apb during the sweep; the window is empty after reset and is set again before link up
      env.apb.read_ok(REG_STATUS, status);
      env.apb.read_ok(REG_SWEEP, swept_early);
      void'(sea_tb_report::check(
          status[1:0] == 2'b00,
          "test",
          $sformatf(
              "reset %0d: STATUS 0x%08h early in the sweep", round, status)
      ));
      env.apb.set_host_window(env.window_base, env.window_limit);
      env.apb.read_ok(REG_SWEEP, swept_late);
      void'(sea_tb_report::check(
          swept_late[15:0] > swept_early[15:0],
          "test",
          $sformatf(
              "reset %0d: SWEEP reads %0d, then %0d", round, swept_early[15:0], swept_late[15:0])
      ));
      env.apb.wait_status(1, env.link_up_timeout, up);
      void'(sea_tb_report::check(up, "test", $sformatf("reset %0d: no link up", round)));
      env.apb.read_ok(REG_SWEEP, swept_late);
      env.apb.read_ok(REG_STATUS, status);
      void'(sea_tb_report::check(
          swept_late[15:0] == 16'(sea_tb_cfg::sets()) && status[1:0] == 2'b11,
          "test",
          $sformatf(
              "reset %0d: SWEEP %0d of %0d sets, STATUS 0x%08h after link up",
              round,
              swept_late[15:0],
              sea_tb_cfg::sets(),
              status)
      ));

      foreach (first[i]) begin
        first[i].wait_done();
      end
      void'(sea_tb_report::check(
          env.watch.link_reset_ack_cycle > released,
          "test",
          $sformatf(
              "reset %0d: no LinkResetAck after the reset", round)
      ));
      foreach (first[i]) begin
        void'(sea_tb_report::check(
            first[i].present_cycle >= 0 && first[i].present_cycle <= released + 2,
            "test",
            $sformatf(
                "reset %0d port %0d: access first valid at %0d, reset released at %0d",
                round,
                i,
                first[i].present_cycle,
                released)
        ));
        void'(sea_tb_report::check(
            first[i].issue_cycle > env.watch.link_reset_ack_cycle &&
                                   first[i].issue_cycle <= env.watch.link_reset_ack_cycle + 2,
            "test",
            $sformatf(
                "reset %0d port %0d: %s accepted at %0d, LinkResetAck at %0d",
                round,
                i,
                first[i].describe(),
                first[i].issue_cycle,
                env.watch.link_reset_ack_cycle)
        ));
      end
    end
    env.final_readback(touched);
  endtask
endclass

// every error response of the accelerator ports, with all beats returned and nothing written
class sea_test_dir_axi_errors extends sea_test_base;
  logic [AXI_ADDR_W-1:0] outside = 48'h0000_0000_2000;

  function new(sea_tb_env env);
    super.new(env);
    budget = 150000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  function sea_axi_item make(axi_kind_e kind, logic [AXI_ADDR_W-1:0] addr, int unsigned beats,
                             int unsigned size, int unsigned burst, write_op_e opcode = WOP_WRITE);
    sea_axi_item item;
    item = new();
    item.kind = kind;
    item.addr = addr;
    item.len = 8'(beats - 1);
    item.size = 3'(size);
    item.burst = 2'(burst);
    item.opcode = opcode;
    if (kind != AXI_READ) begin
      for (int unsigned k = 0; k < beats; k++) begin
        item.wdata.push_back(random_beat());
        item.wstrb.push_back('1);
      end
    end
    return item;
  endfunction

  // the specification's code on every beat, zero data in error beats
  task expect_code(int unsigned port, sea_axi_item item, axi_resp_e code, string what);
    bit good;
    env.run_item(port, item);
    good = 1'b1;
    if (item.kind inside {AXI_READ, AXI_ATOMIC}) begin
      good &= item.rdata.size() == (item.kind == AXI_READ ? item.beats() : 1);
      foreach (item.rresp[k]) begin
        good &= item.rresp[k] == 2'(code) && item.rdata[k] == '0;
      end
    end
    if (item.kind != AXI_READ) begin
      good &= item.bresp == 2'(code);
    end
    void'(sea_tb_report::check(
        good,
        "test",
        $sformatf(
            "port %0d %s: expected %s on every response with zero data, got bresp %0d, %0d r beats%s",
            port,
            what,
            code.name(),
            item.bresp,
            item.rdata.size(),
            item.rresp.size() != 0 ? $sformatf(
                ", first rresp %0d", item.rresp[0]
            ) : "")
    ));
  endtask

  virtual task body();
    for (int unsigned p = 0; p < env.ports; p++) begin
      logic [LINE_ADDR_W-1:0] line;
      logic [LINE_ADDR_W-1:0] last;
      logic [LINE_W-1:0] original[2];
      logic [LINE_W-1:0] after_data;
      sea_axi_item item;
      line = fresh_line(p, p % sea_tb_cfg::banks);
      last = fresh_line(64 + 64 * p, 0) | LINE_ADDR_W'(6'h3f);
      foreach (original[i]) begin
        logic [LINE_ADDR_W-1:0] target;
        target = i == 0 ? line : last;
        env.model.init_line(target);
        env.model.init_line(target + 1);
        load_line(p, target, item);
        original[i] = {item.rdata[1], item.rdata[0]};
      end

      // outside the map
      expect_code(p, make(AXI_READ, outside, 4, 5, AXI_BURST_INCR), RESP_DECERR, "read outside");
      expect_code(p, make(AXI_WRITE, outside, 2, 5, AXI_BURST_INCR), RESP_DECERR, "write outside");
      item = env.atomic_item(WOP_FETCH_ADD, outside + 8, 1'b1, 64'd1);
      expect_code(p, item, RESP_DECERR, "fetch-add outside");
      item = env.atomic_item(WOP_CMP_SWAP, outside + 4, 1'b0, 64'd1, 64'd2);
      expect_code(p, item, RESP_DECERR, "compare-swap outside");

      // malformed bursts
      expect_code(p, make(AXI_READ, {line, 6'd0}, 2, 5, 0), RESP_SLVERR, "FIXED read");
      expect_code(p, make(AXI_WRITE, {line, 6'd0}, 2, 5, 0), RESP_SLVERR, "FIXED write");
      expect_code(p, make(AXI_READ, {last, 6'd32}, 2, 5, AXI_BURST_INCR), RESP_SLVERR,
                  "read across 4 KiB");
      expect_code(p, make(AXI_WRITE, {last, 6'd48}, 4, 3, AXI_BURST_INCR), RESP_SLVERR,
                  "write across 4 KiB");
      expect_code(p, make(AXI_READ, {line, 6'd4}, 4, 3, AXI_BURST_WRAP), RESP_SLVERR,
                  "unaligned WRAP read");
      expect_code(p, make(AXI_WRITE, {line, 6'd0}, 3, 4, AXI_BURST_WRAP), RESP_SLVERR,
                  "three-beat WRAP write");
      expect_code(p, make(AXI_READ, {line, 6'd0}, 32, 0, AXI_BURST_WRAP), RESP_SLVERR,
                  "32-beat WRAP read");

      // malformed atomics
      item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd4}, 1'b1, 64'd1);
      expect_code(p, item, RESP_SLVERR, "misaligned fetch-add");
      item = env.atomic_item(WOP_SWAP, {line, 6'd8}, 1'b1, 64'd1);
      item.size = 3'd1;
      expect_code(p, item, RESP_SLVERR, "16-bit swap");
      item = env.atomic_item(WOP_SWAP, {line, 6'd0}, 1'b1, 64'd1);
      item.size = 3'd4;
      expect_code(p, item, RESP_SLVERR, "128-bit swap");
      item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd0}, 1'b1, 64'd1);
      item.len = 8'd1;
      item.wdata.push_back(random_beat());
      item.wstrb.push_back('1);
      expect_code(p, item, RESP_SLVERR, "two-beat fetch-add");
      item = env.atomic_item(WOP_FETCH_ADD, {line, 6'd0}, 1'b1, 64'd1);
      item.burst = 2'(AXI_BURST_WRAP);
      expect_code(p, item, RESP_SLVERR, "WRAP fetch-add");
      item = env.atomic_item(WOP_SWAP, {line, 6'd16}, 1'b1, 64'd1);
      item.wstrb[0] = 32'h0000_0f00;
      expect_code(p, item, RESP_SLVERR, "swap with half its strobes");

      // reserved opcodes and a malformed hint
      for (int unsigned opcode = 5; opcode < 8; opcode++) begin
        expect_code(p, make(AXI_WRITE, {line, 6'd0}, 1, 5, AXI_BURST_INCR, write_op_e'(opcode)),
                    RESP_SLVERR, $sformatf("reserved opcode %0d", opcode));
      end
      expect_code(p, make(AXI_HINT, {line, 6'd0}, 1, 4, AXI_BURST_INCR, WOP_HINT), RESP_SLVERR,
                  "hint of 16 bytes");

      // malformed outside the map is still SLVERR
      expect_code(p, make(AXI_READ, outside, 2, 5, 0), RESP_SLVERR, "FIXED read outside");
      item = env.atomic_item(WOP_FETCH_ADD, outside + 4, 1'b1, 64'd1);
      expect_code(p, item, RESP_SLVERR, "misaligned fetch-add outside");
      expect_code(p, make(AXI_WRITE, outside, 1, 5, AXI_BURST_INCR, write_op_e'(6)), RESP_SLVERR,
                  "reserved opcode outside");

      // nothing was written
      foreach (original[i]) begin
        load_line(p, i == 0 ? line : last, item);
        after_data = {item.rdata[1], item.rdata[0]};
        void'(sea_tb_report::check(
            after_data == original[i],
            "test",
            $sformatf(
                "port %0d: line 0x%0h changed by failed writes", p, i == 0 ? line : last)
        ));
      end
      touch(last + 1);
    end
    env.final_readback(touched);
  endtask
endclass

// each atomic operation at both widths, from each line state, against values computed here
class sea_test_dir_atomics extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.own_grant_e_percent = 0;
  endfunction

  function logic [63:0] word_of(logic [LINE_W-1:0] data, int unsigned offset, bit wide);
    return wide ? data[offset*8+:64] : 64'(data[offset*8+:32]);
  endfunction

  virtual task body();
    int unsigned index;
    index = 0;
    for (int unsigned state = 0; state < 4; state++) begin
      for (int unsigned operation = 0; operation < 4; operation++) begin
        for (int unsigned width = 0; width < 2; width++) begin
          logic [LINE_ADDR_W-1:0] line;
          logic [LINE_W-1:0] contents;
          logic [63:0] old_value;
          logic [63:0] operand;
          logic [63:0] compare;
          logic [63:0] expected;
          logic [63:0] mask;
          sea_axi_item item;
          write_op_e opcode;
          int unsigned offset;
          int unsigned port;
          bit wide;
          port   = port_of(index);
          wide   = width == 1;
          mask   = wide ? '1 : 64'h0000_0000_ffff_ffff;
          offset = (index * 8 + (wide ? 0 : 4)) % LINE_BYTES;
          line   = fresh_line(5000 + index, index % sea_tb_cfg::banks);
          env.model.init_line(line);
          touch(line);
          contents = env.source.initial_line(line);

          // line state: absent, S, E or M
          case (state)
            1, 2: begin
              env.host.home.grant_e_percent = state == 2 ? 100 : 0;
              load_line(port, line, item);
            end
            3: begin
              contents = random_line();
              store_line(port, line, contents, item);
            end
            default: ;
          endcase
          old_value = word_of(contents, offset, wide);
          operand   = {$urandom, $urandom} & mask;
          compare   = operation == 3 ? (old_value ^ 64'h1) : old_value;
          case (operation)
            0: begin
              opcode   = WOP_FETCH_ADD;
              expected = (old_value + operand) & mask;
            end
            1: begin
              opcode   = WOP_SWAP;
              expected = operand;
            end
            2: begin
              opcode   = WOP_CMP_SWAP;
              expected = operand;
            end
            default: begin
              opcode   = WOP_CMP_SWAP;
              expected = old_value;
            end
          endcase
          item = env.atomic_item(opcode, {line, 6'(offset)}, wide, operand, compare);
          env.run_item(port, item);
          void'(sea_tb_report::check(
              item.rresp[0] == 2'(RESP_OKAY) && item.bresp == 2'(RESP_OKAY) && env.atomic_old(
                  item
              ) == old_value,
              "test",
              $sformatf(
                  "%s %0d-bit at offset %0d, state %0d: old 0x%0h resp %0d/%0d, expected 0x%0h OKAY",
                  opcode.name(),
                  wide ? 64 : 32,
                  offset,
                  state,
                  env.atomic_old(
                      item
                  ),
                  item.rresp[0],
                  item.bresp,
                  old_value)
          ));

          // the other lanes of the R beat are zero
          for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
            if (b < offset % BEAT_BYTES || b >= offset % BEAT_BYTES + (wide ? 8 : 4)) begin
              if (item.rdata[0][b*8+:8] != 8'h00) begin
                sea_tb_report::error("test", $sformatf(
                                     "%s at offset %0d: R lane %0d is 0x%02h, not zero",
                                     opcode.name(),
                                     offset,
                                     b,
                                     item.rdata[0][b*8+:8]
                                     ));
                break;
              end
            end
          end
          load_line(port, line, item);
          void'(sea_tb_report::check(
              word_of(
                  {item.rdata[1], item.rdata[0]}, offset, wide
              ) == expected,
              "test",
              $sformatf(
                  "%s %0d-bit at offset %0d, state %0d: memory 0x%0h, expected 0x%0h",
                  opcode.name(),
                  wide ? 64 : 32,
                  offset,
                  state,
                  word_of(
                      {item.rdata[1], item.rdata[0]}, offset, wide
                  ),
                  expected)
          ));
          index++;
        end
      end
    end
    env.final_readback(touched);
  endtask
endclass

// INCR and WRAP bursts of every size, narrow and unaligned, written and read back
class sea_test_dir_axi_bursts extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 200000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
  endfunction

  function sea_axi_item shaped(axi_kind_e kind, logic [AXI_ADDR_W-1:0] addr, int unsigned beats,
                               int unsigned size, int unsigned burst);
    sea_axi_item item;
    item = new();
    item.kind = kind;
    item.addr = addr;
    item.len = 8'(beats - 1);
    item.size = 3'(size);
    item.burst = 2'(burst);
    if (kind == AXI_WRITE) begin
      for (int unsigned k = 0; k < beats; k++) begin
        item.wdata.push_back(random_beat());
        item.wstrb.push_back(item.beat_lanes(k
                             ) & (AXI_STRB_W'($urandom) | AXI_STRB_W'(32'h0101_0101)));
      end
    end
    return item;
  endfunction

  virtual task body();
    int unsigned index;
    int unsigned bursts;
    index  = 0;
    bursts = 0;
    for (int unsigned size = 0; size <= 5; size++) begin
      for (int unsigned shape = 0; shape < 6; shape++) begin
        sea_axi_item write;
        sea_axi_item read;
        logic [AXI_ADDR_W-1:0] base;
        logic [AXI_ADDR_W-1:0] addr;
        int unsigned beats;
        int unsigned burst;
        int unsigned port;
        int unsigned bytes;
        port  = port_of(index);
        bytes = 1 << size;

        // a page of its own, so an incr burst of up to 4 KiB stays in it
        base  = env.pool_base + AXI_ADDR_W'(48'h20_0000) + AXI_ADDR_W'(index) * 4096;
        for (int unsigned l = 0; l < 64; l++) begin
          env.model.init_line(base[AXI_ADDR_W-1:LINE_OFF_W] + LINE_ADDR_W'(l));
        end
        case (shape)
          0, 1: begin
            burst = AXI_BURST_WRAP;
            beats = 2 << (($urandom + shape) % 4);
            addr  = base + AXI_ADDR_W'(($urandom % 64) * bytes);
          end
          2: begin
            burst = AXI_BURST_INCR;
            beats = 1 + $urandom % 8;
            addr  = base + AXI_ADDR_W'($urandom % 256);
          end
          3: begin
            burst = AXI_BURST_INCR;
            beats = (4096 / bytes) < 256 ? 4096 / bytes : 256;
            addr  = base;
          end
          4: begin
            burst = AXI_BURST_INCR;
            beats = 1 + $urandom % 16;
            addr  = base + AXI_ADDR_W'(4096 - beats * bytes);
          end
          default: begin
            burst = AXI_BURST_INCR;
            beats = 2 + $urandom % 30;
            addr  = base + AXI_ADDR_W'(60 + $urandom % 8);
          end
        endcase
        if (addr + AXI_ADDR_W'(beats * bytes) > base + 4096) begin
          addr = base;
        end
        write = shaped(AXI_WRITE, addr, beats, size, burst);
        env.run_item(port, write);
        read = shaped(AXI_READ, addr, beats, size, burst);
        env.run_item(port, read);
        bursts++;

        // each written lane reads back, and every beat is OKAY
        void'(sea_tb_report::check(
            write.bresp == 2'(RESP_OKAY) && read.rdata.size() == beats,
            "test",
            $sformatf(
                "%s: bresp %0d, %0d of %0d r beats",
                read.describe(),
                write.bresp,
                read.rdata.size(),
                beats)
        ));
        for (int unsigned k = 0; k < read.rdata.size() && k < beats; k++) begin
          logic [AXI_STRB_W-1:0] lanes;
          bit later;
          void'(sea_tb_report::check(
              read.rresp[k] == 2'(RESP_OKAY),
              "test",
              $sformatf(
                  "%s beat %0d rresp %0d", read.describe(), k, read.rresp[k])
          ));
          lanes = write.wstrb[k];
          for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
            // a wrap burst of one beat per lane group may write a byte again in a later beat
            later = 1'b0;
            for (int unsigned j = k + 1; j < beats; j++) begin
              if (write.beat_addr(
                      j
                  ) / BEAT_BYTES == write.beat_addr(
                      k
                  ) / BEAT_BYTES && write.wstrb[j][b]) begin
                later = 1'b1;
              end
            end
            if (lanes[b] && !later && read.rdata[k][b*8+:8] != write.wdata[k][b*8+:8]) begin
              sea_tb_report::error("test", $sformatf(
                                   "%s beat %0d byte %0d reads 0x%02h, written 0x%02h",
                                   read.describe(),
                                   k,
                                   b,
                                   read.rdata[k][b*8+:8],
                                   write.wdata[k][b*8+:8]
                                   ));
              break;
            end
          end
        end
        touch(addr[AXI_ADDR_W-1:LINE_OFF_W]);
        index++;
      end
    end
    figure("axi_bursts_checked", real'(bursts), "bursts");
    env.final_readback(touched);
  endtask
endclass

// register access types, PSTRB, PSLVERR and the H build's read-as-zero registers
class sea_test_dir_apb_regs extends sea_test_base;
  function new(sea_tb_env env);
    super.new(env);
    budget = 30000;
  endfunction

  task expect_read(logic [APB_ADDR_W-1:0] offset, logic [31:0] expected, bit error, string what);
    logic [31:0] data;
    bit slverr;
    env.apb.read(offset, data, slverr);
    void'(sea_tb_report::check(
        data == expected && slverr == error,
        "test",
        $sformatf(
            "%s (0x%03h): read 0x%08h pslverr %0d, expected 0x%08h pslverr %0d",
            what,
            offset,
            data,
            slverr,
            expected,
            error)
    ));
  endtask

  task expect_write(logic [APB_ADDR_W-1:0] offset, logic [31:0] data, logic [3:0] strb, bit error,
                    string what);
    bit slverr;
    env.apb.write(offset, data, slverr, strb);
    void'(sea_tb_report::check(
        slverr == error,
        "test",
        $sformatf(
            "%s (0x%03h): write pslverr %0d, expected %0d", what, offset, slverr, error)
    ));
  endtask

  // the D build's window, table and flip registers: reset value, writable bits, PSTRB, and a
  // flip refused while the device window is empty
  task d_build_registers(logic [APB_ADDR_W-1:0] registers[$]);
    logic [31:0] writable[$];
    logic [31:0] status;
    writable = '{
        32'hffff_ffff,
        32'h0000_000f,
        32'hffff_ffff,
        32'h0000_000f,
        32'hffff_fff8,
        32'h0000_ffff,
        32'h0000_0000,
        32'hffff_ffff,
        32'h0000_000f,
        32'h0000_0000
    };
    foreach (registers[i]) begin
      expect_read(registers[i], 32'h0, 1'b0, "D-build register after reset");
    end
    foreach (registers[i]) begin
      if (registers[i] inside {REG_FLIP_CMD, REG_FLIP_STATUS}) begin
        continue;
      end
      expect_write(registers[i], 32'hffff_ffff, 4'hf, 1'b0, "D-build register");
      expect_read(registers[i], writable[i], 1'b0, "D-build register writable bits");
    end
    expect_write(REG_DEV_LIMIT_LO, 32'h0000_0000, 4'b1010, 1'b0, "DEV_LIMIT_LO");
    expect_read(REG_DEV_LIMIT_LO, 32'h00ff_00ff, 1'b0, "DEV_LIMIT_LO after a two-byte write");

    // FLIP_CMD without GO starts nothing and reads 0
    expect_write(REG_FLIP_CMD, 32'h0000_0001, 4'hf, 1'b0, "FLIP_CMD without GO");
    expect_read(REG_FLIP_CMD, 32'h0, 1'b0, "FLIP_CMD");
    env.wait_cycles(8);
    expect_read(REG_FLIP_STATUS, 32'h0, 1'b0, "FLIP_STATUS after FLIP_CMD without GO");

    // the device window is empty, so every page is outside it and GO is refused
    foreach (registers[i]) begin
      expect_write(registers[i], 32'h0, 4'hf, 1'b0, "D-build register cleared");
    end
    env.apb.write_ok(REG_FLIP_PAGE_LO, 32'h0000_1234);
    env.apb.write_ok(REG_FLIP_CMD, 32'h8000_0000);
    env.apb.read_ok(REG_FLIP_STATUS, status);
    void'(sea_tb_report::check(
        status[2:0] == 3'b100,
        "test",
        $sformatf(
            "FLIP_STATUS 0x%0h after GO with an empty device window, expected ERROR", status)
    ));
    env.apb.write_ok(REG_FLIP_STATUS, 32'h4);
    expect_read(REG_FLIP_STATUS, 32'h0, 1'b0, "FLIP_STATUS after W1C of ERROR");
    expect_write(REG_FLIP_PAGE_LO, 32'h0, 4'hf, 1'b0, "FLIP_PAGE_LO cleared");
  endtask

  virtual task body();
    logic [31:0] config0;
    logic [31:0] config1;
    logic [APB_ADDR_W-1:0] d_build[$];
    logic [APB_ADDR_W-1:0] unmapped[$];

    // read-only registers refuse writes and keep their value
    env.apb.read_ok(REG_CONFIG0, config0);
    env.apb.read_ok(REG_CONFIG1, config1);
    expect_write(REG_ID, 32'h0, 4'hf, 1'b1, "ID");
    expect_write(REG_CONFIG0, ~config0, 4'hf, 1'b1, "CONFIG0");
    expect_write(REG_CONFIG1, ~config1, 4'hf, 1'b1, "CONFIG1");
    expect_write(REG_STATUS, 32'h0, 4'hf, 1'b1, "STATUS");
    expect_write(REG_SWEEP, 32'h0, 4'hf, 1'b1, "SWEEP");
    expect_read(REG_ID, SEA_ID_VALUE, 1'b0, "ID");
    expect_read(REG_CONFIG0, config0, 1'b0, "CONFIG0");
    expect_read(REG_CONFIG1, config1, 1'b0, "CONFIG1");
    expect_read(REG_STATUS, 32'h3, 1'b0, "STATUS");
    expect_read(REG_SWEEP, 32'(sea_tb_cfg::sets()), 1'b0, "SWEEP");

    // the host window: byte strobes, reserved bits of the high halves
    expect_write(REG_HOST_LIMIT_LO, 32'ha5a5_a5a5, 4'b0101, 1'b0, "HOST_LIMIT_LO");
    expect_read(REG_HOST_LIMIT_LO, {env.window_limit[31:24], 8'ha5, env.window_limit[15:8], 8'ha5},
                1'b0, "HOST_LIMIT_LO after a two-byte write");
    expect_write(REG_HOST_BASE_HI, 32'hffff_ffff, 4'hf, 1'b0, "HOST_BASE_HI");
    expect_read(REG_HOST_BASE_HI, 32'h0000_000f, 1'b0, "HOST_BASE_HI reserved bits");
    expect_write(REG_HOST_BASE_HI, 32'h0000_0000, 4'b1110, 1'b0, "HOST_BASE_HI");
    expect_read(REG_HOST_BASE_HI, 32'h0000_000f, 1'b0, "HOST_BASE_HI with byte 0 masked");
    env.apb.set_host_window(env.window_base, env.window_limit);
    expect_read(REG_HOST_LIMIT_LO, env.window_limit[31:0], 1'b0, "HOST_LIMIT_LO restored");

    // device build registers read zero and ignore writes, without error
    d_build = '{
        REG_DEV_BASE_LO,
        REG_DEV_BASE_HI,
        REG_DEV_LIMIT_LO,
        REG_DEV_LIMIT_HI,
        REG_BIAS_BASE_LO,
        REG_BIAS_BASE_HI,
        REG_FLIP_CMD,
        REG_FLIP_PAGE_LO,
        REG_FLIP_PAGE_HI,
        REG_FLIP_STATUS
    };
    if (!sea_tb_cfg::device_mem) begin
      foreach (d_build[i]) begin
        expect_write(d_build[i], 32'hffff_fff8, 4'hf, 1'b0, "D-build register");
        expect_read(d_build[i], 32'h0, 1'b0, "D-build register");
      end
    end else begin
      d_build_registers(d_build);
    end

    // unmapped and misaligned offsets
    unmapped = '{12'h00c, 12'h018, 12'h04c, 12'h0fc, 12'h13c, 12'hffc, 12'h001, 12'h022, 12'h103};
    foreach (unmapped[i]) begin
      expect_read(unmapped[i], 32'h0, 1'b1, "unmapped or misaligned");
      expect_write(unmapped[i], 32'hffff_ffff, 4'hf, 1'b1, "unmapped or misaligned");
    end

    // the window still works
    begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = fresh_line(0, 0);
      env.model.init_line(line);
      load_line(0, line, item);
      void'(sea_tb_report::check(
          item.rresp[0] == 2'(RESP_OKAY), "test", "load after the window was rewritten failed"
      ));
    end
    env.final_readback(touched);
  endtask
endclass

// resets at random points of random traffic, some during the sweep or the link reset before
class sea_test_rnd_reset extends sea_test_base;
  int unsigned resets = 5;
  sea_traffic traffic;
  bit stop;

  function new(sea_tb_env env);
    super.new(env);
    budget = 300000;
  endfunction

  virtual function void configure();
    sea_home_model home;
    home = env.host.home;
    env.ctrl.check_reset_outputs = 1'b1;
    home.fixed_latency = 1'b0;
    home.delay_max = '{120, 20, 120, 20};
    home.retry_percent = 5;
    home.snoop_race_percent = 10;
    env.host.peer.issue_percent = 10;
  endfunction

  task traffic_loop(int unsigned port);
    while (!stop) begin
      env.masters[port].post(traffic.make_random());
    end
  endtask

  task start_traffic();
    stop = 1'b0;
    for (int unsigned p = 0; p < env.ports; p++) begin
      automatic int unsigned port = p;
      fork
        traffic_loop(port);
      join_none
    end
  endtask

  virtual task body();
    int unsigned doubled;
    int unsigned length;
    bit up;
    traffic = new(env);
    // single-line accesses only: the model takes poison after a reset per line
    for (int unsigned i = 0; i < 8; i++) begin
      traffic.lines.push_back(env.contiguous_line(i));
    end
    for (int unsigned i = 0; i < sea_tb_cfg::ways + 4; i++) begin
      traffic.lines.push_back(env.conflict_line(i));
    end
    foreach (traffic.lines[i]) begin
      env.model.init_line(traffic.lines[i]);
      touch(traffic.lines[i]);
    end
    env.host.peer.set_pool(traffic.lines);

    doubled = 0;
    for (int unsigned round = 0; round < resets; round++) begin
      start_traffic();
      env.wait_cycles(200 + $urandom % 2500);
      stop   = 1'b1;
      length = 1 + $urandom % 20;
      sea_tb_report::info("test", $sformatf(
                          "reset %0d of %0d cycles with %0d device requests open",
                          round,
                          length,
                          env.host.home.open_tags.size()
                          ));
      env.hold_reset(length);

      // every other round resets again during the sweep or the link reset
      if (round % 2 == 1) begin
        int unsigned gap;
        gap = $urandom % (sea_tb_cfg::sets() + 8);
        length = 1 + $urandom % 8;
        env.wait_cycles(gap);
        sea_tb_report::info("test", $sformatf(
                            "second reset of %0d cycles, %0d cycles after the first", length, gap));
        env.hold_reset(length);
        doubled++;
      end
      env.apb.set_host_window(env.window_base, env.window_limit);
      env.apb.wait_status(1, env.link_up_timeout, up);
      void'(sea_tb_report::check(up, "test", $sformatf("no link up after reset %0d", round)));
    end
    start_traffic();
    env.wait_cycles(2000);
    stop = 1'b1;
    env.wait_ports_idle();
    // a reset during the sweep ends that session before its LinkReset
    figure("rnd_reset_link_resets", real'(env.host.home.link_resets), "link resets");
    void'(sea_tb_report::check(
        env.host.home.link_resets >= resets + 1 &&
            env.host.home.link_resets <= resets + 1 + doubled,
        "test",
        $sformatf(
            "%0d link resets after bring-up and %0d resets, %0d of them doubled",
            env.host.home.link_resets,
            resets,
            doubled)
    ));
    env.final_readback(touched);
    void'(sea_tb_report::check(
        env.model.loads_checked > 100,
        "test",
        $sformatf(
            "thin run: %0d loads checked", env.model.loads_checked)
    ));
  endtask
endclass

// the device spends exactly its request credits while they are withheld (mshrs free as grants
// come back), and returns every credit of the host to device channels once idle
class sea_test_dir_link_credits extends sea_test_base;
  int unsigned misses = 40;

  function new(sea_tb_env env);
    super.new(env);
    budget = 100000;
  endfunction

  virtual function void configure();
    env.host.peer.issue_percent = 0;
    env.host.home.fixed_latency = 1'b0;
    env.host.home.delay_min = '{10, 1, 10, 1};
    env.host.home.delay_max = '{30, 4, 30, 4};
  endfunction

  task wait_idle();
    repeat (5000) begin
      if (env.host.home.idle() && env.host.home.d2h_owed[D2H_REQ].size() == 0 &&
          env.host.home.d2h_initial[D2H_REQ] == 0) begin
        break;
      end
      @(posedge env.ctrl.clk);
    end
    env.wait_cycles(20);
  endtask

  // every h2d credit is back once nothing is in flight
  function void check_h2d_credits(string when);
    foreach (env.host.home.h2d_credits[channel]) begin
      if (channel == H2D_REQ) begin
        continue;
      end
      void'(sea_tb_report::check(
          env.host.home.h2d_credits[channel] == H2D_INITIAL_CREDITS[channel],
          "test",
          $sformatf(
              "%s: h2d channel %0d has %0d of %0d credits back",
              when,
              channel,
              env.host.home.h2d_credits[channel],
              H2D_INITIAL_CREDITS[channel])
      ));
    end
  endfunction

  virtual task body();
    sea_axi_item items[$];
    int unsigned first;
    int unsigned sent;
    int unsigned expected;
    wait_idle();
    check_h2d_credits("after link up");

    // withhold request credits while more misses than credits wait
    env.host.home.starve_max_cycles = 1000000;
    env.host.home.starve_percent[D2H_REQ] = 100;
    env.wait_cycles(2);
    first = env.watch.requests.size();
    for (int unsigned i = 0; i < misses; i++) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = fresh_line(i, i % sea_tb_cfg::banks);
      env.model.init_line(line);
      touch(line);
      item = env.load_item({line, 6'd0}, 2);
      env.masters[port_of(i)].post(item);
      items.push_back(item);
    end
    env.wait_cycles(600);
    sent = env.watch.requests.size() - first;
    expected = misses;
    if (expected > D2H_REQ_CREDITS) begin
      expected = D2H_REQ_CREDITS;
    end
    void'(sea_tb_report::check(
        sent == expected,
        "test",
        $sformatf(
            "%0d requests sent with %0d request credits and %0d misses waiting",
            sent,
            D2H_REQ_CREDITS,
            misses)
    ));
    env.host.home.starve_percent[D2H_REQ] = 0;
    env.host.home.starve_left[D2H_REQ] = 0;
    foreach (items[i]) begin
      items[i].wait_done();
    end
    wait_idle();
    check_h2d_credits("after the starved misses");
    figure("link_credits_requests_starved", real'(sent), "requests");
    env.final_readback(touched);
    wait_idle();
    check_h2d_credits("at the end");
  endtask
endclass
