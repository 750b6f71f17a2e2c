module sea_xbar_syn
  import sea_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    // ports' per-bank queues, port p bank b at p * BANKS + b
    input  logic      [PORTS*BANKS-1:0] port_req_valid,
    input  bank_req_t [PORTS*BANKS-1:0] port_req,
    output logic      [PORTS*BANKS-1:0] port_req_ready,

    // banks
    output logic      [BANKS-1:0] bank_req_valid,
    output bank_req_t [BANKS-1:0] bank_req,
    input  logic      [BANKS-1:0] bank_req_ready,
    input  logic      [BANKS-1:0] bank_rsp_valid,
    input  bank_rsp_t [BANKS-1:0] bank_rsp,
    output logic      [BANKS-1:0] bank_rsp_ready,

    // response beats to the ports
    output logic      [PORTS-1:0] port_rsp_valid,
    output bank_rsp_t [PORTS-1:0] port_rsp,
    input  logic      [PORTS-1:0] port_rsp_ready,
    output logic      [PORTS-1:0] port_rsp_second_valid,
    output bank_rsp_t [PORTS-1:0] port_rsp_second,
    input  logic      [PORTS-1:0] port_rsp_second_ready
);

  logic rst_n_delayed;
  logic rst_n_sync;

  sea_req_if port_req_bus[PORTS*BANKS] ();
  sea_req_if bank_req_bus[BANKS] ();
  sea_rsp_if bank_rsp_bus[BANKS] ();
  sea_rsp_if port_rsp_bus[PORTS] ();
  sea_rsp_if port_rsp_second_bus[PORTS] ();

  // reset as the top level synchronizes it
  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  assign rst_n_sync = rst_n & rst_n_delayed;

  for (genvar q = 0; q < PORTS * BANKS; q++) begin : g_queue
    assign port_req_bus[q].valid = port_req_valid[q];
    assign port_req_bus[q].req   = port_req[q];
    assign port_req_ready[q]     = port_req_bus[q].ready;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_req_valid[b]     = bank_req_bus[b].valid;
    assign bank_req[b]           = bank_req_bus[b].req;
    assign bank_req_bus[b].ready = bank_req_ready[b];
    assign bank_rsp_bus[b].valid = bank_rsp_valid[b];
    assign bank_rsp_bus[b].rsp   = bank_rsp[b];
    assign bank_rsp_ready[b]     = bank_rsp_bus[b].ready;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign port_rsp_valid[p]            = port_rsp_bus[p].valid;
    assign port_rsp[p]                  = port_rsp_bus[p].rsp;
    assign port_rsp_bus[p].ready        = port_rsp_ready[p];
    assign port_rsp_second_valid[p]     = port_rsp_second_bus[p].valid;
    assign port_rsp_second[p]           = port_rsp_second_bus[p].rsp;
    assign port_rsp_second_bus[p].ready = port_rsp_second_ready[p];
  end

  sea_xbar #(
      .PORTS(PORTS),
      .BANKS(BANKS)
  ) u_xbar (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .port_req       (port_req_bus),
      .bank_req       (bank_req_bus),
      .bank_rsp       (bank_rsp_bus),
      .port_rsp       (port_rsp_bus),
      .port_rsp_second(port_rsp_second_bus)
  );

endmodule
