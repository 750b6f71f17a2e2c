module sea_regs
  import sea_pkg::*;
#(
    parameter int unsigned CAPACITY       = 512 * 1024,
    parameter int unsigned WAYS           = 8,
    parameter int unsigned BANKS          = 4,
    parameter int unsigned PORTS          = 4,
    parameter int unsigned MSHRS          = 96,
    parameter int unsigned STRIDE_ENGINES = 16,
    parameter int unsigned WALKERS        = 4,
    parameter bit          DEVICE_MEM     = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // apb4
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

    input  logic                  sweep_done,
    input  logic                  link_up,
    output window_t               host_window,
    output window_t               dev_window,
           sea_bank_ctrl_if.regs  bank_ctrl  [BANKS],
           sea_err_if.dst         agent_err,
           sea_regs_maint_if.regs maint,
           sea_regs_flip_if.regs  flip,
           sea_regs_pf_if.regs    pf
);

  localparam int unsigned REPORTERS = BANKS + 1;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned PAGE_HI_W = PAGE_W - APB_DATA_W;
  localparam longint unsigned DEV_WINDOW_PAGES = 64'd1 << (DEV_MEM_MAX_BYTES_LOG2 - PAGE_OFF_W);
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned ERR_LOC_SET_LSB = 16;
  localparam int unsigned ERR_LOC_GAP_W = ERR_LOC_SET_LSB - BANK_IDX_W - WAY_IDX_W;

  // interrupt causes
  localparam int unsigned IRQ_MAINT = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_FLIP = 2;
  localparam int unsigned IRQ_W = 3;

  // status fields
  localparam int unsigned STATUS_SWEEP_DONE = 0;
  localparam int unsigned STATUS_LINK_UP = 1;
  localparam int unsigned STATUS_MAINT_BUSY = 2;
  localparam int unsigned STATUS_FLIP_BUSY = 3;
  localparam int unsigned CMD_BUSY = 0;
  localparam int unsigned CMD_DONE = 1;
  localparam int unsigned CMD_ERROR = 2;

  // error status bits
  localparam int unsigned ERR_STATUS_LOST = 3;
  localparam int unsigned GO = 31;
  localparam int unsigned GO_STROBE = 3;

  // maintenance command registers, word offsets from MAINT_CMD
  localparam int unsigned MAINT_OFFSET_LSB = 2;
  localparam int unsigned MAINT_OFFSET_W = 3;

  // bias table base, 8-byte aligned
  localparam int unsigned BIAS_OFF_W = 3;
  localparam int unsigned BIAS_BASE_W = ADDR_W - BIAS_OFF_W;
  localparam int unsigned BIAS_LO_W = APB_DATA_W - BIAS_OFF_W;
  localparam int unsigned BIAS_HI_W = BIAS_BASE_W - BIAS_LO_W;
  localparam int unsigned FLIP_TARGET = 0;

  // prefetch control fields
  localparam int unsigned PF_STRIDE_EN = 0;
  localparam int unsigned PF_WALK_EN = 1;
  localparam int unsigned PF_RESERVE_LSB = 4;
  localparam int unsigned PF_RESERVE_W = 8;
  localparam int unsigned PF_TIMEOUT_LSB = 16;
  localparam int unsigned PF_TIMEOUT_W = 8;
  localparam int unsigned PF_AFFINITY_LSB = 8;
  localparam int unsigned PF_AFFINITY_W = 8;
  localparam int unsigned PF_DISTANCE_W = 6;
  localparam int unsigned PF_LATENCY_LSB = 16;
  localparam int unsigned PF_LATENCY_W = 16;
  localparam logic [PF_RESERVE_W-1:0] PF_RESERVE_RESET = 8'd4;
  localparam logic [PF_TIMEOUT_W-1:0] PF_TIMEOUT_RESET = 8'd64;
  localparam logic [PF_DISTANCE_W-1:0] PF_DISTANCE_RESET = 6'd16;
  localparam logic [PF_AFFINITY_W-1:0] PF_AFFINITY_RESET = 8'd200;

  // configuration fields
  localparam int unsigned CONFIG0_WAYS_LSB = 4;
  localparam int unsigned CONFIG0_BANKS_LSB = 8;
  localparam int unsigned CONFIG0_PORTS_LSB = 12;
  localparam int unsigned CONFIG0_DEVICE_MEM_LSB = 16;
  localparam int unsigned CONFIG1_MSHRS_W = 8;
  localparam int unsigned CONFIG1_ENGINES_LSB = 8;
  localparam int unsigned CONFIG1_WALKERS_LSB = 16;

  // error injection fields
  localparam int unsigned INJECT_ARM = 0;
  localparam int unsigned INJECT_TARGET = 1;
  localparam int unsigned INJECT_DOUBLE = 2;
  localparam int unsigned INJECT_BOTH = 3;
  localparam int unsigned INJECT_BIT0_LSB = 4;
  localparam int unsigned INJECT_BIT1_LSB = 12;
  localparam int unsigned INJECT_BANK_LSB = 20;
  localparam int unsigned INJECT_WORD_LSB = 24;
  localparam int unsigned INJECT_BIT_W = 7;

  localparam int unsigned CAPACITY_CODE = $clog2(CAPACITY / CAPACITY_MIN);
  localparam int unsigned WAYS_CODE = $clog2(WAYS) - 2;
  localparam int unsigned BANKS_CODE = $clog2(BANKS);
  localparam int unsigned PORTS_CODE = PORTS - 1;

  localparam int unsigned MSHRS_CODE = MSHRS % (2 ** CONFIG1_MSHRS_W);

  localparam logic [APB_DATA_W-1:0] CONFIG0_VALUE = APB_DATA_W'(CAPACITY_CODE |
      (WAYS_CODE << CONFIG0_WAYS_LSB) | (BANKS_CODE << CONFIG0_BANKS_LSB) |
      (PORTS_CODE << CONFIG0_PORTS_LSB) | (int'(DEVICE_MEM) << CONFIG0_DEVICE_MEM_LSB));
  localparam logic [APB_DATA_W-1:0] CONFIG1_VALUE = APB_DATA_W'(MSHRS_CODE |
      (STRIDE_ENGINES << CONFIG1_ENGINES_LSB) | (WALKERS << CONFIG1_WALKERS_LSB));

  logic                             setup;
  logic                             access;
  logic                             ready_q;
  logic                             mapped;
  logic                             read_only;
  logic         [   APB_DATA_W-1:0] read_value;
  logic                             write_enable;
  logic         [   APB_DATA_W-1:0] written;

  logic         [       PAGE_W-1:0] host_base;
  logic         [       PAGE_W-1:0] host_limit;
  inj_cfg_t                         inject;
  logic         [        BANKS-1:0] inject_done;
  logic                             inject_rearmed;
  logic                             inject_applied;
  logic                             clear_record;
  logic                             clear_ce_count;
  logic                             clear_ue_count;
  logic                             clear_counters;
  logic         [   APB_DATA_W-1:0] inject_image;
  logic         [        IRQ_W-1:0] irq_status;
  logic         [        IRQ_W-1:0] irq_enable;
  logic         [        IRQ_W-1:0] irq_set;
  logic         [        IRQ_W-1:0] irq_clear;

  logic         [    REPORTERS-1:0] report_valid;
  err_report_t                      report               [REPORTERS];
  logic                             record_valid;
  logic                             record_overflow;
  logic         [    REPORTERS-1:0] report_lost;
  logic                             clear_lost;
  logic                             record_lost;
  logic                             record_uncorrectable;
  // verilator lint_off UNUSEDSIGNAL
  // a report's further event counts go to the counters only
  err_report_t                      record;
  // verilator lint_on UNUSEDSIGNAL
  logic         [      COUNT_W-1:0] ce_count;
  logic         [      COUNT_W-1:0] ue_count;
  logic                             ue_seen;
  logic         [       ADDR_W-1:0] record_address;

  bank_events_t                     events               [    BANKS];
  logic         [      COUNT_W-1:0] count_hit;
  logic         [      COUNT_W-1:0] count_miss;
  logic         [      COUNT_W-1:0] count_snoop;
  logic         [      COUNT_W-1:0] count_writeback;
  logic         [      COUNT_W-1:0] count_retry;
  logic         [      COUNT_W-1:0] count_pf_issued;
  logic         [      COUNT_W-1:0] count_pf_used;
  logic         [      COUNT_W-1:0] count_pf_late;
  logic         [      COUNT_W-1:0] count_pf_unused;
  logic         [      COUNT_W-1:0] count_demand_miss;
  logic         [      COUNT_W-1:0] count_lat_hidden;
  logic         [      COUNT_W-1:0] count_pf_dropped;

  logic                             maint_block;
  logic                             maint_done;
  logic                             maint_error;
  logic                             maint_status_write;

  logic                             pf_stride_enable;
  logic                             pf_walk_enable;
  logic         [ PF_RESERVE_W-1:0] pf_reserve;
  logic         [ PF_TIMEOUT_W-1:0] pf_walk_timeout;
  logic         [PF_DISTANCE_W-1:0] pf_distance_max;
  logic         [PF_AFFINITY_W-1:0] pf_affinity;

  logic         [       PAGE_W-1:0] dev_base;
  logic         [       PAGE_W-1:0] dev_limit;
  logic         [       PAGE_W-1:0] dev_end;
  logic         [  BIAS_BASE_W-1:0] bias_base;
  logic         [       PAGE_W-1:0] flip_page;
  logic                             flip_running;
  logic                             flip_done;
  logic                             flip_error;
  logic                             flip_busy;

  // read data and error register in the setup phase for zero wait states
  assign setup      = apb_psel && !apb_penable;
  assign access     = apb_psel && apb_penable;
  assign apb_pready = ready_q;

  // pready comes from a flop so that the reset net stays off the port. it rises a cycle after
  // reset, and an access met in that cycle waits and takes its read data then
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign record_address = {record.line, LINE_OFF_W'(0)};

  // a refusal or completion shows in the cycle of its pulse, before its flag is set
  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    read_value = '0;
    unique case (apb_paddr)
      REG_ID: begin
        read_only  = 1'b1;
        read_value = SEA_ID_VALUE;
      end
      REG_CONFIG0: begin
        read_only  = 1'b1;
        read_value = CONFIG0_VALUE;
      end
      REG_CONFIG1: begin
        read_only  = 1'b1;
        read_value = CONFIG1_VALUE;
      end
      REG_STATUS: begin
        read_only                     = 1'b1;
        read_value[STATUS_SWEEP_DONE] = sweep_done;
        read_value[STATUS_LINK_UP]    = link_up;
        read_value[STATUS_MAINT_BUSY] = maint.busy;
        read_value[STATUS_FLIP_BUSY]  = flip_busy;
      end
      REG_SWEEP: begin
        read_only  = 1'b1;
        read_value = APB_DATA_W'(bank_ctrl[0].sweep_set);
      end
      REG_HOST_BASE_LO:  read_value = host_base[APB_DATA_W-1:0];
      REG_HOST_BASE_HI:  read_value = APB_DATA_W'(host_base[PAGE_W-1:APB_DATA_W]);
      REG_HOST_LIMIT_LO: read_value = host_limit[APB_DATA_W-1:0];
      REG_HOST_LIMIT_HI: read_value = APB_DATA_W'(host_limit[PAGE_W-1:APB_DATA_W]);
      REG_DEV_BASE_LO:   read_value = dev_base[APB_DATA_W-1:0];
      REG_DEV_BASE_HI:   read_value = APB_DATA_W'(dev_base[PAGE_W-1:APB_DATA_W]);
      REG_DEV_LIMIT_LO:  read_value = dev_limit[APB_DATA_W-1:0];
      REG_DEV_LIMIT_HI:  read_value = APB_DATA_W'(dev_limit[PAGE_W-1:APB_DATA_W]);
      REG_BIAS_BASE_LO:  read_value = {bias_base[BIAS_LO_W-1:0], BIAS_OFF_W'(0)};
      REG_BIAS_BASE_HI:  read_value = APB_DATA_W'(bias_base[BIAS_BASE_W-1:BIAS_LO_W]);
      REG_PF_CTRL: begin
        read_value[PF_STRIDE_EN]                 = pf_stride_enable;
        read_value[PF_WALK_EN]                   = pf_walk_enable;
        read_value[PF_RESERVE_LSB+:PF_RESERVE_W] = pf_reserve;
        read_value[PF_TIMEOUT_LSB+:PF_TIMEOUT_W] = pf_walk_timeout;
      end
      REG_PF_DISTANCE: begin
        read_value[PF_DISTANCE_W-1:0]              = pf_distance_max;
        read_value[PF_AFFINITY_LSB+:PF_AFFINITY_W] = pf_affinity;
        read_value[PF_LATENCY_LSB+:PF_LATENCY_W]   = pf.latency;
      end
      REG_MAINT_CMD, REG_MAINT_ADDR_LO, REG_MAINT_ADDR_HI, REG_MAINT_LINES, REG_MAINT_SETWAY: begin
        read_value = maint.read_data;
      end
      REG_MAINT_STATUS: begin
        read_value[CMD_BUSY]  = maint.busy;
        read_value[CMD_DONE]  = maint_done || maint.done;
        read_value[CMD_ERROR] = maint_error || maint.refused;
      end
      REG_FLIP_CMD:      read_value = '0;
      REG_FLIP_PAGE_LO:  read_value = flip_page[APB_DATA_W-1:0];
      REG_FLIP_PAGE_HI:  read_value = APB_DATA_W'(flip_page[PAGE_W-1:APB_DATA_W]);
      REG_FLIP_STATUS: begin
        read_value[CMD_BUSY]  = flip_running;
        read_value[CMD_DONE]  = flip_done;
        read_value[CMD_ERROR] = flip_error;
      end
      REG_ERR_STATUS: begin
        read_value = APB_DATA_W'({
          record_lost, record_uncorrectable, record_overflow, record_valid
        });
      end
      REG_ERR_TYPE: begin
        read_only  = 1'b1;
        read_value = APB_DATA_W'(record.kind);
      end
      REG_ERR_ADDR_LO: begin
        read_only  = 1'b1;
        read_value = record_address[APB_DATA_W-1:0];
      end
      REG_ERR_ADDR_HI: begin
        read_only  = 1'b1;
        read_value = APB_DATA_W'(record_address[ADDR_W-1:APB_DATA_W]);
      end
      REG_ERR_LOC: begin
        read_only  = 1'b1;
        read_value = {record.set, ERR_LOC_GAP_W'(0), record.bank, record.way};
      end
      REG_ERR_SYNDROME: begin
        read_only  = 1'b1;
        read_value = APB_DATA_W'({record.word, record.syndrome});
      end
      REG_ERR_CE_COUNT:  read_value = ce_count;
      REG_ERR_UE_COUNT:  read_value = ue_count;
      REG_ERR_INJECT:    read_value = inject_image;
      REG_IRQ_STATUS:    read_value = APB_DATA_W'(irq_status);
      REG_IRQ_ENABLE:    read_value = APB_DATA_W'(irq_enable);
      REG_CNT_CTRL:      read_value = '0;
      REG_CNT_HIT: begin
        read_only  = 1'b1;
        read_value = count_hit;
      end
      REG_CNT_MISS: begin
        read_only  = 1'b1;
        read_value = count_miss;
      end
      REG_CNT_SNOOP: begin
        read_only  = 1'b1;
        read_value = count_snoop;
      end
      REG_CNT_WRITEBACK: begin
        read_only  = 1'b1;
        read_value = count_writeback;
      end
      REG_CNT_RETRY: begin
        read_only  = 1'b1;
        read_value = count_retry;
      end
      REG_CNT_PF_ISSUED: begin
        read_only  = 1'b1;
        read_value = count_pf_issued;
      end
      REG_CNT_PF_USED: begin
        read_only  = 1'b1;
        read_value = count_pf_used;
      end
      REG_CNT_PF_LATE: begin
        read_only  = 1'b1;
        read_value = count_pf_late;
      end
      REG_CNT_PF_UNUSED: begin
        read_only  = 1'b1;
        read_value = count_pf_unused;
      end
      REG_CNT_DEMAND_MISS: begin
        read_only  = 1'b1;
        read_value = count_demand_miss;
      end
      REG_CNT_LAT_HIDDEN: begin
        read_only  = 1'b1;
        read_value = count_lat_hidden;
      end
      REG_CNT_PF_DROPPED: begin
        read_only  = 1'b1;
        read_value = count_pf_dropped;
      end
      default:           mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_prdata  <= '0;
      apb_pslverr <= 1'b0;
    end else if (setup || (access && !ready_q)) begin
      apb_prdata  <= apb_pwrite ? '0 : read_value;
      apb_pslverr <= !mapped || (apb_pwrite && read_only);
    end else begin
      apb_prdata  <= '0;
      apb_pslverr <= 1'b0;
    end
  end

  assign write_enable = access && ready_q && apb_pwrite && !apb_pslverr;

  // written image of a register, bytes without strobe keep their value
  always_comb begin
    for (int i = 0; i < APB_STRB_W; i++) begin
      written[8*i+:8] = apb_pstrb[i] ? apb_pwdata[8*i+:8] : read_value[8*i+:8];
    end
  end

  // host window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_base  <= '0;
      host_limit <= '0;
    end else if (write_enable) begin
      unique case (apb_paddr)
        REG_HOST_BASE_LO:  host_base[APB_DATA_W-1:0] <= written;
        REG_HOST_BASE_HI:  host_base[PAGE_W-1:APB_DATA_W] <= PAGE_HI_W'(written);
        REG_HOST_LIMIT_LO: host_limit[APB_DATA_W-1:0] <= written;
        REG_HOST_LIMIT_HI: host_limit[PAGE_W-1:APB_DATA_W] <= PAGE_HI_W'(written);
        default:           ;
      endcase
    end
  end

  assign host_window.base  = host_base;
  assign host_window.limit = host_limit;

  // prefetch controls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_stride_enable <= 1'b0;
      pf_walk_enable   <= 1'b0;
      pf_reserve       <= PF_RESERVE_RESET;
      pf_walk_timeout  <= PF_TIMEOUT_RESET;
      pf_distance_max  <= PF_DISTANCE_RESET;
      pf_affinity      <= PF_AFFINITY_RESET;
    end else if (write_enable && (apb_paddr == REG_PF_CTRL)) begin
      pf_stride_enable <= written[PF_STRIDE_EN];
      pf_walk_enable   <= written[PF_WALK_EN];
      pf_reserve       <= written[PF_RESERVE_LSB+:PF_RESERVE_W];
      pf_walk_timeout  <= written[PF_TIMEOUT_LSB+:PF_TIMEOUT_W];
    end else if (write_enable && (apb_paddr == REG_PF_DISTANCE)) begin
      pf_distance_max <= written[PF_DISTANCE_W-1:0];
      pf_affinity     <= written[PF_AFFINITY_LSB+:PF_AFFINITY_W];
    end
  end

  assign pf.stride_enable   = pf_stride_enable;
  assign pf.walk_enable     = pf_walk_enable;
  assign pf.reserve         = pf_reserve;
  assign pf.walk_timeout    = pf_walk_timeout;
  assign pf.distance_max    = pf_distance_max;
  assign pf.affinity        = pf_affinity;

  // maintenance command registers sit in the sequencer
  assign maint_block        = (apb_paddr >= REG_MAINT_CMD) && (apb_paddr <= REG_MAINT_SETWAY);
  assign maint.write        = write_enable && maint_block;
  assign maint.offset       = apb_paddr[MAINT_OFFSET_LSB+:MAINT_OFFSET_W];
  assign maint.data         = written;
  assign maint.host_window  = host_window;
  assign maint.dev_window   = dev_window;

  // maintenance status, a new event beats a clear
  assign maint_status_write = write_enable && (apb_paddr == REG_MAINT_STATUS) && apb_pstrb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_done  <= 1'b0;
      maint_error <= 1'b0;
    end else begin
      if (maint.done) begin
        maint_done <= 1'b1;
      end else if (maint_status_write && apb_pwdata[CMD_DONE]) begin
        maint_done <= 1'b0;
      end
      if (maint.refused) begin
        maint_error <= 1'b1;
      end else if (maint_status_write && apb_pwdata[CMD_ERROR]) begin
        maint_error <= 1'b0;
      end
    end
  end

  // device window, bias table and software flips
  if (DEVICE_MEM) begin : g_device
    logic flip_go;
    logic flip_accept;
    logic flip_status_write;
    logic page_in_window;
    logic target;
    logic [PAGE_W-1:0] base_next;
    logic [PAGE_W-1:0] limit_next;
    logic [PAGE_W:0] cap_next;

    always_comb begin
      base_next  = dev_base;
      limit_next = dev_limit;
      if (write_enable) begin
        unique case (apb_paddr)
          REG_DEV_BASE_LO:  base_next[APB_DATA_W-1:0] = written;
          REG_DEV_BASE_HI:  base_next[PAGE_W-1:APB_DATA_W] = PAGE_HI_W'(written);
          REG_DEV_LIMIT_LO: limit_next[APB_DATA_W-1:0] = written;
          REG_DEV_LIMIT_HI: limit_next[PAGE_W-1:APB_DATA_W] = PAGE_HI_W'(written);
          default:          ;
        endcase
      end
    end

    // the window the units see ends at DEV_BASE + 2^24 at most. its end comes from the values
    // being written, so it changes in the same edge as the registers
    assign cap_next = {1'b0, base_next} + (PAGE_W + 1)'(DEV_WINDOW_PAGES);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dev_base  <= '0;
        dev_limit <= '0;
        dev_end   <= '0;
      end else begin
        dev_base  <= base_next;
        dev_limit <= limit_next;
        dev_end   <= ({1'b0, limit_next} > cap_next) ? cap_next[PAGE_W-1:0] : limit_next;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bias_base <= '0;
        flip_page <= '0;
      end else if (write_enable) begin
        unique case (apb_paddr)
          REG_BIAS_BASE_LO: bias_base[BIAS_LO_W-1:0] <= written[APB_DATA_W-1:BIAS_OFF_W];
          REG_BIAS_BASE_HI: begin
            bias_base[BIAS_BASE_W-1:BIAS_LO_W] <= written[BIAS_HI_W-1:0];
          end
          REG_FLIP_PAGE_LO: flip_page[APB_DATA_W-1:0] <= written;
          REG_FLIP_PAGE_HI: flip_page[PAGE_W-1:APB_DATA_W] <= PAGE_HI_W'(written);
          default:          ;
        endcase
      end
    end

    // one software flip at a time, refused outside the device window
    assign page_in_window = (flip_page >= dev_base) && (flip_page < dev_end);
    assign flip_go = write_enable && (apb_paddr == REG_FLIP_CMD) && apb_pstrb[GO_STROBE] &&
        apb_pwdata[GO];
    assign flip_accept = flip_go && !flip_running && page_in_window;
    assign flip_status_write = write_enable && (apb_paddr == REG_FLIP_STATUS) && apb_pstrb[0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flip.start   <= 1'b0;
        target       <= 1'b0;
        flip_running <= 1'b0;
        flip_done    <= 1'b0;
        flip_error   <= 1'b0;
      end else begin
        flip.start <= flip_accept;
        if (flip_accept) begin
          target <= apb_pstrb[0] && apb_pwdata[FLIP_TARGET];
        end
        if (flip_accept) begin
          flip_running <= 1'b1;
        end else if (flip.done) begin
          flip_running <= 1'b0;
        end
        if (flip.done) begin
          flip_done <= 1'b1;
        end else if (flip_status_write && apb_pwdata[CMD_DONE]) begin
          flip_done <= 1'b0;
        end
        if ((flip_go && !flip_accept) || (flip.done && flip.failed)) begin
          flip_error <= 1'b1;
        end else if (flip_status_write && apb_pwdata[CMD_ERROR]) begin
          flip_error <= 1'b0;
        end
      end
    end

    assign flip_busy = flip_running || flip.busy;
    assign flip.target = target;
    assign flip.page = flip_page;
    assign flip.bias_base = bias_base;
    assign flip.config_write = write_enable && ((apb_paddr == REG_BIAS_BASE_LO) ||
        (apb_paddr == REG_BIAS_BASE_HI) || (apb_paddr == REG_DEV_BASE_LO) ||
        (apb_paddr == REG_DEV_BASE_HI) || (apb_paddr == REG_DEV_LIMIT_LO) ||
        (apb_paddr == REG_DEV_LIMIT_HI));
  end else begin : g_no_device
    assign dev_base          = '0;
    assign dev_limit         = '0;
    assign dev_end           = '0;
    assign bias_base         = '0;
    assign flip_page         = '0;
    assign flip_running      = 1'b0;
    assign flip_done         = 1'b0;
    assign flip_error        = 1'b0;
    assign flip_busy         = 1'b0;
    assign flip.start        = 1'b0;
    assign flip.target       = 1'b0;
    assign flip.page         = '0;
    assign flip.bias_base    = '0;
    assign flip.config_write = 1'b0;
  end

  assign dev_window.base  = dev_base;
  assign dev_window.limit = dev_end;

  // error injection, disarmed by the chosen bank once applied. a done reports the arming that
  // stood the cycle before, so it is ignored after a rewrite of ARM, and the banks see no arm
  // for that cycle so that their once-per-arm flags clear for the new arming
  for (genvar b = 0; b < BANKS; b++) begin : g_inject
    assign inject_done[b] = bank_ctrl[b].inj_done;
    always_comb begin
      bank_ctrl[b].inj     = inject;
      bank_ctrl[b].inj.arm = inject.arm && !inject_rearmed && (32'(inject.bank) == b);
    end
  end

  assign inject_applied = (inject_done != '0) && !inject_rearmed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_rearmed <= 1'b0;
    end else begin
      inject_rearmed <= write_enable && (apb_paddr == REG_ERR_INJECT) && apb_pstrb[0];
    end
  end

  assign inject_image = {
    4'b0,
    inject.word,
    1'b0,
    inject.bank,
    1'b0,
    inject.bit1,
    1'b0,
    inject.bit0,
    inject.both_copies,
    inject.double_bit,
    inject.target,
    inject.arm
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject <= '0;
    end else if (write_enable && (apb_paddr == REG_ERR_INJECT)) begin
      inject.arm         <= written[INJECT_ARM] && !(inject_applied && !apb_pstrb[0]);
      inject.target      <= inj_target_e'(written[INJECT_TARGET]);
      inject.double_bit  <= written[INJECT_DOUBLE];
      inject.both_copies <= written[INJECT_BOTH];
      inject.bit0        <= written[INJECT_BIT0_LSB+:INJECT_BIT_W];
      inject.bit1        <= written[INJECT_BIT1_LSB+:INJECT_BIT_W];
      inject.bank        <= written[INJECT_BANK_LSB+:BANK_IDX_W];
      inject.word        <= written[INJECT_WORD_LSB+:WORD_IDX_W];
    end else if (inject_applied) begin
      inject.arm <= 1'b0;
    end
  end

  // error log, banks first and the host agent last
  for (genvar b = 0; b < BANKS; b++) begin : g_report
    assign report_valid[b] = bank_ctrl[b].err_valid;
    assign report_lost[b]  = bank_ctrl[b].err_lost;
    assign report[b]       = bank_ctrl[b].err;
    assign events[b]       = bank_ctrl[b].events;
  end

  assign report_valid[BANKS] = agent_err.valid;
  assign report_lost[BANKS] = agent_err.lost;
  assign report[BANKS] = agent_err.err;

  assign clear_record = write_enable && (apb_paddr == REG_ERR_STATUS) && apb_pstrb[0] &&
      apb_pwdata[0];
  assign clear_lost = write_enable && (apb_paddr == REG_ERR_STATUS) && apb_pstrb[0] &&
      apb_pwdata[ERR_STATUS_LOST];
  assign clear_ce_count = write_enable && (apb_paddr == REG_ERR_CE_COUNT);
  assign clear_ue_count = write_enable && (apb_paddr == REG_ERR_UE_COUNT);

  sea_err_log #(
      .REPORTERS(REPORTERS)
  ) u_err_log (
      .clk                 (clk),
      .rst_n               (rst_n),
      .report_valid        (report_valid),
      .report              (report),
      .clear_record        (clear_record),
      .clear_ce_count      (clear_ce_count),
      .clear_ue_count      (clear_ue_count),
      .record_valid        (record_valid),
      .record_overflow     (record_overflow),
      .report_lost         (report_lost != '0),
      .clear_lost          (clear_lost),
      .record_lost         (record_lost),
      .record_uncorrectable(record_uncorrectable),
      .record              (record),
      .ce_count            (ce_count),
      .ue_count            (ue_count),
      .ue_seen             (ue_seen)
  );

  // interrupts, a new cause beats a clear
  always_comb begin
    irq_set            = '0;
    irq_set[IRQ_MAINT] = maint.done;
    irq_set[IRQ_UE]    = ue_seen;
    irq_set[IRQ_FLIP]  = DEVICE_MEM && flip.done;
    irq_clear          = '0;
    if (write_enable && (apb_paddr == REG_IRQ_STATUS) && apb_pstrb[0]) begin
      irq_clear = apb_pwdata[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_set | (irq_status & ~irq_clear);
      if (write_enable && (apb_paddr == REG_IRQ_ENABLE)) begin
        irq_enable <= written[IRQ_W-1:0];
      end
      irq <= (irq_status & irq_enable) != '0;
    end
  end

  // event counters
  assign clear_counters = write_enable && (apb_paddr == REG_CNT_CTRL) && apb_pstrb[0] &&
      apb_pwdata[0];

  sea_event_counters #(
      .BANKS(BANKS)
  ) u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .events    (events),
      .clear     (clear_counters),
      .hits      (count_hit),
      .misses    (count_miss),
      .snoops    (count_snoop),
      .writebacks(count_writeback),
      .retries   (count_retry)
  );

  sea_pf_counters #(
      .BANKS(BANKS)
  ) u_pf_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .issued           (pf.issued),
      .used             (pf.used),
      .late             (pf.late),
      .unused           (pf.unused),
      .demand_miss      (pf.demand_miss),
      .dropped          (pf.dropped),
      .hidden           (pf.hidden),
      .clear            (clear_counters),
      .count_issued     (count_pf_issued),
      .count_used       (count_pf_used),
      .count_late       (count_pf_late),
      .count_unused     (count_pf_unused),
      .count_demand_miss(count_demand_miss),
      .count_hidden     (count_lat_hidden),
      .count_dropped    (count_pf_dropped)
  );

endmodule
