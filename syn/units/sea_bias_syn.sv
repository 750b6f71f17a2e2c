module sea_bias_syn
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [BANKS-1:0] bank_lookup_valid,
    output logic [BANKS-1:0] bank_lookup_ready,
    input logic [BANKS-1:0][LINE_ADDR_W-1:0] bank_lookup_line,
    input logic [BANKS-1:0][MSHR_IDX_W-1:0] bank_lookup_mshr,
    output logic [BANKS-1:0] bank_answer_valid,
    output logic [BANKS-1:0][MSHR_IDX_W-1:0] bank_answer_mshr,
    output logic [BANKS-1:0] bank_answer_device,
    output window_t [BANKS-1:0] bank_dev_window,
    output logic [BANKS-1:0][FLIP_CONTEXTS-1:0] bank_mark_valid,
    output logic [BANKS-1:0][FLIP_CONTEXTS-1:0][PAGE_W-1:0] bank_mark_page,
    output logic [BANKS-1:0][FLIP_CONTEXTS-1:0] bank_pass_home,
    output logic [BANKS-1:0] ops_valid,
    input logic [BANKS-1:0] ops_ready,
    output line_op_t [BANKS-1:0] ops_op,
    input logic [BANKS-1:0] ops_done,
    input op_src_e [BANKS-1:0] ops_done_source,
    input logic [BANKS-1:0] ops_done_error,
    output logic devmem_table_read_valid,
    input logic devmem_table_read_ready,
    output logic [LINE_ADDR_W-1:0] devmem_table_read_line,
    input logic devmem_table_data_valid,
    input logic devmem_table_data_error,
    input logic [LINE_W-1:0] devmem_table_data,
    output logic devmem_table_write_valid,
    input logic devmem_table_write_ready,
    output logic [LINE_ADDR_W-1:0] devmem_table_write_line,
    output logic [TABLE_WORD_IDX_W-1:0] devmem_table_write_word,
    output logic [TABLE_WORD_W-1:0] devmem_table_write_data,
    output logic devmem_table_write_context,
    input logic devmem_table_write_done,
    input logic devmem_table_write_done_context,
    input logic devmem_host_lookup_valid,
    output logic devmem_host_lookup_ready,
    input logic [LINE_ADDR_W-1:0] devmem_host_lookup_line,
    input logic [HOST_SLOT_W-1:0] devmem_host_lookup_slot,
    output logic devmem_host_answer_valid,
    output logic [HOST_SLOT_W-1:0] devmem_host_answer_slot,
    output logic devmem_host_answer_park,
    output logic devmem_flip_release,
    output logic devmem_acquire_valid,
    input logic devmem_acquire_ready,
    output logic [LINE_ADDR_W-1:0] devmem_acquire_line,
    input logic devmem_bias_grant,
    output logic devmem_grant_ack_valid,
    input logic devmem_grant_ack_ready,
    input window_t regs_dev_window,
    input logic [ADDR_W-1:0] regs_bias_base,
    input logic regs_config_write,
    input logic regs_flip_go,
    input logic [PAGE_W-1:0] regs_flip_page,
    input logic regs_flip_target,
    output logic regs_flip_refused,
    output logic regs_flip_busy,
    output logic regs_flip_done,
    output logic regs_flip_failed,
    output logic regs_flip_active,
    output logic regs_bias_hit,
    output logic regs_bias_miss,
    output logic errors_valid,
    output err_report_t errors_err
);

  logic rst_n_delayed;
  logic rst_n_sync;
  sea_bias_bank_if lookup_bus[BANKS] ();
  sea_bank_op_if ops_bus[BANKS] ();
  sea_bias_devmem_if devmem_bus ();
  sea_bias_regs_if regs_bus ();
  sea_err_if errors_bus ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar b = 0; b < BANKS; b++) begin : g_lookup
    assign lookup_bus[b].lookup_valid = bank_lookup_valid[b];
    assign bank_lookup_ready[b]       = lookup_bus[b].lookup_ready;
    assign lookup_bus[b].lookup_line  = bank_lookup_line[b];
    assign lookup_bus[b].lookup_mshr  = bank_lookup_mshr[b];
    assign bank_answer_valid[b]       = lookup_bus[b].answer_valid;
    assign bank_answer_mshr[b]        = lookup_bus[b].answer_mshr;
    assign bank_answer_device[b]      = lookup_bus[b].answer_device;
    assign bank_dev_window[b]         = lookup_bus[b].dev_window;
    assign bank_mark_valid[b]         = lookup_bus[b].mark_valid;
    assign bank_mark_page[b]          = lookup_bus[b].mark_page;
    assign bank_pass_home[b]        = lookup_bus[b].pass_home;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_ops
    assign ops_valid[b]           = ops_bus[b].valid;
    assign ops_bus[b].ready       = ops_ready[b];
    assign ops_op[b]              = ops_bus[b].op;
    assign ops_bus[b].done        = ops_done[b];
    assign ops_bus[b].done_source = ops_done_source[b];
    assign ops_bus[b].done_error  = ops_done_error[b];
  end

  assign devmem_table_read_valid             = devmem_bus.table_read_valid;
  assign devmem_bus.table_read_ready         = devmem_table_read_ready;
  assign devmem_table_read_line              = devmem_bus.table_read_line;
  assign devmem_bus.table_data_valid         = devmem_table_data_valid;
  assign devmem_bus.table_data_error         = devmem_table_data_error;
  assign devmem_bus.table_data               = devmem_table_data;
  assign devmem_table_write_valid            = devmem_bus.table_write_valid;
  assign devmem_bus.table_write_ready        = devmem_table_write_ready;
  assign devmem_table_write_line             = devmem_bus.table_write_line;
  assign devmem_table_write_word             = devmem_bus.table_write_word;
  assign devmem_table_write_data             = devmem_bus.table_write_data;
  assign devmem_table_write_context          = devmem_bus.table_write_context;
  assign devmem_bus.table_write_done         = devmem_table_write_done;
  assign devmem_bus.table_write_done_context = devmem_table_write_done_context;
  assign devmem_bus.host_lookup_valid        = devmem_host_lookup_valid;
  assign devmem_host_lookup_ready            = devmem_bus.host_lookup_ready;
  assign devmem_bus.host_lookup_line         = devmem_host_lookup_line;
  assign devmem_bus.host_lookup_slot         = devmem_host_lookup_slot;
  assign devmem_host_answer_valid            = devmem_bus.host_answer_valid;
  assign devmem_host_answer_slot             = devmem_bus.host_answer_slot;
  assign devmem_host_answer_park             = devmem_bus.host_answer_park;
  assign devmem_flip_release                 = devmem_bus.flip_release;
  assign devmem_acquire_valid                = devmem_bus.acquire_valid;
  assign devmem_bus.acquire_ready            = devmem_acquire_ready;
  assign devmem_acquire_line                 = devmem_bus.acquire_line;
  assign devmem_bus.bias_grant               = devmem_bias_grant;
  assign devmem_grant_ack_valid              = devmem_bus.grant_ack_valid;
  assign devmem_bus.grant_ack_ready          = devmem_grant_ack_ready;

  assign regs_bus.dev_window                 = regs_dev_window;
  assign regs_bus.bias_base                  = regs_bias_base;
  assign regs_bus.config_write               = regs_config_write;
  assign regs_bus.flip_go                    = regs_flip_go;
  assign regs_bus.flip_page                  = regs_flip_page;
  assign regs_bus.flip_target                = regs_flip_target;
  assign regs_flip_refused                   = regs_bus.flip_refused;
  assign regs_flip_busy                      = regs_bus.flip_busy;
  assign regs_flip_done                      = regs_bus.flip_done;
  assign regs_flip_failed                    = regs_bus.flip_failed;
  assign regs_flip_active                    = regs_bus.flip_active;
  assign regs_bias_hit                       = regs_bus.bias_hit;
  assign regs_bias_miss                      = regs_bus.bias_miss;

  assign errors_valid                        = errors_bus.valid;
  assign errors_err                          = errors_bus.err;

  sea_bias #(
      .BANKS(BANKS)
  ) u_bias (
      .clk   (clk),
      .rst_n (rst_n_sync),
      .lookup(lookup_bus),
      .ops   (ops_bus),
      .devmem(devmem_bus),
      .regs  (regs_bus),
      .errors(errors_bus)
  );

endmodule
