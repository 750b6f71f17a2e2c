module sea_devmem_host_checker
  import sea_pkg::*;
  import sea_devmem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     req_valid,
    input logic     req_free,
    input logic     in_valid,
    input logic     alloc_found,
    input logic                   write_valid,
    input logic                   write_ready,
    input logic [LINE_ADDR_W-1:0] write_line,
    input logic [ HOST_TAG_W-1:0] write_tag,
    input logic [HOST_SLOT_W-1:0] write_slot,
    input logic                   stray_beat,
    input logic                   err_valid,
    input logic                   err_taken,
    input logic     rsp_valid,
    input logic     rsp_ready,
    input d2h_rsp_t rsp
);

  localparam int unsigned COUNT_W = $clog2(HOST_SLOTS + 2);

  logic [COUNT_W-1:0] outstanding;

  // requests in, credits out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(req_valid) - COUNT_W'(req_free);
    end
  end

  within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= HOST_SLOTS);

  no_free_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_free |-> outstanding != '0 || req_valid);

  slot_for_every_request :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> alloc_found);

  sea_handshake_checker #(
      .T(logic [LINE_ADDR_W+HOST_TAG_W+HOST_SLOT_W-1:0])
  ) u_write (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (write_valid),
      .ready  (write_ready),
      .payload({write_line, write_tag, write_slot})
  );

  stray_reported :
  assert property (@(posedge clk) disable iff (!rst_n) stray_beat |=> err_valid);

  error_held :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_taken |=> err_valid);

  rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

endmodule
