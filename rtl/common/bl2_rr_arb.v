// Round-robin arbiter with a one-hot grant
module bl2_rr_arb #(
    parameter integer N = 4
) (
    clk,
    rst_n,
    req,
    adv,
    grant
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire adv;
  output wire [N-1:0] grant;

  // LOWEST REQUEST
  // The lowest set bit is found with a parallel prefix OR of the bits below each position, in
  // log2(N) levels, because the carry chain of x & -x is as slow as an adder of N bits.
  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;

  function automatic [N-1:0] lowest;
    input [N-1:0] bits;
    reg [N-1:0] below;
    integer level;
    integer i;
    begin
      below = bits;
      for (level = 0; level < LEVELS; level = level + 1) begin
        for (i = N - 1; i >= 0; i = i - 1) begin
          if (i >= (1 << level)) below[i] = below[i] | below[i-(1<<level)];
        end
      end
      lowest = bits;
      for (i = 1; i < N; i = i + 1) lowest[i] = bits[i] & !below[i-1];
    end
  endfunction

  // Bits at and below the highest set bit, by the same prefix in the other direction.
  function automatic [N-1:0] at_or_below;
    input [N-1:0] bits;
    reg [N-1:0] above;
    integer level;
    integer i;
    begin
      above = bits;
      for (level = 0; level < LEVELS; level = level + 1) begin
        for (i = 0; i < N; i = i + 1) begin
          if (i + (1 << level) < N) above[i] = above[i] | above[i+(1<<level)];
        end
      end
      at_or_below = above;
    end
  endfunction

  // PRIORITY MASK
  // Bits at and above the index after the last advanced grant are set.
  reg [N-1:0] upper_q;

  wire [N-1:0] req_upper = req & upper_q;
  wire [N-1:0] grant_upper = lowest(req_upper);
  wire [N-1:0] grant_any = lowest(req);

  assign grant = (req_upper != {N{1'b0}}) ? grant_upper : grant_any;

  // ADVANCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= {N{1'b1}};
    end else if (adv && (grant != {N{1'b0}})) begin
      upper_q <= ~at_or_below(grant);
    end
  end

endmodule
