typedef struct {
  bit              write;
  bit [5:0]        id;
  devmem_line_t    line;
  line_data_t      data;
  bit [63:0]       strobes;
  bit              poison;
  int unsigned     token;
  longint unsigned accepted;
} devmem_request_t;

typedef struct {
  int unsigned     token;
  bit              write;
  bit [5:0]        id;
  devmem_line_t    line;
  line_data_t      data;
  bit              poison;
  bit [1:0]        response;
  longint unsigned latency;
} devmem_completion_t;

typedef enum int {
  DRIVER_CORRECT,
  DRIVER_REORDER,
  DRIVER_BAD_SIZE,
  DRIVER_UNALIGNED,
  DRIVER_NO_WLAST,
  DRIVER_UNSTABLE
} devmem_driver_fault_e;

// AXI master side of device memory for behavioural devices; keeps the per-line write order
class sea_devmem_driver;

  int unsigned bready_percent = 100;
  int unsigned rready_percent = 100;
  devmem_driver_fault_e fault = DRIVER_CORRECT;

  string name = "devmem_driver";
  virtual sea_devmem_tb_if vif;
  sea_host_random random;
  longint unsigned cycle;

  devmem_request_t posted[$];
  devmem_completion_t completions[$];
  devmem_request_t write_fifo[bit [5:0]][$];
  devmem_request_t read_fifo[bit [5:0]][$];
  int unsigned line_writes[devmem_line_t];
  int unsigned line_reads[devmem_line_t];
  bit aw_busy;
  bit w_busy;
  bit ar_busy;
  devmem_request_t aw_current;
  devmem_request_t ar_current;
  longint unsigned aw_cycle;
  longint unsigned aw_started;
  bit fault_done;
  int unsigned in_flight;

  function new(virtual sea_devmem_tb_if vif, longint unsigned seed);
    this.vif = vif;
    random   = new(seed ^ 64'h6472_6976);
  endfunction

  function void post(devmem_request_t request);
    posted.push_back(request);
  endfunction

  function bit idle();
    return posted.size() == 0 && in_flight == 0 && !aw_busy && !w_busy && !ar_busy;
  endfunction

  function void clear();
    posted.delete();
    write_fifo.delete();
    read_fifo.delete();
    line_writes.delete();
    line_reads.delete();
    aw_busy   = 1'b0;
    w_busy    = 1'b0;
    ar_busy   = 1'b0;
    in_flight = 0;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= 3'd6;
    vif.awburst <= 2'b01;
    vif.wvalid <= 1'b0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= 1'b0;
    vif.wuser <= '0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= 3'd6;
    vif.arburst <= 2'b01;
    vif.rready <= 1'b0;
  endfunction

  // one clock edge; the owner calls it after its own sampling
  function void step();
    cycle++;
    if (!vif.rst_n) begin
      clear();
      drive_idle();
      return;
    end

    // handshakes of the cycle that ended
    if (aw_busy && vif.awready) begin
      aw_busy  = 1'b0;
      aw_cycle = cycle;
    end
    if (w_busy && vif.wready) begin
      w_busy = 1'b0;
      if (cycle > aw_cycle) begin
        aw_cycle = cycle;
      end
    end
    if (ar_busy && vif.arready) begin
      ar_busy = 1'b0;
      ar_current.accepted = cycle;
      read_fifo[ar_current.id].push_back(ar_current);
    end
    if (!aw_busy && !w_busy && aw_current.write) begin
      aw_current.accepted = aw_cycle;
      write_fifo[aw_current.id].push_back(aw_current);
      aw_current.write = 1'b0;
    end
    if (vif.bvalid && vif.bready) begin
      complete(1'b1, vif.bid, '0, 1'b0, vif.bresp);
    end
    if (vif.rvalid && vif.rready) begin
      complete(1'b0, vif.rid, vif.rdata, vif.ruser[0], vif.rresp);
    end

    issue();
    vif.bready <= random.percent(bready_percent);
    vif.rready <= random.percent(rready_percent);
  endfunction

  local function void complete(bit write, bit [5:0] id, line_data_t data, bit poison,
                               bit [1:0] response);
    devmem_request_t request;
    devmem_completion_t done;
    if (write ? (!write_fifo.exists(
            id
        ) || write_fifo[id].size() == 0) : (!read_fifo.exists(
            id
        ) || read_fifo[id].size() == 0)) begin
      sea_tb_report::error(name, $sformatf(
                           "%s response with ID %0d and nothing outstanding", write ? "B" : "R", id
                           ));
      return;
    end
    request = write ? write_fifo[id].pop_front() : read_fifo[id].pop_front();
    done.token = request.token;
    done.write = write;
    done.id = id;
    done.line = request.line;
    done.data = data;
    done.poison = poison;
    done.response = response;
    done.latency = cycle - request.accepted;
    completions.push_back(done);
    in_flight--;
    if (write) begin
      line_writes[request.line]--;
    end else begin
      line_reads[request.line]--;
    end
  endfunction

  local function bit blocked(devmem_request_t request);
    if (fault == DRIVER_REORDER) begin
      return 1'b0;
    end
    if (line_writes.exists(request.line) && line_writes[request.line] != 0) begin
      return 1'b1;
    end
    return request.write && line_reads.exists(request.line) && line_reads[request.line] != 0;
  endfunction

  // oldest posted request per line first; a blocked line blocks its younger requests
  local function void issue();
    bit held[devmem_line_t];
    bit issued_read;
    bit issued_write;
    int index;
    devmem_request_t request;
    index = 0;
    while (index < posted.size()) begin
      request = posted[index];
      if (held.exists(
              request.line
          ) || blocked(
              request
          ) || (request.write ? (issued_write || aw_busy || w_busy || aw_current.write) :
                (issued_read || ar_busy))) begin
        held[request.line] = 1'b1;
        index++;
        continue;
      end
      posted.delete(index);
      in_flight++;
      if (request.write) begin
        issued_write = 1'b1;
        line_writes[request.line] = line_writes.exists(request.line) ?
            line_writes[request.line] + 1 : 1;
        start_write(request);
      end else begin
        issued_read = 1'b1;
        line_reads[request.line] = line_reads.exists(request.line) ? line_reads[request.line] + 1 :
            1;
        start_read(request);
      end
      held[request.line] = 1'b1;
    end

    // a fault that changes the payload of an AW that has waited a cycle for ready
    if (fault == DRIVER_UNSTABLE && !fault_done && aw_busy && aw_started < cycle) begin
      fault_done = 1'b1;
      vif.awaddr <= {aw_current.line + 1'b1, 6'd0};
    end
    vif.awvalid <= aw_busy;
    vif.wvalid  <= w_busy;
    vif.arvalid <= ar_busy;
  endfunction

  local function void start_write(devmem_request_t request);
    aw_current = request;
    aw_current.write = 1'b1;
    aw_busy = 1'b1;
    w_busy = 1'b1;
    aw_cycle = 0;
    aw_started = cycle;
    vif.awid <= request.id;
    vif.awaddr <= {request.line, 6'd0};
    vif.awlen <= '0;
    vif.awsize <= 3'd6;
    vif.awburst <= 2'b01;
    vif.wdata <= request.data;
    vif.wstrb <= request.strobes;
    vif.wlast <= 1'b1;
    vif.wuser <= request.poison;
    if (!fault_done) begin
      case (fault)
        DRIVER_BAD_SIZE: begin
          fault_done = 1'b1;
          vif.awsize <= 3'd5;
        end
        DRIVER_UNALIGNED: begin
          fault_done = 1'b1;
          vif.awaddr <= {request.line, 6'd8};
        end
        DRIVER_NO_WLAST: begin
          fault_done = 1'b1;
          vif.wlast <= 1'b0;
        end
        default: begin
        end
      endcase
    end
  endfunction

  local function void start_read(devmem_request_t request);
    ar_current = request;
    ar_busy = 1'b1;
    vif.arid <= request.id;
    vif.araddr <= {request.line, 6'd0};
    vif.arlen <= '0;
    vif.arsize <= 3'd6;
    vif.arburst <= 2'b01;
  endfunction

endclass
