module sea_port_checker
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    parameter  int unsigned READ_SLOTS   = 32,
    parameter  int unsigned WRITE_BURSTS = 16,
    localparam int unsigned SLOT_W       = (READ_SLOTS > 1) ? $clog2(READ_SLOTS) : 1,
    localparam int unsigned BURST_W      = (WRITE_BURSTS > 1) ? $clog2(WRITE_BURSTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [  AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic [  AWUSER_W-1:0] s_axi_awuser,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [  AXI_ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic [  ARUSER_W-1:0] s_axi_aruser,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,

    // reorder buffers
    input logic                read_alloc_valid,
    input logic [  SLOT_W-1:0] read_alloc_slot,
    input logic [AXI_ID_W-1:0] read_alloc_id,
    input logic                read_release_valid,
    input logic [  SLOT_W-1:0] read_release_slot,
    input logic                write_alloc_valid,
    input logic [ BURST_W-1:0] write_alloc_burst,
    input logic [AXI_ID_W-1:0] write_alloc_id,
    input logic                write_release_valid,
    input logic [ BURST_W-1:0] write_release_burst,
    input logic                amo_sent,

    // w beats against awlen
    input logic beat_taken,
    input logic beat_last,
    input logic beat_wlast,

    // bank side
    input logic      [BANKS-1:0] issue_valid,
    input logic      [BANKS-1:0] issue_ready,
    input bank_req_t [BANKS-1:0] issue_req,
    input logic                  rsp_valid,
    input rsp_kind_e             rsp_kind,
    input logic      [TXN_W-1:0] rsp_txn
);

  localparam int unsigned ID_COUNT = 1 << AXI_ID_W;
  localparam int unsigned TXN_COUNT = 1 << TXN_W;
  localparam int unsigned BEATS_W = 16;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AWUSER_W-1:0]   user;
  } aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [ARUSER_W-1:0]   user;
  } ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_t;

  // handshakes on every channel
  sea_handshake_checker #(
      .T(aw_t)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_awvalid),
      .ready  (s_axi_awready),
      .payload({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser})
  );

  sea_handshake_checker #(
      .T(w_t)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_wvalid),
      .ready  (s_axi_wready),
      .payload({s_axi_wdata, s_axi_wstrb, s_axi_wlast})
  );

  sea_handshake_checker #(
      .T(ar_t)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_arvalid),
      .ready  (s_axi_arready),
      .payload({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser})
  );

  sea_handshake_checker #(
      .T(r_t)
  ) u_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_rvalid),
      .ready  (s_axi_rready),
      .payload({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  sea_handshake_checker #(
      .T(b_t)
  ) u_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_bvalid),
      .ready  (s_axi_bready),
      .payload({s_axi_bid, s_axi_bresp})
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_issue
    sea_handshake_checker #(
        .T(bank_req_t)
    ) u_issue (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (issue_valid[b]),
        .ready  (issue_ready[b]),
        .payload(issue_req[b])
    );

    issue_in_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[b] && BANKS > 1 |-> 32'(issue_req[b].line) % BANKS == b);
  end

  closed_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable |-> !s_axi_awready && !s_axi_arready && !s_axi_wready);

  wlast_matches_awlen :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken |-> beat_wlast == beat_last);

  // per-id order: every slot retires in the order its id allocated
  logic [    ID_COUNT-1:0][        15:0] read_next_alloc;
  logic [    ID_COUNT-1:0][        15:0] read_next_release;
  logic [  READ_SLOTS-1:0][        15:0] read_ticket;
  logic [  READ_SLOTS-1:0][AXI_ID_W-1:0] read_slot_id;
  logic [  READ_SLOTS-1:0]               read_busy;
  logic [    ID_COUNT-1:0][        15:0] write_next_alloc;
  logic [    ID_COUNT-1:0][        15:0] write_next_release;
  logic [WRITE_BURSTS-1:0][        15:0] write_ticket;
  logic [WRITE_BURSTS-1:0][AXI_ID_W-1:0] write_burst_id;
  logic [WRITE_BURSTS-1:0]               write_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_next_alloc    <= '0;
      read_next_release  <= '0;
      read_busy          <= '0;
      write_next_alloc   <= '0;
      write_next_release <= '0;
      write_busy         <= '0;
    end else begin
      if (read_release_valid) begin
        read_busy[read_release_slot] <= 1'b0;
        read_next_release[read_slot_id[read_release_slot]] <=
          read_next_release[read_slot_id[read_release_slot]] + 1'b1;
      end
      if (read_alloc_valid) begin
        read_busy[read_alloc_slot]     <= 1'b1;
        read_ticket[read_alloc_slot]   <= read_next_alloc[read_alloc_id];
        read_slot_id[read_alloc_slot]  <= read_alloc_id;
        read_next_alloc[read_alloc_id] <= read_next_alloc[read_alloc_id] + 1'b1;
      end
      if (write_release_valid) begin
        write_busy[write_release_burst] <= 1'b0;
        write_next_release[write_burst_id[write_release_burst]] <=
          write_next_release[write_burst_id[write_release_burst]] + 1'b1;
      end
      if (write_alloc_valid) begin
        write_busy[write_alloc_burst]     <= 1'b1;
        write_ticket[write_alloc_burst]   <= write_next_alloc[write_alloc_id];
        write_burst_id[write_alloc_burst] <= write_alloc_id;
        write_next_alloc[write_alloc_id]  <= write_next_alloc[write_alloc_id] + 1'b1;
      end
    end
  end

  read_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) read_alloc_valid |-> !read_busy[read_alloc_slot]);

  read_release_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_release_valid |-> read_busy[read_release_slot]
      && read_ticket[read_release_slot] == read_next_release[read_slot_id[read_release_slot]]);

  write_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc_valid |-> !write_busy[write_alloc_burst]);

  write_release_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_release_valid |-> write_busy[write_release_burst]
      && write_ticket[write_release_burst] == write_next_release[write_burst_id[write_release_burst]]);

  // every completion answers exactly one issued request
  logic [TXN_COUNT-1:0] load_open;
  logic [TXN_COUNT-1:0] store_open;
  logic [TXN_COUNT-1:0] load_issue;
  logic [TXN_COUNT-1:0] store_issue;
  logic                 rsp_load;
  logic                 rsp_store;

  always_comb begin
    load_issue  = '0;
    store_issue = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (issue_valid[b] && issue_ready[b]) begin
        if (issue_req[b].op == REQ_LOAD) begin
          load_issue[issue_req[b].txn] = 1'b1;
        end else begin
          store_issue[issue_req[b].txn] = 1'b1;
        end
      end
    end
  end

  assign rsp_load  = rsp_valid && rsp_kind == RSP_KIND_READ;
  assign rsp_store = rsp_valid && (rsp_kind == RSP_KIND_WRITE || rsp_kind == RSP_KIND_AMO);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_open  <= '0;
      store_open <= '0;
    end else begin
      load_open  <= (load_open & ~(rsp_load ? (TXN_COUNT'(1) << rsp_txn) : '0)) | load_issue;
      store_open <= (store_open & ~(rsp_store ? (TXN_COUNT'(1) << rsp_txn) : '0)) | store_issue;
    end
  end

  issue_txn_not_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((load_issue & load_open) == '0) && ((store_issue & store_open) == '0));

  completion_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> (rsp_load && load_open[rsp_txn]) || (rsp_store && store_open[rsp_txn]));

  // nothing lost or added on r and b
  logic [BEATS_W-1:0] read_beats_due;
  logic [BEATS_W-1:0] amo_beats_due;
  logic [BEATS_W-1:0] writes_due;
  logic               aw_take;
  logic               ar_take;
  logic               r_take;
  logic               b_take;
  logic               aw_atomic;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign r_take = s_axi_rvalid && s_axi_rready;
  assign b_take = s_axi_bvalid && s_axi_bready;
  assign aw_atomic = s_axi_awuser[AWUSER_W-1:STREAM_ID_W] inside {WOP_FETCH_ADD, WOP_SWAP, WOP_CMP_SWAP};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beats_due <= '0;
      amo_beats_due  <= '0;
      writes_due     <= '0;
    end else begin
      read_beats_due <= read_beats_due + (ar_take ? BEATS_W'(s_axi_arlen) + 1'b1 : '0)
                      - BEATS_W'(r_take && !amo_sent);
      amo_beats_due <= amo_beats_due + BEATS_W'(aw_take && aw_atomic) - BEATS_W'(amo_sent);
      writes_due <= writes_due + BEATS_W'(aw_take) - BEATS_W'(b_take);
    end
  end

  r_beat_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && !amo_sent |-> read_beats_due != '0);

  atomic_beat_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) amo_sent |-> amo_beats_due != '0);

  b_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> writes_due != '0);

endmodule
