typedef enum int {
  AXI_READ,
  AXI_WRITE,
  AXI_ATOMIC,
  AXI_HINT
} axi_kind_e;

localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
localparam int unsigned AXI_BURST_INCR = 1;
localparam int unsigned AXI_BURST_WRAP = 2;

// one accelerator port transaction with its results
class sea_axi_item;
  static int unsigned next_serial;

  int unsigned serial;
  axi_kind_e kind;
  int port;
  logic [AXI_ID_W-1:0] id;
  bit id_fixed;
  logic [AXI_ADDR_W-1:0] addr;
  logic [7:0] len;
  logic [2:0] size;
  logic [1:0] burst;
  logic [STREAM_ID_W-1:0] stream;
  write_op_e opcode;
  logic [AXI_DATA_W-1:0] wdata[$];
  logic [AXI_STRB_W-1:0] wstrb[$];

  // results
  logic [AXI_DATA_W-1:0] rdata[$];
  logic [1:0] rresp[$];
  logic [1:0] bresp;
  bit r_done;
  bit b_done;
  bit done;
  bit aborted;

  // first edge that saw the address valid, then the cycle of the address handshake, of the last
  // write beat, of completion
  longint present_cycle;
  longint issue_cycle;
  longint accept_cycle;
  longint complete_cycle;
  int unsigned beats_sent;

  // responses the checker accepts; empty means what the model predicts
  logic [1:0] allowed_resp[$];
  bit check_data = 1'b1;

  function new();
    serial = next_serial++;
    burst = 2'(AXI_BURST_INCR);
    size = 3'd5;
    opcode = WOP_WRITE;
    present_cycle = -1;
    issue_cycle = -1;
    accept_cycle = -1;
    complete_cycle = -1;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function bit is_write_side();
    return kind != AXI_READ;
  endfunction

  // address of beat k, following the axi burst rules
  function logic [AXI_ADDR_W-1:0] beat_addr(int unsigned k);
    logic [AXI_ADDR_W-1:0] bytes;
    logic [AXI_ADDR_W-1:0] aligned;
    logic [AXI_ADDR_W-1:0] wrap_size;
    logic [AXI_ADDR_W-1:0] wrap_base;
    logic [AXI_ADDR_W-1:0] offset;
    bytes   = AXI_ADDR_W'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (k == 0) begin
      return addr;
    end
    if (burst == 2'(AXI_BURST_WRAP)) begin
      wrap_size = bytes * AXI_ADDR_W'(beats());
      wrap_base = addr & ~(wrap_size - 1);
      offset = (aligned - wrap_base + AXI_ADDR_W'(k) * bytes) & (wrap_size - 1);
      return wrap_base + offset;
    end
    return aligned + AXI_ADDR_W'(k) * bytes;
  endfunction

  // byte lanes of beat k that carry data
  function logic [AXI_STRB_W-1:0] beat_lanes(int unsigned k);
    logic [AXI_ADDR_W-1:0] a;
    int unsigned bytes;
    int unsigned first;
    int unsigned last;
    logic [AXI_STRB_W-1:0] lanes;
    a = beat_addr(k);
    bytes = 1 << size;
    first = int'(a % BEAT_BYTES);
    last = (first / bytes) * bytes + bytes - 1;
    lanes = '0;
    for (int unsigned i = first; i <= last; i++) begin
      lanes[i] = 1'b1;
    end
    return lanes;
  endfunction

  function int unsigned operand_bytes();
    return 1 << size;
  endfunction

  function string describe();
    return $sformatf(
        "#%0d port %0d %s id %0d addr 0x%0h len %0d size %0d burst %0d op %0d",
        serial,
        port,
        kind.name(),
        id,
        addr,
        len,
        size,
        burst,
        opcode
    );
  endfunction

  task wait_done();
    wait (done || aborted);
  endtask
endclass
