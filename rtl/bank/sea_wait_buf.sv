module sea_wait_buf
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned WAITS  = 16,
    parameter  int unsigned OWNERS = 16,
    localparam int unsigned RING   = 2 ** $clog2(WAITS),
    localparam int unsigned RING_W = $clog2(RING),
    localparam int unsigned IDX_W  = $clog2(WAITS),
    localparam int unsigned OWN_W  = $clog2(OWNERS)
) (
    // verilator lint_off UNUSEDSIGNAL
    // index ports are as wide as the largest configuration needs
    input logic clk,
    input logic rst_n,

    // allocation at s0 for a fresh op
    input  logic                       alloc_valid,
    input  bank_req_t                  alloc_req,
    output logic                       alloc_available,
    output logic      [WAIT_IDX_W-1:0] alloc_index,


    // one ram read port: the s3 op's wide fields, else the head waiter of the fill being
    // drained; the data comes a cycle later
    input  logic                        read_pipe,
    input  logic       [WAIT_IDX_W-1:0] read_index,
    output wait_data_t                  read_data,

    // header read for the op in s1, the data comes with it in s2
    input  logic                          header_read_enable,
    input  logic         [WAIT_IDX_W-1:0] header_read_index,
    output wait_header_t                  header_read_data,

    input logic                  free_a_valid,
    input logic [WAIT_IDX_W-1:0] free_a_index,
    input logic                  free_b_valid,
    input logic [WAIT_IDX_W-1:0] free_b_index,

    input logic                  retried_valid,
    input logic [WAIT_IDX_W-1:0] retried_index,

    // owner lists
    input logic                  append_valid,
    input logic [  FILL_IDX_W:0] append_owner,
    input logic [WAIT_IDX_W-1:0] append_index,
    // the rest of one owner's list moves behind the entry appended this cycle
    input logic                  splice_valid,
    input logic [  FILL_IDX_W:0] splice_owner,
    input logic                  front_valid,
    input logic [  FILL_IDX_W:0] front_owner,
    input logic [WAIT_IDX_W-1:0] front_index,

    input  logic      [  FILL_IDX_W:0] peek_a_owner,
    input  logic      [  FILL_IDX_W:0] peek_a_next_owner,
    // the list whose head is read when the last waiter of list a is popped
    input  logic      [  FILL_IDX_W:0] peek_a_pick_owner,
    output logic                       peek_a_valid,
    output logic                       peek_a_last,
    output logic      [WAIT_IDX_W-1:0] peek_a_index,
    output pipe_req_t                  peek_a_req,
    output logic                       peek_a_req_valid,
    output logic                       peek_a_data_valid,
    input  logic                       pop_a,
    input  logic      [  FILL_IDX_W:0] peek_b_owner,
    output logic                       peek_b_valid,
    output logic      [WAIT_IDX_W-1:0] peek_b_index,
    input  logic                       pop_b,

    output logic [OWNERS-1:0] owner_nonempty,

    // replay ring: up to five pushes at the front, four at the tail
    input  logic      [           2:0]                 ring_front_count,
    input  logic      [           4:0][WAIT_IDX_W-1:0] ring_front_items,
    input  logic      [           2:0]                 ring_tail_count,
    input  logic      [           3:0][WAIT_IDX_W-1:0] ring_tail_items,
    output logic                                       ring_valid,
    output logic      [WAIT_IDX_W-1:0]                 ring_head_index,
    // the line of the request s0 may take from the ring or a draining list, by its entry
    input  logic      [WAIT_IDX_W-1:0]                 issue_index,
    output pipe_req_t                                  issue_req,
    output logic                                       issue_retried,
    input  logic                                       ring_pop,

    input  logic [LINE_ADDR_W-1:0] check_line,
    output logic                   check_ring_match,

    output logic [$clog2(WAITS+1)-1:0] free_count
    // verilator lint_on UNUSEDSIGNAL
);

  logic         [      IDX_W-1:0]            free_a;
  logic         [      IDX_W-1:0]            free_b;
  logic         [      IDX_W-1:0]            retried;
  logic         [      IDX_W-1:0]            append_entry;
  logic         [      IDX_W-1:0]            front_entry;
  logic         [      OWN_W-1:0]            append_to;
  logic         [      OWN_W-1:0]            front_to;
  logic         [      OWN_W-1:0]            peek_a_from;
  logic         [      OWN_W-1:0]            peek_a_next_from;
  logic         [      OWN_W-1:0]            peek_a_pick_from;
  logic         [      IDX_W-1:0]            read_entry;
  logic         [      IDX_W-1:0]            ram_read_entry;
  logic         [      IDX_W-1:0]            fill_read_entry;
  logic         [      IDX_W-1:0]            fill_read_entry_q;
  logic                                      fill_read_q;
  logic         [      OWN_W-1:0]            peek_b_from;
  logic         [      OWN_W-1:0]            splice_from;
  logic         [      IDX_W-1:0]            alloc_entry;
  logic         [            4:0][IDX_W-1:0] front_items;
  logic         [            3:0][IDX_W-1:0] tail_items;
  logic         [      WAITS-1:0]            valid_q;
  logic         [      WAITS-1:0]            in_ring_q;
  logic         [      WAITS-1:0]            retried_q;
  logic         [LINE_ADDR_W-1:0]            line_q            [ WAITS];
  wait_header_t                              fill_header;
  logic         [      IDX_W-1:0]            next_q            [ WAITS];
  logic         [      IDX_W-1:0]            next_d            [ WAITS];
  logic         [      IDX_W-1:0]            head_q            [OWNERS];
  logic         [      IDX_W-1:0]            head_d            [OWNERS];
  logic         [      IDX_W-1:0]            tail_q            [OWNERS];
  logic         [      IDX_W-1:0]            tail_d            [OWNERS];
  logic         [     OWNERS-1:0]            nonempty_q;
  logic         [     OWNERS-1:0]            nonempty_d;
  logic         [      IDX_W-1:0]            ring_q            [  RING];
  logic         [     RING_W-1:0]            ring_head_q;
  logic         [       RING_W:0]            ring_count_q;

  assign free_a           = free_a_index[IDX_W-1:0];
  assign free_b           = free_b_index[IDX_W-1:0];
  assign retried          = retried_index[IDX_W-1:0];
  assign append_entry     = append_index[IDX_W-1:0];
  assign front_entry      = front_index[IDX_W-1:0];
  assign append_to        = append_owner[OWN_W-1:0];
  assign front_to         = front_owner[OWN_W-1:0];
  assign peek_a_from      = peek_a_owner[OWN_W-1:0];
  assign peek_a_next_from = peek_a_next_owner[OWN_W-1:0];
  assign peek_a_pick_from = peek_a_pick_owner[OWN_W-1:0];
  assign read_entry       = read_index[IDX_W-1:0];
  assign peek_b_from      = peek_b_owner[OWN_W-1:0];
  assign splice_from      = splice_owner[OWN_W-1:0];
  assign alloc_index      = WAIT_IDX_W'(alloc_entry);
  always_comb begin
    for (int unsigned i = 0; i < 5; i++) front_items[i] = ring_front_items[i][IDX_W-1:0];
    for (int unsigned i = 0; i < 4; i++) tail_items[i] = ring_tail_items[i][IDX_W-1:0];
  end

  // an allocation is written a cycle later from flops, so the port and prefetch intake
  // decisions reach no ram pin or entry field; the entry counts as taken in between. nothing
  // reads an entry in the cycle after its allocation
  logic                  alloc_q;
  logic      [IDX_W-1:0] alloc_entry_q;
  bank_req_t             alloc_req_q;
  logic      [WAITS-1:0] taken;

  always_ff @(posedge clk) begin
    if (!rst_n) alloc_q <= 1'b0;
    else alloc_q <= alloc_valid;
  end

  always_ff @(posedge clk) begin
    alloc_entry_q <= alloc_entry;
    alloc_req_q   <= alloc_req;
  end

  always_comb begin
    taken = valid_q;
    if (alloc_q) taken[alloc_entry_q] = 1'b1;
  end

  // first free entry
  always_comb begin
    alloc_available = 1'b0;
    alloc_entry     = '0;
    for (int w = int'(WAITS) - 1; w >= 0; w--) begin
      if (!taken[w]) begin
        alloc_available = 1'b1;
        alloc_entry     = IDX_W'(w);
      end
    end
  end

  always_comb begin
    free_count = '0;
    for (int unsigned w = 0; w < WAITS; w++)
    free_count += {{($clog2(WAITS + 1) - 1) {1'b0}}, !taken[w]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      retried_q <= '0;
    end else begin
      if (alloc_q) begin
        valid_q[alloc_entry_q]   <= 1'b1;
        retried_q[alloc_entry_q] <= 1'b0;
      end
      if (retried_valid) retried_q[retried] <= 1'b1;
      if (free_a_valid) valid_q[free_a] <= 1'b0;
      if (free_b_valid) valid_q[free_b] <= 1'b0;
    end
  end

  // lines stay in flops for the ring match, and the other request fields go to two header rams,
  // one read for s1 and one for the fill path
  always_ff @(posedge clk) begin
    if (alloc_q) line_q[alloc_entry_q] <= alloc_req_q.line;
  end

  sea_ram_1r1w #(
      .DEPTH(WAITS),
      .WIDTH(WAIT_HEADER_W),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_header_ram (
      .clk          (clk),
      .read_enable  (header_read_enable),
      .read_address (header_read_index[IDX_W-1:0]),
      .read_data    (header_read_data),
      .write_enable (alloc_q),
      .write_address(alloc_entry_q),
      .write_data   (header_of(pipe_req_of(alloc_req_q)))
  );

  sea_ram_1r1w #(
      .DEPTH(WAITS),
      .WIDTH(WAIT_HEADER_W),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_fill_header_ram (
      .clk          (clk),
      .read_enable  (1'b1),
      .read_address (fill_read_entry),
      .read_data    (fill_header),
      .write_enable (alloc_q),
      .write_address(alloc_entry_q),
      .write_data   (header_of(pipe_req_of(alloc_req_q)))
  );

  // store data, mask and compare value, written once at arrival
  // the fill path reads its next head from its own pop alone, so the address is off the s3
  // and s0 paths; the data is used only if the entry read is still the head a cycle later
  assign fill_read_entry = !pop_a ? head_q[peek_a_next_from]
                         : peek_a_last ? head_q[peek_a_pick_from] : next_q[head_q[peek_a_from]];

  assign ram_read_entry = read_pipe ? read_entry : fill_read_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_read_q <= 1'b0;
    else fill_read_q <= !read_pipe;
  end

  always_ff @(posedge clk) begin
    fill_read_entry_q <= fill_read_entry;
  end

  assign peek_a_data_valid = fill_read_q && fill_read_entry_q == head_q[peek_a_from];
  // the header ram is read at the same entry every cycle
  assign peek_a_req_valid  = fill_read_entry_q == head_q[peek_a_from];

  sea_ram_1r1w #(
      .DEPTH(WAITS),
      .WIDTH(WAIT_DATA_W),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_ram (
      .clk          (clk),
      .read_enable  (1'b1),
      .read_address (ram_read_entry),
      .read_data    (read_data),
      .write_enable (alloc_q),
      .write_address(alloc_entry_q),
      .write_data   (wait_data_of(alloc_req_q))
  );

  // owner lists, pops first, then a push at the front, then an append. the fill path's pop
  // comes late in the cycle, so the update is built for both of its values and the pop
  // selects one at the end
  logic [ IDX_W-1:0] next_v    [2] [ WAITS];
  logic [ IDX_W-1:0] head_v    [2] [OWNERS];
  logic [ IDX_W-1:0] tail_v    [2] [OWNERS];
  logic [OWNERS-1:0] nonempty_v[2];

  for (genvar p = 0; p < 2; p++) begin : g_pop_a
    always_comb begin
      for (int unsigned w = 0; w < WAITS; w++) next_v[p][w] = next_q[w];
      for (int unsigned o = 0; o < OWNERS; o++) begin
        head_v[p][o] = head_q[o];
        tail_v[p][o] = tail_q[o];
      end
      nonempty_v[p] = nonempty_q;

      if (p == 1 && nonempty_q[peek_a_from]) begin
        if (head_q[peek_a_from] == tail_q[peek_a_from]) nonempty_v[p][peek_a_from] = 1'b0;
        else head_v[p][peek_a_from] = next_q[head_q[peek_a_from]];
      end
      if (pop_b && nonempty_q[peek_b_from]) begin
        if (head_q[peek_b_from] == tail_q[peek_b_from]) nonempty_v[p][peek_b_from] = 1'b0;
        else head_v[p][peek_b_from] = next_q[head_q[peek_b_from]];
      end

      if (front_valid) begin
        if (nonempty_v[p][front_to]) next_v[p][front_entry] = head_v[p][front_to];
        else tail_v[p][front_to] = front_entry;
        head_v[p][front_to]     = front_entry;
        nonempty_v[p][front_to] = 1'b1;
      end

      if (append_valid) begin
        if (nonempty_v[p][append_to]) next_v[p][tail_v[p][append_to]] = append_entry;
        else head_v[p][append_to] = append_entry;
        tail_v[p][append_to]     = append_entry;
        nonempty_v[p][append_to] = 1'b1;
      end

      if (splice_valid && append_valid && nonempty_v[p][splice_from]) begin
        next_v[p][append_entry]    = head_v[p][splice_from];
        tail_v[p][append_to]       = tail_v[p][splice_from];
        nonempty_v[p][splice_from] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WAITS; w++) next_d[w] = pop_a ? next_v[1][w] : next_v[0][w];
    for (int unsigned o = 0; o < OWNERS; o++) begin
      head_d[o] = pop_a ? head_v[1][o] : head_v[0][o];
      tail_d[o] = pop_a ? tail_v[1][o] : tail_v[0][o];
    end
    nonempty_d = pop_a ? nonempty_v[1] : nonempty_v[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) nonempty_q <= '0;
    else nonempty_q <= nonempty_d;
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < WAITS; w++) next_q[w] <= next_d[w];
    for (int unsigned o = 0; o < OWNERS; o++) begin
      head_q[o] <= head_d[o];
      tail_q[o] <= tail_d[o];
    end
  end

  assign owner_nonempty = nonempty_q;

  assign peek_a_valid = nonempty_q[peek_a_from];
  assign peek_a_index = WAIT_IDX_W'(head_q[peek_a_from]);
  assign peek_a_last = head_q[peek_a_from] == tail_q[peek_a_from];
  assign peek_a_req = with_header(line_q[head_q[peek_a_from]], fill_header);
  assign peek_b_valid = nonempty_q[peek_b_from];
  assign peek_b_index = WAIT_IDX_W'(head_q[peek_b_from]);

  // replay ring
  assign ring_valid = ring_count_q != '0;
  assign ring_head_index = WAIT_IDX_W'(ring_q[ring_head_q]);
  assign issue_req = line_only(line_q[issue_index[IDX_W-1:0]]);
  assign issue_retried = retried_q[issue_index[IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head_q  <= '0;
      ring_count_q <= '0;
      in_ring_q    <= '0;
    end else begin
      logic [RING_W-1:0] head;
      logic [  RING_W:0] count;
      head  = ring_head_q;
      count = ring_count_q;
      if (ring_pop && ring_valid) begin
        in_ring_q[ring_q[ring_head_q]] <= 1'b0;
        head  = head + 1'b1;
        count = count - 1'b1;
      end
      for (int unsigned i = 0; i < 5; i++) begin
        if (i < ring_front_count) in_ring_q[front_items[i]] <= 1'b1;
      end
      for (int unsigned i = 0; i < 4; i++) begin
        if (i < ring_tail_count) in_ring_q[tail_items[i]] <= 1'b1;
      end
      head = head - RING_W'(ring_front_count);
      ring_head_q  <= head;
      ring_count_q <= count + (RING_W + 1)'(ring_front_count) + (RING_W + 1)'(ring_tail_count);
    end
  end

  always_ff @(posedge clk) begin
    logic [RING_W-1:0] front;
    logic [RING_W-1:0] tail;
    front = ring_head_q + ((ring_pop && ring_valid) ? RING_W'(1) : RING_W'(0))
            - RING_W'(ring_front_count);
    tail = ring_head_q + RING_W'(ring_count_q);
    for (int unsigned i = 0; i < 5; i++) begin
      if (i < ring_front_count) ring_q[front+RING_W'(i)] <= front_items[i];
    end
    for (int unsigned i = 0; i < 4; i++) begin
      if (i < ring_tail_count) ring_q[tail+RING_W'(i)] <= tail_items[i];
    end
  end

  // any replay of the line still queued
  always_comb begin
    check_ring_match = 1'b0;
    for (int unsigned w = 0; w < WAITS; w++) begin
      if (in_ring_q[w] && line_q[w] == check_line) check_ring_match = 1'b1;
    end
  end

endmodule
