// Assertions on the tracker port pick, bound to every bl2_lfc_pick
module bl2_lfc_pick_chk #(
    parameter integer N = 48,
    parameter integer SLOTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire alt_valid,
    input wire ready,
    input wire out_valid,
    input wire spare_valid,
    input wire [N-1:0] pick,
    input wire alt_pick
);

  // Two-level round robin over groups of up to eight trackers
  localparam integer GROUPS = (N + 7) / 8;
  localparam integer BOUND = GROUPS * ((N + GROUPS - 1) / GROUPS);

  // A second slot takes a pick while the output register waits.
  wire load = (SLOTS > 1) ? !spare_valid : (!out_valid || ready);

  // PICK SHAPE
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pick, alt_pick}))
  else $error("bl2_lfc_pick: more than one pick");

  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (pick & ~req) == '0)
  else $error("bl2_lfc_pick: pick without a request");

  a_pick_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pick != '0 || alt_pick) |-> load)
  else $error("bl2_lfc_pick: pick while the output register is held");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (load && req != '0) |-> (pick != '0))
  else $error("bl2_lfc_pick: free output register and requests but no pick");

  a_alt_last :
  assert property (@(posedge clk) disable iff (!rst_n) alt_pick |-> (alt_valid && req == '0))
  else $error("bl2_lfc_pick: alternate taken while a tracker requests");

  a_alt_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (load && alt_valid && req == '0) |-> alt_pick)
  else $error("bl2_lfc_pick: free output register and an alternate but no pick");

  a_spare_behind :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid)
  else $error("bl2_lfc_pick: spare slot full with the output register empty");

  a_spare_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      (spare_valid && out_valid && ready) |=> out_valid)
  else $error("bl2_lfc_pick: spare slot lost when the output register was taken");

  a_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (pick != '0 || alt_pick) |=> out_valid)
  else $error("bl2_lfc_pick: pick without an output");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, alt_valid, ready}))
  else $error("bl2_lfc_pick: unknown request or ready");

  // FAIRNESS
  // A request held through BOUND picks must have been picked on one of them.
  genvar index;
  generate
    for (index = 0; index < N; index = index + 1) begin : g_fair
      integer waited;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waited <= 0;
        end else if (!req[index] || pick[index]) begin
          waited <= 0;
        end else if (pick != '0) begin
          waited <= waited + 1;
        end
      end

      a_bounded_wait :
      assert property (@(posedge clk) disable iff (!rst_n) waited < BOUND)
      else $error("bl2_lfc_pick: request %0d passed over %0d times", index, $sampled(waited));
    end
  endgenerate

endmodule

bind bl2_lfc_pick bl2_lfc_pick_chk #(
    .N(N),
    .SLOTS(SLOTS)
) u_bl2_lfc_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .alt_valid(alt_valid),
    .ready(ready),
    .out_valid(out_valid),
    .spare_valid(spare_valid),
    .pick(pick),
    .alt_pick(alt_pick)
);
