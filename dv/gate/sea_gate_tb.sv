`timescale 1ns / 1ps

// store and load on port 0 and a load miss on port 1 of the d_pnr build, with a home agent that
// grants every read with data; plain verilog so that icarus runs it on the netlist
module sea_gate_tb;

  localparam integer PORTS = 2;
  localparam integer ID_W = 6;
  localparam integer ADDR_W = 48;
  localparam integer DATA_W = 256;
  localparam integer AWUSER_W = 9;
  localparam integer ARUSER_W = 6;
  localparam integer TAG_W = 13;
  localparam integer LINE_W = 42;
  localparam integer HOST_TAG_W = 6;
  localparam integer DEV_ID_W = 6;
  localparam integer DEV_DATA_W = 512;
  localparam integer CYCLE_LIMIT = 20000;
  localparam integer PENDING = 16;

  localparam [3:0] OP_RD_SHARED = 4'd0;
  localparam [3:0] OP_RD_OWN = 4'd1;
  localparam [3:0] OP_UPGRADE = 4'd2;
  localparam [3:0] OP_LINK_RESET = 4'd15;
  localparam [3:0] RSP_GRANT_E = 4'd1;
  localparam [3:0] RSP_GRANT_M = 4'd2;
  localparam [3:0] RSP_LINK_RESET_ACK = 4'd15;

  localparam [11:0] REG_STATUS = 12'h010;
  localparam [11:0] REG_HOST_BASE_LO = 12'h020;
  localparam [11:0] REG_HOST_LIMIT_LO = 12'h028;
  localparam integer STATUS_LINK_UP = 1;

  localparam [ADDR_W-1:0] STORE_ADDRESS = 48'h0000_0000_1040;
  localparam [ADDR_W-1:0] MISS_ADDRESS = 48'h0000_0000_2080;

  reg                          clk = 1'b0;
  reg                          rst_n = 1'b0;
  integer                      cycle = 0;
  integer                      errors = 0;

  // accelerator ports
  reg     [         PORTS-1:0] s_axi_awvalid = 0;
  wire    [         PORTS-1:0] s_axi_awready;
  reg     [    PORTS*ID_W-1:0] s_axi_awid = 0;
  reg     [  PORTS*ADDR_W-1:0] s_axi_awaddr = 0;
  reg     [       PORTS*8-1:0] s_axi_awlen = 0;
  reg     [       PORTS*3-1:0] s_axi_awsize = 0;
  reg     [       PORTS*2-1:0] s_axi_awburst = 0;
  reg     [PORTS*AWUSER_W-1:0] s_axi_awuser = 0;
  reg     [         PORTS-1:0] s_axi_wvalid = 0;
  wire    [         PORTS-1:0] s_axi_wready;
  reg     [  PORTS*DATA_W-1:0] s_axi_wdata = 0;
  reg     [PORTS*DATA_W/8-1:0] s_axi_wstrb = 0;
  reg     [         PORTS-1:0] s_axi_wlast = 0;
  wire    [         PORTS-1:0] s_axi_bvalid;
  reg     [         PORTS-1:0] s_axi_bready = 0;
  wire    [    PORTS*ID_W-1:0] s_axi_bid;
  wire    [       PORTS*2-1:0] s_axi_bresp;
  reg     [         PORTS-1:0] s_axi_arvalid = 0;
  wire    [         PORTS-1:0] s_axi_arready;
  reg     [    PORTS*ID_W-1:0] s_axi_arid = 0;
  reg     [  PORTS*ADDR_W-1:0] s_axi_araddr = 0;
  reg     [       PORTS*8-1:0] s_axi_arlen = 0;
  reg     [       PORTS*3-1:0] s_axi_arsize = 0;
  reg     [       PORTS*2-1:0] s_axi_arburst = 0;
  reg     [PORTS*ARUSER_W-1:0] s_axi_aruser = 0;
  wire    [         PORTS-1:0] s_axi_rvalid;
  reg     [         PORTS-1:0] s_axi_rready = 0;
  wire    [    PORTS*ID_W-1:0] s_axi_rid;
  wire    [  PORTS*DATA_W-1:0] s_axi_rdata;
  wire    [       PORTS*2-1:0] s_axi_rresp;
  wire    [         PORTS-1:0] s_axi_rlast;

  // registers
  reg                          apb_psel = 0;
  reg                          apb_penable = 0;
  reg                          apb_pwrite = 0;
  reg     [              11:0] apb_paddr = 0;
  reg     [              31:0] apb_pwdata = 0;
  reg     [               3:0] apb_pstrb = 0;
  wire    [              31:0] apb_prdata;
  wire                         apb_pready;
  wire                         apb_pslverr;
  wire                         irq;

  // link
  wire                         d2h_req_valid;
  wire    [               3:0] d2h_req_opcode;
  wire    [         TAG_W-1:0] d2h_req_tag;
  wire    [        LINE_W-1:0] d2h_req_line;
  reg                          d2h_req_credit = 0;
  wire                         d2h_snprsp_valid;
  wire    [               1:0] d2h_snprsp_opcode;
  wire    [               3:0] d2h_snprsp_id;
  reg                          d2h_snprsp_credit = 0;
  wire                         d2h_data_valid;
  wire    [               1:0] d2h_data_kind;
  wire    [         TAG_W-1:0] d2h_data_tag;
  wire                         d2h_data_beat;
  wire                         d2h_data_poison;
  wire    [        DATA_W-1:0] d2h_data_data;
  reg                          d2h_data_credit = 0;
  wire                         d2h_rsp_valid;
  wire    [               1:0] d2h_rsp_opcode;
  wire    [    HOST_TAG_W-1:0] d2h_rsp_tag;
  reg                          d2h_rsp_credit = 0;
  reg                          h2d_rsp_valid = 0;
  reg     [               3:0] h2d_rsp_opcode = 0;
  reg                          h2d_rsp_with_data = 0;
  reg     [         TAG_W-1:0] h2d_rsp_tag = 0;
  wire                         h2d_rsp_credit;
  wire                         h2d_snp_credit;
  reg                          h2d_data_valid = 0;
  reg     [         TAG_W-1:0] h2d_data_tag = 0;
  reg                          h2d_data_beat = 0;
  reg     [        DATA_W-1:0] h2d_data_data = 0;
  wire                         h2d_data_credit;
  wire                         h2d_req_credit;

  // device memory master, idle with the device window empty
  wire                         m_axi_awvalid;
  wire    [      DEV_ID_W-1:0] m_axi_awid;
  wire    [        ADDR_W-1:0] m_axi_awaddr;
  wire    [               7:0] m_axi_awlen;
  wire    [               2:0] m_axi_awsize;
  wire    [               1:0] m_axi_awburst;
  wire                         m_axi_wvalid;
  wire    [    DEV_DATA_W-1:0] m_axi_wdata;
  wire    [  DEV_DATA_W/8-1:0] m_axi_wstrb;
  wire                         m_axi_wlast;
  wire                         m_axi_wuser;
  wire                         m_axi_bready;
  wire                         m_axi_arvalid;
  wire    [      DEV_ID_W-1:0] m_axi_arid;
  wire    [        ADDR_W-1:0] m_axi_araddr;
  wire    [               7:0] m_axi_arlen;
  wire    [               2:0] m_axi_arsize;
  wire    [               1:0] m_axi_arburst;
  wire                         m_axi_rready;

  sea_top dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axi_awvalid        (s_axi_awvalid),
      .s_axi_awready        (s_axi_awready),
      .s_axi_awid           (s_axi_awid),
      .s_axi_awaddr         (s_axi_awaddr),
      .s_axi_awlen          (s_axi_awlen),
      .s_axi_awsize         (s_axi_awsize),
      .s_axi_awburst        (s_axi_awburst),
      .s_axi_awuser         (s_axi_awuser),
      .s_axi_wvalid         (s_axi_wvalid),
      .s_axi_wready         (s_axi_wready),
      .s_axi_wdata          (s_axi_wdata),
      .s_axi_wstrb          (s_axi_wstrb),
      .s_axi_wlast          (s_axi_wlast),
      .s_axi_bvalid         (s_axi_bvalid),
      .s_axi_bready         (s_axi_bready),
      .s_axi_bid            (s_axi_bid),
      .s_axi_bresp          (s_axi_bresp),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .s_axi_arid           (s_axi_arid),
      .s_axi_araddr         (s_axi_araddr),
      .s_axi_arlen          (s_axi_arlen),
      .s_axi_arsize         (s_axi_arsize),
      .s_axi_arburst        (s_axi_arburst),
      .s_axi_aruser         (s_axi_aruser),
      .s_axi_rvalid         (s_axi_rvalid),
      .s_axi_rready         (s_axi_rready),
      .s_axi_rid            (s_axi_rid),
      .s_axi_rdata          (s_axi_rdata),
      .s_axi_rresp          (s_axi_rresp),
      .s_axi_rlast          (s_axi_rlast),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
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
      .h2d_snp_valid        (1'b0),
      .h2d_snp_opcode       (2'd0),
      .h2d_snp_id           (4'd0),
      .h2d_snp_grant_pending(1'b0),
      .h2d_snp_grant_tag    ({TAG_W{1'b0}}),
      .h2d_snp_line         ({LINE_W{1'b0}}),
      .h2d_snp_credit       (h2d_snp_credit),
      .h2d_data_valid       (h2d_data_valid),
      .h2d_data_kind        (1'b0),
      .h2d_data_tag         (h2d_data_tag),
      .h2d_data_beat        (h2d_data_beat),
      .h2d_data_poison      (1'b0),
      .h2d_data_mask        ({DATA_W / 8{1'b0}}),
      .h2d_data_data        (h2d_data_data),
      .h2d_data_credit      (h2d_data_credit),
      .h2d_req_valid        (1'b0),
      .h2d_req_opcode       (1'b0),
      .h2d_req_tag          ({HOST_TAG_W{1'b0}}),
      .h2d_req_line         ({LINE_W{1'b0}}),
      .h2d_req_credit       (h2d_req_credit),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (1'b1),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (1'b1),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wuser          (m_axi_wuser),
      .m_axi_bvalid         (1'b0),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            ({DEV_ID_W{1'b0}}),
      .m_axi_bresp          (2'd0),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (1'b1),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_rvalid         (1'b0),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            ({DEV_ID_W{1'b0}}),
      .m_axi_rdata          ({DEV_DATA_W{1'b0}}),
      .m_axi_rresp          (2'd0),
      .m_axi_rlast          (1'b0),
      .m_axi_ruser          (1'b0)
  );

  // the netlist has its parameters built in
`ifdef SEA_GATE_RTL
  defparam dut.CAPACITY = 65536;
  defparam dut.WAYS = 4;
  defparam dut.BANKS = 2;
  defparam dut.PORTS = PORTS;
  defparam dut.MSHRS = 8;
  defparam dut.STRIDE_ENGINES = 4;
  defparam dut.WALKERS = 1;
  defparam dut.DEVICE_MEM = 1'b1;
