// Assertions on the egress slot counts, bound to every bl2_pipe_arb
module bl2_pipe_arb_chk #(
    parameter integer CORES = 16,
    parameter integer EGR_SLOTS = 2,
    parameter integer CLASSES = 7
) (
    input wire clk,
    input wire rst_n,
    input wire spend,
    input wire [3:0] spend_core,
    input wire refund_valid,
    input wire [3:0] refund_core,
    input wire [CORES-1:0] cif_rsp_free,
    input wire [CORES*4-1:0] slots,
    input wire [CLASSES-1:0] class_req,
    input wire [CLASSES-1:0] eligible,
    input wire [CLASSES-1:0] grant,
    input wire [CLASSES-1:0] grant_ordered,
    input wire [CLASSES-1:0] direct_served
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

  // FLAT GRANT
  // The grant is formed in one AND-OR from yield masks and must equal the waiting order and the
  // round robin it stands for.
  a_grant_flat :
  assert property (@(posedge clk) disable iff (!rst_n) grant == grant_ordered)
  else $error("bl2_pipe_arb: grant %b differs from the ordered grant %b", $sampled(grant),
               $sampled(grant_ordered));

  // CLASS FAIRNESS
  // A class that is not held in a cycle but is not granted is passed over. Counted from its last
  // grant, or from a cycle in which it did not request, a class is passed over at most
  // CLASSES-1 times.
  genvar class_index;
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      integer passed;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed <= 0;
        end else if (!class_req[class_index] || grant[class_index] || direct_served[class_index]) begin
          passed <= 0;
        end else if (eligible[class_index]) begin
          passed <= passed + 1;
        end
      end

      a_passed_over_bound :
      assert property (@(posedge clk) disable iff (!rst_n) passed < CLASSES)
      else $error("bl2_pipe_arb: class %0d passed over %0d times while requesting", class_index, passed);
    end
  endgenerate

endmodule

bind bl2_pipe_arb bl2_pipe_arb_chk #(
    .CORES(CORES),
    .EGR_SLOTS(EGR_SLOTS),
    .CLASSES(CANDS)
) u_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .spend(spend),
    .spend_core(spend_core),
    .refund_valid(refund_valid),
    .refund_core(refund_core),
    .cif_rsp_free(cif_rsp_free),
    .slots(slot_counts),
    .class_req(class_req),
    .eligible(eligible),
    .grant(grant),
    .grant_ordered(grant_ordered),
    .direct_served(direct_served)
);
