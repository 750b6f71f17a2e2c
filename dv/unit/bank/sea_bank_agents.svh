typedef struct {
  bank_req_t   req;
  int unsigned gap;
  int unsigned serial;
  bit          expect_error;
  int          port;
} request_item_t;

class sea_bank_req_driver;
  virtual sea_req_if vif;
  sea_bank_model model;
  request_item_t queue[$];
  request_item_t current;
  bit presenting;
  int unsigned idle;
  int unsigned next_serial;
  int unsigned accepted;
  int unsigned ports;
  int unsigned idle_percent;
  longint accept_cycle_last;

  function new(virtual sea_req_if vif, sea_bank_model model);
    this.vif = vif;
    this.model = model;
    ports = 4;
    idle_percent = 0;
  endfunction

  function int unsigned submit(bank_req_t req, int unsigned gap, bit expect_error, int port);
    request_item_t item;
    next_serial++;
    item.req = req;
    item.gap = gap;
    item.serial = next_serial;
    item.expect_error = expect_error;
    item.port = port;
    queue.push_back(item);
    return next_serial;
  endfunction

  function bit pick_key(int port, output logic [PORT_IDX_W-1:0] chosen_port,
                        output logic [TXN_W-1:0] chosen_txn);
    int unsigned first_port;
    int unsigned start;
    first_port = (port >= 0) ? port : $urandom_range(ports - 1);
    for (int p = 0; p < int'(ports); p++) begin
      int unsigned candidate_port;
      candidate_port = (first_port + p) % ports;
      if (port >= 0 && candidate_port != port) begin
        continue;
      end
      start = $urandom_range((1 << TXN_W) - 1);
      for (int t = 0; t < (1 << TXN_W); t++) begin
        int unsigned txn;
        txn = (start + t) % (1 << TXN_W);
        if (!model.expects.exists(model.key_of(candidate_port, txn))) begin
          chosen_port = candidate_port;
          chosen_txn  = txn;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function void drive();
    logic [PORT_IDX_W-1:0] port;
    logic [TXN_W-1:0] txn;
    if (!presenting && queue.size() > 0 && idle >= queue[0].gap && $urandom_range(
            99
        ) >= idle_percent) begin
      if (pick_key(queue[0].port, port, txn)) begin
        current = queue.pop_front();
        current.req.port = port;
        current.req.txn = txn;
        presenting = 1'b1;
      end
    end
    if (!presenting && idle < 1000) begin
      idle++;
    end
    vif.valid = presenting;
    vif.req   = presenting ? current.req : '0;
  endfunction

  function void sample (longint cycle);
    if (vif.valid && vif.ready) begin
      model.accept(current.req, current.serial, current.expect_error, cycle);
      presenting = 1'b0;
      idle = 0;
      accepted++;
      accept_cycle_last = cycle;
    end
  endfunction

  function bit idle_now();
    return !presenting && queue.size() == 0;
  endfunction
endclass

class sea_bank_rsp_monitor;
  virtual sea_rsp_if vif;
  sea_bank_model model;
  int unsigned ready_percent;
  bit last_stalled;
  bank_rsp_t last_rsp;
  longint last_cycle;
  // a response whose first beat has arrived and whose last has not
  bit assembling;
  line_rsp_t partial;

  function new(virtual sea_rsp_if vif, sea_bank_model model);
    this.vif = vif;
    this.model = model;
    ready_percent = 100;
  endfunction

  function void drive();
    vif.ready = $urandom_range(99) < ready_percent;
  endfunction

  function void sample (longint cycle);
    if (last_stalled && !(vif.valid && vif.rsp == last_rsp)) begin
      sea_bank_log::error("response withdrawn or changed while stalled");
    end
    if (assembling && !vif.valid) begin
      sea_bank_log::error("second beat of a read does not follow its first");
      assembling = 1'b0;
    end
    if (vif.valid && vif.ready) begin
      take_beat(vif.rsp, cycle);
      last_cycle = cycle;
    end
    last_stalled = vif.valid && !vif.ready;
    last_rsp = vif.rsp;
  endfunction

  function void take_beat(bank_rsp_t rsp, longint cycle);
    if (assembling) begin
      if (rsp.port != partial.port || rsp.txn != partial.txn || rsp.kind != partial.kind
          || rsp.resp != partial.resp || !rsp.beat || !rsp.last) begin
        sea_bank_log::error($sformatf(
                            "port %0d txn %0d: beat %0d last %0d of port %0d txn %0d came between the beats of a read",
                            partial.port,
                            partial.txn,
                            rsp.beat,
                            rsp.last,
                            rsp.port,
                            rsp.txn
                            ));
        assembling = 1'b0;
        return;
      end
    end else begin
      partial = '{
          port: rsp.port,
          txn: rsp.txn,
          kind: rsp.kind,
          resp: rsp.resp,
          beats: 2'b00,
          data: '0
      };
    end
    partial.beats[rsp.beat] = 1'b1;
    partial.data[rsp.beat*BEAT_W+:BEAT_W] = rsp.data;
    if (!rsp.last) begin
      if (rsp.beat || rsp.kind != RSP_KIND_READ) begin
        sea_bank_log::error(
            $sformatf(
            "port %0d txn %0d: beat %0d kind %0d is not last", rsp.port, rsp.txn, rsp.beat, rsp.kind
            ));
      end
      assembling = 1'b1;
      return;
    end
    assembling = 1'b0;
    model.respond(partial, cycle);
  endfunction
