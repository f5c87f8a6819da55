// Assertions on single-port RAM accesses, bound to every bl2_ram_sp
module bl2_ram_sp_chk #(
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [ADDR_W-1:0] addr
);

  // A random start state can begin with the reset already low, so the RAM controls are only
  // settled after the first clock; the first edge is not checked.
  bit first_edge_seen;                                // two-state, starts at 0

  always @(posedge clk) first_edge_seen <= 1'b1;

  // ACCESS
  a_no_x_en :
  assert property (@(posedge clk) first_edge_seen |-> !$isunknown(en))
  else $error("bl2_ram_sp: unknown enable");

  a_no_x_cmd :
  assert property (@(posedge clk) first_edge_seen && en |-> !$isunknown({we, addr}))
  else $error("bl2_ram_sp: unknown write enable or address");

  a_addr_range :
  assert property (@(posedge clk) first_edge_seen && en |-> int'(addr) < DEPTH)
  else $error("bl2_ram_sp: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind bl2_ram_sp bl2_ram_sp_chk #(
    .DEPTH(DEPTH),
    .ADDR_W(ADDR_W)
) u_bl2_ram_sp_chk (
    .clk(clk),
    .en(en),
    .we(we),
    .addr(addr)
);
