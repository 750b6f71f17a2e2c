module sea_fifo_depth_test #(
    parameter int unsigned DEPTH = 2
);

  typedef struct packed {
    logic [7:0]  tag;
    logic [36:0] value;
  } entry_t;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                 clk;
  logic                 rst_n;
  logic                 flush;
  logic                 in_valid;
  logic                 in_ready;
  entry_t               in_data;
  logic                 out_valid;
  logic                 out_ready;
  entry_t               out_data;
  logic   [COUNT_W-1:0] count;

  sea_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  initial clk = 1'b0;
  initial rst_n = 1'b0;
  always #5 clk = ~clk;

  task automatic run(input int unsigned cycles, output int unsigned errors);
    entry_t      model        [$];
    int unsigned pushes;
    int unsigned pops;
    int unsigned full_cycles;
    int unsigned push_percent;
    int unsigned pop_percent;
    bit          push;
    bit          pop;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;

    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // phases that favour filling, draining and balance
      case ((cycle / 200) % 3)
        0: begin
          push_percent = 80;
          pop_percent  = 30;
        end
        1: begin
          push_percent = 30;
          pop_percent  = 80;
        end
        default: begin
          push_percent = 60;
          pop_percent  = 60;
        end
      endcase

      @(negedge clk);
      in_valid  = ($urandom_range(0, 99) < push_percent);
      out_ready = ($urandom_range(0, 99) < pop_percent);
      flush     = ($urandom_range(0, 299) == 0);
      in_data   = {$urandom(), $urandom()};
      #1;

      if (count !== COUNT_W'(model.size()) || in_ready !== (model.size() < DEPTH) ||
          out_valid !== (model.size() != 0)) begin
        if (errors < 8)
          $display("depth %0d cycle %0d: count %0d model %0d", DEPTH, cycle, count, model.size());
        errors++;
      end
      if (model.size() != 0 && out_data !== model[0]) begin
        if (errors < 8)
          $display("depth %0d cycle %0d: head %h model %h", DEPTH, cycle, out_data, model[0]);
        errors++;
      end

      push = in_valid && (model.size() < DEPTH);
      pop  = out_ready && (model.size() != 0);
      if (model.size() == DEPTH) full_cycles++;
      @(posedge clk);
      if (flush) begin
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(in_data);
          pushes++;
        end
      end
    end

    // reset with entries inside
    @(negedge clk);
    in_valid = 1'b1;
    out_ready = 1'b0;
    flush = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (count !== '0 || out_valid !== 1'b0 || in_ready !== 1'b1) begin
      $display("depth %0d: not empty after reset", DEPTH);
      errors++;
    end
    if (full_cycles == 0) begin
      $display("depth %0d: never full", DEPTH);
      errors++;
    end
    $display("fifo depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d errors", DEPTH, pushes,
             pops, full_cycles, errors);

    // park until the end of the simulation
    @(negedge clk);
    in_valid = 1'b0;
    out_ready = 1'b0;
    rst_n = 1'b0;
  endtask

endmodule

module sea_fifo_tb;

  sea_fifo_depth_test #(.DEPTH(1)) u_depth1 ();
  sea_fifo_depth_test #(.DEPTH(2)) u_depth2 ();
  sea_fifo_depth_test #(.DEPTH(5)) u_depth5 ();

  int unsigned errors;

  initial begin
    u_depth1.run(20000, errors);
    $display("TEST fifo_depth1 %s", errors == 0 ? "PASS" : "FAIL");
    u_depth2.run(20000, errors);
    $display("TEST fifo_depth2 %s", errors == 0 ? "PASS" : "FAIL");
    u_depth5.run(20000, errors);
    $display("TEST fifo_depth5 %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
