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

    input  logic                 sweep_done,
    input  logic                 link_up,
    output window_t              host_window,
    output window_t              dev_window,
           sea_bank_ctrl_if.regs bank_ctrl  [BANKS],
           sea_err_if.dst        agent_err
);

  localparam int unsigned REPORTERS = BANKS + 1;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned PAGE_HI_W = PAGE_W - APB_DATA_W;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned ERR_LOC_SET_LSB = 16;
  localparam int unsigned ERR_LOC_GAP_W = ERR_LOC_SET_LSB - BANK_IDX_W - WAY_IDX_W;
  localparam int unsigned IRQ_UE = 1;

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

  logic                          setup;
  logic                          access;
  logic                          mapped;
  logic                          read_only;
  logic         [APB_DATA_W-1:0] read_value;
  logic                          write_enable;

  logic         [    PAGE_W-1:0] host_base;
  logic         [    PAGE_W-1:0] host_limit;
  inj_cfg_t                      inject;
  logic         [     BANKS-1:0] inject_done;
  logic         [ MAX_BANKS-1:0] inject_done_all;
  logic                          inject_applied;
  logic                          clear_record;
  logic                          clear_ce_count;
  logic                          clear_ue_count;
  logic         [APB_DATA_W-1:0] inject_image;
  // reserved bits of the written image are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic         [APB_DATA_W-1:0] inject_written;
  // verilator lint_on UNUSEDSIGNAL
  logic                          irq_ue_status;
  logic                          irq_ue_enable;

  logic         [ REPORTERS-1:0] report_valid;
  err_report_t                   report               [REPORTERS];
  logic                          record_valid;
  logic                          record_overflow;
  logic                          record_uncorrectable;
  err_report_t                   record;
  logic         [   COUNT_W-1:0] ce_count;
  logic         [   COUNT_W-1:0] ue_count;
  logic                          ue_seen;
  logic         [    ADDR_W-1:0] record_address;

  bank_events_t                  events               [    BANKS];
  logic         [   COUNT_W-1:0] count_hit;
  logic         [   COUNT_W-1:0] count_miss;
  logic         [   COUNT_W-1:0] count_snoop;
  logic         [   COUNT_W-1:0] count_writeback;
  logic         [   COUNT_W-1:0] count_retry;

  function automatic logic [APB_DATA_W-1:0] merge_strobe(logic [APB_DATA_W-1:0] old_value,
                                                         logic [APB_DATA_W-1:0] new_value,
                                                         logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int i = 0; i < APB_STRB_W; i++) begin
      merged[8*i+:8] = strobe[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

  function automatic logic [PAGE_HI_W-1:0] merge_high(logic [PAGE_HI_W-1:0] old_value,
                                                      logic [APB_DATA_W-1:0] new_value,
                                                      logic [APB_STRB_W-1:0] strobe);
    return PAGE_HI_W'(merge_strobe(APB_DATA_W'(old_value), new_value, strobe));
  endfunction

  // read data and error register in the setup phase for zero wait states
  assign setup          = apb_psel && !apb_penable;
  assign access         = apb_psel && apb_penable;
  assign apb_pready     = rst_n;

  assign record_address = {record.line, LINE_OFF_W'(0)};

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
        read_only  = 1'b1;
        read_value = APB_DATA_W'({link_up, sweep_done});
      end
      REG_SWEEP: begin
        read_only  = 1'b1;
        read_value = APB_DATA_W'(bank_ctrl[0].sweep_set);
      end
      REG_HOST_BASE_LO:  read_value = host_base[APB_DATA_W-1:0];
      REG_HOST_BASE_HI:  read_value = APB_DATA_W'(host_base[PAGE_W-1:APB_DATA_W]);
      REG_HOST_LIMIT_LO: read_value = host_limit[APB_DATA_W-1:0];
      REG_HOST_LIMIT_HI: read_value = APB_DATA_W'(host_limit[PAGE_W-1:APB_DATA_W]);
      REG_DEV_BASE_LO:   read_value = dev_window.base[APB_DATA_W-1:0];
      REG_DEV_BASE_HI:   read_value = APB_DATA_W'(dev_window.base[PAGE_W-1:APB_DATA_W]);
      REG_DEV_LIMIT_LO:  read_value = dev_window.limit[APB_DATA_W-1:0];
      REG_DEV_LIMIT_HI:  read_value = APB_DATA_W'(dev_window.limit[PAGE_W-1:APB_DATA_W]);
      REG_BIAS_BASE_LO, REG_BIAS_BASE_HI, REG_FLIP_CMD, REG_FLIP_PAGE_LO, REG_FLIP_PAGE_HI,
          REG_FLIP_STATUS: begin
        read_value = '0;
      end
      REG_ERR_STATUS: begin
        read_value = APB_DATA_W'({record_uncorrectable, record_overflow, record_valid});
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
      REG_IRQ_STATUS:    read_value = APB_DATA_W'(irq_ue_status) << IRQ_UE;
      REG_IRQ_ENABLE:    read_value = APB_DATA_W'(irq_ue_enable) << IRQ_UE;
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
      default:           mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_prdata  <= '0;
      apb_pslverr <= 1'b0;
    end else if (setup) begin
      apb_prdata  <= apb_pwrite ? '0 : read_value;
      apb_pslverr <= !mapped || (apb_pwrite && read_only);
    end else begin
      apb_prdata  <= '0;
      apb_pslverr <= 1'b0;
    end
  end

  assign write_enable = access && apb_pwrite && !apb_pslverr;

  // address windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_base  <= '0;
      host_limit <= '0;
    end else if (write_enable) begin
      unique case (apb_paddr)
        REG_HOST_BASE_LO: begin
          host_base[APB_DATA_W-1:0] <=
              merge_strobe(host_base[APB_DATA_W-1:0], apb_pwdata, apb_pstrb);
        end
        REG_HOST_BASE_HI: begin
          host_base[PAGE_W-1:APB_DATA_W] <=
              merge_high(host_base[PAGE_W-1:APB_DATA_W], apb_pwdata, apb_pstrb);
        end
        REG_HOST_LIMIT_LO: begin
          host_limit[APB_DATA_W-1:0] <=
              merge_strobe(host_limit[APB_DATA_W-1:0], apb_pwdata, apb_pstrb);
        end
        REG_HOST_LIMIT_HI: begin
          host_limit[PAGE_W-1:APB_DATA_W] <=
              merge_high(host_limit[PAGE_W-1:APB_DATA_W], apb_pwdata, apb_pstrb);
        end
        default: ;
      endcase
    end
  end

  assign host_window.base  = host_base;
  assign host_window.limit = host_limit;

  if (DEVICE_MEM) begin : g_dev_window
    logic [PAGE_W-1:0] dev_base;
    logic [PAGE_W-1:0] dev_limit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dev_base  <= '0;
        dev_limit <= '0;
      end else if (write_enable) begin
        unique case (apb_paddr)
          REG_DEV_BASE_LO: begin
            dev_base[APB_DATA_W-1:0] <=
                merge_strobe(dev_base[APB_DATA_W-1:0], apb_pwdata, apb_pstrb);
          end
          REG_DEV_BASE_HI: begin
            dev_base[PAGE_W-1:APB_DATA_W] <=
                merge_high(dev_base[PAGE_W-1:APB_DATA_W], apb_pwdata, apb_pstrb);
          end
          REG_DEV_LIMIT_LO: begin
            dev_limit[APB_DATA_W-1:0] <=
                merge_strobe(dev_limit[APB_DATA_W-1:0], apb_pwdata, apb_pstrb);
          end
          REG_DEV_LIMIT_HI: begin
            dev_limit[PAGE_W-1:APB_DATA_W] <=
                merge_high(dev_limit[PAGE_W-1:APB_DATA_W], apb_pwdata, apb_pstrb);
          end
          default: ;
        endcase
      end
    end

    assign dev_window.base  = dev_base;
    assign dev_window.limit = dev_limit;
  end else begin : g_no_dev_window
    assign dev_window = '0;
  end

  // error injection, disarmed by the chosen bank once applied
  for (genvar b = 0; b < BANKS; b++) begin : g_inject
    assign inject_done[b] = bank_ctrl[b].inj_done;
    always_comb begin
      bank_ctrl[b].inj     = inject;
      bank_ctrl[b].inj.arm = inject.arm && (32'(inject.bank) == b);
    end
  end

  assign inject_done_all = MAX_BANKS'(inject_done);
  assign inject_applied = inject_done_all[inject.bank];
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
  assign inject_written = merge_strobe(inject_image, apb_pwdata, apb_pstrb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject <= '0;
    end else if (write_enable && (apb_paddr == REG_ERR_INJECT)) begin
      inject.arm         <= inject_written[INJECT_ARM] && !(inject_applied && !apb_pstrb[0]);
      inject.target      <= inj_target_e'(inject_written[INJECT_TARGET]);
      inject.double_bit  <= inject_written[INJECT_DOUBLE];
      inject.both_copies <= inject_written[INJECT_BOTH];
      inject.bit0        <= inject_written[INJECT_BIT0_LSB+:INJECT_BIT_W];
      inject.bit1        <= inject_written[INJECT_BIT1_LSB+:INJECT_BIT_W];
      inject.bank        <= inject_written[INJECT_BANK_LSB+:BANK_IDX_W];
      inject.word        <= inject_written[INJECT_WORD_LSB+:WORD_IDX_W];
    end else if (inject_applied) begin
      inject.arm <= 1'b0;
    end
  end

  // error log, banks first and the host agent last
  for (genvar b = 0; b < BANKS; b++) begin : g_report
    assign report_valid[b] = bank_ctrl[b].err_valid;
    assign report[b]       = bank_ctrl[b].err;
    assign events[b]       = bank_ctrl[b].events;
  end

  assign report_valid[BANKS] = agent_err.valid;
  assign report[BANKS] = agent_err.err;

  assign clear_record = write_enable && (apb_paddr == REG_ERR_STATUS) && apb_pstrb[0] &&
      apb_pwdata[0];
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
      .record_uncorrectable(record_uncorrectable),
      .record              (record),
      .ce_count            (ce_count),
      .ue_count            (ue_count),
      .ue_seen             (ue_seen)
  );

  // interrupt, a new error beats a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_ue_status <= 1'b0;
      irq_ue_enable <= 1'b0;
    end else begin
      if (ue_seen) begin
        irq_ue_status <= 1'b1;
      end else if (write_enable && (apb_paddr == REG_IRQ_STATUS) && apb_pstrb[0] &&
                   apb_pwdata[IRQ_UE]) begin
        irq_ue_status <= 1'b0;
      end
      if (write_enable && (apb_paddr == REG_IRQ_ENABLE) && apb_pstrb[0]) begin
        irq_ue_enable <= apb_pwdata[IRQ_UE];
      end
    end
  end

  assign irq = irq_ue_status && irq_ue_enable;

  sea_event_counters #(
      .BANKS(BANKS)
  ) u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .events    (events),
      .clear     (write_enable && (apb_paddr == REG_CNT_CTRL) && apb_pstrb[0] && apb_pwdata[0]),
      .hits      (count_hit),
      .misses    (count_miss),
      .snoops    (count_snoop),
      .writebacks(count_writeback),
      .retries   (count_retry)
  );

endmodule