`endif

  always #0.938 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == CYCLE_LIMIT) begin
      $display("gate test: FAILED, watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // host memory holds a pattern of its line address
  function [DATA_W-1:0] host_beat;
    input [LINE_W-1:0] line;
    input beat;
    begin
      host_beat = {8{line[29:0], beat, 1'b1}};
    end
  endfunction

  // home agent: LinkResetAck with the initial credits, every read granted with data, and one
  // credit back for every request and data beat taken
  reg     [ TAG_W-1:0] pending_tag         [0:PENDING-1];
  reg     [LINE_W-1:0] pending_line        [0:PENDING-1];
  reg     [       3:0] pending_grant       [0:PENDING-1];
  integer              pending_count = 0;
  integer              pending_index;
  integer              req_owed = 0;
  integer              snprsp_owed = 0;
  integer              data_owed = 0;
  integer              rsp_owed = 0;
  integer              grant_step = 0;
  reg                  link_reset_seen = 0;
  reg                  ack_sent = 0;
  reg     [ TAG_W-1:0] grant_tag;
  reg     [LINE_W-1:0] grant_line;

  always @(negedge clk) begin
    h2d_rsp_valid = 0;
    h2d_data_valid = 0;
    d2h_req_credit = 0;
    d2h_snprsp_credit = 0;
    d2h_data_credit = 0;
    d2h_rsp_credit = 0;

    if (rst_n && d2h_req_valid) begin
      if (d2h_req_opcode == OP_LINK_RESET) begin
        link_reset_seen = 1;
      end else if (!ack_sent) begin
        $display("gate test: request opcode %0d before LinkResetAck", d2h_req_opcode);
        errors = errors + 1;
      end else if (d2h_req_opcode == OP_RD_SHARED || d2h_req_opcode == OP_RD_OWN ||
                   d2h_req_opcode == OP_UPGRADE) begin
        if (pending_count == PENDING) begin
          $display("gate test: more than %0d requests outstanding", PENDING);
          errors = errors + 1;
        end else begin
          pending_tag[pending_count] = d2h_req_tag;
          pending_line[pending_count] = d2h_req_line;
          pending_grant[pending_count] = (d2h_req_opcode == OP_RD_SHARED) ? RSP_GRANT_E : RSP_GRANT_M;
          pending_count = pending_count + 1;
        end
        req_owed = req_owed + 1;
      end else begin
        $display("gate test: unexpected request opcode %0d", d2h_req_opcode);
        errors   = errors + 1;
        req_owed = req_owed + 1;
      end
    end
    if (rst_n && d2h_data_valid) begin
      data_owed = data_owed + 1;
    end
    if (rst_n && d2h_snprsp_valid) begin
      $display("gate test: snoop answer without a snoop");
      errors = errors + 1;
    end

    if (link_reset_seen && !ack_sent) begin
      h2d_rsp_valid = 1;
      h2d_rsp_opcode = RSP_LINK_RESET_ACK;
      h2d_rsp_with_data = 0;
      h2d_rsp_tag = 0;
      ack_sent = 1;
      req_owed = req_owed + 16;
      snprsp_owed = snprsp_owed + 16;
      data_owed = data_owed + 32;
      rsp_owed = rsp_owed + 16;
    end else if (grant_step == 0 && pending_count > 0) begin
      grant_tag = pending_tag[0];
      grant_line = pending_line[0];
      h2d_rsp_valid = 1;
      h2d_rsp_opcode = pending_grant[0];
      h2d_rsp_with_data = 1;
      h2d_rsp_tag = pending_tag[0];
      for (pending_index = 1; pending_index < PENDING; pending_index = pending_index + 1) begin
        pending_tag[pending_index-1]   = pending_tag[pending_index];
        pending_line[pending_index-1]  = pending_line[pending_index];
        pending_grant[pending_index-1] = pending_grant[pending_index];
      end
      pending_count = pending_count - 1;
      grant_step = 1;
    end else if (grant_step > 0) begin
      h2d_data_valid = 1;
      h2d_data_tag = grant_tag;
      h2d_data_beat = (grant_step == 2);
      h2d_data_data = host_beat(grant_line, grant_step == 2);
      grant_step = (grant_step == 2) ? 0 : 2;
    end

    if (ack_sent && !h2d_rsp_valid) begin
      if (req_owed > 0) begin
        d2h_req_credit = 1;
        req_owed = req_owed - 1;
      end
      if (snprsp_owed > 0) begin
        d2h_snprsp_credit = 1;
        snprsp_owed = snprsp_owed - 1;
      end
      if (data_owed > 0) begin
        d2h_data_credit = 1;
        data_owed = data_owed - 1;
      end
      if (rsp_owed > 0) begin
        d2h_rsp_credit = 1;
        rsp_owed = rsp_owed - 1;
      end
    end
  end

  task apb_write;
    input [11:0] address;
    input [31:0] value;
    begin
      @(negedge clk);
      apb_psel   = 1;
      apb_pwrite = 1;
      apb_paddr  = address;
      apb_pwdata = value;
      apb_pstrb  = 4'hf;
      @(negedge clk);
      apb_penable = 1;
      #0.2;
      while (!apb_pready) begin
        @(negedge clk);
        #0.2;
      end
      if (apb_pslverr) begin
        $display("gate test: APB write of 0x%03x answered with an error", address);
        errors = errors + 1;
      end
      @(negedge clk);
      apb_psel = 0;
      apb_penable = 0;
      apb_pwrite = 0;
    end
  endtask

  task apb_read;
    input [11:0] address;
    output [31:0] value;
    begin
      @(negedge clk);
      apb_psel   = 1;
      apb_pwrite = 0;
      apb_paddr  = address;
      @(negedge clk);
      apb_penable = 1;
      #0.2;
      while (!apb_pready) begin
        @(negedge clk);
        #0.2;
      end
      value = apb_prdata;
      @(negedge clk);
      apb_psel = 0;
      apb_penable = 0;
    end
  endtask

  // one 32-byte beat: address, data and response on the port given
  task axi_write;
    input integer port;
    input [ADDR_W-1:0] address;
    input [DATA_W-1:0] data;
    reg address_done;
    reg data_done;
    begin
      @(negedge clk);
      s_axi_awvalid[port] = 1;
      s_axi_awid[port*ID_W+:ID_W] = 6'd3;
      s_axi_awaddr[port*ADDR_W+:ADDR_W] = address;
      s_axi_awlen[port*8+:8] = 0;
      s_axi_awsize[port*3+:3] = 3'd5;
      s_axi_awburst[port*2+:2] = 2'd1;
      s_axi_awuser[port*AWUSER_W+:AWUSER_W] = 0;
      s_axi_wvalid[port] = 1;
      s_axi_wdata[port*DATA_W+:DATA_W] = data;
      s_axi_wstrb[port*DATA_W/8+:DATA_W/8] = {DATA_W / 8{1'b1}};
      s_axi_wlast[port] = 1;
      address_done = 0;
      data_done = 0;
      while (!address_done || !data_done) begin
        #0.2;
        if (s_axi_awvalid[port] && s_axi_awready[port]) address_done = 1;
        if (s_axi_wvalid[port] && s_axi_wready[port]) data_done = 1;
        @(negedge clk);
        if (address_done) s_axi_awvalid[port] = 0;
        if (data_done) s_axi_wvalid[port] = 0;
      end
      s_axi_bready[port] = 1;
      #0.2;
      while (!s_axi_bvalid[port]) begin
        @(negedge clk);
        #0.2;
      end
      if (s_axi_bresp[port*2+:2] != 2'd0 || s_axi_bid[port*ID_W+:ID_W] != 6'd3) begin
        $display("gate test: write response %0d id %0d", s_axi_bresp[port*2+:2],
                 s_axi_bid[port*ID_W+:ID_W]);
        errors = errors + 1;
      end
      @(negedge clk);
      s_axi_bready[port] = 0;
    end
  endtask

  task axi_read_check;
    input integer port;
    input [ADDR_W-1:0] address;
    input [DATA_W-1:0] expected;
    begin
      @(negedge clk);
      s_axi_arvalid[port] = 1;
      s_axi_arid[port*ID_W+:ID_W] = 6'd5;
      s_axi_araddr[port*ADDR_W+:ADDR_W] = address;
      s_axi_arlen[port*8+:8] = 0;
      s_axi_arsize[port*3+:3] = 3'd5;
      s_axi_arburst[port*2+:2] = 2'd1;
      s_axi_aruser[port*ARUSER_W+:ARUSER_W] = 0;
      #0.2;
      while (!s_axi_arready[port]) begin
        @(negedge clk);
        #0.2;
      end
      @(negedge clk);
      s_axi_arvalid[port] = 0;
      s_axi_rready[port]  = 1;
      #0.2;
      while (!s_axi_rvalid[port]) begin
        @(negedge clk);
        #0.2;
      end
      if (s_axi_rdata[port*DATA_W+:DATA_W] !== expected || s_axi_rresp[port*2+:2] !== 2'd0 ||
          s_axi_rlast[port] !== 1'b1 || s_axi_rid[port*ID_W+:ID_W] !== 6'd5) begin
        $display("gate test: read of 0x%012x on port %0d gave resp %0d last %0d data %x", address,
                 port, s_axi_rresp[port*2+:2], s_axi_rlast[port], s_axi_rdata[port*DATA_W+:DATA_W]);
        $display("gate test: expected %x", expected);
        errors = errors + 1;
      end
      @(negedge clk);
      s_axi_rready[port] = 0;
    end
  endtask

  reg [31:0] status;
  reg [DATA_W-1:0] store_data;

  initial begin
    store_data = {8{32'h5eaa_0001}} ^ {DATA_W / 2{2'b10}};
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    apb_write(REG_HOST_BASE_LO, 32'd0);
    apb_write(REG_HOST_LIMIT_LO, 32'd256);
    status = 0;
    while (!status[STATUS_LINK_UP]) begin
      apb_read(REG_STATUS, status);
    end

    axi_write(0, STORE_ADDRESS, store_data);
    axi_read_check(0, STORE_ADDRESS, store_data);
    axi_read_check(1, MISS_ADDRESS, host_beat(MISS_ADDRESS[ADDR_W-1:6], MISS_ADDRESS[5]));

    repeat (16) @(negedge clk);
    if (errors == 0) $display("gate test: passed at cycle %0d", cycle);
    else $display("gate test: FAILED, %0d errors", errors);
    $finish;
  end

endmodule
