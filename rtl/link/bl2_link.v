// Fabric link layer of one link with slice multiplexing on both regions
module bl2_link #(
    parameter integer SLICES = 4,
    parameter integer LINK_ID = 0
) (
    clk,
    rst_n,
    die_id,
    init_done,
    ras_link_en,
    ras_link_rst,
    ras_to_link,
    ras_replay_limit,
    ras_stall_limit,
    lnk_up,
    lnk_up_next,
    lnk_tx_r1_valid,
    lnk_tx_r1_hdr,
    lnk_tx_r1_data,
    lnk_tx_r1_ecc,
    lnk_tx_r2_valid,
    lnk_tx_r2_hdr,
    lnk_tx_r2_data,
    lnk_rx_r1_valid,
    lnk_rx_r1_hdr,
    lnk_rx_r1_data,
    lnk_rx_r1_ecc,
    lnk_rx_r2_valid,
    lnk_rx_r2_hdr,
    lnk_rx_r2_data,
    fab_r1_valid,
    fab_r1_type,
    fab_r1_data,
    lnk_r1_ready,
    fab_r2_valid,
    fab_r2_type,
    fab_r2_data,
    lnk_r2_ready,
    lnk_r1_dlv_valid,
    lnk_r1_dlv_type,
    lnk_r1_dlv_beat,
    lnk_r1_dlv_data,
    fab_r1_dlv_ready,
    lnk_r2_dlv_valid,
    lnk_r2_dlv_type,
    lnk_r2_dlv_data,
    fab_r2_dlv_ready,
    lnk_tag_drop,
    lnk_evt_valid,
    lnk_evt_unit,
    lnk_evt_code,
    lnk_evt_addr,
    lnk_evt_syndrome,
    lnk_evt_fatal,
    fab_reinit,
    fab_loss,
    lnk_credit_hold,
    lnk_credit_fail
);

