// Assertions on one-read one-write RAM accesses, bound to every bl2_ram_1r1w
module bl2_ram_1r1w_chk #(
    parameter integer DEPTH = 64,
    parameter integer ADDR_W = 6
) (
    input wire clk,
    input wire re,
    input wire [ADDR_W-1:0] raddr,
    input wire we,
    input wire [ADDR_W-1:0] waddr
);

  // A random start state can begin with the reset already low, so the RAM controls are only
  // settled after the first clock; the first edge is not checked.
  bit first_edge_seen;                                // two-state, starts at 0

  always @(posedge clk) first_edge_seen <= 1'b1;

  // ACCESS
  a_no_x_en :
  assert property (@(posedge clk) first_edge_seen |-> !$isunknown({re, we}))
  else $error("bl2_ram_1r1w: unknown enable");

  a_no_x_raddr :
  assert property (@(posedge clk) first_edge_seen && re |-> !$isunknown(raddr))
  else $error("bl2_ram_1r1w: unknown read address");

  a_no_x_waddr :
  assert property (@(posedge clk) first_edge_seen && we |-> !$isunknown(waddr))
  else $error("bl2_ram_1r1w: unknown write address");

  a_raddr_range :
  assert property (@(posedge clk) first_edge_seen && re |-> int'(raddr) < DEPTH)
  else $error("bl2_ram_1r1w: read address %0d outside depth %0d", raddr, DEPTH);

  a_waddr_range :
  assert property (@(posedge clk) first_edge_seen && we |-> int'(waddr) < DEPTH)
  else $error("bl2_ram_1r1w: write address %0d outside depth %0d", waddr, DEPTH);

endmodule

bind bl2_ram_1r1w bl2_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .ADDR_W(ADDR_W)
) u_bl2_ram_1r1w_chk (
    .clk(clk),
    .re(re),
    .raddr(raddr),
    .we(we),
    .waddr(waddr)
);
