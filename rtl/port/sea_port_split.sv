module sea_port_split
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter type INFO = logic
) (
    input logic clk,
    input logic rst_n,

    // burst in, already checked: size at most 5, wrap bursts legal
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ADDR_W-1:0] in_addr,
    input  logic [       7:0] in_len,
    input  logic [       2:0] in_size,
    input  logic              in_wrap,
    input  INFO               in_info,

    // one record per line
    output logic        out_valid,
    input  logic        out_ready,
    output split_line_t out_line,
    output INFO         out_info
);

  localparam int unsigned REGION_W = 10;
  localparam int unsigned LINE_WRAP_W = 3;

  logic                      active;
  logic [   LINE_ADDR_W-1:0] line;
  logic [    LINE_OFF_W-1:0] offset;
  logic [               2:0] size;
  logic [ BURST_BEATS_W-1:0] remaining;
  logic                      single_line;
  logic [    LINE_OFF_W-1:0] wrap_mask;
  logic                      wrap_lines;
  logic [   LINE_WRAP_W-1:0] line_wrap_mask;
  logic                      reenter;
  logic                      first_record;
  logic [ BURST_BEATS_W-1:0] tail_beats;
  INFO                       info;

  logic [  BEAT_COUNT_W-1:0] room;
  logic [ BURST_BEATS_W-1:0] room_wide;
  logic [ BURST_BEATS_W-1:0] beats;
  logic                      last;
  logic                      load;
  logic                      advance;
  logic [   LINE_ADDR_W-1:0] line_step;
  logic [LINE_IN_PAGE_W-1:0] line_mask_wide;
  logic [LINE_IN_PAGE_W-1:0] line_in_page;
  logic [LINE_IN_PAGE_W-1:0] line_in_page_step;
  logic [    LINE_OFF_W-1:0] aligned_offset;
  logic [      REGION_W-1:0] region;
  logic [      LINE_OFF_W:0] tail_bytes;

  // beats of the burst that fall in this line. a wrap burst entered inside a line comes back to
  // that line last, and tail_beats, a whole line and that line's head, remain at the line before
  assign room = BEAT_COUNT_W'((7'd64 - {1'b0, offset}) >> size);
  assign room_wide = BURST_BEATS_W'(room);
  assign beats = (single_line || remaining < room_wide) ? remaining : room_wide;
  assign last = (beats == remaining);

  assign out_valid = active;
  assign out_line.line = line;
  assign out_line.offset = offset;
  assign out_line.size = size;
  assign out_line.beats = BEAT_COUNT_W'(beats);
  assign out_line.wrap_mask = single_line ? wrap_mask : '1;
  assign out_line.last = last;
  assign out_line.whole = reenter && first_record;
  assign out_line.reuse = reenter && last;
  assign out_line.bank_last = reenter ? (!first_record && remaining == tail_beats) : last;
  assign out_info = info;

  assign advance = active && out_ready;
  assign in_ready = !active || (out_ready && last);
  assign load = in_valid && in_ready;

  // next line, wrapping inside the region. A legal burst stays inside its page, so only the
  // line bits of the page count, which keeps the carry chain short on the late ready path.
  assign line_mask_wide = LINE_IN_PAGE_W'(line_wrap_mask);
  assign line_in_page = line[LINE_IN_PAGE_W-1:0];
  assign line_in_page_step = line_in_page + 1'b1;
  assign line_step = {
    line[LINE_ADDR_W-1:LINE_IN_PAGE_W],
    wrap_lines ? ((line_in_page & ~line_mask_wide) | (line_in_page_step & line_mask_wide))
               : line_in_page_step
  };

  assign aligned_offset = in_addr[LINE_OFF_W-1:0] & ~LINE_OFF_W'((7'd1 << in_size) - 7'd1);
  assign region = (REGION_W'(in_len[3:0]) + REGION_W'(1)) << in_size;
  assign tail_bytes = (LINE_OFF_W + 1)'(LINE_BYTES) + {1'b0, aligned_offset};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (load) begin
      active <= 1'b1;
    end else if (advance && last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      line           <= in_addr[ADDR_W-1:LINE_OFF_W];
      offset         <= aligned_offset;
      size           <= in_size;
      remaining      <= BURST_BEATS_W'(in_len) + 1'b1;
      info           <= in_info;
      single_line    <= in_wrap && (region <= REGION_W'(LINE_BYTES));
      wrap_mask      <= LINE_OFF_W'(region - 1'b1);
      wrap_lines     <= in_wrap && (region > REGION_W'(LINE_BYTES));
      line_wrap_mask <= LINE_WRAP_W'(region[REGION_W-1:LINE_OFF_W] - 1'b1);
      reenter        <= in_wrap && (region > REGION_W'(LINE_BYTES)) && (aligned_offset != '0);
      first_record   <= 1'b1;
      tail_beats     <= BURST_BEATS_W'(tail_bytes >> in_size);
    end else if (advance) begin
      line         <= line_step;
      offset       <= '0;
      remaining    <= remaining - beats;
      first_record <= 1'b0;
    end
  end

endmodule
