module sea_top_cover
  import sea_pkg::*;
#(
    parameter int unsigned PORTS = 4
) (
    input logic clk,
    input logic rst_n,

    // accelerator ports
    input logic [PORTS-1:0]               awvalid,
    input logic [PORTS-1:0]               awready,
    input logic [PORTS-1:0][AWUSER_W-1:0] awuser,
    input logic [PORTS-1:0][         2:0] awsize,
    input logic [PORTS-1:0]               arvalid,
    input logic [PORTS-1:0]               arready,
    input logic [PORTS-1:0]               bvalid,
    input logic [PORTS-1:0]               bready,
    input logic [PORTS-1:0][         1:0] bresp,
    input logic [PORTS-1:0]               rvalid,
    input logic [PORTS-1:0]               rready,
    input logic [PORTS-1:0][         1:0] rresp,

    // link
    input logic       d2h_req_valid,
    input logic [3:0] d2h_req_opcode,
    input logic       h2d_rsp_valid,
    input logic [3:0] h2d_rsp_opcode,
    input logic       h2d_rsp_with_data,
    input logic       h2d_snp_valid,
    input logic [1:0] h2d_snp_opcode,
    input logic       h2d_snp_grant_pending,
    input logic       d2h_snprsp_valid,
    input logic [1:0] d2h_snprsp_opcode,
    input logic       d2h_data_valid,
    input logic [1:0] d2h_data_kind,
    input logic       d2h_data_poison,
    input logic       h2d_data_valid,
    input logic       h2d_data_kind,
    input logic       h2d_data_poison,
    input logic       h2d_req_valid,
    input logic       h2d_req_opcode,
    input logic       d2h_rsp_valid,
    input logic [1:0] d2h_rsp_opcode,

    input logic irq
);

  logic [PORTS-1:0] aw_take;
  logic [PORTS-1:0] atomic_add;
  logic [PORTS-1:0] atomic_swap;
  logic [PORTS-1:0] atomic_cas;
  logic [PORTS-1:0] hint;
  logic [PORTS-1:0] wide;
  logic [PORTS-1:0] b_take;
  logic [PORTS-1:0] r_take;
  logic [PORTS-1:0] b_slverr;
  logic [PORTS-1:0] b_decerr;
  logic [PORTS-1:0] r_slverr;
  logic [PORTS-1:0] r_decerr;
  logic             axi_busy;
  logic             ready_seen;
  logic             link_reset_open;

  // atomics and hints by awuser opcode
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign aw_take[p]     = awvalid[p] && awready[p];
    assign atomic_add[p]  = aw_take[p] && awuser[p][AWUSER_W-1-:AMO_OPC_W] == WOP_FETCH_ADD;
    assign atomic_swap[p] = aw_take[p] && awuser[p][AWUSER_W-1-:AMO_OPC_W] == WOP_SWAP;
    assign atomic_cas[p]  = aw_take[p] && awuser[p][AWUSER_W-1-:AMO_OPC_W] == WOP_CMP_SWAP;
    assign hint[p]        = aw_take[p] && awuser[p][AWUSER_W-1-:AMO_OPC_W] == WOP_HINT;
    assign wide[p]        = awsize[p] == 3'd3;
    assign b_take[p]      = bvalid[p] && bready[p];
    assign r_take[p]      = rvalid[p] && rready[p];
    assign b_slverr[p]    = b_take[p] && bresp[p] == RESP_SLVERR;
    assign b_decerr[p]    = b_take[p] && bresp[p] == RESP_DECERR;
    assign r_slverr[p]    = r_take[p] && rresp[p] == RESP_SLVERR;
    assign r_decerr[p]    = r_take[p] && rresp[p] == RESP_DECERR;
  end

  assign axi_busy = |(awvalid | arvalid | bvalid | rvalid);

  // ports stay not ready from reset until the sweep and the link reset end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
    end else if (|(arready | awready)) begin
      ready_seen <= 1'b1;
    end
  end

  // from LinkReset to LinkResetAck
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_reset_open <= 1'b0;
    end else if (d2h_req_valid && d2h_req_opcode == DREQ_LINK_RESET) begin
      link_reset_open <= 1'b1;
    end else if (h2d_rsp_valid && h2d_rsp_opcode == HRSP_LINK_RESET_ACK) begin
      link_reset_open <= 1'b0;
    end
  end

  // atomic opcodes and widths
  c_atomic_fetch_add_32 :
  cover property (@(posedge clk) disable iff (!rst_n) |(atomic_add & ~wide));
  c_atomic_fetch_add_64 :
  cover property (@(posedge clk) disable iff (!rst_n) |(atomic_add & wide));
  c_atomic_swap_32 :
  cover property (@(posedge clk) disable iff (!rst_n) |(atomic_swap & ~wide));
  c_atomic_swap_64 :
  cover property (@(posedge clk) disable iff (!rst_n) |(atomic_swap & wide));
  c_atomic_cmp_swap_32 :
  cover property (@(posedge clk) disable iff (!rst_n) |(atomic_cas & ~wide));
  c_atomic_cmp_swap_64 :
  cover property (@(posedge clk) disable iff (!rst_n) |(atomic_cas & wide));
  c_walker_hint :
  cover property (@(posedge clk) disable iff (!rst_n) |hint);

  // error responses
  c_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) |b_slverr);
  c_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) |b_decerr);
  c_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) |r_slverr);
  c_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) |r_decerr);

  // device requests
  c_req_rd_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_RD_SHARED);
  c_req_rd_own :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_RD_OWN);
  c_req_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_UPGRADE);
  c_req_dirty_evict :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_DIRTY_EVICT);
  c_req_wb_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_WB_CLEAN);
  c_req_bias_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_BIAS_ACQ);
  c_req_link_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_req_valid && d2h_req_opcode == DREQ_LINK_RESET);

  // host responses
  c_rsp_grant_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_GRANT_S);
  c_rsp_grant_e :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_GRANT_E);
  c_rsp_grant_m_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_GRANT_M && h2d_rsp_with_data);
  c_rsp_grant_m_no_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_GRANT_M && !h2d_rsp_with_data);
  c_rsp_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_RETRY);
  c_rsp_wb_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_WB_ACK);
  c_rsp_bias_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_BIAS_GRANT);
  c_rsp_link_reset_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_rsp_valid && h2d_rsp_opcode == HRSP_LINK_RESET_ACK);

  // snoops and their answers
  c_snp_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_snp_valid && h2d_snp_opcode == SNP_INV && !h2d_snp_grant_pending);
  c_snp_inv_grant_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_snp_valid && h2d_snp_opcode == SNP_INV && h2d_snp_grant_pending);
  c_snp_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_snp_valid && h2d_snp_opcode == SNP_SHARED && !h2d_snp_grant_pending);
  c_snp_shared_grant_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_snp_valid && h2d_snp_opcode == SNP_SHARED && h2d_snp_grant_pending);
  c_snprsp_i :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_snprsp_valid && d2h_snprsp_opcode == SRSP_I);
  c_snprsp_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_snprsp_valid && d2h_snprsp_opcode == SRSP_S);
  c_snprsp_i_fwd_m :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_snprsp_valid && d2h_snprsp_opcode == SRSP_I_FWD_M);
  c_snprsp_s_fwd_m :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_snprsp_valid && d2h_snprsp_opcode == SRSP_S_FWD_M);

  // data beats
  c_data_writeback :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_data_valid && d2h_data_kind == DDATA_WRITEBACK);
  c_data_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_data_valid && d2h_data_kind == DDATA_SNOOP);
  c_data_host_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_data_valid && d2h_data_kind == DDATA_HOST_RD);
  c_data_poison_to_host :
  cover property (@(posedge clk) disable iff (!rst_n) d2h_data_valid && d2h_data_poison);
  c_data_poison_from_host :
  cover property (@(posedge clk) disable iff (!rst_n)
    h2d_data_valid && h2d_data_kind == HDATA_GRANT && h2d_data_poison);

  // host requests to device memory
  c_host_rd :
  cover property (@(posedge clk) disable iff (!rst_n) h2d_req_valid && h2d_req_opcode == HREQ_RD);
  c_host_wr :
  cover property (@(posedge clk) disable iff (!rst_n) h2d_req_valid && h2d_req_opcode == HREQ_WR);
  c_host_rd_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_opcode == DRSP_HOST_RD_DATA);
  c_host_wr_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_opcode == DRSP_HOST_WR_ACK);
  c_bias_grant_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_opcode == DRSP_BIAS_GRANT_ACK);

  c_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // reset under traffic, and an access in the first cycle a port is ready
  c_reset_under_traffic :
  cover property (@(posedge clk) rst_n && axi_busy ##1 !rst_n);
  c_reset_during_link_reset :
  cover property (@(posedge clk) rst_n && link_reset_open ##1 !rst_n);
  c_read_first_ready_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) !ready_seen && |(arvalid & arready));
  c_write_first_ready_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) !ready_seen && |(awvalid & awready));

endmodule
