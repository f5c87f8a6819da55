// Assertions on the per-link multiplexer's tag order, data lock and receive routing, bound to every bl2_fab_mux
module bl2_fab_mux_chk (
    input wire clk,
    input wire rst_n,
    input wire lnk_up,
    input wire fab_r1_valid,
    input wire [2:0] fab_r1_type,
    input wire lnk_r1_ready,
    input wire fab_r2_valid,
    input wire lnk_r2_ready,
    input wire lnk_r1_dlv_valid,
    input wire [2:0] lnk_r1_dlv_type,
    input wire fab_r1_dlv_ready,
    input wire lnk_r2_dlv_valid,
    input wire [2:0] lnk_r2_dlv_type,
    input wire [3:0] lnk_r2_dlv_code,
    input wire fab_r2_dlv_ready,
    input wire frq_r1_valid,
    input wire [2:0] frq_r1_type,
    input wire mux_frq_r1_ready,
    input wire mux_frq_r2_ready,
    input wire snp_r1_valid,
    input wire [2:0] snp_r1_type,
    input wire mux_snp_r1_ready,
    input wire mux_snp_r2_ready,
    input wire frq_r2_valid,
    input wire [2:0] frq_r2_type,
    input wire snp_r2_valid,
    input wire [2:0] snp_r2_type,
    input wire mux_frq_r1_dlv_valid,
    input wire frq_r1_dlv_ready,
    input wire mux_snp_r1_dlv_valid,
    input wire snp_r1_dlv_ready,
    input wire mux_frq_r2_dlv_valid,
    input wire frq_r2_dlv_ready,
    input wire mux_snp_r2_dlv_valid,
    input wire snp_r2_dlv_ready,
    input wire lnk_tag_drop,
    input wire mux_frq_tag_drop,
    input wire mux_snp_tag_drop,
    input wire code_empty
);

  localparam [2:0] TYPE_R1_DATA = 3'd3;
  localparam [2:0] TYPE_R2_CRESP = 3'd2;
  localparam [2:0] TYPE_R2_DTAG = 3'd4;
  localparam integer DEPTH = 16;

  // TAG ORDER MODEL
  // The units owing data messages, in the order the link took their tags, kept apart from the
  // design's queue. Unit 1 is the snooper.
  logic owed_unit_q[DEPTH];
  int owed_count_q;
  logic beat1_due_q;
  logic beat1_snp_q;

  wire frq_tag_taken = mux_frq_r2_ready && frq_r2_valid && (frq_r2_type == TYPE_R2_DTAG);
  wire snp_tag_taken = mux_snp_r2_ready && snp_r2_valid && (snp_r2_type == TYPE_R2_DTAG);
  wire frq_data_first = mux_frq_r1_ready && frq_r1_valid && (frq_r1_type == TYPE_R1_DATA) && !beat1_due_q;
  wire snp_data_first = mux_snp_r1_ready && snp_r1_valid && (snp_r1_type == TYPE_R1_DATA) && !beat1_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_count_q <= 0;
      beat1_due_q <= 1'b0;
      beat1_snp_q <= 1'b0;
    end else if (!lnk_up) begin
      owed_count_q <= 0;
      beat1_due_q <= 1'b0;
    end else begin
      int count;
      count = owed_count_q;
      if (frq_data_first || snp_data_first) begin
        for (int index = 0; index < DEPTH - 1; index++) owed_unit_q[index] <= owed_unit_q[index+1];
        count = count - 1;
      end
      if (frq_tag_taken || snp_tag_taken) begin
        if (count >= 0 && count < DEPTH) owed_unit_q[count] <= snp_tag_taken;
        count = count + 1;
      end
      owed_count_q <= count;
      beat1_due_q <= frq_data_first || snp_data_first;
      beat1_snp_q <= snp_data_first;
    end
  end

  // TRANSMIT
  a_one_tag_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(frq_tag_taken && snp_tag_taken))
  else $error("bl2_fab_mux: both units had a data tag taken in one cycle");

  a_one_r1_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(mux_frq_r1_ready && mux_snp_r1_ready))
  else $error("bl2_fab_mux: both units had a region-1 flit taken in one cycle");

  a_one_r2_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(mux_frq_r2_ready && mux_snp_r2_ready))
  else $error("bl2_fab_mux: both units had a region-2 flit taken in one cycle");

  a_data_in_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_up && (frq_data_first || snp_data_first) |->
                   owed_count_q > 0 && owed_unit_q[0] == snp_data_first)
  else $error("bl2_fab_mux: a data message left out of the order of its unit's data tag");

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_count_q <= DEPTH)
  else $error("bl2_fab_mux: more than %0d data messages owed", DEPTH);

  // The units must offer beat 1 in the cycle after beat 0 was taken, because the link takes it then.
  a_beat1_offered :
  assert property (@(posedge clk) disable iff (!rst_n) beat1_due_q && lnk_up |->
                   (beat1_snp_q ? (snp_r1_valid && snp_r1_type == TYPE_R1_DATA) :
                                  (frq_r1_valid && frq_r1_type == TYPE_R1_DATA)))
  else $error("bl2_fab_mux: data beat 1 not offered right after beat 0");

  a_beat1_locked :
  assert property (@(posedge clk) disable iff (!rst_n) beat1_due_q && lnk_r1_ready |->
                   (beat1_snp_q ? mux_snp_r1_ready : mux_frq_r1_ready) && fab_r1_type == TYPE_R1_DATA)
  else $error("bl2_fab_mux: data beat 1 taken from the other unit");

  a_r1_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_r1_ready && !beat1_due_q |-> fab_r1_valid)
  else $error("bl2_fab_mux: region-1 flit taken while none offered");

  a_r2_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_r2_ready |-> fab_r2_valid)
  else $error("bl2_fab_mux: region-2 flit taken while none offered");

  // RECEIVE ROUTING
  a_r1_one_unit :
  assert property (@(posedge clk) disable iff (!rst_n) !(mux_frq_r1_dlv_valid && mux_snp_r1_dlv_valid))
  else $error("bl2_fab_mux: region-1 delivery offered to both units");

  a_r2_one_unit :
  assert property (@(posedge clk) disable iff (!rst_n) !(mux_frq_r2_dlv_valid && mux_snp_r2_dlv_valid))
  else $error("bl2_fab_mux: region-2 delivery offered to both units");

  a_r1_from_link :
  assert property (@(posedge clk) disable iff (!rst_n) (mux_frq_r1_dlv_valid || mux_snp_r1_dlv_valid) |->
                   lnk_r1_dlv_valid)
  else $error("bl2_fab_mux: region-1 delivery without one from the link");

  a_r2_from_link :
  assert property (@(posedge clk) disable iff (!rst_n) (mux_frq_r2_dlv_valid || mux_snp_r2_dlv_valid) |->
                   lnk_r2_dlv_valid)
  else $error("bl2_fab_mux: region-2 delivery without one from the link");

  a_r1_ready_routed :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_r1_dlv_valid && fab_r1_dlv_ready |->
                   (mux_frq_r1_dlv_valid && frq_r1_dlv_ready) || (mux_snp_r1_dlv_valid && snp_r1_dlv_ready))
  else $error("bl2_fab_mux: region-1 delivery taken from the link but by no unit");

  a_r2_ready_routed :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_r2_dlv_valid && fab_r2_dlv_ready |->
                   (mux_frq_r2_dlv_valid && frq_r2_dlv_ready) || (mux_snp_r2_dlv_valid && snp_r2_dlv_ready))
  else $error("bl2_fab_mux: region-2 delivery taken from the link but by no unit");

  a_r2_snooper_types :
  assert property (@(posedge clk) disable iff (!rst_n) mux_snp_r2_dlv_valid |->
                   lnk_r2_dlv_type == TYPE_R2_CRESP || lnk_r2_dlv_type == TYPE_R2_DTAG)
  else $error("bl2_fab_mux: region-2 type %0d routed to the snooper", lnk_r2_dlv_type);

  a_tag_code :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_r2_dlv_valid && lnk_r2_dlv_type == TYPE_R2_DTAG |->
                   lnk_r2_dlv_code <= 4'd1)
  else $error("bl2_fab_mux: data tag with code %0d", lnk_r2_dlv_code);

  // The link offers a data message only after its tag was delivered, so the mux never holds one.
  a_r1_data_after_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lnk_r1_dlv_valid && lnk_r1_dlv_type == TYPE_R1_DATA |->
                   mux_frq_r1_dlv_valid || mux_snp_r1_dlv_valid)
  else $error("bl2_fab_mux: data message from the link with no data tag before it");

  // TAG DROP
  a_tag_drop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_tag_drop && lnk_up |-> !code_empty)
  else $error("bl2_fab_mux: data tag dropped by the link with none queued here");

  a_tag_drop_one_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (mux_frq_tag_drop || mux_snp_tag_drop) == lnk_tag_drop && !(mux_frq_tag_drop && mux_snp_tag_drop))
  else $error("bl2_fab_mux: data tag drop not passed to exactly one unit");

  // A code left from before link down would route the first data message after init.
  a_codes_empty_up :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lnk_up) |-> code_empty)
  else $error("bl2_fab_mux: link up again with tag codes left from before it went down");

  a_no_x_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({fab_r1_valid, fab_r2_valid, fab_r1_dlv_ready, fab_r2_dlv_ready,
                                mux_frq_r1_dlv_valid, mux_snp_r1_dlv_valid,
                                mux_frq_r2_dlv_valid, mux_snp_r2_dlv_valid}))
  else $error("bl2_fab_mux: unknown handshake output");

