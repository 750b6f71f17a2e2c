module sea_port_rrob_formal_checker
  import sea_pkg::*;
#(
    parameter  int unsigned SLOTS         = 32,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned SLOT_W        = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                alloc_valid,
    input logic                alloc_ready,
    input logic [  SLOT_W-1:0] alloc_slot,
    input logic [AXI_ID_W-1:0] alloc_id,
    input logic                fill_valid,
    input logic [  SLOT_W-1:0] fill_slot,

    input logic              issue,
    input logic [SLOT_W-1:0] seq_slot,
    input logic              release_valid,
    input logic [SLOT_W-1:0] release_slot,

    input logic                beat_pop,
    input logic [AXI_ID_W-1:0] s_axi_rid
);

  logic [   SLOTS-1:0]               live;
  logic [   SLOTS-1:0][AXI_ID_W-1:0] line_id;
  logic [   SLOTS-1:0][   SLOTS-1:0] older;
  logic [   SLOTS-1:0]               same_id;
  logic [AXI_ID_W-1:0]               beat_id;

  // earlier lines of the same id still waiting
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      same_id[s] = live[s] && line_id[s] == alloc_id
                && !(release_valid && release_slot == SLOT_W'(s));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (release_valid) begin
        live[release_slot] <= 1'b0;
      end
      if (alloc_valid) begin
        live[alloc_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc_valid && alloc_slot == SLOT_W'(s)) begin
        older[s] <= same_id;
      end else if (release_valid) begin
        older[s][release_slot] <= 1'b0;
      end
    end
    if (alloc_valid) begin
      line_id[alloc_slot] <= alloc_id;
    end
    if (issue) begin
      beat_id <= line_id[seq_slot];
    end
  end

  // lines of one id leave in acceptance order
  release_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) !release_valid || older[release_slot] == '0);

  release_of_live_line :
  assert property (@(posedge clk) disable iff (!rst_n) !release_valid || live[release_slot]);

  r_beat_of_its_line :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_pop || s_axi_rid == beat_id);

  // slot contract of the port
  if (ASSUME_INPUTS) begin : g_assume
    alloc_when_ready :
    assume property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_ready);

    fill_of_live_line :
    assume property (@(posedge clk) disable iff (!rst_n) !fill_valid || live[fill_slot]);
  end else begin : g_assert
    alloc_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_ready);

    fill_of_live_line :
    assert property (@(posedge clk) disable iff (!rst_n) !fill_valid || live[fill_slot]);
  end

endmodule
