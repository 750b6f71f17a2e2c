`ifdef SEA_ASAP7_MACROS
module sea_ram_1r1w_macro #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned WIDTH = sea_ram_macro_pkg::RAM_1R1W_WIDTH[MACRO],
    localparam int unsigned ADDR_W = $clog2(sea_ram_macro_pkg::RAM_1R1W_DEPTH[MACRO])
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

  case (MACRO)
    sea_ram_macro_pkg::FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
    sea_ram_macro_pkg::FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
    sea_ram_macro_pkg::FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
    default:
    begin : g_unknown
      $error("sea_ram_1r1w_macro: no such macro");
    end
  endcase

endmodule
`endif
