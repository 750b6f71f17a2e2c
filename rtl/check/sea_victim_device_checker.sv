module sea_victim_device_checker
  import sea_pkg::*;
#(
    parameter int unsigned V = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [           V-1:0] valid,
    input logic [           V-1:0] acked,
    input logic [           V-1:0] device,
    input logic [           V-1:0] release_now,
    input logic                    send_taken,
    input logic [VICTIM_IDX_W-1:0] send_index,
    input logic                    ack_valid,
    input logic [VICTIM_IDX_W-1:0] ack_index,
    input logic                    write_valid,
    input logic                    write_ready,
    input logic                    write_beat,
    input logic [VICTIM_IDX_W-1:0] write_victim,
    input logic [      BEAT_W-1:0] write_data,
    input logic                    write_done,
    input logic [VICTIM_IDX_W-1:0] write_done_victim,
    input logic                    cancel_valid,
    input logic [VICTIM_IDX_W-1:0] cancel_victim
);

  // device memory lines leave through the master, never as DirtyEvict
  no_dirty_evict_of_device_line :
  assert property (@(posedge clk) disable iff (!rst_n) send_taken |-> !device[send_index]);

  no_wb_ack_for_device_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid |-> valid[ack_index] && !device[ack_index]);

  // the entry of a device line is released only after its write's done, written or cancelled
  for (genvar v = 0; v < V; v++) begin : g_entry
    device_entry_held :
    assert property (@(posedge clk) disable iff (!rst_n) release_now[v] && device[v] |-> acked[v]);

    device_ack_from_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        device[v] && valid[v] && !acked[v] |=> !acked[v] || $past(
        write_done && write_done_victim == VICTIM_IDX_W'(v)
    ));
  end

  write_of_device_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> valid[write_victim] && device[write_victim] && !acked[write_victim]);

  write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_ready |=> write_valid && $stable(
      {write_beat, write_victim, write_data}
  ));

  // beat 1 follows beat 0 of the same entry
  write_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_ready && !write_beat |=> !write_valid || (write_beat && $stable(
      write_victim
  )));

  done_of_device_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_done |-> valid[write_done_victim] && device[write_done_victim]);

  cancel_of_device_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid |-> valid[cancel_victim] && device[cancel_victim] && !acked[cancel_victim]);

endmodule
