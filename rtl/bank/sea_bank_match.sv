module sea_bank_match
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned SETS   = 256,
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned BANKS  = 4,
    parameter  int unsigned FILLS  = 10,
    parameter  int unsigned MSHRS  = 8,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned FILL_W = $clog2(FILLS),
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = $clog2(WAYS),
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic     s2_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the line, the source and a snoop's grant tag are read
    input pipe_op_t s2_op,
    // verilator lint_on UNUSEDSIGNAL
    // the op is a flip's line operation, from the registered flag of its wait entry
    input logic     s2_flip_op,

    // registered owner tables
    input logic [           FILLS-1:0]                  fill_valid,
    input logic [           FILLS-1:0]                  fill_settled,
    input logic [           FILLS-1:0]                  fill_draining,
    input logic [           FILLS-1:0][LINE_ADDR_W-1:0] fill_line,
    input logic [           FILLS-1:0][      WAY_W-1:0] fill_way,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_valid,
    input logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_line,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_draining,
    input logic [VICTIMS_PER_BANK-1:0]                  victim_acked,
    input logic [           MSHRS-1:0]                  mshr_valid,
    input logic [           MSHRS-1:0][ FILL_IDX_W-1:0] mshr_fill,

    // entries s3 and s6 allocate in this cycle
    input logic                    fill_alloc_valid,
    input logic [  FILL_IDX_W-1:0] fill_alloc_index,
    input logic [ LINE_ADDR_W-1:0] fill_alloc_line,
    input logic                    victim_alloc_s3_valid,
    input logic [VICTIM_IDX_W-1:0] victim_alloc_s3_index,
    input logic [ LINE_ADDR_W-1:0] victim_alloc_s3_line,
    input logic                    victim_alloc_s6_valid,
    input logic [VICTIM_IDX_W-1:0] victim_alloc_s6_index,
    input logic [ LINE_ADDR_W-1:0] victim_alloc_s6_line,

    output logic   [           FILLS-1:0] fill_pin,
    output logic   [VICTIMS_PER_BANK-1:0] victim_pin,
    output logic   [            WAYS-1:0] s2_reserved,
    output logic                          s2_held_line,
    output logic                          s2_owner_found,
    output owner_t                        s2_owner,
    output logic                          s2_fill_snoop_found,
    output logic   [      FILL_IDX_W-1:0] s2_fill_snoop_index,
    output logic                          s2_victim_snoop_found,
    output logic   [    VICTIM_IDX_W-1:0] s2_victim_snoop_index,
    output logic   [           FILLS-1:0] s2_fill_seen,
    output logic   [           FILLS-1:0] s2_fill_seen_draining,
    output logic   [           FILLS-1:0] s2_fill_seen_settled,
    output logic   [VICTIMS_PER_BANK-1:0] s2_victim_seen,
    output logic   [VICTIMS_PER_BANK-1:0] s2_victim_seen_draining,
    output logic   [VICTIMS_PER_BANK-1:0] s2_victim_seen_acked,
    output logic                          s2_owner_stale,
    output logic                          s2_entry_stale
);

  logic   [           SET_W-1:0] s2_set;
  logic   [           FILLS-1:0] s2_fill_match;
  logic   [VICTIMS_PER_BANK-1:0] s2_victim_match;
  logic                          s2_draining_first;
  logic                          table_found;
  owner_t                        table_owner;
  logic                          table_fill_snoop;
  logic   [          FILL_W-1:0] table_fill_snoop_index;
  logic                          table_victim_snoop;
  logic   [    VICTIM_IDX_W-1:0] table_victim_snoop_index;
  logic                          fill_new;
  logic                          victim_new_s3;
  logic                          victim_new_s6;

  assign s2_set = s2_op.req.line[BANK_W+:SET_W];

  // s2 match against the registered fill, victim and mshr tables
  always_comb begin
    logic [MSHR_W-1:0] held;
    for (int unsigned f = 0; f < FILLS; f++) begin
      s2_fill_match[f] = fill_valid[f] && fill_line[f] == s2_op.req.line;
    end
    for (int unsigned v = 0; v < VICTIMS_PER_BANK; v++) begin
      s2_victim_match[v] = victim_valid[v] && victim_line[v] == s2_op.req.line;
    end
    // a way is reserved until its fill installs or gives up; a settled entry only keeps its
    // line's order, and its waiters may need that very way when they miss again
    s2_reserved = '0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (fill_valid[f] && !fill_settled[f] && fill_line[f][BANK_W+:SET_W] == s2_set) begin
        s2_reserved[fill_way[f]] = 1'b1;
      end
    end
    held = s2_op.snp.grant_tag.index[MSHR_W-1:0];
    s2_held_line = 32'(s2_op.snp.grant_tag.index) < MSHRS && mshr_valid[held]
                   && s2_fill_match[mshr_fill[held][FILL_W-1:0]];
  end

  assign fill_pin   = s2_valid ? s2_fill_match : '0;
  assign victim_pin = s2_valid ? s2_victim_match : '0;

  // owner in the tables: a re-entered op skips draining owners, others join a draining owner
  // first, fills before victims and the lowest index first. a flip's operation skips every
  // fill entry that has settled and every victim entry whose writeback is acknowledged, and so
  // passes their waiters, which may need an mshr that only the end of the flip frees
  always_comb begin
    logic [           FILLS-1:0] fill_candidates;
    logic [VICTIMS_PER_BANK-1:0] victim_candidates;
    s2_draining_first = s2_op.source != SRC_REENTRY && !s2_flip_op
                        && ((s2_fill_match & fill_draining) != '0
                            || (s2_victim_match & victim_draining) != '0);
    if (s2_flip_op) begin
      fill_candidates   = s2_fill_match & ~fill_settled;
      victim_candidates = s2_victim_match & ~victim_acked;
    end else if (s2_op.source == SRC_REENTRY) begin
      fill_candidates   = s2_fill_match & ~fill_draining;
      victim_candidates = s2_victim_match & ~victim_draining;
    end else if (s2_draining_first) begin
      fill_candidates   = s2_fill_match & fill_draining;
      victim_candidates = s2_victim_match & victim_draining;
    end else begin
      fill_candidates   = s2_fill_match;
      victim_candidates = s2_victim_match;
    end
    table_found = 1'b0;
    table_owner = '0;
    for (int v = VICTIMS_PER_BANK - 1; v >= 0; v--) begin
      if (victim_candidates[v]) begin
        table_found        = 1'b1;
        table_owner.victim = 1'b1;
        table_owner.index  = FILL_IDX_W'(v);
      end
    end
    for (int f = int'(FILLS) - 1; f >= 0; f--) begin
      if (fill_candidates[f]) begin
        table_found        = 1'b1;
        table_owner.victim = 1'b0;
        table_owner.index  = FILL_IDX_W'(f);
      end
    end

    // snoops see a fill entry until it has installed, and a victim entry until its writeback
    // is acknowledged
    table_fill_snoop       = 1'b0;
    table_fill_snoop_index = '0;
    for (int f = int'(FILLS) - 1; f >= 0; f--) begin
      if (s2_fill_match[f] && !fill_settled[f]) begin
        table_fill_snoop       = 1'b1;
        table_fill_snoop_index = FILL_W'(f);
      end
    end
    table_victim_snoop       = 1'b0;
    table_victim_snoop_index = '0;
    for (int v = VICTIMS_PER_BANK - 1; v >= 0; v--) begin
      if (s2_victim_match[v] && !victim_acked[v]) begin
        table_victim_snoop       = 1'b1;
        table_victim_snoop_index = VICTIM_IDX_W'(v);
      end
    end
  end

  // entries s3 and s6 allocate in this cycle reach the tables a cycle later
  assign fill_new      = fill_alloc_valid && fill_alloc_line == s2_op.req.line;
  assign victim_new_s3 = victim_alloc_s3_valid && victim_alloc_s3_line == s2_op.req.line;
  assign victim_new_s6 = victim_alloc_s6_valid && victim_alloc_s6_line == s2_op.req.line;

  // a new entry is joined only where the tables hold none; where the choice between the two
  // is not the draining one, s3 replays the op
  always_comb begin
    s2_owner_found = table_found;
    s2_owner = table_owner;
    s2_fill_snoop_found = table_fill_snoop;
    s2_fill_snoop_index = FILL_IDX_W'(table_fill_snoop_index);
    s2_victim_snoop_found = table_victim_snoop;
    s2_victim_snoop_index = table_victim_snoop_index;
    s2_fill_seen = s2_fill_match;
    s2_fill_seen_draining = s2_fill_match & fill_draining;
    s2_fill_seen_settled = s2_fill_match & fill_settled;
    s2_victim_seen = s2_victim_match;
    s2_victim_seen_draining = s2_victim_match & victim_draining;
    s2_victim_seen_acked = s2_victim_match & victim_acked;
    s2_entry_stale          = (fill_alloc_valid && !fill_new
                               && s2_fill_match[fill_alloc_index[FILL_W-1:0]])
                              || (victim_alloc_s3_valid && !victim_new_s3
                                  && s2_victim_match[victim_alloc_s3_index])
                              || (victim_alloc_s6_valid && !victim_new_s6
                                  && s2_victim_match[victim_alloc_s6_index]);
    s2_owner_stale = s2_entry_stale;
    if (table_found) begin
      if ((fill_new || victim_new_s3 || victim_new_s6) && !s2_draining_first) begin
        s2_owner_stale = 1'b1;
      end
    end else if (fill_new) begin
      s2_owner_found = 1'b1;
      s2_owner       = '{victim: 1'b0, index: fill_alloc_index};
    end else if (victim_new_s3) begin
      s2_owner_found = 1'b1;
      s2_owner       = '{victim: 1'b1, index: FILL_IDX_W'(victim_alloc_s3_index)};
    end else if (victim_new_s6) begin
      s2_owner_found = 1'b1;
      s2_owner       = '{victim: 1'b1, index: FILL_IDX_W'(victim_alloc_s6_index)};
    end
    if (!table_fill_snoop && fill_new) begin
      s2_fill_snoop_found = 1'b1;
      s2_fill_snoop_index = fill_alloc_index;
    end
    if (!table_victim_snoop && victim_new_s3) begin
      s2_victim_snoop_found = 1'b1;
      s2_victim_snoop_index = victim_alloc_s3_index;
    end else if (!table_victim_snoop && victim_new_s6) begin
      s2_victim_snoop_found = 1'b1;
      s2_victim_snoop_index = victim_alloc_s6_index;
    end
    if (fill_new) begin
      s2_fill_seen[fill_alloc_index[FILL_W-1:0]]          = 1'b1;
      s2_fill_seen_draining[fill_alloc_index[FILL_W-1:0]] = 1'b0;
      s2_fill_seen_settled[fill_alloc_index[FILL_W-1:0]]  = 1'b0;
    end
    if (victim_new_s3) begin
      s2_victim_seen[victim_alloc_s3_index]          = 1'b1;
      s2_victim_seen_draining[victim_alloc_s3_index] = 1'b0;
      s2_victim_seen_acked[victim_alloc_s3_index]    = 1'b0;
    end
    if (victim_new_s6) begin
      s2_victim_seen[victim_alloc_s6_index]          = 1'b1;
      s2_victim_seen_draining[victim_alloc_s6_index] = 1'b0;
      s2_victim_seen_acked[victim_alloc_s6_index]    = 1'b0;
    end
  end

endmodule
