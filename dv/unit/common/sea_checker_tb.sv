// each scenario breaks one rule and must stop on the named assertion
module sea_checker_tb;

  localparam int unsigned DEPTH = 3;
  localparam int unsigned MAX = 5;
  localparam int unsigned N = 3;

  logic         clk;
  logic         rst_n;

  // handshake
  logic         valid;
  logic         ready;
  logic [  7:0] payload;

  // fifo ports as seen by its checker
  logic         flush;
  logic         in_valid;
  logic         in_ready;
  logic [  7:0] in_data;
  logic         out_valid;
  logic         out_ready;
  logic [  7:0] out_data;
  logic [  1:0] fifo_count;

  // credit counter ports as seen by its checker
  logic         load;
  logic [  2:0] load_value;
  logic         spend;
  logic         give;
  logic [  2:0] credit_count;
  logic         available;

  // arbiter ports as seen by its checker
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;
  logic [  1:0] grant_index;
  logic         grant_valid;

  sea_handshake_checker #(
      .T(logic [7:0])
  ) u_handshake_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (valid),
      .ready  (ready),
      .payload(payload)
  );

  sea_fifo_checker #(
      .DATA_W(8),
      .DEPTH (DEPTH)
  ) u_fifo_checker (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (fifo_count)
  );

  sea_credit_checker #(
      .MAX(MAX)
  ) u_credit_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_value(load_value),
      .spend     (spend),
      .give      (give),
      .count     (credit_count),
      .available (available)
  );

  sea_rr_arb_checker #(
      .N(N)
  ) u_rr_arb_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // legal idle values for every checker
  task automatic idle();
    valid = 1'b0;
    ready = 1'b0;
    payload = '0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_ready = 1'b1;
    in_data = '0;
    out_valid = 1'b0;
    out_ready = 1'b0;
    out_data = '0;
    fifo_count = '0;
    load = 1'b0;
    load_value = '0;
    spend = 1'b0;
    give = 1'b0;
    credit_count = '0;
    available = 1'b0;
    req = '0;
    advance = 1'b0;
    grant = '0;
    grant_index = '0;
    grant_valid = 1'b0;
  endtask

  // requester 0 takes every grant while requester 2 waits
  task automatic starve_two();
    req = 3'b101;
    grant = 3'b001;
    grant_index = 2'd0;
    grant_valid = 1'b1;
    advance = 1'b1;
    repeat (N + 1) @(negedge clk);
  endtask

  initial begin
    string scenario;
    idle();
    rst_n = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "none";
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (scenario)
      "valid_held": begin
        valid = 1'b1;
        @(negedge clk);
        valid = 1'b0;
      end
      "payload_held": begin
        valid   = 1'b1;
        payload = 8'h11;
        @(negedge clk);
        payload = 8'h22;
      end
      "no_push_when_full": begin
        // count follows the pushes so that only the full rule breaks
        in_valid = 1'b1;
        for (int i = 1; i <= DEPTH; i++) begin
          @(negedge clk);
          fifo_count = 2'(i);
          out_valid  = 1'b1;
          in_ready   = (i != DEPTH);
        end
        in_ready = 1'b1;
      end
      "no_pop_when_empty": begin
        out_ready = 1'b1;
        out_valid = 1'b1;
      end
      "count_matches": begin
        @(negedge clk);
        fifo_count = 2'd2;
        out_valid  = 1'b1;
      end
      "head_held": begin
        in_valid = 1'b1;
        in_data  = 8'h33;
        @(negedge clk);
        in_valid   = 1'b0;
        fifo_count = 2'd1;
        out_valid  = 1'b1;
        out_data   = 8'h33;
        @(negedge clk);
        out_data = 8'h44;
      end
      "head_in_order": begin
        // the head leaves with the second entry's data
        in_valid = 1'b1;
        in_data  = 8'h55;
        @(negedge clk);
        in_data    = 8'h66;
        fifo_count = 2'd1;
        out_valid  = 1'b1;
        out_ready  = 1'b1;
        out_data   = 8'h66;
        @(negedge clk);
        in_valid  = 1'b0;
        out_ready = 1'b0;
        out_data  = 8'h66;
      end
      "no_spend_at_zero": begin
        spend = 1'b1;
      end
      "no_give_at_max": begin
        load = 1'b1;
        load_value = 3'(MAX);
        @(negedge clk);
        load = 1'b0;
        credit_count = 3'(MAX);
        available = 1'b1;
        give = 1'b1;
      end
      "load_in_range": begin
        load = 1'b1;
        load_value = 3'(MAX + 1);
      end
      "grant_within_request": begin
        req = 3'b001;
        grant = 3'b010;
        grant_index = 2'd1;
        grant_valid = 1'b1;
      end
      "grant_one_hot": begin
        req = 3'b011;
        grant = 3'b011;
        grant_valid = 1'b1;
      end
      "grant_valid_is_any_request": begin
        req = 3'b100;
      end
      "grant_given": begin
        req = 3'b100;
        grant_valid = 1'b1;
      end
      "grant_index_matches": begin
        req = 3'b100;
        grant = 3'b100;
        grant_index = 2'd1;
        grant_valid = 1'b1;
      end
      "wait_bounded": begin
        starve_two();
      end
      default: begin
        $display("no scenario %s", scenario);
      end
    endcase

    repeat (4) @(negedge clk);
    $display("scenario %s ran without an assertion failure", scenario);
    $finish;
  end

endmodule
