module sea_top_err_merge
  import sea_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          sea_err_if.dst link_err,
          sea_err_if.dst devmem_err,
          sea_err_if.dst bias_err,
          sea_err_if.src merged
);

  localparam int unsigned SOURCES = 3;

  logic        [SOURCES-1:0] incoming;
  err_report_t               report     [SOURCES];
  logic        [SOURCES-1:0] slot_valid;
  err_report_t               slot       [SOURCES];
  logic        [SOURCES-1:0] drain;
  logic                      out_valid;
  err_report_t               out_err;
  logic                      out_lost;

  assign incoming = {bias_err.valid, devmem_err.valid, link_err.valid};
  assign report[0] = link_err.err;
  assign report[1] = devmem_err.err;
  assign report[2] = bias_err.err;

  // one report a cycle, lowest source first; a second report from a source whose first still
  // waits is dropped
  assign drain = slot_valid & (~slot_valid + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      out_valid  <= 1'b0;
      out_lost   <= 1'b0;
    end else begin
      slot_valid <= (slot_valid & ~drain) | incoming;
      out_valid  <= slot_valid != '0;
      out_lost   <= (incoming & slot_valid & ~drain) != '0 || link_err.lost || devmem_err.lost
                    || bias_err.lost;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (incoming[i] && (!slot_valid[i] || drain[i])) slot[i] <= report[i];
      if (drain[i]) out_err <= slot[i];
    end
  end

  assign merged.valid = out_valid;
  assign merged.err   = out_err;
  assign merged.lost  = out_lost;

endmodule
