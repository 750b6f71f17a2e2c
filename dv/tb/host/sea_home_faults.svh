// Faulty home mode. Each call sends one link message that matches no request the device
// waits for, and tells the protocol monitor to let it pass. The device must log each as one
// ERR_PROTOCOL event and change nothing.
class sea_home_faults;
  sea_home_model home;
  sea_link_protocol_monitor protocol;

  // grants with data still to be disturbed, each by one stray response
  int unsigned retry_after_beats;
  int unsigned grant_s_for_own;

  // stray messages sent, by kind
  int unsigned unsent_strays;
  int unsigned retries_after_beats;
  int unsigned grant_s_strays;
  int unsigned snoop_strays;
  int unsigned host_data_strays;

  // a stray retry waits this long behind the grant's data beats, the grant as long again
  int unsigned retry_gap = 12;

  // stray responses queued, in the order the response channel sends them
  h2d_rsp_t queued[$];

  function new(sea_home_model home, sea_link_protocol_monitor protocol);
    this.home = home;
    this.protocol = protocol;
  endfunction

  function int unsigned sent();
    return unsent_strays + retries_after_beats + grant_s_strays + snoop_strays + host_data_strays;
  endfunction

  // The home cannot see an MSHR that is allocated and has not sent its request. It guesses one:
  // an MSHR whose last request is answered, with the generation of its next allocation.
  function bit guess_unsent(int unsigned skip, output link_tag_t tag);
    int unsigned found;
    found = 0;
    foreach (home.last_tag[slot]) begin
      if (home.open_tags.exists(home.last_tag[slot])) begin
        continue;
      end
      if (found == skip) begin
        tag = home.last_tag[slot];
        tag.gen = tag.gen + 1'b1;
        return 1'b1;
      end
      found++;
    end
    return 1'b0;
  endfunction

  function void stray_unsent(link_tag_t tag, h2d_rsp_op_e op);
    h2d_rsp_t message;
    message.op = op;
    message.with_data = 1'b0;
    message.tag = tag;
    protocol.stray_responses_expected++;
    queued.push_back(message);
    home.push_stray_rsp(message, home.cycle);
    unsent_strays++;
  endfunction

  // called as the home queues a grant with data; returns the cycle its response may leave
  function longint unsigned before_grant(d2h_req_t request, longint unsigned data_ready,
                                         longint unsigned rsp_ready);
    h2d_rsp_t message;
    message.with_data = 1'b0;
    message.tag = request.tag;
    if (grant_s_for_own != 0 && request.op == DREQ_RD_OWN) begin
      grant_s_for_own--;
      grant_s_strays++;
      message.op = HRSP_GRANT_S;
      message.with_data = 1'b1;
      live_stray(request.tag);
      queued.push_back(message);
      home.push_stray_rsp(message, data_ready);
      return rsp_ready + retry_gap;
    end
    if (retry_after_beats != 0) begin
      retry_after_beats--;
      retries_after_beats++;
      message.op = HRSP_RETRY;
      live_stray(request.tag);
      queued.push_back(message);
      home.push_stray_rsp(message, data_ready + retry_gap);
      return data_ready + 2 * retry_gap;
    end
    return rsp_ready;
  endfunction

  local function void live_stray(link_tag_t tag);
    if (protocol.stray_live_expected.exists(tag)) begin
      protocol.stray_live_expected[tag]++;
    end else begin
      protocol.stray_live_expected[tag] = 1;
    end
  endfunction

  // the coherence and snoop latency checkers follow the home's own answers only
  function link_cycle_t hide_strays(link_cycle_t sample);
    if (sample.h2d_rsp_valid && queued.size() != 0 && sample.h2d_rsp.tag == queued[0].tag &&
        sample.h2d_rsp.op == queued[0].op) begin
      void'(queued.pop_front());
      sample.h2d_rsp_valid = 1'b0;
    end
    if (sample.reset) begin
      queued.delete();
    end
    return sample;
  endfunction

  function bit stray_snoop(line_t line, h2d_snp_op_e op);
    if (!home.push_stray_snoop(line, op)) begin
      return 1'b0;
    end
    snoop_strays++;
    return 1'b1;
  endfunction

  // host write data for a host tag with no HostWr outstanding
  function void stray_host_data(int unsigned tag, bit beat, line_data_t data);
    home_data_item_t item;
    item.ready = home.cycle;
    item.target = 0;
    item.message.kind = HDATA_HOST_WR;
    item.message.tag = LINK_TAG_W'(tag);
    item.message.beat = beat;
    item.message.poison = 1'b0;
    item.message.mask = '1;
    item.message.data = data[beat*BEAT_W+:BEAT_W];
    home.data_queue.push_back(item);
    host_data_strays++;
  endfunction

  function string statistics();
    return $sformatf(
        "strays: %0d to unsent mshrs, %0d retries after beats, %0d GrantS for RdOwn, %0d snoops, %0d host data beats",
        unsent_strays,
        retries_after_beats,
        grant_s_strays,
        snoop_strays,
        host_data_strays
    );
  endfunction
endclass
