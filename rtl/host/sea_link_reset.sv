module sea_link_reset (
    input  logic clk,
    input  logic rst_n,
    input  logic sweep_done,
    input  logic reset_ack,
    output logic send_reset,
    output logic awaiting_ack,
    output logic link_established,
    output logic link_up
);

  typedef enum logic [1:0] {
    LINK_SWEEP,
    LINK_SEND,
    LINK_WAIT_ACK,
    LINK_UP
  } link_state_e;

  link_state_e state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LINK_SWEEP;
    end else begin
      unique case (state)
        LINK_SWEEP: begin
          if (sweep_done) begin
            state <= LINK_SEND;
          end
        end
        LINK_SEND: begin
          state <= LINK_WAIT_ACK;
        end
        LINK_WAIT_ACK: begin
          if (reset_ack) begin
            state <= LINK_UP;
          end
        end
        default: begin
          state <= LINK_UP;
        end
      endcase
    end
  end

  assign send_reset = (state == LINK_SEND);
  assign awaiting_ack = (state == LINK_WAIT_ACK);
  assign link_established = (state == LINK_UP);

  // up from the cycle after the ack arrives, while it sits in the input register
  assign link_up = link_established || reset_ack;

endmodule
