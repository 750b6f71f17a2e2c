module sea_bank_cover
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned WAYS  = 8,
    parameter int unsigned SET_W = 8,
    parameter int unsigned FILLS = 10
) (
    input logic clk,
    input logic rst_n,

    // tag write port
    input logic                   tag_write,
    input logic       [SET_W-1:0] tag_write_set,
    input logic       [ WAYS-1:0] tag_write_ways,
    input tag_entry_t [ WAYS-1:0] tag_write_entries,
    // an upgrade moves the shared copy to the fill buffer and clears the way until its grant
    input logic                   upgrade_write,

    // s3 allocation
    input logic     mshr_alloc,
    input req_op_e  s3_req_op,
    input op_kind_e s3_kind,
    input logic     alloc_device,

    // bias answers for misses, and the prefetch source of each fill entry
    input logic                  bias_answer,
    input logic                  bias_answer_device,
    input logic [FILL_IDX_W-1:0] bias_answer_fill,
    input logic [     FILLS-1:0] fill_prefetch,
    input logic [     FILLS-1:0] fill_pf_src,

    input logic sweep_done
);

  localparam int unsigned SETS = 1 << SET_W;
  localparam int unsigned STATES = 4;

  // shadow of each way's line and state, known once the sweep or a fill has written it
  logic  [    TAG_MAX_W-1:0] shadow_tag  [SETS] [WAYS];
  mesi_e                     shadow_state[SETS] [WAYS];
  logic  [         WAYS-1:0] shadow_known[SETS];
  logic  [STATES*STATES-1:0] change;

  function automatic int unsigned pair(mesi_e from, mesi_e to);
    return int'(from) * STATES + int'(to);
  endfunction

  // a write of another line into a valid way is an eviction and an install
  always_comb begin
    change = '0;
    if (tag_write && !upgrade_write) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (tag_write_ways[w] && shadow_known[tag_write_set][w]) begin
          if (shadow_state[tag_write_set][w] == MESI_I
              || shadow_tag[tag_write_set][w] == tag_write_entries[w].tag
              || tag_write_entries[w].state == MESI_I) begin
            change[pair(shadow_state[tag_write_set][w], tag_write_entries[w].state)] = 1'b1;
          end else begin
            change[pair(shadow_state[tag_write_set][w], MESI_I)] = 1'b1;
            change[pair(MESI_I, tag_write_entries[w].state)] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SETS; s++) shadow_known[s] <= '0;
    end else if (tag_write && !upgrade_write) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (tag_write_ways[w]) begin
          shadow_known[tag_write_set][w] <= 1'b1;
          shadow_tag[tag_write_set][w]   <= tag_write_entries[w].tag;
          shadow_state[tag_write_set][w] <= tag_write_entries[w].state;
        end
      end
    end
  end

  // state changes of the device state table
  c_mesi_i_to_s :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_I, MESI_S)]);
  c_mesi_i_to_e :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_I, MESI_E)]);
  c_mesi_i_to_m :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_I, MESI_M)]);
  c_mesi_s_to_m :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_S, MESI_M)]);
  c_mesi_e_to_m :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_E, MESI_M)]);
  c_mesi_s_to_i :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_S, MESI_I)]);
  c_mesi_e_to_i :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_E, MESI_I)]);
  c_mesi_m_to_i :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_M, MESI_I)]);
  c_mesi_m_to_e :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_M, MESI_E)]);
  c_mesi_e_to_s :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_E, MESI_S)]);
  c_mesi_m_to_s :
  cover property (@(posedge clk) disable iff (!rst_n) change[pair(MESI_M, MESI_S)]);

  logic walker_probe_answered;

  always_comb begin
    walker_probe_answered = 1'b0;
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (bias_answer_fill == FILL_IDX_W'(f) && fill_prefetch[f] && fill_pf_src[f] == PF_SRC_WALKER)
      begin
        walker_probe_answered = bias_answer;
      end
    end
  end

  // a walker pointer into a host-bias page goes through the home
  c_walker_probe_host_bias :
  cover property (@(posedge clk) disable iff (!rst_n) walker_probe_answered && !bias_answer_device);
  c_walker_probe_device_bias :
  cover property (@(posedge clk) disable iff (!rst_n) walker_probe_answered && bias_answer_device);

  // a walker probe that misses on device memory
  c_probe_miss_device_memory :
  cover property (@(posedge clk) disable iff (!rst_n)
    mshr_alloc && s3_kind == OP_PORT && s3_req_op == REQ_PROBE && alloc_device);
  c_prefetch_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
    mshr_alloc && s3_kind == OP_PORT && s3_req_op == REQ_PREFETCH);

  // reset while the tag sweep runs
  c_reset_during_sweep :
  cover property (@(posedge clk) rst_n && !sweep_done ##1 !rst_n);

endmodule
