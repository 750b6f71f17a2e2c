typedef struct {
  longint cycle;
  d2h_req_op_e op;
  link_tag_t tag;
  logic [LINE_ADDR_W-1:0] line;
  longint answered;
  h2d_rsp_op_e answer;
} watch_request_t;

typedef struct {
  longint arrival;
  h2d_snp_op_e op;
  int unsigned id;
  bit grant_pending;
  link_tag_t grant_tag;
  logic [LINE_ADDR_W-1:0] line;
  longint answered;
  d2h_snprsp_op_e answer;
} watch_snoop_t;

// link timeline for directed tests: requests with their answers, snoops with theirs
class sea_link_watch;
  virtual sea_link_tb_if vif;
  watch_request_t requests[$];
  watch_snoop_t snoops[$];
  int open_request[link_tag_t];
  int open_snoop[int unsigned];
  longint link_reset_ack_cycle = -1;
  longint unsigned poisoned_writeback_beats;
  longint unsigned snoop_data_beats;

  bit trace;

  function new(virtual sea_link_tb_if vif);
    this.vif = vif;
    trace = $test$plusargs("LINK_TRACE");
  endfunction

  function void clear();
    requests.delete();
    snoops.delete();
    open_request.delete();
    open_snoop.delete();
  endfunction

  task run();
    longint cycle;
    forever begin
      @(negedge vif.clk);
      cycle = longint'(sea_tb_report::cycle) + 1;
      if (vif.rst_n !== 1'b1) begin
        open_request.delete();
        open_snoop.delete();
        continue;
      end
      if (vif.d2h_req_valid === 1'b1) begin
        watch_request_t request;
        request.cycle = cycle;
        request.op = d2h_req_op_e'(vif.d2h_req_opcode);
        request.tag = vif.d2h_req_tag;
        request.line = vif.d2h_req_line;
        request.answered = -1;
        requests.push_back(request);
        if (trace) begin
          $display("link %0d: d2h req %s tag %s line 0x%0h", cycle, request.op.name(), tag_name(
                   request.tag), request.line);
        end
        if (request.op != DREQ_LINK_RESET) begin
          open_request[request.tag] = requests.size() - 1;
        end
      end
      if (vif.h2d_rsp_valid === 1'b1) begin
        link_tag_t tag;
        tag = vif.h2d_rsp_tag;
        if (trace) begin
          $display("link %0d: h2d rsp %s data %0d tag %s", cycle, h2d_rsp_name(vif.h2d_rsp_opcode),
                   vif.h2d_rsp_with_data, tag_name(tag));
        end
        if (vif.h2d_rsp_opcode == HRSP_LINK_RESET_ACK) begin
          link_reset_ack_cycle = cycle;
        end else if (open_request.exists(tag)) begin
          requests[open_request[tag]].answered = cycle;
          requests[open_request[tag]].answer   = h2d_rsp_op_e'(vif.h2d_rsp_opcode);
          open_request.delete(tag);
        end
      end
      if (vif.h2d_snp_valid === 1'b1) begin
        watch_snoop_t snoop;
        snoop.arrival = cycle;
        snoop.op = h2d_snp_op_e'(vif.h2d_snp_opcode);
        snoop.id = vif.h2d_snp_id;
        snoop.grant_pending = vif.h2d_snp_grant_pending;
        snoop.grant_tag = vif.h2d_snp_grant_tag;
        snoop.line = vif.h2d_snp_line;
        snoop.answered = -1;
        snoops.push_back(snoop);
        if (trace) begin
          $display("link %0d: h2d snp %s id %0d gp %0d tag %s line 0x%0h", cycle, snoop.op.name(),
                   snoop.id, snoop.grant_pending, tag_name(snoop.grant_tag), snoop.line);
        end
        open_snoop[snoop.id] = snoops.size() - 1;
      end
      if (trace && vif.h2d_req_valid === 1'b1) begin
        h2d_req_op_e host_op;
        host_op = h2d_req_op_e'(vif.h2d_req_opcode);
        $display("link %0d: h2d req %s tag 0x%0h line 0x%0h", cycle, host_op.name(),
                 vif.h2d_req_tag, vif.h2d_req_line);
      end
      if (trace && vif.d2h_rsp_valid === 1'b1) begin
        d2h_rsp_op_e device_op;
        device_op = d2h_rsp_op_e'(vif.d2h_rsp_opcode);
        $display("link %0d: d2h rsp %s tag 0x%0h", cycle, device_op.name(), vif.d2h_rsp_tag);
      end
      if (trace && vif.d2h_snprsp_valid === 1'b1) begin
        $display("link %0d: d2h snprsp %s id %0d", cycle, snoop_response_name(vif.d2h_snprsp_opcode
                 ), vif.d2h_snprsp_id);
      end
      if (trace && vif.d2h_data_valid === 1'b1) begin
        $display("link %0d: d2h data kind %0d tag 0x%0h beat %0d poison %0d", cycle,
                 vif.d2h_data_kind, vif.d2h_data_tag, vif.d2h_data_beat, vif.d2h_data_poison);
      end
      if (trace && vif.h2d_data_valid === 1'b1) begin
        $display("link %0d: h2d data kind %0d tag 0x%0h beat %0d poison %0d", cycle,
                 vif.h2d_data_kind, vif.h2d_data_tag, vif.h2d_data_beat, vif.h2d_data_poison);
      end
      if (trace && (vif.d2h_req_credit === 1'b1 || vif.h2d_rsp_credit === 1'b1 ||
                    vif.h2d_data_credit === 1'b1 || vif.h2d_snp_credit === 1'b1 ||
                    vif.d2h_data_credit === 1'b1 || vif.d2h_snprsp_credit === 1'b1)) begin
        $display("link %0d: credit d2h req %0d snprsp %0d data %0d, h2d rsp %0d snp %0d data %0d",
                 cycle, vif.d2h_req_credit, vif.d2h_snprsp_credit, vif.d2h_data_credit,
                 vif.h2d_rsp_credit, vif.h2d_snp_credit, vif.h2d_data_credit);
      end
      if (vif.d2h_snprsp_valid === 1'b1 && open_snoop.exists(vif.d2h_snprsp_id)) begin
        snoops[open_snoop[vif.d2h_snprsp_id]].answered = cycle;
        snoops[open_snoop[vif.d2h_snprsp_id]].answer   = d2h_snprsp_op_e'(vif.d2h_snprsp_opcode);
        open_snoop.delete(vif.d2h_snprsp_id);
      end
      if (vif.d2h_data_valid === 1'b1) begin
        if (vif.d2h_data_poison === 1'b1 && vif.d2h_data_kind == DDATA_WRITEBACK) begin
          poisoned_writeback_beats++;
        end
        if (vif.d2h_data_kind == DDATA_SNOOP) begin
          snoop_data_beats++;
        end
      end
    end
  endtask

  function int unsigned count_requests(logic [LINE_ADDR_W-1:0] line, longint since = 0);
    int unsigned count;
    foreach (requests[i]) begin
      if (requests[i].line == line && requests[i].cycle >= since &&
          requests[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE}) begin
        count++;
      end
    end
    return count;
  endfunction

  // a snoop answered while a writeback of its line was on the link
  function bit snoop_met_writeback(watch_snoop_t snoop);
    foreach (requests[i]) begin
      if (requests[i].line == snoop.line &&
          requests[i].op inside {DREQ_DIRTY_EVICT, DREQ_WB_CLEAN} &&
          requests[i].cycle <= snoop.answered &&
          (requests[i].answered < 0 || requests[i].answered >= snoop.arrival)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the request of the line that was on the link when the snoop arrived
  function int open_request_at(logic [LINE_ADDR_W-1:0] line, longint cycle);
    foreach (requests[i]) begin
      if (requests[i].line == line && requests[i].cycle <= cycle &&
          requests[i].op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE} &&
          (requests[i].answered < 0 || requests[i].answered >= cycle)) begin
        return i;
      end
    end
    return -1;
  endfunction
endclass
