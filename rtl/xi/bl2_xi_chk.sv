// Assertions on the cross-interrogate engine, bound to every bl2_xi
module bl2_xi_chk #(
    parameter integer CORES = 16,
    parameter integer SLOTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [CORES-1:0] ras_core_fence,  // as registered in the engine
    input wire [SLOTS-1:0] busy_q,
    input wire [SLOTS-1:0] early_q,
    input wire [CORES-1:0] bad_ack,
    input wire [CORES-1:0] xi_out_valid,
    input wire [CORES-1:0] off_vec_q,
    input wire [CORES-1:0] off_pend_q,  // pending cores of the offered slot
    input wire [CORES-1:0] off_out_q,  // outstanding cores of the offered slot
    input wire [CORES-1:0] cif_xi_take,
    input wire [CORES-1:0] cif_xi_dlv,
    input wire [CORES-1:0] hand0_valid_q,
    input wire [CORES-1:0] hand1_valid_q,
    input wire [SLOTS-1:0] lfc_slot_oh,
    input wire [SLOTS-1:0] io_slot_oh,
    input wire [SLOTS-1:0] done_oh,
    input wire [SLOTS-1:0] early_oh,
    input wire lfc_xi_valid,
    input wire io_xi_valid,
    input wire lfc_load,
    input wire io_load
);

  // ACKS
  // The core interface drops stray acks, so none may reach the engine.
  a_ack_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) bad_ack == '0)
  else $error("bl2_xi: ack for an XI that is not outstanding");

  // OFFERS AND TAKES
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (cif_xi_take & ~xi_out_valid) == '0)
  else $error("bl2_xi: take without an offer");

  // The completion decision leaves the takes out, which holds only while every offered core is
  // still pending in the offered slot and not outstanding there.
  a_offer_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (off_vec_q & ~off_pend_q) == '0 && (off_vec_q & off_out_q) == '0)
  else $error("bl2_xi: offered core not pending in the offered slot");

  a_no_offer_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) (xi_out_valid & ras_core_fence) == '0)
  else $error("bl2_xi: XI offered to a fenced core");

  a_handed_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cif_xi_take & xi_out_valid & hand0_valid_q & hand1_valid_q & ~cif_xi_dlv) == '0)
  else $error("bl2_xi: third XI handed to a core before a delivery");

  a_dlv_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cif_xi_dlv & ~ras_core_fence & ~hand0_valid_q) == '0)
  else $error("bl2_xi: delivery notice with no XI handed");

  // SLOTS
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lfc_slot_oh | io_slot_oh) & busy_q) == '0 && (lfc_slot_oh & io_slot_oh) == '0)
  else $error("bl2_xi: job loaded into a busy slot");

  a_one_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_oh & early_q) == '0 && (early_oh & early_q) == '0 && ((done_oh | early_oh) & ~busy_q) == '0)
  else $error("bl2_xi: job reported twice");

  // JOB INTAKE
  // A source that waits while the other loads is passed over, at most once before it loads.
  integer lfc_passed;
  integer io_passed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfc_passed <= 0;
      io_passed  <= 0;
    end else begin
      if (!lfc_xi_valid || lfc_load) lfc_passed <= 0;
      else if (io_load) lfc_passed <= lfc_passed + 1;
      if (!io_xi_valid || io_load) io_passed <= 0;
      else if (lfc_load) io_passed <= io_passed + 1;
    end
  end

  a_intake_passed_over :
  assert property (@(posedge clk) disable iff (!rst_n) lfc_passed <= 1 && io_passed <= 1)
  else $error("bl2_xi: job source passed over %0d (LFC) and %0d (I/O) times", lfc_passed, io_passed);

endmodule

bind bl2_xi bl2_xi_chk #(
    .CORES(CORES),
    .SLOTS(SLOTS)
) u_bl2_xi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ras_core_fence(fence_q),
    .busy_q(busy_q),
    .early_q(early_q),
    .bad_ack(bad_ack),
    .xi_out_valid(xi_out_valid),
    .off_vec_q(off_vec_q),
    .off_pend_q(pend_q[off_slot_q]),
    .off_out_q(out_q[off_slot_q]),
    .cif_xi_take(cif_xi_take),
    .cif_xi_dlv(cif_xi_dlv),
    .hand0_valid_q(hand0_valid_q),
    .hand1_valid_q(hand1_valid_q),
    .lfc_slot_oh(lfc_slot_oh),
    .io_slot_oh(io_slot_oh),
    .done_oh(done_oh),
    .early_oh(early_oh),
    .lfc_xi_valid(lfc_xi_valid),
    .io_xi_valid(io_xi_valid),
    .lfc_load(lfc_load),
    .io_load(io_load)
);
