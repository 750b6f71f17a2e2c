module sea_devmem_checker
  import sea_pkg::*;
#(
    parameter int unsigned BANKS       = 4,
    parameter int unsigned WRITE_SLOTS = 32,
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // bank write beats
    input logic [       BANKS-1:0]                   victim_valid,
    input logic [       BANKS-1:0]                   victim_ready,
    input logic [       BANKS-1:0][VICTIM_IDX_W-1:0] victim_index,
    input logic [       BANKS-1:0]                   victim_beat,
    input logic [       BANKS-1:0]                   victim_done,
    input logic [VICTIM_IDX_W-1:0]                   victim_done_index,

    // master write channels
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [  DEV_AXI_ID_W-1:0] m_axi_awid,
    input logic [        ADDR_W-1:0] m_axi_awaddr,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [DEV_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [DEV_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic [DEV_AXI_USER_W-1:0] m_axi_wuser,
    input logic                      m_axi_bvalid,
    input logic [  DEV_AXI_ID_W-1:0] m_axi_bid,

    // writes in flight and the queue
    input logic [          WRITE_SLOTS-1:0]                  flight_valid,
    input logic [          WRITE_SLOTS-1:0][LINE_ADDR_W-1:0] flight_line,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0]                  count
);

  // master handshakes
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wuser
  ));

  b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> int'(m_axi_bid) < WRITE_SLOTS && flight_valid[m_axi_bid]);

  queue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= QUEUE_DEPTH);

  // one write in flight per line
  for (genvar i = 0; i < WRITE_SLOTS; i++) begin : g_first
    for (genvar j = i + 1; j < WRITE_SLOTS; j++) begin : g_second
      one_write_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(flight_valid[i] && flight_valid[j] && flight_line[i] == flight_line[j]));
    end
  end

  // victim writes accepted and not yet done
  logic [BANKS-1:0][VICTIMS_PER_BANK-1:0] open_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_write <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (victim_done[b]) begin
          open_write[b][victim_done_index] <= 1'b0;
        end
        if (victim_valid[b] && victim_ready[b] && victim_beat[b]) begin
          open_write[b][victim_index[b]] <= 1'b1;
        end
      end
    end
  end

  // the bank sends beat 0 then beat 1 of one victim entry
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    one_done_per_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_done[b] |-> open_write[b][victim_done_index]);

    entry_reused_after_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_valid[b] && victim_ready[b] && victim_beat[b] |->
        !open_write[b][victim_index[b]]);

    beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_valid[b] && !victim_ready[b] |=> victim_valid[b] &&
        $stable(
        victim_beat[b]
    ) && $stable(
        victim_index[b]
    ));

    beat_one_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_valid[b] && victim_ready[b] && !victim_beat[b] |=>
        victim_valid[b] && victim_beat[b] && $stable(
        victim_index[b]
    ));
  end

endmodule
