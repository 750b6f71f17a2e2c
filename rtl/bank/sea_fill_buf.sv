module sea_fill_buf
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned BANK_INDEX = 0,
    parameter  int unsigned FILLS      = 10,
    parameter  int unsigned SETS       = 256,
    parameter  int unsigned WAYS       = 8,
    parameter  int unsigned BANKS      = 4,
    localparam int unsigned WAY_W      = $clog2(WAYS),
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned BANK_W     = $clog2(BANKS)
) (
    // verilator lint_off UNUSEDSIGNAL
    // index ports are as wide as the largest configuration needs
    input logic clk,
    input logic rst_n,

    // allocation by s3
    input  logic                   alloc_valid,
    // a free entry, or a draining one taken again by the head of its own list
    input  logic [ FILL_IDX_W-1:0] alloc_target,
    input  logic [LINE_ADDR_W-1:0] alloc_line,
    input  logic [      WAY_W-1:0] alloc_way,
    input  logic                   alloc_upgrade,
    output logic                   alloc_available,
    output logic [ FILL_IDX_W-1:0] alloc_index,

    // from the mshr slice
    input logic                   grant_valid,
    input logic  [FILL_IDX_W-1:0] grant_fill,
    input mesi_e                  grant_state,
    input logic  [     FILLS-1:0] done_fills,
    input logic                   beat_valid,
    input logic  [FILL_IDX_W-1:0] beat_fill,
    input logic                   beat_index,
    input logic  [    BEAT_W-1:0] beat_data,
    input logic                   beat_poison,
    input logic                   retry_valid,
    input logic  [FILL_IDX_W-1:0] retry_fill,

    // shared copy of an upgrading line, from s6
    input  logic                  copy_valid,
    input  logic [FILL_IDX_W-1:0] copy_index,
    input  logic [    LINE_W-1:0] copy_data,
    input  logic                  copy_poison,
    output logic                  copy_busy,

    // snoop actions decided in s3
    input logic                      park_valid,
    input logic     [FILL_IDX_W-1:0] park_index,
    input h2d_snp_t                  park_snoop,
    input logic                      lost_valid,
    input logic     [FILL_IDX_W-1:0] lost_index,

    // a snoop released by retry goes back through the pipeline
    output logic     release_valid,
    output h2d_snp_t release_snoop,
    input  logic     release_take,

    // wait list of the entry being filled
    output logic       [  FILL_IDX_W:0] peek_owner,
    output logic       [  FILL_IDX_W:0] peek_next_owner,
    // the list read instead when the last waiter of the active list is performed
    output logic       [  FILL_IDX_W:0] peek_pick_owner,
    input  logic                        peek_valid,
    // the head is the last waiter of the list
    input  logic                        peek_last,
    input  logic       [WAIT_IDX_W-1:0] peek_index,
    input  pipe_req_t                   peek_req,
    // the head's request fields, read from the wait buffer a cycle ahead. after a change of the
    // head that the fill path did not cause they come a cycle late
    input  logic                        peek_req_valid,
    // the head's wide fields, present when the wait buffer read them for the fill path
    input  wait_data_t                  peek_data,
    input  logic                        peek_data_valid,
    output logic                        engine_busy,
    output logic                        pop,
    output logic                        free_valid,
    output logic       [WAIT_IDX_W-1:0] free_index,

    output logic                     rsp_valid,
    output rsp_head_t                rsp,
    output logic        [LINE_W-1:0] rsp_data,
    input  logic                     rsp_ready,
    output logic                     rsp_waiting,
    output logic                     snoop_valid,
    output snoop_head_t              snoop_rsp,
    output logic        [LINE_W-1:0] snoop_data,
    input  logic                     snoop_ready,
    output logic                     snoop_waiting,
    output logic                     err_valid,
    output err_report_t              err,

    // install through the tag write port and the data array
    output logic                        install_valid,
    output logic       [FILL_IDX_W-1:0] install_index,
    output logic       [     SET_W-1:0] install_set,
    output logic       [     WAY_W-1:0] install_way,
    output tag_entry_t                  install_entry,
    output logic       [    LINE_W-1:0] install_data,
    input  logic                        install_grant,

    // draining and release
    input  logic   [           FILLS-1:0]                  list_nonempty,
    // lists that take an entry in this cycle, seen at the head a cycle later
    input  logic   [           FILLS-1:0]                  list_arrival,
    input  logic                                           reentry_busy,
    input  owner_t                                         reentry_origin,
    input  logic   [VICTIMS_PER_BANK-1:0]                  victim_draining,
    input  logic   [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_lines,
    output logic                                           drain_start,

    output logic [FILLS-1:0]                  entry_valid,
    output logic [FILLS-1:0][LINE_ADDR_W-1:0] entry_line,
    output logic [FILLS-1:0][      WAY_W-1:0] entry_way,
    output logic [FILLS-1:0]                  entry_granted,
    output logic [FILLS-1:0]                  entry_draining,
    output logic [FILLS-1:0]                  entry_upgrade,
    output logic [FILLS-1:0]                  entry_local_ready,
    output logic [FILLS-1:0]                  entry_copy_lost,
    output logic [FILLS-1:0]                  entry_settled,
    output logic [FILLS-1:0]                  entry_parked,
    // the line came, or comes, under device bias
    output logic [FILLS-1:0]                  entry_device_bias,
    output logic                              entry_released,

    // an entry allocated by a prefetch or probe that no demand has joined installs its line
    // marked prefetched
    input logic [FILLS-1:0]                  entry_prefetch,
    input logic [FILLS-1:0]                  entry_pf_src,
    input logic [FILLS-1:0][STREAM_ID_W-1:0] entry_pf_stream,
    // verilator lint_on UNUSEDSIGNAL

    // owner of the line a grant brings, device for device memory fills
    input owner_e grant_owner
);

  typedef enum logic [1:0] {
    FILL_WAIT  = 2'd0,
    FILL_READY = 2'd1,
    FILL_HOLD  = 2'd2,
    FILL_DRAIN = 2'd3
  } fill_phase_e;

  localparam int unsigned F = FILLS;

  // a parked snoop is of the entry's own line and is released without its grant tag
  typedef struct packed {
    h2d_snp_op_e         op;
    logic [SNP_ID_W-1:0] id;
  } parked_snoop_t;
  localparam int unsigned INDEX_W = $clog2(F);

  logic          [      F-1:0]                  valid_q;
  fill_phase_e                                  phase_q          [F];
  logic          [      F-1:0][LINE_ADDR_W-1:0] line_q;
  logic          [      F-1:0][      WAY_W-1:0] way_q;
  logic          [      F-1:0]                  upgrade_q;
  logic          [      F-1:0]                  local_ready_q;
  logic          [      F-1:0]                  copy_lost_q;
  logic          [      F-1:0]                  granted_q;
  mesi_e                                        state_q          [F];
  owner_e                                       owner_q          [F];
  logic          [      F-1:0][            1:0] poison_q;
  logic          [        1:0][     BEAT_W-1:0] ram_data;
  logic          [        1:0]                  ram_write;
  logic          [        1:0]                  copy_write;
  logic          [        1:0][    INDEX_W-1:0] ram_write_index;
  logic          [        1:0][     BEAT_W-1:0] ram_write_data;
  logic                                         ram_read;
  logic          [INDEX_W-1:0]                  ram_read_index;
  logic          [ LINE_W-1:0]                  work_q;
  logic                                         loaded_q;
  logic                                         copy_q;
  logic          [INDEX_W-1:0]                  copy_index_q;
  logic          [ LINE_W-1:0]                  copy_data_q;
  logic          [        1:0]                  copy_left_q;
  logic          [      F-1:0]                  performed_q;
  logic          [      F-1:0]                  unsatisfied_q;
  logic          [      F-1:0]                  parked_q;
  logic          [      F-1:0]                  release_q;
  parked_snoop_t                                snoop_q          [F];

  logic                                         active_q;
  logic          [INDEX_W-1:0]                  active_index_q;
  logic                                         pick_valid;
  logic          [      F-1:0]                  pick_ready;
  logic                                         pick_read;
  logic                                         pick_first_valid;
  logic          [INDEX_W-1:0]                  pick_first;
  logic                                         pick_other_valid;
  logic          [INDEX_W-1:0]                  pick_other;
  logic                                         pick_taken;
  logic          [INDEX_W-1:0]                  release_index;
  logic          [INDEX_W-1:0]                  pick_index;

  mesi_e                                        active_state;
  logic                                         active_poison;
  logic          [ LINE_W-1:0]                  active_data;
  logic                                         head_satisfied;
  logic                                         do_snoop;
  logic                                         do_perform;
  logic                                         do_unsatisfied;
  logic                                         do_finish;
  logic                                         park_active;
  logic                                         head_amo;
  logic                                         amo_capture;
  logic                                         amo_ready_q;
  logic          [       63:0]                  amo_old_q;
  logic          [       63:0]                  amo_operand_q;
  logic          [       63:0]                  amo_compare_q;
  wait_data_t                                   alu_payload;
  logic                                         finish_drain;
  logic          [ LINE_W-1:0]                  alu_line;
  logic          [ LINE_W-1:0]                  alu_old;
  mesi_e                                        snoop_next_state;

  logic          [      F-1:0]                  parked_ready;
  logic                                         yield;
  logic          [        1:0]                  save_write;
  logic          [        1:0]                  saved_q;
  logic                                         yield_done;

  logic                                         install_idle;
  logic                                         install_want;
  logic                                         install_last;
  mesi_e                                        install_state;
  mesi_e                                        offer_state;
  logic          [ LINE_W-1:0]                  install_line;
  logic          [ LINE_W-1:0]                  install_data_q;
  logic          [INDEX_W-1:0]                  offer_index_q;
  logic          [INDEX_W-1:0]                  offer_entry;
  logic                                         detached_q;
  logic                                         offer_busy;
  logic                                         offer_new;
  logic                                         offer_cancel;
  logic                                         handoff;
  logic                                         attached_grant;
  logic                                         detached_grant;
  logic                                         lost_active;
  logic                                         arrival_active;
  logic                                         finish_valid;
  logic          [INDEX_W-1:0]                  finish_index;
  logic                                         restore_q;
  logic          [        1:0]                  restore_left_q;
  logic          [        1:0]                  restore_write;
  logic                                         install_offer_q;
  logic                                         hold_valid;
  logic          [INDEX_W-1:0]                  hold_index;
  logic                                         hold_blocked;
  logic                                         hold_release;
  logic          [      F-1:0]                  release_now;

  function automatic logic line_draining(
      input logic [LINE_ADDR_W-1:0] line, input logic [F-1:0] fill_valid,
      input fill_phase_e fill_phase[F], input logic [F-1:0][LINE_ADDR_W-1:0] fill_line,
      input logic [VICTIMS_PER_BANK-1:0] victim_drain,
      input logic [VICTIMS_PER_BANK-1:0][LINE_ADDR_W-1:0] victim_line);
    logic found;
    found = 1'b0;
    for (int unsigned f = 0; f < F; f++) begin
      if (fill_valid[f] && fill_phase[f] == FILL_DRAIN && fill_line[f] == line) found = 1'b1;
    end
    for (int unsigned v = 0; v < VICTIMS_PER_BANK; v++) begin
      if (victim_drain[v] && victim_line[v] == line) found = 1'b1;
    end
    return found;
  endfunction

  // free entry chosen a cycle ahead: the lowest free one, or the lowest other one when this
  // cycle allocates the one chosen. an entry freed in this cycle is chosen from the next
  always_comb begin
    logic [F-1:0] others;
    others = ~valid_q;
    others[alloc_index[INDEX_W-1:0]] = 1'b0;
    pick_first_valid = 1'b0;
    pick_first = '0;
    pick_other_valid = 1'b0;
    pick_other = '0;
    for (int f = int'(F) - 1; f >= 0; f--) begin
      if (!valid_q[f]) begin
        pick_first_valid = 1'b1;
        pick_first       = INDEX_W'(f);
      end
      if (others[f]) begin
        pick_other_valid = 1'b1;
        pick_other       = INDEX_W'(f);
      end
    end
  end

  assign pick_taken = alloc_valid && alloc_target == alloc_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_available <= 1'b0;
      alloc_index     <= '0;
    end else begin
      alloc_available <= pick_taken ? pick_other_valid : pick_first_valid;
      alloc_index     <= FILL_IDX_W'(pick_taken ? pick_other : pick_first);
    end
  end

  // engine: one entry at a time, one waiter a cycle; an entry with a parked snoop goes first,
  // so a burst of grants does not push the snoop past its bound. an entry whose install is
  // offered or whose line goes back to the ram waits outside the pick
  always_comb begin
    for (int unsigned f = 0; f < F; f++) begin
      pick_ready[f] = valid_q[f] && phase_q[f] == FILL_READY
                      && !(active_q && active_index_q == INDEX_W'(f))
                      && !((install_offer_q || restore_q) && offer_index_q == INDEX_W'(f));
      parked_ready[f] = pick_ready[f] && parked_q[f];
    end
    pick_valid = 1'b0;
    pick_index = '0;
    for (int f = int'(F) - 1; f >= 0; f--) begin
      if (pick_ready[f]) begin
        pick_valid = 1'b1;
        pick_index = INDEX_W'(f);
      end
    end
    for (int f = int'(F) - 1; f >= 0; f--) begin
      if (pick_ready[f] && parked_q[f]) pick_index = INDEX_W'(f);
    end
  end

  assign engine_busy = active_q || pick_valid;
  assign active_state = state_q[active_index_q];
  assign active_poison = |poison_q[active_index_q];
  assign active_data = loaded_q ? work_q : ram_data;
  assign peek_owner = (FILL_IDX_W + 1)'(active_index_q);

  // the next entry's line is read whenever the active list may end in this cycle. the active
  // line is in the working register by then, so a read that goes unused costs nothing
  assign pick_read = pick_valid && (!active_q || install_idle
                                    || (peek_valid && peek_last
                                        && !unsatisfied_q[active_index_q]));
  assign peek_next_owner = (FILL_IDX_W + 1)'((!active_q || install_idle) ? pick_index
                                                                         : active_index_q);
  assign peek_pick_owner = (FILL_IDX_W + 1)'(pick_index);

  // line data in two half-line rams; grant beats take the write port of their half, and an
  // upgrade's shared copy fills the ports the beats leave free
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      ram_write[h]       = 1'b0;
      copy_write[h]      = 1'b0;
      ram_write_index[h] = beat_fill[INDEX_W-1:0];
      ram_write_data[h]  = beat_data;
      if (beat_valid && beat_index == 1'(h)) begin
        ram_write[h] = 1'b1;
      end else if (save_write[h]) begin
        ram_write[h]       = 1'b1;
        ram_write_index[h] = active_index_q;
        ram_write_data[h]  = active_data[h*BEAT_W+:BEAT_W];
      end else if (restore_write[h]) begin
        ram_write[h]       = 1'b1;
        ram_write_index[h] = offer_index_q;
        ram_write_data[h]  = install_data_q[h*BEAT_W+:BEAT_W];
      end else if (copy_q && copy_left_q[h]) begin
        ram_write[h]       = 1'b1;
        copy_write[h]      = 1'b1;
        ram_write_index[h] = copy_index_q;
        ram_write_data[h]  = copy_data_q[h*BEAT_W+:BEAT_W];
      end
    end
  end

  // the entry taken up next is read once; its waiters then work on a register copy
  assign ram_read       = pick_read;
  assign ram_read_index = pick_index;

  for (genvar h = 0; h < 2; h++) begin : g_half
    sea_ram_1r1w #(
        .DEPTH(F),
        .WIDTH(BEAT_W),
        .FLOP_BITS(RAM_FLOP_BITS_MAX)
    ) u_ram (
        .clk          (clk),
        .read_enable  (ram_read),
        .read_address (ram_read_index),
        .read_data    (ram_data[h]),
        .write_enable (ram_write[h]),
        .write_address(ram_write_index[h]),
        .write_data   (ram_write_data[h])
    );
  end

  assign copy_busy = copy_q;

  // a line operation is never performed here; it and the waiters behind it re-enter after the
  // install and meet the line in the cache
  always_comb begin
    if (peek_req.op inside {REQ_LOAD, REQ_PREFETCH, REQ_PROBE}) begin
      head_satisfied = active_state != MESI_I;
    end else if (is_line_op(peek_req.op)) begin
      head_satisfied = 1'b0;
    end else begin
      head_satisfied = active_state == MESI_E || active_state == MESI_M;
    end
  end

  sea_amo_alu u_alu (
      .req        (peek_req),
      .payload    (alu_payload),
      .line_in    (active_data),
      .old_operand(amo_old_q),
      .operand    (amo_operand_q),
      .line_out   (alu_line),
      .old_value  (alu_old)
  );

  // an atomic waiter takes two cycles: its operands are selected into registers, then added;
  // after the first it no longer needs the wait buffer's read port
  assign head_amo = peek_req.op == REQ_AMO;

  always_comb begin
    alu_payload             = peek_data;
    alu_payload.amo_compare = amo_compare_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) amo_ready_q <= 1'b0;
    else amo_ready_q <= amo_capture;
  end

  always_ff @(posedge clk) begin
    if (amo_capture) begin
      amo_old_q     <= amo_operand(active_data, peek_req.amo_wide, peek_req.amo_offset[5:2]);
      amo_operand_q <= amo_operand(peek_data.data, peek_req.amo_wide, peek_req.amo_offset[5:2]);
      amo_compare_q <= peek_data.amo_compare;
    end
  end

  // a snoop parking in the entry this cycle keeps it from finishing; an install holds s3, so
  // no snoop parks in the cycle of an install
  assign park_active = park_valid && park_index[INDEX_W-1:0] == active_index_q;

  // another entry with a parked snoop takes the engine from a list with waiters still to
  // perform. the working line goes back to the ram, each half in a cycle where no beat
  // writes it, and the list resumes later where it stopped
  assign yield = active_q && !parked_q[active_index_q] && !amo_ready_q && peek_valid
                 && !unsatisfied_q[active_index_q]
                 && (parked_ready & ~(F'(1) << active_index_q)) != '0;
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      save_write[h] = yield && !saved_q[h] && !(beat_valid && beat_index == 1'(h));
      restore_write[h] = restore_q && restore_left_q[h] && !(beat_valid && beat_index == 1'(h))
                         && !save_write[h];
    end
  end
  assign yield_done = yield && (saved_q | save_write) == 2'b11;

  always_comb begin
    do_snoop       = 1'b0;
    do_perform     = 1'b0;
    do_unsatisfied = 1'b0;
    do_finish      = 1'b0;
    amo_capture    = 1'b0;
    rsp_waiting    = 1'b0;
    snoop_waiting  = 1'b0;
    if (active_q && !yield) begin
      if (parked_q[active_index_q]
          && (performed_q[active_index_q] || !peek_valid || unsatisfied_q[active_index_q]
              || (peek_req_valid && !head_satisfied))) begin
        do_snoop      = snoop_ready;
        snoop_waiting = !snoop_ready;
      end else if (peek_valid && !unsatisfied_q[active_index_q]) begin
        if (!peek_req_valid) do_perform = 1'b0;
        else if (!head_satisfied) do_unsatisfied = 1'b1;
        else if (head_amo && !amo_ready_q) amo_capture = peek_data_valid;
        else if (peek_req.op == REQ_STORE && !peek_data_valid) do_perform = 1'b0;
        else begin
          do_perform  = rsp_ready;
          rsp_waiting = !rsp_ready;
        end
      end else if ((active_state == MESI_I && !park_active && !detached_grant)
                   || attached_grant) begin
        do_finish = 1'b1;
      end
    end
  end

  // one entry finishes a cycle, the active one or the one whose install left the engine. a
  // line finishes into drain only while no other owner of it drains
  assign finish_valid = do_finish || detached_grant;
  assign finish_index = detached_grant ? offer_index_q : active_index_q;
  assign finish_drain = !line_draining(
      line_q[finish_index], valid_q, phase_q, line_q, victim_draining, victim_lines
  );

  always_comb begin
    hold_valid = 1'b0;
    hold_index = '0;
    for (int f = int'(F) - 1; f >= 0; f--) begin
      if (valid_q[f] && phase_q[f] == FILL_HOLD) begin
        hold_valid = 1'b1;
        hold_index = INDEX_W'(f);
      end
    end
    hold_blocked =
        line_draining(line_q[hold_index], valid_q, phase_q, line_q, victim_draining, victim_lines);
  end

  assign hold_release = hold_valid && !hold_blocked && !finish_valid;
  assign drain_start = (finish_valid && finish_drain) || hold_release;

  // install request, offered from registers so that the active entry's muxes and the wait
  // list heads stay off the array slot, the tag write port and the s3 hold. an idle entry, or
  // one performing its last waiter, offers its install in the next cycle unless it is granted
  // now, or a snoop parks, its copy is lost or a waiter joins its list in this cycle
  assign install_idle = active_q && !parked_q[active_index_q]
                        && !(peek_valid && !unsatisfied_q[active_index_q]);
  assign install_last = do_perform && peek_last && !parked_q[active_index_q];
  assign install_want = (install_idle || install_last) && install_state != MESI_I;
  assign install_valid = install_offer_q;
  assign install_index = FILL_IDX_W'(offer_index_q);

  assign lost_active = lost_valid && lost_index[INDEX_W-1:0] == active_index_q;
  assign arrival_active = list_arrival[active_index_q] && !unsatisfied_q[active_index_q];
  assign attached_grant = install_grant && !detached_q;
  assign detached_grant = install_grant && detached_q;

  // an offered entry hands the engine to the next ready entry and installs from the offer
  // registers. until that install is granted, or while a cancelled one writes its line back,
  // no other entry offers. a waiter that joins a handed-off entry re-enters after the install,
  // but a snoop that parks in it or the loss of its copy cancels the offer, and the line goes
  // back to the ram before the entry can be picked again
  assign offer_busy = (install_offer_q && detached_q && !install_grant) || restore_q;
  assign offer_new = active_q && install_want && !offer_busy && !attached_grant && !park_active
                     && !lost_active && !arrival_active;
  assign handoff = offer_new && pick_valid;
  assign offer_cancel = install_offer_q && detached_q && !install_grant
                        && ((park_valid && park_index[INDEX_W-1:0] == offer_index_q)
                            || (lost_valid && lost_index[INDEX_W-1:0] == offer_index_q));
  assign offer_entry = offer_new ? active_index_q : offer_index_q;

  // state and line after this cycle's perform
  always_comb begin
    install_state = active_state;
    install_line  = active_data;
    if (do_perform && peek_req.op inside {REQ_STORE, REQ_AMO} && !active_poison) begin
      install_state = MESI_M;
      install_line  = alu_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_offer_q <= 1'b0;
      detached_q      <= 1'b0;
      restore_q       <= 1'b0;
      restore_left_q  <= '0;
    end else begin
      install_offer_q <= offer_new
                         || (install_offer_q && detached_q && !install_grant && !offer_cancel);
      detached_q <= offer_new ? handoff
                              : detached_q && install_offer_q && !install_grant && !offer_cancel;
      if (offer_cancel) begin
        restore_q      <= 1'b1;
        restore_left_q <= '1;
      end else if (restore_q) begin
        restore_left_q <= restore_left_q & ~restore_write;
        if ((restore_left_q & ~restore_write) == '0) restore_q <= 1'b0;
      end
    end
  end

  // a prefetch or probe takes its line shared only, so a host E grant to an entry that no
  // demand joined installs S. E from device memory under device bias stays
  always_comb begin
    offer_state = offer_new ? install_state : state_q[offer_index_q];
    if (entry_prefetch[offer_entry] && owner_q[offer_entry] == OWNER_HOST
        && offer_state == MESI_E) begin
      offer_state = MESI_S;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_new) begin
      offer_index_q  <= active_index_q;
      install_data_q <= install_line;
    end
    install_set              <= line_q[offer_entry][BANK_W+:SET_W];
    install_way              <= way_q[offer_entry];
    install_entry            <= '0;
    install_entry.tag        <= TAG_MAX_W'(line_q[offer_entry] >> (SET_W + BANK_W));
    install_entry.state      <= offer_state;
    install_entry.owner      <= owner_q[offer_entry];
    install_entry.poison     <= |poison_q[offer_entry];
    install_entry.prefetched <= entry_prefetch[offer_entry];
    install_entry.pf_src     <= pf_src_e'(entry_pf_src[offer_entry]);
    install_entry.pf_stream  <= entry_pf_stream[offer_entry];
  end

  assign install_data = install_data_q;

  // waiter completion
  assign pop          = do_perform;
  assign free_valid   = do_perform;
  assign free_index   = peek_index;
  assign rsp_valid    = do_perform;
  always_comb begin
    rsp      = '0;
    rsp.port = peek_req.port;
    rsp.txn  = peek_req.txn;
    rsp.resp = active_poison ? RESP_SLVERR : RESP_OKAY;
    rsp_data = '0;
    unique case (peek_req.op)
      REQ_LOAD, REQ_PROBE: begin
        rsp.kind = RSP_KIND_READ;
        rsp_data = active_data;
      end
      REQ_AMO: begin
        rsp.kind = RSP_KIND_AMO;
        rsp_data = active_poison ? '0 : alu_old;
      end
      default: rsp.kind = RSP_KIND_WRITE;
    endcase
    rsp.beats = response_beats(peek_req, rsp.kind, rsp.resp);
  end

  assign err_valid = do_perform && active_poison;
  always_comb begin
    err      = '0;
    err.kind = ERR_POISON;
    err.line = line_q[active_index_q];
    err.bank = BANK_IDX_W'(BANK_INDEX);
    err.set  = SET_IDX_W'(line_q[active_index_q][BANK_W+:SET_W]);
    err.way  = WAY_IDX_W'(way_q[active_index_q]);
  end

  // parked snoop answered from the fill buffer
  assign snoop_valid = do_snoop;
  always_comb begin
    snoop_rsp        = '0;
    snoop_rsp.id     = snoop_q[active_index_q].id;
    snoop_rsp.poison = active_poison;
    snoop_rsp.data   = active_state == MESI_M;
    snoop_data       = active_data;
    snoop_next_state = active_state;
    if (snoop_q[active_index_q].op == SNP_INV) begin
      snoop_rsp.op     = active_state == MESI_M ? SRSP_I_FWD_M : SRSP_I;
      snoop_next_state = MESI_I;
    end else begin
      unique case (active_state)
        MESI_M:  snoop_rsp.op = SRSP_S_FWD_M;
        MESI_I:  snoop_rsp.op = SRSP_I;
        default: snoop_rsp.op = SRSP_S;
      endcase
      if (active_state != MESI_I) snoop_next_state = MESI_S;
    end
  end

  // snoop released by retry, lowest entry first
  always_comb begin
    release_valid = 1'b0;
    release_index = '0;
    for (int f = int'(F) - 1; f >= 0; f--) begin
      if (valid_q[f] && release_q[f]) begin
        release_valid = 1'b1;
        release_index = INDEX_W'(f);
      end
    end
    release_snoop      = '0;
    release_snoop.op   = snoop_q[release_index].op;
    release_snoop.id   = snoop_q[release_index].id;
    release_snoop.line = line_q[release_index];
  end

  always_comb begin
    for (int unsigned f = 0; f < F; f++) begin
      release_now[f] = valid_q[f] && phase_q[f] == FILL_DRAIN && !list_nonempty[f]
                       && !(reentry_busy && !reentry_origin.victim
                            && reentry_origin.index == FILL_IDX_W'(f));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q        <= '0;
      local_ready_q  <= '0;
      copy_lost_q    <= '0;
      granted_q      <= '0;
      performed_q    <= '0;
      unsatisfied_q  <= '0;
      parked_q       <= '0;
      release_q      <= '0;
      active_q       <= 1'b0;
      active_index_q <= '0;
      saved_q        <= '0;
      loaded_q       <= 1'b0;
      copy_q         <= 1'b0;
      copy_left_q    <= '0;
      for (int unsigned f = 0; f < F; f++) begin
        phase_q[f] <= FILL_WAIT;
        state_q[f] <= MESI_I;
        owner_q[f] <= OWNER_HOST;
      end
    end else begin
      for (int unsigned f = 0; f < F; f++) begin
        if (release_now[f]) valid_q[f] <= 1'b0;
      end

      if (alloc_valid) begin
        valid_q[alloc_target[INDEX_W-1:0]]       <= 1'b1;
        phase_q[alloc_target[INDEX_W-1:0]]       <= FILL_WAIT;
        local_ready_q[alloc_target[INDEX_W-1:0]] <= !alloc_upgrade;
        copy_lost_q[alloc_target[INDEX_W-1:0]]   <= 1'b0;
        granted_q[alloc_target[INDEX_W-1:0]]     <= 1'b0;
        performed_q[alloc_target[INDEX_W-1:0]]   <= 1'b0;
        unsatisfied_q[alloc_target[INDEX_W-1:0]] <= 1'b0;
        parked_q[alloc_target[INDEX_W-1:0]]      <= 1'b0;
        release_q[alloc_target[INDEX_W-1:0]]     <= 1'b0;
        state_q[alloc_target[INDEX_W-1:0]]       <= alloc_upgrade ? MESI_S : MESI_I;
        owner_q[alloc_target[INDEX_W-1:0]]       <= OWNER_HOST;
      end

      if (copy_q && (copy_left_q & ~copy_write) == '0) begin
        local_ready_q[copy_index_q] <= 1'b1;
      end
      if (lost_valid) begin
        copy_lost_q[lost_index[INDEX_W-1:0]] <= 1'b1;
        state_q[lost_index[INDEX_W-1:0]]     <= MESI_I;
      end
      if (grant_valid) begin
        granted_q[grant_fill[INDEX_W-1:0]] <= 1'b1;
        state_q[grant_fill[INDEX_W-1:0]]   <= grant_state;
        owner_q[grant_fill[INDEX_W-1:0]]   <= grant_owner;
      end
      // a snoop meeting any part of a grant waits for the rest of it
      if (beat_valid) granted_q[beat_fill[INDEX_W-1:0]] <= 1'b1;
      for (int unsigned f = 0; f < F; f++) begin
        if (done_fills[f]) phase_q[f] <= FILL_READY;
      end

      if (park_valid) parked_q[park_index[INDEX_W-1:0]] <= 1'b1;
      // a retry in the cycle its snoop parks releases it as well
      if (retry_valid && (parked_q[retry_fill[INDEX_W-1:0]]
                          || (park_valid && park_index == retry_fill))) begin
        release_q[retry_fill[INDEX_W-1:0]] <= 1'b1;
      end
      if (release_take) begin
        release_q[release_index] <= 1'b0;
        parked_q[release_index]  <= 1'b0;
      end

      // one shared copy at a time; s3 holds further upgrades until it is written
      if (copy_valid) begin
        copy_q      <= 1'b1;
        copy_left_q <= '1;
      end else if (copy_q) begin
        copy_left_q <= copy_left_q & ~copy_write;
        if ((copy_left_q & ~copy_write) == '0) copy_q <= 1'b0;
      end

      // engine
      if (!active_q) begin
        loaded_q <= 1'b0;
        saved_q  <= '0;
        if (pick_valid) begin
          active_q       <= 1'b1;
          active_index_q <= pick_index;
        end
      end else begin
        loaded_q <= 1'b1;
        saved_q  <= saved_q | save_write;
        if (yield_done) active_q <= 1'b0;
        if (do_snoop) begin
          parked_q[active_index_q] <= 1'b0;
          state_q[active_index_q]  <= snoop_next_state;
        end
        if (do_perform) begin
          performed_q[active_index_q] <= 1'b1;
          if (peek_req.op inside {REQ_STORE, REQ_AMO} && !active_poison) begin
            state_q[active_index_q] <= MESI_M;
          end
        end
        if (do_unsatisfied) unsatisfied_q[active_index_q] <= 1'b1;
        // the next entry's line was read in this cycle
        if (do_finish || handoff) begin
          active_q       <= pick_valid;
          active_index_q <= pick_index;
          loaded_q       <= 1'b0;
          saved_q        <= '0;
        end
      end
      if (finish_valid) phase_q[finish_index] <= finish_drain ? FILL_DRAIN : FILL_HOLD;
      if (hold_release) phase_q[hold_index] <= FILL_DRAIN;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      line_q[alloc_target[INDEX_W-1:0]]    <= alloc_line;
      way_q[alloc_target[INDEX_W-1:0]]     <= alloc_way;
      upgrade_q[alloc_target[INDEX_W-1:0]] <= alloc_upgrade;
      poison_q[alloc_target[INDEX_W-1:0]]  <= '0;
    end
    if (copy_valid) begin
      copy_index_q                      <= copy_index[INDEX_W-1:0];
      copy_data_q                       <= copy_data;
      poison_q[copy_index[INDEX_W-1:0]] <= {2{copy_poison}};
    end
    if (beat_valid) poison_q[beat_fill[INDEX_W-1:0]][beat_index] <= beat_poison;
    if (park_valid) begin
      snoop_q[park_index[INDEX_W-1:0]].op <= park_snoop.op;
      snoop_q[park_index[INDEX_W-1:0]].id <= park_snoop.id;
    end
    if (active_q) begin
      work_q <= active_data;
      if (do_perform && peek_req.op inside {REQ_STORE, REQ_AMO} && !active_poison) begin
        work_q <= alu_line;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < F; f++) begin
      entry_draining[f] = valid_q[f] && phase_q[f] == FILL_DRAIN;
      entry_settled[f] = valid_q[f] && (phase_q[f] == FILL_DRAIN || phase_q[f] == FILL_HOLD);
      entry_device_bias[f] = valid_q[f] && owner_q[f] == OWNER_DEVICE;
    end
  end

  assign entry_valid       = valid_q;
  assign entry_parked      = parked_q;
  assign entry_line        = line_q;
  assign entry_way         = way_q;
  assign entry_granted     = granted_q;
  assign entry_upgrade     = upgrade_q;
  assign entry_local_ready = local_ready_q;
  assign entry_copy_lost   = copy_lost_q;
  assign entry_released    = release_now != '0;

endmodule
