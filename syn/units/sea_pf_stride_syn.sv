module sea_pf_stride_syn
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned BANKS          = 4,
    parameter int unsigned STRIDE_ENGINES = 16
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic      [      BANKS-1:0]                train_valid,
    input  train_t    [      BANKS-1:0]                train_event,
    input  logic      [      BANKS-1:0]                train_issued,
    input  logic      [      BANKS-1:0]                train_hidden_valid,
    input  logic      [      BANKS-1:0][  CYCLE_W-1:0] train_hidden_cycles,
    input  logic      [      BANKS-1:0]                train_latency_valid,
    input  logic      [      BANKS-1:0][LATENCY_W-1:0] train_latency_cycles,
    output logic      [      BANKS-1:0]                pf_valid,
    output pf_req_t   [      BANKS-1:0]                pf_req,
    input  logic      [      BANKS-1:0]                pf_ready,
    output logic                                       use_valid,
    output logic      [STREAM_ID_W-1:0]                use_stream,
    output logic      [LINE_ADDR_W-1:0]                use_line,
    input  pf_ctrl_t                                   ctrl_fields,
    output pf_count_t                                  ctrl_count,
    output logic      [  LATENCY_W-1:0]                ctrl_latency
);

  logic rst_n_delayed;
  logic rst_n_sync;

  sea_train_if train[BANKS] ();
  sea_pf_req_if pf[BANKS] ();
  sea_pf_use_if use_out ();
  sea_pf_ctrl_if ctrl ();

  // reset as the top level synchronizes it, so the reset paths are excluded the same way
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign train[b].valid          = train_valid[b];
    assign train[b].train          = train_event[b];
    assign train[b].issued         = train_issued[b];
    assign train[b].hidden_valid   = train_hidden_valid[b];
    assign train[b].hidden_cycles  = train_hidden_cycles[b];
    assign train[b].latency_valid  = train_latency_valid[b];
    assign train[b].latency_cycles = train_latency_cycles[b];
    assign pf_valid[b]             = pf[b].valid;
    assign pf_req[b]               = pf[b].req;
    assign pf[b].ready             = pf_ready[b];
  end

  assign use_valid    = use_out.valid;
  assign use_stream   = use_out.stream;
  assign use_line     = use_out.line;
  assign ctrl.fields  = ctrl_fields;
  assign ctrl_count   = ctrl.count;
  assign ctrl_latency = ctrl.latency;

  sea_pf_stride #(
      .BANKS         (BANKS),
      .STRIDE_ENGINES(STRIDE_ENGINES)
  ) u_pf_stride (
      .clk    (clk),
      .rst_n  (rst_n_sync),
      .train  (train),
      .pf     (pf),
      .use_out(use_out),
      .ctrl   (ctrl)
  );

endmodule
