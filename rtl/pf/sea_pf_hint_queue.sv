module sea_pf_hint_queue
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned PORTS = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
           sea_pf_hint_if.dst hint      [PORTS],
    output logic              head_valid,
    output hint_t             head,
    input  logic              head_ready,
    output logic              dropped
);

  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  // an engine hints a few structures ahead, so every port can have that many waiting at once
  localparam int unsigned DEPTH = HINT_QUEUE_PER_PORT * PORTS;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic  [      PORTS-1:0]                  request;
  logic  [      PORTS-1:0]                  grant;
  logic  [     PORT_W-1:0]                  grant_index;
  logic                                     grant_valid;
  logic  [      PORTS-1:0][     HINT_W-1:0] descriptor;
  logic  [      PORTS-1:0][STREAM_ID_W-1:0] stream;
  logic                                     taken_valid;
  logic  [     HINT_W-1:0]                  taken_descriptor;
  logic  [STREAM_ID_W-1:0]                  taken_stream;
  hint_t                                    decoded;
  logic                                     well_formed;
  logic                                     push;
  logic                                     push_ready;
  logic  [    COUNT_W-1:0]                  queue_count;

  // one hint a cycle, queued or dropped at once, and none in reset
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign request[p] = hint[p].valid && rst_n;
    assign descriptor[p] = hint[p].descriptor;
    assign stream[p] = hint[p].stream;
    assign hint[p].ready = grant[p];
  end

  sea_rr_arb #(
      .N(PORTS)
  ) u_arb (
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
      taken_valid      <= 1'b0;
      taken_descriptor <= '0;
      taken_stream     <= '0;
    end else begin
      taken_valid      <= grant_valid;
      taken_descriptor <= descriptor[grant_index];
      taken_stream     <= stream[grant_index];
    end
  end

  // descriptor words: base, offsets, count and depth, zero
  always_comb begin
    decoded.base = taken_descriptor[ADDR_W-1:0];
    for (int i = 0; i < MAX_OFFSETS; i++) begin
      decoded.offsets[i] = taken_descriptor[64+16*i+:16];
    end
    decoded.count = taken_descriptor[128+:3];
    decoded.depth = taken_descriptor[136+:4];
    decoded.stream = taken_stream;
    well_formed = (taken_descriptor[63:ADDR_W] == '0) && (taken_descriptor[255:192] == '0)
        && (decoded.count >= 3'd1) && (decoded.count <= 3'(MAX_OFFSETS))
        && (decoded.depth != '0);
    for (int i = 0; i < MAX_OFFSETS; i++) begin
      if (3'(i) < decoded.count && decoded.offsets[i][2:0] != '0) well_formed = 1'b0;
    end
  end

  assign push = taken_valid && enable && well_formed;
  assign dropped = taken_valid && enable && !(well_formed && push_ready);

  sea_fifo #(
      .T    (hint_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!enable),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (decoded),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (queue_count)
  );

endmodule
