// Assertions on the FIFO handshake and occupancy, bound to every bl2_fifo
module bl2_fifo_chk #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 8,
    parameter integer CNT_W = 3,
    parameter integer PUSH_ON_POP = 1,
    parameter integer TAIL_WRITE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire [WIDTH-1:0] wdata,
    input wire pop,
    input wire [WIDTH-1:0] rdata,
    input wire full,
    input wire empty,
    input wire [CNT_W-1:0] count
);

  // PARAMETERS
  initial begin
    if (DEPTH < 1) $error("bl2_fifo: DEPTH must be at least 1");
    if (DEPTH * WIDTH > 4096) $error("bl2_fifo: %0d bits exceed the 4096-bit limit for flop arrays", DEPTH * WIDTH);
    if ((TAIL_WRITE != 0) && (PUSH_ON_POP != 0))
      $error("bl2_fifo: TAIL_WRITE would lose a push into a full FIFO beside a pop");
  end

  // HANDSHAKE
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("bl2_fifo: push while full");

  // A FIFO built without PUSH_ON_POP drops a push into a full FIFO even beside a pop.
  if (PUSH_ON_POP == 0) begin : g_push_alone
    a_no_push_full_alone :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
    else $error("bl2_fifo: push while full, which this FIFO does not take beside a pop");
  end

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("bl2_fifo: pop while empty");

  a_no_x_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("bl2_fifo: unknown push or pop");

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("bl2_fifo: count %0d above depth", count);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (int'(count) == DEPTH))
  else $error("bl2_fifo: full flag does not match count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0))
  else $error("bl2_fifo: empty flag does not match count");

  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !pop && !full |=> count == $past(count) + 1'b1)
  else $error("bl2_fifo: count did not rise on push");

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !push && !empty |=> count == $past(count) - 1'b1)
  else $error("bl2_fifo: count did not fall on pop");

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      push == pop && (!pop || !empty) |=> count == $past(count))
  else $error("bl2_fifo: count moved without a lone push or pop");

  // HEAD DATA
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> rdata == $past(rdata))
  else $error("bl2_fifo: head changed without a pop");

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) empty && push |=> rdata == $past(wdata))
  else $error("bl2_fifo: a push into an empty FIFO is not the head");

endmodule

bind bl2_fifo bl2_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .CNT_W(CNT_W),
    .PUSH_ON_POP(PUSH_ON_POP),
    .TAIL_WRITE(TAIL_WRITE)
) u_bl2_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .wdata(wdata),
    .pop(pop),
    .rdata(rdata),
    .full(full),
    .empty(empty),
    .count(count)
);
