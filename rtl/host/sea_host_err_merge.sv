module sea_host_err_merge
  import sea_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          rsp_error,
    input  logic        [ BANK_IDX_W-1:0] rsp_error_bank,
    input  logic                          data_error,
    input  logic        [ BANK_IDX_W-1:0] data_error_bank,
    input  logic                          snoop_error,
    input  logic        [LINE_ADDR_W-1:0] snoop_error_line,
    output logic                          err_valid,
    output err_report_t                   err,
    output logic                          err_lost
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_RSP = 0;
  localparam int unsigned SOURCE_DATA = 1;
  localparam int unsigned SOURCE_SNOOP = 2;

  logic        [   SOURCES-1:0] incoming;
  err_report_t                  report     [SOURCES];
  logic        [   SOURCES-1:0] slot_valid;
  err_report_t                  slot       [SOURCES];
  logic        [   SOURCES-1:0] drain;
  logic        [BANK_IDX_W-1:0] snoop_bank;

  if (BANKS > 1) begin : g_snoop_bank
    assign snoop_bank = BANK_IDX_W'(snoop_error_line[$clog2(BANKS)-1:0]);
  end else begin : g_single_bank
    assign snoop_bank = '0;
  end

  assign incoming[SOURCE_RSP]   = rsp_error;
  assign incoming[SOURCE_DATA]  = data_error;
  assign incoming[SOURCE_SNOOP] = snoop_error;

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      report[i]      = '0;
      report[i].kind = ERR_PROTOCOL;
    end
    report[SOURCE_RSP].bank   = rsp_error_bank;
    report[SOURCE_DATA].bank  = data_error_bank;
    report[SOURCE_SNOOP].bank = snoop_bank;
    report[SOURCE_SNOOP].line = snoop_error_line;
  end

  // one report a cycle, lowest source first
  // a second error from a source whose first still waits is dropped
  assign drain = slot_valid & (~slot_valid + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      err_valid  <= 1'b0;
      err_lost   <= 1'b0;
    end else begin
      slot_valid <= (slot_valid & ~drain) | incoming;
      err_valid  <= (slot_valid != '0);
      err_lost   <= (incoming & slot_valid & ~drain) != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (incoming[i] && (!slot_valid[i] || drain[i])) begin
        slot[i] <= report[i];
      end
      if (drain[i]) begin
        err <= slot[i];
      end
    end
  end

endmodule
