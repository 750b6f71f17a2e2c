module sea_port_enq
  import sea_pkg::*;
  import sea_port_pkg::*;
#(
    parameter  int unsigned PORT_INDEX  = 0,
    parameter  int unsigned BANKS       = 4,
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned HOLD_DEPTH  = 2,
    parameter  int unsigned BURST_W     = 4,
    parameter  int unsigned STORES      = 32,
    localparam int unsigned STORE_W     = (STORES > 1) ? $clog2(STORES) : 1,
    localparam int unsigned BANK_W      = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input logic clk,
    input logic rst_n,

    // read lines in acceptance order
    input  logic       read_valid,
    output logic       read_ready,
    input  read_line_t read_line,

    // order check of the read pipe head: the earlier writes it waits for, and the writes that
    // reach the queues
    output logic       [  LINE_ADDR_W-1:0] read_query_line,
    output logic       [      ORDER_W-1:0] read_query_order,
    input  logic       [ORDER_ENTRIES-1:0] read_blockers,
    input  logic       [ORDER_ENTRIES-1:0] write_finished,
    output logic                           read_push_valid,
    output read_line_t                     read_push,

    // verilator lint_off UNUSEDSIGNAL
    // the order field is used by the handshake order tables
    input  logic                         write_valid,
    output logic                         write_ready,
    input  write_line_t                  write_line,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [LINE_BYTES-1:0] write_mask,
    input  logic        [    LINE_W-1:0] write_data,
    input  logic                         write_blocked,

    // write reorder buffer
    input  logic                       store_ready,
    input  logic      [   STORE_W-1:0] store_slot,
    output logic                       line_valid,
    output logic      [   BURST_W-1:0] line_burst,
    output axi_resp_e                  line_resp,
    output logic                       line_close,
    output logic                       line_new,
    output logic                       line_merge,
    output logic      [   STORE_W-1:0] line_merge_slot,
    output logic                       line_merge_joined,
    output logic                       line_amo,
    output logic      [  AXI_ID_W-1:0] line_amo_id,
    output logic      [LINE_OFF_W-1:0] line_amo_offset,
    output logic                       line_amo_wide,

    // r beat of a refused atomic
    output logic      local_valid,
    input  logic      local_ready,
    output amo_beat_t local_beat,

    // queue heads, one per bank, taken by the crossbar
    output logic      [BANKS-1:0] issue_valid,
    input  logic      [BANKS-1:0] issue_ready,
    output bank_req_t [BANKS-1:0] issue_req
);

  localparam int unsigned HOLD_W = (HOLD_DEPTH > 1) ? $clog2(HOLD_DEPTH) : 1;
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned HALF_W = LINE_W / 2;

  // held reads
  read_line_t  [  HOLD_DEPTH-1:0]                     held;
  logic        [  HOLD_DEPTH-1:0][ ORDER_ENTRIES-1:0] held_blockers;
  logic        [  HOLD_DEPTH-1:0]                     held_valid;
  logic        [      HOLD_W-1:0]                     held_head;
  logic        [      HOLD_W-1:0]                     held_tail;
  logic        [HOLD_COUNT_W-1:0]                     held_count;
  logic                                               held_match;
  logic                                               held_open;
  logic                                               divert;
  logic                                               held_push;
  logic                                               held_pop;

  // read and write choice
  read_line_t                                         read_pick;
  logic                                               read_pick_valid;
  logic                                               read_pick_held;
  logic        [      BANK_W-1:0]                     read_bank;
  logic        [      BANK_W-1:0]                     write_bank;
  logic                                               write_local;
  logic                                               write_hit;
  logic                                               write_open;
  logic                                               conflict;
  logic                                               prefer_read;
  logic                                               read_go;
  logic                                               write_go;
  logic                                               read_fire;
  logic                                               write_fire;
  logic                                               write_new;
  logic                                               write_merge;
  req_op_e                                            write_op;

  // bank queues
  logic        [       BANKS-1:0]                     push_valid;
  logic        [       BANKS-1:0]                     push_ready;
  logic        [       BANKS-1:0]                     merge_hit;
  logic        [       BANKS-1:0][         TXN_W-1:0] merge_txn;
  logic        [       BANKS-1:0][       BURST_W-1:0] merge_burst;
  logic        [       BANKS-1:0]                     out_valid;
  logic        [       BANKS-1:0]                     pop;
  req_op_e     [       BANKS-1:0]                     out_op;
  logic        [       BANKS-1:0][   LINE_ADDR_W-1:0] out_line;
  logic        [       BANKS-1:0][         TXN_W-1:0] out_txn;
  logic        [       BANKS-1:0][   STREAM_ID_W-1:0] out_stream;
  logic        [       BANKS-1:0][BEATS_PER_LINE-1:0] out_halves;
  logic        [       BANKS-1:0][               1:0] skip;
  logic        [       BANKS-1:0]                     ahead_valid;
  req_op_e     [       BANKS-1:0]                     ahead_op;
  logic        [       BANKS-1:0][         TXN_W-1:0] ahead_txn;

  // store read-ahead
  logic        [       BANKS-1:0]                     candidate;
  logic        [       BANKS-1:0][         TXN_W-1:0] candidate_txn;
  // verilator lint_off UNUSEDSIGNAL
  // the index is used, the one-hot grant is not
  logic        [       BANKS-1:0]                     pick;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      BANK_W-1:0]                     pick_bank;
  logic                                               pick_valid;
  logic        [       TXN_W-1:0]                     pick_txn;
  logic                                               offer_valid;
  logic        [      BANK_W-1:0]                     offer_bank;
  logic        [       TXN_W-1:0]                     offer_txn;
  logic                                               offer_taken;
  logic                                               choose;
  logic                                               claim_valid;
  logic        [      BANK_W-1:0]                     claim_bank;
  logic        [       TXN_W-1:0]                     claim_txn;
  logic                                               fetch;
  line_entry_t                                        offer;
  logic        [            63:0]                     offer_compare;
  logic        [      HALF_W-1:0]                     offer_half;
  logic        [             2:0]                     compare_word;

  // line buffer writes
  line_entry_t                                        store_entry;
  logic        [LINE_ENTRY_W-1:0]                     store_mask;
  logic        [      LINE_W-1:0]                     byte_mask;
  logic        [     STORE_W-1:0]                     store_address;

  if (BANKS > 1) begin : g_banks
    assign read_bank  = read_pick.line[BANK_W-1:0];
    assign write_bank = write_line.line[BANK_W-1:0];
  end else begin : g_one_bank
    assign read_bank  = '0;
    assign write_bank = '0;
  end

  // held reads: a read line waits here while an earlier write to its line is short of the
  // queues, so that later reads to other lines pass it. A line of a held burst, or one to the
  // line of a held read, is held behind them to keep their order.
  always_comb begin
    held_match = 1'b0;
    for (int i = 0; i < HOLD_DEPTH; i++) begin
      held_match |= held_valid[i] && (held[i].line == read_line.line
                                      || held[i].order == read_line.order);
    end
  end

  assign read_query_line = read_line.line;
  assign read_query_order = read_line.order;

  // a held read remembers the writes it waits for, each cleared as its burst reaches the queues
  assign held_open = held_valid[held_head] && held_blockers[held_head] == '0;
  assign divert = read_valid && (read_blockers != '0 || held_match);
  assign held_push = divert && (held_count != HOLD_COUNT_W'(HOLD_DEPTH));

  assign read_pick_held = held_open;
  assign read_pick = held_open ? held[held_head] : read_line;
  assign read_pick_valid = held_open || (read_valid && !divert);
  assign held_pop = read_fire && read_pick_held;
  assign read_ready = held_push || (read_fire && !read_pick_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
      held_head  <= '0;
      held_tail  <= '0;
      held_count <= '0;
    end else begin
      if (held_pop) begin
        held_valid[held_head] <= 1'b0;
        held_head <= (held_head == HOLD_W'(HOLD_DEPTH - 1)) ? '0 : held_head + 1'b1;
      end
      if (held_push) begin
        held_valid[held_tail] <= 1'b1;
        held_tail <= (held_tail == HOLD_W'(HOLD_DEPTH - 1)) ? '0 : held_tail + 1'b1;
      end
      held_count <= held_count + HOLD_COUNT_W'(held_push) - HOLD_COUNT_W'(held_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < HOLD_DEPTH; i++) begin
      held_blockers[i] <= held_blockers[i] & ~write_finished;
    end
    if (held_push) begin
      held[held_tail]          <= read_line;
      held_blockers[held_tail] <= read_blockers & ~write_finished;
    end
  end

  // read and write lines for one bank take turns
  assign write_local = (write_line.kind == WLINE_LOCAL);
  assign write_hit = (write_line.kind == WLINE_STORE) && merge_hit[write_bank];
  assign write_op = (write_line.kind == WLINE_AMO) ? REQ_AMO : REQ_STORE;
  assign write_open = write_valid && !write_blocked;
  assign conflict = read_pick_valid && write_open && !write_local && read_bank == write_bank;
  assign read_go = read_pick_valid && (!conflict || prefer_read);
  assign write_go = write_open && (!conflict || !prefer_read);
  assign read_fire = read_go && push_ready[read_bank];
  assign write_fire = write_go && (write_local ? (!write_line.need_read_beat || local_ready)
                                 : write_hit ? 1'b1
                                 : (push_ready[write_bank] && store_ready));
  assign write_new = write_fire && !write_local && !write_hit;
  assign write_merge = write_fire && write_hit;
  assign write_ready = write_fire;

  assign read_push_valid = read_fire;
  assign read_push = read_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_read <= 1'b0;
    end else if (conflict) begin
      prefer_read <= !prefer_read;
    end
  end

  // burst bookkeeping
  assign line_valid = write_fire;
  assign line_burst = BURST_W'(write_line.burst);
  assign line_resp = write_local ? write_line.resp : RESP_OKAY;
  assign line_close = write_line.last;
  assign line_new = write_new;
  assign line_merge = write_merge;
  assign line_merge_slot = STORE_W'(merge_txn[write_bank]);
  assign line_merge_joined = (merge_burst[write_bank] == BURST_W'(write_line.burst));
  assign line_amo = (write_line.kind == WLINE_AMO);
  assign line_amo_id = write_line.id;
  assign line_amo_offset = write_line.amo_offset;
  assign line_amo_wide = write_line.amo_wide;

  assign local_valid = write_go && write_local && write_line.need_read_beat;
  assign local_beat.id = write_line.id;
  assign local_beat.resp = write_line.resp;
  assign local_beat.offset = '0;
  assign local_beat.wide = 1'b0;
  assign local_beat.value = '0;

  // line buffer: a new store writes its whole entry, a merge only the new bytes and mask bits
  assign store_entry.amo_op = write_line.amo_op;
  assign store_entry.amo_wide = write_line.amo_wide;
  assign store_entry.amo_offset = write_line.amo_offset;
  assign store_entry.mask = write_hit ? '1 : write_mask;
  assign store_entry.data = write_data;

  always_comb begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      byte_mask[i*8+:8] = {8{write_mask[i]}};
    end
  end

  assign store_mask = write_hit ? {(LINE_ENTRY_W - LINE_BYTES - LINE_W)'(0), write_mask, byte_mask}
                                : '1;

  assign store_address = write_hit ? STORE_W'(merge_txn[write_bank]) : store_slot;

  sea_ram_1r1w_mask #(
      .DEPTH(STORES),
      .WIDTH(LINE_ENTRY_W)
  ) u_line_ram (
      .clk          (clk),
      .read_enable  (fetch),
      .read_address (STORE_W'(claim_txn)),
      .read_data    (offer),
      .write_enable (write_new || write_merge),
      .write_address(store_address),
      .write_data   (store_entry),
      .write_mask   (store_mask)
  );

  // bank queues
  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    logic                         push_read;
    req_op_e                      push_op;
    logic    [   LINE_ADDR_W-1:0] push_line;
    logic    [         TXN_W-1:0] push_txn;
    logic    [   STREAM_ID_W-1:0] push_stream;
    logic    [BEATS_PER_LINE-1:0] push_halves;
    logic                         store_head;

    assign push_read = read_fire && read_bank == BANK_W'(b);
    assign push_valid[b] = push_read || (write_new && write_bank == BANK_W'(b));
    assign push_op = push_read ? REQ_LOAD : write_op;
    assign push_line = push_read ? read_pick.line : write_line.line;
    assign push_txn = push_read ? read_pick.slot : TXN_W'(store_slot);
    assign push_stream = push_read ? read_pick.stream : write_line.stream;
    assign push_halves = push_read ? read_pick.halves : '0;

    sea_port_bankq #(
        .DEPTH  (QUEUE_DEPTH),
        .BURST_W(BURST_W)
    ) u_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .push_valid       (push_valid[b]),
        .push_ready       (push_ready[b]),
        .push_op          (push_op),
        .push_line        (push_line),
        .push_txn         (push_txn),
        .push_stream      (push_stream),
        .push_halves      (push_halves),
        .push_burst       (BURST_W'(write_line.burst)),
        .query_line       (write_line.line),
        .exclude_valid    (offer_valid),
        .exclude_txn      (offer_txn),
        .claim_valid      (claim_valid),
        .claim_txn        (claim_txn),
        .guard_valid      (!claim_valid),
        .guard_behind_head(offer_valid && offer_bank == BANK_W'(b)),
        .merge_hit        (merge_hit[b]),
        .merge_txn        (merge_txn[b]),
        .merge_burst      (merge_burst[b]),
        .merge            (write_merge && write_bank == BANK_W'(b)),
        .out_valid        (out_valid[b]),
        .pop              (pop[b]),
        .out_op           (out_op[b]),
        .out_line         (out_line[b]),
        .out_txn          (out_txn[b]),
        .out_stream       (out_stream[b]),
        .out_halves       (out_halves[b]),
        .skip             (skip[b]),
        .ahead_valid      (ahead_valid[b]),
        .ahead_op         (ahead_op[b]),
        .ahead_txn        (ahead_txn[b])
    );

    // a store head goes out only with its data in the offer register
    assign store_head = out_op[b] != REQ_LOAD;
    assign issue_valid[b] = out_valid[b]
                         && (!store_head || (offer_valid && offer_bank == BANK_W'(b)));
    assign pop[b] = issue_valid[b] && issue_ready[b];

    // next store to read ahead: the first entry of the queue that neither the offer nor the
    // claim holds
    assign skip[b] = 2'(offer_valid && offer_bank == BANK_W'(b))
                   + 2'(claim_valid && claim_bank == BANK_W'(b));
    assign candidate[b] = ahead_valid[b] && ahead_op[b] != REQ_LOAD;
    assign candidate_txn[b] = ahead_txn[b];

    // every head shows the offer's data; the crossbar clears it for a load, whose data is
    // not defined here, so one clear per bank serves every port
    always_comb begin
      issue_req[b].op = out_op[b];
      issue_req[b].line = out_line[b];
      issue_req[b].mask = offer.mask;
      issue_req[b].data = offer.data;
      issue_req[b].amo_op = offer.amo_op;
      issue_req[b].amo_wide = offer.amo_wide;
      issue_req[b].amo_offset = offer.amo_offset;
      issue_req[b].amo_compare = offer_compare;
      issue_req[b].stream = out_stream[b];
      issue_req[b].port = PORT_IDX_W'(PORT_INDEX);
      issue_req[b].txn = out_txn[b];
      issue_req[b].beats = store_head ? {|offer.mask[LINE_BYTES-1:LINE_BYTES/2],
                                         |offer.mask[LINE_BYTES/2-1:0]}
                                      : out_halves[b];
    end
  end

  // store read-ahead in two registered steps: a store is claimed, then its entry is read into
  // the offer register, the ram's own output register, as the offered one leaves. The claimed
  // entry takes no more merges. While the claim register is free, neither does the next store
  // that each queue offers for a claim, so the choice among the queues never reaches the merge
  // search.
  sea_rr_arb #(
      .N(BANKS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (candidate),
      .advance    (choose),
      .grant      (pick),
      .grant_index(pick_bank),
      .grant_valid(pick_valid)
  );

  assign pick_txn = candidate_txn[pick_bank];
  assign offer_taken = offer_valid && pop[offer_bank];
  assign fetch = claim_valid && (!offer_valid || offer_taken);
  assign choose = pick_valid && (!claim_valid || fetch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_valid <= 1'b0;
      offer_valid <= 1'b0;
    end else begin
      if (choose) begin
        claim_valid <= 1'b1;
      end else if (fetch) begin
        claim_valid <= 1'b0;
      end
      if (fetch) begin
        offer_valid <= 1'b1;
      end else if (offer_taken) begin
        offer_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (choose) begin
      claim_bank <= pick_bank;
      claim_txn  <= pick_txn;
    end
    if (fetch) begin
      offer_bank <= claim_bank;
      offer_txn  <= claim_txn;
    end
  end

  // compare value: the lanes at the operand offset xor 16, in the operand's half
  assign offer_half = offer.amo_offset[LINE_OFF_W-1] ? offer.data[LINE_W-1:HALF_W]
                                                     : offer.data[HALF_W-1:0];
  assign compare_word = offer.amo_offset[4:2] ^ 3'b100;
  always_comb begin
    if (offer.amo_wide) begin
      offer_compare = offer_half[64*compare_word[2:1]+:64];
    end else begin
      offer_compare = {32'h0, offer_half[32*compare_word+:32]};
    end
  end

endmodule