endmodule

bind bl2_fab_mux bl2_fab_mux_chk u_bl2_fab_mux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lnk_up(lnk_up),
    .fab_r1_valid(fab_r1_valid),
    .fab_r1_type(fab_r1_type),
    .lnk_r1_ready(lnk_r1_ready),
    .fab_r2_valid(fab_r2_valid),
    .lnk_r2_ready(lnk_r2_ready),
    .lnk_r1_dlv_valid(lnk_r1_dlv_valid),
    .lnk_r1_dlv_type(lnk_r1_dlv_type),
    .fab_r1_dlv_ready(fab_r1_dlv_ready),
    .lnk_r2_dlv_valid(lnk_r2_dlv_valid),
    .lnk_r2_dlv_type(lnk_r2_dlv_type),
    .lnk_r2_dlv_code(lnk_r2_dlv_data[31:28]),
    .fab_r2_dlv_ready(fab_r2_dlv_ready),
    .frq_r1_valid(frq_r1_valid),
    .frq_r1_type(frq_r1_type),
    .mux_frq_r1_ready(mux_frq_r1_ready),
    .mux_frq_r2_ready(mux_frq_r2_ready),
    .snp_r1_valid(snp_r1_valid),
    .snp_r1_type(snp_r1_type),
    .mux_snp_r1_ready(mux_snp_r1_ready),
    .mux_snp_r2_ready(mux_snp_r2_ready),
    .frq_r2_valid(frq_r2_valid),
    .frq_r2_type(frq_r2_type),
    .snp_r2_valid(snp_r2_valid),
    .snp_r2_type(snp_r2_type),
    .mux_frq_r1_dlv_valid(mux_frq_r1_dlv_valid),
    .frq_r1_dlv_ready(frq_r1_dlv_ready),
    .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid),
    .snp_r1_dlv_ready(snp_r1_dlv_ready),
    .mux_frq_r2_dlv_valid(mux_frq_r2_dlv_valid),
    .frq_r2_dlv_ready(frq_r2_dlv_ready),
    .mux_snp_r2_dlv_valid(mux_snp_r2_dlv_valid),
    .snp_r2_dlv_ready(snp_r2_dlv_ready),
    .lnk_tag_drop(lnk_tag_drop),
    .mux_frq_tag_drop(mux_frq_tag_drop),
    .mux_snp_tag_drop(mux_snp_tag_drop),
    .code_empty(code_empty)
);
