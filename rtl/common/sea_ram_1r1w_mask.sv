module sea_ram_1r1w_mask #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 32,
    // verilator lint_off UNUSEDPARAM
    // arrays up to this size stay in flops; read only where macros are used
    parameter  int unsigned FLOP_BITS = sea_ram_macro_pkg::FLOP_BITS_MAX,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ WIDTH-1:0] write_mask
);

`ifdef SEA_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef SEA_ASAP7_MACROS
    localparam int unsigned MACRO = sea_ram_macro_pkg::ram_1r1w_select(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = sea_ram_macro_pkg::RAM_1R1W_DEPTH[MACRO];
    localparam int unsigned MACRO_WIDTH = sea_ram_macro_pkg::RAM_1R1W_WIDTH[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = sea_ram_macro_pkg::ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = sea_ram_macro_pkg::ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]               macro_read_address;
    logic [MACRO_ADDR_W-1:0]               macro_write_address;
    logic [       ROW_W-1:0]               row_read;
    logic [       ROW_W-1:0]               row_write;
    logic [       ROW_W-1:0]               read_row;
    logic [    PADDED_W-1:0]               padded_write_data;
    logic [    PADDED_W-1:0]               padded_write_mask;
    logic [        ROWS-1:0][PADDED_W-1:0] row_read_data;

    // address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_read_address = read_address[MACRO_ADDR_W-1:0];
      assign macro_write_address = write_address[MACRO_ADDR_W-1:0];
      assign row_read = ROW_W'(read_address[ADDR_W-1:MACRO_ADDR_W]);
      assign row_write = ROW_W'(write_address[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_read_address = MACRO_ADDR_W'(read_address);
      assign macro_write_address = MACRO_ADDR_W'(write_address);
      assign row_read = '0;
      assign row_write = '0;
    end

    assign padded_write_data = PADDED_W'(write_data);
    assign padded_write_mask = PADDED_W'(write_mask);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        sea_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk          (clk),
            .read_enable  (read_enable && row_read == ROW_W'(r)),
            .read_address (macro_read_address),
            .read_data    (row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .write_enable (write_enable && row_write == ROW_W'(r)),
            .write_address(macro_write_address),
            .write_data   (padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .write_mask   (padded_write_mask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // row select lags one cycle, like the read data
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row <= row_read;
      end
    end

    assign read_data = row_read_data[read_row][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_address];
      end
    end

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= (write_data & write_mask)
                                | (storage[write_address] & ~write_mask);
      end
    end
  end

endmodule
