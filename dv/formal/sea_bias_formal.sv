module sea_bias_formal
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS = 1,
    // page bits told apart in the proof
    parameter int unsigned PAGE_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic    [      BANKS-1:0]                 lookup_valid,
    input logic    [      BANKS-1:0][ PAGE_BITS-1:0] lookup_page,
    input logic    [      BANKS-1:0][MSHR_IDX_W-1:0] lookup_mshr,
    input logic    [      BANKS-1:0]                 op_ready,
    input logic    [      BANKS-1:0]                 op_done,
    input op_src_e [      BANKS-1:0]                 op_done_source,
    input logic                                      table_read_ready,
    input logic                                      table_data_valid,
    input logic                                      table_data_error,
    input logic                                      table_write_ready,
    input logic                                      table_write_done,
    input logic                                      table_write_done_context,
    input logic                                      host_lookup_valid,
    input logic    [  PAGE_BITS-1:0]                 host_lookup_page,
    input logic    [HOST_SLOT_W-1:0]                 host_lookup_slot,
    input logic                                      acquire_ready,
    input logic                                      bias_grant,
    input logic                                      grant_ack_ready,
    input logic                                      config_write,
    input logic                                      flip_go,
    input logic    [  PAGE_BITS-1:0]                 flip_page,
    input logic                                      flip_target
);

  logic reset_seen = 1'b0;

  sea_bias_bank_if lookup[BANKS] ();
  sea_bank_op_if ops[BANKS] ();
  sea_bias_devmem_if devmem ();
  sea_bias_regs_if regs ();
  sea_err_if errors ();

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign lookup[b].lookup_valid = lookup_valid[b];
    assign lookup[b].lookup_line  = LINE_ADDR_W'({lookup_page[b], LINE_IN_PAGE_W'(0)});
    assign lookup[b].lookup_mshr  = lookup_mshr[b];
    assign ops[b].ready           = op_ready[b];
    assign ops[b].done            = op_done[b];
    assign ops[b].done_source     = op_done_source[b];
    assign ops[b].done_error      = 1'b0;
  end

  // the device window holds the first pages, the table lies above them; table data reaches
  // only the bias answers, which the property does not trust
  assign devmem.table_read_ready         = table_read_ready;
  assign devmem.table_data_valid         = table_data_valid;
  assign devmem.table_data_error         = table_data_error;
  assign devmem.table_data               = '0;
  assign devmem.table_write_ready        = table_write_ready;
  assign devmem.table_write_done         = table_write_done;
  assign devmem.table_write_done_context = table_write_done_context;
  assign devmem.host_lookup_valid        = host_lookup_valid;
  assign devmem.host_lookup_line         = LINE_ADDR_W'({host_lookup_page, LINE_IN_PAGE_W'(0)});
  assign devmem.host_lookup_slot         = host_lookup_slot;
  assign devmem.acquire_ready            = acquire_ready;
  assign devmem.bias_grant               = bias_grant;
  assign devmem.grant_ack_ready          = grant_ack_ready;
  assign regs.dev_window.base            = '0;
  assign regs.dev_window.limit           = PAGE_W'(1 << PAGE_BITS);
  assign regs.bias_base                  = ADDR_W'(1) << (PAGE_OFF_W + PAGE_BITS);
  assign regs.config_write               = config_write;
  assign regs.flip_go                    = flip_go;
  assign regs.flip_page                  = PAGE_W'(flip_page);
  assign regs.flip_target                = flip_target;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  sea_bias #(
      .BANKS(BANKS)
  ) u_bias (
      .clk   (clk),
      .rst_n (rst_n),
      .lookup(lookup),
      .ops   (ops),
      .devmem(devmem),
      .regs  (regs),
      .errors(errors)
  );

  bind sea_bias sea_bias_context_formal_checker u_context_formal_checker (
      .clk(clk),
      .rst_n(rst_n),
      .mark_valid(mark_valid),
      .mark_page(mark_page),
      .check_valid(context_valid & ~{context_request[1].update, context_request[0].update}),
      .check_ready(context_ready),
      // 4'd1 is FLIP_CHECK, the sequencer's state while it waits for its check
      .checking({
        g_context[CONTEXT_HOST].u_flip.state == 4'd1, g_context[CONTEXT_SW].u_flip.state == 4'd1
      })
  );

endmodule
