typedef struct {
  line_t       line;
  bit          answered;
  int unsigned level;
  bit          with_data;
  bit [1:0]    beats;
} coherence_grant_t;

// the device side is an upper bound from link messages, because clean evictions are silent
class sea_coherence_checker;

  string            name                                   = "coherence";
  sea_home_model    home;
  sea_peer_agent    peer;

  int unsigned      possible                 [    line_t];
  coherence_grant_t grants                   [link_tag_t];
  line_t            snoop_line[int unsigned];
  line_t            touched                  [         $];
  bit               failing                  [    line_t];
  int unsigned      violations;
  longint unsigned  line_checks;

  function new(sea_home_model home, sea_peer_agent peer);
    this.home = home;
    this.peer = peer;
  endfunction

  function int unsigned device_level(line_t line);
    return possible.exists(line) ? possible[line] : 0;
  endfunction

  // device messages of a cycle were decided before that cycle's host messages arrived
  function void observe(link_cycle_t sample);
    link_tag_t tag;
    line_t line;
    if (sample.reset || (sample.d2h_req_valid && sample.d2h_req.op == DREQ_LINK_RESET)) begin
      foreach (possible[address]) begin
        touched.push_back(address);
      end
      possible.delete();
      grants.delete();
      snoop_line.delete();
      return;
    end

    // a miss shows that the device holds no copy, an Upgrade that it holds at most S
    if (sample.d2h_req_valid) begin
      line = sample.d2h_req.line;
      case (sample.d2h_req.op)
        DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE: begin
          grants[sample.d2h_req.tag] = '{line: line, default: 0};
          lower(line, sample.d2h_req.op == DREQ_UPGRADE ? 1 : 0);
        end
        DREQ_DIRTY_EVICT: lower(line, 0);
        default: begin
        end
      endcase
    end
    if (sample.d2h_snprsp_valid && snoop_line.exists(sample.d2h_snprsp.id)) begin
      lower(snoop_line[sample.d2h_snprsp.id],
            sample.d2h_snprsp.op inside {SRSP_I, SRSP_I_FWD_M} ? 0 : 1);
      snoop_line.delete(sample.d2h_snprsp.id);
    end

    // a grant takes effect when its response and its data beats have arrived
    if (sample.h2d_rsp_valid && grants.exists(sample.h2d_rsp.tag)) begin
      tag = sample.h2d_rsp.tag;
      if (sample.h2d_rsp.op == HRSP_RETRY) begin
        grants.delete(tag);
      end else if (sample.h2d_rsp.op inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M}) begin
        grants[tag].answered = 1'b1;
        grants[tag].level = sample.h2d_rsp.op == HRSP_GRANT_S ? 1 : 2;
        grants[tag].with_data = sample.h2d_rsp.with_data;
        grant_progress(tag);
      end
    end
    if (sample.h2d_data_valid && sample.h2d_data.kind == HDATA_GRANT && grants.exists(
            link_tag_t'(sample.h2d_data.tag)
        )) begin
      tag = link_tag_t'(sample.h2d_data.tag);
      grants[tag].beats[sample.h2d_data.beat] = 1'b1;
      grant_progress(tag);
    end
    if (sample.h2d_snp_valid) begin
      snoop_line[sample.h2d_snp.id] = sample.h2d_snp.line;
    end
  endfunction

  local function void lower(line_t line, int unsigned level);
    if (device_level(line) > level) begin
      possible[line] = level;
    end
    touched.push_back(line);
  endfunction

  local function void grant_progress(link_tag_t tag);
    if (!grants[tag].answered || (grants[tag].with_data && grants[tag].beats != 2'b11)) begin
      return;
    end
    possible[grants[tag].line] = grants[tag].level;
    touched.push_back(grants[tag].line);
    grants.delete(tag);
  endfunction

  // after the home and the peer have acted on this cycle
  function void check();
    foreach (peer.pool[index]) begin
      check_line(peer.pool[index]);
    end
    while (touched.size() != 0) begin
      check_line(touched.pop_front());
    end
  endfunction

  local function void check_line(line_t line);
    int unsigned device;
    int unsigned host;
    int unsigned directory;
    device = device_level(line);
    host = state_level(peer.state_of(line));
    directory = state_level(home.device_state(line));
    line_checks++;
    if (device == 2 && host != 0) begin
      violation(line, $sformatf(
                "line 0x%0h: device may hold a writable copy, peer holds %s",
                line,
                state_name(
                    peer.state_of(line)
                )
                ));
    end else if (host == 2 && device != 0) begin
      violation(line, $sformatf("line 0x%0h: peer holds M, device may hold a read-only copy", line
                ));
    end else if (directory < device) begin
      violation(line, $sformatf(
                "line 0x%0h: the home records device state %s below the state its grants allow",
                line,
                state_name(
                    home.device_state(line)
                )
                ));
    end else if (failing.exists(line)) begin
      failing.delete(line);
    end
  endfunction

  // one report per line until it recovers
  local function void violation(line_t line, string message);
    if (failing.exists(line)) begin
      return;
    end
    failing[line] = 1'b1;
    violations++;
    sea_tb_report::error(name, message);
  endfunction

  function void final_report();
    void'(sea_tb_report::check(line_checks != 0, name, "no line was checked"));
    sea_tb_report::info(name, $sformatf("%0d line checks, %0d violations", line_checks, violations
                        ));
  endfunction

endclass
