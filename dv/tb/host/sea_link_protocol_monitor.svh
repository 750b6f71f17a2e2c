typedef struct {
  line_t           line;
  bit [3:0]        op;
  longint unsigned sent;
  bit [1:0]        beats;
} monitor_request_t;

// credits, data beats, tags, one message per line or id, and the grant latency
class sea_link_protocol_monitor;

  string                  name                                                  = "link_protocol";
  int unsigned            banks;
  int unsigned            mshrs_per_bank;
  int unsigned            victims_per_bank                                      = VICTIMS_PER_BANK;
  bit                     device_memory;
  int unsigned            bias_acquires;
  int unsigned            stray_responses_expected;
  int unsigned            stray_beats_expected;
  int unsigned            stray_live_expected          [link_tag_t];
  int unsigned            stray_retries_before_beats;

  longint unsigned        cycle;
  link_phase_e            phase;
  int unsigned            credit_return_limit                                   = 4;
  int unsigned            d2h_available                [  CHANNELS];
  longint unsigned        unreturned                   [  CHANNELS] [       $];
  int unsigned            h2d_available                [  CHANNELS];
  monitor_request_t       requests                     [link_tag_t];
  line_t                  request_lines                [    line_t];
  bit               [1:0] writeback_beats              [link_tag_t];
  bit               [1:0] grant_beats                  [link_tag_t];
  bit                     grant_expected               [link_tag_t];
  longint unsigned        grant_origin                 [link_tag_t];
  line_t                  snoop_lines[int unsigned];
  bit                     snoop_answered[int unsigned];
  bit                     snoop_forward[int unsigned];
  bit               [1:0] snoop_beats[int unsigned];

  int unsigned            messages                     [         2] [CHANNELS];
  int unsigned            violations;
  longint unsigned        grant_latency_min;
  longint unsigned        grant_latency_max;
  longint unsigned        grant_latency_total;
  int unsigned            grant_latency_count;

  function new(int unsigned banks, int unsigned mshrs);
    this.banks = banks;
    this.mshrs_per_bank = mshrs / banks;
    grant_latency_min = '1;
  endfunction

  local function void violation(string message);
    violations++;
    sea_tb_report::error(name, message);
  endfunction

  function void observe(link_cycle_t sample);
    cycle = sample.cycle;
    if (sample.reset) begin
      phase = LINK_DOWN;
      clear();
      return;
    end

    // credits count from the cycle after LinkResetAck in both directions
    if (phase == LINK_UP) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (sample.d2h_credit[channel]) begin
          d2h_available[channel]++;
          if (d2h_available[channel] > D2H_INITIAL_CREDITS[channel]) begin
            violation($sformatf(
                      "home returned more than %0d credits on d2h channel %0d",
                      D2H_INITIAL_CREDITS[channel],
                      channel
                      ));
          end
          if (channel inside {D2H_SNPRSP, D2H_DATA} && unreturned[channel].size() != 0) begin
            void'(unreturned[channel].pop_front());
          end
        end
      end
      for (int channel = D2H_SNPRSP; channel <= D2H_DATA; channel++) begin
        if (unreturned[channel].size() != 0 &&
            cycle - unreturned[channel][0] > credit_return_limit) begin
          violation($sformatf(
                    "home kept a d2h channel %0d credit for more than %0d cycles",
                    channel,
                    credit_return_limit
                    ));
          void'(unreturned[channel].pop_front());
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (sample.h2d_credit[channel]) begin
          h2d_available[channel]++;
          if (h2d_available[channel] > H2D_INITIAL_CREDITS[channel]) begin
            violation($sformatf(
                      "device returned more than %0d credits on h2d channel %0d",
                      H2D_INITIAL_CREDITS[channel],
                      channel
                      ));
          end
        end
      end
    end

    if (sea_tb_report::verbosity >= 2) begin
      trace(sample);
    end
    if (sample.d2h_req_valid) begin
      device_request(sample.d2h_req);
    end
    if (sample.d2h_snprsp_valid) begin
      spend_d2h(D2H_SNPRSP, "snoop response");
      snoop_response(sample.d2h_snprsp);
    end
    if (sample.d2h_data_valid) begin
      spend_d2h(D2H_DATA, "data beat");
      device_data(sample.d2h_data);
    end
    if (sample.d2h_rsp_valid) begin
      spend_d2h(D2H_RSP, "response");
    end

    // the home cannot know of a device reset before LinkReset, and the device drops it all
    if (phase == LINK_DOWN || (sample.d2h_req_valid && sample.d2h_req.op == DREQ_LINK_RESET)) begin
      return;
    end
    if (sample.h2d_rsp_valid) begin
      home_response(sample.h2d_rsp);
    end
    if (sample.h2d_snp_valid) begin
      spend_h2d(H2D_SNP, "snoop");
      home_snoop(sample.h2d_snp);
    end
    if (sample.h2d_data_valid) begin
      spend_h2d(H2D_DATA, "data beat");
      home_data(sample.h2d_data);
    end
    if (sample.h2d_req_valid) begin
      spend_h2d(H2D_REQ, "request");
    end
  endfunction

  local function void trace(link_cycle_t sample);
    if (sample.d2h_req_valid) begin
      sea_tb_report::info(name, $sformatf(
                          "d2h %s %s line 0x%0h",
                          d2h_req_name(
                              sample.d2h_req.op
                          ),
                          tag_name(
                              sample.d2h_req.tag
                          ),
                          sample.d2h_req.line
                          ), 2);
    end
    if (sample.d2h_snprsp_valid) begin
      sea_tb_report::info(
          name, $sformatf(
          "d2h %s id %0d", snoop_response_name(sample.d2h_snprsp.op), sample.d2h_snprsp.id), 2);
    end
    if (sample.d2h_data_valid) begin
      sea_tb_report::info(name, $sformatf(
                          "d2h data kind %0d tag 0x%0h beat %0d poison %0d",
                          sample.d2h_data.kind,
                          sample.d2h_data.tag,
                          sample.d2h_data.beat,
                          sample.d2h_data.poison
                          ), 2);
    end
    if (sample.h2d_rsp_valid) begin
      sea_tb_report::info(name, $sformatf(
                          "h2d %s %s data %0d",
                          h2d_rsp_name(
                              sample.h2d_rsp.op
                          ),
                          tag_name(
                              sample.h2d_rsp.tag
                          ),
                          sample.h2d_rsp.with_data
                          ), 2);
    end
    if (sample.h2d_snp_valid) begin
      sea_tb_report::info(name, $sformatf(
                          "h2d %s id %0d line 0x%0h pending %0d %s",
                          snoop_name(
                              sample.h2d_snp.op
                          ),
                          sample.h2d_snp.id,
                          sample.h2d_snp.line,
                          sample.h2d_snp.grant_pending,
                          tag_name(
                              sample.h2d_snp.grant_tag
                          )
                          ), 2);
    end
    if (sample.h2d_data_valid) begin
      sea_tb_report::info(name, $sformatf(
                          "h2d data tag %s beat %0d poison %0d",
                          tag_name(
                              link_tag_t'(sample.h2d_data.tag)
                          ),
                          sample.h2d_data.beat,
                          sample.h2d_data.poison
                          ), 2);
    end
  endfunction

  local function void clear();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      d2h_available[channel] = 0;
      h2d_available[channel] = 0;
      unreturned[channel].delete();
    end
    requests.delete();
    request_lines.delete();
    writeback_beats.delete();
    grant_beats.delete();
    grant_expected.delete();
    grant_origin.delete();
    stray_live_expected.delete();
    snoop_lines.delete();
    snoop_answered.delete();
    snoop_forward.delete();
    snoop_beats.delete();
    bias_acquires = 0;
  endfunction

  local function void spend_d2h(int channel, string what);
    messages[0][channel]++;
    if (phase != LINK_UP) begin
      violation($sformatf("device sent a %s before LinkResetAck", what));
      return;
    end
    if (channel inside {D2H_SNPRSP, D2H_DATA}) begin
      unreturned[channel].push_back(cycle);
    end
    if (d2h_available[channel] == 0) begin
      violation($sformatf("device sent a %s on d2h channel %0d without a credit", what, channel));
      return;
    end
    d2h_available[channel]--;
  endfunction

  local function void spend_h2d(int channel, string what);
    messages[1][channel]++;
    if (phase != LINK_UP) begin
      violation($sformatf("home sent a %s before LinkResetAck", what));
      return;
    end
    if (h2d_available[channel] == 0) begin
      violation($sformatf("home sent a %s on h2d channel %0d without a credit", what, channel));
      return;
    end
    h2d_available[channel]--;
  endfunction

  local function bit tag_valid(link_tag_t tag, bit victim);
    if (tag.victim != victim || tag.bank >= banks) begin
      return 1'b0;
    end
    if (victim) begin
      return tag.index < victims_per_bank && tag.gen == 0;
    end
    return tag.index < mshrs_per_bank;
  endfunction

  local function void device_request(d2h_req_t request);
    bit victim;
    if (request.op == DREQ_LINK_RESET) begin
      messages[0][D2H_REQ]++;
      if (request.tag != 0 || request.line != 0) begin
        violation("LinkReset with a nonzero tag or line");
      end
      clear();
      phase = LINK_RESETTING;
      return;
    end
    spend_d2h(D2H_REQ, d2h_req_name(request.op));
    if (!(request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE, DREQ_DIRTY_EVICT,
                             DREQ_WB_CLEAN, DREQ_BIAS_ACQ})) begin
      violation($sformatf("reserved request opcode %0d", request.op));
      return;
    end
    if (request.op == DREQ_BIAS_ACQ) begin
      if (request.tag != '1) begin
        violation($sformatf("BiasAcquire carries tag %s, not all ones", tag_name(request.tag)));
      end
      bias_acquires++;
      return;
    end
    victim = request.op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN};
    if (!tag_valid(request.tag, victim)) begin
      violation($sformatf(
                "%s carries invalid tag %s (banks %0d, %0d entries a bank)",
                d2h_req_name(
                    request.op
                ),
                tag_name(
                    request.tag
                ),
                banks,
                victim ? victims_per_bank : mshrs_per_bank
                ));
    end
    if (requests.exists(request.tag)) begin
      violation($sformatf(
                "%s reuses tag %s, outstanding since cycle %0d",
                d2h_req_name(
                    request.op
                ),
                tag_name(
                    request.tag
                ),
                requests[request.tag].sent
                ));
    end
    if (request_lines.exists(request.line)) begin
      violation($sformatf(
                "%s tag %s for line 0x%0h while another request for it is outstanding",
                d2h_req_name(
                    request.op
                ),
                tag_name(
                    request.tag
                ),
                request.line
                ));
    end
    requests[request.tag] = '{line: request.line, op: request.op, sent: cycle, beats: 0};
    request_lines[request.line] = request.line;
    if (!victim) begin
      grant_origin[request.tag] = cycle;
    end
  endfunction

  local function void close_request(link_tag_t tag);
    if (requests.exists(tag)) begin
      request_lines.delete(requests[tag].line);
      requests.delete(tag);
    end
  endfunction

  local function void device_data(d2h_data_t beat);
    link_tag_t   tag;
    int unsigned id;
    case (beat.kind)
      DDATA_WRITEBACK: begin
        tag = link_tag_t'(beat.tag);
        if (!tag_valid(tag, 1'b1)) begin
          violation($sformatf("writeback data beat with invalid tag %s", tag_name(tag)));
        end
        if (writeback_beats.exists(tag) && writeback_beats[tag][beat.beat]) begin
          violation($sformatf(
                    "device repeats writeback beat %0d for tag %s", beat.beat, tag_name(tag)));
        end
        if (beat.beat && !(writeback_beats.exists(tag) && writeback_beats[tag][0])) begin
          violation($sformatf("writeback beat 1 for tag %s before beat 0", tag_name(tag)));
        end
        writeback_beats[tag][beat.beat] = 1'b1;
      end
      DDATA_SNOOP: begin
        id = beat.tag[SNP_ID_W-1:0];
        if (beat.tag[LINK_TAG_W-1:SNP_ID_W] != 0) begin
          violation($sformatf("snoop data beat tag 0x%0h has bits set above the snoop id", beat.tag
                    ));
        end
        if (!snoop_lines.exists(id)) begin
          violation($sformatf("snoop data beat for id %0d with no snoop outstanding", id));
          return;
        end
        if (snoop_answered[id] && !snoop_forward[id]) begin
          violation($sformatf("snoop data beat for id %0d, answered without data", id));
        end
        if (snoop_beats[id][beat.beat]) begin
          violation($sformatf("device repeats snoop beat %0d for id %0d", beat.beat, id));
        end
        if (beat.beat && !snoop_beats[id][0]) begin
          violation($sformatf("snoop beat 1 for id %0d before beat 0", id));
        end
        snoop_beats[id][beat.beat] = 1'b1;
        snoop_done(id);
      end
      default: begin
        if (device_memory && beat.kind == DDATA_HOST_RD) begin
          return;
        end
        violation($sformatf("data beat of kind %0d, but the home sent no host request", beat.kind));
      end
    endcase
  endfunction

  local function void snoop_response(d2h_snprsp_t response);
    if (!snoop_lines.exists(response.id)) begin
      violation(
          $sformatf(
          "%s for id %0d with no snoop outstanding", snoop_response_name(response.op), response.id
          ));
      return;
    end
    if (snoop_answered[response.id]) begin
      violation($sformatf("second answer for snoop id %0d", response.id));
      return;
    end
    snoop_answered[response.id] = 1'b1;
    snoop_forward[response.id]  = response.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M};
    if (!snoop_forward[response.id] && snoop_beats[response.id] != 0) begin
      violation($sformatf(
                "snoop id %0d answered %s after sending data",
                response.id,
                snoop_response_name(
                    response.op
                )
                ));
    end
    snoop_done(response.id);
  endfunction

  local function void snoop_done(int unsigned id);
    if (!snoop_answered[id] || (snoop_forward[id] && snoop_beats[id] != 2'b11)) begin
      return;
    end
    snoop_lines.delete(id);
    snoop_answered.delete(id);
    snoop_forward.delete(id);
    snoop_beats.delete(id);
  endfunction

  local function void home_response(h2d_rsp_t response);
    if (response.op == HRSP_LINK_RESET_ACK) begin
      if (phase != LINK_RESETTING) begin
        violation("LinkResetAck without a LinkReset");
      end
      if (response.tag != 0) begin
        violation("LinkResetAck with a nonzero tag");
      end
      phase = LINK_UP;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        h2d_available[channel] = H2D_INITIAL_CREDITS[channel];
        d2h_available[channel] = 0;
      end
      return;
    end
    spend_h2d(H2D_RSP, h2d_rsp_name(response.op));
    if (device_memory && response.op == HRSP_BIAS_GRANT) begin
      if (bias_acquires == 0) begin
        violation("BiasGrant without a BiasAcquire");
      end else begin
        bias_acquires--;
      end
      return;
    end
    if (stray_live_expected.exists(response.tag)) begin
      // the faulty home mode answers a live request wrongly; the home's own answer follows
      if (response.op == HRSP_RETRY && !(grant_beats.exists(
              response.tag
          ) && grant_beats[response.tag] != 2'b00)) begin
        stray_retries_before_beats++;
      end
      stray_live_expected[response.tag]--;
      if (stray_live_expected[response.tag] == 0) begin
        stray_live_expected.delete(response.tag);
      end
      return;
    end
    if (!requests.exists(response.tag) && stray_responses_expected != 0) begin
      // a test sends it on purpose to see the device log a protocol error
      stray_responses_expected--;
      return;
    end
    if (!requests.exists(response.tag)) begin
      violation($sformatf(
                "%s names tag %s with no request outstanding",
                h2d_rsp_name(
                    response.op
                ),
                tag_name(
                    response.tag
                )
                ));
      return;
    end
    case (response.op)
      HRSP_WB_ACK: begin
        if (!(requests[response.tag].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN})) begin
          violation($sformatf(
                    "WbAck answers %s tag %s",
                    d2h_req_name(
                        requests[response.tag].op
                    ),
                    tag_name(
                        response.tag
                    )
                    ));
        end else if (!writeback_beats.exists(
                response.tag
            ) || writeback_beats[response.tag] != 2'b11) begin
          violation($sformatf(
                    "WbAck for tag %s before both writeback beats arrived", tag_name(response.tag)
                    ));
        end
        writeback_beats.delete(response.tag);
      end
      HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M, HRSP_RETRY: begin
        if (!(requests[response.tag].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE})) begin
          violation($sformatf(
                    "%s answers %s tag %s",
                    h2d_rsp_name(
                        response.op
                    ),
                    d2h_req_name(
                        requests[response.tag].op
                    ),
                    tag_name(
                        response.tag
                    )
                    ));
        end
        if (response.with_data && response.op != HRSP_RETRY) begin
          if (!grant_beats.exists(response.tag)) begin
            grant_beats[response.tag] = 2'b00;
          end
          grant_expected[response.tag] = 1'b1;
          grant_done(response.tag);
        end else begin
          if (grant_beats.exists(response.tag)) begin
            violation($sformatf(
                      "grant data for tag %s, but %s carries none",
                      tag_name(
                          response.tag
                      ),
                      h2d_rsp_name(
                          response.op
                      )
                      ));
          end
          grant_origin.delete(response.tag);
        end
      end
      default: begin
        violation($sformatf("home response %s is not expected", h2d_rsp_name(response.op)));
      end
    endcase
    close_request(response.tag);
  endfunction

  local function void home_snoop(h2d_snp_t snoop);
    if (snoop.op > SNP_SHARED) begin
      violation($sformatf("reserved snoop opcode %0d", snoop.op));
    end
    if (snoop_lines.exists(snoop.id)) begin
      violation($sformatf("snoop id %0d reused while outstanding", snoop.id));
    end
    foreach (snoop_lines[id]) begin
      if (snoop_lines[id] == snoop.line) begin
        violation($sformatf("second snoop to line 0x%0h while id %0d is outstanding", snoop.line, id
                  ));
      end
    end
    snoop_lines[snoop.id] = snoop.line;
    snoop_answered[snoop.id] = 1'b0;
    snoop_forward[snoop.id] = 1'b0;
    snoop_beats[snoop.id] = 2'b00;
  endfunction

  local function void home_data(h2d_data_t beat);
    link_tag_t tag;
    tag = link_tag_t'(beat.tag);
    if (beat.kind != HDATA_GRANT) begin
      if (!device_memory) begin
        violation("host write data beat, but this home sends no host writes");
      end
      return;
    end
    if (!requests.exists(tag) && stray_beats_expected != 0) begin
      // a test sends it on purpose to see the device log a protocol error
      stray_beats_expected--;
      return;
    end
    if (!grant_beats.exists(tag)) begin
      grant_beats[tag] = 2'b00;
    end
    if (grant_beats[tag][beat.beat]) begin
      violation($sformatf("home repeats grant beat %0d for tag %s", beat.beat, tag_name(tag)));
    end
    grant_beats[tag][beat.beat] = 1'b1;
    if (grant_beats[tag] == 2'b11 && grant_origin.exists(tag)) begin
      grant_latency(cycle - grant_origin[tag]);
      grant_origin.delete(tag);
    end
    grant_done(tag);
  endfunction

  local function void grant_done(link_tag_t tag);
    if (grant_expected.exists(tag) && grant_beats[tag] == 2'b11) begin
      grant_expected.delete(tag);
      grant_beats.delete(tag);
    end
  endfunction

  local function void grant_latency(longint unsigned latency);
    grant_latency_count++;
    grant_latency_total += latency;
    if (latency < grant_latency_min) begin
      grant_latency_min = latency;
    end
    if (latency > grant_latency_max) begin
      grant_latency_max = latency;
    end
  endfunction

  function void final_report();
    void'(sea_tb_report::check(
        requests.size() == 0,
        name,
        $sformatf(
            "%0d device requests unanswered at the end", requests.size())
    ));
    void'(sea_tb_report::check(
        writeback_beats.size() == 0 && snoop_lines.size() == 0,
        name,
        $sformatf(
            "%0d writeback and %0d snoop transfers incomplete at the end",
            writeback_beats.size(),
            snoop_lines.size())
    ));
    void'(sea_tb_report::check(
        grant_beats.size() == 0,
        name,
        $sformatf(
            "%0d grant data transfers incomplete at the end", grant_beats.size())
    ));
    sea_tb_report::info(name, $sformatf(
                        {
                          "d2h messages req %0d snprsp %0d data %0d rsp %0d; h2d rsp %0d snp %0d data %0d ",
                          "req %0d; host latency (request to last grant beat) min %0d max %0d ",
                          "over %0d grants"
                        },
                        messages[0][0],
                        messages[0][1],
                        messages[0][2],
                        messages[0][3],
                        messages[1][0],
                        messages[1][1],
                        messages[1][2],
                        messages[1][3],
                        grant_latency_count == 0 ? 0 : grant_latency_min,
                        grant_latency_max,
                        grant_latency_count
                        ));
  endfunction

endclass
