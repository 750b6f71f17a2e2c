module sea_pf_walker_syn
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned PORTS   = 4,
    parameter int unsigned BANKS   = 4,
    parameter int unsigned WALKERS = 4
) (
    input logic clk,
    input logic rst_n,

    // hints from the ports
    input  logic [PORTS-1:0]                  hint_valid,
    input  logic [PORTS-1:0][     HINT_W-1:0] hint_descriptor,
    input  logic [PORTS-1:0][STREAM_ID_W-1:0] hint_stream,
    output logic [PORTS-1:0]                  hint_ready,

    // probes into the banks and their answers
    output logic    [BANKS-1:0] probe_valid,
    output probe_t  [BANKS-1:0] probe,
    input  logic    [BANKS-1:0] probe_ready,
    input  logic    [BANKS-1:0] answer_valid,
    input  answer_t [BANKS-1:0] answer,
    output logic    [BANKS-1:0] answer_ready,

    // prefetches into the banks
    output logic    [BANKS-1:0] pf_valid,
    output pf_req_t [BANKS-1:0] pf_req,
    input  logic    [BANKS-1:0] pf_ready,

    // first uses reported by the stride unit
    input logic                   use_valid,
    input logic [STREAM_ID_W-1:0] use_stream,
    input logic [LINE_ADDR_W-1:0] use_line,

    input  pf_ctrl_t                  ctrl_fields,
    output pf_count_t                 ctrl_count,
    output logic      [LATENCY_W-1:0] ctrl_latency
);

  logic rst_n_delayed;
  logic rst_n_sync;

  sea_pf_hint_if hint[PORTS] ();
  sea_pf_probe_if probe_bus[BANKS] ();
  sea_pf_answer_if answer_bus[BANKS] ();
  sea_pf_req_if pf[BANKS] ();
  sea_pf_use_if use_in ();
  sea_pf_ctrl_if ctrl ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign hint[p].valid      = hint_valid[p];
    assign hint[p].descriptor = hint_descriptor[p];
    assign hint[p].stream     = hint_stream[p];
    assign hint_ready[p]      = hint[p].ready;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign probe_valid[b]       = probe_bus[b].valid;
    assign probe[b]             = probe_bus[b].probe;
    assign probe_bus[b].ready   = probe_ready[b];
    assign answer_bus[b].valid  = answer_valid[b];
    assign answer_bus[b].answer = answer[b];
    assign answer_ready[b]      = answer_bus[b].ready;
    assign pf_valid[b]          = pf[b].valid;
    assign pf_req[b]            = pf[b].req;
    assign pf[b].ready          = pf_ready[b];
  end

  assign use_in.valid  = use_valid;
  assign use_in.stream = use_stream;
  assign use_in.line   = use_line;
  assign ctrl.fields   = ctrl_fields;
  assign ctrl_count    = ctrl.count;
  assign ctrl_latency  = ctrl.latency;

  sea_pf_walker #(
      .PORTS  (PORTS),
      .BANKS  (BANKS),
      .WALKERS(WALKERS)
  ) u_pf_walker (
      .clk   (clk),
      .rst_n (rst_n_sync),
      .hint  (hint),
      .probe (probe_bus),
      .answer(answer_bus),
      .pf    (pf),
      .use_in(use_in),
      .ctrl  (ctrl)
  );

endmodule
