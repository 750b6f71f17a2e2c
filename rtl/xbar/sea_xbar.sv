module sea_xbar
  import sea_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    sea_req_if.dst port_req[PORTS*BANKS],
    sea_req_if.src bank_req[BANKS],
    sea_rsp_if.dst bank_rsp[BANKS],
    sea_rsp_if.src port_rsp[PORTS],
    sea_rsp_if.src port_rsp_second[PORTS]
);

  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // requests, flattened so the arbiters index by port
  logic      [BANKS-1:0][ PORTS-1:0] req_valid;
  logic      [BANKS-1:0][ PORTS-1:0] req_ready;
  bank_req_t [BANKS-1:0][ PORTS-1:0] req_payload;

  // bank and port sides, flat
  logic      [BANKS-1:0]             bank_valid;
  logic      [BANKS-1:0]             bank_ready;
  bank_req_t [BANKS-1:0]             bank_payload;
  logic      [BANKS-1:0]             answer_valid;
  logic      [BANKS-1:0]             answer_ready;
  bank_rsp_t [BANKS-1:0]             answer;
  logic      [BANKS-1:0]             answer_last;
  logic      [PORTS-1:0]             port_answer_valid;
  logic      [PORTS-1:0]             port_answer_ready;
  bank_rsp_t [PORTS-1:0]             port_answer;
  logic      [PORTS-1:0]             second_valid;
  logic      [PORTS-1:0]             second_ready;
  bank_rsp_t [PORTS-1:0]             second_answer;

  // banks each port takes an answer from this cycle, on the first and second lanes
  logic      [PORTS-1:0]             port_take;
  logic      [PORTS-1:0][BANK_W-1:0] port_bank;
  logic      [PORTS-1:0]             second_take;
  logic      [PORTS-1:0][BANK_W-1:0] second_bank;

  for (genvar p = 0; p < PORTS; p++) begin : g_port_in
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_in
      assign req_valid[b][p] = port_req[p*BANKS+b].valid;
      assign req_payload[b][p] = port_req[p*BANKS+b].req;
      assign port_req[p*BANKS+b].ready = req_ready[b][p];
    end
  end

  // request side: round robin over the ports' queue heads, forwarded in the cycle of the
  // grant; a grant the bank has not taken stays with its port
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // verilator lint_off UNUSEDSIGNAL
    // the index is used, the one-hot grant is not
    logic [ PORTS-1:0] grant;
    // verilator lint_on UNUSEDSIGNAL
    logic [PORT_W-1:0] grant_index;
    logic              grant_valid;
    logic              held;
    logic [PORT_W-1:0] held_port;
    logic [PORT_W-1:0] chosen;
    logic [ PORTS-1:0] carry;
    logic [ PORTS-1:0] request;

    // a held grant is offered alone, so the pointer moves past its port when the bank takes
    // it; otherwise a bank that is only ever ready for a held grant never moves the pointer,
    // and the ports below it starve
    assign request = held ? PORTS'(1) << held_port : req_valid[b];

    sea_rr_arb #(
        .N(PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (request),
        .advance    (bank_valid[b] && bank_ready[b]),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    assign chosen = grant_index;
    assign bank_valid[b] = grant_valid;

    // a port leaves a load's data undefined; the data fields are selected only from a chosen
    // store, so a load reaches the bank with them clear and its payload steady
    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        carry[p] = (chosen == PORT_W'(p)) && req_payload[b][p].op != REQ_LOAD;
      end
    end

    always_comb begin
      logic [1:0] amo_op;
      bank_payload[b] = req_payload[b][chosen];
      bank_payload[b].mask = '0;
      bank_payload[b].data = '0;
      bank_payload[b].amo_wide = 1'b0;
      bank_payload[b].amo_offset = '0;
      bank_payload[b].amo_compare = '0;
      amo_op = '0;
      for (int p = 0; p < PORTS; p++) begin
        bank_payload[b].mask |= req_payload[b][p].mask & {LINE_BYTES{carry[p]}};
        bank_payload[b].data |= req_payload[b][p].data & {LINE_W{carry[p]}};
        bank_payload[b].amo_wide |= req_payload[b][p].amo_wide & carry[p];
        bank_payload[b].amo_offset |= req_payload[b][p].amo_offset & {LINE_OFF_W{carry[p]}};
        bank_payload[b].amo_compare |= req_payload[b][p].amo_compare & {64{carry[p]}};
        amo_op |= req_payload[b][p].amo_op & {2{carry[p]}};
      end
      bank_payload[b].amo_op = amo_op_e'(amo_op);
    end

    always_comb begin
      req_ready[b] = '0;
      req_ready[b][chosen] = bank_ready[b];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held <= 1'b0;
      end else begin
        held <= bank_valid[b] && !bank_ready[b];
      end
    end

    always_ff @(posedge clk) begin
      held_port <= chosen;
    end

    assign bank_req[b].valid = bank_valid[b];
    assign bank_req[b].req = bank_payload[b];
    assign bank_ready[b] = bank_req[b].ready;
    assign answer_valid[b] = bank_rsp[b].valid;
    assign answer[b] = bank_rsp[b].rsp;
    assign answer_last[b] = bank_rsp[b].rsp.last;
    assign bank_rsp[b].ready = answer_ready[b];

    // a bank answer is for one port, and only that port can take it
    always_comb begin
      answer_ready[b] = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        answer_ready[b] |= port_take[p] && port_bank[p] == BANK_W'(b);
        answer_ready[b] |= second_take[p] && second_bank[p] == BANK_W'(b);
      end
    end
  end

  // response side: per port, round robin over the bank answers for it. The two beats of a
  // read stay together, and a choice the port has not taken stays.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [ BANKS-1:0] request;
    logic [ BANKS-1:0] grant;
    logic [BANK_W-1:0] grant_index;
    logic              grant_valid;
    logic              locked;
    logic [BANK_W-1:0] locked_bank;
    logic [ BANKS-1:0] second_request;
    // verilator lint_off UNUSEDSIGNAL
    // the index is used, the one-hot grant is not
    logic [ BANKS-1:0] second_grant;
    // verilator lint_on UNUSEDSIGNAL
    logic [BANK_W-1:0] second_index;
    logic              second_found;

    for (genvar b = 0; b < BANKS; b++) begin : g_request
      assign request[b] = answer_valid[b] && answer[b].port == PORT_IDX_W'(p);
    end

    sea_rr_arb #(
        .N(BANKS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (request),
        .advance    (port_take[p] && !locked),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    assign port_bank[p] = locked ? locked_bank : grant_index;
    assign port_answer_valid[p] = locked ? request[port_bank[p]] : grant_valid;
    assign port_answer[p] = answer[port_bank[p]];
    assign port_take[p] = port_answer_valid[p] && port_answer_ready[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        locked <= 1'b0;
      end else if (port_answer_valid[p]) begin
        locked <= !port_answer_ready[p] || !port_answer[p].last;
      end
    end

    always_ff @(posedge clk) begin
      locked_bank <= port_bank[p];
    end

    // second lane: a single or last beat of another bank, offered only while the port has
    // room for it, so two banks answering one port do not stall each other. It never opens
    // a two-beat read, which keeps those beats together on the first lane.
    assign second_request = request & answer_last & ~grant;

    sea_rr_arb #(
        .N(BANKS)
    ) u_second_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (second_request),
        .advance    (second_take[p]),
        .grant      (second_grant),
        .grant_index(second_index),
        .grant_valid(second_found)
    );

    assign second_bank[p] = second_index;
    assign second_valid[p] = second_found && !locked && second_ready[p];
    assign second_answer[p] = answer[second_index];
    assign second_take[p] = second_valid[p] && second_ready[p];

    assign port_rsp[p].valid = port_answer_valid[p];
    assign port_rsp[p].rsp = port_answer[p];
    assign port_answer_ready[p] = port_rsp[p].ready;
    assign port_rsp_second[p].valid = second_valid[p];
    assign port_rsp_second[p].rsp = second_answer[p];
    assign second_ready[p] = port_rsp_second[p].ready;
  end

endmodule
