class sea_stride_env;
  virtual sea_pf_stride_tb_if vif;
  int unsigned                banks;
  int unsigned                engines;
  sea_stride_model            model;
  int unsigned                errors;
  int unsigned                checks;
  longint                     cycle;
  int unsigned                ready_percent;
  // prefetches seen, per stream
  longint                     issued[int unsigned][$];
  int unsigned                walker_uses_seen;
  longint                     count_sum[string];
  int unsigned                sent;

  function new(virtual sea_pf_stride_tb_if vif, int unsigned banks, int unsigned engines);
    this.vif = vif;
    this.banks = banks;
    this.engines = engines;
    model = new(engines);
    ready_percent = 100;
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  task automatic reset_dut();
    vif.rst_n <= 1'b0;
    vif.train_valid <= '0;
    vif.latency_valid <= '0;
    vif.issued <= '0;
    vif.hidden_valid <= '0;
    for (int b = 0; b < banks; b++) begin
      vif.hidden_cycles[b] <= '0;
      vif.train[b] <= '0;
      vif.latency_cycles[b] <= '0;
    end
    vif.ctrl <= '0;
    vif.ctrl.stride_en <= 1'b1;
    vif.ctrl.distance_max <= 6'd16;
    vif.ctrl.affinity <= 8'd200;
    repeat (4) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    model.reset();
    issued.delete();
    sent = 0;
    walker_uses_seen = 0;
    count_sum.delete();
    @(posedge vif.clk);
  endtask

  // prefetch, counter and use monitor; ready follows ready_percent
  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      cycle++;
      for (int b = 0; b < banks; b++) begin
        if (vif.pf_valid[b] && vif.pf_ready[b]) begin
          issued[vif.pf_req[b].stream].push_back(vif.pf_req[b].line);
        end
        vif.pf_ready[b] <= ($urandom_range(99) < ready_percent);
      end
      if (vif.rst_n) begin
        if (vif.use_valid) walker_uses_seen++;
        count_sum["used"] += vif.count.used;
        count_sum["late"] += vif.count.late;
        count_sum["unused"] += vif.count.unused;
        count_sum["miss"] += vif.count.demand_miss;
        count_sum["dropped"] += vif.count.dropped;
        count_sum["issued"] += vif.count.issued;
        count_sum["hidden"] += vif.count.hidden;
      end
    end
  endtask

  // one event in one cycle, on the line's bank
  task automatic send(train_kind_e kind, int unsigned stream, longint line,
                      pf_src_e source = PF_SRC_STRIDE);
    int unsigned b = (banks > 1) ? int'(line % banks) : 0;
    vif.train_valid[b]  <= 1'b1;
    vif.train[b].kind   <= kind;
    vif.train[b].source <= source;
    vif.train[b].stream <= STREAM_ID_W'(stream);
    vif.train[b].line   <= LINE_ADDR_W'(line);
    model.take(kind, source, stream, line, cycle);
    sent++;
    @(posedge vif.clk);
    vif.train_valid[b] <= 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task automatic latency_samples(int unsigned value, int unsigned samples);
    repeat (samples) begin
      vif.latency_valid[0]  <= 1'b1;
      vif.latency_cycles[0] <= LATENCY_W'(value);
      model.latency_sample(value);
      @(posedge vif.clk);
      vif.latency_valid[0] <= 1'b0;
      @(posedge vif.clk);
    end
    idle(4);
  endtask

  // engine by engine against the model
  function void compare(string where);
    for (int e = 0; e < engines; e++) begin
      sea_stride_model_engine m = model.engine[e];
      checks++;
      if (vif.engine_state[e] != m.state) begin
        error($sformatf(
              "%s: engine %0d state %s, model %s",
              where,
              e,
              vif.engine_state[e].name(),
              m.state.name()
              ));
        continue;
      end
      if (m.state == ENGINE_OFF) continue;
      if (vif.engine_stream[e] != STREAM_ID_W'(m.stream) ||
          vif.engine_stride[e] != STRIDE_W'(m.stride) ||
          vif.engine_predicted[e] != LINE_ADDR_W'(m.predicted)) begin
        error($sformatf(
              "%s: engine %0d stream %0d stride %0d predicted %0h, model %0d %0d %0h",
              where,
              e,
              vif.engine_stream[e],
              $signed(
                  vif.engine_stride[e]
              ),
              vif.engine_predicted[e],
              m.stream,
              m.stride,
              m.predicted
              ));
      end
    end
  endfunction

  // every line from the restart up to the model's coverage issued, nothing beyond
  function void compare_window(int unsigned stream, longint first, string where);
    int e = model.find(stream);
    longint expected[$];
    longint seen[$];
    if (e < 0) begin
      error($sformatf("%s: stream %0d has no engine in the model", where, stream));
      return;
    end
    for (
        longint line = first;
        model.engine[e].stride > 0 ? line <= model.engine[e].coverage :
         line >= model.engine[e].coverage;
        line += model.engine[e].stride
    ) begin
      expected.push_back(line);
    end
    if (issued.exists(stream)) seen = issued[stream];
    checks++;
    if (seen != expected) begin
      error($sformatf("%s: stream %0d prefetched %p, expected %p", where, stream, seen, expected));
    end
  endfunction

  function engine_state_e model_state(int unsigned stream);
    int e = model.find(stream);
    return (e < 0) ? ENGINE_OFF : model.engine[e].state;
  endfunction

  `include "sea_pf_stride_tests.svh"

endclass
