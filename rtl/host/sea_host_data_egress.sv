module sea_host_data_egress
  import sea_pkg::*;
#(
    parameter  int unsigned BANKS       = 4,
    parameter  bit          DEVICE_MEM  = 1'b0,
    localparam int unsigned DATA_CNT_W  = $clog2(D2H_DATA_CREDITS + 1),
    localparam int unsigned BANK_SEL_W  = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned DATA_KIND_W = $bits(d2h_data_kind_e)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    // snoop data beats of the banks
    input  logic      [BANKS-1:0] snoop_valid,
    output logic      [BANKS-1:0] snoop_ready,
    input  d2h_data_t             snoop_beat [BANKS],

    // writeback beats of the banks
    input  logic      [BANKS-1:0] writeback_valid,
    output logic      [BANKS-1:0] writeback_ready,
    input  d2h_data_t             writeback_beat [BANKS],

    // host read data beats, d build
    input  logic      host_valid,
    output logic      host_ready,
    input  d2h_data_t host_beat,

    // link, device to host data
    output logic                   d2h_data_valid,
    output logic [DATA_KIND_W-1:0] d2h_data_kind,
    output logic [ LINK_TAG_W-1:0] d2h_data_tag,
    output logic                   d2h_data_beat,
    output logic                   d2h_data_poison,
    output logic [     BEAT_W-1:0] d2h_data_data,
    input  logic                   d2h_data_credit,

    // last beat of a snoop answer taken this cycle
    output logic                snoop_last_sent,
    output logic [SNP_ID_W-1:0] snoop_last_id,

    // credit state
    output logic [DATA_CNT_W-1:0] data_credits
);

  logic                       data_available;

  logic      [     BANKS-1:0] snoop_grant;
  logic                       snoop_any;
  logic      [     BANKS-1:0] writeback_grant;
  logic                       writeback_any;
  logic                       host_any;
  logic                       host_turn;
  logic                       pick_host;
  logic                       send;
  logic                       send_snoop;
  logic                       send_other;
  d2h_data_t                  snoop_chosen;
  d2h_data_t                  writeback_chosen;
  d2h_data_t                  chosen;

  // grant indices are not needed, the muxes take the one-hot grants
  // verilator lint_off UNUSEDSIGNAL
  logic      [BANK_SEL_W-1:0] snoop_index;
  logic      [BANK_SEL_W-1:0] writeback_index;
  // verilator lint_on UNUSEDSIGNAL

  // one credit per beat, zero until the home returns them
  sea_credit_counter #(
      .MAX(D2H_DATA_CREDITS)
  ) u_data_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value('0),
      .spend     (send),
      .give      (d2h_data_credit && link_up),
      .count     (data_credits),
      .available (data_available)
  );

  // snoop data first, over every bank
  sea_rr_arb #(
      .N(BANKS)
  ) u_snoop_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (snoop_valid),
      .advance    (send_snoop),
      .grant      (snoop_grant),
      .grant_index(snoop_index),
      .grant_valid(snoop_any)
  );

  // then writebacks and host read data in turn
  sea_rr_arb #(
      .N(BANKS)
  ) u_writeback_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (writeback_valid),
      .advance    (send_other && !pick_host),
      .grant      (writeback_grant),
      .grant_index(writeback_index),
      .grant_valid(writeback_any)
  );

  assign host_any  = DEVICE_MEM && host_valid;
  assign pick_host = host_any && (host_turn || !writeback_any);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_turn <= 1'b0;
    end else if (send_other) begin
      host_turn <= !pick_host;
    end
  end

  assign send = link_up && data_available && (snoop_any || writeback_any || host_any);
  assign send_snoop = send && snoop_any;
  assign send_other = send && !snoop_any;

  assign snoop_ready = send_snoop ? snoop_grant : '0;
  assign writeback_ready = (send_other && !pick_host) ? writeback_grant : '0;
  assign host_ready = send_other && pick_host;

  // one-hot muxes
  always_comb begin
    snoop_chosen     = '0;
    writeback_chosen = '0;
    for (int b = 0; b < BANKS; b++) begin
      snoop_chosen |= snoop_grant[b] ? snoop_beat[b] : '0;
      writeback_chosen |= writeback_grant[b] ? writeback_beat[b] : '0;
    end
  end

  assign chosen = snoop_any ? snoop_chosen : (pick_host ? host_beat : writeback_chosen);

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2h_data_valid <= 1'b0;
    end else begin
      d2h_data_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      d2h_data_kind   <= chosen.kind;
      d2h_data_tag    <= chosen.tag;
      d2h_data_beat   <= chosen.beat;
      d2h_data_poison <= chosen.poison;
      d2h_data_data   <= chosen.data;
    end
  end

  assign snoop_last_sent = send_snoop && snoop_chosen.beat;
  assign snoop_last_id   = snoop_chosen.tag[SNP_ID_W-1:0];

endmodule
