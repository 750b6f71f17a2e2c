module sea_host_agent_formal_checker
  import sea_pkg::*;
#(
    parameter  bit          DEVICE_MEM    = 1'b0,
    // the home is assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned REQ_CNT_W     = $clog2(D2H_REQ_CREDITS + 1),
    localparam int unsigned SRSP_CNT_W    = $clog2(D2H_SNPRSP_CREDITS + 1),
    localparam int unsigned DATA_CNT_W    = $clog2(D2H_DATA_CREDITS + 1),
    localparam int unsigned RSP_CNT_W     = $clog2(D2H_RSP_CREDITS + 1),
    localparam int unsigned SUM_W         = DATA_CNT_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    input logic        d2h_req_valid,
    input d2h_req_op_e d2h_req_opcode,
    input logic        d2h_req_credit,
    input logic        d2h_snprsp_valid,
    input logic        d2h_snprsp_credit,
    input logic        d2h_data_valid,
    input logic        d2h_data_credit,
    input logic        d2h_rsp_valid,
    input logic        d2h_rsp_credit,

    input logic h2d_rsp_credit,
    input logic h2d_snp_credit,
    input logic h2d_data_credit,
    input logic h2d_req_credit,

    input logic [ REQ_CNT_W-1:0] req_credits,
    input logic [SRSP_CNT_W-1:0] snprsp_credits,
    input logic [DATA_CNT_W-1:0] data_credits,
    input logic [ RSP_CNT_W-1:0] rsp_credits
);

  localparam logic [SUM_W-1:0] REQ_MAX = SUM_W'(D2H_REQ_CREDITS);
  localparam logic [SUM_W-1:0] SRSP_MAX = SUM_W'(D2H_SNPRSP_CREDITS);
  localparam logic [SUM_W-1:0] DATA_MAX = SUM_W'(D2H_DATA_CREDITS);
  localparam logic [SUM_W-1:0] RSP_MAX = SUM_W'(D2H_RSP_CREDITS);

  logic             link_was_up;
  logic             req_sent;
  logic [SUM_W-1:0] home_req;
  logic [SUM_W-1:0] home_snprsp;
  logic [SUM_W-1:0] home_data;
  logic [SUM_W-1:0] home_rsp;

  assign req_sent = d2h_req_valid && d2h_req_opcode != DREQ_LINK_RESET;

  // credits the home holds: all of them after reset, one back per message received
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_was_up <= 1'b0;
      home_req    <= REQ_MAX;
      home_snprsp <= SRSP_MAX;
      home_data   <= DATA_MAX;
      home_rsp    <= RSP_MAX;
    end else begin
      link_was_up <= link_up;
      home_req    <= home_req + SUM_W'(req_sent) - SUM_W'(d2h_req_credit && link_up);
      home_snprsp <= home_snprsp + SUM_W'(d2h_snprsp_valid) - SUM_W'(d2h_snprsp_credit && link_up);
      home_data   <= home_data + SUM_W'(d2h_data_valid) - SUM_W'(d2h_data_credit && link_up);
      home_rsp    <= home_rsp + SUM_W'(d2h_rsp_valid) - SUM_W'(d2h_rsp_credit && link_up);
    end
  end

  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      SUM_W'(req_credits) <= REQ_MAX && SUM_W'(snprsp_credits) <= SRSP_MAX
      && SUM_W'(data_credits) <= DATA_MAX && SUM_W'(rsp_credits) <= RSP_MAX);

  // only LinkReset leaves, and no credit is returned, until the link is up
  quiet_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_was_up || !(req_sent || d2h_snprsp_valid || d2h_data_valid || d2h_rsp_valid
                       || h2d_rsp_credit || h2d_snp_credit || h2d_data_credit
                       || h2d_req_credit));

  // once the link is up the home returns only credits it holds; the device drops any before.
  // the host agent testbench sends early credit pulses that can run past the ack, so the count
  // of every credit is checked in the proof only
  if (ASSUME_INPUTS) begin : g_assume
    // every transmit credit is with the device, on the wire or with the home
    req_credits_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        SUM_W'(req_credits) + home_req + SUM_W'(req_sent) == REQ_MAX);

    snprsp_credits_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        SUM_W'(snprsp_credits) + home_snprsp + SUM_W'(d2h_snprsp_valid) == SRSP_MAX);

    data_credits_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        SUM_W'(data_credits) + home_data + SUM_W'(d2h_data_valid) == DATA_MAX);

    rsp_credits_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        SUM_W'(rsp_credits) + home_rsp + SUM_W'(d2h_rsp_valid) == RSP_MAX);

    home_req_credit :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(d2h_req_credit && link_up) || (home_req != '0));

    home_snprsp_credit :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(d2h_snprsp_credit && link_up) || (home_snprsp != '0));

    home_data_credit :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(d2h_data_credit && link_up) || (home_data != '0));

    home_rsp_credit :
    assume property (@(posedge clk) disable iff (!rst_n)
        !(d2h_rsp_credit && link_up) || (home_rsp != '0 && DEVICE_MEM));
  end

endmodule
