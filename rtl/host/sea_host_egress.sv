module sea_host_egress
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS           = 4,
    localparam int unsigned REQ_CNT_W       = $clog2(D2H_REQ_CREDITS + 1),
    localparam int unsigned SRSP_CNT_W      = $clog2(D2H_SNPRSP_CREDITS + 1),
    localparam int unsigned DATA_CNT_W      = $clog2(D2H_DATA_CREDITS + 1),
    localparam int unsigned BANK_SEL_W      = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned LINE_FIFO_DEPTH = 2,
    localparam int unsigned LINE_CNT_W      = $clog2(LINE_FIFO_DEPTH + 1),
    localparam int unsigned REQ_OPCODE_W    = $bits(d2h_req_op_e),
    localparam int unsigned SNPRSP_OPCODE_W = $bits(d2h_snprsp_op_e),
    localparam int unsigned DATA_KIND_W     = $bits(d2h_data_kind_e)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic send_reset,

    // bank link requests
    input  logic       [BANKS-1:0] lreq_valid,
    output logic       [BANKS-1:0] lreq_ready,
    input  bank_lreq_t             lreq      [BANKS],

    // bank snoop answers
    input  logic         [BANKS-1:0] answer_valid,
    output logic         [BANKS-1:0] answer_ready,
    input  bank_snprsp_t             answer      [BANKS],

    // link, device to host requests
    output logic                    d2h_req_valid,
    output logic [REQ_OPCODE_W-1:0] d2h_req_opcode,
    output logic [  LINK_TAG_W-1:0] d2h_req_tag,
    output logic [ LINE_ADDR_W-1:0] d2h_req_line,
    input  logic                    d2h_req_credit,

    // link, device to host snoop responses
    output logic                       d2h_snprsp_valid,
    output logic [SNPRSP_OPCODE_W-1:0] d2h_snprsp_opcode,
    output logic [       SNP_ID_W-1:0] d2h_snprsp_id,
    input  logic                       d2h_snprsp_credit,

    // link, device to host data
    output logic                   d2h_data_valid,
    output logic [DATA_KIND_W-1:0] d2h_data_kind,
    output logic [ LINK_TAG_W-1:0] d2h_data_tag,
    output logic                   d2h_data_beat,
    output logic                   d2h_data_poison,
    output logic [     BEAT_W-1:0] d2h_data_data,
    input  logic                   d2h_data_credit,

    // snoop answers completed on the wire
    output logic answer_header_done,
    output logic answer_data_done,

    // credit state
    output logic [ REQ_CNT_W-1:0] req_credits,
    output logic [SRSP_CNT_W-1:0] snprsp_credits,
    output logic [DATA_CNT_W-1:0] data_credits,
    output logic [DATA_CNT_W-1:0] data_reserved,
    output logic [LINE_CNT_W-1:0] snoop_lines_queued,
    output logic [LINE_CNT_W-1:0] writeback_lines_queued,
    output logic                  line_open
);

  typedef struct packed {
    d2h_data_kind_e        kind;
    logic [LINK_TAG_W-1:0] tag;
    logic                  poison;
    logic [LINE_W-1:0]     data;
  } data_line_t;

  logic                          req_available;
  logic                          snprsp_available;
  // unused, queued beats hold reserved credits
  // verilator lint_off UNUSEDSIGNAL
  logic                          data_available;
  // verilator lint_on UNUSEDSIGNAL
  logic         [DATA_CNT_W-1:0] data_free;

  logic         [     BANKS-1:0] answer_has_data;
  logic         [     BANKS-1:0] answer_eligible;
  logic         [     BANKS-1:0] answer_grant;
  logic         [BANK_SEL_W-1:0] answer_index;
  logic                          answer_any;
  logic                          answer_accept;
  bank_snprsp_t                  answer_chosen;
  logic                          answer_chosen_data;
  logic                          snoop_data_room;
  logic                          snoop_data_waiting;

  logic         [     BANKS-1:0] lreq_is_writeback;
  logic         [     BANKS-1:0] lreq_eligible;
  logic         [     BANKS-1:0] lreq_grant;
  logic         [BANK_SEL_W-1:0] lreq_index;
  logic                          lreq_any;
  logic                          lreq_accept;
  bank_lreq_t                    lreq_chosen;
  logic                          lreq_chosen_writeback;
  logic                          writeback_room;

  data_line_t                    snoop_line_in;
  data_line_t                    snoop_line;
  logic                          snoop_line_valid;
  logic                          snoop_line_pop;
  logic                          snoop_fifo_ready;
  data_line_t                    writeback_line_in;
  data_line_t                    writeback_line;
  logic                          writeback_line_valid;
  logic                          writeback_line_pop;
  logic                          writeback_fifo_ready;

  logic                          line_from_snoop;
  logic                          beat_send;
  logic                          beat_index;
  data_line_t                    beat_line;
  logic         [DATA_CNT_W-1:0] reserve;

  // transmit credits, zero until the home returns them
  sea_credit_counter #(
      .MAX(D2H_REQ_CREDITS)
  ) u_req_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value('0),
      .spend     (lreq_accept),
      .give      (d2h_req_credit && link_up),
      .count     (req_credits),
      .available (req_available)
  );

  sea_credit_counter #(
      .MAX(D2H_SNPRSP_CREDITS)
  ) u_snprsp_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value('0),
      .spend     (answer_accept),
      .give      (d2h_snprsp_credit && link_up),
      .count     (snprsp_credits),
      .available (snprsp_available)
  );

  sea_credit_counter #(
      .MAX(D2H_DATA_CREDITS)
  ) u_data_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value('0),
      .spend     (beat_send),
      .give      (d2h_data_credit && link_up),
      .count     (data_credits),
      .available (data_available)
  );

  // beats of accepted lines hold their credits until sent
  assign data_free = data_credits - data_reserved;
  assign reserve = (answer_accept && answer_chosen_data ? DATA_CNT_W'(BEATS_PER_LINE) : '0) +
      (lreq_accept && lreq_chosen_writeback ? DATA_CNT_W'(BEATS_PER_LINE) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_reserved <= '0;
    end else begin
      data_reserved <= data_reserved + reserve - DATA_CNT_W'(beat_send);
    end
  end

  // snoop answers
  for (genvar b = 0; b < BANKS; b++) begin : g_answer
    assign answer_has_data[b] = (answer[b].op == SRSP_I_FWD_M) || (answer[b].op == SRSP_S_FWD_M);
  end

  assign snoop_data_room = (data_free >= DATA_CNT_W'(BEATS_PER_LINE)) && snoop_fifo_ready;
  assign answer_eligible = answer_valid & (~answer_has_data | {BANKS{snoop_data_room}});

  sea_rr_arb #(
      .N(BANKS)
  ) u_answer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (answer_eligible),
      .advance    (answer_accept),
      .grant      (answer_grant),
      .grant_index(answer_index),
      .grant_valid(answer_any)
  );

  assign answer_accept      = link_up && answer_any && snprsp_available;
  assign answer_ready       = answer_accept ? answer_grant : '0;
  assign answer_chosen      = answer[answer_index];
  assign answer_chosen_data = answer_has_data[answer_index];

  // requests, a writeback leaves room for a waiting snoop line
  for (genvar b = 0; b < BANKS; b++) begin : g_lreq
    assign lreq_is_writeback[b] = (lreq[b].op == DREQ_DIRTY_EVICT) || (lreq[b].op == DREQ_WB_CLEAN);
  end

  assign snoop_data_waiting = |(answer_valid & answer_has_data);
  assign writeback_room = writeback_fifo_ready && (data_free >= (snoop_data_waiting ?
      DATA_CNT_W'(2 * BEATS_PER_LINE) : DATA_CNT_W'(BEATS_PER_LINE)));
  assign lreq_eligible = lreq_valid & (~lreq_is_writeback | {BANKS{writeback_room}});

  sea_rr_arb #(
      .N(BANKS)
  ) u_lreq_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lreq_eligible),
      .advance    (lreq_accept),
      .grant      (lreq_grant),
      .grant_index(lreq_index),
      .grant_valid(lreq_any)
  );

  assign lreq_accept           = link_up && lreq_any && req_available;
  assign lreq_ready            = lreq_accept ? lreq_grant : '0;
  assign lreq_chosen           = lreq[lreq_index];
  assign lreq_chosen_writeback = lreq_is_writeback[lreq_index];

  // header registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2h_req_valid    <= 1'b0;
      d2h_snprsp_valid <= 1'b0;
    end else begin
      d2h_req_valid    <= send_reset || lreq_accept;
      d2h_snprsp_valid <= answer_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (send_reset) begin
      d2h_req_opcode <= DREQ_LINK_RESET;
      d2h_req_tag    <= '0;
      d2h_req_line   <= '0;
    end else if (lreq_accept) begin
      d2h_req_opcode <= lreq_chosen.op;
      d2h_req_tag    <= lreq_chosen.tag;
      d2h_req_line   <= lreq_chosen.line;
    end
    if (answer_accept) begin
      d2h_snprsp_opcode <= answer_chosen.op;
      d2h_snprsp_id     <= answer_chosen.id;
    end
  end

  // lines waiting for the data channel
  assign snoop_line_in.kind   = DDATA_SNOOP;
  assign snoop_line_in.tag    = LINK_TAG_W'(answer_chosen.id);
  assign snoop_line_in.poison = answer_chosen.poison;
  assign snoop_line_in.data   = answer_chosen.data;

  sea_fifo #(
      .T    (data_line_t),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_snoop_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (answer_accept && answer_chosen_data),
      .in_ready (snoop_fifo_ready),
      .in_data  (snoop_line_in),
      .out_valid(snoop_line_valid),
      .out_ready(snoop_line_pop),
      .out_data (snoop_line),
      .count    (snoop_lines_queued)
  );

  assign writeback_line_in.kind   = DDATA_WRITEBACK;
  assign writeback_line_in.tag    = lreq_chosen.tag;
  assign writeback_line_in.poison = lreq_chosen.poison;
  assign writeback_line_in.data   = lreq_chosen.data;

  sea_fifo #(
      .T    (data_line_t),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_writeback_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (lreq_accept && lreq_chosen_writeback),
      .in_ready (writeback_fifo_ready),
      .in_data  (writeback_line_in),
      .out_valid(writeback_line_valid),
      .out_ready(writeback_line_pop),
      .out_data (writeback_line),
      .count    (writeback_lines_queued)
  );

  // two beats back to back, snoop lines first
  assign beat_send = line_open || snoop_line_valid || writeback_line_valid;
  assign beat_index = line_open;
  assign beat_line = (line_open ? line_from_snoop : snoop_line_valid) ? snoop_line : writeback_line;
  assign snoop_line_pop = line_open && line_from_snoop;
  assign writeback_line_pop = line_open && !line_from_snoop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open       <= 1'b0;
      line_from_snoop <= 1'b0;
      d2h_data_valid  <= 1'b0;
    end else begin
      line_open      <= beat_send && !line_open;
      d2h_data_valid <= beat_send;
      if (!line_open) begin
        line_from_snoop <= snoop_line_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_send) begin
      d2h_data_kind   <= beat_line.kind;
      d2h_data_tag    <= beat_line.tag;
      d2h_data_beat   <= beat_index;
      d2h_data_poison <= beat_line.poison;
      d2h_data_data   <= beat_index ? beat_line.data[BEAT_W+:BEAT_W] : beat_line.data[0+:BEAT_W];
    end
  end

  assign answer_header_done = answer_accept && !answer_chosen_data;
  assign answer_data_done   = snoop_line_pop;

endmodule
