module sea_fill_buf_checker
  import sea_pkg::*;
#(
    parameter  int unsigned FILLS   = 8,
    localparam int unsigned INDEX_W = $clog2(FILLS)
) (
    input logic clk,
    input logic rst_n,

    input logic  [  FILLS-1:0] valid,
    input logic  [  FILLS-1:0] parked,
    input logic  [  FILLS-1:0] pick_ready,
    input logic                active,
    input logic  [INDEX_W-1:0] active_index,
    input logic                loaded,
    input logic                pick_read,
    input logic  [INDEX_W-1:0] pick_index,
    input logic                perform,
    input logic                snoop_done,
    input logic                take_next,
    input logic                finish,
    input logic  [INDEX_W-1:0] finish_index,
    input logic                install_valid,
    input logic  [INDEX_W-1:0] install_index,
    input logic                install_ready,
    input logic                install_grant,
    input mesi_e               install_state,
    input logic                detached,
    input logic                restore
);

  logic [INDEX_W-1:0] pick_index_q;

  // an install is offered for a ready entry, either the active one, which performs nothing
  // meanwhile, or one that has handed the engine on
  assert_install_of_ready_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> valid[install_index] && install_ready && install_state != MESI_I);
  assert_attached_install_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && !detached |-> active && active_index == install_index && !perform
                                     && !snoop_done);
  assert_detached_install_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && detached |-> !(active && active_index == install_index));
  assert_offer_or_restore :
  assert property (@(posedge clk) disable iff (!rst_n) !(install_valid && restore));

  // a granted install finishes its entry, with no snoop left parked in it
  assert_install_finishes :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install_grant |-> finish && finish_index == install_index
                                         && !parked[install_index]);

  // the next entry is one outside the engine and the offer, and starts from the line ram
  assert_pick_other_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_next |-> pick_read && pick_ready[pick_index]);

  always_ff @(posedge clk) pick_index_q <= pick_index;

  assert_next_entry_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_next |=> active && !loaded && active_index == pick_index_q);

endmodule
