module sea_credit_counter_size_test #(
    parameter int unsigned MAX = 16
);

  localparam int unsigned COUNT_W = $clog2(MAX + 1);

  logic               clk;
  logic               rst_n;
  logic               load;
  logic [COUNT_W-1:0] load_value;
  logic               spend;
  logic               give;
  logic [COUNT_W-1:0] count;
  logic               available;

  sea_credit_counter #(
      .MAX(MAX)
  ) u_counter (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_value(load_value),
      .spend     (spend),
      .give      (give),
      .count     (count),
      .available (available)
  );

  initial clk = 1'b0;
  initial rst_n = 1'b0;
  always #5 clk = ~clk;

  task automatic run(input int unsigned cycles, output int unsigned errors);
    int unsigned model;
    int unsigned at_max;
    int unsigned at_zero;
    errors = 0;
    model = 0;
    at_max = 0;
    at_zero = 0;

    load = 1'b0;
    load_value = '0;
    spend = 1'b0;
    give = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      load = ($urandom_range(0, 199) == 0);
      load_value = COUNT_W'($urandom_range(0, MAX));
      // spend only what is held, return only what was spent
      spend = (model != 0) && ($urandom_range(0, 99) < ((cycle / 300) % 2 == 0 ? 70 : 30));
      give = (model != MAX || spend) && ($urandom_range(0, 99) < 50);
      #1;

      if (count !== COUNT_W'(model) || available !== (model != 0)) begin
        if (errors < 8)
          $display("MAX %0d cycle %0d: count %0d model %0d", MAX, cycle, count, model);
        errors++;
      end
      if (model == MAX) at_max++;
      if (model == 0) at_zero++;

      @(posedge clk);
      if (load) model = load_value;
      else model = model + int'(give) - int'(spend);
    end

    if (at_max == 0 || at_zero == 0) begin
      $display("MAX %0d: limits not reached", MAX);
      errors++;
    end
    $display("credit MAX %0d: %0d cycles at MAX, %0d at zero, %0d errors", MAX, at_max, at_zero,
             errors);

    // park until the end of the simulation
    @(negedge clk);
    load  = 1'b0;
    spend = 1'b0;
    give  = 1'b0;
    rst_n = 1'b0;
  endtask

endmodule

module sea_credit_counter_tb;

  sea_credit_counter_size_test #(.MAX(1)) u_max1 ();
  sea_credit_counter_size_test #(.MAX(15)) u_max15 ();
  sea_credit_counter_size_test #(.MAX(16)) u_max16 ();

  int unsigned errors;

  initial begin
    u_max1.run(5000, errors);
    $display("TEST credit_1 %s", errors == 0 ? "PASS" : "FAIL");
    u_max15.run(5000, errors);
    $display("TEST credit_15 %s", errors == 0 ? "PASS" : "FAIL");
    u_max16.run(5000, errors);
    $display("TEST credit_16 %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
