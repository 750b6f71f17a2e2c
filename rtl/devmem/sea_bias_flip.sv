module sea_bias_flip
  import sea_pkg::*;
  import sea_devmem_pkg::*;
#(
    parameter int unsigned BANKS = 4,
    parameter int unsigned CONTEXT = CONTEXT_SW,
    localparam int unsigned LINES_PER_BANK = LINES_PER_PAGE / BANKS,
    localparam int unsigned ISSUED_W = $clog2(LINES_PER_BANK + 1)
) (
    input logic clk,
    input logic rst_n,

    // target 0 host bias, 1 device bias
    input  logic              start,
    input  logic [PAGE_W-1:0] start_page,
    input  logic              start_target,
    // the other context holds this page
    input  logic              other_marks_page,
    output logic              busy,
    output logic              mark_valid,
    output logic [PAGE_W-1:0] mark_page,
    output logic              mark_target,
    output logic              finish,
    // the table update failed and the page stays in host bias
    output logic              failed,
    // every line of the page has been flushed
    output logic              flushed,
    // the flush passes misses that wait for the home
    output logic              pass_home,
    // host requests to the page are served as host bias
    output logic              serve_host,

    // bias lookups and the table update
    output logic          request_valid,
    input  logic          request_ready,
    output bias_request_t request,
    input  logic          answer_valid,
    input  logic          answer_device,
    input  logic          answer_error,
    input  logic          answer_failed,
    input  logic          table_done,

    // line clean-invalidates, one stream per bank
    output logic [BANKS-1:0]                  op_valid,
    input  logic [BANKS-1:0]                  op_ready,
    output logic [BANKS-1:0][LINE_ADDR_W-1:0] op_line,
    input  logic [BANKS-1:0]                  op_done,

    // BiasAcquire, BiasGrant and BiasGrantAck
    output logic                   acquire_valid,
    input  logic                   acquire_ready,
    output logic [LINE_ADDR_W-1:0] acquire_line,
    input  logic                   bias_grant,
    output logic                   grant_ack_valid,
    input  logic                   grant_ack_ready
);

  localparam int unsigned DONE_W = $clog2(LINES_PER_PAGE + 1);

  typedef enum logic [3:0] {
    FLIP_IDLE,
    FLIP_CHECK,
    FLIP_CHECK_WAIT,
    FLIP_FLUSH,
    FLIP_ACQUIRE,
    FLIP_GRANT_WAIT,
    FLIP_UPDATE,
    FLIP_UPDATE_WAIT,
    FLIP_WRITE_WAIT,
    FLIP_GRANT_ACK,
    FLIP_FINISH
  } flip_state_e;

  flip_state_e state;
  logic [BANKS-1:0][ISSUED_W-1:0] issued;
  logic [DONE_W-1:0] done_count;
  logic [DONE_W-1:0] done_now;
  logic again;
  logic restart;
  logic found_host;

  assign busy = (state != FLIP_IDLE);
  assign mark_valid = busy;
  assign finish = (state == FLIP_FINISH);
  assign flushed = (state == FLIP_FLUSH) && (done_count == DONE_W'(LINES_PER_PAGE));
  assign restart = flushed && again;

  // A flip to device bias of a failed page flushes it twice. The first flush passes misses
  // that wait for the home, because their grants may need host requests that stay parked until
  // this flush ends. The second waits for them and drops the lines their grants installed.
  assign pass_home = !mark_target || again;

  always_ff @(posedge clk) begin
    if (!rst_n || state == FLIP_IDLE) begin
      again <= 1'b0;
    end else if (state == FLIP_CHECK_WAIT && answer_valid) begin
      again <= mark_target && answer_failed;
    end else if (restart) begin
      again <= 1'b0;
    end
  end

  // A flip to device bias that found the page in host bias holds no line the device read
  // directly, and after the first flush neither does one of a failed page. Host requests are
  // then served as host bias whatever their lookups give, until BiasGrant stops the home.
  always_ff @(posedge clk) begin
    if (!rst_n || state == FLIP_IDLE) begin
      found_host <= 1'b0;
    end else if (state == FLIP_CHECK_WAIT && answer_valid) begin
      found_host <= mark_target && !answer_device;
    end
  end
  assign serve_host = found_host && !again;

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      mark_page   <= start_page;
      mark_target <= start_target;
    end
  end

  always_comb begin
    done_now = '0;
    for (int b = 0; b < BANKS; b++) begin
      done_now += DONE_W'(op_done[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FLIP_IDLE;
    end else begin
      unique case (state)
        FLIP_IDLE: begin
          if (start) begin
            state <= FLIP_CHECK;
          end
        end
        FLIP_CHECK: begin
          if (request_ready && !other_marks_page) begin
            state <= FLIP_CHECK_WAIT;
          end
        end
        FLIP_CHECK_WAIT: begin
          if (answer_valid) begin
            state <= (answer_device == mark_target) ? FLIP_FINISH : FLIP_FLUSH;
          end
        end
        FLIP_FLUSH: begin
          if (flushed && !again) begin
            state <= mark_target ? FLIP_ACQUIRE : FLIP_UPDATE;
          end
        end
        FLIP_ACQUIRE: begin
          if (acquire_ready) begin
            state <= FLIP_GRANT_WAIT;
          end
        end
        FLIP_GRANT_WAIT: begin
          if (bias_grant) begin
            state <= FLIP_UPDATE;
          end
        end
        FLIP_UPDATE: begin
          if (request_ready) begin
            state <= FLIP_UPDATE_WAIT;
          end
        end
        FLIP_UPDATE_WAIT: begin
          if (answer_valid) begin
            // a failed update still ends the home's acquisition
            if (!answer_error) begin
              state <= FLIP_WRITE_WAIT;
            end else begin
              state <= mark_target ? FLIP_GRANT_ACK : FLIP_FINISH;
            end
          end
        end
        FLIP_WRITE_WAIT: begin
          if (table_done) begin
            state <= mark_target ? FLIP_GRANT_ACK : FLIP_FINISH;
          end
        end
        FLIP_GRANT_ACK: begin
          if (grant_ack_ready) begin
            state <= FLIP_FINISH;
          end
        end
        default: begin
          state <= FLIP_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == FLIP_IDLE) begin
      failed <= 1'b0;
    end else if (state == FLIP_UPDATE_WAIT && answer_valid && answer_error) begin
      failed <= 1'b1;
    end
  end

  // flush: each bank takes the page's lines it owns
  always_ff @(posedge clk) begin
    if (!rst_n || state == FLIP_CHECK_WAIT || restart) begin
      issued     <= '0;
      done_count <= '0;
    end else if (state == FLIP_FLUSH) begin
      for (int b = 0; b < BANKS; b++) begin
        if (op_valid[b] && op_ready[b]) begin
          issued[b] <= issued[b] + 1'b1;
        end
      end
      done_count <= done_count + done_now;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      op_valid[b] = (state == FLIP_FLUSH) && (issued[b] != ISSUED_W'(LINES_PER_BANK));
      op_line[b]  = {mark_page, LINE_IN_PAGE_W'(int'(issued[b]) * BANKS + b)};
    end
  end

  always_comb begin
    request        = '0;
    request.source = BSRC_CONTEXT;
    request.id     = MSHR_IDX_W'(CONTEXT);
    request.page   = mark_page;
    request.update = (state == FLIP_UPDATE);
    request.value  = mark_target;
  end
  assign request_valid = (state == FLIP_CHECK && !other_marks_page) || state == FLIP_UPDATE;

  assign acquire_valid   = (state == FLIP_ACQUIRE);
  assign acquire_line    = {mark_page, LINE_IN_PAGE_W'(0)};
  assign grant_ack_valid = (state == FLIP_GRANT_ACK);

endmodule
