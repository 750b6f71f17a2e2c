typedef class sea_ref_model;

// engine-side axi4 master for one accelerator port
class sea_axi_master;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  virtual sea_axi_tb_if vif;
  int port;
  string name;
  sea_ref_model model;

  // timing knobs, percent
  int unsigned ar_gap_pct = 30;
  int unsigned aw_gap_pct = 30;
  int unsigned w_gap_pct = 20;
  int unsigned rready_pct = 80;
  int unsigned bready_pct = 80;
  int unsigned max_reads = 24;
  int unsigned max_writes = 24;
  int unsigned id_count = 8;
  int unsigned queue_limit = 4;
  longint hang_cycles = 20000;
  bit early_w;
  bit w_hold;

  sea_axi_item ar_q[$];
  sea_axi_item aw_q[$];
  sea_axi_item w_q[$];
  sea_axi_item rd_out[IDS][$];
  sea_axi_item wr_out[IDS][$];
  sea_axi_item amo_out[IDS];
  int unsigned id_users[IDS];
  bit amo_reserved[IDS];

  sea_axi_item ar_cur;
  sea_axi_item aw_cur;
  sea_axi_item w_cur;
  bit w_shown;

  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned posted;
  longint unsigned completed;
  longint unsigned completed_reads;
  longint unsigned completed_writes;
  bit in_reset;
  int unsigned resets;

  function new(virtual sea_axi_tb_if vif, int port);
    this.vif = vif;
    this.port = port;
    name = $sformatf("axi%0d", port);
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function int unsigned outstanding();
    return posted;
  endfunction

  // queue a transaction; waits for a free id and an outstanding slot
  task post(sea_axi_item item);
    int unsigned generation;
    generation = resets;
    item.port  = port;
    if (item.kind != AXI_READ && item.wdata.size() != item.beats()) begin
      sea_tb_report::error(name, $sformatf(
                           "bad item, %0d data beats: %s", item.wdata.size(), item.describe()));
      return;
    end
    forever begin
      // an item still waiting for room when a reset comes is abandoned with the rest
      if (resets != generation) begin
        item.aborted = 1'b1;
        return;
      end
      if (in_reset || ar_q.size() + aw_q.size() >= queue_limit) begin
        @(posedge vif.clk);
        continue;
      end
      if (item.id_fixed) begin
        if (id_free(item.id, item.kind == AXI_ATOMIC)) begin
          break;
        end
      end else if (pick_id(item)) begin
        break;
      end
      @(posedge vif.clk);
    end
    if (item.kind == AXI_ATOMIC) begin
      amo_reserved[item.id] = 1'b1;
    end else begin
      id_users[item.id]++;
    end
    posted++;
    if (item.kind == AXI_READ) begin
      ar_q.push_back(item);
    end else begin
      aw_q.push_back(item);
      w_q.push_back(item);
    end
  endtask

  function bit id_free(logic [AXI_ID_W-1:0] id, bit for_atomic);
    if (amo_reserved[id]) begin
      return 1'b0;
    end
    if (for_atomic && id_users[id] != 0) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit pick_id(sea_axi_item item);
    int unsigned start;
    start = $urandom % id_count;
    for (int unsigned i = 0; i < id_count; i++) begin
      logic [AXI_ID_W-1:0] id;
      id = AXI_ID_W'((start + i) % id_count);
      if (id_free(id, item.kind == AXI_ATOMIC)) begin
        item.id = id;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // blocking helpers
  task read(logic [AXI_ADDR_W-1:0] addr, int unsigned beats, output sea_axi_item item,
            input logic [STREAM_ID_W-1:0] stream = '0);
    item = new();
    item.kind = AXI_READ;
    item.addr = addr;
    item.len = 8'(beats - 1);
    item.stream = stream;
    post(item);
    item.wait_done();
  endtask

  task write_line(logic [AXI_ADDR_W-1:0] addr, logic [LINE_W-1:0] data, logic [LINE_BYTES-1:0] mask,
                  output sea_axi_item item);
    item = new();
    item.kind = AXI_WRITE;
    item.addr = {addr[AXI_ADDR_W-1:LINE_OFF_W], 6'd0};
    item.len = 8'd1;
    for (int unsigned k = 0; k < 2; k++) begin
      item.wdata.push_back(data[k*AXI_DATA_W+:AXI_DATA_W]);
      item.wstrb.push_back(mask[k*AXI_STRB_W+:AXI_STRB_W]);
    end
    post(item);
    item.wait_done();
  endtask

  task wait_idle();
    while (posted != 0) begin
      @(posedge vif.clk);
    end
  endtask

  // no transaction may wait longer than the hang limit for its response
  function void check_hang(longint cycle);
    for (int unsigned id = 0; id < IDS; id++) begin
      sea_axi_item oldest;
      oldest = null;
      if (rd_out[id].size() != 0) begin
        oldest = rd_out[id][0];
      end
      if (wr_out[id].size() != 0 && (oldest == null || wr_out[id][0].issue_cycle < oldest.issue_cycle)) begin
        oldest = wr_out[id][0];
      end
      if (amo_out[id] != null && (oldest == null || amo_out[id].issue_cycle < oldest.issue_cycle)) begin
        oldest = amo_out[id];
      end
      if (oldest != null && cycle - oldest.issue_cycle > hang_cycles) begin
        sea_tb_report::fatal(
            name, $sformatf(
            "no response for %0d cycles: %s", cycle - oldest.issue_cycle, describe_outstanding()));
        return;
      end
    end
  endfunction

  function string describe_outstanding();
    string text;
    int unsigned shown;
    text  = "";
    shown = 0;
    for (int unsigned id = 0; id < IDS; id++) begin
      for (int i = 0; i < rd_out[id].size(); i++) begin
        if (shown++ < 4) begin
          text = {
            text,
            "\n    ",
            rd_out[id][i].describe(),
            $sformatf(
                " issued %0d, %0d beats back", rd_out[id][i].issue_cycle, rd_out[id][i].rdata.size()
            )
          };
        end
      end
      for (int i = 0; i < wr_out[id].size(); i++) begin
        if (shown++ < 4) begin
          text = {
            text,
            "\n    ",
            wr_out[id][i].describe(),
            $sformatf(
                " issued %0d, %0d beats sent", wr_out[id][i].issue_cycle, wr_out[id][i].beats_sent
            )
          };
        end
      end
      if (amo_out[id] != null && shown++ < 4) begin
        text = {
          text,
          "\n    ",
          amo_out[id].describe(),
          $sformatf(
              " issued %0d, r %0d b %0d",
              amo_out[id].issue_cycle,
              amo_out[id].r_done,
              amo_out[id].b_done
          )
        };
      end
    end
    return $sformatf(
        "%0d queued, %0d reads and %0d writes issued:%s",
        ar_q.size() + aw_q.size(),
        reads_out,
        writes_out,
        text
    );
  endfunction

  // reset drops every transaction in flight
  function void abort_all();
    sea_axi_item dropped[$];
    resets++;
    dropped = ar_q;
    foreach (aw_q[i]) begin
      dropped.push_back(aw_q[i]);
    end
    for (int unsigned id = 0; id < IDS; id++) begin
      for (int i = 0; i < rd_out[id].size(); i++) begin
        dropped.push_back(rd_out[id][i]);
      end
      for (int i = 0; i < wr_out[id].size(); i++) begin
        dropped.push_back(wr_out[id][i]);
      end
      if (amo_out[id] != null) begin
        dropped.push_back(amo_out[id]);
      end
      rd_out[id].delete();
      wr_out[id].delete();
      amo_out[id] = null;
      id_users[id] = 0;
      amo_reserved[id] = 1'b0;
    end
    foreach (dropped[i]) begin
      dropped[i].aborted = 1'b1;
      if (model != null) begin
        model.abort(dropped[i]);
      end
    end
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    ar_cur = null;
    aw_cur = null;
    w_cur = null;
    w_shown = 1'b0;
    reads_out = 0;
    writes_out = 0;
    posted = 0;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.bready <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= '0;
    vif.arburst <= '0;
    vif.aruser <= '0;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= '0;
    vif.awburst <= '0;
    vif.awuser <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= 1'b0;
  endfunction

  function void finish_item(sea_axi_item item, longint cycle);
    item.done = 1'b1;
    item.complete_cycle = cycle;
    if (item.kind == AXI_ATOMIC) begin
      amo_out[item.id] = null;
      amo_reserved[item.id] = 1'b0;
    end else begin
      id_users[item.id]--;
    end
    if (item.kind == AXI_READ) begin
      reads_out--;
      completed_reads++;
    end else begin
      writes_out--;
      completed_writes++;
    end
    posted--;
    completed++;
    if (model != null) begin
      model.complete(item);
    end
  endfunction

  function void note_accept(sea_axi_item item, longint cycle);
    if (item.issue_cycle >= 0 && item.beats_sent == item.beats()) begin
      item.accept_cycle = cycle;
      if (model != null) begin
        model.accepted(item);
      end
    end
  endfunction

  task run();
    bit hs_ar;
    bit hs_aw;
    bit hs_w;
    bit hs_r;
    bit hs_b;
    logic [AXI_ID_W-1:0] rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic [AXI_ID_W-1:0] bid;
    logic [1:0] bresp;
    longint cycle;

    drive_idle();
    forever begin
      // sample at the falling edge what the next rising edge will transfer
      @(negedge vif.clk);
      cycle = longint'(sea_tb_report::cycle) + 1;
      hs_ar = vif.arvalid === 1'b1 && vif.arready === 1'b1;
      hs_aw = vif.awvalid === 1'b1 && vif.awready === 1'b1;
      hs_w  = vif.wvalid === 1'b1 && vif.wready === 1'b1;
      hs_r  = vif.rvalid === 1'b1 && vif.rready === 1'b1;
      hs_b  = vif.bvalid === 1'b1 && vif.bready === 1'b1;
      rid   = vif.rid;
      rdata = vif.rdata;
      rresp = vif.rresp;
      rlast = vif.rlast;
      bid   = vif.bid;
      bresp = vif.bresp;
      if (!in_reset && ($isunknown(
              vif.rvalid
          ) || $isunknown(
              vif.bvalid
          ) || $isunknown(
              vif.arready
          ) || $isunknown(
              vif.awready
          ) || $isunknown(
              vif.wready
          ))) begin
        sea_tb_report::error(name, "x on a handshake output");
      end
      @(posedge vif.clk);
      if (in_reset) begin
        continue;
      end

      if (hs_ar) begin
        ar_cur.issue_cycle  = cycle;
        ar_cur.accept_cycle = cycle;
        rd_out[ar_cur.id].push_back(ar_cur);
        if (model != null) begin
          model.issue(ar_cur);
        end
        ar_cur = null;
      end
      if (hs_aw) begin
        aw_cur.issue_cycle = cycle;
        if (aw_cur.kind == AXI_ATOMIC) begin
          amo_out[aw_cur.id] = aw_cur;
        end else begin
          wr_out[aw_cur.id].push_back(aw_cur);
        end
        if (model != null) begin
          model.issue(aw_cur);
        end
        note_accept(aw_cur, cycle);
        aw_cur = null;
      end
      if (hs_w) begin
        w_shown = 1'b0;
        w_cur.beats_sent++;
        if (w_cur.beats_sent == w_cur.beats()) begin
          note_accept(w_cur, cycle);
          w_cur = null;
        end
      end
      if (hs_r) begin
        take_r(rid, rdata, rresp, rlast, cycle);
      end
      if (hs_b) begin
        take_b(bid, bresp, cycle);
      end

      if ((cycle & 1023) == 0) begin
        check_hang(cycle);
      end

      drive_ar(cycle + 1);
      drive_aw(cycle + 1);
      drive_w();
      vif.rready <= chance(rready_pct);
      vif.bready <= chance(bready_pct);
    end
  endtask

  function void drive_ar(longint next_edge);
    if (ar_cur == null && ar_q.size() != 0 && reads_out < max_reads && !chance(ar_gap_pct)) begin
      ar_cur = ar_q.pop_front();
      ar_cur.present_cycle = next_edge;
      reads_out++;
      vif.arvalid <= 1'b1;
      vif.arid <= ar_cur.id;
      vif.araddr <= ar_cur.addr;
      vif.arlen <= ar_cur.len;
      vif.arsize <= ar_cur.size;
      vif.arburst <= ar_cur.burst;
      vif.aruser <= ar_cur.stream;
    end else if (ar_cur == null) begin
      vif.arvalid <= 1'b0;
    end
  endfunction

  function void drive_aw(longint next_edge);
    if (aw_cur == null && aw_q.size() != 0 && writes_out < max_writes && !chance(aw_gap_pct)) begin
      aw_cur = aw_q.pop_front();
      aw_cur.present_cycle = next_edge;
      writes_out++;
      vif.awvalid <= 1'b1;
      vif.awid <= aw_cur.id;
      vif.awaddr <= aw_cur.addr;
      vif.awlen <= aw_cur.len;
      vif.awsize <= aw_cur.size;
      vif.awburst <= aw_cur.burst;
      vif.awuser <= {aw_cur.opcode, aw_cur.stream};
    end else if (aw_cur == null) begin
      vif.awvalid <= 1'b0;
    end
  endfunction

  // write beats follow the address order; a beat may go with its address
  function void drive_w();
    if (w_shown) begin
      return;
    end
    if (w_cur == null && w_q.size() != 0) begin
      if (early_w || w_q[0].issue_cycle >= 0 || w_q[0] == aw_cur) begin
        w_cur = w_q.pop_front();
      end
    end
    if (w_cur != null && !w_hold && !chance(w_gap_pct)) begin
      w_shown = 1'b1;
      vif.wvalid <= 1'b1;
      vif.wdata  <= w_cur.wdata[w_cur.beats_sent];
      vif.wstrb  <= w_cur.wstrb[w_cur.beats_sent];
      vif.wlast  <= w_cur.beats_sent + 1 == w_cur.beats();
    end else begin
      vif.wvalid <= 1'b0;
      vif.wlast  <= 1'b0;
    end
  endfunction

  function void take_r(logic [AXI_ID_W-1:0] rid, logic [AXI_DATA_W-1:0] rdata, logic [1:0] rresp,
                       logic rlast, longint cycle);
    sea_axi_item item;
    if (amo_out[rid] != null && !amo_out[rid].r_done) begin
      item = amo_out[rid];
      item.rdata.push_back(rdata);
      item.rresp.push_back(rresp);
      item.r_done = 1'b1;
      void'(sea_tb_report::check(
          rlast === 1'b1, name, $sformatf("atomic r beat without rlast: %s", item.describe())
      ));
      if (item.b_done) begin
        finish_item(item, cycle);
      end
      return;
    end
    if (rd_out[rid].size() == 0) begin
      sea_tb_report::error(name, $sformatf("r beat with id %0d and no read outstanding", rid));
      return;
    end
    item = rd_out[rid][0];
    item.rdata.push_back(rdata);
    item.rresp.push_back(rresp);
    if (item.rdata.size() == item.beats()) begin
      void'(sea_tb_report::check(
          rlast === 1'b1, name, $sformatf("last r beat without rlast: %s", item.describe())
      ));
      void'(rd_out[rid].pop_front());
      item.r_done = 1'b1;
      finish_item(item, cycle);
    end else begin
      void'(sea_tb_report::check(
          rlast === 1'b0,
          name,
          $sformatf(
              "rlast on beat %0d of %s", item.rdata.size() - 1, item.describe())
      ));
    end
  endfunction

  function void take_b(logic [AXI_ID_W-1:0] bid, logic [1:0] bresp, longint cycle);
    sea_axi_item item;
    if (amo_out[bid] != null && !amo_out[bid].b_done) begin
      item = amo_out[bid];
      item.bresp = bresp;
      item.b_done = 1'b1;
      if (item.r_done) begin
        finish_item(item, cycle);
      end
      return;
    end
    if (wr_out[bid].size() == 0) begin
      sea_tb_report::error(name, $sformatf("b with id %0d and no write outstanding", bid));
      return;
    end
    item = wr_out[bid].pop_front();
    if (item.beats_sent != item.beats()) begin
      sea_tb_report::error(name, $sformatf("b before the last write beat: %s", item.describe()));
    end
    item.bresp  = bresp;
    item.b_done = 1'b1;
    finish_item(item, cycle);
  endfunction
endclass
