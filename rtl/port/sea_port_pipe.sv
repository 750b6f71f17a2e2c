module sea_port_pipe #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  // two entries with the head always in one register, so the output needs no read mux
  logic head_valid;
  logic spare_valid;
  T     head;
  T     spare;
  logic push;
  logic pop;

  assign in_ready  = !spare_valid;
  assign out_valid = head_valid;
  assign out_data  = head;
  assign push      = in_valid && in_ready;
  assign pop       = head_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (pop) begin
        head_valid  <= spare_valid || push;
        spare_valid <= 1'b0;
      end else if (push) begin
        head_valid  <= 1'b1;
        spare_valid <= head_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head <= spare_valid ? spare : in_data;
    end else if (push && !head_valid) begin
      head <= in_data;
    end
    if (push && head_valid && !pop) begin
      spare <= in_data;
    end
  end

endmodule
