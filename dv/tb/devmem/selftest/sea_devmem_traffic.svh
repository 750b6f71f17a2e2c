// random master traffic with its own expected image, for the selftest of the memory model
class sea_devmem_traffic extends sea_devmem_observer;

  int unsigned issue_percent = 40;
  int unsigned write_percent = 50;
  int unsigned partial_percent = 30;
  int unsigned poison_percent = 5;
  int unsigned ids = 8;
  int unsigned lines = 16;
  bit enabled = 1'b1;

  // the last lines of the pool carry injected responses and poison
  int unsigned read_error_line = 15;
  int unsigned write_error_line = 14;
  int unsigned poison_line = 13;
  bit injections = 1'b0;

  // a fault: one partial write whose reason the checker is not told
  bit fault_unexplained = 1'b0;

  string name = "devmem_traffic";
  sea_devmem_driver driver;
  sea_devmem_model model;
  sea_host_random random;
  longint unsigned seed;
  line_data_t expected[devmem_line_t];
  bit expected_poison[devmem_line_t];
  line_data_t read_snapshot[int unsigned];
  bit read_poison_snapshot[int unsigned];
  devmem_request_t writes_open[int unsigned];
  int unsigned token;

  int unsigned reads_checked;
  int unsigned writes_done;
  int unsigned error_responses;
  int unsigned poisoned_reads;
  longint unsigned read_latency_min;
  longint unsigned read_latency_max;
  longint unsigned write_latency_min;
  longint unsigned write_latency_max;

  function new(sea_devmem_driver driver, sea_devmem_model model, longint unsigned seed);
    this.driver = driver;
    this.model = model;
    this.seed = seed;
    random = new(seed ^ 64'h7472_6166);
    read_latency_min = '1;
    write_latency_min = '1;
    model.observers.push_back(this);
  endfunction

  function void setup_injections();
    injections = 1'b1;
    model.inject_error(devmem_line_t'(read_error_line), RESP_SLVERR, 1'b1, 1'b0);
    model.inject_error(devmem_line_t'(write_error_line), RESP_DECERR, 1'b0, 1'b1);
    model.inject_read_poison(devmem_line_t'(poison_line), 32'hffff_ffff);
  endfunction

  function line_data_t value(devmem_line_t line);
    return expected.exists(line) ? expected[line] : initial_line(seed, line);
  endfunction

  virtual function void devmem_event(devmem_event_t item);
  endfunction

  virtual function bit explains_partial(devmem_line_t line, bit [63:0] strobes);
    foreach (writes_open[index]) begin
      if (writes_open[index].line == line && writes_open[index].strobes == strobes) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // snapshot at posting: the driver keeps lines in order, so a read sees every earlier write
  function void step();
    devmem_request_t request;
    if (!driver.vif.rst_n) begin
      driver.completions.delete();
      return;
    end
    while (driver.completions.size() != 0) begin
      complete(driver.completions.pop_front());
    end
    if (!enabled || !random.percent(issue_percent) || driver.posted.size() > 8) begin
      return;
    end
    request.write = random.percent(write_percent);
    request.id = random.below(ids);
    request.line = random.below(lines);
    request.token = token++;
    if (request.write) begin
      request.data = random.line_data();
      request.strobes = random.percent(partial_percent) ? random.next() : '1;
      request.poison = random.percent(poison_percent);
      if (!(fault_unexplained && request.strobes != '1)) begin
        writes_open[request.token] = request;
      end else begin
        fault_unexplained = 1'b0;
      end
      apply_expected(request);
    end else begin
      read_snapshot[request.token] = value(request.line);
      read_poison_snapshot[request.token] = expected_poison.exists(request.line) &&
          expected_poison[request.line];
    end
    driver.post(request);
  endfunction

  // posting order is the line's order, so the expected image moves at posting
  local function void apply_expected(devmem_request_t request);
    if (injections && request.line == write_error_line) begin
      return;
    end
    expected[request.line] = merge_line(value(request.line), request.data, request.strobes);
    if (request.poison) begin
      expected_poison[request.line] = 1'b1;
    end else if (request.strobes == '1) begin
      expected_poison[request.line] = 1'b0;
    end
  endfunction

  local function void complete(devmem_completion_t done);
    bit [1:0] response;
    bit poison;
    response = RESP_OKAY;
    if (injections && !done.write && done.line == read_error_line) begin
      response = RESP_SLVERR;
    end
    if (injections && done.write && done.line == write_error_line) begin
      response = RESP_DECERR;
    end
    void'(sea_tb_report::check(
        done.response == response,
        name,
        $sformatf(
            "%s of line %0d ID %0d: response %0d, expected %0d",
            done.write ? "write" : "read",
            done.line,
            done.id,
            done.response,
            response)
    ));
    if (response != RESP_OKAY) begin
      error_responses++;
    end
    if (done.write) begin
      writes_done++;
      writes_open.delete(done.token);
      if (done.latency < write_latency_min) write_latency_min = done.latency;
      if (done.latency > write_latency_max) write_latency_max = done.latency;
      return;
    end
    if (done.latency < read_latency_min) read_latency_min = done.latency;
    if (done.latency > read_latency_max) read_latency_max = done.latency;
    if (response != RESP_OKAY) begin
      read_snapshot.delete(done.token);
      read_poison_snapshot.delete(done.token);
      return;
    end
    poison = read_poison_snapshot[done.token] || (injections && done.line == poison_line);
    if (done.poison) begin
      poisoned_reads++;
    end
    reads_checked++;
    void'(sea_tb_report::check(
        done.poison == poison,
        name,
        $sformatf(
            "read of line %0d ID %0d: ruser %0d, expected %0d",
            done.line,
            done.id,
            done.poison,
            poison)
    ));
    void'(sea_tb_report::check(
        done.data == read_snapshot[done.token],
        name,
        $sformatf(
            "read of line %0d ID %0d: data %0h, expected %0h",
            done.line,
            done.id,
            done.data[63:0],
            read_snapshot[done.token][63:0])
    ));
    read_snapshot.delete(done.token);
    read_poison_snapshot.delete(done.token);
  endfunction

  // a reset abandons transfers in flight, so their lines may hold either value
  function void resynchronize();
    foreach (writes_open[index]) begin
      expected[writes_open[index].line] = model.read_line(writes_open[index].line);
      expected_poison[writes_open[index].line] = model.line_poisoned(writes_open[index].line);
    end
    foreach (driver.posted[index]) begin
      if (driver.posted[index].write) begin
        expected[driver.posted[index].line] = model.read_line(driver.posted[index].line);
        expected_poison[driver.posted[index].line] = model.line_poisoned(driver.posted[index].line);
      end
    end
    writes_open.delete();
    read_snapshot.delete();
    read_poison_snapshot.delete();
  endfunction

  // the model's image against the expected one, line by line
  function void final_check();
    for (int unsigned line = 0; line < lines; line++) begin
      void'(sea_tb_report::check(
          model.read_line(
              line
          ) == value(
              line
          ),
          name,
          $sformatf(
              "final image of line %0d differs", line)
      ));
    end
  endfunction

endclass
