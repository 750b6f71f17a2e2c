module sea_bias_flip_formal_checker
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter  int unsigned BANKS         = 4,
    // inputs are assumed in a proof and asserted in simulation
    parameter  bit          ASSUME_INPUTS = 1'b0,
    localparam int unsigned COUNT_W       = $clog2(LINES_PER_PAGE + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic              busy,
    input logic              finish,
    input logic [PAGE_W-1:0] mark_page,
    // a second flush of the page starts
    input logic              restart,

    input logic                              request_valid,
    input logic                              request_ready,
    input logic                              request_update,
    input logic                              answer_valid,
    input logic                              answer_error,
    input logic                              table_done,
    input logic [BANKS-1:0]                  op_valid,
    input logic [BANKS-1:0]                  op_ready,
    input logic [BANKS-1:0][LINE_ADDR_W-1:0] op_line,
    input logic [BANKS-1:0]                  op_done
);

  logic [LINES_PER_PAGE-1:0]              issued;
  logic [         BANKS-1:0][COUNT_W-1:0] outstanding;
  logic                                   flushed;
  logic                                   update_sent;
  logic                                   write_answered;
  logic [         BANKS-1:0]              taken;

  assign taken = op_valid & op_ready;

  // line operations and table write of the flip in progress
  always_ff @(posedge clk) begin
    if (!rst_n || (start && !busy)) begin
      issued         <= '0;
      outstanding    <= '0;
      flushed        <= 1'b0;
      update_sent    <= 1'b0;
      write_answered <= 1'b0;
    end else if (restart) begin
      issued <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (taken[b]) begin
          issued[op_line[b][LINE_IN_PAGE_W-1:0]] <= 1'b1;
        end
        outstanding[b] <= outstanding[b] + COUNT_W'(taken[b]) - COUNT_W'(op_done[b]);
      end
      if (taken != '0) begin
        flushed <= 1'b1;
      end
      if (request_valid && request_ready && request_update) begin
        update_sent <= 1'b1;
      end
      if (update_sent && (table_done || (answer_valid && answer_error))) begin
        write_answered <= 1'b1;
      end
    end
  end

  // every line of the page once a flush, and the flip ends only after all of them and the table
  // write
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    op_of_page_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !taken[b] || (op_line[b][LINE_ADDR_W-1:LINE_IN_PAGE_W] == mark_page
                      && !issued[op_line[b][LINE_IN_PAGE_W-1:0]]));
  end

  finish_after_line_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      !finish || !flushed || (issued == '1 && outstanding == '0));

  finish_after_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) !finish || !update_sent || write_answered);

  // a bank reports only operations it took
  if (ASSUME_INPUTS) begin : g_assume
    done_of_taken_op :
    assume property (@(posedge clk) disable iff (!rst_n) (op_done & ~outstanding_nonzero(
        outstanding
    )) == '0);
  end else begin : g_assert
    done_of_taken_op :
    assert property (@(posedge clk) disable iff (!rst_n) (op_done & ~outstanding_nonzero(
        outstanding
    )) == '0);
  end

  function automatic logic [BANKS-1:0] outstanding_nonzero(logic [BANKS-1:0][COUNT_W-1:0] counts);
    logic [BANKS-1:0] nonzero;
    for (int b = 0; b < BANKS; b++) nonzero[b] = counts[b] != '0;
    return nonzero;
  endfunction

endmodule
