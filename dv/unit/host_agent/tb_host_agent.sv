module tb_host_agent;
  import sea_pkg::*;

  parameter int unsigned BANKS = 4;
  parameter int unsigned SEED = 1;
  parameter bit DEVICE_MEM = 1'b0;

  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned TIMEOUT = 20000;

  typedef struct {
    h2d_rsp_t rsp;
    bit       force_send;
    bit       protocol_error;
  } home_rsp_item_t;

  typedef struct {
    h2d_data_kind_e      kind;
    link_tag_t           tag;
    logic                beat;
    logic                poison;
    logic [BEAT_W/8-1:0] mask;
    logic [BEAT_W-1:0]   data;
    bit                  force_send;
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
    logic [1:0]            poison;
    logic [LINE_W-1:0]     data;
  } line_t;

  // a bank's link request, with the line of a writeback
  typedef struct {
    bank_lreq_t        req;
    logic [1:0]        poison;
    logic [LINE_W-1:0] data;
  } lreq_job_t;

  typedef struct {
    bank_snprsp_t answer;
    longint       due;
  } lagged_answer_t;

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
  logic                     d2h_rsp_valid;
  logic   [            1:0] d2h_rsp_opcode;
  logic   [ HOST_TAG_W-1:0] d2h_rsp_tag;
  logic                     d2h_rsp_credit;
  logic                     h2d_req_valid;
  logic                     h2d_req_opcode;
  logic   [ HOST_TAG_W-1:0] h2d_req_tag;
  logic   [LINE_ADDR_W-1:0] h2d_req_line;
  logic                     h2d_req_credit;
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
  sea_ldata_if snoop_data_port[BANKS] ();
  sea_ldata_if writeback_port[BANKS] ();
  sea_err_if error_port ();
  sea_hostmem_if device_port ();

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
  logic         [ BANKS-1:0] bank_sbeat_valid;
  logic         [ BANKS-1:0] bank_sbeat_ready;
  d2h_data_t                 bank_sbeat       [BANKS];
  logic         [ BANKS-1:0] bank_wbeat_valid;
  logic         [ BANKS-1:0] bank_wbeat_ready;
  d2h_data_t                 bank_wbeat       [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign lreq_port[b].valid       = bank_lreq_valid[b];
    assign lreq_port[b].req         = bank_lreq[b];
    assign bank_lreq_ready[b]       = lreq_port[b].ready;
    assign bank_rsp_valid[b]        = lrsp_port[b].rsp_valid;
    assign bank_rsp[b]              = lrsp_port[b].rsp;
    assign bank_data_valid[b]       = lrsp_port[b].data_valid;
    assign bank_data_tag[b]         = lrsp_port[b].data_tag;
    assign bank_data_beat[b]        = lrsp_port[b].data_beat;
    assign bank_data_poison[b]      = lrsp_port[b].data_poison;
    assign bank_data[b]             = lrsp_port[b].data;
    assign bank_snp_valid[b]        = snoop_port[b].snp_valid;
    assign bank_snp[b]              = snoop_port[b].snp;
    assign snoop_port[b].snp_ready  = bank_snp_ready[b];
    assign snoop_port[b].rsp_valid  = bank_ans_valid[b];
    assign snoop_port[b].rsp        = bank_ans[b];
    assign bank_ans_ready[b]        = snoop_port[b].rsp_ready;

    assign snoop_data_port[b].valid = bank_sbeat_valid[b];
    assign snoop_data_port[b].beat  = bank_sbeat[b];
    assign bank_sbeat_ready[b]      = snoop_data_port[b].ready;
    assign writeback_port[b].valid  = bank_wbeat_valid[b];
    assign writeback_port[b].beat   = bank_wbeat[b];
    assign bank_wbeat_ready[b]      = writeback_port[b].ready;
  end

  sea_host_agent #(
      .BANKS     (BANKS),
      .DEVICE_MEM(DEVICE_MEM)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sweep_done           (sweep_done),
      .link_up              (link_up),
      .lreq                 (lreq_port),
      .lrsp                 (lrsp_port),
      .snp                  (snoop_port),
      .snp_data             (snoop_data_port),
      .wb_data              (writeback_port),
      .err                  (error_port),
      .dev                  (device_port),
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

  // test knobs
  bit                                credit_hold;
  bit                                data_credit_hold;
  int                                credit_gap;
  bit                                home_auto_credit;
  int                                lreq_rate;
  int                                snp_ready_rate;
  int                                beat_rate;
  int                                answer_lag;
  bit              [      BANKS-1:0] bank_stall;
  bit              [      BANKS-1:0] bank_hold;
  bit              [      BANKS-1:0] beat_hold;
  int                                answer_delay;
  answer_policy_e                    answer_policy;

  // fake bank work and expectations
  lreq_job_t                         lreq_todo             [      BANKS] [$];
  answer_job_t                       answer_jobs           [      BANKS] [$];
  lagged_answer_t                    lag_answers           [      BANKS] [$];
  d2h_data_t                         wbeat_todo            [      BANKS] [$];
  d2h_data_t                         sbeat_todo            [      BANKS] [$];
  bank_lreq_t                        expect_req            [          $];
  line_t                             expect_line           [string];
  bank_snprsp_t                      expect_answer         [          $];
  h2d_rsp_t                          expect_rsp            [      BANKS] [$];
  home_data_item_t                   expect_bank_data      [      BANKS] [$];
  h2d_snp_t                          expect_snoop          [      BANKS] [$];
  h2d_snp_t                          snoop_sent            [2**SNP_ID_W];
  line_t                             partial_line          [string];

  // home side
  home_rsp_item_t                    home_rsp_q            [          $];
  home_snp_item_t                    home_snp_q            [          $];
  home_data_item_t                   home_data_q           [          $];
  h2d_req_t                          home_req_q            [          $];
  bit                                home_active;
  int                                home_rsp_credits;
  int                                home_snp_credits;
  int                                home_data_credits;
  int                                home_req_credits;
  bit              [2**SNP_ID_W-1:0] snoop_id_busy;
  bit                                ack_arrived;
  longint                            ack_cycle;
  bit                                early_credits;
  int                                early_owed;
  int                                req_owed;
  int                                snprsp_owed;
  int                                data_owed;
  int                                hrsp_owed;
  int                                gap_count;
  int                                device_req_credits;
  int                                device_snprsp_credits;
  int                                device_data_credits;
  int                                device_hrsp_credits;

  // fake device memory unit
  h2d_req_t                          expect_dev_req        [          $];
  home_data_item_t                   expect_dev_wdata      [          $];
  int                                dev_entries;
  int                                dev_free_delay;
  longint                            dev_free_due          [          $];
  d2h_rsp_t                          dev_rsp_todo          [          $];
  d2h_rsp_t                          expect_host_rsp       [          $];
  d2h_data_t                         dev_rbeat_todo        [          $];
  logic            [LINE_ADDR_W-1:0] dev_acquire_todo      [          $];
  int                                bias_grants_seen;
  int                                dev_reqs_seen;
  int                                dev_wdata_seen;
  int                                host_rsps_seen;

  // logs
  req_log_t                          req_log               [          $];
  answer_log_t                       answer_log            [          $];
  beat_log_t                         beat_log              [          $];
  longint                            snp_credit_log        [          $];
  err_report_t                       error_log             [          $];
  int                                errors_lost;
  int                                link_resets;
  int                                rsp_credits_seen;
  int                                data_credits_seen;
  int                                snp_credits_seen;
  int                                req_credits_seen;
  int                                bank_deliveries;
  int                                snoops_answered;
  int                                priority_violations;
  int                                both_classes_offered;
  int                                host_beats_when_both;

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

  function automatic string line_key(d2h_data_kind_e kind, logic [LINK_TAG_W-1:0] tag);
    return $sformatf("%0d:%0h", kind, tag);
  endfunction

  // the two beats of a line, beat 0 first
  function automatic void push_beats(ref d2h_data_t queue[$], input line_t line);
    d2h_data_t beat;
    for (int i = 0; i < BEATS_PER_LINE; i++) begin
      beat.kind   = line.kind;
      beat.tag    = line.tag;
      beat.beat   = i[0];
      beat.poison = line.poison[i];
      beat.data   = line.data[BEAT_W*i+:BEAT_W];
      queue.push_back(beat);
    end
  endfunction

  // a bank's own request: tags name this bank, writebacks name a victim entry
  function automatic lreq_job_t make_lreq(int b, d2h_req_op_e op, int serial);
    lreq_job_t job;
    job.req.op       = op;
    job.req.tag      = '0;
    job.req.tag.bank = BANK_IDX_W'(b);
    if (op_is_writeback(op)) begin
      job.req.tag.victim = 1'b1;
      job.req.tag.index  = MSHR_IDX_W'(serial % VICTIMS_PER_BANK);
    end else begin
      job.req.tag.index = MSHR_IDX_W'(serial);
      job.req.tag.gen   = MSHR_GEN_W'(serial >> 3);
    end
    job.req.line = {$urandom, $urandom};
    job.req.line[BANK_SEL_W-1:0] = BANK_SEL_W'(b);
    job.poison = 2'($urandom_range(0, 3));
    job.data = random_line_data();
    return job;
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

  // a writeback victim entry is reused only after its line has left
  function automatic bit victim_busy(link_tag_t tag);
    return expect_line.exists(line_key(DDATA_WRITEBACK, tag));
  endfunction

  // clock count
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // fake banks: requests and writeback beats, snoop sink, answers and their beats, responses
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_lreq_valid  <= '0;
      bank_snp_ready   <= '0;
      bank_ans_valid   <= '0;
      bank_sbeat_valid <= '0;
      bank_wbeat_valid <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bit lreq_busy;
        bit ans_busy;
        bit sbeat_busy;
        bit wbeat_busy;

        // snoop data goes ahead of writeback beats whenever both are offered
        if ((bank_wbeat_valid & bank_wbeat_ready) != '0 && bank_sbeat_valid != '0 && b == 0) begin
          priority_violations++;
        end
        if (b == 0 && DEVICE_MEM && device_port.rdata_valid && bank_wbeat_valid != '0 &&
            bank_sbeat_valid == '0 && (device_port.rdata_ready ||
                                       (bank_wbeat_valid & bank_wbeat_ready) != '0)) begin
          both_classes_offered++;
          if (device_port.rdata_ready) host_beats_when_both++;
        end

        lreq_busy = bank_lreq_valid[b];
        if (bank_lreq_valid[b] && bank_lreq_ready[b]) begin
          expect_req.push_back(bank_lreq[b]);
          lreq_busy = 1'b0;
        end
        if (!lreq_busy && lreq_todo[b].size() != 0 && $urandom_range(
                0, 99
            ) < lreq_rate && !(op_is_writeback(
                lreq_todo[b][0].req.op
            ) && victim_busy(
                lreq_todo[b][0].req.tag
            ))) begin
          lreq_job_t job;
          job = lreq_todo[b].pop_front();
          bank_lreq[b] <= job.req;
          lreq_busy = 1'b1;
          if (op_is_writeback(job.req.op)) begin
            line_t line;
            line = '{DDATA_WRITEBACK, job.req.tag, job.poison, job.data};
            expect_line[line_key(DDATA_WRITEBACK, job.req.tag)] = line;
            push_beats(wbeat_todo[b], line);
          end
        end
        bank_lreq_valid[b] <= lreq_busy;

        wbeat_busy = bank_wbeat_valid[b];
        if (bank_wbeat_valid[b] && bank_wbeat_ready[b]) wbeat_busy = 1'b0;
        if (!wbeat_busy && !beat_hold[b] && wbeat_todo[b].size() != 0 && $urandom_range(
                0, 99
            ) < beat_rate) begin
          bank_wbeat[b] <= wbeat_todo[b].pop_front();
          wbeat_busy = 1'b1;
        end
        bank_wbeat_valid[b] <= wbeat_busy;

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

        // an answer's header goes answer_lag cycles after its beats are offered, or before them
        ans_busy = bank_ans_valid[b];
        if (bank_ans_valid[b] && bank_ans_ready[b]) begin
          expect_answer.push_back(bank_ans[b]);
          ans_busy = 1'b0;
        end
        if (!ans_busy && !bank_hold[b] && lag_answers[b].size() != 0 &&
            lag_answers[b][0].due <= cycle) begin
          bank_ans[b] <= lag_answers[b].pop_front().answer;
          ans_busy = 1'b1;
        end else if (!ans_busy && !bank_hold[b] && answer_jobs[b].size() != 0 &&
                     answer_jobs[b][0].due <= cycle) begin
          bank_snprsp_t answer;
          answer_job_t  job;
          job = answer_jobs[b].pop_front();
          unique case (answer_policy)
            ANSWER_PLAIN: answer.op = (job.snp.op == SNP_INV) ? SRSP_I : SRSP_S;
            ANSWER_DATA:  answer.op = (job.snp.op == SNP_INV) ? SRSP_I_FWD_M : SRSP_S_FWD_M;
            default:      answer.op = d2h_snprsp_op_e'($urandom_range(0, 3));
          endcase
          answer.id = job.snp.id;
          if (answer_has_data(answer.op)) begin
            line_t line;
            line = '{
                DDATA_SNOOP,
                LINK_TAG_W'(job.snp.id),
                2'($urandom_range(0, 3)),
                random_line_data()
            };
            expect_line[line_key(DDATA_SNOOP, line.tag)] = line;
            push_beats(sbeat_todo[b], line);
          end
          if (answer_lag > 0 && answer_has_data(answer.op)) begin
            lag_answers[b].push_back('{answer, cycle + answer_lag});
          end else begin
            bank_ans[b] <= answer;
            ans_busy = 1'b1;
          end
        end
        bank_ans_valid[b] <= ans_busy;

        sbeat_busy = bank_sbeat_valid[b];
        if (bank_sbeat_valid[b] && bank_sbeat_ready[b]) sbeat_busy = 1'b0;
        if (!sbeat_busy && !beat_hold[b] && sbeat_todo[b].size() != 0 && $urandom_range(
                0, 99
            ) < beat_rate) begin
          bank_sbeat[b] <= sbeat_todo[b].pop_front();
          sbeat_busy = 1'b1;
        end
        bank_sbeat_valid[b] <= sbeat_busy;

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

  // fake device memory unit, d build
  always @(posedge clk) begin
    if (!rst_n) begin
      device_port.req_free      <= 1'b0;
      device_port.rsp_valid     <= 1'b0;
      device_port.rdata_valid   <= 1'b0;
      device_port.acquire_valid <= 1'b0;
    end else begin
      bit free_now;
      bit rsp_busy;
      bit rdata_busy;
      bit acquire_busy;

      if (device_port.req_valid) begin
        dev_reqs_seen++;
        check(DEVICE_MEM, "host request in the h build");
        check(expect_dev_req.size() != 0, "unexpected host request at the device memory unit");
        if (expect_dev_req.size() != 0) begin
          check(device_port.req == expect_dev_req.pop_front(), "host request differs");
        end
        dev_entries++;
        check(dev_entries <= H2D_REQ_CREDITS, "more host requests than entries");
        dev_free_due.push_back(cycle + dev_free_delay);
      end
      free_now = (dev_free_due.size() != 0) && (dev_free_due[0] <= cycle);
      if (free_now) begin
        void'(dev_free_due.pop_front());
        dev_entries--;
      end
      device_port.req_free <= free_now;

      if (device_port.wdata_valid) begin
        dev_wdata_seen++;
        check(DEVICE_MEM, "host write data in the h build");
        check(expect_dev_wdata.size() != 0, "unexpected host write data");
        if (expect_dev_wdata.size() != 0) begin
          home_data_item_t item;
          item = expect_dev_wdata.pop_front();
          check(
              device_port.wdata_tag == item.tag[HOST_TAG_W-1:0] &&
                device_port.wdata_beat == item.beat && device_port.wdata_poison == item.poison &&
                device_port.wdata_mask == item.mask && device_port.wdata == item.data,
              "host write beat differs");
        end
      end

      rsp_busy = device_port.rsp_valid;
      if (device_port.rsp_valid && device_port.rsp_ready) begin
        expect_host_rsp.push_back(device_port.rsp);
        rsp_busy = 1'b0;
      end
      if (!rsp_busy && dev_rsp_todo.size() != 0) begin
        device_port.rsp <= dev_rsp_todo.pop_front();
        rsp_busy = 1'b1;
      end
      device_port.rsp_valid <= rsp_busy;

      rdata_busy = device_port.rdata_valid;
      if (device_port.rdata_valid && device_port.rdata_ready) rdata_busy = 1'b0;
      if (!rdata_busy && dev_rbeat_todo.size() != 0 && $urandom_range(0, 99) < beat_rate) begin
        device_port.rdata <= dev_rbeat_todo.pop_front();
        rdata_busy = 1'b1;
      end
      device_port.rdata_valid <= rdata_busy;

      acquire_busy = device_port.acquire_valid;
      if (device_port.acquire_valid && device_port.acquire_ready) begin
        bank_lreq_t request;
        request.op   = DREQ_BIAS_ACQ;
        request.tag  = '1;
        request.line = device_port.acquire_line;
        expect_req.push_back(request);
        acquire_busy = 1'b0;
      end
      if (!acquire_busy && dev_acquire_todo.size() != 0) begin
        device_port.acquire_line <= dev_acquire_todo.pop_front();
        acquire_busy = 1'b1;
      end
      device_port.acquire_valid <= acquire_busy;

      if (device_port.bias_grant) begin
        bias_grants_seen++;
      end
    end
  end

  // home: credits handed to the device
  always @(posedge clk) begin
    if (!rst_n) begin
      d2h_req_credit    <= 1'b0;
      d2h_snprsp_credit <= 1'b0;
      d2h_data_credit   <= 1'b0;
      d2h_rsp_credit    <= 1'b0;
      gap_count         <= 0;
    end else begin
      bit pulse_now;
      bit early_now;
      pulse_now = !credit_hold && (gap_count == 0) && ack_arrived;
      early_now = (early_owed > 0);
      gap_count <= (gap_count == 0) ? credit_gap : gap_count - 1;
      d2h_req_credit    <= (pulse_now && (req_owed > 0)) || early_now;
      d2h_snprsp_credit <= pulse_now && (snprsp_owed > 0);
      d2h_data_credit   <= pulse_now && !data_credit_hold && (data_owed > 0);
      d2h_rsp_credit    <= pulse_now && (hrsp_owed > 0);
      if (early_now) early_owed--;
      else if (pulse_now && req_owed > 0) req_owed--;
      if (pulse_now && snprsp_owed > 0) snprsp_owed--;
      if (pulse_now && !data_credit_hold && data_owed > 0) data_owed--;
      if (pulse_now && hrsp_owed > 0) hrsp_owed--;
    end
  end

  // home: monitor of the device's messages
  bit [2**SNP_ID_W-1:0] answer_header_seen;
  bit [2**SNP_ID_W-1:0] answer_last_seen;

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
        check(snoop_id_busy[d2h_snprsp_id] && !answer_header_seen[d2h_snprsp_id],
              "answer to a snoop id not outstanding");
        if (!answer_has_data(d2h_snprsp_op_e'(d2h_snprsp_opcode))) begin
          check(!answer_last_seen[d2h_snprsp_id], "answer without data after data beats");
          snoop_id_busy[d2h_snprsp_id] = 1'b0;
        end else if (answer_last_seen[d2h_snprsp_id]) begin
          answer_last_seen[d2h_snprsp_id] = 1'b0;
          snoop_id_busy[d2h_snprsp_id]    = 1'b0;
        end else begin
          answer_header_seen[d2h_snprsp_id] = 1'b1;
        end
        check(expect_answer.size() != 0, "unexpected snoop response");
        if (expect_answer.size() != 0) begin
          bank_snprsp_t expected;
          expected = expect_answer.pop_front();
          check(d2h_snprsp_opcode == expected.op && d2h_snprsp_id == expected.id,
                "snoop response differs from the bank's");
        end
      end
      if (d2h_data_valid) begin
        string key;
        check(device_data_credits > 0, "data beat sent without a credit");
        device_data_credits--;
        data_owed++;
        beat_log.push_back('{d2h_data_kind_e'(d2h_data_kind), d2h_data_tag, d2h_data_beat, cycle});
        key = line_key(d2h_data_kind_e'(d2h_data_kind), d2h_data_tag);
        if (!d2h_data_beat) begin
          check(!partial_line.exists(key), "second beat 0 before beat 1");
          partial_line[key] = '{
              d2h_data_kind_e'(d2h_data_kind),
              d2h_data_tag,
              {1'b0, d2h_data_poison},
              {{BEAT_W{1'b0}}, d2h_data_data}
          };
        end else begin
          check(partial_line.exists(key), "beat 1 before beat 0");
          if (partial_line.exists(key)) begin
            line_t line;
            line = partial_line[key];
            line.poison[1] = d2h_data_poison;
            line.data[BEAT_W+:BEAT_W] = d2h_data_data;
            partial_line.delete(key);
            check(expect_line.exists(key), $sformatf("unexpected data line %s", key));
            if (expect_line.exists(key)) begin
              check(line == expect_line[key], $sformatf("data line %s differs", key));
              expect_line.delete(key);
            end
          end
          if (d2h_data_kind == DDATA_SNOOP) begin
            logic [SNP_ID_W-1:0] id;
            id = d2h_data_tag[SNP_ID_W-1:0];
            if (answer_header_seen[id]) begin
              answer_header_seen[id] = 1'b0;
              snoop_id_busy[id]      = 1'b0;
            end else begin
              answer_last_seen[id] = 1'b1;
            end
          end
        end
      end
      if (d2h_rsp_valid) begin
        host_rsps_seen++;
        check(DEVICE_MEM, "host response in the h build");
        check(device_hrsp_credits > 0, "host response sent without a credit");
        device_hrsp_credits--;
        hrsp_owed++;
        check(expect_host_rsp.size() != 0, "unexpected host response");
        if (expect_host_rsp.size() != 0) begin
          d2h_rsp_t expected;
          expected = expect_host_rsp.pop_front();
          check(d2h_rsp_opcode == expected.op && d2h_rsp_tag == expected.tag,
                "host response differs");
        end
      end
      // the device counts credits from the cycle after the ack arrives
      if (ack_arrived) begin
        if (d2h_req_credit) device_req_credits++;
        if (d2h_snprsp_credit) device_snprsp_credits++;
        if (d2h_data_credit) device_data_credits++;
        if (d2h_rsp_credit) device_hrsp_credits++;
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
          if (DEVICE_MEM) hrsp_owed += D2H_RSP_CREDITS;
        end
      end
      check(
          device_req_credits <= D2H_REQ_CREDITS && device_snprsp_credits <= D2H_SNPRSP_CREDITS &&
            device_data_credits <= D2H_DATA_CREDITS && device_hrsp_credits <= D2H_RSP_CREDITS,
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
      if (h2d_req_credit) begin
        req_credits_seen++;
        home_req_credits++;
        check(home_req_credits <= H2D_REQ_CREDITS, "host request credit returned twice");
      end
      if (error_port.valid) begin
        error_log.push_back(error_port.err);
      end
      if (error_port.lost) errors_lost++;
    end
  end

  // home: message drivers, each spends its own credits
  bit req_force;

  always @(posedge clk) begin
    if (!rst_n) begin
      h2d_rsp_valid  <= 1'b0;
      h2d_snp_valid  <= 1'b0;
      h2d_data_valid <= 1'b0;
      h2d_req_valid  <= 1'b0;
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
          home_req_credits  = DEVICE_MEM ? H2D_REQ_CREDITS : 0;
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
        while (id < 2 ** SNP_ID_W - 1 && snoop_id_busy[id]) id++;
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
        h2d_data_mask   <= item.mask;
        h2d_data_data   <= item.data;
        if (!item.force_send) begin
          home_data_credits--;
          if (item.kind == HDATA_GRANT && int'(item.tag.bank) < BANKS) begin
            expect_bank_data[item.tag.bank].push_back(item);
          end
          if (item.kind == HDATA_HOST_WR && DEVICE_MEM) begin
            expect_dev_wdata.push_back(item);
          end
        end
      end

      h2d_req_valid <= 1'b0;
      if (home_req_q.size() != 0 && (req_force || (home_active && home_req_credits > 0))) begin
        h2d_req_t request;
        request = home_req_q.pop_front();
        h2d_req_valid  <= 1'b1;
        h2d_req_opcode <= request.op;
        h2d_req_tag    <= request.tag;
        h2d_req_line   <= request.line;
        if (!req_force) begin
          home_req_credits--;
          expect_dev_req.push_back(request);
        end
      end
    end
  end

  `include "host_agent_tests.svh"

endmodule
