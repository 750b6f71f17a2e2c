module sea_pf_stride_issue
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter  int unsigned BANKS    = 4,
    parameter  int unsigned ENGINES  = 16,
    localparam int unsigned ENGINE_W = $clog2(ENGINES)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  engine_state_e                      engine_state [ENGINES],
    input  logic             [STREAM_ID_W-1:0] engine_stream[ENGINES],
    input  logic             [   STRIDE_W-1:0] engine_stride[ENGINES],
    input  logic             [    AHEAD_W-1:0] reach        [ENGINES],
    input  logic             [    ENGINES-1:0] in_flight,
    input  logic                               command_valid,
    input  logic             [   ENGINE_W-1:0] command_index,
    input  logic                               restart,
    input  logic                               consume,
    input  logic             [LINE_ADDR_W-1:0] restart_line,
    output logic             [    AHEAD_W-1:0] ahead        [ENGINES],
           sea_pf_req_if.src                   pf           [  BANKS]
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic    [LINE_ADDR_W-1:0] issue_line   [ENGINES];

  logic    [    ENGINES-1:0] pending;
  logic    [    ENGINES-1:0] request;
  logic    [    ENGINES-1:0] grant;
  logic    [   ENGINE_W-1:0] grant_index;
  logic                      grant_valid;
  logic    [      BANKS-1:0] slot_valid;
  pf_req_t                   slot         [  BANKS];
  logic    [      BANKS-1:0] slot_free;
  logic                      i2_valid;
  logic    [   ENGINE_W-1:0] i2_index;
  logic    [     BANK_W-1:0] i2_bank;
  logic    [LINE_ADDR_W-1:0] i2_line;
  logic    [   STRIDE_W-1:0] i2_stride;
  logic    [STREAM_ID_W-1:0] i2_stream;
  logic    [LINE_ADDR_W-1:0] i2_next_line;

  function automatic logic [BANK_W-1:0] bank_of(logic [LINE_ADDR_W-1:0] line);
    return (BANKS > 1) ? line[BANK_W-1:0] : '0;
  endfunction

  for (genvar b = 0; b < BANKS; b++) begin : g_slot_free
    assign slot_free[b] = !slot_valid[b] && !(i2_valid && (i2_bank == BANK_W'(b)));
  end

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic [AHEAD_W-1:0] limit;
      limit = (reach[e] < state_cap(engine_state[e])) ? reach[e] : state_cap(engine_state[e]);
      pending[e] = enable && is_active(engine_state[e]) && (ahead[e] < limit);
      request[e] = pending[e] && slot_free[bank_of(issue_line[e])] && !in_flight[e] &&
          !(i2_valid && (i2_index == ENGINE_W'(e)));
    end
  end

  sea_rr_arb #(
      .N(ENGINES)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i2_valid  <= 1'b0;
      i2_index  <= '0;
      i2_bank   <= '0;
      i2_line   <= '0;
      i2_stride <= '0;
      i2_stream <= '0;
    end else begin
      i2_valid  <= grant_valid;
      i2_index  <= grant_index;
      i2_bank   <= bank_of(issue_line[grant_index]);
      i2_line   <= issue_line[grant_index];
      i2_stride <= engine_stride[grant_index];
      i2_stream <= engine_stream[grant_index];
    end
  end

  assign i2_next_line = i2_line + LINE_ADDR_W'(signed'(i2_stride));

  // window of prefetches kept ahead of each stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        ahead[e]      <= '0;
        issue_line[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        logic issued_here;
        logic written_here;
        issued_here  = i2_valid && (i2_index == ENGINE_W'(e));
        written_here = command_valid && (command_index == ENGINE_W'(e));
        if (written_here && restart) begin
          ahead[e]      <= '0;
          issue_line[e] <= restart_line;
        end else begin
          if (issued_here) begin
            issue_line[e] <= i2_next_line;
          end
          if (written_here && consume && (ahead[e] != '0 || issued_here)) begin
            ahead[e] <= ahead[e] + AHEAD_W'(issued_here) - 1'b1;
          end else if (issued_here) begin
            ahead[e] <= ahead[e] + 1'b1;
          end
        end
      end
    end
  end

  // one slot a bank, an engine waits while its event is in flight so that a lowered
  // distance takes effect before its next prefetch
  logic [BANKS-1:0] pf_ready;

  for (genvar b = 0; b < BANKS; b++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_valid[b] <= 1'b0;
        slot[b]       <= '0;
      end else if (i2_valid && (i2_bank == BANK_W'(b))) begin
        slot_valid[b]  <= 1'b1;
        slot[b].line   <= i2_line;
        slot[b].stream <= i2_stream;
        slot[b].source <= PF_SRC_STRIDE;
      end else if (pf_ready[b]) begin
        slot_valid[b] <= 1'b0;
      end
    end

    assign pf[b].valid = slot_valid[b];
    assign pf_ready[b] = pf[b].ready;
    assign pf[b].req   = slot[b];
  end

endmodule
