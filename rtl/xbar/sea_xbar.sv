module sea_xbar
  import sea_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned BANKS = 4,
    parameter int unsigned RSP_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    sea_req_if.dst port_req[PORTS*BANKS],
    sea_req_if.src bank_req[BANKS],
    sea_rsp_if.dst bank_rsp[BANKS],
    sea_rsp_if.src port_rsp[PORTS]
);

  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // requests, flattened so the arbiters index by port
  logic      [BANKS-1:0][PORTS-1:0] req_valid;
  logic      [BANKS-1:0][PORTS-1:0] req_ready;
  bank_req_t [BANKS-1:0][PORTS-1:0] req_payload;

  // bank and port sides, flat
  logic      [BANKS-1:0]            bank_valid;
  logic      [BANKS-1:0]            bank_ready;
  bank_req_t [BANKS-1:0]            bank_payload;
  logic      [BANKS-1:0]            answer_valid;
  logic      [BANKS-1:0]            answer_ready;
  bank_rsp_t [BANKS-1:0]            answer;
  logic      [PORTS-1:0]            port_answer_valid;
  logic      [PORTS-1:0]            port_answer_ready;
  bank_rsp_t [PORTS-1:0]            port_answer;

  // responses parked per bank until their port takes them
  localparam int unsigned HELD = BANKS * RSP_DEPTH;
  localparam int unsigned HELD_W = (HELD > 1) ? $clog2(HELD) : 1;

  logic      [ HELD-1:0]           held_valid;
  bank_rsp_t [ HELD-1:0]           held;
  logic      [PORTS-1:0][HELD-1:0] held_grant;
  logic      [PORTS-1:0]           take;
  logic      [ HELD-1:0]           taken;

  for (genvar p = 0; p < PORTS; p++) begin : g_port_in
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_in
      assign req_valid[b][p] = port_req[p*BANKS+b].valid;
      assign req_payload[b][p] = port_req[p*BANKS+b].req;
      assign port_req[p*BANKS+b].ready = req_ready[b][p];
    end
  end

  // request side: round robin among ports, one skid buffer per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic      [ PORTS-1:0] grant;
    logic      [PORT_W-1:0] grant_index;
    logic                   grant_valid;
    logic                   fifo_ready;
    bank_req_t              chosen;
    // verilator lint_off UNUSEDSIGNAL
    // skid occupancy not needed
    logic      [       1:0] fifo_count;
    // verilator lint_on UNUSEDSIGNAL

    sea_rr_arb #(
        .N(PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req_valid[b]),
        .advance    (fifo_ready),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    assign chosen = req_payload[b][grant_index];
    assign req_ready[b] = fifo_ready ? grant : '0;
    assign bank_req[b].valid = bank_valid[b];
    assign bank_req[b].req = bank_payload[b];
    assign bank_ready[b] = bank_req[b].ready;
    assign answer_valid[b] = bank_rsp[b].valid;
    assign answer[b] = bank_rsp[b].rsp;
    assign bank_rsp[b].ready = answer_ready[b];

    sea_fifo #(
        .T    (bank_req_t),
        .DEPTH(2)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (grant_valid),
        .in_ready (fifo_ready),
        .in_data  (chosen),
        .out_valid(bank_valid[b]),
        .out_ready(bank_ready[b]),
        .out_data (bank_payload[b]),
        .count    (fifo_count)
    );
  end

  // response side: a bank's answers wait in its own slots, so one busy port does not
  // hold up answers for the others
  always_comb begin
    taken = '0;
    for (int p = 0; p < PORTS; p++) begin
      taken |= take[p] ? held_grant[p] : '0;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_held
    logic                 free_valid;
    logic [RSP_DEPTH-1:0] free;

    // lowest free slot
    always_comb begin
      free = '0;
      for (int i = RSP_DEPTH - 1; i >= 0; i--) begin
        if (!held_valid[b*RSP_DEPTH+i]) begin
          free = '0;
          free[i] = 1'b1;
        end
      end
    end

    assign free_valid = (free != '0);
    assign answer_ready[b] = free_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_valid[b*RSP_DEPTH+:RSP_DEPTH] <= '0;
      end else begin
        for (int i = 0; i < RSP_DEPTH; i++) begin
          if (taken[b*RSP_DEPTH+i]) begin
            held_valid[b*RSP_DEPTH+i] <= 1'b0;
          end
          if (answer_valid[b] && free[i]) begin
            held_valid[b*RSP_DEPTH+i] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < RSP_DEPTH; i++) begin
        if (answer_valid[b] && free[i]) begin
          held[b*RSP_DEPTH+i] <= answer[b];
        end
      end
    end
  end

  // one answer a cycle per port, round robin over every parked answer
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic      [  HELD-1:0] request;
    logic      [HELD_W-1:0] grant_index;
    logic                   grant_valid;
    logic                   fifo_ready;
    bank_rsp_t              chosen;
    // verilator lint_off UNUSEDSIGNAL
    // skid occupancy not needed
    logic      [       1:0] fifo_count;
    // verilator lint_on UNUSEDSIGNAL

    for (genvar b = 0; b < BANKS; b++) begin : g_bank_request
      for (genvar i = 0; i < RSP_DEPTH; i++) begin : g_slot
        assign request[b*RSP_DEPTH+i] = held_valid[b*RSP_DEPTH+i] && held[b*RSP_DEPTH+i].port == PORT_IDX_W'(p);
      end
    end

    sea_rr_arb #(
        .N(HELD)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (request),
        .advance    (fifo_ready),
        .grant      (held_grant[p]),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    assign chosen = held[grant_index];
    assign port_rsp[p].valid = port_answer_valid[p];
    assign port_rsp[p].rsp = port_answer[p];
    assign port_answer_ready[p] = port_rsp[p].ready;
    assign take[p] = grant_valid && fifo_ready;

    sea_fifo #(
        .T    (bank_rsp_t),
        .DEPTH(2)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (grant_valid),
        .in_ready (fifo_ready),
        .in_data  (chosen),
        .out_valid(port_answer_valid[p]),
        .out_ready(port_answer_ready[p]),
        .out_data (port_answer[p]),
        .count    (fifo_count)
    );
  end

endmodule