`include "bl2_defs.vh"
`include "bl2_fabric.vh"
`include "bl2_regs.vh"

  localparam integer SL_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam integer EVT_PORTS = 5;
  localparam integer ORDER_DEPTH = 16;
  localparam integer TAG_PTR_W = $clog2(ORDER_DEPTH);
  localparam integer RTAG_SLICE_LSB = 6;  // rtag is {die, slice, tracker}
  localparam [1:0] LINK_NUM = LINK_ID[1:0];

  input wire clk;
  input wire rst_n;
  input wire [1:0] die_id;
  input wire init_done;
  input wire ras_link_en;
  input wire ras_link_rst;
  input wire [15:0] ras_to_link;
  input wire [7:0] ras_replay_limit;
  input wire [15:0] ras_stall_limit;
  output wire lnk_up;
  output wire lnk_up_next;  // lnk_up of the next cycle

  output wire lnk_tx_r1_valid;
  output wire [FH_W-1:0] lnk_tx_r1_hdr;
  output wire [BL2_BEAT_W-1:0] lnk_tx_r1_data;
  output wire [FB_R1_ECC_W-1:0] lnk_tx_r1_ecc;
  output wire lnk_tx_r2_valid;
  output wire [FH_W-1:0] lnk_tx_r2_hdr;
  output wire [R2_PAY_W-1:0] lnk_tx_r2_data;
  input wire lnk_rx_r1_valid;
  input wire [FH_W-1:0] lnk_rx_r1_hdr;
  input wire [BL2_BEAT_W-1:0] lnk_rx_r1_data;
  input wire [FB_R1_ECC_W-1:0] lnk_rx_r1_ecc;
  input wire lnk_rx_r2_valid;
  input wire [FH_W-1:0] lnk_rx_r2_hdr;
  input wire [R2_PAY_W-1:0] lnk_rx_r2_data;

  input wire [SLICES-1:0] fab_r1_valid;
  input wire [SLICES*3-1:0] fab_r1_type;
  input wire [SLICES*BL2_BEAT_W-1:0] fab_r1_data;
  output wire [SLICES-1:0] lnk_r1_ready;
  input wire [SLICES-1:0] fab_r2_valid;
  input wire [SLICES*3-1:0] fab_r2_type;
  input wire [SLICES*R2_PAY_W-1:0] fab_r2_data;
  output wire [SLICES-1:0] lnk_r2_ready;

  output wire [SLICES-1:0] lnk_r1_dlv_valid;
  output wire [2:0] lnk_r1_dlv_type;
  output wire lnk_r1_dlv_beat;
  output wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data;
  input wire [SLICES-1:0] fab_r1_dlv_ready;
  output wire [SLICES-1:0] lnk_r2_dlv_valid;
  output wire [2:0] lnk_r2_dlv_type;
  output wire [R2_PAY_W-1:0] lnk_r2_dlv_data;
  input wire [SLICES-1:0] fab_r2_dlv_ready;
  output wire [SLICES-1:0] lnk_tag_drop;  // the slice drops its oldest data tag of this link

  output wire [EVT_PORTS-1:0] lnk_evt_valid;
  output wire [EVT_PORTS*4-1:0] lnk_evt_unit;
  output wire [EVT_PORTS*8-1:0] lnk_evt_code;
  output wire [EVT_PORTS*BL2_PA_W-1:0] lnk_evt_addr;
  output wire [EVT_PORTS*16-1:0] lnk_evt_syndrome;
  output wire [EVT_PORTS-1:0] lnk_evt_fatal;
  input wire fab_reinit;  // a requester lost its snoop credits toward this die
  input wire fab_loss;  // a requester gave up a cast-out toward this die
  output wire lnk_credit_hold;  // down for a re-init after lost credits, broadcasts held
  output wire lnk_credit_fail;  // that re-init became an unplanned loss

  // LINK STATE
  wire go = ras_link_en & init_done & ~ras_link_rst;

  // The limits are quasi-static, so a register copy takes them off the timer compare paths.
  reg [15:0] to_link_q;
  reg [7:0] replay_limit_q;
  reg [15:0] stall_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_link_q <= 16'd0;
      replay_limit_q <= 8'd0;
      stall_limit_q <= 16'd0;
    end else begin
      to_link_q <= ras_to_link;
      replay_limit_q <= ras_replay_limit;
      stall_limit_q <= ras_stall_limit;
    end
  end

  // PAIRING BOUND
  // Four ack time-outs, or half the stall limit rounded up when that is shorter, so that a data
  // message outlasts a time-out resend of its tag and is still dropped before the stall limit
  // fires. Four time-outs saturate at 65,535. A zero register leaves its term out, and with both
  // zero the wait has no bound.
  reg [15:0] pair_bound_q;
  wire [17:0] ack_four = {to_link_q, 2'b00};
  wire [15:0] stall_half = {1'b0, stall_limit_q[15:1]} + {15'd0, stall_limit_q[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_bound_q <= 16'd0;
    else if ((to_link_q == 16'd0) || ((stall_limit_q != 16'd0) && ({2'b00, stall_half} < ack_four)))
      pair_bound_q <= stall_half;
    else if (ack_four[17:16] != 2'b00) pair_bound_q <= 16'hFFFF;
    else pair_bound_q <= ack_four[15:0];
  end

  wire r1_up;
  wire r1_up_next;
  wire [1:0] r1_init_die;
  wire [1:0] r2_init_die;
  wire r1_init_credit;
  wire r2_init_credit;
  wire r1_init_send;
  wire r1_init_ack_out;
  wire r1_init_seen;
  wire r1_init_ack_in;
  wire r1_init1_sent;
  wire r1_replay_over;
  wire r1_timeout;
  wire r1_tx_clear;
  wire r1_rx_clear;
  wire r2_up;
  wire r2_up_next;
  wire r2_init_send;
  wire r2_init_ack_out;
  wire r2_init_seen;
  wire r2_init_ack_in;
  wire r2_init1_sent;
  wire r2_replay_over;
  wire r2_timeout;
  wire r2_tx_clear;
  wire r2_rx_clear;

  // NEIGHBOUR CHECK
  // Only INIT flits from the die this link is wired to take part in link init.
  wire [1:0] remote_die = die_id + LINK_NUM + 2'd1;
  wire r1_init_ok = r1_init_seen & (r1_init_die == remote_die);
  wire r2_init_ok = r2_init_seen & (r2_init_die == remote_die);
  wire init_wrong = (r1_init_seen & ~r1_init_ok) | (r2_init_seen & ~r2_init_ok);
  wire [1:0] init_wrong_die = (r1_init_seen & ~r1_init_ok) ? r1_init_die : r2_init_die;

  // An INIT with bit 2 clear while up means that the peer has restarted. The peer's last INIT
  // flits with bit 2 set still arrive after this end is up and are ignored.
  wire link_up = r1_up & r2_up;

  // A copy of link_up of its own for the receive pairing, which lies on the delivery path, so
  // that it does not wait for the buffering of link_up's wide fanout.
  reg pair_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_up_q <= 1'b0;
    else pair_up_q <= r1_up_next & r2_up_next;
  end

  // Each region's delivery valid is gated by a copy of its own, because the valid leads through
  // the slices' multiplexers into the snooper's combined-response take and the requester's
  // pairing. The copies are kept apart so that synthesis does not join them with pair_up_q.
  (* keep *) reg r1_dlv_up_q;
  (* keep *) reg r2_dlv_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_dlv_up_q <= 1'b0;
      r2_dlv_up_q <= 1'b0;
    end else begin
      r1_dlv_up_q <= r1_up_next & r2_up_next;
      r2_dlv_up_q <= r1_up_next & r2_up_next;
    end
  end

  // The lnk_up port is driven from a register of its own as well, because it fans out to every
  // slice and to the register block. The link's own logic keeps link_up, so that the buffering
  // of the die-wide net stays off the transmit arbiters and the windows. The attribute stands on
  // the block, not on the register, because the register's net is the port itself.
  reg up_port_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_port_q <= 1'b0;
    else up_port_q <= r1_up_next & r2_up_next;
  end

  wire r1_init_plain = r1_init_ok & ~r1_init_ack_in & ~r1_init_credit;
  wire r2_init_plain = r2_init_ok & ~r2_init_ack_in & ~r2_init_credit;
  wire peer_restart_plain = (r1_init_plain & r1_up) | (r2_init_plain & r2_up);
  wire peer_restart_credit = (r1_init_ok & ~r1_init_ack_in & r1_init_credit & r1_up) |
      (r2_init_ok & ~r2_init_ack_in & r2_init_credit & r2_up);
  wire peer_restart = peer_restart_plain | peer_restart_credit;
  wire replay_over = r1_replay_over | r2_replay_over;
  wire stall_over;
  wire restart = replay_over | peer_restart | ((fab_reinit | fab_loss) & link_up) | stall_over;

  // After a delivery stall this end keeps sending INIT with bit 2 clear and ignores the peer's
  // INIT flits until software restarts the link, so that a slice that stays stuck is logged once.
  reg stall_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_hold_q <= 1'b0;
    else if (!go) stall_hold_q <= 1'b0;
    else if (stall_over) stall_hold_q <= 1'b1;
  end

  assign lnk_up = up_port_q;
  assign lnk_up_next = r1_up_next & r2_up_next;

  // RE-INIT AFTER LOST CREDITS
  // Both ends mark their INIT flits until the link is up again, and the die holds its broadcasts
  // meanwhile. The re-init fails, and counts as an unplanned loss, when the link stays down past
  // four ack time-outs, is reset, or meets an unmarked INIT, which means the neighbour was reset.
  wire credit_restart = link_up & go & ~replay_over & ~stall_over & ~peer_restart_plain & ~fab_loss &
      (fab_reinit | peer_restart_credit);
  reg hold_q;
  reg fail_q;
  reg [17:0] hold_time_q;
  wire hold_over = (to_link_q != 16'd0) && (hold_time_q >= {to_link_q, 2'b00});
  wire hold_fail = hold_q & ras_link_en & (ras_link_rst | r1_init_plain | r2_init_plain | hold_over);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      fail_q <= 1'b0;
      hold_time_q <= 18'd0;
    end else begin
      fail_q <= hold_fail;
      if (credit_restart) begin
        hold_q <= 1'b1;
        hold_time_q <= 18'd0;
      end else if (hold_q & (link_up | ~ras_link_en | hold_fail)) begin
        hold_q <= 1'b0;
      end else if (hold_q & ~hold_over) begin
        hold_time_q <= hold_time_q + 18'd1;
      end
    end
  end

  assign lnk_credit_hold = hold_q;
  assign lnk_credit_fail = fail_q;

  // DOWN TIME
  // The slices' tag and code queues drop one entry a cycle while the link is down, and none holds
  // more than ORDER_DEPTH, so init does not finish until the link has been down that long. Reset
  // empties them at once.
  localparam [31:0] DRAIN_WORD = ORDER_DEPTH;
  localparam [TAG_PTR_W:0] DRAIN_TIME = DRAIN_WORD[TAG_PTR_W:0];
  reg [TAG_PTR_W:0] down_time_q;
  wire down_drained = (down_time_q == DRAIN_TIME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) down_time_q <= DRAIN_TIME;
    else if (link_up) down_time_q <= {(TAG_PTR_W + 1) {1'b0}};
    else if (!down_drained) down_time_q <= down_time_q + 1'b1;
  end

  bl2_link_init u_init_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .restart(restart),
      .clear_done(r1_tx_clear & r1_rx_clear & down_drained),
      .init_seen(r1_init_ok & ~stall_hold_q),
      .init_ack_in(r1_init_ack_in),
      .init1_sent(r1_init1_sent),
      .up(r1_up),
      .up_next(r1_up_next),
      .init_send(r1_init_send),
      .init_ack_out(r1_init_ack_out)
  );

  bl2_link_init u_init_r2 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .restart(restart),
      .clear_done(r2_tx_clear & r2_rx_clear & down_drained),
      .init_seen(r2_init_ok & ~stall_hold_q),
      .init_ack_in(r2_init_ack_in),
      .init1_sent(r2_init1_sent),
      .up(r2_up),
      .up_next(r2_up_next),
      .init_send(r2_init_send),
      .init_ack_out(r2_init_ack_out)
  );

  // SLICE INDEX HELPERS
  function [SL_W-1:0] onehot_index;
    input [SLICES-1:0] onehot;
    integer index;
    begin
      onehot_index = {SL_W{1'b0}};
      for (index = 0; index < SLICES; index = index + 1) begin
        if (onehot[index]) onehot_index = index[SL_W-1:0];
      end
    end
  endfunction

  // With one slice the tag's slice field is ignored.
  function [SL_W-1:0] tag_slice;
    input [SL_W-1:0] field;
    begin
      if (SLICES > 1) tag_slice = field;
      else tag_slice = {SL_W{1'b0}};
    end
  endfunction

  // The reference that a data message carries: rtag, sequence number and code bit 0 of its tag.
  function [FB_DREF_W-1:0] data_ref;
    input [R2_PAY_W-1:0] tag;
    begin
      data_ref = {FB_DREF_W{1'b0}};
      data_ref[DREF_RTAG_LSB+:FB_RTAG_W] = tag[B2_RTAG_LSB+:FB_RTAG_W];
      data_ref[DREF_SEQ_LSB+:FB_SEQ_W] = tag[B2_SEQ_LSB+:FB_SEQ_W];
      data_ref[DREF_CODE] = tag[B2_CODE_LSB];
    end
  endfunction

  // DATA ORDER ON TRANSMIT
  // Data messages leave in the slice order of their data tags, and each carries the reference of
  // its own tag in the header of beat 0.
  wire order_push;
  wire order_pop;
  wire [SL_W-1:0] order_push_slice;
  wire [FB_DREF_W-1:0] order_push_ref;
  wire [SL_W-1:0] order_head;
  wire [FB_DREF_W-1:0] order_head_ref;
  wire order_full;
  wire order_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(SL_W + FB_DREF_W)
  ) u_tx_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(order_push),
      .wdata({order_push_ref, order_push_slice}),
      .pop(order_pop),
      .rdata({order_head_ref, order_head}),
      .full(order_full),
      .empty(order_empty),
      .count(order_count)
  );

  // REGION 1 TRANSMIT MUX
  wire r1_msg_ready;
  wire r1_msg_second;
  wire [SLICES-1:0] r1_eligible;
  wire [SLICES-1:0] r1_grant;
  reg [SL_W-1:0] r1_lock_q;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_r1_elig
      wire is_data = (fab_r1_type[slice*3+:3] == R1_DATA);
      assign r1_eligible[slice] = fab_r1_valid[slice] &
          (~is_data | (~order_empty & (order_head == slice[SL_W-1:0])));
    end
  endgenerate

  wire r1_first_ok = link_up & r1_msg_ready & ~r1_msg_second;

  bl2_rr_arb #(
      .N(SLICES)
  ) u_arb_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .req(r1_eligible & {SLICES{r1_first_ok}}),
      .adv(1'b1),
      .grant(r1_grant)
  );

  wire [SL_W-1:0] r1_grant_slice = onehot_index(r1_grant);
  wire [SL_W-1:0] r1_sel = r1_msg_second ? r1_lock_q : r1_grant_slice;
  wire [2:0] r1_sel_type = fab_r1_type[r1_sel*3+:3];
  wire [BL2_BEAT_W-1:0] r1_sel_data = fab_r1_data[r1_sel*BL2_BEAT_W+:BL2_BEAT_W];
  wire r1_first_take = |r1_grant;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_r1_ready
      assign lnk_r1_ready[slice] = r1_msg_second ? (r1_lock_q == slice[SL_W-1:0]) : r1_grant[slice];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_lock_q <= {SL_W{1'b0}};
    else if (r1_first_take) r1_lock_q <= r1_grant_slice;
  end

  assign order_pop = r1_msg_second | (~link_up & ~order_empty);

  // REGION 2 TRANSMIT MUX
  wire r2_msg_ready;
  wire [SLICES-1:0] r2_tag;
  wire [SLICES-1:0] r2_eligible;
  wire [SLICES-1:0] r2_grant;
  wire [SLICES-1:0] tag_allowed;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_r2_elig
      assign r2_tag[slice] = (fab_r2_type[slice*3+:3] == R2_DTAG);
      assign r2_eligible[slice] = fab_r2_valid[slice] &
          (~r2_tag[slice] | (~order_full & tag_allowed[slice]));
    end
  endgenerate

  wire r2_offer_ok = link_up & r2_msg_ready;

  bl2_rr_arb #(
      .N(SLICES)
  ) u_arb_r2 (
      .clk(clk),
      .rst_n(rst_n),
      .req(r2_eligible & {SLICES{r2_offer_ok}}),
      .adv(1'b1),
      .grant(r2_grant)
  );

  // WAITING DATA TAGS
  // A freed entry of the tag order queue goes to the first tag that the round robin meets, so a
  // slice just above the one that refills it can lose every entry. A slice whose tag is offered
  // and not taken waits until it is taken or stops offering, and only the waiting batch sends
  // tags. Other messages go as before.
  bl2_wait_batch #(
      .N(SLICES)
  ) u_tag_wait (
      .clk(clk),
      .rst_n(rst_n),
      .clear(~link_up),
      .passed(fab_r2_valid & r2_tag & ~r2_grant & {SLICES{r2_offer_ok}}),
      .stay(fab_r2_valid & ~r2_grant),
      .allowed(tag_allowed)
  );

  wire [SL_W-1:0] r2_sel = onehot_index(r2_grant);
  wire [2:0] r2_sel_type = fab_r2_type[r2_sel*3+:3];
  wire [R2_PAY_W-1:0] r2_sel_data = fab_r2_data[r2_sel*R2_PAY_W+:R2_PAY_W];
  wire r2_take = |r2_grant;

  assign lnk_r2_ready = r2_grant;
  assign order_push = r2_take & (r2_sel_type == R2_DTAG);
  assign order_push_slice = r2_sel;
  assign order_push_ref = data_ref(r2_sel_data);

  // REGION 1
  wire [FB_MSEQ_W-1:0] r1_ack_value;
  wire r1_ack_held;
  wire r1_peer_held;
  wire r1_ack_req;
  wire r1_ack_sent;
  wire r1_nak_valid;
  wire [FB_MSEQ_W-1:0] r1_nak_seq;
  wire r1_nak_taken;
  wire r1_peer_ack_valid;
  wire [FB_MSEQ_W-1:0] r1_peer_ack;
  wire r1_peer_nak_valid;
  wire [FB_MSEQ_W-1:0] r1_peer_nak;
  wire [LK_SLOT_W-1:0] r1_peer_nak_slot_early;
  wire r1_dlv_valid;
  wire [2:0] r1_dlv_type;
  wire r1_dlv_beat;
  wire r1_dlv_last;
  wire [FB_DREF_W-1:0] r1_dlv_ref;
  wire [FB_DREF_W-1:0] dtag_head_ref;
  wire [ORDER_DEPTH*FB_DREF_W-1:0] tag_refs;
  wire [ORDER_DEPTH-1:0] tag_write_hot;
  wire [FB_DREF_W-1:0] tag_write_ref;
  wire [ORDER_DEPTH-1:0] dtag_head_hot;  // the oldest queued tag one-hot, zero when none
  wire r1_head_hit;  // r1_dlv_ref names the oldest queued tag
  wire [BL2_BEAT_W-1:0] r1_dlv_data;
  wire r1_dlv_ready;
  wire r1_evt_valid;
  wire [7:0] r1_evt_code;
  wire [FB_MSEQ_W-1:0] r1_evt_seq;
  wire r1_evt_corrected;

  bl2_link_tx #(
      .PAY_W(BL2_BEAT_W),
      .ECC_EN(1),
      .ECC_OUT_W(FB_R1_ECC_W),
      .MULTI_EN(1),
      .MULTI_TYPE(R1_DATA),
      .INIT_TYPE(R1_INIT)
  ) u_tx_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .up(r1_up),
      .init_send(r1_init_send),
      .init_ack(r1_init_ack_out),
      .init_credit(hold_q),
      .die_id(die_id),
      .clear_done(r1_tx_clear),
      .msg_valid(r1_first_take),
      .msg_type(r1_sel_type),
      .msg_data(r1_sel_data),
      .msg_ref(order_head_ref),
      .msg_ready(r1_msg_ready),
      .msg_second(r1_msg_second),
      .ack_value(r1_ack_value),
      .ack_held(r1_ack_held),
      .ack_req(r1_ack_req),
      .ack_sent(r1_ack_sent),
      .nak_valid(r1_nak_valid),
      .nak_seq(r1_nak_seq),
      .nak_taken(r1_nak_taken),
      .peer_ack_valid(r1_peer_ack_valid),
      .peer_ack(r1_peer_ack),
      .peer_held(r1_peer_held),
      .peer_nak_valid(r1_peer_nak_valid),
      .peer_nak(r1_peer_nak),
      .peer_nak_slot_early(r1_peer_nak_slot_early),
      .to_link(to_link_q),
      .replay_limit(replay_limit_q),
      .tx_valid(lnk_tx_r1_valid),
      .tx_hdr(lnk_tx_r1_hdr),
      .tx_data(lnk_tx_r1_data),
      .tx_ecc(lnk_tx_r1_ecc),
      .init1_sent(r1_init1_sent),
      .replay_over(r1_replay_over),
      .timeout_resend(r1_timeout)
  );

  bl2_link_rx #(
      .PAY_W(BL2_BEAT_W),
      .ECC_EN(1),
      .ECC_IN_W(FB_R1_ECC_W),
      .MULTI_EN(1),
      .MULTI_TYPE(R1_DATA),
      .INIT_TYPE(R1_INIT),
      .TYPES_OK(LK_R1_TYPES),
      .OUT_HEAD_REG(1),
      .TAGS(ORDER_DEPTH)
  ) u_rx_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .listen(go),
      .up(r1_up),
      .dlv_en(r1_dlv_up_q),
      .rx_valid(lnk_rx_r1_valid),
      .rx_hdr(lnk_rx_r1_hdr),
      .rx_data(lnk_rx_r1_data),
      .rx_ecc(lnk_rx_r1_ecc),
      .init_seen(r1_init_seen),
      .init_ack(r1_init_ack_in),
      .init_die(r1_init_die),
      .init_credit(r1_init_credit),
      .peer_ack_valid(r1_peer_ack_valid),
      .peer_ack(r1_peer_ack),
      .peer_held(r1_peer_held),
      .peer_nak_valid(r1_peer_nak_valid),
      .peer_nak(r1_peer_nak),
      .peer_nak_slot_early(r1_peer_nak_slot_early),
      .ack_value(r1_ack_value),
      .ack_held(r1_ack_held),
      .ack_req(r1_ack_req),
      .ack_sent(r1_ack_sent),
      .nak_valid(r1_nak_valid),
      .nak_seq(r1_nak_seq),
      .nak_taken(r1_nak_taken),
      .clear_done(r1_rx_clear),
      .dlv_valid(r1_dlv_valid),
      .dlv_type(r1_dlv_type),
      .dlv_beat(r1_dlv_beat),
      .dlv_last(r1_dlv_last),
      .dlv_data(r1_dlv_data),
      .dlv_ref(r1_dlv_ref),
      .tag_refs(tag_refs),
      .tag_write_hot(tag_write_hot),
      .tag_write_ref(tag_write_ref),
      .tag_head(dtag_head_hot),
      .dlv_head_hit(r1_head_hit),
      .dlv_ready(r1_dlv_ready),
      .evt_msg_valid(r1_evt_valid),
      .evt_msg_code(r1_evt_code),
      .evt_msg_seq(r1_evt_seq),
      .evt_corrected(r1_evt_corrected)
  );

  // REGION 2
  wire [FB_MSEQ_W-1:0] r2_ack_value;
  wire r2_ack_held;
  wire r2_peer_held;
  wire r2_ack_req;
  wire r2_ack_sent;
  wire r2_nak_valid;
  wire [FB_MSEQ_W-1:0] r2_nak_seq;
  wire r2_nak_taken;
  wire r2_peer_ack_valid;
  wire [FB_MSEQ_W-1:0] r2_peer_ack;
  wire r2_peer_nak_valid;
  wire [FB_MSEQ_W-1:0] r2_peer_nak;
  wire [LK_SLOT_W-1:0] r2_peer_nak_slot_early;
  wire r2_dlv_valid;
  wire r2_dlv_ready;
  wire r2_evt_valid;
  wire [7:0] r2_evt_code;
  wire [FB_MSEQ_W-1:0] r2_evt_seq;

  // Region 2 has no check bits and one flit per message, so these outputs stay constant.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] r2_tx_ecc;
  wire r2_dlv_beat;
  wire r2_dlv_last;
  wire [FB_DREF_W-1:0] r2_dlv_ref;
  wire r2_head_hit;
  wire r2_evt_corrected;
  wire r2_msg_second;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_link_tx #(
      .PAY_W(R2_PAY_W),
      .ECC_EN(0),
      .ECC_OUT_W(8),
      .MULTI_EN(0),
      .MULTI_TYPE(R2_IDLE),
      .INIT_TYPE(R2_INIT)
  ) u_tx_r2 (
      .clk(clk),
      .rst_n(rst_n),
      .up(r2_up),
      .init_send(r2_init_send),
      .init_ack(r2_init_ack_out),
      .init_credit(hold_q),
      .die_id(die_id),
      .clear_done(r2_tx_clear),
      .msg_valid(r2_take),
      .msg_type(r2_sel_type),
      .msg_data(r2_sel_data),
      .msg_ref({FB_DREF_W{1'b0}}),
      .msg_ready(r2_msg_ready),
      .msg_second(r2_msg_second),
      .ack_value(r2_ack_value),
      .ack_held(r2_ack_held),
      .ack_req(r2_ack_req),
      .ack_sent(r2_ack_sent),
      .nak_valid(r2_nak_valid),
      .nak_seq(r2_nak_seq),
      .nak_taken(r2_nak_taken),
      .peer_ack_valid(r2_peer_ack_valid),
      .peer_ack(r2_peer_ack),
      .peer_held(r2_peer_held),
      .peer_nak_valid(r2_peer_nak_valid),
      .peer_nak(r2_peer_nak),
      .peer_nak_slot_early(r2_peer_nak_slot_early),
      .to_link(to_link_q),
      .replay_limit(replay_limit_q),
      .tx_valid(lnk_tx_r2_valid),
      .tx_hdr(lnk_tx_r2_hdr),
      .tx_data(lnk_tx_r2_data),
      .tx_ecc(r2_tx_ecc),
      .init1_sent(r2_init1_sent),
      .replay_over(r2_replay_over),
      .timeout_resend(r2_timeout)
  );

  bl2_link_rx #(
      .PAY_W(R2_PAY_W),
      .ECC_EN(0),
      .ECC_IN_W(8),
      .MULTI_EN(0),
      .MULTI_TYPE(R2_IDLE),
      .INIT_TYPE(R2_INIT),
      .TYPES_OK(LK_R2_TYPES),
      .OUT_HEAD_REG(1),
      .TAGS(ORDER_DEPTH)
  ) u_rx_r2 (
      .clk(clk),
      .rst_n(rst_n),
      .listen(go),
      .up(r2_up),
      .dlv_en(r2_dlv_up_q),
      .rx_valid(lnk_rx_r2_valid),
      .rx_hdr(lnk_rx_r2_hdr),
      .rx_data(lnk_rx_r2_data),
      .rx_ecc(8'd0),
      .init_seen(r2_init_seen),
      .init_ack(r2_init_ack_in),
      .init_die(r2_init_die),
      .init_credit(r2_init_credit),
      .peer_ack_valid(r2_peer_ack_valid),
      .peer_ack(r2_peer_ack),
      .peer_held(r2_peer_held),
      .peer_nak_valid(r2_peer_nak_valid),
      .peer_nak(r2_peer_nak),
      .peer_nak_slot_early(r2_peer_nak_slot_early),
      .ack_value(r2_ack_value),
      .ack_held(r2_ack_held),
      .ack_req(r2_ack_req),
      .ack_sent(r2_ack_sent),
      .nak_valid(r2_nak_valid),
      .nak_seq(r2_nak_seq),
      .nak_taken(r2_nak_taken),
      .clear_done(r2_rx_clear),
      .dlv_valid(r2_dlv_valid),
      .dlv_type(lnk_r2_dlv_type),
      .dlv_beat(r2_dlv_beat),
      .dlv_last(r2_dlv_last),
      .dlv_data(lnk_r2_dlv_data),
      .dlv_ref(r2_dlv_ref),
      .tag_refs({(ORDER_DEPTH * FB_DREF_W) {1'b0}}),
      .tag_write_hot({ORDER_DEPTH{1'b0}}),
      .tag_write_ref({FB_DREF_W{1'b0}}),
      .tag_head({ORDER_DEPTH{1'b0}}),
      .dlv_head_hit(r2_head_hit),
      .dlv_ready(r2_dlv_ready),
      .evt_msg_valid(r2_evt_valid),
      .evt_msg_code(r2_evt_code),
      .evt_msg_seq(r2_evt_seq),
      .evt_corrected(r2_evt_corrected)
  );

  // DATA TAG PAIRING ON RECEIVE
  // Data tags wait here in arrival order, and a data message goes to the slice of the oldest tag
  // when it names that tag. Tags and data messages leave the sender in the same order, so a data
  // message that names a younger tag, or the tag waiting on region 2, shows that the older tags
  // lost their data. Those are dropped one every other cycle, each with a notice to its slice.
  // A data message that names no tag is parked beside the queue so that region 1 keeps moving.
  // It is delivered when its own tag comes, and dropped as a stray when a later data message
  // pairs first, when its tracker sends again, or at the pairing bound. A copy of the parked
  // message is dropped at the head.
  reg [FB_DREF_W-1:0] tag_ref_q[0:ORDER_DEPTH-1];
  reg [SL_W-1:0] tag_slice_q[0:ORDER_DEPTH-1];
  reg [ORDER_DEPTH-1:0] tag_live_q;
  reg [TAG_PTR_W-1:0] tag_wr_q;
  reg [TAG_PTR_W-1:0] tag_rd_q;
  reg [ORDER_DEPTH-1:0] tag_rd_hot_q;  // tag_rd_q one-hot, for the head reads
  reg dtag_full_q;  // every entry live, kept apart from the live bits for the delivery valid

  wire dtag_push;
  wire dtag_pop;
  wire dtag_full = dtag_full_q;
  assign dtag_head_hot = tag_live_q & tag_rd_hot_q;
  wire dtag_empty = ~|dtag_head_hot;
  reg [SL_W-1:0] dtag_head;
  reg [FB_DREF_W-1:0] dtag_head_read;
  integer head_index;

  // The head is read by AND-OR on the one-hot pointer, which also marks the oldest tag for the
  // region 1 receive side's tag hits.
  always @* begin
    dtag_head = {SL_W{1'b0}};
    dtag_head_read = {FB_DREF_W{1'b0}};
    for (head_index = 0; head_index < ORDER_DEPTH; head_index = head_index + 1) begin
      dtag_head = dtag_head | ({SL_W{tag_rd_hot_q[head_index]}} & tag_slice_q[head_index]);
      dtag_head_read = dtag_head_read | ({FB_DREF_W{tag_rd_hot_q[head_index]}} & tag_ref_q[head_index]);
    end
  end

  assign dtag_head_ref = dtag_head_read;

  genvar tag_slot;
  generate
    for (tag_slot = 0; tag_slot < ORDER_DEPTH; tag_slot = tag_slot + 1) begin : g_tag_refs
      assign tag_refs[tag_slot*FB_DREF_W+:FB_DREF_W] = tag_ref_q[tag_slot];
      assign tag_write_hot[tag_slot] = dtag_push & (tag_wr_q == tag_slot[TAG_PTR_W-1:0]);
    end
  endgenerate

  assign tag_write_ref = data_ref(lnk_r2_dlv_data);

  wire r2_is_tag = (lnk_r2_dlv_type == R2_DTAG);
  wire [SL_W-1:0] r2_slice = tag_slice(lnk_r2_dlv_data[B2_RTAG_LSB+RTAG_SLICE_LSB+:SL_W]);
  wire r1_is_data = (r1_dlv_type == R1_DATA);
  wire [SL_W-1:0] r1_slice = r1_is_data ? dtag_head : tag_slice(r1_dlv_data[B1_RTAG_LSB+RTAG_SLICE_LSB+:SL_W]);

  always @(posedge clk) begin
    if (dtag_push) begin
      tag_ref_q[tag_wr_q] <= tag_write_ref;
      tag_slice_q[tag_wr_q] <= r2_slice;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q <= {ORDER_DEPTH{1'b0}};
      tag_wr_q <= {TAG_PTR_W{1'b0}};
      tag_rd_q <= {TAG_PTR_W{1'b0}};
      tag_rd_hot_q <= {{(ORDER_DEPTH - 1) {1'b0}}, 1'b1};
      dtag_full_q <= 1'b0;
    end else if (!link_up) begin
      tag_live_q <= {ORDER_DEPTH{1'b0}};
      tag_wr_q <= {TAG_PTR_W{1'b0}};
      tag_rd_q <= {TAG_PTR_W{1'b0}};
      tag_rd_hot_q <= {{(ORDER_DEPTH - 1) {1'b0}}, 1'b1};
      dtag_full_q <= 1'b0;
    end else begin
      dtag_full_q <= (dtag_full_q | (dtag_push & (tag_wr_q + 1'b1 == tag_rd_q))) & ~dtag_pop;
      if (dtag_push) begin
        tag_live_q[tag_wr_q] <= 1'b1;
        tag_wr_q <= tag_wr_q + 1'b1;
      end
      if (dtag_pop) begin
        tag_live_q[tag_rd_q] <= 1'b0;
        tag_rd_q <= tag_rd_q + 1'b1;
        tag_rd_hot_q <= {tag_rd_hot_q[ORDER_DEPTH-2:0], tag_rd_hot_q[ORDER_DEPTH-1]};
      end
    end
  end

  // Search of every queued tag and of the tag on region 2, registered. Its result holds for the
  // same data message in the next cycle, because the head's own drops never take a named tag.
  // A pop for the parked message can, so it makes the search run again.
  reg [ORDER_DEPTH-1:0] tag_named;
  reg later_named_q;
  reg copy_q;  // the data message at the head has the same reference as the parked one
  reg search_q;
  reg skip_seen_q;
  reg drop_q;
  reg stray_beat_q;  // beat 1 of a stray data message is still to be dropped
  reg data_mid_q;  // a slice took beat 0 from the head and beat 1 is due
  reg head_held_q;  // the head was offered and not taken

  // Parked data message
  reg park_valid_q;
  reg park_fill_q;  // beat 1 still to come from the head
  reg park_tagged_q;  // its tag is queued or next in line on region 2
  reg park_beat_q;
  reg park_first_q;  // its tag is the oldest
  reg park_skip_q;  // an older tag is ahead of its own
  reg park_skip_seen_q;
  reg park_stale_q;  // its tracker has sent again since it was parked
  reg [FB_DREF_W-1:0] park_ref_q;
  reg [BL2_BEAT_W-1:0] park_beat0_q;
  reg [BL2_BEAT_W-1:0] park_beat1_q;
  reg [15:0] park_time_q;

  integer tag_index;

  always @* begin
    for (tag_index = 0; tag_index < ORDER_DEPTH; tag_index = tag_index + 1)
      tag_named[tag_index] = tag_live_q[tag_index] & (tag_ref_q[tag_index] == r1_dlv_ref);
  end

  wire [FB_DREF_W-1:0] r2_ref = data_ref(lnk_r2_dlv_data);
  wire r2_tag_named = r2_dlv_valid & r2_is_tag & (r2_ref == r1_dlv_ref);
  wire r2_tag_parked = r2_dlv_valid & r2_is_tag & (r2_ref == park_ref_q);
  wire r1_data_first = r1_dlv_valid & r1_is_data & ~r1_dlv_beat;
  wire r1_data_second = r1_dlv_valid & r1_is_data & r1_dlv_beat;
  wire head_named = r1_head_hit;
  wire park_owned = park_valid_q & park_tagged_q;

  // Head decisions
  wire pair_first = r1_data_first & head_named & ~drop_q & ~park_owned;
  wire pair_miss = pair_up_q & r1_data_first & ~head_named;
  wire head_copy = pair_up_q & r1_data_first & search_q & copy_q;
  wire drop_want = pair_miss & search_q & later_named_q & ~copy_q & ~park_valid_q & ~dtag_empty & ~drop_q;
  wire park_enter = pair_miss & search_q & ~later_named_q & ~copy_q & ~park_valid_q;
  wire park_load = park_fill_q & r1_data_second;

  // Parked message decisions
  wire park_send = pair_up_q & park_first_q & ~head_held_q;
  wire park_take = park_send & fab_r1_dlv_ready[dtag_head];
  wire park_drop_want = park_skip_q & ~drop_q;
  wire park_pair_stray = park_valid_q & ~park_tagged_q & pair_up_q & r1_data_first &
      (head_named | (search_q & later_named_q & ~copy_q));
  wire park_over = pair_up_q & park_valid_q & ~park_tagged_q & ~park_fill_q & (pair_bound_q != 16'd0) &
      (park_time_q >= pair_bound_q);
  wire park_stale_stray = park_valid_q & park_stale_q & ~park_fill_q;
  wire park_stray = park_pair_stray | park_over | park_stale_stray;
  wire park_leave = park_stray | (park_take & park_beat_q);

  wire r1_stray_first = head_copy & ~park_stray & ~park_drop_want;
  wire r1_stray = r1_stray_first | (r1_data_second & stray_beat_q);
  wire pair_wait = pair_up_q & r1_data_first & ~r1_dlv_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      later_named_q <= 1'b0;
      copy_q <= 1'b0;
      search_q <= 1'b0;
      skip_seen_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      later_named_q <= pair_wait & ((|tag_named) | r2_tag_named);
      copy_q <= pair_wait & park_valid_q & (r1_dlv_ref == park_ref_q);
      search_q <= pair_wait & ~(park_valid_q & dtag_pop);
      skip_seen_q <= pair_wait & (skip_seen_q | drop_want);
      drop_q <= (drop_want | park_drop_want) & pair_up_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_beat_q <= 1'b0;
      data_mid_q <= 1'b0;
    end else if (!pair_up_q) begin
      stray_beat_q <= 1'b0;
      data_mid_q <= 1'b0;
    end else begin
      if (r1_stray_first) stray_beat_q <= 1'b1;
      else if (r1_stray) stray_beat_q <= 1'b0;
      if (r1_dlv_ready & r1_data_first & pair_first) data_mid_q <= 1'b1;
      else if (r1_dlv_ready & r1_data_second & data_mid_q) data_mid_q <= 1'b0;
    end
  end

  // LATER SENDS OF THE PARKED TRACKER
  // A data message answers only a send made before it arrived, so the parked one is stale once its
  // tracker sends again, and its reference can then come round only on a later tag. For code 0
  // that is a broadcast of its rtag leaving on this link, and for code 1 a cast-out command of its
  // rtag at the region 1 head, ahead of the new data on region 1. The broadcast is compared a cycle
  // late, off the transmit path, because the other die cannot answer it that soon. A parked message
  // already offered to a slice is held until taken, as any delivery is.
  reg bcast_sent_q;
  reg [FB_RTAG_W-1:0] bcast_rtag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_sent_q <= 1'b0;
      bcast_rtag_q <= {FB_RTAG_W{1'b0}};
    end else begin
      bcast_sent_q <= r1_first_take & (r1_sel_type == R1_BCAST);
      if (r1_first_take) bcast_rtag_q <= r1_sel_data[B1_RTAG_LSB+:FB_RTAG_W];
    end
  end

  wire [FB_RTAG_W-1:0] park_rtag = park_ref_q[DREF_RTAG_LSB+:FB_RTAG_W];
  wire park_later_bcast = bcast_sent_q & ~park_ref_q[DREF_CODE] & (bcast_rtag_q == park_rtag);
  wire park_later_co = r1_dlv_valid & (r1_dlv_type == R1_CO) & park_ref_q[DREF_CODE] &
      (r1_dlv_data[B1_RTAG_LSB+:FB_RTAG_W] == park_rtag);
  wire park_stale_set = park_valid_q & ~park_send & ~park_beat_q & (park_later_bcast | park_later_co);
  wire park_stale = park_stale_q | park_stale_set;

  // PARK
  always @(posedge clk) begin
    if (park_enter) begin
      park_ref_q <= r1_dlv_ref;
      park_beat0_q <= r1_dlv_data;
    end
    if (park_load) park_beat1_q <= r1_dlv_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
      park_fill_q <= 1'b0;
      park_tagged_q <= 1'b0;
      park_beat_q <= 1'b0;
      park_skip_seen_q <= 1'b0;
      park_stale_q <= 1'b0;
      park_time_q <= 16'd0;
    end else if (!pair_up_q) begin
      park_valid_q <= 1'b0;
      park_fill_q <= 1'b0;
      park_tagged_q <= 1'b0;
      park_stale_q <= 1'b0;
    end else if (park_enter) begin
      park_valid_q <= 1'b1;
      park_fill_q <= 1'b1;
      park_tagged_q <= r2_tag_named;
      park_beat_q <= 1'b0;
      park_skip_seen_q <= 1'b0;
      park_stale_q <= 1'b0;
      park_time_q <= 16'd0;
    end else begin
      if (park_leave) park_valid_q <= 1'b0;
      park_stale_q <= park_valid_q & ~park_leave & park_stale;
      if (park_load) park_fill_q <= 1'b0;
      if (park_valid_q & r2_tag_parked) park_tagged_q <= 1'b1;
      if (park_take) park_beat_q <= ~park_beat_q;
      if (park_drop_want) park_skip_seen_q <= 1'b1;
      if (park_valid_q && !park_fill_q && (park_time_q != 16'hFFFF)) park_time_q <= park_time_q + 16'd1;
    end
  end

  // Where its own tag stands, registered off the delivery path. In the cycle of a drop the tag
  // after the head is compared, so that drops come every other cycle as for the head.
  wire [TAG_PTR_W-1:0] tag_rd_next = tag_rd_q + 1'b1;
  wire park_cmp_live = drop_q ? tag_live_q[tag_rd_next] : ~dtag_empty;
  wire [FB_DREF_W-1:0] park_cmp_ref = drop_q ? tag_ref_q[tag_rd_next] : dtag_head_ref;
  wire park_compare = pair_up_q & park_owned & ~park_fill_q & ~park_leave & ~park_stale & park_cmp_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_first_q <= 1'b0;
      park_skip_q <= 1'b0;
    end else begin
      park_first_q <= park_compare & (park_cmp_ref == park_ref_q);
      park_skip_q <= park_compare & (park_cmp_ref != park_ref_q) & ~park_drop_want;
    end
  end

  // DELIVERY STALL
  // Each region counts the cycles in a row in which its delivery waits untaken, including a data
  // message that waits for its tag. A dropped tag restarts the region 1 count, because dropping
  // is progress and takes at most two cycles for each tag the queue holds.
  reg [15:0] r1_stall_q;
  reg [15:0] r2_stall_q;
  wire r1_moved = r1_dlv_ready | park_take | drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_stall_q <= 16'd0;
      r2_stall_q <= 16'd0;
    end else begin
      if (!pair_up_q || !(r1_dlv_valid || park_send) || r1_moved) r1_stall_q <= 16'd0;
      else if (r1_stall_q != 16'hFFFF) r1_stall_q <= r1_stall_q + 16'd1;
      if (!pair_up_q || !r2_dlv_valid || r2_dlv_ready) r2_stall_q <= 16'd0;
      else if (r2_stall_q != 16'hFFFF) r2_stall_q <= r2_stall_q + 16'd1;
    end
  end

  assign stall_over = pair_up_q & (stall_limit_q != 16'd0) &
                      ((r1_stall_q >= stall_limit_q) | (r2_stall_q >= stall_limit_q));

  // RECEIVE DEMUX
  // The parked message takes the region 1 port when its tag is the oldest, unless the head was
  // offered and not taken in the cycle before.
  wire [SLICES-1:0] r1_head_valid;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_demux
      assign lnk_r2_dlv_valid[slice] = r2_dlv_valid & (r2_slice == slice[SL_W-1:0]) & (~r2_is_tag | ~dtag_full);
      assign r1_head_valid[slice] = r1_dlv_valid & (r1_slice == slice[SL_W-1:0]) &
          (~r1_is_data | (r1_dlv_beat ? data_mid_q : pair_first));
      assign lnk_r1_dlv_valid[slice] = park_send ? (dtag_head == slice[SL_W-1:0]) : r1_head_valid[slice];
      assign lnk_tag_drop[slice] = drop_q & (dtag_head == slice[SL_W-1:0]);
    end
  endgenerate

  wire head_take = ~park_send & (|(r1_head_valid & fab_r1_dlv_ready));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_held_q <= 1'b0;
    else head_held_q <= pair_up_q & ~park_send & (|r1_head_valid) & ~head_take;
  end

  assign r2_dlv_ready = |(lnk_r2_dlv_valid & fab_r2_dlv_ready);
  assign r1_dlv_ready = head_take | r1_stray | park_enter | park_load;
  assign lnk_r1_dlv_type = park_send ? R1_DATA : r1_dlv_type;
  assign lnk_r1_dlv_beat = park_send ? park_beat_q : r1_dlv_beat;
  assign lnk_r1_dlv_data = ~park_send ? r1_dlv_data : park_beat_q ? park_beat1_q : park_beat0_q;

  assign dtag_push = r2_dlv_ready & r2_is_tag;
  assign dtag_pop = (head_take & r1_is_data & r1_dlv_last) | drop_q | (park_take & park_beat_q);

  // EVENTS
  // Region 1 and region 2 message events and corrected region-1 beats each have a port of their
  // own. Link down, an INIT from the wrong die and the time-out resends of both regions share the
  // last port, where time-outs in one cycle with another event or with each other are counted once.
  wire [7:0] syn_base = {3'b000, 1'b0, remote_die, LINK_NUM};

  reg down_q;
  reg [7:0] down_cause_q;
  reg down_fatal_q;
  reg time_q;
  reg time_region_q;
  reg stray_q;
  reg skip_q;
  reg [FB_SEQ_W-1:0] skip_seq_q;
  reg wrong_q;  // an INIT from the wrong die was seen since the link was last up or off
  reg wrong_event_q;
  reg [1:0] wrong_die_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_q <= 1'b0;
      skip_q <= 1'b0;
      skip_seq_q <= {FB_SEQ_W{1'b0}};
      down_q <= 1'b0;
      down_cause_q <= 8'd0;
      down_fatal_q <= 1'b0;
      time_q <= 1'b0;
      time_region_q <= 1'b0;
      wrong_q <= 1'b0;
      wrong_event_q <= 1'b0;
      wrong_die_q <= 2'd0;
    end else begin
      stray_q <= r1_stray_first | park_stray;
      skip_q <= ((drop_want & ~skip_seen_q) | (park_drop_want & ~park_skip_seen_q)) & link_up;
      if (drop_want | park_drop_want) skip_seq_q <= dtag_head_ref[DREF_SEQ_LSB+:FB_SEQ_W];
      down_q <= (link_up & (~go | restart)) | hold_fail;
      down_cause_q <= hold_fail ? LK_DOWN_REINIT_FAIL : ~go ? LK_DOWN_CTRL : replay_over ? LK_DOWN_REPLAY :
                      peer_restart_plain ? LK_DOWN_INIT : peer_restart_credit ? LK_DOWN_CREDIT_PEER :
                      stall_over ? LK_DOWN_STALL : LK_DOWN_CREDIT;
      down_fatal_q <= ras_link_en & ~credit_restart;
      time_q <= r1_timeout | r2_timeout;
      time_region_q <= ~r1_timeout;

      // One event per episode, held back while a down event takes the port.
      if (~go | link_up) wrong_q <= 1'b0;
      else if (init_wrong) wrong_q <= 1'b1;
      if (init_wrong & ~wrong_q & go & ~link_up) begin
        wrong_event_q <= 1'b1;
        wrong_die_q <= init_wrong_die;
      end else if (~down_q) begin
        wrong_event_q <= 1'b0;
      end
    end
  end

  wire wrong_send = wrong_event_q & ~down_q;

  wire [15:0] r1_syn = {r1_evt_seq, syn_base};
  wire [15:0] r2_syn = {r2_evt_seq, syn_base | (8'd1 << LK_SYN_REGION)};
  wire [15:0] corr_syn = {8'd0, syn_base};
  wire [15:0] pair_syn = {skip_q ? skip_seq_q : 8'd0, syn_base};
  wire [15:0] link_syn = down_q ? {down_cause_q, syn_base} :
                         wrong_send ? {6'd0, wrong_die_q, syn_base} :
                         {8'd0, syn_base | ({7'd0, time_region_q} << LK_SYN_REGION)};

  // A stray data message is a requester event, with sequence number 0 in its syndrome, and so is
  // each data message's first dropped tag, with the tag's sequence number.
  assign lnk_evt_valid = {stray_q | skip_q, down_q | wrong_send | time_q, r1_evt_corrected, r2_evt_valid, r1_evt_valid};
  assign lnk_evt_unit = {BL2_UNIT_FREQ, {(EVT_PORTS - 1) {BL2_UNIT_LINK}}};
  assign lnk_evt_code = {FQ_EVT_STRAY, down_q ? LK_EVT_DOWN : wrong_send ? LK_EVT_INIT_ID : LK_EVT_TIMEOUT,
                         LK_EVT_CORRECTED, r2_evt_code, r1_evt_code};
  assign lnk_evt_addr = {EVT_PORTS * BL2_PA_W{1'b0}};
  assign lnk_evt_syndrome = {pair_syn, link_syn, corr_syn, r2_syn, r1_syn};
  assign lnk_evt_fatal = {1'b0, down_q & down_fatal_q, 3'b000};

endmodule
