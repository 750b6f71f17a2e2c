module sea_ram_size_test #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int EXPECT_1P_MACRO = -1,
    parameter int EXPECT_1R1W_MACRO = -1
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              clk;

  // one-port ram
  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  // one read and one write port
  logic              read_enable;
  logic [ADDR_W-1:0] read_address;
  logic [ WIDTH-1:0] dual_read_data;
  logic              write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [ WIDTH-1:0] dual_write_data;

  sea_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1p (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

  sea_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1r1w (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (dual_read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (dual_write_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

`ifdef SEA_ASAP7_MACROS
  // the wrappers must have taken the macro path with the expected macro
  if (EXPECT_1P_MACRO >= 0) begin : g_expect_1p
    initial begin
      if (sea_ram_macro_pkg::ram_1p_select(DEPTH, WIDTH) != EXPECT_1P_MACRO) begin
        $display("TEST ram_1p_select_%0dx%0d FAIL", DEPTH, WIDTH);
      end else begin
        $display("TEST ram_1p_select_%0dx%0d PASS", DEPTH, WIDTH);
      end
      $display("ram_1p %0dx%0d: macro %0d, %0d tile bits", DEPTH, WIDTH,
               sea_ram_macro_pkg::ram_1p_select(DEPTH, WIDTH),
               $bits(u_ram_1p.g_macro.row_read_data));
    end
  end
  if (EXPECT_1R1W_MACRO >= 0) begin : g_expect_1r1w
    initial begin
      if (sea_ram_macro_pkg::ram_1r1w_select(DEPTH, WIDTH) != EXPECT_1R1W_MACRO) begin
        $display("TEST ram_1r1w_select_%0dx%0d FAIL", DEPTH, WIDTH);
      end else begin
        $display("TEST ram_1r1w_select_%0dx%0d PASS", DEPTH, WIDTH);
      end
      $display("ram_1r1w %0dx%0d: macro %0d, %0d tile bits", DEPTH, WIDTH,
               sea_ram_macro_pkg::ram_1r1w_select(DEPTH, WIDTH),
               $bits(u_ram_1r1w.g_macro.row_read_data));
    end
  end
`endif

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic run_1p(input int unsigned cycles, output int unsigned errors);
    logic        [WIDTH-1:0] model          [DEPTH];
    logic        [WIDTH-1:0] expected;
    bit                      expected_valid;
    int unsigned             reads;
    errors = 0;
    reads = 0;
    expected_valid = 1'b0;
    expected = '0;

    // fill every word
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      enable = 1'b1;
      write = 1'b1;
      address = ADDR_W'(a);
      write_data = random_data();
      model[a] = write_data;
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      enable = ($urandom_range(0, 99) < 80);
      write = ($urandom_range(0, 99) < 40);
      address = random_address();
      write_data = random_data();
      #1;

      // read data holds until the next read
      if (expected_valid && read_data !== expected) begin
        if (errors < 8)
          $display(
              "ram_1p %0dx%0d cycle %0d: read %h expected %h",
              DEPTH,
              WIDTH,
              cycle,
              read_data,
              expected
          );
        errors++;
      end

      @(posedge clk);
      if (enable && write) begin
        model[address] = write_data;
      end else if (enable) begin
        expected = model[address];
        expected_valid = 1'b1;
        reads++;
      end
    end

    @(negedge clk);
    enable = 1'b0;
    $display("ram_1p %0dx%0d: %0d reads, %0d errors", DEPTH, WIDTH, reads, errors);
  endtask

  task automatic run_1r1w(input int unsigned cycles, output int unsigned errors);
    logic        [WIDTH-1:0] model          [DEPTH];
    logic        [WIDTH-1:0] expected;
    bit                      expected_valid;
    int unsigned             reads;
    int unsigned             collisions;
    errors = 0;
    reads = 0;
    collisions = 0;
    expected_valid = 1'b0;
    expected = '0;
    read_enable = 1'b0;

    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      write_enable = 1'b1;
      write_address = ADDR_W'(a);
      dual_write_data = random_data();
      model[a] = dual_write_data;
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      read_enable = ($urandom_range(0, 99) < 60);
      read_address = random_address();
      write_enable = ($urandom_range(0, 99) < 60);
      write_address = ($urandom_range(0, 3) == 0) ? read_address : random_address();
      dual_write_data = random_data();
      #1;

      if (expected_valid && dual_read_data !== expected) begin
        if (errors < 8)
          $display(
              "ram_1r1w %0dx%0d cycle %0d: read %h expected %h",
              DEPTH,
              WIDTH,
              cycle,
              dual_read_data,
              expected
          );
        errors++;
      end

      // a read beside a write to the same word returns the old word
      @(posedge clk);
      if (read_enable) begin
        expected = model[read_address];
        expected_valid = 1'b1;
        reads++;
        if (write_enable && write_address == read_address) collisions++;
      end
      if (write_enable) begin
        model[write_address] = dual_write_data;
      end
    end

    @(negedge clk);
    read_enable  = 1'b0;
    write_enable = 1'b0;
    if (collisions == 0) begin
      $display("ram_1r1w %0dx%0d: no read and write collision", DEPTH, WIDTH);
      errors++;
    end
    $display("ram_1r1w %0dx%0d: %0d reads, %0d collisions, %0d errors", DEPTH, WIDTH, reads,
             collisions, errors);
  endtask

  task automatic run(input int unsigned cycles);
    int unsigned errors;
    run_1p(cycles, errors);
    $display("TEST ram_1p_%0dx%0d %s", DEPTH, WIDTH, errors == 0 ? "PASS" : "FAIL");
    run_1r1w(cycles, errors);
    $display("TEST ram_1r1w_%0dx%0d %s", DEPTH, WIDTH, errors == 0 ? "PASS" : "FAIL");
  endtask

  initial begin
    enable = 1'b0;
    write = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
  end

endmodule

module sea_ram_tb;

`ifdef SEA_ASAP7_MACROS
  sea_ram_size_test #(
      .DEPTH(100),
      .WIDTH(7)
  ) u_flops ();
  sea_ram_size_test #(
      .DEPTH(300),
      .WIDTH(39),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM7_2048X39)
  ) u_tied ();
  sea_ram_size_test #(
      .DEPTH(4100),
      .WIDTH(39),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM7_2048X39)
  ) u_deep ();
  sea_ram_size_test #(
      .DEPTH(24),
      .WIDTH(512),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM7_64X256),
      .EXPECT_1R1W_MACRO(sea_ram_macro_pkg::FAKEREGFILE_64X64)
  ) u_wide ();
  sea_ram_size_test #(
      .DEPTH(200),
      .WIDTH(100),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM_256X128),
      .EXPECT_1R1W_MACRO(sea_ram_macro_pkg::FAKEREGFILE_128X64)
  ) u_medium ();
  sea_ram_size_test #(
      .DEPTH(600),
      .WIDTH(16),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM7_256X32),
      .EXPECT_1R1W_MACRO(sea_ram_macro_pkg::FAKEREGFILE_128X64)
  ) u_narrow ();
  sea_ram_size_test #(
      .DEPTH(40),
      .WIDTH(200),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM7_64X256),
      .EXPECT_1R1W_MACRO(sea_ram_macro_pkg::FAKEREGFILE_64X64)
  ) u_regfile ();
  sea_ram_size_test #(
      .DEPTH(32),
      .WIDTH(138),
      .EXPECT_1P_MACRO(sea_ram_macro_pkg::FAKERAM_32X46),
      .EXPECT_1R1W_MACRO(sea_ram_macro_pkg::FAKEREGFILE_32X46)
  ) u_exact ();

  initial begin
    u_flops.run(3000);
    u_tied.run(3000);
    u_deep.run(20000);
    u_wide.run(3000);
    u_medium.run(3000);
    u_narrow.run(3000);
    u_regfile.run(3000);
    u_exact.run(3000);
    $finish;
  end
`else
  sea_ram_size_test #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_single ();
  sea_ram_size_test #(
      .DEPTH(2),
      .WIDTH(16)
  ) u_pair ();
  sea_ram_size_test #(
      .DEPTH(37),
      .WIDTH(13)
  ) u_odd ();
  sea_ram_size_test #(
      .DEPTH(300),
      .WIDTH(39)
  ) u_word ();
  sea_ram_size_test #(
      .DEPTH(24),
      .WIDTH(512)
  ) u_wide ();

  initial begin
    u_single.run(2000);
    u_pair.run(2000);
    u_odd.run(3000);
    u_word.run(3000);
    u_wide.run(3000);
    $finish;
  end
`endif

endmodule
