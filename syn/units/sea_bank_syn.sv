module sea_bank_syn
  import sea_pkg::*;
  import sea_pf_pkg::*;
#(
    parameter int unsigned CAPACITY   = 512 * 1024,
    parameter int unsigned WAYS       = 8,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned MSHRS      = 96,
    parameter bit          DEVICE_MEM = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // port requests and responses
    input  logic      req_valid,
    input  bank_req_t req_req,
    output logic      req_ready,
    output logic      rsp_valid,
    output bank_rsp_t rsp_rsp,
    input  logic      rsp_ready,

    // link requests, responses and grant data
    output logic                    lreq_valid,
    output bank_lreq_t              lreq_req,
    input  logic                    lreq_ready,
    input  logic                    lrsp_rsp_valid,
    input  h2d_rsp_t                lrsp_rsp,
    input  logic                    lrsp_data_valid,
    input  link_tag_t               lrsp_data_tag,
    input  logic                    lrsp_data_beat,
    input  logic                    lrsp_data_poison,
    input  logic       [BEAT_W-1:0] lrsp_data,

    // snoops, their answers and their data
    input  logic         snp_snp_valid,
    input  h2d_snp_t     snp_snp,
    output logic         snp_snp_ready,
    output logic         snp_rsp_valid,
    output bank_snprsp_t snp_rsp,
    input  logic         snp_rsp_ready,
    output logic         snp_data_valid,
    output d2h_data_t    snp_data_beat,
    input  logic         snp_data_ready,
    output logic         wb_data_valid,
    output d2h_data_t    wb_data_beat,
    input  logic         wb_data_ready,

    // registers
    input  inj_cfg_t                     ctrl_inj,
    output logic                         ctrl_inj_done,
    output logic                         ctrl_err_valid,
    output err_report_t                  ctrl_err,
    output logic                         ctrl_err_lost,
    output bank_events_t                 ctrl_events,
    output logic                         ctrl_sweep_done,
    output logic         [SET_IDX_W-1:0] ctrl_sweep_set,

    // line operations
    input  logic     op_valid,
    input  line_op_t op_op,
    output logic     op_ready,
    output logic     op_done,
    output op_src_e  op_done_source,
    output logic     op_done_error,

    // device memory
    output logic                    devmem_rd_valid,
    input  logic                    devmem_rd_ready,
    output logic [ LINE_ADDR_W-1:0] devmem_rd_line,
    output logic [  MSHR_IDX_W-1:0] devmem_rd_mshr,
    input  logic                    devmem_fill_valid,
    output logic                    devmem_fill_ready,
    input  logic                    devmem_fill_beat,
    input  logic [  MSHR_IDX_W-1:0] devmem_fill_mshr,
    input  logic                    devmem_fill_poison,
    input  logic [      BEAT_W-1:0] devmem_fill_data,
    output logic                    devmem_wr_valid,
    input  logic                    devmem_wr_ready,
    output logic [ LINE_ADDR_W-1:0] devmem_wr_line,
    output logic [VICTIM_IDX_W-1:0] devmem_wr_victim,
    output logic                    devmem_wr_beat,
    output logic                    devmem_wr_poison,
    output logic [      BEAT_W-1:0] devmem_wr_data,
    output logic                    devmem_cancel_valid,
    output logic [VICTIM_IDX_W-1:0] devmem_cancel_victim,
    input  logic                    devmem_wr_done,
    input  logic [VICTIM_IDX_W-1:0] devmem_wr_done_victim,
    input  logic                    devmem_wr_done_cancelled,

    // bias
    output logic                                                    bias_lookup_valid,
    input  logic                                                    bias_lookup_ready,
    output logic    [                  LINE_ADDR_W-1:0]             bias_lookup_line,
    output logic    [                   MSHR_IDX_W-1:0]             bias_lookup_mshr,
    input  logic                                                    bias_answer_valid,
    input  logic    [                   MSHR_IDX_W-1:0]             bias_answer_mshr,
    input  logic                                                    bias_answer_device,
    input  window_t                                                 bias_dev_window,
    input  logic    [sea_devmem_pkg::FLIP_CONTEXTS-1:0]             bias_mark_valid,
    input  logic    [sea_devmem_pkg::FLIP_CONTEXTS-1:0][PAGE_W-1:0] bias_mark_page,

    // prefetch units
    input  pf_ctrl_t                 pf_fields,
    input  logic                     stride_pf_valid,
    input  pf_req_t                  stride_pf_req,
    output logic                     stride_pf_ready,
    input  logic                     walker_pf_valid,
    input  pf_req_t                  walker_pf_req,
    output logic                     walker_pf_ready,
    input  logic                     probe_valid,
    input  probe_t                   probe_probe,
    output logic                     probe_ready,
    output logic                     answer_valid,
    output answer_t                  answer_answer,
    input  logic                     answer_ready,
    output logic                     train_valid,
    output train_t                   train_train,
    output logic                     train_issued,
    output logic                     train_hidden_valid,
    output logic     [  CYCLE_W-1:0] train_hidden_cycles,
    output logic                     train_latency_valid,
    output logic     [LATENCY_W-1:0] train_latency_cycles,
    output logic                     train_used,
    output logic                     train_late,
    output logic                     train_unused,
    output logic                     train_demand_miss,
    output logic     [          2:0] train_dropped
);

  logic rst_n_delayed;
  logic rst_n_sync;

  sea_req_if req ();
  sea_rsp_if rsp ();
  sea_lreq_if lreq ();
  sea_lrsp_if lrsp ();
  sea_snp_if snp ();
  sea_ldata_if snp_data ();
  sea_ldata_if wb_data ();
  sea_bank_ctrl_if ctrl ();
  sea_bank_op_if op ();
  sea_devmem_bank_if devmem ();
  sea_bias_bank_if bias ();
  sea_pf_req_if stride_pf ();
  sea_pf_req_if walker_pf ();
  sea_pf_probe_if probe ();
  sea_pf_answer_if answer ();
  sea_train_if train ();

  // reset as the top level synchronizes it, so the reset paths are excluded the same way
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  // port side
  assign req.valid = req_valid;
  assign req.req = req_req;
  assign req_ready = req.ready;
  assign rsp_valid = rsp.valid;
  assign rsp_rsp = rsp.rsp;
  assign rsp.ready = rsp_ready;

  // link side
  assign lreq_valid = lreq.valid;
  assign lreq_req = lreq.req;
  assign lreq.ready = lreq_ready;
  assign lrsp.rsp_valid = lrsp_rsp_valid;
  assign lrsp.rsp = lrsp_rsp;
  assign lrsp.data_valid = lrsp_data_valid;
  assign lrsp.data_tag = lrsp_data_tag;
  assign lrsp.data_beat = lrsp_data_beat;
  assign lrsp.data_poison = lrsp_data_poison;
  assign lrsp.data = lrsp_data;
  assign snp.snp_valid = snp_snp_valid;
  assign snp.snp = snp_snp;
  assign snp_snp_ready = snp.snp_ready;
  assign snp_rsp_valid = snp.rsp_valid;
  assign snp_rsp = snp.rsp;
  assign snp.rsp_ready = snp_rsp_ready;
  assign snp_data_valid = snp_data.valid;
  assign snp_data_beat = snp_data.beat;
  assign snp_data.ready = snp_data_ready;
  assign wb_data_valid = wb_data.valid;
  assign wb_data_beat = wb_data.beat;
  assign wb_data.ready = wb_data_ready;

  // registers and line operations
  assign ctrl.inj = ctrl_inj;
  assign ctrl_inj_done = ctrl.inj_done;
  assign ctrl_err_valid = ctrl.err_valid;
  assign ctrl_err = ctrl.err;
  assign ctrl_err_lost = ctrl.err_lost;
  assign ctrl_events = ctrl.events;
  assign ctrl_sweep_done = ctrl.sweep_done;
  assign ctrl_sweep_set = ctrl.sweep_set;
  assign op.valid = op_valid;
  assign op.op = op_op;
  assign op_ready = op.ready;
  assign op_done = op.done;
  assign op_done_source = op.done_source;
  assign op_done_error = op.done_error;

  // device memory and bias
  assign devmem_rd_valid = devmem.rd_valid;
  assign devmem.rd_ready = devmem_rd_ready;
  assign devmem_rd_line = devmem.rd_line;
  assign devmem_rd_mshr = devmem.rd_mshr;
  assign devmem.fill_valid = devmem_fill_valid;
  assign devmem_fill_ready = devmem.fill_ready;
  assign devmem.fill_beat = devmem_fill_beat;
  assign devmem.fill_mshr = devmem_fill_mshr;
  assign devmem.fill_poison = devmem_fill_poison;
  assign devmem.fill_data = devmem_fill_data;
  assign devmem_wr_valid = devmem.wr_valid;
  assign devmem.wr_ready = devmem_wr_ready;
  assign devmem_wr_line = devmem.wr_line;
  assign devmem_wr_victim = devmem.wr_victim;
  assign devmem_wr_beat = devmem.wr_beat;
  assign devmem_wr_poison = devmem.wr_poison;
  assign devmem_wr_data = devmem.wr_data;
  assign devmem_cancel_valid = devmem.cancel_valid;
  assign devmem_cancel_victim = devmem.cancel_victim;
  assign devmem.wr_done = devmem_wr_done;
  assign devmem.wr_done_victim = devmem_wr_done_victim;
  assign devmem.wr_done_cancelled = devmem_wr_done_cancelled;
  assign bias_lookup_valid = bias.lookup_valid;
  assign bias.lookup_ready = bias_lookup_ready;
  assign bias_lookup_line = bias.lookup_line;
  assign bias_lookup_mshr = bias.lookup_mshr;
  assign bias.answer_valid = bias_answer_valid;
  assign bias.answer_mshr = bias_answer_mshr;
  assign bias.answer_device = bias_answer_device;
  assign bias.dev_window = bias_dev_window;
  assign bias.mark_valid = bias_mark_valid;
  assign bias.mark_page = bias_mark_page;

  // prefetch units
  assign stride_pf.valid = stride_pf_valid;
  assign stride_pf.req = stride_pf_req;
  assign stride_pf_ready = stride_pf.ready;
  assign walker_pf.valid = walker_pf_valid;
  assign walker_pf.req = walker_pf_req;
  assign walker_pf_ready = walker_pf.ready;
  assign probe.valid = probe_valid;
  assign probe.probe = probe_probe;
  assign probe_ready = probe.ready;
  assign answer_valid = answer.valid;
  assign answer_answer = answer.answer;
  assign answer.ready = answer_ready;
  assign train_valid = train.valid;
  assign train_train = train.train;
  assign train_issued = train.issued;
  assign train_hidden_valid = train.hidden_valid;
  assign train_hidden_cycles = train.hidden_cycles;
  assign train_latency_valid = train.latency_valid;
  assign train_latency_cycles = train.latency_cycles;
  assign train_used = train.used;
  assign train_late = train.late;
  assign train_unused = train.unused;
  assign train_demand_miss = train.demand_miss;
  assign train_dropped = train.dropped;

  sea_bank #(
      .BANK_INDEX(0),
      .CAPACITY  (CAPACITY),
      .WAYS      (WAYS),
      .BANKS     (BANKS),
      .MSHRS     (MSHRS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .req      (req),
      .rsp      (rsp),
      .lreq     (lreq),
      .lrsp     (lrsp),
      .snp      (snp),
      .snp_data (snp_data),
      .wb_data  (wb_data),
      .ctrl     (ctrl),
      .op       (op),
      .devmem   (devmem),
      .bias     (bias),
      .pf_fields(pf_fields),
      .stride_pf(stride_pf),
      .walker_pf(walker_pf),
      .probe    (probe),
      .answer   (answer),
      .train    (train)
  );

endmodule
