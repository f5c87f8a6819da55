// Assertions on the APB slave, the error log and the counters, bound to every bl2_ras
module bl2_ras_chk #(
    parameter integer LINE_W = 42,
    parameter integer LINKS = 3
) (
    input wire clk,
    input wire rst_n,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pready,
    input wire apb_pslverr,
    input wire irq_error,
    input wire irq_fatal,
    input wire [1:0] int_status,
    input wire [1:0] int_enable,
    input wire log_valid,
    input wire log_clear,
    input wire [31:0] err_cnt,
    input wire [31:0] fatal_cnt,
    input wire wr_err_cnt,
    input wire wr_fatal_cnt,
    input wire [LINE_W-1:0] rsv_base,
    input wire [LINE_W:0] rsv_size,
    input wire [LINE_W:0] rsv_end,
    input wire [LINKS-1:0] lnk_up,
    input wire [LINKS-1:0] link_en,
    input wire [LINKS-1:0] lnk_reinit,
    input wire fab_partition,
    input wire partition_clr,
    input wire partition
);

  // APB
  // A random start state can begin with the synchronized reset already low, so no reset edge
  // reaches the flops before the first clock; the first edge is not checked.
  bit first_edge_seen;                                // two-state, starts at 0

  always @(posedge clk) first_edge_seen <= 1'b1;

  a_not_ready_in_reset :
  assert property (@(posedge clk) first_edge_seen && !rst_n |-> !apb_pready)
  else $error("bl2_ras: pready high during reset");

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_pready)
  else $error("bl2_ras: pready low outside reset");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable)
  else $error("bl2_ras: pslverr outside an access phase");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_pready, apb_pslverr, irq_error, irq_fatal}
  ))
  else $error("bl2_ras: unknown APB or interrupt output");

  // INTERRUPTS
  a_irq_error :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_error == $past(
      int_status[0] & int_enable[0]
  ))
  else $error("bl2_ras: irq_error does not follow status and enable one cycle later");

  a_irq_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_fatal == $past(
      int_status[1] & int_enable[1]
  ))
  else $error("bl2_ras: irq_fatal does not follow status and enable one cycle later");

  // LOG AND COUNTERS
  a_log_kept :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid && !log_clear |=> log_valid)
  else $error("bl2_ras: error log lost without a clear");

  a_err_cnt_rises :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_err_cnt |=> err_cnt >= $past(err_cnt))
  else $error("bl2_ras: error counter fell without a write");

  a_fatal_cnt_rises :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_fatal_cnt |=> fatal_cnt >= $past(
      fatal_cnt
  ))
  else $error("bl2_ras: fatal counter fell without a write");

  // RESERVED WINDOW END
  // The end is added over two cycles, so it is checked once base and size have held for two.
  bit [1:0] live_edges;                               // two-state, starts at 0

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_edges <= 2'd0;
    else if (live_edges != 2'd3) live_edges <= live_edges + 2'd1;
  end

  a_rsv_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_edges == 2'd3 && $stable(rsv_base) && $stable(rsv_size) &&
      $past($stable(rsv_base) && $stable(rsv_size)) |-> rsv_end == {1'b0, rsv_base} + rsv_size)
  else $error("bl2_ras: reserved window end does not match base plus size");

  // FABRIC PARTITION STATE
  logic [LINKS-1:0] lnk_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lnk_up_q <= '0;
    else lnk_up_q <= lnk_up;
  end

  wire unplanned_down = |(lnk_up_q & ~lnk_up & link_en & ~lnk_reinit);

  a_partition_enter :
  assert property (@(posedge clk) disable iff (!rst_n) unplanned_down || fab_partition |=> partition)
  else $error("bl2_ras: a link lost with its enable set did not enter the partition state");

  a_partition_hold :
  assert property (@(posedge clk) disable iff (!rst_n) partition && !partition_clr |=> partition)
  else $error("bl2_ras: the partition state left without a clear");

  a_partition_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !partition && !unplanned_down && !fab_partition |=> !partition)
  else $error("bl2_ras: the partition state entered without a lost link");

endmodule

bind bl2_ras bl2_ras_chk #(
    .LINE_W(BL2_LINE_W),
    .LINKS(LINKS)
) u_bl2_ras_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq_error(irq_error),
    .irq_fatal(irq_fatal),
    .int_status(int_status),
    .int_enable(r_int_enable[1:0]),
    .log_valid(log_valid),
    .log_clear(log_clear),
    .err_cnt(err_cnt),
    .fatal_cnt(fatal_cnt),
    .wr_err_cnt(wr_err_cnt),
    .wr_fatal_cnt(wr_fatal_cnt),
    .rsv_base(ras_rsv_base),
    .rsv_size(ras_rsv_size),
    .rsv_end(ras_rsv_end),
    .lnk_up(lnk_up),
    .link_en(ras_link_en),
    .lnk_reinit(lnk_reinit),
    .fab_partition(fab_partition),
    .partition_clr(ras_partition_clr),
    .partition(ras_partition)
);
