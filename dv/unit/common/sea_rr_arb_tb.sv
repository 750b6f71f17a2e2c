module sea_rr_arb_size_test #(
    parameter int unsigned N = 2
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               clk;
  logic               rst_n;
  logic [      N-1:0] req;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  sea_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  initial clk = 1'b0;
  initial rst_n = 1'b0;
  always #5 clk = ~clk;

  // reference: first requester at or after the pointer, cyclically
  function automatic int reference_winner(logic [N-1:0] requests, int unsigned pointer);
    for (int unsigned k = 0; k < N; k++) begin
      if (requests[(pointer+k)%N]) return int'((pointer + k) % N);
    end
    return -1;
  endfunction

  task automatic run(input int unsigned cycles, output int unsigned errors);
    int unsigned         pointer;
    int unsigned         waited     [N];
    int unsigned         worst_wait;
    int unsigned         grants;
    int                  winner;
    logic        [N-1:0] pending;
    errors = 0;
    pointer = 0;
    worst_wait = 0;
    grants = 0;
    pending = '0;
    foreach (waited[k]) waited[k] = 0;

    req = '0;
    advance = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      // a requester holds its request until it is taken
      for (int unsigned k = 0; k < N; k++) begin
        if (!pending[k] && $urandom_range(0, 99) < 40) pending[k] = 1'b1;
      end
      if ((cycle / 500) % 2 == 1) pending = '1;
      req = pending;
      advance = ($urandom_range(0, 99) < 75);
      #1;

      winner = reference_winner(req, pointer);
      if (grant_valid !== (winner >= 0)) begin
        if (errors < 8) $display("N %0d cycle %0d: grant_valid %b", N, cycle, grant_valid);
        errors++;
      end
      if (winner >= 0) begin
        if (grant !== (N'(1) << winner) || grant_index !== INDEX_W'(winner)) begin
          if (errors < 8)
            $display(
                "N %0d cycle %0d: req %b grant %b index %0d expected %0d",
                N,
                cycle,
                req,
                grant,
                grant_index,
                winner
            );
          errors++;
        end
      end else if (grant !== '0) begin
        errors++;
      end

      @(posedge clk);
      if (advance && winner >= 0) begin
        grants++;
        pending[winner] = 1'b0;
        pointer = (winner + 1) % N;
        for (int unsigned k = 0; k < N; k++) begin
          if (k == winner) begin
            waited[k] = 0;
          end else if (pending[k]) begin
            waited[k]++;
            if (waited[k] > worst_wait) worst_wait = waited[k];
          end
        end
      end
    end

    // fairness: a waiting requester sees at most N-1 other grants
    if (worst_wait > N - 1) begin
      $display("N %0d: a requester waited %0d grants", N, worst_wait);
      errors++;
    end
    $display("rr_arb N %0d: %0d grants, worst wait %0d grants, %0d errors", N, grants, worst_wait,
             errors);

    // park until the end of the simulation
    @(negedge clk);
    req = '0;
    advance = 1'b0;
    rst_n = 1'b0;
  endtask

endmodule

module sea_rr_arb_tb;

  sea_rr_arb_size_test #(.N(1)) u_size1 ();
  sea_rr_arb_size_test #(.N(2)) u_size2 ();
  sea_rr_arb_size_test #(.N(3)) u_size3 ();
  sea_rr_arb_size_test #(.N(5)) u_size5 ();
  sea_rr_arb_size_test #(.N(8)) u_size8 ();

  int unsigned errors;

  initial begin
    u_size1.run(4000, errors);
    $display("TEST rr_arb_1 %s", errors == 0 ? "PASS" : "FAIL");
    u_size2.run(4000, errors);
    $display("TEST rr_arb_2 %s", errors == 0 ? "PASS" : "FAIL");
    u_size3.run(4000, errors);
    $display("TEST rr_arb_3 %s", errors == 0 ? "PASS" : "FAIL");
    u_size5.run(4000, errors);
    $display("TEST rr_arb_5 %s", errors == 0 ? "PASS" : "FAIL");
    u_size8.run(4000, errors);
    $display("TEST rr_arb_8 %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
