module sea_xbar_checker
  import sea_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic      [BANKS-1:0][PORTS-1:0] req_valid,
    input logic      [BANKS-1:0][PORTS-1:0] req_ready,
    input bank_req_t [BANKS-1:0][PORTS-1:0] req_payload,
    input logic      [BANKS-1:0]            bank_valid,
    input logic      [BANKS-1:0]            bank_ready,
    input bank_req_t [BANKS-1:0]            bank_payload,
    input logic      [BANKS-1:0]            answer_valid,
    input logic      [BANKS-1:0]            answer_ready,
    input bank_rsp_t [BANKS-1:0]            answer,
    input logic      [PORTS-1:0]            port_answer_valid,
    input logic      [PORTS-1:0]            port_answer_ready,
    input bank_rsp_t [PORTS-1:0]            port_answer,
    input logic      [PORTS-1:0]            second_valid,
    input logic      [PORTS-1:0]            second_ready,
    input bank_rsp_t [PORTS-1:0]            second_answer
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  logic [COUNT_W-1:0] requests_taken;
  logic [COUNT_W-1:0] answers_taken;
  logic [COUNT_W-1:0] requests_sent;
  logic [COUNT_W-1:0] answers_sent;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      bank_req_t held_view;

      // a load's data fields are not defined at the port
      always_comb begin
        held_view = req_payload[b][p];
        if (req_payload[b][p].op == REQ_LOAD) begin
          held_view.mask = '0;
          held_view.data = '0;
          held_view.amo_op = AMO_ADD;
          held_view.amo_wide = 1'b0;
          held_view.amo_offset = '0;
          held_view.amo_compare = '0;
        end
      end

      sea_handshake_checker #(
          .T(bank_req_t)
      ) u_port_req (
          .clk    (clk),
          .rst_n  (rst_n),
          .valid  (req_valid[b][p]),
          .ready  (req_ready[b][p]),
          .payload(held_view)
      );

      request_names_its_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[b][p] |-> req_payload[b][p].port == PORT_IDX_W'(p));
    end

    bank_load_carries_no_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_valid[b] && bank_payload[b].op == REQ_LOAD |-> bank_payload[b].data == '0
        && bank_payload[b].mask == '0 && bank_payload[b].amo_compare == '0);

    sea_handshake_checker #(
        .T(bank_req_t)
    ) u_bank_req (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (bank_valid[b]),
        .ready  (bank_ready[b]),
        .payload(bank_payload[b])
    );

    sea_handshake_checker #(
        .T(bank_rsp_t)
    ) u_bank_rsp (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (answer_valid[b]),
        .ready  (answer_ready[b]),
        .payload(answer[b])
    );

    one_port_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid[b] & req_ready[b]));

    answer_names_a_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[b] |-> 32'(answer[b].port) < PORTS);
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    sea_handshake_checker #(
        .T(bank_rsp_t)
    ) u_port_rsp (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (port_answer_valid[p]),
        .ready  (port_answer_ready[p]),
        .payload(port_answer[p])
    );

    answer_to_right_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_answer_valid[p] |-> port_answer[p].port == PORT_IDX_W'(p));

    sea_handshake_checker #(
        .T(bank_rsp_t)
    ) u_second_rsp (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (second_valid[p]),
        .ready  (second_ready[p]),
        .payload(second_answer[p])
    );

    second_to_right_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      second_valid[p] |-> second_answer[p].port == PORT_IDX_W'(p));

    // the second lane is offered only into room, beside a first-lane beat, with a last beat
    second_only_into_room :
    assert property (@(posedge clk) disable iff (!rst_n) second_valid[p] |-> second_ready[p]);

    second_beside_first :
    assert property (@(posedge clk) disable iff (!rst_n) second_valid[p] |-> port_answer_valid[p]);

    second_carries_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n) second_valid[p] |-> second_answer[p].last);
  end

  // nothing is stored: every request and answer taken is passed on in the same cycle
  always_comb begin
    requests_taken = '0;
    requests_sent  = '0;
    answers_taken  = '0;
    answers_sent   = '0;
    for (int b = 0; b < BANKS; b++) begin
      requests_taken += COUNT_W'($countones(req_valid[b] & req_ready[b]));
      requests_sent += COUNT_W'(bank_valid[b] && bank_ready[b]);
      answers_taken += COUNT_W'(answer_valid[b] && answer_ready[b]);
    end
    for (int p = 0; p < PORTS; p++) begin
      answers_sent += COUNT_W'(port_answer_valid[p] && port_answer_ready[p]);
      answers_sent += COUNT_W'(second_valid[p] && second_ready[p]);
    end
  end

  requests_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) requests_taken == requests_sent);

  answers_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) answers_taken == answers_sent);

  for (genvar b = 0; b < BANKS; b++) begin : g_forward
    bank_offered_when_any_port_is :
    assert property (@(posedge clk) disable iff (!rst_n) bank_valid[b] == (req_valid[b] != '0));
  end

  // the beats of one read reach their port back to back from one bank; a port may take two
  // answers in a cycle, at most one of them opening a read
  logic [PORTS-1:0]                 open;
  logic [PORTS-1:0][BANK_IDX_W-1:0] open_bank;
  logic [BANKS-1:0]                 answer_take;
  logic [PORTS-1:0][           1:0] takes;
  logic [PORTS-1:0][           1:0] opens;
  logic [PORTS-1:0][BANK_IDX_W-1:0] opening_bank;

  assign answer_take = answer_valid & answer_ready;

  always_comb begin
    takes        = '0;
    opens        = '0;
    opening_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (answer_take[b]) begin
        takes[PORT_W'(answer[b].port)] += 2'd1;
        if (!answer[b].last) begin
          opens[PORT_W'(answer[b].port)] += 2'd1;
          opening_bank[PORT_W'(answer[b].port)] = BANK_IDX_W'(b);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (takes[p] != 2'd0) begin
          open[p]      <= opens[p] != 2'd0;
          open_bank[p] <= opening_bank[p];
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_takes
    at_most_two_answers_a_port :
    assert property (@(posedge clk) disable iff (!rst_n) takes[p] <= 2'd2);

    at_most_one_read_opens :
    assert property (@(posedge clk) disable iff (!rst_n) opens[p] <= 2'd1);

    open_read_alone :
    assert property (@(posedge clk) disable iff (!rst_n) open[p] |-> takes[p] <= 2'd1);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_together
    read_beats_together :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_take[b] && open[PORT_W'(answer[b].port)]
      |-> open_bank[PORT_W'(answer[b].port)] == BANK_IDX_W'(b));
  end

endmodule
