typedef struct {
  int unsigned serial;
  req_op_e     op;
  line_addr_t  line;
  int unsigned index;
  rsp_kind_e   kind;
  axi_resp_e   resp;
  line_data_t  data;
  byte_mask_t  compare;
  logic [1:0]  beats;
  longint      accept_cycle;
} expect_t;

// one response put together from its beats
typedef struct {
  logic [PORT_IDX_W-1:0] port;
  logic [TXN_W-1:0]      txn;
  rsp_kind_e             kind;
  axi_resp_e             resp;
  logic [1:0]            beats;
  line_data_t            data;
} line_rsp_t;

// same-line requests are performed in acceptance order and other agents write a line only
// while no request to it is outstanding, so every result is known at acceptance. the
// history keeps the value after each accepted request from the last answered one on, for
// data that leaves the bank at an instant the testbench cannot see
class sea_bank_model;
  line_data_t initial_images[line_addr_t];
  line_data_t history[line_addr_t][$];
  int unsigned base[line_addr_t];
  int unsigned count[line_addr_t];
  int unsigned done_max[line_addr_t];
  int unsigned outstanding[line_addr_t];
  expect_t expects[int unsigned];
  line_rsp_t results[int unsigned];
  longint accept_cycles[int unsigned];
  longint done_cycles[int unsigned];
  int unsigned index_of[int unsigned];
  int unsigned responses;
  bit trace;

  function line_data_t initial_image(line_addr_t line);
    if (!initial_images.exists(line)) begin
      initial_images[line] = random_line();
    end
    return initial_images[line];
  endfunction

  function void touch(line_addr_t line);
    line_data_t start[$];
    if (!history.exists(line)) begin
      start.push_back(initial_image(line));
      history[line] = start;
      base[line] = 0;
      count[line] = 0;
      done_max[line] = 0;
      outstanding[line] = 0;
    end
  endfunction

  function line_data_t current(line_addr_t line);
    touch(line);
    return history[line][history[line].size()-1];
  endfunction

  function line_data_t image_after(line_addr_t line, int unsigned index);
    touch(line);
    if (index < base[line] || index > count[line]) begin
      sea_bank_log::error($sformatf("model: image %0d of line %h no longer kept", index, line));
      return '0;
    end
    return history[line][index-base[line]];
  endfunction

  function int unsigned key_of(logic [PORT_IDX_W-1:0] port, logic [TXN_W-1:0] txn);
    return int'({port, txn});
  endfunction

  function void accept(bank_req_t req, int unsigned serial, bit expect_error, longint cycle);
    int unsigned key;
    expect_t item;
    line_data_t image;
    key = key_of(req.port, req.txn);
    if (expects.exists(key)) begin
      sea_bank_log::error(
          $sformatf("request accepted with port %0d txn %0d still outstanding", req.port, req.txn));
    end
    image = current(req.line);
    item.serial = serial;
    item.op = req.op;
    item.line = req.line;
    item.resp = expect_error ? RESP_SLVERR : RESP_OKAY;
    item.data = '0;
    item.compare = '0;
    item.beats = 2'b01;
    item.accept_cycle = cycle;
    case (req.op)
      REQ_LOAD: begin
        item.kind  = RSP_KIND_READ;
        // a read returns the beats it asks for; an error comes as one beat, the first of them
        item.beats = req.beats;
        if (expect_error) begin
          item.beats = req.beats[0] ? 2'b01 : 2'b10;
        end else begin
          item.data = image;
          for (int b = 0; b < LINE_BYTES; b++) begin
            item.compare[b] = req.beats[b/(BEAT_W/8)];
          end
        end
      end
      REQ_STORE: begin
        item.kind = RSP_KIND_WRITE;
        if (!expect_error) begin
          image = merge_bytes(image, req.data, req.mask);
        end
      end
      REQ_AMO: begin
        item.kind  = RSP_KIND_AMO;
        item.beats = (req.amo_offset >= LINE_OFF_W'(BEAT_W / 8)) ? 2'b10 : 2'b01;
        if (!expect_error) begin
          perform_atomic(req, image, item);
        end
      end
      default: begin
        sea_bank_log::error($sformatf("model: request op %0d is not modelled", req.op));
      end
    endcase
    count[req.line]++;
    item.index = count[req.line];
    history[req.line].push_back(image);
    outstanding[req.line]++;
    expects[key] = item;
    if (trace) begin
      $display(
          "TRACE %0d accept %0d op %0d line %h index %0d port %0d txn %0d mask %h amo %0d wide %0d offset %0d compare %h data %h",
          cycle, serial, req.op, req.line, item.index, req.port, req.txn, req.mask, req.amo_op,
          req.amo_wide, req.amo_offset, req.amo_compare, req.data);
    end
    accept_cycles[serial] = cycle;
    index_of[serial] = item.index;
  endfunction

  function void perform_atomic(bank_req_t req, ref line_data_t image, ref expect_t item);
    int unsigned width;
    int unsigned offset;
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] compare_value;
    logic [63:0] new_value;
    width = req.amo_wide ? 8 : 4;
    offset = int'(req.amo_offset);
    old_value = '0;
    operand = '0;
    for (int b = 0; b < width; b++) begin
      old_value[b*8+:8] = image[(offset+b)*8+:8];
      operand[b*8+:8]   = req.data[(offset+b)*8+:8];
    end
    compare_value = req.amo_compare;
    if (!req.amo_wide) begin
      compare_value[63:32] = '0;
    end
    case (req.amo_op)
      AMO_ADD:  new_value = old_value + operand;
      AMO_SWAP: new_value = operand;
      AMO_CAS:  new_value = (old_value == compare_value) ? operand : old_value;
      default: begin
        new_value = old_value;
        sea_bank_log::error("model: reserved atomic operation");
      end
    endcase
    for (int b = 0; b < width; b++) begin
      image[(offset+b)*8+:8] = new_value[b*8+:8];
      item.data[(offset+b)*8+:8] = old_value[b*8+:8];
      item.compare[offset+b] = 1'b1;
    end
  endfunction

  function void respond(line_rsp_t rsp, longint cycle);
    int unsigned key;
    expect_t item;
    int unsigned wrong;
    int first;
    key = key_of(rsp.port, rsp.txn);
    if (!expects.exists(key)) begin
      sea_bank_log::error(
          $sformatf("response for port %0d txn %0d, which has no request", rsp.port, rsp.txn));
      return;
    end
    item = expects[key];
    if (trace) begin
      $display("TRACE %0d respond %0d line %h index %0d kind %0d resp %0d data %h", cycle,
               item.serial, item.line, item.index, rsp.kind, rsp.resp, rsp.data);
    end
    if (rsp.kind != item.kind) begin
      sea_bank_log::error($sformatf(
                          "request %0d (line %h): response kind %0d, expected %0d",
                          item.serial,
                          item.line,
                          rsp.kind,
                          item.kind
                          ));
    end
    if (rsp.beats != item.beats) begin
      sea_bank_log::error($sformatf(
                          "request %0d (line %h op %0d): beats %b returned, expected %b",
                          item.serial,
                          item.line,
                          item.op,
                          rsp.beats,
                          item.beats
                          ));
    end
    if (rsp.resp != item.resp) begin
      sea_bank_log::error($sformatf(
                          "request %0d (line %h op %0d): response code %0d, expected %0d",
                          item.serial,
                          item.line,
                          item.op,
                          rsp.resp,
                          item.resp
                          ));
    end
    wrong = 0;
    first = -1;
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (item.compare[i] && rsp.data[i*8+:8] !== item.data[i*8+:8]) begin
        wrong++;
        if (first < 0) begin
          first = i;
        end
      end
    end
    if (wrong != 0) begin
      sea_bank_log::error($sformatf(
                          "request %0d (line %h op %0d index %0d): %0d data bytes wrong, byte %0d is %h, expected %h",
                          item.serial,
                          item.line,
                          item.op,
                          item.index,
                          wrong,
                          first,
                          rsp.data[first*8+:8],
                          item.data[first*8+:8]
                          ));
    end
    results[item.serial] = rsp;
    done_cycles[item.serial] = cycle;
    if (item.index > done_max[item.line]) begin
      done_max[item.line] = item.index;
    end
    while (base[item.line] < done_max[item.line]) begin
      void'(history[item.line].pop_front());
      base[item.line]++;
    end
    outstanding[item.line]--;
    expects.delete(key);
    responses++;
  endfunction

  // a value the line holds after some prefix of its accepted requests that covers every
  // answered one
  function bit is_candidate(line_addr_t line, line_data_t data);
    touch(line);
    for (int unsigned i = done_max[line]; i <= count[line]; i++) begin
      if (history[line][i-base[line]] === data) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void mutate(line_addr_t line, line_data_t data);
    line_data_t start[$];
    touch(line);
    if (outstanding[line] != 0) begin
      sea_bank_log::error("model: line written by another agent with requests outstanding");
    end
    start.push_back(data);
    history[line] = start;
    base[line] = count[line];
    done_max[line] = count[line];
  endfunction

  function bit done(int unsigned serial);
    return done_cycles.exists(serial);
  endfunction
endclass
