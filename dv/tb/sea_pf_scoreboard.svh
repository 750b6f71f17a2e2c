typedef struct {
  logic [LINE_ADDR_W-1:0] line;
  longint                 accept;
  longint                 complete;
} pf_demand_t;

typedef struct {
  logic [LINE_ADDR_W-1:0] line;
  longint                 sent;
  longint                 granted;
  link_tag_t              tag;
} pf_read_t;

// prefetch counts from what the ports and the link show: a RdShared that no outstanding demand
// access to its line explains is a prefetch, the first later demand access to its line a use,
// and a use accepted before the grant arrived a late one. a demand read or Upgrade is a demand
// miss. a first access that sent a read of its own found the prefetched copy gone, and is
// neither used nor late
class sea_pf_scoreboard;
  sea_link_watch watch;
  pf_demand_t    demands       [$];
  pf_read_t      prefetches    [$];
  longint        start_cycle;

  int unsigned   issued;
  int unsigned   used;
  int unsigned   late;
  int unsigned   unused;
  int unsigned   lost;
  int unsigned   demand_misses;

  // classifications that a port-to-bank delay could turn over
  int unsigned   margin;
  int unsigned   near_issue;
  int unsigned   near_grant;

  function new(sea_link_watch watch);
    this.watch = watch;
    margin = 0;
  endfunction

  function void clear(longint cycle);
    demands.delete();
    prefetches.delete();
    start_cycle = cycle;
  endfunction

  // one completed port item, line by line
  function void demand(sea_axi_item item);
    logic [LINE_ADDR_W-1:0] first;
    logic [LINE_ADDR_W-1:0] last;
    if (item.kind == AXI_HINT || item.accept_cycle < start_cycle) return;
    first = item.beat_addr(0) >> LINE_OFF_W;
    last  = item.beat_addr(item.beats() - 1) >> LINE_OFF_W;
    for (logic [LINE_ADDR_W-1:0] line = first; line <= last; line++) begin
      pf_demand_t entry;
      entry.line = line;
      entry.accept = item.accept_cycle;
      entry.complete = item.complete_cycle;
      demands.push_back(entry);
    end
  endfunction

  function bit explains(pf_demand_t entry, logic [LINE_ADDR_W-1:0] line, longint cycle);
    return entry.line == line && entry.accept <= cycle && entry.complete >= cycle;
  endfunction

  function void count();
    int unsigned by_line[logic [LINE_ADDR_W-1:0]][$];
    bit retried[link_tag_t];
    longint latency_min = -1;
    issued = 0;
    used = 0;
    late = 0;
    unused = 0;
    lost = 0;
    demand_misses = 0;
    near_issue = 0;
    near_grant = 0;
    prefetches.delete();
    foreach (demands[i]) by_line[demands[i].line].push_back(i);

    // link reads and upgrades: demand misses and prefetches
    foreach (watch.requests[r]) begin
      watch_request_t request = watch.requests[r];
      bit explained = 1'b0;
      longint closest = -1;
      if (request.cycle < start_cycle) continue;
      if (!(request.op inside {DREQ_RD_SHARED, DREQ_RD_OWN, DREQ_UPGRADE})) continue;
      // a re-issue after Retry belongs to the first send
      if (retried.exists(request.tag) && retried[request.tag]) begin
        retried[request.tag] = (request.answered >= 0 && request.answer == HRSP_RETRY);
        continue;
      end
      retried[request.tag] = (request.answered >= 0 && request.answer == HRSP_RETRY);
      if (by_line.exists(request.line)) begin
        foreach (by_line[request.line][k]) begin
          pf_demand_t entry = demands[by_line[request.line][k]];
          if (explains(entry, request.line, request.cycle)) begin
            explained = 1'b1;
            if (latency_min < 0 || request.cycle - entry.accept < latency_min) begin
              latency_min = request.cycle - entry.accept;
            end
            if (closest < 0 || request.cycle - entry.accept < closest) begin
              closest = request.cycle - entry.accept;
            end
          end
        end
      end
      if (explained) begin
        demand_misses++;
        if (closest >= 0 && closest <= margin) near_issue++;
      end else if (request.op == DREQ_RD_SHARED) begin
        pf_read_t read;
        read.line = request.line;
        read.sent = request.cycle;
        read.granted = request.answered;
        read.tag = request.tag;
        prefetches.push_back(read);
      end else begin
        sea_tb_report::error("pf_scoreboard", $sformatf(
                             "%s for line 0x%0h at %0d with no store or atomic outstanding",
                             request.op == DREQ_RD_OWN ? "RdOwn" : "Upgrade",
                             request.line,
                             request.cycle
                             ));
      end
    end
    issued = prefetches.size();

    // first later demand access of each prefetched line
    foreach (prefetches[p]) begin
      pf_read_t read = prefetches[p];
      longint next_read = -1;
      int first = -1;
      foreach (prefetches[q]) begin
        if (prefetches[q].line == read.line && prefetches[q].sent > read.sent &&
            (next_read < 0 || prefetches[q].sent < next_read)) begin
          next_read = prefetches[q].sent;
        end
      end
      if (by_line.exists(read.line)) begin
        foreach (by_line[read.line][k]) begin
          int index = by_line[read.line][k];
          if (demands[index].accept > read.sent && (next_read < 0 || demands[index].accept < next_read) &&
              (first < 0 || demands[index].accept < demands[first].accept)) begin
            first = index;
          end
        end
      end
      if (first < 0) begin
        unused++;
        continue;
      end
      if (missed_again(demands[first], read.sent)) begin
        lost++;
        continue;
      end
      if (read.granted < 0 || demands[first].accept < read.granted) late++;
      else used++;
      if (read.granted >= 0 && demands[first].accept >= read.granted - margin &&
          demands[first].accept <= read.granted + margin) begin
        near_grant++;
      end
    end
  endfunction

  // the demand access sent a read of its own, so the prefetched copy was gone
  function bit missed_again(pf_demand_t entry, longint after);
    foreach (watch.requests[r]) begin
      if (watch.requests[r].line == entry.line && watch.requests[r].cycle > after &&
          watch.requests[r].op inside {DREQ_RD_SHARED, DREQ_RD_OWN} &&
          explains(
              entry, entry.line, watch.requests[r].cycle
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function string summary();
    return $sformatf(
        "issued %0d used %0d late %0d unused %0d lost %0d demand misses %0d (near issue %0d, near grant %0d, margin %0d)",
        issued,
        used,
        late,
        unused,
        lost,
        demand_misses,
        near_issue,
        near_grant,
        margin
    );
  endfunction
endclass
