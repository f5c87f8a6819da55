// Assertions on the round-robin grant, bound to every bl2_rr_arb
module bl2_rr_arb_chk #(
    parameter integer N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire adv,
    input wire [N-1:0] grant
);

  // GRANT SHAPE
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("bl2_rr_arb: grant is not one-hot");

  a_granted_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("bl2_rr_arb: grant without a request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("bl2_rr_arb: requests but no grant");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, adv}))
  else $error("bl2_rr_arb: unknown request or advance");

  // FAIRNESS
  // A request held through N advances must have been granted on one of them.
  genvar index;
  generate
    for (index = 0; index < N; index = index + 1) begin : g_fair
      integer waited;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waited <= 0;
        end else if (!req[index] || (adv && grant[index])) begin
          waited <= 0;
        end else if (adv && grant != '0) begin
          waited <= waited + 1;
        end
      end

      a_bounded_wait :
      assert property (@(posedge clk) disable iff (!rst_n) waited < N)
      else $error("bl2_rr_arb: request %0d passed over %0d times", index, waited);
    end
  endgenerate

endmodule

bind bl2_rr_arb bl2_rr_arb_chk #(
    .N(N)
) u_bl2_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .adv(adv),
    .grant(grant)
);
