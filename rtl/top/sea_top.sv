module sea_top
  import sea_pkg::*;
#(
    parameter int unsigned CAPACITY       = 512 * 1024,
    parameter int unsigned WAYS           = 8,
    parameter int unsigned BANKS          = 4,
    parameter int unsigned PORTS          = 4,
    parameter int unsigned MSHRS          = 96,
    parameter int unsigned STRIDE_ENGINES = 16,
    parameter int unsigned WALKERS        = 4,
    parameter bit          DEVICE_MEM     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // accelerator ports, write address
    input  logic [PORTS-1:0]                 s_axi_awvalid,
    output logic [PORTS-1:0]                 s_axi_awready,
    input  logic [PORTS-1:0][  AXI_ID_W-1:0] s_axi_awid,
    input  logic [PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [PORTS-1:0][           7:0] s_axi_awlen,
    input  logic [PORTS-1:0][           2:0] s_axi_awsize,
    input  logic [PORTS-1:0][           1:0] s_axi_awburst,
    input  logic [PORTS-1:0][  AWUSER_W-1:0] s_axi_awuser,

    // accelerator ports, write data
    input  logic [PORTS-1:0]                 s_axi_wvalid,
    output logic [PORTS-1:0]                 s_axi_wready,
    input  logic [PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic [PORTS-1:0]                 s_axi_wlast,

    // accelerator ports, write response
    output logic [PORTS-1:0]               s_axi_bvalid,
    input  logic [PORTS-1:0]               s_axi_bready,
    output logic [PORTS-1:0][AXI_ID_W-1:0] s_axi_bid,
    output logic [PORTS-1:0][         1:0] s_axi_bresp,

    // accelerator ports, read address
    input  logic [PORTS-1:0]                 s_axi_arvalid,
    output logic [PORTS-1:0]                 s_axi_arready,
    input  logic [PORTS-1:0][  AXI_ID_W-1:0] s_axi_arid,
    input  logic [PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [PORTS-1:0][           7:0] s_axi_arlen,
    input  logic [PORTS-1:0][           2:0] s_axi_arsize,
    input  logic [PORTS-1:0][           1:0] s_axi_arburst,
    input  logic [PORTS-1:0][  ARUSER_W-1:0] s_axi_aruser,

    // accelerator ports, read data
    output logic [PORTS-1:0]                 s_axi_rvalid,
    input  logic [PORTS-1:0]                 s_axi_rready,
    output logic [PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid,
    output logic [PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata,
    output logic [PORTS-1:0][           1:0] s_axi_rresp,
    output logic [PORTS-1:0]                 s_axi_rlast,

    // apb4 registers
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq,

    // link, device to host requests
    output logic                   d2h_req_valid,
    output logic [            3:0] d2h_req_opcode,
    output logic [ LINK_TAG_W-1:0] d2h_req_tag,
    output logic [LINE_ADDR_W-1:0] d2h_req_line,
    input  logic                   d2h_req_credit,

    // link, device to host snoop responses
    output logic                d2h_snprsp_valid,
    output logic [         1:0] d2h_snprsp_opcode,
    output logic [SNP_ID_W-1:0] d2h_snprsp_id,
    input  logic                d2h_snprsp_credit,

    // link, device to host data
    output logic                  d2h_data_valid,
    output logic [           1:0] d2h_data_kind,
    output logic [LINK_TAG_W-1:0] d2h_data_tag,
    output logic                  d2h_data_beat,
    output logic                  d2h_data_poison,
    output logic [    BEAT_W-1:0] d2h_data_data,
    input  logic                  d2h_data_credit,

    // link, device to host responses (d build)
    output logic                  d2h_rsp_valid,
    output logic [           1:0] d2h_rsp_opcode,
    output logic [HOST_TAG_W-1:0] d2h_rsp_tag,
    input  logic                  d2h_rsp_credit,

    // link, host to device responses
    input  logic                  h2d_rsp_valid,
    input  logic [           3:0] h2d_rsp_opcode,
    input  logic                  h2d_rsp_with_data,
    input  logic [LINK_TAG_W-1:0] h2d_rsp_tag,
    output logic                  h2d_rsp_credit,

    // link, host to device snoops
    input  logic                   h2d_snp_valid,
    input  logic [            1:0] h2d_snp_opcode,
    input  logic [   SNP_ID_W-1:0] h2d_snp_id,
    input  logic                   h2d_snp_grant_pending,
    input  logic [ LINK_TAG_W-1:0] h2d_snp_grant_tag,
    input  logic [LINE_ADDR_W-1:0] h2d_snp_line,
    output logic                   h2d_snp_credit,

    // link, host to device data
    input  logic                  h2d_data_valid,
    input  logic                  h2d_data_kind,
    input  logic [LINK_TAG_W-1:0] h2d_data_tag,
    input  logic                  h2d_data_beat,
    input  logic                  h2d_data_poison,
    input  logic [  BEAT_W/8-1:0] h2d_data_mask,
    input  logic [    BEAT_W-1:0] h2d_data_data,
    output logic                  h2d_data_credit,

    // link, host to device requests (d build)
    input  logic                   h2d_req_valid,
    input  logic                   h2d_req_opcode,
    input  logic [ HOST_TAG_W-1:0] h2d_req_tag,
    input  logic [LINE_ADDR_W-1:0] h2d_req_line,
    output logic                   h2d_req_credit,

    // device memory master (d build), write address
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [DEV_AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,

    // device memory master, write data
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [DEV_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [DEV_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic [DEV_AXI_USER_W-1:0] m_axi_wuser,

    // device memory master, write response
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [DEV_AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    // device memory master, read address
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [DEV_AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,

    // device memory master, read data
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [  DEV_AXI_ID_W-1:0] m_axi_rid,
    input  logic [DEV_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic [DEV_AXI_USER_W-1:0] m_axi_ruser
);

  // parameter ranges
  if (CAPACITY < CAPACITY_MIN || CAPACITY > CAPACITY_MAX || (CAPACITY & (CAPACITY - 1)) != 0)
  begin : g_bad_capacity
    $error("sea_top: CAPACITY must be a power of two from 64 KiB to 2 MiB");
  end
  if (WAYS != 4 && WAYS != 8 && WAYS != 16) begin : g_bad_ways
    $error("sea_top: WAYS must be 4, 8 or 16");
  end
  if (BANKS != 1 && BANKS != 2 && BANKS != 4 && BANKS != 8) begin : g_bad_banks
    $error("sea_top: BANKS must be 1, 2, 4 or 8");
  end
  if (PORTS < 1 || PORTS > MAX_PORTS) begin : g_bad_ports
    $error("sea_top: PORTS must be 1 to 8");
  end
  if (MSHRS < 8 || MSHRS > MAX_MSHRS || (MSHRS % BANKS) != 0) begin : g_bad_mshrs
    $error("sea_top: MSHRS must be 8 to 128 and a multiple of BANKS");
  end
  if (STRIDE_ENGINES < 4 || STRIDE_ENGINES > MAX_STRIDE_ENGINES) begin : g_bad_engines
    $error("sea_top: STRIDE_ENGINES must be 4 to 32");
  end
  if (WALKERS < 1 || WALKERS > MAX_WALKERS) begin : g_bad_walkers
    $error("sea_top: WALKERS must be 1 to 8");
  end
  logic    rst_n_delayed;
  logic    rst_n_sync;
  logic    link_up;
  logic    sweep_done;
  window_t host_window;
  window_t dev_window;

  sea_req_if port_req[PORTS*BANKS] ();
  sea_rsp_if port_rsp[PORTS] ();
  sea_rsp_if port_rsp_second[PORTS] ();
  sea_req_if bank_req[BANKS] ();
  sea_rsp_if bank_rsp[BANKS] ();
  sea_lreq_if lreq[BANKS] ();
  sea_lrsp_if lrsp[BANKS] ();
  sea_snp_if snoop[BANKS] ();
  sea_ldata_if snoop_data[BANKS] ();
  sea_ldata_if wb_data[BANKS] ();
  sea_bank_ctrl_if bank_ctrl[BANKS] ();
  sea_bank_op_if maint_op[BANKS] ();
  sea_bank_op_if bank_op[BANKS] ();
  sea_bank_op_if flip_ops[BANKS] ();
  sea_err_if agent_err ();
  sea_err_if link_err ();
  sea_hostmem_if host_mem ();
  sea_devmem_bank_if bank_devmem[BANKS] ();
  sea_bias_bank_if bank_bias[BANKS] ();

  logic [BANKS-1:0] bank_sweep_done;

  // prefetch: stride and walker units, their bank and port interfaces, and the register group
  sea_pf_req_if stride_pf[BANKS] ();
  sea_pf_req_if walker_pf[BANKS] ();
  sea_pf_probe_if pf_probe[BANKS] ();
  sea_pf_answer_if pf_answer[BANKS] ();
  sea_train_if pf_train[BANKS] ();
  sea_pf_hint_if pf_hint[PORTS] ();
  sea_pf_use_if pf_use ();
  sea_pf_ctrl_if stride_ctrl ();
  sea_pf_ctrl_if walker_ctrl ();
  sea_regs_pf_if #(.BANKS(BANKS)) regs_pf ();

  sea_pf_pkg::pf_ctrl_t pf_fields;

  assign pf_fields.stride_en    = regs_pf.stride_enable;
  assign pf_fields.walk_en      = regs_pf.walk_enable;
  assign pf_fields.reserve      = regs_pf.reserve;
  assign pf_fields.walk_timeout = regs_pf.walk_timeout;
  assign pf_fields.distance_max = regs_pf.distance_max;
  assign pf_fields.affinity     = regs_pf.affinity;
  assign pf_fields.host_window  = host_window;
  assign pf_fields.dev_window   = dev_window;
  assign stride_ctrl.fields     = pf_fields;
  assign walker_ctrl.fields     = pf_fields;

  sea_pf_stride #(
      .BANKS         (BANKS),
      .STRIDE_ENGINES(STRIDE_ENGINES)
  ) u_pf_stride (
      .clk    (clk),
      .rst_n  (rst_n_sync),
      .train  (pf_train),
      .pf     (stride_pf),
      .use_out(pf_use),
      .ctrl   (stride_ctrl)
  );

  sea_pf_walker #(
      .PORTS  (PORTS),
      .BANKS  (BANKS),
      .WALKERS(WALKERS)
  ) u_pf_walker (
      .clk   (clk),
      .rst_n (rst_n_sync),
      .hint  (pf_hint),
      .probe (pf_probe),
      .answer(pf_answer),
      .pf    (walker_pf),
      .use_in(pf_use),
      .ctrl  (walker_ctrl)
  );

  // counters take the banks' pulses, which count events before the training queues; the units'
  // own increments add only their drops
  // verilator lint_off UNUSEDSIGNAL
  sea_pf_pkg::pf_count_t stride_count;
  sea_pf_pkg::pf_count_t walker_count;
  logic [sea_pf_pkg::LATENCY_W-1:0] walker_latency;
  // verilator lint_on UNUSEDSIGNAL

  assign stride_count = stride_ctrl.count;
  assign walker_count = walker_ctrl.count;
  assign walker_latency = walker_ctrl.latency;
  assign regs_pf.latency = stride_ctrl.latency;

  for (genvar b = 0; b < BANKS; b++) begin : g_pf_counts
    assign regs_pf.issued[b]      = pf_train[b].issued;
    assign regs_pf.used[b]        = pf_train[b].used;
    assign regs_pf.late[b]        = pf_train[b].late;
    assign regs_pf.unused[b]      = pf_train[b].unused;
    assign regs_pf.demand_miss[b] = pf_train[b].demand_miss;
    assign regs_pf.hidden[b]      = pf_train[b].hidden_valid ? pf_train[b].hidden_cycles : '0;
    assign regs_pf.dropped[b]     = 4'(pf_train[b].dropped);
  end

  assign regs_pf.dropped[BANKS]   = stride_count.dropped;
  assign regs_pf.dropped[BANKS+1] = walker_count.dropped;

  sea_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_delayed)
  );

  // reset takes effect at the next edge and ends two cycles after rst_n rises
  assign rst_n_sync = rst_n & rst_n_delayed;

  // accelerator ports, closed from the first cycle rst_n is low
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    sea_port #(
        .PORT_INDEX(p),
        .BANKS     (BANKS)
    ) u_port (
        .clk          (clk),
        .rst_n        (rst_n_sync),
        .enable       (link_up && rst_n),
        .host_window  (host_window),
        .dev_window   (dev_window),
        .s_axi_awvalid(s_axi_awvalid[p]),
        .s_axi_awready(s_axi_awready[p]),
        .s_axi_awid   (s_axi_awid[p]),
        .s_axi_awaddr (s_axi_awaddr[p]),
        .s_axi_awlen  (s_axi_awlen[p]),
        .s_axi_awsize (s_axi_awsize[p]),
        .s_axi_awburst(s_axi_awburst[p]),
        .s_axi_awuser (s_axi_awuser[p]),
        .s_axi_wvalid (s_axi_wvalid[p]),
        .s_axi_wready (s_axi_wready[p]),
        .s_axi_wdata  (s_axi_wdata[p]),
        .s_axi_wstrb  (s_axi_wstrb[p]),
        .s_axi_wlast  (s_axi_wlast[p]),
        .s_axi_bvalid (s_axi_bvalid[p]),
        .s_axi_bready (s_axi_bready[p]),
        .s_axi_bid    (s_axi_bid[p]),
        .s_axi_bresp  (s_axi_bresp[p]),
        .s_axi_arvalid(s_axi_arvalid[p]),
        .s_axi_arready(s_axi_arready[p]),
        .s_axi_arid   (s_axi_arid[p]),
        .s_axi_araddr (s_axi_araddr[p]),
        .s_axi_arlen  (s_axi_arlen[p]),
        .s_axi_arsize (s_axi_arsize[p]),
        .s_axi_arburst(s_axi_arburst[p]),
        .s_axi_aruser (s_axi_aruser[p]),
        .s_axi_rvalid (s_axi_rvalid[p]),
        .s_axi_rready (s_axi_rready[p]),
        .s_axi_rid    (s_axi_rid[p]),
        .s_axi_rdata  (s_axi_rdata[p]),
        .s_axi_rresp  (s_axi_rresp[p]),
        .s_axi_rlast  (s_axi_rlast[p]),
        .bank_req     (port_req[p*BANKS+:BANKS]),
        .rsp          (port_rsp[p]),
        .rsp_second   (port_rsp_second[p]),
        .hint         (pf_hint[p])
    );
  end

  sea_xbar #(
      .PORTS(PORTS),
      .BANKS(BANKS)
  ) u_xbar (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .port_req       (port_req),
      .bank_req       (bank_req),
      .bank_rsp       (bank_rsp),
      .port_rsp       (port_rsp),
      .port_rsp_second(port_rsp_second)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    sea_bank #(
        .BANK_INDEX(b),
        .CAPACITY  (CAPACITY),
        .WAYS      (WAYS),
        .BANKS     (BANKS),
        .MSHRS     (MSHRS),
        .DEVICE_MEM(DEVICE_MEM)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n_sync),
        .req  (bank_req[b]),
        .rsp  (bank_rsp[b]),
        .lreq (lreq[b]),
        .lrsp (lrsp[b]),
        .snp      (snoop[b]),
        .snp_data (snoop_data[b]),
        .wb_data  (wb_data[b]),
        .ctrl     (bank_ctrl[b]),
        .op       (bank_op[b]),
        .pf_fields(pf_fields),
        .stride_pf(stride_pf[b]),
        .walker_pf(walker_pf[b]),
        .probe    (pf_probe[b]),
        .answer   (pf_answer[b]),
        .train    (pf_train[b]),
        .devmem   (bank_devmem[b]),
        .bias     (bank_bias[b])
    );

    assign bank_sweep_done[b] = bank_ctrl[b].sweep_done;

    // line operation sequencers of this bank: input i carries source i, so maintenance is
    // input 0 and the two flip contexts are inputs 1 and 2
    sea_bank_op_if op_in[3] ();

    assign op_in[OP_SRC_MAINT].valid = maint_op[b].valid;
    assign op_in[OP_SRC_MAINT].op = maint_op[b].op;
    assign maint_op[b].ready = op_in[OP_SRC_MAINT].ready;
    assign maint_op[b].done = op_in[OP_SRC_MAINT].done;
    assign maint_op[b].done_source = op_in[OP_SRC_MAINT].done_source;
    assign maint_op[b].done_error = op_in[OP_SRC_MAINT].done_error;

    // the bias unit offers both flip contexts' operations on one interface a bank; each goes
    // to the input of its source, which also routes back its done
    assign op_in[OP_SRC_FLIP_SW].valid = flip_ops[b].valid
        && flip_ops[b].op.source == OP_SRC_FLIP_SW;
    assign op_in[OP_SRC_FLIP_SW].op = flip_ops[b].op;
    assign op_in[OP_SRC_FLIP_HOST].valid = flip_ops[b].valid
        && flip_ops[b].op.source == OP_SRC_FLIP_HOST;
    assign op_in[OP_SRC_FLIP_HOST].op = flip_ops[b].op;
    assign flip_ops[b].ready = op_in[OP_SRC_FLIP_SW].ready || op_in[OP_SRC_FLIP_HOST].ready;
    assign flip_ops[b].done = op_in[OP_SRC_FLIP_SW].done || op_in[OP_SRC_FLIP_HOST].done;
    assign flip_ops[b].done_source = bank_op[b].done_source;
    assign flip_ops[b].done_error = bank_op[b].done_error;

    sea_bank_op_arb #(
        .INPUTS(3)
    ) u_op_arb (
        .clk  (clk),
        .rst_n(rst_n_sync),
        .seq  (op_in),
        .bank (bank_op[b])
    );
  end

  assign sweep_done = &bank_sweep_done;

  sea_host_agent #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) u_host_agent (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .sweep_done           (sweep_done),
      .link_up              (link_up),
      .lreq                 (lreq),
      .lrsp                 (lrsp),
      .snp                  (snoop),
      .snp_data             (snoop_data),
      .wb_data              (wb_data),
      .err                  (link_err),
      .dev                  (host_mem),
      .d2h_req_valid        (d2h_req_valid),
      .d2h_req_opcode       (d2h_req_opcode),
      .d2h_req_tag          (d2h_req_tag),
      .d2h_req_line         (d2h_req_line),
      .d2h_req_credit       (d2h_req_credit),
      .d2h_snprsp_valid     (d2h_snprsp_valid),
      .d2h_snprsp_opcode    (d2h_snprsp_opcode),
      .d2h_snprsp_id        (d2h_snprsp_id),
      .d2h_snprsp_credit    (d2h_snprsp_credit),
      .d2h_data_valid       (d2h_data_valid),
      .d2h_data_kind        (d2h_data_kind),
      .d2h_data_tag         (d2h_data_tag),
      .d2h_data_beat        (d2h_data_beat),
      .d2h_data_poison      (d2h_data_poison),
      .d2h_data_data        (d2h_data_data),
      .d2h_data_credit      (d2h_data_credit),
      .d2h_rsp_valid        (d2h_rsp_valid),
      .d2h_rsp_opcode       (d2h_rsp_opcode),
      .d2h_rsp_tag          (d2h_rsp_tag),
      .d2h_rsp_credit       (d2h_rsp_credit),
      .h2d_rsp_valid        (h2d_rsp_valid),
      .h2d_rsp_opcode       (h2d_rsp_opcode),
      .h2d_rsp_with_data    (h2d_rsp_with_data),
      .h2d_rsp_tag          (h2d_rsp_tag),
      .h2d_rsp_credit       (h2d_rsp_credit),
      .h2d_snp_valid        (h2d_snp_valid),
      .h2d_snp_opcode       (h2d_snp_opcode),
      .h2d_snp_id           (h2d_snp_id),
      .h2d_snp_grant_pending(h2d_snp_grant_pending),
      .h2d_snp_grant_tag    (h2d_snp_grant_tag),
      .h2d_snp_line         (h2d_snp_line),
      .h2d_snp_credit       (h2d_snp_credit),
      .h2d_data_valid       (h2d_data_valid),
      .h2d_data_kind        (h2d_data_kind),
      .h2d_data_tag         (h2d_data_tag),
      .h2d_data_beat        (h2d_data_beat),
      .h2d_data_poison      (h2d_data_poison),
      .h2d_data_mask        (h2d_data_mask),
      .h2d_data_data        (h2d_data_data),
      .h2d_data_credit      (h2d_data_credit),
      .h2d_req_valid        (h2d_req_valid),
      .h2d_req_opcode       (h2d_req_opcode),
      .h2d_req_tag          (h2d_req_tag),
      .h2d_req_line         (h2d_req_line),
      .h2d_req_credit       (h2d_req_credit)
  );

  sea_regs_maint_if regs_maint ();

  sea_maint #(
      .CAPACITY(CAPACITY),
      .WAYS    (WAYS),
      .BANKS   (BANKS)
  ) u_maint (
      .clk    (clk),
      .rst_n  (rst_n_sync),
      .regs   (regs_maint),
      .bank_op(maint_op)
  );

  sea_regs_flip_if regs_flip ();

  if (DEVICE_MEM) begin : g_device_memory
    sea_bias_regs_if bias_regs ();
    sea_bias_devmem_if bias_devmem ();
    sea_err_if devmem_err ();
    sea_err_if bias_err ();

    // registers to the bias unit
    assign bias_regs.dev_window   = dev_window;
    assign bias_regs.bias_base    = {regs_flip.bias_base, 3'b000};
    assign bias_regs.config_write = regs_flip.config_write;
    assign bias_regs.flip_go      = regs_flip.start;
    assign bias_regs.flip_page    = regs_flip.page;
    assign bias_regs.flip_target  = regs_flip.target;
    assign regs_flip.busy         = bias_regs.flip_active;
    assign regs_flip.done         = bias_regs.flip_done;
    assign regs_flip.failed       = bias_regs.flip_failed;

    sea_devmem #(
        .BANKS(BANKS)
    ) u_devmem (
        .clk          (clk),
        .rst_n        (rst_n_sync),
        .bank         (bank_devmem),
        .host         (host_mem),
        .bias         (bias_devmem),
        .regs         (bias_regs),
        .errors       (devmem_err),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wuser  (m_axi_wuser),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (axi_resp_e'(m_axi_bresp)),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (axi_resp_e'(m_axi_rresp)),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_ruser  (m_axi_ruser)
    );

    sea_bias #(
        .BANKS(BANKS)
    ) u_bias (
        .clk   (clk),
        .rst_n (rst_n_sync),
        .lookup(bank_bias),
        .ops   (flip_ops),
        .devmem(bias_devmem),
        .regs  (bias_regs),
        .errors(bias_err)
    );

    // link, device memory and bias errors share the log's agent input
    sea_top_err_merge u_err_merge (
        .clk       (clk),
        .rst_n     (rst_n_sync),
        .link_err  (link_err),
        .devmem_err(devmem_err),
        .bias_err  (bias_err),
        .merged    (agent_err)
    );
  end else begin : g_host_memory_only
    // no device memory unit behind the host agent or the banks
    assign host_mem.req_free      = 1'b0;
    assign host_mem.rsp_valid     = 1'b0;
    assign host_mem.rsp           = '0;
    assign host_mem.rdata_valid   = 1'b0;
    assign host_mem.rdata         = '0;
    assign host_mem.acquire_valid = 1'b0;
    assign host_mem.acquire_line  = '0;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank_tie
      assign flip_ops[b].valid                = 1'b0;
      assign flip_ops[b].op                   = '0;
      assign bank_devmem[b].rd_ready          = 1'b0;
      assign bank_devmem[b].fill_valid        = 1'b0;
      assign bank_devmem[b].fill_beat         = 1'b0;
      assign bank_devmem[b].fill_mshr         = '0;
      assign bank_devmem[b].fill_poison       = 1'b0;
      assign bank_devmem[b].fill_data         = '0;
      assign bank_devmem[b].wr_ready          = 1'b0;
      assign bank_devmem[b].wr_done           = 1'b0;
      assign bank_devmem[b].wr_done_victim    = '0;
      assign bank_devmem[b].wr_done_cancelled = 1'b0;
      assign bank_bias[b].lookup_ready        = 1'b0;
      assign bank_bias[b].answer_valid        = 1'b0;
      assign bank_bias[b].answer_mshr         = '0;
      assign bank_bias[b].answer_device       = 1'b0;
      assign bank_bias[b].dev_window          = '0;
      assign bank_bias[b].mark_valid          = '0;
      assign bank_bias[b].mark_page           = '0;
      assign bank_bias[b].pass_home           = '0;

      // the bank keeps these idle in the h build
      // verilator lint_off UNUSEDSIGNAL
      logic unused_bank_device;
      assign unused_bank_device = ^{bank_devmem[b].rd_valid, bank_devmem[b].rd_line,
          bank_devmem[b].rd_mshr, bank_devmem[b].fill_ready, bank_devmem[b].wr_valid,
          bank_devmem[b].wr_line, bank_devmem[b].wr_victim, bank_devmem[b].wr_beat,
          bank_devmem[b].wr_poison, bank_devmem[b].wr_data, bank_devmem[b].cancel_valid,
          bank_devmem[b].cancel_victim, bank_bias[b].lookup_valid, bank_bias[b].lookup_line,
          bank_bias[b].lookup_mshr};
      // verilator lint_on UNUSEDSIGNAL
    end

    assign agent_err.valid = link_err.valid;
    assign agent_err.err   = link_err.err;
    assign agent_err.lost  = link_err.lost;
    assign regs_flip.busy  = 1'b0;
    assign regs_flip.done  = 1'b0;
    assign regs_flip.failed = 1'b0;

    assign m_axi_awvalid   = 1'b0;
    assign m_axi_awid      = '0;
    assign m_axi_awaddr    = '0;
    assign m_axi_awlen     = '0;
    assign m_axi_awsize    = '0;
    assign m_axi_awburst   = '0;
    assign m_axi_wvalid    = 1'b0;
    assign m_axi_wdata     = '0;
    assign m_axi_wstrb     = '0;
    assign m_axi_wlast     = 1'b0;
    assign m_axi_wuser     = '0;
    assign m_axi_bready    = 1'b0;
    assign m_axi_arvalid   = 1'b0;
    assign m_axi_arid      = '0;
    assign m_axi_araddr    = '0;
    assign m_axi_arlen     = '0;
    assign m_axi_arsize    = '0;
    assign m_axi_arburst   = '0;
    assign m_axi_rready    = 1'b0;
  end

  sea_regs #(
      .CAPACITY      (CAPACITY),
      .WAYS          (WAYS),
      .BANKS         (BANKS),
      .PORTS         (PORTS),
      .MSHRS         (MSHRS),
      .STRIDE_ENGINES(STRIDE_ENGINES),
      .WALKERS       (WALKERS),
      .DEVICE_MEM    (DEVICE_MEM)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .sweep_done (sweep_done),
      .link_up    (link_up),
      .host_window(host_window),
      .dev_window (dev_window),
      .bank_ctrl  (bank_ctrl),
      .agent_err  (agent_err),
      .maint      (regs_maint),
      .flip       (regs_flip),
      .pf         (regs_pf)
  );

endmodule
