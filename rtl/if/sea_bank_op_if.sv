// maintenance and flip sequencers to a bank: line operations in, one done pulse per
// operation once its writeback, if any, is acknowledged
interface sea_bank_op_if;
  import sea_pkg::*;

  logic     valid;
  logic     ready;
  line_op_t op;
  // the bank takes a maintenance operation; stated from registers before any offer, and it
  // stays up while a maintenance operation is on offer
  logic     maint_room;

  logic     done;
  op_src_e  done_source;
  // the line held an uncorrectable error and was written back poisoned or dropped
  logic     done_error;

  modport seq(
      output valid,
      output op,
      input ready,
      input maint_room,
      input done,
      input done_source,
      input done_error
  );
  modport bank(
      input valid,
      input op,
      output ready,
      output maint_room,
      output done,
      output done_source,
      output done_error
  );
  modport mon(
      input valid,
      input op,
      input ready,
      input maint_room,
      input done,
      input done_source,
      input done_error
  );
endinterface
