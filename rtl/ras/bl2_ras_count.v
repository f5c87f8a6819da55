// Population count of a bit vector as a balanced adder tree
module bl2_ras_count #(
    parameter integer N = 32
) (
    bits,
    count
);

  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer OUT_W = $clog2(N + 1);

  // Level l of the tree holds LEAVES >> l partial sums of l + 1 bits each, stored one level
  // after the other in one vector.
  function integer level_base;
    input integer level;
    integer j;
    begin
      level_base = 0;
      for (j = 0; j < level; j = j + 1) level_base = level_base + (LEAVES >> j) * (j + 1);
    end
  endfunction

  localparam integer TREE_W = level_base(LEVELS + 1);

  input wire [N-1:0] bits;
  output wire [OUT_W-1:0] count;

  // The top bit of the root is always zero unless N is a power of two.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_W-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  // LEAVES
  assign tree[LEAVES-1:0] = {{(LEAVES - N) {1'b0}}, bits};

  // ADDER LEVELS
  genvar l;
  genvar n;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : gen_level
      localparam integer BELOW = level_base(l - 1);
      localparam integer HERE = level_base(l);
      for (n = 0; n < (LEAVES >> l); n = n + 1) begin : gen_node
        wire [l-1:0] left = tree[BELOW+(2*n)*l+:l];
        wire [l-1:0] right = tree[BELOW+(2*n+1)*l+:l];
        assign tree[HERE+n*(l+1)+:(l+1)] = {1'b0, left} + {1'b0, right};
      end
    end
  endgenerate

  assign count = tree[level_base(LEVELS)+:OUT_W];

endmodule
