module sea_plru #(
    parameter int unsigned WAYS = 8
) (
    input  logic [        WAYS-2:0] bits,
    input  logic [        WAYS-1:0] eligible,
    input  logic [        WAYS-1:0] invalid,
    output logic                    victim_valid,
    output logic [$clog2(WAYS)-1:0] victim_way,
    input  logic [$clog2(WAYS)-1:0] touch_way,
    output logic [        WAYS-2:0] touched_bits
);

  localparam int unsigned LEVELS = $clog2(WAYS);
  localparam int unsigned NODES = 2 * WAYS - 1;

  logic        [ NODES-1:0] any_eligible;
  logic        [  WAYS-1:0] free_eligible;
  logic        [LEVELS-1:0] free_way;
  logic        [LEVELS-1:0] tree_way;
  int unsigned              node;
  int unsigned              walk;

  // eligibility of every subtree, leaves last
  always_comb begin
    any_eligible = '0;
    for (int unsigned w = 0; w < WAYS; w++) any_eligible[WAYS-1+w] = eligible[w];
    for (int n = int'(WAYS) - 2; n >= 0; n--) begin
      any_eligible[n] = any_eligible[2*n+1] | any_eligible[2*n+2];
    end
  end

  // an invalid way goes first
  assign free_eligible = eligible & invalid;
  always_comb begin
    free_way = '0;
    for (int w = int'(WAYS) - 1; w >= 0; w--) begin
      if (free_eligible[w]) free_way = LEVELS'(w);
    end
  end

  // bit set means the right subtree is older
  always_comb begin
    node = 0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (bits[node] ? any_eligible[2*node+2] : !any_eligible[2*node+1]) node = 2 * node + 2;
      else node = 2 * node + 1;
    end
    tree_way = LEVELS'(node - (WAYS - 1));
  end

  assign victim_valid = any_eligible[0];
  assign victim_way   = (free_eligible != '0) ? free_way : tree_way;

  // point every node on the path away from the touched way
  always_comb begin
    touched_bits = bits;
    walk = 0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (touch_way[LEVELS-1-level]) begin
        touched_bits[walk] = 1'b0;
        walk = 2 * walk + 2;
      end else begin
        touched_bits[walk] = 1'b1;
        walk = 2 * walk + 1;
      end
    end
  end

endmodule
