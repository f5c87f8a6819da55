// Assertions on the egress slot counts, bound to every bl2_pipe_arb
module bl2_pipe_arb_chk #(
    parameter integer CORES = 16,
    parameter integer EGR_SLOTS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire spend,
    input wire [3:0] spend_core,
    input wire refund_valid,
    input wire [3:0] refund_core,
    input wire [CORES-1:0] cif_rsp_free,
    input wire [CORES*4-1:0] slots
);

  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      wire [3:0] count = slots[core*4+:4];
      wire take = spend && (spend_core == core);
      wire give = refund_valid && (refund_core == core);

      a_spend_with_slot :
      assert property (@(posedge clk) disable iff (!rst_n) take |-> (count != 4'd0))
      else $error("bl2_pipe_arb: core %0d slot spent with none left", core);

      a_slots_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= EGR_SLOTS)
      else $error("bl2_pipe_arb: core %0d holds %0d slots", core, count);

      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        (int'(count) + int'(give) + int'(cif_rsp_free[core])) <= (EGR_SLOTS + int'(take)))
      else $error("bl2_pipe_arb: core %0d slot returned beyond %0d", core, EGR_SLOTS);
    end
  endgenerate

endmodule

bind bl2_pipe_arb bl2_pipe_arb_chk #(
    .CORES(CORES),
    .EGR_SLOTS(EGR_SLOTS)
) u_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .spend(spend),
    .spend_core(spend_core),
    .refund_valid(refund_valid),
    .refund_core(refund_core),
    .cif_rsp_free(cif_rsp_free),
    .slots(slot_counts)
);
