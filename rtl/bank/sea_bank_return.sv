module sea_bank_return
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter int unsigned FILLS = 10
) (
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, source, origin and wait entry of an op are read
    input logic                    s3_valid,
    input pipe_op_t                s3_op,
    input logic                    s2_valid,
    input pipe_op_t                s2_op,
    input logic                    s1_valid,
    input pipe_op_t                s1_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    s3_stall,
    input logic                    kill,
    // the s3 op takes the draining fill entry it came from and goes back to the front of its list
    input logic                    fill_reuse_valid,
    // a flip's operation joins the front of the list of the owner it waits for
    input logic                    front_join_valid,
    input logic     [FILL_IDX_W:0] front_join_owner,

    // killed ops: replays to the ring front, fresh ops to its tail, re-entries to their owner
    output logic [           1:0]                 front_count,
    output logic [           2:0][WAIT_IDX_W-1:0] front_items,
    output logic [           1:0]                 tail_count,
    output logic [           2:0][WAIT_IDX_W-1:0] tail_items,
    output logic                                  owner_front_valid,
    output logic [  FILL_IDX_W:0]                 owner_front_owner,
    output logic [WAIT_IDX_W-1:0]                 owner_front_index,
    output logic                                  reentry_done
);

  // killed group placement in original order
  always_comb begin
    logic     [2:0] killed;
    pipe_op_t [2:0] ops;
    front_count       = '0;
    front_items       = '0;
    tail_count        = '0;
    tail_items        = '0;
    owner_front_valid = 1'b0;
    owner_front_owner = '0;
    owner_front_index = '0;
    ops               = {s3_op, s2_op, s1_op};
    killed[2]         = kill;
    killed[1]         = kill && s2_valid && s2_op.kind == OP_PORT;
    killed[0]         = kill && s1_valid && s1_op.kind == OP_PORT;
    for (int k = 2; k >= 0; k--) begin
      if (killed[k]) begin
        unique case (ops[k].source)
          SRC_REPLAY: begin
            front_items[front_count] = ops[k].wait_index;
            front_count              = front_count + 1'b1;
          end
          SRC_REENTRY: begin
            owner_front_valid = 1'b1;
            owner_front_owner = ops[k].origin.victim
                                ? (FILL_IDX_W + 1)'(FILLS) + (FILL_IDX_W + 1)'(ops[k].origin.index)
                                : (FILL_IDX_W + 1)'(ops[k].origin.index);
            owner_front_index = ops[k].wait_index;
          end
          default: begin
            tail_items[tail_count] = ops[k].wait_index;
            tail_count             = tail_count + 1'b1;
          end
        endcase
      end
    end
    if (fill_reuse_valid) begin
      owner_front_valid = 1'b1;
      owner_front_owner = (FILL_IDX_W + 1)'(s3_op.origin.index);
      owner_front_index = s3_op.wait_index;
    end
    if (front_join_valid) begin
      owner_front_valid = 1'b1;
      owner_front_owner = front_join_owner;
      owner_front_index = s3_op.wait_index;
    end
  end

  assign reentry_done = (s3_valid && !s3_stall && s3_op.kind == OP_PORT && s3_op.source == SRC_REENTRY)
                        || (kill && s2_valid && s2_op.kind == OP_PORT
                            && s2_op.source == SRC_REENTRY)
                        || (kill && s1_valid && s1_op.kind == OP_PORT
                            && s1_op.source == SRC_REENTRY);

endmodule
