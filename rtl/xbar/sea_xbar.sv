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

  // one answer a cycle per port, round robin over every parked answer; the choice is
  // registered and the wide payload read from the slot a cycle later, before a new answer
  // can take the slot
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic      [                       HELD-1:0] request;
    logic      [                       HELD-1:0] grant;
    logic                                        grant_valid;
    logic                                        room;
    logic                                        picked_valid;
    logic      [                       HELD-1:0] picked;
    logic                                        pop;
    bank_rsp_t                                   chosen;
    logic      [                            1:0] fifo_count;
    // verilator lint_off UNUSEDSIGNAL
    // room was reserved when the answer was chosen, the arbiter index is not needed
    logic                                        fifo_ready;
    logic      [$clog2(HELD > 1 ? HELD : 2)-1:0] grant_index;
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
        .advance    (take[p]),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    // the skid has room for the answer in flight and this one
    assign pop = port_answer_valid[p] && port_answer_ready[p];
    assign room = (32'(fifo_count) + 32'(picked_valid)) < (32'd2 + 32'(pop));
    assign take[p] = grant_valid && room;
    assign held_grant[p] = grant;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        picked_valid <= 1'b0;
      end else begin
        picked_valid <= take[p];
      end
    end

    always_ff @(posedge clk) begin
      if (take[p]) begin
        picked <= grant;
      end
    end

    always_comb begin
      chosen = '0;
      for (int i = 0; i < HELD; i++) begin
        chosen = chosen | (picked[i] ? held[i] : '0);
      end
    end

    assign port_rsp[p].valid = port_answer_valid[p];
    assign port_rsp[p].rsp = port_answer[p];
    assign port_answer_ready[p] = port_rsp[p].ready;

    sea_fifo #(
        .T    (bank_rsp_t),
        .DEPTH(2)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (picked_valid),
        .in_ready (fifo_ready),
        .in_data  (chosen),
        .out_valid(port_answer_valid[p]),
        .out_ready(port_answer_ready[p]),
        .out_data (port_answer[p]),
        .count    (fifo_count)
    );
  end

endmodule
