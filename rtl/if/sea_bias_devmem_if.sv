// bias unit and device memory unit (d build): bias table reads and writes over the
// master, bias decisions for host requests, and the bias handshake with the home
interface sea_bias_devmem_if;
  import sea_pkg::*;
  import sea_devmem_pkg::*;

  // table line reads, answered in order
  logic                        table_read_valid;
  logic                        table_read_ready;
  logic [     LINE_ADDR_W-1:0] table_read_line;
  logic                        table_data_valid;
  logic                        table_data_error;
  logic [          LINE_W-1:0] table_data;

  // table word writes, one done per write after its write response
  logic                        table_write_valid;
  logic                        table_write_ready;
  logic [     LINE_ADDR_W-1:0] table_write_line;
  logic [TABLE_WORD_IDX_W-1:0] table_write_word;
  logic [    TABLE_WORD_W-1:0] table_write_data;
  logic                        table_write_context;
  logic                        table_write_done;
  logic                        table_write_done_context;

  // bias decision for a host request, answered by queue slot
  logic                        host_lookup_valid;
  logic                        host_lookup_ready;
  logic [     LINE_ADDR_W-1:0] host_lookup_line;
  logic [     HOST_SLOT_W-1:0] host_lookup_slot;
  logic                        host_answer_valid;
  logic [     HOST_SLOT_W-1:0] host_answer_slot;
  logic                        host_answer_park;
  // a flip ended: parked requests decide again
  logic                        flip_release;

  // BiasAcquire, BiasGrant and BiasGrantAck
  logic                        acquire_valid;
  logic                        acquire_ready;
  logic [     LINE_ADDR_W-1:0] acquire_line;
  logic                        bias_grant;
  logic                        grant_ack_valid;
  logic                        grant_ack_ready;

  modport bias(
      output table_read_valid,
      input table_read_ready,
      output table_read_line,
      input table_data_valid,
      input table_data_error,
      input table_data,
      output table_write_valid,
      input table_write_ready,
      output table_write_line,
      output table_write_word,
      output table_write_data,
      output table_write_context,
      input table_write_done,
      input table_write_done_context,
      input host_lookup_valid,
      output host_lookup_ready,
      input host_lookup_line,
      input host_lookup_slot,
      output host_answer_valid,
      output host_answer_slot,
      output host_answer_park,
      output flip_release,
      output acquire_valid,
      input acquire_ready,
      output acquire_line,
      input bias_grant,
      output grant_ack_valid,
      input grant_ack_ready
  );
  modport devmem(
      input table_read_valid,
      output table_read_ready,
      input table_read_line,
      output table_data_valid,
      output table_data_error,
      output table_data,
      input table_write_valid,
      output table_write_ready,
      input table_write_line,
      input table_write_word,
      input table_write_data,
      input table_write_context,
      output table_write_done,
      output table_write_done_context,
      output host_lookup_valid,
      input host_lookup_ready,
      output host_lookup_line,
      output host_lookup_slot,
      input host_answer_valid,
      input host_answer_slot,
      input host_answer_park,
      input flip_release,
      input acquire_valid,
      output acquire_ready,
      input acquire_line,
      output bias_grant,
      input grant_ack_valid,
      output grant_ack_ready
  );
endinterface
