// Assertions on the snoop-queue intake, bound to every bl2_fsnp_intake, and its link queues
module bl2_fsnp_intake_chk #(
    parameter integer LW = 3,
    parameter integer SNPQ_DEPTH = 24,
    parameter integer CREDIT_MAX = 24  // SNP_CRD maximum
) (
    input wire clk,
    input wire rst_n,
    input wire [LW-1:0] lnk_up,
    input wire [LW-1:0] r1_bcast,
    input wire [LW-1:0] r1_grant,
    input wire [LW-1:0] link_full,
    input wire [LW-1:0] link_empty,
    input wire [LW*$clog2(SNPQ_DEPTH+1)-1:0] link_count,
    input wire [$clog2(LW*SNPQ_DEPTH+1)-1:0] order_count,
    input wire order_empty,
    input wire [1:0] order_head
);

  localparam integer CNT_W = $clog2(SNPQ_DEPTH + 1);
  localparam integer ORDER_W = $clog2(LW * SNPQ_DEPTH + 1);

  // SIZE
  initial begin
    if (SNPQ_DEPTH < CREDIT_MAX)
      $error("bl2_fsnp_intake: %0d entries per link hold fewer broadcasts than the %0d credits of a die",
             SNPQ_DEPTH, CREDIT_MAX);
  end

  // INTAKE
  for (genvar l = 0; l < LW; l++) begin : g_link
    // A broadcast waits only for another link's broadcast or for a sender without a credit.
    a_refused_full_only :
    assert property (@(posedge clk) disable iff (!rst_n)
                     r1_bcast[l] && !r1_grant[l] |-> link_full[l] || (r1_grant != '0))
    else $error("bl2_fsnp_intake: broadcast of link %0d refused with room in its queue", l);

    // The credits of a die come back at link init, so its old broadcasts must be gone by then.
    a_up_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lnk_up[l] && !$past(lnk_up[l]) |-> link_count[l*CNT_W+:CNT_W] == '0)
    else $error("bl2_fsnp_intake: link %0d up with %0d broadcasts of its last session queued", l,
                link_count[l*CNT_W+:CNT_W]);
  end

  // ARRIVAL ORDER
  logic [ORDER_W-1:0] queued;

  always_comb begin
    queued = '0;
    for (int l = 0; l < LW; l++) queued += ORDER_W'(link_count[l*CNT_W+:CNT_W]);
  end

  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) order_count == queued)
  else $error("bl2_fsnp_intake: %0d broadcasts in order, %0d in the link queues", order_count, queued);

  a_head_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !order_empty |-> !link_empty[order_head])
  else $error("bl2_fsnp_intake: order head names link %0d, whose queue is empty", order_head);

endmodule

bind bl2_fsnp_intake bl2_fsnp_intake_chk #(
    .LW(LW),
    .SNPQ_DEPTH(SNPQ_DEPTH)
) u_bl2_fsnp_intake_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lnk_up(lnk_up),
    .r1_bcast(r1_bcast),
    .r1_grant(r1_grant),
    .link_full(link_full),
    .link_empty(link_empty),
    .link_count(link_count),
    .order_count(order_count),
    .order_empty(order_empty),
    .order_head(order_head)
);

bind bl2_fsnp_sq bl2_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(ENTRY_W),
    .CNT_W(CNT_W),
    .PUSH_ON_POP(0)
) u_bl2_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .wdata(wdata),
    .pop(pop),
    .rdata(head),
    .full(full),
    .empty(empty),
    .count(count)
);
