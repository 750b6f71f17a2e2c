typedef struct {
  line_t           line;
  longint unsigned sent;
  bit              answered;
  longint unsigned answered_at;
  bit              with_data;
  bit [1:0]        beats;
  longint unsigned complete_at;
} latency_request_t;

typedef struct {
  line_t           line;
  longint unsigned arrival;
  bit              held;
  link_tag_t       held_for;
  longint unsigned start;
  bit              answered;
  longint unsigned answered_at;
  bit              with_data;
  bit [1:0]        beats;
  bit              late_reported;
} latency_snoop_t;

// times are the clock edges that capture the messages
class sea_snoop_latency_checker;

  string            name                               = "snoop_latency";
  int unsigned      bound                              = SNOOP_BOUND_CYCLES;
  bit               include_data                       = 1'b1;
  longint unsigned  watchdog                           = 5000;
  int unsigned      bucket_cycles                      = 4;
  int unsigned      buckets                            = 16;

  longint unsigned  cycle;
  latency_request_t requests             [link_tag_t];
  latency_snoop_t   snoops[int unsigned];
  bit               link_up;

  int unsigned      answered;
  int unsigned      held;
  int unsigned      late;
  longint unsigned  latency_max;
  longint unsigned  arrival_latency_max;
  longint unsigned  latency_total;
  int unsigned      histogram            [        ];

  function new();
    histogram = new[buckets];
  endfunction

  function void observe(link_cycle_t sample);
    cycle = sample.cycle;
    if (sample.reset) begin
      requests.delete();
      snoops.delete();
      link_up = 1'b0;
      return;
    end
    if (sample.d2h_req_valid && sample.d2h_req.op == DREQ_LINK_RESET) begin
      requests.delete();
      snoops.delete();
      link_up = 1'b0;
    end
    if (sample.h2d_rsp_valid && sample.h2d_rsp.op == HRSP_LINK_RESET_ACK) begin
      link_up = 1'b1;
      return;
    end
    if (!link_up) begin
      return;
    end

    // device requests and the grants that answer them
    if (sample.d2h_req_valid &&
        sample.d2h_req.op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
      requests[sample.d2h_req.tag] = '{line: sample.d2h_req.line, sent: cycle, default: 0};
    end
    if (sample.h2d_rsp_valid && requests.exists(
            sample.h2d_rsp.tag
        ) && sample.h2d_rsp.op inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M, HRSP_RETRY}) begin
      requests[sample.h2d_rsp.tag].answered = 1'b1;
      requests[sample.h2d_rsp.tag].answered_at = cycle;
      requests[sample.h2d_rsp.tag].with_data = sample.h2d_rsp.with_data &&
          sample.h2d_rsp.op != HRSP_RETRY;
      request_progress(sample.h2d_rsp.tag);
    end
    if (sample.h2d_data_valid && sample.h2d_data.kind == HDATA_GRANT && requests.exists(
            link_tag_t'(sample.h2d_data.tag)
        )) begin
      requests[link_tag_t'(sample.h2d_data.tag)].beats[sample.h2d_data.beat] = 1'b1;
      request_progress(link_tag_t'(sample.h2d_data.tag));
    end

    // snoop arrival: held only if it names a request still waiting for its grant
    if (sample.h2d_snp_valid) begin
      arrive(sample.h2d_snp);
    end

    // answers
    if (sample.d2h_snprsp_valid && snoops.exists(sample.d2h_snprsp.id)) begin
      snoops[sample.d2h_snprsp.id].answered = 1'b1;
      snoops[sample.d2h_snprsp.id].answered_at = cycle;
      snoops[sample.d2h_snprsp.id].with_data = include_data &&
          sample.d2h_snprsp.op inside {SRSP_I_FWD_M, SRSP_S_FWD_M};
      snoop_progress(sample.d2h_snprsp.id);
    end
    if (sample.d2h_data_valid && sample.d2h_data.kind == DDATA_SNOOP && snoops.exists(
            int'(sample.d2h_data.tag[SNP_ID_W-1:0])
        )) begin
      snoops[int'(sample.d2h_data.tag[SNP_ID_W-1:0])].beats[sample.d2h_data.beat] = 1'b1;
      snoop_progress(int'(sample.d2h_data.tag[SNP_ID_W-1:0]));
    end

    watch();
  endfunction

  local function void arrive(h2d_snp_t message);
    latency_snoop_t snoop;
    link_tag_t tag;
    snoop.line = message.line;
    snoop.arrival = cycle;
    snoop.start = cycle;
    tag = message.grant_tag;
    if (message.grant_pending && requests.exists(
            tag
        ) && requests[tag].line == message.line && requests[tag].complete_at == 0) begin
      snoop.held = 1'b1;
      snoop.held_for = tag;
      held++;
    end
    snoops[message.id] = snoop;
  endfunction

  local function void request_progress(link_tag_t tag);
    latency_request_t request;
    request = requests[tag];
    if (!request.answered || (request.with_data && request.beats != 2'b11)) begin
      return;
    end
    foreach (snoops[id]) begin
      if (snoops[id].held && snoops[id].held_for == tag) begin
        snoops[id].held  = 1'b0;
        snoops[id].start = cycle;
      end
    end
    requests.delete(tag);
  endfunction

  local function void snoop_progress(int unsigned id);
    latency_snoop_t snoop;
    longint unsigned latency;
    int unsigned bucket;
    snoop = snoops[id];
    if (!snoop.answered || (snoop.with_data && snoop.beats != 2'b11)) begin
      return;
    end
    snoops.delete(id);
    answered++;
    if (snoop.held) begin
      late++;
      sea_tb_report::error(name, $sformatf(
                           {
                             "snoop id %0d line 0x%0h answered at cycle %0d while held for tag %s, ",
                             "whose grant has not arrived"
                           },
                           id,
                           snoop.line,
                           cycle,
                           tag_name(
                               snoop.held_for
                           )
                           ));
      return;
    end
    latency = cycle - snoop.start;
    latency_total += latency;
    if (latency > latency_max) begin
      latency_max = latency;
    end
    if (cycle - snoop.arrival > arrival_latency_max) begin
      arrival_latency_max = cycle - snoop.arrival;
    end
    bucket = latency / bucket_cycles;
    histogram[bucket<buckets?bucket : buckets-1]++;
    if (sea_tb_report::check(
            latency <= bound,
            name,
            $sformatf(
                "snoop id %0d line 0x%0h took %0d cycles from cycle %0d (arrival %0d), bound %0d",
                id,
                snoop.line,
                latency,
                snoop.start,
                snoop.arrival,
                bound)
        ) == 0) begin
      if (!snoop.late_reported) begin
        late++;
      end
    end
  endfunction

  // report a late snoop as soon as it passes the bound, not only when it is answered
  local function void watch();
    foreach (snoops[id]) begin
      if (snoops[id].late_reported) begin
        continue;
      end
      if (!snoops[id].held && cycle - snoops[id].start > bound) begin
        snoops[id].late_reported = 1'b1;
        late++;
        sea_tb_report::error(name, $sformatf(
                             {
                               "snoop id %0d line 0x%0h unanswered %0d cycles after cycle %0d ",
                               "(arrival %0d)"
                             },
                             id,
                             snoops[id].line,
                             cycle - snoops[id].start,
                             snoops[id].start,
                             snoops[id].arrival
                             ));
      end else if (snoops[id].held && cycle - snoops[id].arrival > watchdog) begin
        snoops[id].late_reported = 1'b1;
        late++;
        sea_tb_report::error(name, $sformatf(
                             "snoop id %0d line 0x%0h held %0d cycles for tag %s",
                             id,
                             snoops[id].line,
                             cycle - snoops[id].arrival,
                             tag_name(
                                 snoops[id].held_for
                             )
                             ));
      end
    end
  endfunction

  function void final_report();
    string text;
    void'(sea_tb_report::check(
        snoops.size() == 0, name, $sformatf("%0d snoops unanswered at the end", snoops.size())
    ));
    text = "";
    for (int bucket = 0; bucket < buckets; bucket++) begin
      if (histogram[bucket] != 0) begin
        text = {
          text,
          $sformatf(
              " %0d-%0d:%0d",
              bucket * bucket_cycles,
              bucket == buckets - 1 ? 999 : (bucket + 1) * bucket_cycles - 1,
              histogram[bucket]
          )
        };
      end
    end
    sea_tb_report::info(name, $sformatf(
                        {
                          "%0d snoops answered (%0d held for a grant), max %0d cycles (bound %0d), ",
                          "max from arrival %0d, %0d late; histogram%s"
                        },
                        answered,
                        held,
                        latency_max,
                        bound,
                        arrival_latency_max,
                        late,
                        text
                        ));
  endfunction

endclass
