// Tree pseudo-LRU victim choice over the available ways of a set, and the tree update on a touch
module bl2_pipe_plru #(
    parameter integer WAYS = 16
) (
    plru_bits,
    avail,
    invalid,
    touch,
    touch_way,
    vic_found,
    vic_way,
    plru_next
);

  localparam integer TREE_W = WAYS - 1;
  localparam integer LEVELS = $clog2(WAYS);

  input wire [TREE_W-1:0] plru_bits;  // node n at bit n-1, set means the right half is older
  input wire [WAYS-1:0] avail;
  input wire [WAYS-1:0] invalid;
  input wire touch;
  input wire [3:0] touch_way;
  output reg vic_found;
  output reg [3:0] vic_way;
  output reg [TREE_W-1:0] plru_next;

  // SUBTREE AVAILABILITY
  reg [2*WAYS-1:0] node_avail;
  integer node;

  always @* begin
    node_avail = {(2 * WAYS) {1'b0}};
    for (node = 0; node < WAYS; node = node + 1) begin
      node_avail[WAYS+node] = avail[node];
    end
    for (node = WAYS - 1; node >= 1; node = node - 1) begin
      node_avail[node] = node_avail[2*node] | node_avail[2*node+1];
    end
  end

  // VICTIM CHOICE
  // An available invalid way is taken first, lowest index, before the tree is walked.
  reg [WAYS-1:0] free_ways;
  reg free_found;
  reg [3:0] free_way;
  reg [3:0] tree_way;
  integer way;
  integer level;
  integer walk;
  reg go_right;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] tree_index;  // below WAYS
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    free_ways  = avail & invalid;
    free_found = 1'b0;
    free_way   = 4'd0;
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (free_ways[way]) begin
        free_found = 1'b1;
        free_way   = way[3:0];
      end
    end

    walk = 1;
    for (level = 0; level < LEVELS; level = level + 1) begin
      go_right = plru_bits[walk-1];
      if (go_right && !node_avail[2*walk+1]) go_right = 1'b0;
      else if (!go_right && !node_avail[2*walk]) go_right = 1'b1;
      walk = 2 * walk + (go_right ? 1 : 0);
    end
    tree_index = walk - WAYS;
    tree_way = tree_index[3:0];

    vic_found = node_avail[1];
    vic_way = free_found ? free_way : tree_way;
  end

  // TREE UPDATE
  // Every node on the path of the touched way is pointed at the other half.
  integer path;
  integer step;
  reg touch_right;

  always @* begin
    plru_next = plru_bits;
    path = 1;
    touch_right = 1'b0;
    if (touch) begin
      for (step = 0; step < LEVELS; step = step + 1) begin
        touch_right = touch_way[LEVELS-1-step];
        plru_next[path-1] = !touch_right;
        path = 2 * path + (touch_right ? 1 : 0);
      end
    end
  end

endmodule