endclass

typedef struct {
  line_op_t    op;
  int unsigned serial;
  longint      accept_cycle;
} op_item_t;

typedef struct {
  op_src_e source;
  logic    error;
  longint  cycle;
} op_done_event_t;

// line operations into the bank and their done pulses; a done carries only its source, so the
// driver keeps counts and the tests match pulses to operations they issued one at a time
class sea_bank_op_driver;
  virtual sea_bank_op_if vif;
  op_item_t queue[$];
  op_item_t current;
  op_item_t accepted_items[$];
  op_done_event_t done_events[$];
  bit presenting;
  int unsigned next_serial;
  int unsigned accepted[3];
  int unsigned done_count[3];
  int unsigned idle_percent;
  longint last_activity;

  function new(virtual sea_bank_op_if vif);
    this.vif = vif;
    idle_percent = 0;
  endfunction

  function int unsigned submit(line_op_t op);
    op_item_t item;
    next_serial++;
    item.op = op;
    item.serial = next_serial;
    queue.push_back(item);
    return next_serial;
  endfunction

  function void reset();
    vif.valid = 1'b0;
    vif.op = '0;
  endfunction

  function void drive();
    if (!presenting && queue.size() > 0 && $urandom_range(99) >= idle_percent) begin
      current = queue.pop_front();
      presenting = 1'b1;
    end
    vif.valid = presenting;
    vif.op = presenting ? current.op : '0;
  endfunction

  function void sample (longint cycle);
    if (vif.valid && vif.ready) begin
      current.accept_cycle = cycle;
      accepted_items.push_back(current);
      accepted[int'(current.op.source)]++;
      presenting = 1'b0;
      last_activity = cycle;
    end
    if (vif.done) begin
      op_done_event_t entry;
      int unsigned source;
      source = int'(vif.done_source);
      entry.source = vif.done_source;
      entry.error = vif.done_error;
      entry.cycle = cycle;
      done_events.push_back(entry);
      last_activity = cycle;
      if (source > 2) begin
        sea_bank_log::error($sformatf("line operation done with source %0d", source));
      end else begin
        done_count[source]++;
        if (done_count[source] > accepted[source]) begin
          sea_bank_log::error(
              $sformatf(
              "line operation done for source %0d beyond the %0d accepted", source, accepted[source]
              ));
        end
      end
    end
  endfunction

  function int unsigned open_ops();
    int unsigned total;
    total = 0;
    for (int s = 0; s < 3; s++) total += accepted[s] - done_count[s];
    return total;
  endfunction

  function bit idle();
    return !presenting && queue.size() == 0 && open_ops() == 0;
  endfunction
endclass
