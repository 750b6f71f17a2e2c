module tb_host_agent;
  import sea_pkg::*;

  parameter int unsigned BANKS = 4;
  parameter int unsigned SEED = 1;

  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned TIMEOUT = 20000;

  typedef struct {
    h2d_rsp_t rsp;
    bit       force_send;
    bit       protocol_error;
  } home_rsp_item_t;

  typedef struct {
    h2d_data_kind_e    kind;
    link_tag_t         tag;
    logic              beat;
    logic              poison;
    logic [BEAT_W-1:0] data;
    bit                force_send;
  } home_data_item_t;

  typedef struct {
    h2d_snp_t snp;
    bit       force_send;
  } home_snp_item_t;

  typedef struct {
    h2d_snp_t snp;
    longint   due;
  } answer_job_t;

  typedef struct {
    d2h_data_kind_e        kind;
    logic [LINK_TAG_W-1:0] tag;
    logic                  poison;
    logic [LINE_W-1:0]     data;
  } line_t;

  typedef struct {
    d2h_data_kind_e        kind;
    logic [LINK_TAG_W-1:0] tag;
    logic                  beat;
    longint                cycle;
  } beat_log_t;

  typedef struct {
    d2h_snprsp_op_e      op;
    logic [SNP_ID_W-1:0] id;
    longint              cycle;
  } answer_log_t;

  typedef struct {
    d2h_req_op_e           op;
    logic [LINK_TAG_W-1:0] tag;
    longint                cycle;
  } req_log_t;

  typedef enum int {
    ANSWER_RANDOM,
    ANSWER_PLAIN,
    ANSWER_DATA
  } answer_policy_e;

  logic                     clk;
  logic                     rst_n;
  logic                     sweep_done;
  logic                     link_up;
  longint                   cycle;

  // link
  logic                     d2h_req_valid;
  logic   [            3:0] d2h_req_opcode;
  logic   [ LINK_TAG_W-1:0] d2h_req_tag;
  logic   [LINE_ADDR_W-1:0] d2h_req_line;
  logic                     d2h_req_credit;
  logic                     d2h_snprsp_valid;
  logic   [            1:0] d2h_snprsp_opcode;
  logic   [   SNP_ID_W-1:0] d2h_snprsp_id;
  logic                     d2h_snprsp_credit;
  logic                     d2h_data_valid;
  logic   [            1:0] d2h_data_kind;
  logic   [ LINK_TAG_W-1:0] d2h_data_tag;
  logic                     d2h_data_beat;
  logic                     d2h_data_poison;
  logic   [     BEAT_W-1:0] d2h_data_data;
  logic                     d2h_data_credit;
  logic                     h2d_rsp_valid;
  logic   [            3:0] h2d_rsp_opcode;
  logic                     h2d_rsp_with_data;
  logic   [ LINK_TAG_W-1:0] h2d_rsp_tag;
  logic                     h2d_rsp_credit;
  logic                     h2d_snp_valid;
  logic   [            1:0] h2d_snp_opcode;
  logic   [   SNP_ID_W-1:0] h2d_snp_id;
  logic                     h2d_snp_grant_pending;
  logic   [ LINK_TAG_W-1:0] h2d_snp_grant_tag;
  logic   [LINE_ADDR_W-1:0] h2d_snp_line;
  logic                     h2d_snp_credit;
  logic                     h2d_data_valid;
  logic                     h2d_data_kind;
  logic   [ LINK_TAG_W-1:0] h2d_data_tag;
  logic                     h2d_data_beat;
  logic                     h2d_data_poison;
  logic   [   BEAT_W/8-1:0] h2d_data_mask;
  logic   [     BEAT_W-1:0] h2d_data_data;
  logic                     h2d_data_credit;

  // fake banks
  sea_lreq_if lreq_port[BANKS] ();
  sea_lrsp_if lrsp_port[BANKS] ();
  sea_snp_if snoop_port[BANKS] ();
  sea_err_if error_port ();

  logic         [ BANKS-1:0] bank_lreq_valid;
  bank_lreq_t                bank_lreq        [BANKS];
  logic         [ BANKS-1:0] bank_lreq_ready;
  logic         [ BANKS-1:0] bank_rsp_valid;
  h2d_rsp_t                  bank_rsp         [BANKS];
  logic         [ BANKS-1:0] bank_data_valid;
  link_tag_t                 bank_data_tag    [BANKS];
  logic         [ BANKS-1:0] bank_data_beat;
  logic         [ BANKS-1:0] bank_data_poison;
  logic         [BEAT_W-1:0] bank_data        [BANKS];
  logic         [ BANKS-1:0] bank_snp_valid;
  logic         [ BANKS-1:0] bank_snp_ready;
  h2d_snp_t                  bank_snp         [BANKS];
  logic         [ BANKS-1:0] bank_ans_valid;
  logic         [ BANKS-1:0] bank_ans_ready;
  bank_snprsp_t              bank_ans         [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign lreq_port[b].valid      = bank_lreq_valid[b];
    assign lreq_port[b].req        = bank_lreq[b];
    assign bank_lreq_ready[b]      = lreq_port[b].ready;
    assign bank_rsp_valid[b]       = lrsp_port[b].rsp_valid;
    assign bank_rsp[b]             = lrsp_port[b].rsp;
    assign bank_data_valid[b]      = lrsp_port[b].data_valid;
    assign bank_data_tag[b]        = lrsp_port[b].data_tag;
    assign bank_data_beat[b]       = lrsp_port[b].data_beat;
    assign bank_data_poison[b]     = lrsp_port[b].data_poison;
    assign bank_data[b]            = lrsp_port[b].data;
    assign bank_snp_valid[b]       = snoop_port[b].snp_valid;
    assign bank_snp[b]             = snoop_port[b].snp;
    assign snoop_port[b].snp_ready = bank_snp_ready[b];
    assign snoop_port[b].rsp_valid = bank_ans_valid[b];
    assign snoop_port[b].rsp       = bank_ans[b];
    assign bank_ans_ready[b]       = snoop_port[b].rsp_ready;
  end

  sea_host_agent #(
      .BANKS     (BANKS),
      .DEVICE_MEM(1'b0)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sweep_done           (sweep_done),
      .link_up              (link_up),
      .lreq                 (lreq_port),
      .lrsp                 (lrsp_port),
      .snp                  (snoop_port),
      .err                  (error_port),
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
      .h2d_data_credit      (h2d_data_credit)
  );

  // test knobs
  bit                                credit_hold;
  int                                credit_gap;
  bit                                home_auto_credit;
  int                                lreq_rate;
  int                                snp_ready_rate;
  bit              [      BANKS-1:0] bank_stall;
  bit              [      BANKS-1:0] bank_hold;
  int                                answer_delay;
  answer_policy_e                    answer_policy;

  // fake bank work and expectations
  bank_lreq_t                        lreq_todo             [      BANKS] [$];
  answer_job_t                       answer_jobs           [      BANKS] [$];
  bank_lreq_t                        expect_req            [          $];
  line_t                             expect_wb_line        [          $];
  bank_snprsp_t                      expect_answer         [          $];
  line_t                             expect_snoop_line     [          $];
  h2d_rsp_t                          expect_rsp            [      BANKS] [$];
  home_data_item_t                   expect_bank_data      [      BANKS] [$];
  h2d_snp_t                          expect_snoop          [      BANKS] [$];
  h2d_snp_t                          snoop_sent            [2**SNP_ID_W];

  // home side
  home_rsp_item_t                    home_rsp_q            [          $];
  home_snp_item_t                    home_snp_q            [          $];
  home_data_item_t                   home_data_q           [          $];
  bit                                home_active;
  int                                home_rsp_credits;
  int                                home_snp_credits;
  int                                home_data_credits;
  bit              [2**SNP_ID_W-1:0] snoop_id_busy;
  bit                                ack_arrived;
  longint                            ack_cycle;
  bit                                early_credits;
  int                                early_owed;
  int                                req_owed;
  int                                snprsp_owed;
  int                                data_owed;
  int                                gap_count;
  int                                device_req_credits;
  int                                device_snprsp_credits;
  int                                device_data_credits;

  // logs
  req_log_t                          req_log               [          $];
  answer_log_t                       answer_log            [          $];
  beat_log_t                         beat_log              [          $];
  longint                            snp_credit_log        [          $];
  err_report_t                       error_log             [          $];
  int                                link_resets;
  int                                rsp_credits_seen;
  int                                data_credits_seen;
  int                                snp_credits_seen;
  int                                bank_deliveries;
  int                                snoops_answered;
  logic            [     LINE_W-1:0] beat0_data;
  line_t                             line_seen;

  int                                failures;
  int                                test_failures;
  int                                tests_passed;
  int                                tests_failed;
  string                             test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void check(bit condition, string message);
    if (!condition) begin
      failures++;
      if (failures < 40) begin
        $display("FAIL %s at cycle %0d: %s", test_name, cycle, message);
      end
    end
  endfunction

  function automatic logic [LINE_W-1:0] random_line_data();
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat_data();
    logic [BEAT_W-1:0] value;
    for (int i = 0; i < BEAT_W / 32; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic bit answer_has_data(d2h_snprsp_op_e op);
    return (op == SRSP_I_FWD_M) || (op == SRSP_S_FWD_M);
  endfunction

  function automatic bit op_is_writeback(d2h_req_op_e op);
    return (op == DREQ_DIRTY_EVICT) || (op == DREQ_WB_CLEAN);
  endfunction

  // a bank's own request: tags name this bank
  function automatic bank_lreq_t make_lreq(int b, d2h_req_op_e op, int serial);
    bank_lreq_t request;
    request.op                   = op;
    request.tag.victim           = op_is_writeback(op);
    request.tag.bank             = BANK_IDX_W'(b);
    request.tag.index            = MSHR_IDX_W'(serial);
    request.tag.gen              = MSHR_GEN_W'(serial >> 3);
    request.line                 = {$urandom, $urandom};
    request.line[BANK_SEL_W-1:0] = BANK_SEL_W'(b);
    request.poison               = $urandom_range(0, 3) == 0;
    request.data                 = random_line_data();
    return request;
  endfunction

  function automatic d2h_req_op_e random_req_op();
    d2h_req_op_e ops[5] = '{
        DREQ_RD_SHARED,
        DREQ_RD_OWN,
        DREQ_UPGRADE,
        DREQ_DIRTY_EVICT,
        DREQ_WB_CLEAN
    };
    return ops[$urandom_range(0, 4)];
  endfunction

  function automatic h2d_snp_t make_snoop(int b);
    h2d_snp_t snoop;
    snoop.op            = h2d_snp_op_e'($urandom_range(0, 1));
    snoop.id            = '0;
    snoop.grant_pending = $urandom_range(0, 1);
    snoop.grant_tag     = link_tag_t'($urandom);
    snoop.line          = {$urandom, $urandom};
    if (BANKS > 1) begin
      snoop.line[BANK_SEL_W-1:0] = BANK_SEL_W'(b);
    end
    return snoop;
  endfunction

  function automatic link_tag_t random_tag(int b);
    link_tag_t tag;
    tag      = link_tag_t'($urandom);
    tag.bank = BANK_IDX_W'(b);
    return tag;
  endfunction

  // clock count
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // fake banks: requests, snoop sink and answers, response sink
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_lreq_valid <= '0;
      bank_snp_ready  <= '0;
      bank_ans_valid  <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bit lreq_busy;
        bit ans_busy;

        lreq_busy = bank_lreq_valid[b];
        if (bank_lreq_valid[b] && bank_lreq_ready[b]) begin
          expect_req.push_back(bank_lreq[b]);
          if (op_is_writeback(bank_lreq[b].op)) begin
            expect_wb_line.push_back('{DDATA_WRITEBACK, bank_lreq[b].tag, bank_lreq[b].poison,
                                     bank_lreq[b].data});
          end
          lreq_busy = 1'b0;
        end
        if (!lreq_busy && lreq_todo[b].size() != 0 && $urandom_range(0, 99) < lreq_rate) begin
          bank_lreq[b] <= lreq_todo[b].pop_front();
          lreq_busy = 1'b1;
        end
        bank_lreq_valid[b] <= lreq_busy;

        if (bank_snp_valid[b] && bank_snp_ready[b]) begin
          check(expect_snoop[b].size() != 0, $sformatf("bank %0d got an unexpected snoop", b));
          if (expect_snoop[b].size() != 0) begin
            check(bank_snp[b] == expect_snoop[b].pop_front(), $sformatf(
                  "bank %0d snoop differs from the one sent", b));
          end
          if (BANKS > 1) begin
            check(int'(bank_snp[b].line[BANK_SEL_W-1:0]) == b, "snoop routed to the wrong bank");
          end
          answer_jobs[b].push_back('{bank_snp[b], cycle + answer_delay});
        end
        bank_snp_ready[b] <= !bank_stall[b] && ($urandom_range(0, 99) < snp_ready_rate);

        ans_busy = bank_ans_valid[b];
        if (bank_ans_valid[b] && bank_ans_ready[b]) begin
          expect_answer.push_back(bank_ans[b]);
          if (answer_has_data(bank_ans[b].op)) begin
            expect_snoop_line.push_back('{DDATA_SNOOP, LINK_TAG_W'(bank_ans[b].id),
                                        bank_ans[b].poison, bank_ans[b].data});
          end
          ans_busy = 1'b0;
        end
        if (!ans_busy && !bank_hold[b] && answer_jobs[b].size() != 0 &&
            answer_jobs[b][0].due <= cycle) begin
          bank_snprsp_t answer;
          answer_job_t  job;
          job = answer_jobs[b].pop_front();
          unique case (answer_policy)
            ANSWER_PLAIN: answer.op = (job.snp.op == SNP_INV) ? SRSP_I : SRSP_S;
            ANSWER_DATA:  answer.op = (job.snp.op == SNP_INV) ? SRSP_I_FWD_M : SRSP_S_FWD_M;
            default:      answer.op = d2h_snprsp_op_e'($urandom_range(0, 3));
          endcase
          answer.id     = job.snp.id;
          answer.poison = $urandom_range(0, 1);
          answer.data   = random_line_data();
          bank_ans[b] <= answer;
          ans_busy = 1'b1;
        end
        bank_ans_valid[b] <= ans_busy;

        if (bank_rsp_valid[b]) begin
          bank_deliveries++;
          check(expect_rsp[b].size() != 0, $sformatf("bank %0d got an unexpected response", b));
          if (expect_rsp[b].size() != 0) begin
            check(bank_rsp[b] == expect_rsp[b].pop_front(), $sformatf("bank %0d response differs", b
                  ));
          end
        end
        if (bank_data_valid[b]) begin
          bank_deliveries++;
          check(expect_bank_data[b].size() != 0, $sformatf("bank %0d got unexpected data", b));
          if (expect_bank_data[b].size() != 0) begin
            home_data_item_t item;
            item = expect_bank_data[b].pop_front();
            check(
                bank_data_tag[b] == item.tag && bank_data_beat[b] == item.beat &&
                  bank_data_poison[b] == item.poison && bank_data[b] == item.data,
                $sformatf("bank %0d data beat differs", b));
          end
        end
      end
    end
  end

  // home: credits handed to the device
  always @(posedge clk) begin
    if (!rst_n) begin
      d2h_req_credit    <= 1'b0;
      d2h_snprsp_credit <= 1'b0;
      d2h_data_credit   <= 1'b0;
      gap_count         <= 0;
    end else begin
      bit pulse_now;
      bit early_now;
      pulse_now = !credit_hold && (gap_count == 0) && ack_arrived;
      early_now = (early_owed > 0);
      gap_count <= (gap_count == 0) ? credit_gap : gap_count - 1;
      d2h_req_credit    <= (pulse_now && (req_owed > 0)) || early_now;
      d2h_snprsp_credit <= pulse_now && (snprsp_owed > 0);
      d2h_data_credit   <= pulse_now && (data_owed > 0);
      if (early_now) early_owed--;
      else if (pulse_now && req_owed > 0) req_owed--;
      if (pulse_now && snprsp_owed > 0) snprsp_owed--;
      if (pulse_now && data_owed > 0) data_owed--;
    end
  end

  // home: monitor of the device's messages
  always @(posedge clk) begin
    if (rst_n) begin
      if (d2h_req_valid) begin
        if (d2h_req_op_e'(d2h_req_opcode) == DREQ_LINK_RESET) begin
          link_resets++;
          check(!link_up, "link reset while the link is up");
          // pulses before the ack must be ignored by the device
          if (early_credits) begin
            early_owed += D2H_REQ_CREDITS;
          end
        end else begin
          check(device_req_credits > 0, "request sent without a credit");
          device_req_credits--;
          req_owed++;
          req_log.push_back('{d2h_req_op_e'(d2h_req_opcode), d2h_req_tag, cycle});
          check(expect_req.size() != 0, "unexpected request");
          if (expect_req.size() != 0) begin
            bank_lreq_t expected;
            expected = expect_req.pop_front();
            check(
                d2h_req_opcode == expected.op && d2h_req_tag == expected.tag &&
                  d2h_req_line == expected.line,
                "request differs from the bank's");
          end
        end
      end
      if (d2h_snprsp_valid) begin
        check(device_snprsp_credits > 0, "snoop response sent without a credit");
        device_snprsp_credits--;
        snprsp_owed++;
        snoops_answered++;
        answer_log.push_back('{d2h_snprsp_op_e'(d2h_snprsp_opcode), d2h_snprsp_id, cycle});
        check(snoop_id_busy[d2h_snprsp_id], "answer to a snoop id not outstanding");
        snoop_id_busy[d2h_snprsp_id] = 1'b0;
        check(expect_answer.size() != 0, "unexpected snoop response");
        if (expect_answer.size() != 0) begin
          bank_snprsp_t expected;
          expected = expect_answer.pop_front();
          check(d2h_snprsp_opcode == expected.op && d2h_snprsp_id == expected.id,
                "snoop response differs from the bank's");
        end
      end
      if (d2h_data_valid) begin
        check(device_data_credits > 0, "data beat sent without a credit");
        device_data_credits--;
        data_owed++;
        beat_log.push_back('{d2h_data_kind_e'(d2h_data_kind), d2h_data_tag, d2h_data_beat, cycle});
        if (!d2h_data_beat) begin
          beat0_data = {{BEAT_W{1'b0}}, d2h_data_data};
          line_seen  = '{d2h_data_kind_e'(d2h_data_kind), d2h_data_tag, d2h_data_poison, '0};
        end else begin
          line_t expected;
          bit found;
          found = 1'b0;
          check(
              line_seen.tag == d2h_data_tag && line_seen.kind == d2h_data_kind &&
                line_seen.poison == d2h_data_poison,
              "beat 1 does not match its beat 0");
          line_seen.data = {d2h_data_data, beat0_data[BEAT_W-1:0]};
          if (line_seen.kind == DDATA_WRITEBACK && expect_wb_line.size() != 0) begin
            expected = expect_wb_line.pop_front();
            found = 1'b1;
          end else if (line_seen.kind == DDATA_SNOOP && expect_snoop_line.size() != 0) begin
            expected = expect_snoop_line.pop_front();
            found = 1'b1;
          end
          check(found, "unexpected data line");
          if (found) begin
            check(line_seen == expected, $sformatf(
                  "data line differs (kind %0d tag %0h)", line_seen.kind, line_seen.tag));
          end
        end
      end
      // the device counts credits from the cycle after the ack arrives
      if (ack_arrived) begin
        if (d2h_req_credit) device_req_credits++;
        if (d2h_snprsp_credit) device_snprsp_credits++;
        if (d2h_data_credit) device_data_credits++;
      end
      if (ack_arrived && cycle == ack_cycle + 1) begin
        check(link_up, "link not up the cycle after the ack");
      end
      if (h2d_rsp_valid && h2d_rsp_opcode == HRSP_LINK_RESET_ACK && !ack_arrived) begin
        check(!link_up, "link up before the ack arrived");
        ack_arrived = 1'b1;
        ack_cycle   = cycle;
        if (home_auto_credit) begin
          req_owed += D2H_REQ_CREDITS;
          snprsp_owed += D2H_SNPRSP_CREDITS;
          data_owed += D2H_DATA_CREDITS;
        end
      end
      check(
          device_req_credits <= D2H_REQ_CREDITS && device_snprsp_credits <= D2H_SNPRSP_CREDITS &&
            device_data_credits <= D2H_DATA_CREDITS,
          "home handed out too many credits");

      if (h2d_rsp_credit) begin
        rsp_credits_seen++;
        home_rsp_credits++;
        check(home_rsp_credits <= H2D_RSP_CREDITS, "response credit returned twice");
      end
      if (h2d_snp_credit) begin
        snp_credits_seen++;
        home_snp_credits++;
        snp_credit_log.push_back(cycle);
        check(home_snp_credits <= H2D_SNP_CREDITS, "snoop credit returned twice");
      end
      if (h2d_data_credit) begin
        data_credits_seen++;
        home_data_credits++;
        check(home_data_credits <= H2D_DATA_CREDITS, "data credit returned twice");
      end
      if (error_port.valid) begin
        error_log.push_back(error_port.err);
      end
    end
  end

  // home: message drivers, each spends its own credits
  always @(posedge clk) begin
    if (!rst_n) begin
      h2d_rsp_valid  <= 1'b0;
      h2d_snp_valid  <= 1'b0;
      h2d_data_valid <= 1'b0;
    end else begin
      h2d_rsp_valid <= 1'b0;
      if (home_rsp_q.size() != 0 && (home_rsp_q[0].force_send ||
                                     (home_active && home_rsp_credits > 0))) begin
        home_rsp_item_t item;
        item = home_rsp_q.pop_front();
        h2d_rsp_valid     <= 1'b1;
        h2d_rsp_opcode    <= item.rsp.op;
        h2d_rsp_with_data <= item.rsp.with_data;
        h2d_rsp_tag       <= item.rsp.tag;
        if (item.rsp.op == HRSP_LINK_RESET_ACK && !item.protocol_error) begin
          home_active       = 1'b1;
          home_rsp_credits  = H2D_RSP_CREDITS;
          home_snp_credits  = H2D_SNP_CREDITS;
          home_data_credits = H2D_DATA_CREDITS;
        end else if (!item.force_send) begin
          home_rsp_credits--;
          if (!item.protocol_error) begin
            expect_rsp[item.rsp.tag.bank].push_back(item.rsp);
          end
        end
      end

      h2d_snp_valid <= 1'b0;
      if (home_snp_q.size() != 0 && (home_snp_q[0].force_send ||
                                     (home_active && home_snp_credits > 0 &&
                                      snoop_id_busy != '1))) begin
        home_snp_item_t item;
        int id;
        item = home_snp_q.pop_front();
        id   = 0;
        while (snoop_id_busy[id]) id++;
        item.snp.id = SNP_ID_W'(id);
        h2d_snp_valid         <= 1'b1;
        h2d_snp_opcode        <= item.snp.op;
        h2d_snp_id            <= item.snp.id;
        h2d_snp_grant_pending <= item.snp.grant_pending;
        h2d_snp_grant_tag     <= item.snp.grant_tag;
        h2d_snp_line          <= item.snp.line;
        if (!item.force_send) begin
          home_snp_credits--;
          snoop_id_busy[id] = 1'b1;
          snoop_sent[id] = item.snp;
          expect_snoop[(BANKS>1)?int'(item.snp.line[BANK_SEL_W-1:0]) : 0].push_back(item.snp);
        end
      end

      h2d_data_valid <= 1'b0;
      if (home_data_q.size() != 0 && (home_data_q[0].force_send ||
                                      (home_active && home_data_credits > 0))) begin
        home_data_item_t item;
        item = home_data_q.pop_front();
        h2d_data_valid  <= 1'b1;
        h2d_data_kind   <= item.kind;
        h2d_data_tag    <= item.tag;
        h2d_data_beat   <= item.beat;
        h2d_data_poison <= item.poison;
        h2d_data_mask   <= '1;
        h2d_data_data   <= item.data;
        if (!item.force_send) begin
          home_data_credits--;
          if (item.kind == HDATA_GRANT && int'(item.tag.bank) < BANKS) begin
            expect_bank_data[item.tag.bank].push_back(item);
          end
        end
      end
    end
  end

  `include "host_agent_tests.svh"

endmodule
