module sea_devmem_host
  import sea_pkg::*;
  import sea_devmem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input window_t dev_window,

    // h2d REQ and HostWr data, sunk every cycle
    input  logic                      req_valid,
    input  h2d_req_t                  req,
    output logic                      req_free,
    input  logic                      wdata_valid,
    input  logic     [HOST_TAG_W-1:0] wdata_tag,
    input  logic                      wdata_beat,
    input  logic     [  BEAT_W/8-1:0] wdata_mask,
    // a beat that belongs to an open HostWr, the only ones stored
    output logic                      wdata_accept,

    // bias decision
    output logic                   lookup_valid,
    input  logic                   lookup_ready,
    output logic [LINE_ADDR_W-1:0] lookup_line,
    output logic [HOST_SLOT_W-1:0] lookup_slot,
    input  logic                   answer_valid,
    input  logic [HOST_SLOT_W-1:0] answer_slot,
    input  logic                   answer_park,
    input  logic                   flip_release,

    // reads and writes to device memory
    output logic                   read_valid,
    input  logic                   read_ready,
    output logic [LINE_ADDR_W-1:0] read_line,
    output logic [ HOST_TAG_W-1:0] read_tag,
    output logic [HOST_SLOT_W-1:0] read_slot,
    output logic                   read_outside,
    input  logic                   read_done,
    input  logic [HOST_SLOT_W-1:0] read_done_slot,
    output logic                   write_valid,
    input  logic                   write_ready,
    output logic [LINE_ADDR_W-1:0] write_line,
    output logic [ HOST_TAG_W-1:0] write_tag,
    output logic [HOST_SLOT_W-1:0] write_slot,
    input  logic                   write_done,
    input  logic [HOST_SLOT_W-1:0] write_done_slot,

    // d2h RSP, BiasGrantAck first
    input  logic     grant_ack_valid,
    output logic     grant_ack_ready,
    output logic     rsp_valid,
    input  logic     rsp_ready,
    output d2h_rsp_t rsp,

    // protocol errors: a request outside the window, host write data without its HostWr
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line,
    input  logic                   err_taken,
    // a stray beat found the count of waiting reports full
    output logic                   err_lost
);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_REPORT,
    SLOT_LOOKUP,
    SLOT_WAIT,
    SLOT_PARKED,
    SLOT_READY,
    SLOT_ISSUED,
    SLOT_ANSWER
  } slot_state_e;

  typedef struct packed {
    h2d_req_op_e            op;
    logic [HOST_TAG_W-1:0]  tag;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] offset;
    logic                   outside;
  } slot_t;

  slot_state_e state[HOST_SLOTS];
  slot_t slots[HOST_SLOTS];
  // depend[i][j]: slot j holds an earlier request to the line of slot i
  logic [HOST_SLOTS-1:0][HOST_SLOTS-1:0] depend;

  // input register
  logic in_valid;
  h2d_req_t in_req;
  logic [PAGE_W-1:0] in_page;
  logic in_outside;
  logic [HOST_SLOT_W-1:0] alloc_slot;
  logic alloc_found;
  logic alloc;

  // host write data seen, by tag
  logic [HOST_TAGS-1:0][BEATS_PER_LINE-1:0] beats_seen;
  logic [HOST_TAGS-1:0] mask_seen;

  // HostWr open by tag, and beats that match none
  localparam int unsigned STRAY_W = 4;
  logic [HOST_TAGS-1:0] write_open;
  logic write_arrives;
  logic stray_beat;
  logic [STRAY_W-1:0] stray_count;
  logic stray_report;
  logic stray_taken;

  // pickers
  logic [HOST_SLOTS-1:0] report_request;
  logic [HOST_SLOT_W-1:0] report_slot;
  logic [HOST_SLOTS-1:0] lookup_request;
  logic [HOST_SLOTS-1:0] lookup_grant;
  logic lookup_any;
  logic [HOST_SLOTS-1:0] read_request;
  logic [HOST_SLOTS-1:0] read_grant;
  logic read_any;
  logic [HOST_SLOTS-1:0] write_request;
  logic [HOST_SLOTS-1:0] write_grant;
  logic [HOST_SLOT_W-1:0] write_pick;
  logic write_any;
  logic write_skip;
  logic write_take;
  logic [HOST_SLOTS-1:0] answer_request;
  logic [HOST_SLOT_W-1:0] answer_pick;
  logic answer_any;

  // offers not yet taken, held on the same slot
  logic lookup_held;
  logic [HOST_SLOT_W-1:0] lookup_held_slot;
  logic [HOST_SLOTS-1:0] lookup_offer;
  logic read_held;
  logic [HOST_SLOT_W-1:0] read_held_slot;
  logic [HOST_SLOTS-1:0] read_offer;
  logic write_held;
  logic [HOST_SLOT_W-1:0] write_held_slot;
  logic [HOST_SLOTS-1:0] write_offer;

  // response register
  logic rsp_load;
  logic rsp_load_host;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      in_req <= req;
    end
  end

  // window check and slot allocation
  assign in_page = in_req.line[LINE_ADDR_W-1:LINE_ADDR_W-PAGE_W];
  assign in_outside = (in_page < dev_window.base) || (in_page >= dev_window.limit);

  always_comb begin
    alloc_slot  = '0;
    alloc_found = 1'b0;
    for (int s = HOST_SLOTS - 1; s >= 0; s--) begin
      if (state[s] == SLOT_FREE) begin
        alloc_slot  = HOST_SLOT_W'(s);
        alloc_found = 1'b1;
      end
    end
  end
  assign alloc = in_valid && alloc_found;

  always_ff @(posedge clk) begin
    if (alloc) begin
      slots[alloc_slot].op <= in_req.op;
      slots[alloc_slot].tag <= in_req.tag;
      slots[alloc_slot].line <= in_req.line;
      slots[alloc_slot].offset <= in_req.line - {dev_window.base, LINE_OFF_W'(0)};
      slots[alloc_slot].outside <= in_outside;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depend <= '0;
    end else begin
      for (int i = 0; i < HOST_SLOTS; i++) begin
        for (int j = 0; j < HOST_SLOTS; j++) begin
          if (rsp_load_host && HOST_SLOT_W'(j) == answer_pick) begin
            depend[i][j] <= 1'b0;
          end else if (alloc && HOST_SLOT_W'(i) == alloc_slot) begin
            depend[i][j] <= (state[j] != SLOT_FREE) && (slots[j].line == in_req.line);
          end
        end
      end
    end
  end

  // host write beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_seen <= '0;
      mask_seen  <= '0;
    end else begin
      if (rsp_load_host && slots[answer_pick].op == HREQ_WR) begin
        beats_seen[slots[answer_pick].tag] <= '0;
        mask_seen[slots[answer_pick].tag]  <= 1'b0;
      end
      if (wdata_accept) begin
        beats_seen[wdata_tag][wdata_beat] <= 1'b1;
        if (wdata_mask != '0) begin
          mask_seen[wdata_tag] <= 1'b1;
        end
      end
    end
  end

  // Data may come in the cycle of its HostWr, so the request at the input counts as open.
  assign write_arrives = req_valid && req.op == HREQ_WR && req.tag == wdata_tag;
  assign stray_beat = wdata_valid && ((!write_open[wdata_tag] && !write_arrives) ||
                                      beats_seen[wdata_tag][wdata_beat]);
  assign wdata_accept = wdata_valid && !stray_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= '0;
    end else begin
      if (rsp_load_host && slots[answer_pick].op == HREQ_WR) begin
        write_open[slots[answer_pick].tag] <= 1'b0;
      end
      if (req_valid && req.op == HREQ_WR) begin
        write_open[req.tag] <= 1'b1;
      end
    end
  end

  // stray beats wait for the error port, counted up to its limit
  always_ff @(posedge clk) begin
    if (!rst_n) err_lost <= 1'b0;
    else err_lost <= stray_beat && !stray_taken && stray_count == '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_count <= '0;
    end else if (stray_beat && !stray_taken) begin
      if (stray_count != '1) begin
        stray_count <= stray_count + 1'b1;
      end
    end else if (!stray_beat && stray_taken) begin
      stray_count <= stray_count - 1'b1;
    end
  end

  // requests ready to act
  always_comb begin
    for (int s = 0; s < HOST_SLOTS; s++) begin
      report_request[s] = (state[s] == SLOT_REPORT);
      lookup_request[s] = (state[s] == SLOT_LOOKUP);
      read_request[s] = (state[s] == SLOT_READY) && (depend[s] == '0) && (slots[s].op == HREQ_RD);
      write_request[s] = (state[s] == SLOT_READY) && (depend[s] == '0) &&
          (slots[s].op == HREQ_WR) && (beats_seen[slots[s].tag] == '1);
      answer_request[s] = (state[s] == SLOT_ANSWER);
    end
  end

  always_comb begin
    report_slot = '0;
    answer_pick = '0;
    answer_any  = 1'b0;
    for (int s = HOST_SLOTS - 1; s >= 0; s--) begin
      if (report_request[s]) begin
        report_slot = HOST_SLOT_W'(s);
      end
      if (answer_request[s]) begin
        answer_pick = HOST_SLOT_W'(s);
        answer_any  = 1'b1;
      end
    end
  end

  assign stray_report = (report_request == '0) && (stray_count != '0);
  assign stray_taken = stray_report && err_taken;
  assign err_valid = (report_request != '0) || stray_report;
  assign err_line = stray_report ? '0 : slots[report_slot].line;

  // an offer stays on its slot until taken, so no later request takes its place
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_held <= 1'b0;
      read_held   <= 1'b0;
      write_held  <= 1'b0;
    end else begin
      lookup_held <= lookup_valid && !lookup_ready;
      read_held   <= read_valid && !read_ready;
      write_held  <= write_valid && !write_ready;
    end
  end

  always_ff @(posedge clk) begin
    lookup_held_slot <= lookup_slot;
    read_held_slot   <= read_slot;
    write_held_slot  <= write_pick;
  end

  always_comb begin
    for (int s = 0; s < HOST_SLOTS; s++) begin
      lookup_offer[s] = lookup_held ? (lookup_held_slot == HOST_SLOT_W'(s)) : lookup_request[s];
      read_offer[s]   = read_held ? (read_held_slot == HOST_SLOT_W'(s)) : read_request[s];
      write_offer[s]  = write_held ? (write_held_slot == HOST_SLOT_W'(s)) : write_request[s];
    end
  end

  sea_rr_arb #(
      .N(HOST_SLOTS)
  ) u_lookup_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lookup_offer),
      .advance    (lookup_ready),
      .grant      (lookup_grant),
      .grant_index(lookup_slot),
      .grant_valid(lookup_any)
  );

  sea_rr_arb #(
      .N(HOST_SLOTS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_offer),
      .advance    (read_ready),
      .grant      (read_grant),
      .grant_index(read_slot),
      .grant_valid(read_any)
  );

  sea_rr_arb #(
      .N(HOST_SLOTS)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (write_offer),
      .advance    (write_take),
      .grant      (write_grant),
      .grant_index(write_pick),
      .grant_valid(write_any)
  );

  assign lookup_valid = lookup_any;
  assign lookup_line  = slots[lookup_slot].line;

  assign read_valid   = read_any;
  assign read_line    = slots[read_slot].offset;
  assign read_tag     = slots[read_slot].tag;
  assign read_outside = slots[read_slot].outside;

  // a write outside the window or with empty masks is acknowledged without a write
  assign write_skip   = slots[write_pick].outside || !mask_seen[slots[write_pick].tag];
  assign write_valid  = write_any && !write_skip;
  assign write_take   = write_any && (write_skip || write_ready);
  assign write_line   = slots[write_pick].offset;
  assign write_tag    = slots[write_pick].tag;
  assign write_slot   = write_pick;

  // slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < HOST_SLOTS; s++) begin
        state[s] <= SLOT_FREE;
      end
    end else begin
      for (int s = 0; s < HOST_SLOTS; s++) begin
        unique case (state[s])
          SLOT_FREE: begin
            if (alloc && alloc_slot == HOST_SLOT_W'(s)) begin
              state[s] <= in_outside ? SLOT_REPORT : SLOT_LOOKUP;
            end
          end
          SLOT_REPORT: begin
            if (err_taken && report_slot == HOST_SLOT_W'(s)) begin
              state[s] <= SLOT_READY;
            end
          end
          SLOT_LOOKUP: begin
            if (lookup_ready && lookup_grant[s]) begin
              state[s] <= SLOT_WAIT;
            end
          end
          SLOT_WAIT: begin
            if (answer_valid && answer_slot == HOST_SLOT_W'(s)) begin
              if (!answer_park) begin
                state[s] <= SLOT_READY;
              end else if (flip_release) begin
                state[s] <= SLOT_LOOKUP;
              end else begin
                state[s] <= SLOT_PARKED;
              end
            end
          end
          SLOT_PARKED: begin
            if (flip_release) begin
              state[s] <= SLOT_LOOKUP;
            end
          end
          SLOT_READY: begin
            if (read_ready && read_grant[s]) begin
              state[s] <= SLOT_ISSUED;
            end else if (write_take && write_grant[s]) begin
              state[s] <= write_skip ? SLOT_ANSWER : SLOT_ISSUED;
            end
          end
          SLOT_ISSUED: begin
            if ((read_done && read_done_slot == HOST_SLOT_W'(s)) ||
                (write_done && write_done_slot == HOST_SLOT_W'(s))) begin
              state[s] <= SLOT_ANSWER;
            end
          end
          default: begin
            if (rsp_load_host && answer_pick == HOST_SLOT_W'(s)) begin
              state[s] <= SLOT_FREE;
            end
          end
        endcase
      end
    end
  end

  // response register
  assign rsp_load = (!rsp_valid || rsp_ready) && (grant_ack_valid || answer_any);
  assign rsp_load_host = rsp_load && !grant_ack_valid;
  assign grant_ack_ready = (!rsp_valid || rsp_ready);
  assign req_free = rsp_load_host;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid <= 1'b1;
    end else if (rsp_ready) begin
      rsp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) begin
      if (grant_ack_valid) begin
        rsp.op  <= DRSP_BIAS_GRANT_ACK;
        rsp.tag <= '0;
      end else begin
        rsp.op  <= (slots[answer_pick].op == HREQ_WR) ? DRSP_HOST_WR_ACK : DRSP_HOST_RD_DATA;
        rsp.tag <= slots[answer_pick].tag;
      end
    end
  end

endmodule
