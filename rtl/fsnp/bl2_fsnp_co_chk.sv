// Assertions on the home end of a remote cast-out, bound to every bl2_fsnp_co
module bl2_fsnp_co_chk #(
    parameter integer LW = 3,
    parameter integer SLOTS = 4,
    parameter integer LINE_W = 42
) (
    input wire clk,
    input wire rst_n,
    input wire [LW-1:0] co_r1_ready,
    input wire [LW-1:0] co_r2_ready,
    input wire fsnp_cin_valid,
    input wire fsnp_cow_valid,
    input wire fsnp_cow_beat,
    input wire [LINE_W-1:0] fsnp_cow_line,
    input wire [255:0] fsnp_cow_data,
    input wire fsnp_cow_poison,
    input wire home_cow_ready,
    input wire co_ans_valid,
    input wire in_dat,
    input wire in_tag_present,
    input wire in_reject,
    input wire rej_full,
    input wire res_mine,
    input wire res_expected,
    input wire [SLOTS-1:0] co_hold_valid,
    input wire [SLOTS*LINE_W-1:0] co_hold_line
);

  // DEFINED OUTPUTS
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({co_r1_ready, co_r2_ready, fsnp_cin_valid, fsnp_cow_valid, co_ans_valid}))
  else $error("bl2_fsnp_co: unknown handshake output");

  // MEMORY HAND-OFF
  a_cow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fsnp_cow_valid && !home_cow_ready |=> fsnp_cow_valid &&
                   $stable({fsnp_cow_beat, fsnp_cow_line, fsnp_cow_data, fsnp_cow_poison}))
  else $error("bl2_fsnp_co: memory hand-off withdrawn or changed before it was taken");

  // Beat 1 of a line follows its beat 0, with nothing between.
  logic beat1_due;
  logic [LINE_W-1:0] due_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_due <= 1'b0;
      due_line <= '0;
    end else if (fsnp_cow_valid && home_cow_ready) begin
      beat1_due <= !fsnp_cow_beat;
      due_line <= fsnp_cow_line;
    end
  end

  a_cow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fsnp_cow_valid && home_cow_ready |->
                   (fsnp_cow_beat == beat1_due) && (!beat1_due || (fsnp_cow_line == due_line)))
  else $error("bl2_fsnp_co: memory hand-off beats out of order");

  // INTAKE
  a_tag_first :
  assert property (@(posedge clk) disable iff (!rst_n) in_dat |-> in_tag_present)
  else $error("bl2_fsnp_co: data message taken with no data tag waiting");

  a_reject_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_reject |-> !rej_full)
  else $error("bl2_fsnp_co: cast-out refused with the refusal queue full");

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) res_mine |-> res_expected)
  else $error("bl2_fsnp_co: install pass result for a slot that made no pass");

  // ONE CAST-OUT PER LINE
  logic dup_line;

  always_comb begin
    dup_line = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = i + 1; j < SLOTS; j++) begin
        if (co_hold_valid[i] && co_hold_valid[j] &&
            (co_hold_line[i*LINE_W+:LINE_W] == co_hold_line[j*LINE_W+:LINE_W]))
          dup_line = 1'b1;
      end
    end
  end

  a_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_line)
  else $error("bl2_fsnp_co: two cast-out slots hold one line");

endmodule

bind bl2_fsnp_co bl2_fsnp_co_chk #(
    .LW(LW),
    .SLOTS(SLOTS),
    .LINE_W(BL2_LINE_W)
) u_bl2_fsnp_co_chk (
    .clk(clk),
    .rst_n(rst_n),
    .co_r1_ready(co_r1_ready),
    .co_r2_ready(co_r2_ready),
    .fsnp_cin_valid(fsnp_cin_valid),
    .fsnp_cow_valid(fsnp_cow_valid),
    .fsnp_cow_beat(fsnp_cow_beat),
    .fsnp_cow_line(fsnp_cow_line),
    .fsnp_cow_data(fsnp_cow_data),
    .fsnp_cow_poison(fsnp_cow_poison),
    .home_cow_ready(home_cow_ready),
    .co_ans_valid(co_ans_valid),
    .in_dat(in_dat),
    .in_tag_present(!tag_empty[in_link]),
    .in_reject(in_reject),
    .rej_full(rej_full),
    .res_mine(res_mine),
    .res_expected(st_q[res_idx] == S_RESULT),
    .co_hold_valid(co_hold_valid),
    .co_hold_line(co_hold_line)
);
