module sea_bank_outq
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned BANK_INDEX  = 0,
    localparam int unsigned RSP_COUNT_W = $clog2(RSP_FIFO_DEPTH + 1),
    localparam int unsigned SNP_COUNT_W = $clog2(SNPRSP_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ops admitted ahead of the queues
    input logic            held_port,
    input logic            held_snoop,
    input logic            s1_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the kinds and the s3 snoop are read
    input pipe_op_t        s1_op,
    input logic            s2_valid,
    input pipe_op_t        s2_op,
    input logic            s3_valid,
    input pipe_op_t        s3_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [2:0] stage_valid,
    input data_cmd_t [2:0] stage_cmd,

    // room for admissions and fill answers
    output logic port_room,
    output logic snoop_room,
    output logic fill_rsp_ready,
    output logic fill_snoop_ready,
    input  logic fill_rsp_waiting,
    input  logic fill_snoop_waiting,

    // answers from s6 and the fill path
    input logic                     s6_rsp_valid,
    input logic                     s6_pf_op,
    input rsp_head_t                s6_rsp,
    input logic        [LINE_W-1:0] s6_rsp_data,
    input logic                     fill_rsp_valid,
    input logic                     fill_pf_op,
    input rsp_head_t                fill_rsp,
    input logic        [LINE_W-1:0] fill_rsp_data,
    input logic                     s6_snoop_valid,
    input snoop_head_t              s6_snoop,
    input logic        [LINE_W-1:0] s6_snoop_data,
    input logic                     fill_snoop_valid,
    input snoop_head_t              fill_snoop,
    input logic        [LINE_W-1:0] fill_snoop_data,

    // port responses
    output logic                        rsp_valid,
    input  logic                        rsp_ready,
    output bank_rsp_t                   rsp,
    output logic      [RSP_COUNT_W-1:0] rsp_count,

    // snoop answers and their data
    output logic                           snprsp_valid,
    input  logic                           snprsp_ready,
    output bank_snprsp_t                   snprsp,
    output logic                           snp_data_valid,
    input  logic                           snp_data_ready,
    output d2h_data_t                      snp_data,
    output logic         [SNP_COUNT_W-1:0] snp_count,

    // snoops to retry after a tag repair
    input  logic     snoop_retry_push,
    output logic     snoop_retry_valid,
    input  logic     retry_take,
    output h2d_snp_t snoop_retry_head,

    // scrubs
    input  logic   s6_scrub,
    input  scrub_t s6_scrub_entry,
    output logic   scrub_valid,
    input  logic   scrub_take,
    output scrub_t scrub_head,

    // error reports
    input  logic        stray_rsp,
    input  logic        stray_data,
    input  logic        fill_err_valid,
    input  err_report_t fill_err,
    input  logic        s3_err_valid,
    input  err_report_t s3_err,
    input  logic        s6_err_valid,
    input  err_report_t s6_err,
    output logic        err_valid,
    output err_report_t err,
    output logic        err_lost
);

  logic [                         3:0] port_in_flight;
  logic [                         3:0] snoops_in_flight;
  logic                                fill_starved_q;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic                                snoop_retry_room;
  // verilator lint_on UNUSEDSIGNAL
  logic                                scrub_ready;
  logic [$clog2(ERR_FIFO_DEPTH+1)-1:0] err_count;

  // room in the output queues for everything already admitted
  always_comb begin
    port_in_flight   = 4'(held_port);
    snoops_in_flight = 4'(held_snoop);
    if (s1_valid && s1_op.kind == OP_PORT) port_in_flight = port_in_flight + 1'b1;
    if (s2_valid && s2_op.kind == OP_PORT) port_in_flight = port_in_flight + 1'b1;
    if (s3_valid && s3_op.kind == OP_PORT) port_in_flight = port_in_flight + 1'b1;
    if (s1_valid && s1_op.kind == OP_SNOOP) snoops_in_flight = snoops_in_flight + 1'b1;
    if (s2_valid && s2_op.kind == OP_SNOOP) snoops_in_flight = snoops_in_flight + 1'b1;
    if (s3_valid && s3_op.kind == OP_SNOOP) snoops_in_flight = snoops_in_flight + 1'b1;
    for (int unsigned s = 0; s < 3; s++) begin
      if (stage_valid[s] && stage_cmd[s].dop inside {DOP_LOAD, DOP_STORE, DOP_RMW, DOP_RESPOND}) begin
        port_in_flight = port_in_flight + 1'b1;
      end
      if (stage_valid[s] && stage_cmd[s].dop == DOP_SNOOP)
        snoops_in_flight = snoops_in_flight + 1'b1;
    end
  end

  // the queues take one line a cycle and s6 writes first; a fill answer that could not be
  // written stops new admissions until the ones in flight have drained
  assign port_room = 32'(rsp_count) + 32'(port_in_flight) + 2 <= RSP_FIFO_DEPTH && !fill_starved_q;
  assign snoop_room = 32'(snp_count) + 32'(snoops_in_flight) + 2 <= SNPRSP_FIFO_DEPTH
                      && !fill_starved_q;
  assign fill_rsp_ready = 32'(rsp_count) + 32'(port_in_flight) + 1 <= RSP_FIFO_DEPTH
                          && !s6_rsp_valid;
  assign fill_snoop_ready = 32'(snp_count) + 32'(snoops_in_flight) + 1 <= SNPRSP_FIFO_DEPTH
                            && !s6_snoop_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_starved_q <= 1'b0;
    else
      fill_starved_q <= (fill_rsp_waiting && s6_rsp_valid)
                           || (fill_snoop_waiting && s6_snoop_valid);
  end

  // snoops to retry after a tag repair
  sea_fifo #(
      .T    (h2d_snp_t),
      .DEPTH(SNOOP_RETRY_DEPTH)
  ) u_snoop_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (snoop_retry_push),
      .in_ready (snoop_retry_room),
      .in_data  (s3_op.snp),
      .out_valid(snoop_retry_valid),
      .out_ready(retry_take),
      .out_data (snoop_retry_head),
      // verilator lint_off PINCONNECTEMPTY
      // at most six snoops are in the pipeline, so the queue never fills
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // scrubs are dropped while the queue is full; the next read finds the error again
  sea_fifo #(
      .T    (scrub_t),
      .DEPTH(SCRUB_QUEUE_DEPTH)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s6_scrub && scrub_ready),
      .in_ready (scrub_ready),
      .in_data  (s6_scrub_entry),
      .out_valid(scrub_valid),
      .out_ready(scrub_take),
      .out_data (scrub_head),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed, pushes look at in_ready
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  sea_bank_rsp_queue #(
      .DEPTH(RSP_FIFO_DEPTH)
  ) u_rsp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((s6_rsp_valid && !s6_pf_op) || (fill_rsp_valid && !fill_pf_op)),
      .in_head  (s6_rsp_valid ? s6_rsp : fill_rsp),
      .in_data  (s6_rsp_valid ? s6_rsp_data : fill_rsp_data),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_rsp  (rsp),
      .count    (rsp_count)
  );

  sea_bank_snoop_queue #(
      .DEPTH(SNPRSP_FIFO_DEPTH)
  ) u_snoop_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (s6_snoop_valid || fill_snoop_valid),
      .in_head   (s6_snoop_valid ? s6_snoop : fill_snoop),
      .in_data   (s6_snoop_valid ? s6_snoop_data : fill_snoop_data),
      .head_valid(snprsp_valid),
      .head_ready(snprsp_ready),
      .head      (snprsp),
      .data_valid(snp_data_valid),
      .data_ready(snp_data_ready),
      .data      (snp_data),
      .count     (snp_count)
  );

  // error reports beyond the queue's room are dropped
  localparam int unsigned ERR_SOURCES = 5;

  logic        [ERR_SOURCES-1:0] err_raw_valid;
  logic        [ERR_SOURCES-1:0] err_in_valid;
  logic                          err_out_valid;
  err_report_t                   err_out;
  logic        [ERR_SOURCES-1:0] err_room;
  err_report_t [ERR_SOURCES-1:0] err_in;
  err_report_t                   stray_err;

  always_comb begin
    stray_err      = '0;
    stray_err.kind = ERR_PROTOCOL;
    stray_err.bank = BANK_IDX_W'(BANK_INDEX);
  end

  always_comb begin
    err_room = '0;
    for (int unsigned i = 0; i < ERR_SOURCES; i++) begin
      err_room[i] = 32'(err_count) + i + 1 <= ERR_FIFO_DEPTH;
    end
    err_raw_valid = {stray_data, stray_rsp, fill_err_valid, s3_err_valid, s6_err_valid};
    err_in_valid  = err_raw_valid;
    err_in        = {stray_err, stray_err, fill_err, s3_err, s6_err};
    for (int unsigned i = 0; i < ERR_SOURCES; i++) begin
      int unsigned earlier;
      earlier = 0;
      for (int unsigned j = 0; j < i; j++) earlier += int'(err_in_valid[j]);
      if (err_in_valid[i] && !err_room[earlier]) err_in_valid[i] = 1'b0;
    end
  end

  sea_bank_merge_fifo #(
      .T     (err_report_t),
      .DEPTH (ERR_FIFO_DEPTH),
      .INPUTS(ERR_SOURCES)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_in_valid),
      .in_data  (err_in),
      .out_valid(err_out_valid),
      .out_ready(1'b1),
      .out_data (err_out),
      .count    (err_count)
  );

  // reports leave through a register, and so does the pulse of a report dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_lost  <= 1'b0;
    end else begin
      err_valid <= err_out_valid;
      err_lost  <= err_raw_valid != err_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    err <= err_out;
  end

endmodule
