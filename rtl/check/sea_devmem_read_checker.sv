module sea_devmem_read_checker
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS       = 4,
    parameter int unsigned READ_SLOTS  = 32,
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [DEV_AXI_ID_W-1:0] m_axi_arid,
    input logic [      ADDR_W-1:0] m_axi_araddr,
    input logic                    m_axi_rvalid,
    input logic [DEV_AXI_ID_W-1:0] m_axi_rid,

    // reads offered by the banks and the host request unit
    input logic [BANKS-1:0]                  fill_read_valid,
    input logic [BANKS-1:0]                  fill_read_ready,
    input logic [BANKS-1:0][LINE_ADDR_W-1:0] fill_read_line,
    input logic [BANKS-1:0][ MSHR_IDX_W-1:0] fill_read_mshr,
    input logic                              host_read_valid,
    input logic                              host_read_ready,
    input logic [LINE_ADDR_W-1:0]            host_read_line,
    input logic [ HOST_TAG_W-1:0]            host_read_tag,
    input logic [HOST_SLOT_W-1:0]            host_read_slot,

    input logic      host_data_valid,
    input logic      host_data_ready,
    input d2h_data_t host_data,

    input logic [           READ_SLOTS-1:0] flight_valid,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] count,
    // the queue head issued although an earlier write to its line is pending
    input logic                             issue,
    input logic                             head_hazard
);

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> int'(m_axi_rid) < READ_SLOTS && flight_valid[m_axi_rid[$clog2(
      READ_SLOTS
  )-1:0]]);

  host_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_data_valid && !host_data_ready |=> host_data_valid && $stable(
      host_data
  ));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    sea_handshake_checker #(
        .T(logic [LINE_ADDR_W+MSHR_IDX_W-1:0])
    ) u_fill_read (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (fill_read_valid[b]),
        .ready  (fill_read_ready[b]),
        .payload({fill_read_line[b], fill_read_mshr[b]})
    );
  end

  sea_handshake_checker #(
      .T(logic [LINE_ADDR_W+HOST_TAG_W+HOST_SLOT_W-1:0])
  ) u_host_read (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_read_valid),
      .ready  (host_read_ready),
      .payload({host_read_line, host_read_tag, host_read_slot})
  );

  queue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= QUEUE_DEPTH);

  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !head_hazard);

endmodule
