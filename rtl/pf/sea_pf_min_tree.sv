module sea_pf_min_tree
  import sea_pf_pkg::*;
#(
    parameter  int unsigned N       = 32,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] candidate,
    input  logic [DENSITY_W-1:0] density  [N],
    output logic                 min_valid,
    output logic [  INDEX_W-1:0] min_index
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_LEVELS = 3;
  localparam int unsigned TOP_LEVELS = (GROUPS > 1) ? $clog2(GROUPS) : 0;
  localparam int unsigned TOP_WIDTH = 1 << TOP_LEVELS;

  typedef struct packed {
    logic                 valid;
    logic [DENSITY_W-1:0] density;
    logic [INDEX_W-1:0]   index;
  } entry_t;

  entry_t group_min  [GROUPS];
  entry_t group_min_q[GROUPS];
  entry_t top_min;

  // the lower entry wins a tie
  function automatic entry_t pick(entry_t low, entry_t high);
    if (!low.valid) return high;
    if (!high.valid) return low;
    return (high.density < low.density) ? high : low;
  endfunction

  // stage one: a tree over each group of eight
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    entry_t level[GROUP_LEVELS+1][GROUP];

    always_comb begin
      for (int i = 0; i < GROUP; i++) begin
        level[0][i] = '0;
        if (g * GROUP + i < N) begin
          level[0][i].valid   = candidate[g*GROUP+i];
          level[0][i].density = density[g*GROUP+i];
          level[0][i].index   = INDEX_W'(g * GROUP + i);
        end
      end
      for (int l = 1; l <= GROUP_LEVELS; l++) begin
        for (int i = 0; i < GROUP; i++) begin
          level[l][i] = '0;
          if (i < (GROUP >> l)) begin
            level[l][i] = pick(level[l-1][2*i], level[l-1][2*i+1]);
          end
        end
      end
    end

    assign group_min[g] = level[GROUP_LEVELS][0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_min_q[g] <= '0;
      end
    end else begin
      group_min_q <= group_min;
    end
  end

  // stage two: a tree over the group minima
  always_comb begin
    entry_t level[TOP_LEVELS+1][TOP_WIDTH];
    for (int i = 0; i < TOP_WIDTH; i++) begin
      level[0][i] = (i < GROUPS) ? group_min_q[i] : '0;
    end
    for (int l = 1; l <= TOP_LEVELS; l++) begin
      for (int i = 0; i < TOP_WIDTH; i++) begin
        level[l][i] = '0;
        if (i < (TOP_WIDTH >> l)) begin
          level[l][i] = pick(level[l-1][2*i], level[l-1][2*i+1]);
        end
      end
    end
    top_min = level[TOP_LEVELS][0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_valid <= 1'b0;
      min_index <= '0;
    end else begin
      min_valid <= top_min.valid;
      min_index <= top_min.index;
    end
  end

endmodule
