module sea_bank_lookup
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 8,
    parameter int unsigned BANKS = 4,
    parameter int unsigned FILLS = 10,
    parameter int unsigned MSHRS = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W - BANK_W,
    localparam int unsigned ENTRY_W = TAG_W + TAG_FLAGS_W,
    localparam int unsigned CHECK_W = secded_check_bits(ENTRY_W),
    localparam int unsigned CODE_W = ENTRY_W + CHECK_W
) (
    input logic clk,
    input logic rst_n,

    input  logic         s0_valid,
    input  pipe_op_t     s0_op,
    // the request fields of the s2 op, read from the wait buffer in s1
    input  wait_header_t s2_header,
    // the s2 op is a flip's line operation
    input  logic         s2_flip_op,
    output logic         s1_free,

    input logic s3_stall,
    input logic s3_kill,
    // the port op in s1 goes back to its queue in the cycle after a kill
    input logic squash,

    // final tag write of this cycle
    input  logic                   tag_write_valid,
    input  logic       [SET_W-1:0] tag_write_set,
    input  logic       [ WAYS-1:0] tag_write_ways,
    input  tag_entry_t [ WAYS-1:0] tag_write_entries,
    // the writer of this cycle: s3's output register or a fill install
    input  logic                   tag_write_s3,
    input  logic                   tag_write_install,
    // verilator lint_off UNUSEDSIGNAL
    // either write is a hit by its state and tag
    input  tag_entry_t [ WAYS-1:0] s3_write_entries,
    input  tag_entry_t             install_entry,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   inject_arm,
    input  logic                   inject_double,
    input  logic                   inject_both,
    input  logic       [      6:0] inject_bit0,
    input  logic       [      6:0] inject_bit1,
    output logic                   inject_applied,

    input logic             plru_write_valid,
    input logic [SET_W-1:0] plru_write_set,
    input logic [ WAYS-2:0] plru_write_bits,

    // owner tables for the s2 match; this cycle's allocations are matched in s3 a cycle later
    input logic [           FILLS-1:0]                  fill_valid,
    input logic [           FILLS-1:0]                  fill_settled,
    input logic [           FILLS-1:0]                  fill_draining,
    input logic [           FILLS-1:0][LINE_ADDR_W-1:0] fill_line,
    input logic [           FILLS-1:0][      WAY_W-1:0] fill_way,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_valid,
    input logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_line,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_draining,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_acked,
    input logic                                         fill_alloc_valid,
    input logic [      FILL_IDX_W-1:0]                  fill_alloc_index,
    input logic [     LINE_ADDR_W-1:0]                  fill_alloc_line,
    input logic [           WAY_W-1:0]                  fill_alloc_way,
    input logic                                         victim_alloc_s3_valid,
    input logic [    VICTIM_IDX_W-1:0]                  victim_alloc_s3_index,
    input logic [     LINE_ADDR_W-1:0]                  victim_alloc_s3_line,
    input logic                                         victim_alloc_s6_valid,
    input logic [    VICTIM_IDX_W-1:0]                  victim_alloc_s6_index,
    input logic [     LINE_ADDR_W-1:0]                  victim_alloc_s6_line,
    // mshr named by a snoop's grant tag, for the hold decision in s3
    input logic [           MSHRS-1:0]                  mshr_valid,
    input logic [           MSHRS-1:0][ FILL_IDX_W-1:0] mshr_fill,

    // array work in s4 to s6 and the write queue, which bars its way from eviction
    input logic         [                  2:0] stage_valid,
    input data_cmd_t    [                  2:0] stage_cmd,
    input logic         [WRITE_QUEUE_DEPTH-1:0] queue_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the set and way of a queued write are read
    input array_write_t [WRITE_QUEUE_DEPTH-1:0] queue_entry,
    // verilator lint_on UNUSEDSIGNAL

    output logic                            s1_valid,
    output pipe_op_t                        s1_op,
    output logic                            s2_valid,
    output pipe_op_t                        s2_op,
    output logic                            s3_load,
    // entries the s2 op matched, which do not free while it is there
    output logic     [           FILLS-1:0] s2_fill_pin,
    output logic     [VICTIMS_PER_BANK-1:0] s2_victim_pin,

    output logic                   s3_valid,
    output pipe_op_t               s3_op,
    output tag_entry_t [ WAYS-1:0] s3_entries,
    output logic       [ WAYS-1:0] s3_hits,
    output logic       [ WAYS-2:0] s3_plru,
    output logic       [ WAYS-1:0] s3_reserved,
    output logic                   s3_held_line,
    // the op read a tag error in some way. every way with one is repaired, each while no
    // other write has replaced it, and all of them only while the reported lowest way stands
    output logic                   s3_error,
    output logic                   s3_error_repair,
    output logic       [ WAYS-1:0] s3_repair_ways,
    output tag_entry_t [ WAYS-1:0] s3_repair_entries,
    output logic       [ WAYS-1:0] s3_error_ue_ways,
    output logic                   s3_error_uncorrectable,
    output logic       [WAY_W-1:0] s3_error_way,
    output tag_entry_t             s3_error_entry,
    output logic       [      7:0] s3_error_syndrome,

    // precomputed in s2 for the s3 decision
    output logic                              s3_hit,
    output logic       [           WAY_W-1:0] s3_hit_way,
    output tag_entry_t                        s3_hit_entry,
    output logic                              s3_victim_valid,
    output logic       [           WAY_W-1:0] s3_victim_way,
    // every way barred, though not every one reserved by a fill
    output logic                              s3_victim_busy,
    output tag_entry_t                        s3_victim_entry,
    output logic                              s3_owner_found,
    output owner_t                            s3_owner,
    output logic                              s3_fill_snoop_found,
    output logic       [      FILL_IDX_W-1:0] s3_fill_snoop_index,
    output logic                              s3_victim_snoop_found,
    output logic       [    VICTIM_IDX_W-1:0] s3_victim_snoop_index,
    // the owner flags as s2 saw them, for s3 to confirm against the live ones
    output logic       [           FILLS-1:0] s3_fill_seen,
    output logic       [           FILLS-1:0] s3_fill_seen_draining,
    output logic       [           FILLS-1:0] s3_fill_seen_settled,
    output logic       [VICTIMS_PER_BANK-1:0] s3_victim_seen,
    output logic       [VICTIMS_PER_BANK-1:0] s3_victim_seen_draining,
    output logic       [VICTIMS_PER_BANK-1:0] s3_victim_seen_acked,
    output logic                              s3_owner_stale,
    // an entry s2 matched was taken for another line, or one of the op's line was allocated
    // under the op waiting in s3
    output logic                              s3_entry_stale
);

  logic                                                       s2_fresh_q;
  pipe_op_t                                                   s2_merged;
  logic       [                 1:0][  WAYS-1:0][ CODE_W-1:0] ram_codes;
  logic       [                 1:0][  WAYS-1:0][ CODE_W-1:0] s2_codes;
  logic       [                 1:0][  WAYS-1:0][ CODE_W-1:0] s2_hold_q;
  logic       [            WAYS-2:0]                          ram_plru;
  logic       [            WAYS-2:0]                          s2_plru;
  logic       [            WAYS-2:0]                          s2_plru_hold_q;

  logic                                                       write_q;
  logic       [           SET_W-1:0]                          write_set_q;
  logic       [            WAYS-1:0]                          write_ways_q;
  tag_entry_t [            WAYS-1:0]                          write_entries_q;
  logic       [            WAYS-1:0][CODE_W-1:0]              write_code_q;
  logic                                                       ram_write_q;
  logic       [           SET_W-1:0]                          ram_write_set_q;
  logic       [            WAYS-1:0]                          ram_write_ways_q;
  logic       [            WAYS-1:0][CODE_W-1:0]              ram_write_code_q;
  logic                                                       plru_write_q;
  logic       [           SET_W-1:0]                          plru_set_q;
  logic       [            WAYS-2:0]                          plru_bits_q;

  logic                                                       s3_leaves;
  logic                                                       s2_moves;
  logic                                                       s2_flushed;
  logic                                                       s1_moves;
  logic                                                       s1_flushed;

  logic       [           SET_W-1:0]                          s1_set;
  logic       [           SET_W-1:0]                          s2_set;
  logic       [           SET_W-1:0]                          s3_set;
  logic       [           TAG_W-1:0]                          s2_tag;
  logic       [           TAG_W-1:0]                          s3_tag;

  tag_entry_t [            WAYS-1:0]                          s2_entries;
  logic       [            WAYS-1:0]                          s2_hits;
  logic       [                 1:0][  WAYS-1:0][ENTRY_W-1:0] s2_corrected;
  logic       [                 1:0][  WAYS-1:0][CHECK_W-1:0] s2_syndrome;
  logic       [                 1:0][  WAYS-1:0]              s2_single;
  logic       [                 1:0][  WAYS-1:0]              s2_double;

  logic                                                       s2_error;
  logic       [            WAYS-1:0]                          s2_error_ways;
  logic       [            WAYS-1:0]                          s2_error_ue_ways;
  tag_entry_t [            WAYS-1:0]                          s2_repair_entries;
  logic                                                       s2_error_uncorrectable;
  logic       [           WAY_W-1:0]                          s2_error_way;
  tag_entry_t                                                 s2_error_entry;
  logic       [                 7:0]                          s2_error_syndrome;
  logic       [            WAYS-1:0]                          s2_reserved;
  logic                                                       s2_held_line;
  logic       [            WAYS-1:0]                          s3_reserved_q;
  logic       [            WAYS-2:0]                          s3_plru_q;

  logic                                                       s2_hit;
  logic       [           WAY_W-1:0]                          s2_hit_way;
  tag_entry_t                                                 s2_hit_entry;
  logic       [            WAYS-1:0]                          s2_barred;
  logic       [            WAYS-1:0]                          s2_invalid;
  logic                                                       s2_victim_valid;
  logic       [           WAY_W-1:0]                          s2_victim_way;
  // verilator lint_off UNUSEDSIGNAL
  // the pick reads no touch
  logic       [            WAYS-2:0]                          s2_pick_touched;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                       s2_owner_found;
  owner_t                                                     s2_owner;
  logic                                                       s2_fill_snoop_found;
  logic       [      FILL_IDX_W-1:0]                          s2_fill_snoop_index;
  logic                                                       s2_victim_snoop_found;
  logic       [    VICTIM_IDX_W-1:0]                          s2_victim_snoop_index;
  logic       [           FILLS-1:0]                          s2_fill_seen;
  logic       [           FILLS-1:0]                          s2_fill_seen_draining;
  logic       [           FILLS-1:0]                          s2_fill_seen_settled;
  logic       [VICTIMS_PER_BANK-1:0]                          s2_victim_seen;
  logic       [VICTIMS_PER_BANK-1:0]                          s2_victim_seen_draining;
  logic       [VICTIMS_PER_BANK-1:0]                          s2_victim_seen_acked;
  logic                                                       s2_owner_stale;
  logic                                                       s2_entry_stale;

  logic                                                       write_s2;
  logic                                                       write_s3;
  logic       [            WAYS-1:0]                          write_hit_s2;
  logic       [            WAYS-1:0]                          write_hit_s3;
  logic       [           WAY_W-1:0]                          write_way_s2;
  logic       [           WAY_W-1:0]                          write_way_s3;
  logic                                                       fill_alloc_q;
  logic       [           SET_W-1:0]                          fill_alloc_set_q;
  logic       [           WAY_W-1:0]                          fill_alloc_way_q;

  function automatic tag_entry_t unpack_entry(input logic [ENTRY_W-1:0] bits);
    tag_entry_t entry;
    entry            = '0;
    entry.state      = mesi_e'(bits[1:0]);
    entry.owner      = owner_e'(bits[2]);
    entry.poison     = bits[3];
    entry.prefetched = bits[4];
    entry.pf_src     = pf_src_e'(bits[5]);
    entry.pf_stream  = bits[6+:STREAM_ID_W];
    entry.tag        = TAG_MAX_W'(bits[ENTRY_W-1:TAG_FLAGS_W]);
    return entry;
  endfunction

  function automatic logic [ENTRY_W-1:0] pack_entry(input tag_entry_t entry);
    return {
      entry.tag[TAG_W-1:0],
      entry.pf_stream,
      entry.pf_src,
      entry.prefetched,
      entry.poison,
      entry.owner,
      entry.state
    };
  endfunction

  // pipeline movement; a kill flushes the port ops behind s3, snoops and scrubs go on
  assign s3_leaves  = s3_valid && !s3_stall;
  assign s2_flushed = s3_kill && s2_valid && s2_op.kind == OP_PORT;
  assign s2_moves   = s2_valid && !s2_flushed && (!s3_valid || s3_leaves);
  assign s1_flushed = (s3_kill || squash) && s1_valid && s1_op.kind == OP_PORT;
  assign s1_moves   = s1_valid && !s1_flushed && (!s2_valid || s2_moves || s2_flushed);
  assign s1_free    = !s1_valid || s1_moves || s1_flushed;
  assign s3_load    = s2_moves;

  // a port op's request fields join it in its first s2 cycle, and are kept while it stalls
  always_comb begin
    s2_merged = s2_op;
    if (s2_fresh_q && s2_op.kind == OP_PORT) s2_merged.req = with_header(s2_op.req.line, s2_header);
  end

  assign s1_set = s1_op.req.line[BANK_W+:SET_W];
  assign s2_set = s2_op.req.line[BANK_W+:SET_W];
  assign s3_set = s3_op.req.line[BANK_W+:SET_W];
  assign s2_tag = s2_op.req.line[LINE_ADDR_W-1:BANK_W+SET_W];
  assign s3_tag = s3_op.req.line[LINE_ADDR_W-1:BANK_W+SET_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s2_valid   <= 1'b0;
      s3_valid   <= 1'b0;
      s2_fresh_q <= 1'b0;
    end else begin
      if (s3_leaves) s3_valid <= 1'b0;
      if (s2_moves) s3_valid <= 1'b1;
      if (s2_moves || s2_flushed) s2_valid <= 1'b0;
      if (s1_moves) s2_valid <= 1'b1;
      if (s1_moves || s1_flushed) s1_valid <= 1'b0;
      if (s0_valid && s1_free) s1_valid <= 1'b1;
      s2_fresh_q <= s1_moves;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid && s1_free) s1_op <= s0_op;
    if (s1_moves) s2_op <= s1_op;
    else if (s2_fresh_q) s2_op <= s2_merged;
    if (s2_moves) s3_op <= s2_merged;
  end

  // arrays, read in s1
  sea_tag_array #(
      .SETS (SETS),
      .WAYS (WAYS),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_enable       (s1_valid),
      .read_set          (s1_set),
      .read_codes        (ram_codes),
      .write_enable      (tag_write_valid),
      .write_set         (tag_write_set),
      .write_ways        (tag_write_ways),
      .write_entries     (tag_write_entries),
      .inject_arm        (inject_arm),
      .inject_double     (inject_double),
      .inject_both_copies(inject_both),
      .inject_bit0       (inject_bit0),
      .inject_bit1       (inject_bit1),
      .inject_applied    (inject_applied)
  );

  sea_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(WAYS - 1),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_plru_ram (
      .clk          (clk),
      .read_enable  (s1_valid),
      .read_address (s1_set),
      .read_data    (ram_plru),
      .write_enable (plru_write_valid),
      .write_address(plru_write_set),
      .write_data   (plru_write_bits)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      ram_write_q  <= 1'b0;
      plru_write_q <= 1'b0;
    end else begin
      write_q      <= tag_write_valid;
      ram_write_q  <= write_q;
      plru_write_q <= plru_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_set_q      <= tag_write_set;
    write_ways_q     <= tag_write_ways;
    write_entries_q  <= tag_write_entries;
    ram_write_set_q  <= write_set_q;
    ram_write_ways_q <= write_ways_q;
    ram_write_code_q <= write_code_q;
    plru_set_q       <= plru_write_set;
    plru_bits_q      <= plru_write_bits;
  end

  // the write of the cycle before is encoded here, so s3's decision meets no encoder on its
  // way to a register
  for (genvar w = 0; w < WAYS; w++) begin : g_write_encode
    sea_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_write_encode (
        .data_in (pack_entry(write_entries_q[w])),
        .code_out(write_code_q[w])
    );
  end

  // s2 view: the tag rams take a write a cycle after the port, so the two writes of the
  // cycles before are missing from the ram output, the older one first. an op waiting in s2
  // keeps its view, and the write of the cycle before patches it like a fresh one
  always_comb begin
    s2_codes = s2_fresh_q ? ram_codes : s2_hold_q;
    s2_plru  = s2_fresh_q ? ram_plru : s2_plru_hold_q;
    if (s2_fresh_q && ram_write_q && ram_write_set_q == s2_set) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (ram_write_ways_q[w]) begin
          s2_codes[0][w] = ram_write_code_q[w];
          s2_codes[1][w] = ram_write_code_q[w];
        end
      end
    end
    if (write_q && write_set_q == s2_set) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (write_ways_q[w]) begin
          s2_codes[0][w] = write_code_q[w];
          s2_codes[1][w] = write_code_q[w];
        end
      end
    end
    if (plru_write_q && plru_set_q == s2_set) s2_plru = plru_bits_q;
  end

  always_ff @(posedge clk) begin
    s2_hold_q      <= s2_codes;
    s2_plru_hold_q <= s2_plru;
  end

  // s2: syndrome of both copies, compare on the raw first copy
  for (genvar copy = 0; copy < 2; copy++) begin : g_check_copy
    for (genvar w = 0; w < WAYS; w++) begin : g_check_way
      sea_secded_dec #(
          .DATA_W(ENTRY_W)
      ) u_decode (
          .code_in     (s2_codes[copy][w]),
          .data_out    (s2_corrected[copy][w]),
          .syndrome    (s2_syndrome[copy][w]),
          .single_error(s2_single[copy][w]),
          .double_error(s2_double[copy][w])
      );
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      s2_entries[w] = unpack_entry(s2_codes[0][w][ENTRY_W-1:0]);
      s2_hits[w]    = s2_entries[w].state != MESI_I && s2_entries[w].tag[TAG_W-1:0] == s2_tag;
    end
  end

  // every way with a tag error and its repair: the first copy corrected, else the second, and
  // an invalid entry where both are uncorrectable
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      s2_error_ways[w] = s2_single[0][w] || s2_double[0][w] || s2_single[1][w] || s2_double[1][w];
      s2_error_ue_ways[w] = s2_double[0][w] && s2_double[1][w];
      if (s2_error_ue_ways[w]) s2_repair_entries[w] = '0;
      else if (s2_double[0][w]) s2_repair_entries[w] = unpack_entry(s2_corrected[1][w]);
      else s2_repair_entries[w] = unpack_entry(s2_corrected[0][w]);
    end
  end

  // the lowest way with an error is the one reported
  always_comb begin
    s2_error               = 1'b0;
    s2_error_uncorrectable = 1'b0;
    s2_error_way           = '0;
    s2_error_entry         = '0;
    s2_error_syndrome      = '0;
    for (int w = int'(WAYS) - 1; w >= 0; w--) begin
      if (s2_error_ways[w]) begin
        s2_error = 1'b1;
        s2_error_way = WAY_W'(w);
        s2_error_uncorrectable = s2_error_ue_ways[w];
        s2_error_entry = s2_repair_entries[w];
        s2_error_syndrome      = (s2_single[0][w] || s2_double[0][w])
                            ? 8'(s2_syndrome[0][w]) : 8'(s2_syndrome[1][w]);
      end
    end
  end

  // s2 match against the registered fill, victim and mshr tables, and the owner to join
  sea_bank_match #(
      .SETS (SETS),
      .WAYS (WAYS),
      .BANKS(BANKS),
      .FILLS(FILLS),
      .MSHRS(MSHRS)
  ) u_match (
      .s2_valid               (s2_valid),
      .s2_op                  (s2_op),
      .s2_flip_op             (s2_flip_op),
      .fill_valid             (fill_valid),
      .fill_settled           (fill_settled),
      .fill_draining          (fill_draining),
      .fill_line              (fill_line),
      .fill_way               (fill_way),
      .victim_valid           (victim_valid),
      .victim_line            (victim_line),
      .victim_draining        (victim_draining),
      .victim_acked           (victim_acked),
      .mshr_valid             (mshr_valid),
      .mshr_fill              (mshr_fill),
      .fill_alloc_valid       (fill_alloc_valid),
      .fill_alloc_index       (fill_alloc_index),
      .fill_alloc_line        (fill_alloc_line),
      .victim_alloc_s3_valid  (victim_alloc_s3_valid),
      .victim_alloc_s3_index  (victim_alloc_s3_index),
      .victim_alloc_s3_line   (victim_alloc_s3_line),
      .victim_alloc_s6_valid  (victim_alloc_s6_valid),
      .victim_alloc_s6_index  (victim_alloc_s6_index),
      .victim_alloc_s6_line   (victim_alloc_s6_line),
      .fill_pin               (s2_fill_pin),
      .victim_pin             (s2_victim_pin),
      .s2_reserved            (s2_reserved),
      .s2_held_line           (s2_held_line),
      .s2_owner_found         (s2_owner_found),
      .s2_owner               (s2_owner),
      .s2_fill_snoop_found    (s2_fill_snoop_found),
      .s2_fill_snoop_index    (s2_fill_snoop_index),
      .s2_victim_snoop_found  (s2_victim_snoop_found),
      .s2_victim_snoop_index  (s2_victim_snoop_index),
      .s2_fill_seen           (s2_fill_seen),
      .s2_fill_seen_draining  (s2_fill_seen_draining),
      .s2_fill_seen_settled   (s2_fill_seen_settled),
      .s2_victim_seen         (s2_victim_seen),
      .s2_victim_seen_draining(s2_victim_seen_draining),
      .s2_victim_seen_acked   (s2_victim_seen_acked),
      .s2_owner_stale         (s2_owner_stale),
      .s2_entry_stale         (s2_entry_stale)
  );

  // hit way, lowest first as a tag error may leave two
  always_comb begin
    s2_hit     = 1'b0;
    s2_hit_way = '0;
    for (int w = int'(WAYS) - 1; w >= 0; w--) begin
      if (s2_hits[w]) begin
        s2_hit     = 1'b1;
        s2_hit_way = WAY_W'(w);
      end
    end
    s2_hit_entry = s2_entries[s2_hit_way];
  end

  // ways barred from eviction when the op reaches s3: fills not yet installed, array work then
  // in s4 to s6 and the write queue, and the ways the op now in s3 may use. s6 leaves before
  // then, except for a write it queues
  always_comb begin
    s2_barred = s2_reserved;
    for (int unsigned s = 0; s < 3; s++) begin
      if (stage_valid[s] && (stage_cmd[s].array_read || stage_cmd[s].array_write)
          && (s < 2 || stage_cmd[s].dop inside {DOP_RMW, DOP_SCRUB})
          && stage_cmd[s].set[SET_W-1:0] == s2_set) begin
        s2_barred[stage_cmd[s].way[WAY_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned q = 0; q < WRITE_QUEUE_DEPTH; q++) begin
      if (queue_valid[q] && queue_entry[q].set[SET_W-1:0] == s2_set) begin
        s2_barred[queue_entry[q].way[WAY_W-1:0]] = 1'b1;
      end
    end
    if (s3_valid && s3_set == s2_set) begin
      if (s3_hit) s2_barred[s3_hit_way] = 1'b1;
      else if (s3_op.kind == OP_PORT && s3_victim_valid) s2_barred[s3_victim_way] = 1'b1;
    end
    for (int unsigned w = 0; w < WAYS; w++) s2_invalid[w] = s2_entries[w].state == MESI_I;
  end

  sea_plru #(
      .WAYS(WAYS)
  ) u_victim_pick (
      .bits        (s2_plru),
      .eligible    (~s2_barred),
      .invalid     (s2_invalid),
      .victim_valid(s2_victim_valid),
      .victim_way  (s2_victim_way),
      .touch_way   ('0),
      .touched_bits(s2_pick_touched)
  );

  // this cycle's tag write, seen by the op entering s3 and by the op staying there. both
  // writers come from registers, so the compare meets no decision of this cycle
  assign write_s2 = tag_write_valid && tag_write_set == s2_set;
  assign write_s3 = tag_write_valid && tag_write_set == s3_set;
  always_comb begin
    write_way_s2 = '0;
    write_way_s3 = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      write_hit_s2[w] = tag_write_ways[w]
                        && ((tag_write_s3 && s3_write_entries[w].state != MESI_I
                             && s3_write_entries[w].tag[TAG_W-1:0] == s2_tag)
                            || (tag_write_install && install_entry.state != MESI_I
                                && install_entry.tag[TAG_W-1:0] == s2_tag));
      write_hit_s3[w] = tag_write_ways[w]
                        && ((tag_write_s3 && s3_write_entries[w].state != MESI_I
                             && s3_write_entries[w].tag[TAG_W-1:0] == s3_tag)
                            || (tag_write_install && install_entry.state != MESI_I
                                && install_entry.tag[TAG_W-1:0] == s3_tag));
      if (write_hit_s2[w]) write_way_s2 = write_way_s2 | WAY_W'(w);
      if (write_hit_s3[w]) write_way_s3 = write_way_s3 | WAY_W'(w);
    end
  end

  // a fill allocated in the cycle before reserves its way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_alloc_q <= 1'b0;
    end else begin
      fill_alloc_q <= fill_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    fill_alloc_set_q <= fill_alloc_line[BANK_W+:SET_W];
    fill_alloc_way_q <= fill_alloc_way;
  end

  // the pseudo-lru write of s3's output register reaches the op behind it here, as the bits
  // only steer the next touch
  assign s3_plru = (plru_write_valid && plru_write_set == s3_set) ? plru_write_bits : s3_plru_q;

  always_comb begin
    s3_reserved = s3_reserved_q;
    if (fill_alloc_q && fill_alloc_set_q == s3_set) begin
      s3_reserved[fill_alloc_way_q] = 1'b1;
    end
  end

  // s3 registers, patched by tag writes while the op waits; an s6 victim allocation under a
  // waiting op makes it replay. a tag error is kept through the patches, since the hits and the
  // victim came from a read with an error in it, and only the repair of a way that another
  // write replaced is withdrawn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_owner_stale <= 1'b0;
      s3_entry_stale <= 1'b0;
    end else if (s2_moves) begin
      s3_owner_stale <= s2_owner_stale;
      s3_entry_stale <= s2_entry_stale;
    end else if (victim_alloc_s6_valid
                 && (s3_victim_seen[victim_alloc_s6_index]
                     || victim_alloc_s6_line == s3_op.req.line)) begin
      s3_owner_stale <= 1'b1;
      s3_entry_stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_moves) begin
      s3_entries              <= s2_entries;
      s3_hits                 <= s2_hits;
      s3_hit                  <= s2_hit;
      s3_hit_way              <= s2_hit_way;
      s3_hit_entry            <= s2_hit_entry;
      s3_victim_valid         <= s2_victim_valid;
      s3_victim_way           <= s2_victim_way;
      s3_victim_busy          <= !s2_victim_valid && s2_reserved != '1;
      s3_victim_entry         <= s2_entries[s2_victim_way];
      s3_plru_q               <= s2_plru;
      s3_reserved_q           <= s2_reserved;
      s3_owner_found          <= s2_owner_found;
      s3_owner                <= s2_owner;
      s3_fill_snoop_found     <= s2_fill_snoop_found;
      s3_fill_snoop_index     <= s2_fill_snoop_index;
      s3_victim_snoop_found   <= s2_victim_snoop_found;
      s3_victim_snoop_index   <= s2_victim_snoop_index;
      s3_fill_seen            <= s2_fill_seen;
      s3_fill_seen_draining   <= s2_fill_seen_draining;
      s3_fill_seen_settled    <= s2_fill_seen_settled;
      s3_victim_seen          <= s2_victim_seen;
      s3_victim_seen_draining <= s2_victim_seen_draining;
      s3_victim_seen_acked    <= s2_victim_seen_acked;
      s3_held_line            <= s2_held_line;
      s3_error                <= s2_error;
      s3_error_repair         <= s2_error;
      s3_repair_ways          <= s2_error_ways;
      s3_repair_entries       <= s2_repair_entries;
      s3_error_ue_ways        <= s2_error_ue_ways;
      s3_error_uncorrectable  <= s2_error_uncorrectable;
      s3_error_way            <= s2_error_way;
      s3_error_entry          <= s2_error_entry;
      s3_error_syndrome       <= s2_error_syndrome;
      if (write_s2) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (tag_write_ways[w]) begin
            s3_entries[w]     <= tag_write_entries[w];
            s3_hits[w]        <= write_hit_s2[w];
            s3_repair_ways[w] <= 1'b0;
            if (s2_error_way == WAY_W'(w)) s3_error_repair <= 1'b0;
          end
        end
        if (write_hit_s2 != '0) begin
          s3_hit       <= 1'b1;
          s3_hit_way   <= write_way_s2;
          s3_hit_entry <= tag_write_entries[write_way_s2];
        end else if (tag_write_ways[s2_hit_way]) begin
          s3_hit <= 1'b0;
        end
        if (tag_write_ways[s2_victim_way]) s3_victim_entry <= tag_write_entries[s2_victim_way];
      end
      if (plru_write_valid && plru_write_set == s2_set) s3_plru_q <= plru_write_bits;
    end else begin
      if (write_s3) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (tag_write_ways[w]) begin
            s3_entries[w]     <= tag_write_entries[w];
            s3_hits[w]        <= write_hit_s3[w];
            s3_repair_ways[w] <= 1'b0;
            if (s3_error_way == WAY_W'(w)) s3_error_repair <= 1'b0;
          end
        end
        if (write_hit_s3 != '0) begin
          s3_hit       <= 1'b1;
          s3_hit_way   <= write_way_s3;
          s3_hit_entry <= tag_write_entries[write_way_s3];
        end else if (tag_write_ways[s3_hit_way]) begin
          s3_hit <= 1'b0;
        end
        if (tag_write_ways[s3_victim_way]) s3_victim_entry <= tag_write_entries[s3_victim_way];
      end
      s3_reserved_q <= s3_reserved;
      s3_plru_q     <= s3_plru;
    end
  end

endmodule
