// Transmit side of one link region with its resend buffer, message numbers, ack and nak fields
module bl2_link_tx #(
    parameter integer PAY_W = 256,
    parameter integer ECC_EN = 1,
    parameter integer ECC_OUT_W = 32,
    parameter integer MULTI_EN = 1,
    parameter [2:0] MULTI_TYPE = 3'd3,
    parameter [2:0] INIT_TYPE = 3'd7,
    parameter integer RESEND_DEPTH = 16
) (
    clk,
    rst_n,
    up,
    init_send,
    init_ack,
    init_credit,
    die_id,
    clear_done,
    msg_valid,
    msg_type,
    msg_data,
    msg_ref,
    msg_ready,
    msg_second,
    ack_value,
    ack_held,
    ack_req,
    ack_sent,
    nak_valid,
    nak_seq,
    nak_taken,
    peer_ack_valid,
    peer_ack,
    peer_held,
    peer_nak_valid,
    peer_nak,
    peer_nak_slot_early,
    to_link,
    replay_limit,
    tx_valid,
    tx_hdr,
    tx_data,
    tx_ecc,
    init1_sent,
    replay_over,
    timeout_resend
);

`include "bl2_fabric.vh"

  localparam integer SLOTS = 1 << LK_SLOT_W;
  localparam integer FLITS = (MULTI_EN != 0) ? 2 : 1;
  localparam integer BUF_AW = (MULTI_EN != 0) ? LK_SLOT_W + 1 : LK_SLOT_W;
  localparam integer BUF_W = (MULTI_EN != 0) ? PAY_W + FB_DREF_W : PAY_W;
  localparam integer WORDS = PAY_W / 64;

  input wire clk;
  input wire rst_n;
  input wire up;
  input wire init_send;
  input wire init_ack;
  input wire init_credit;
  input wire [1:0] die_id;
  output wire clear_done;
  input wire msg_valid;
  input wire [2:0] msg_type;
  input wire [PAY_W-1:0] msg_data;
  input wire [FB_DREF_W-1:0] msg_ref;  // header of beat 0 of a two-flit message
  output wire msg_ready;
  output wire msg_second;
  input wire [FB_MSEQ_W-1:0] ack_value;
  input wire ack_held;
  input wire ack_req;
  output wire ack_sent;
  input wire nak_valid;
  input wire [FB_MSEQ_W-1:0] nak_seq;
  output wire nak_taken;
  input wire peer_ack_valid;
  input wire [FB_MSEQ_W-1:0] peer_ack;
  input wire peer_held;
  input wire peer_nak_valid;
  input wire [FB_MSEQ_W-1:0] peer_nak;
  input wire [LK_SLOT_W-1:0] peer_nak_slot_early;
  input wire [15:0] to_link;
  input wire [7:0] replay_limit;
  output reg tx_valid;
  output reg [FH_W-1:0] tx_hdr;
  output reg [PAY_W-1:0] tx_data;
  output reg [ECC_OUT_W-1:0] tx_ecc;
  output reg init1_sent;
  output reg replay_over;
  output reg timeout_resend;

  // FLIT KINDS
  localparam [1:0] KIND_INIT = 2'd0;
  localparam [1:0] KIND_IDLE = 2'd1;
  localparam [1:0] KIND_NEW = 2'd2;
  localparam [1:0] KIND_RESEND = 2'd3;

  // WINDOW
  reg [FB_MSEQ_W-1:0] seq_next_q;  // number of the next new message
  reg [FB_MSEQ_W-1:0] seq_base_q;  // oldest unacknowledged message
  reg [FB_MSEQ_W-1:0] unacked_q;  // seq_next_q - seq_base_q
  wire window_room = (unacked_q < SLOTS[FB_MSEQ_W-1:0]);

  reg [2:0] slot_type_q[0:SLOTS-1];
  reg [7:0] slot_resends_q[0:SLOTS-1];
  reg [15:0] slot_stamp_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_stamped_q;
  reg [15:0] now_q;
  reg [15:0] timer_q;

  // RESEND QUEUE
  wire resend_push;
  wire [FB_MSEQ_W-1:0] resend_push_seq;
  wire resend_pop;
  wire [FB_MSEQ_W-1:0] resend_head;
  wire resend_full;
  wire resend_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(RESEND_DEPTH+1)-1:0] resend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(RESEND_DEPTH),
      .WIDTH(FB_MSEQ_W)
  ) u_resend_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(resend_push),
      .wdata(resend_push_seq),
      .pop(resend_pop),
      .rdata(resend_head),
      .full(resend_full),
      .empty(resend_empty),
      .count(resend_count)
  );

  assign clear_done = resend_empty;

  // ISSUE STAGE
  wire direct_resend;
  reg second_q;  // beat 1 of a two-flit message is issued next
  reg second_resend_q;
  reg [FB_MSEQ_W-1:0] second_seq_q;

  reg t1_valid_q;
  reg [1:0] t1_kind_q;
  reg [2:0] t1_type_q;
  reg [FB_MSEQ_W-1:0] t1_seq_q;
  reg t1_beat_q;
  reg t1_last_q;
  reg t1_init_ack_q;
  reg t1_init_credit_q;
  reg [PAY_W-1:0] t1_data_q;
  reg [FB_DREF_W-1:0] t1_ref_q;
  reg [FB_MSEQ_W-1:0] ack_last_q;

  wire head_offset_ok = ((resend_head - seq_base_q) < unacked_q);
  wire t1_carries_ack = t1_valid_q & t1_last_q & (t1_kind_q != KIND_INIT);
  wire ack_due = (ack_value != ack_last_q) | ack_req | nak_valid;

  wire issue_init = init_send & ~up;
  wire issue_second = up & second_q;
  wire queued_resend = up & ~second_q & ~resend_empty & head_offset_ok;
  wire issue_resend = direct_resend | queued_resend;
  wire drop_resend = up & ~second_q & ~resend_empty & ~head_offset_ok;
  // A new message goes ahead of a resend that wants the direct path in the same cycle, and the
  // resend then waits one message in the queue. This keeps msg_ready clear of the nak compare,
  // which it cannot follow within the cycle.
  wire new_ok = up & ~second_q & resend_empty & window_room;
  wire issue_new = new_ok & msg_valid;
  // Idle flits also go out while messages are unacknowledged, because each names the next new
  // number and so shows the receiver a message lost just before the region went quiet.
  wire tail_due = (unacked_q != {FB_MSEQ_W{1'b0}});
  wire issue_idle = up & ~second_q & resend_empty & ~direct_resend & ~issue_new & (ack_due | tail_due) &
                    ~t1_carries_ack;

  assign msg_ready = (up & second_q & ~second_resend_q) | new_ok;
  assign msg_second = up & second_q & ~second_resend_q;

  wire take_new = issue_new | (issue_second & ~second_resend_q);
  wire new_multi = (MULTI_EN != 0) && (msg_type == MULTI_TYPE);
  wire [FB_MSEQ_W-1:0] resend_seq = direct_resend ? resend_push_seq : resend_head;
  wire [LK_SLOT_W-1:0] resend_slot = resend_seq[LK_SLOT_W-1:0];
  wire resend_multi = (MULTI_EN != 0) && (slot_type_q[resend_slot] == MULTI_TYPE);

  assign resend_pop = queued_resend | drop_resend | (~up & ~resend_empty);

  // RESEND BUFFER
  wire buf_we = take_new;
  wire [BUF_AW-1:0] buf_waddr;
  wire buf_re = issue_resend | (issue_second & second_resend_q);
  wire [BUF_AW-1:0] buf_raddr;
  wire [BUF_W-1:0] buf_wdata;
  wire [BUF_W-1:0] buf_rdata;
  wire [FB_DREF_W-1:0] buf_rref;

  // Only a region with data messages keeps their tag references in the buffer. An unread column
  // of the buffer would be a macro that synthesis removes, and the equivalence check could not
  // pair it.
  generate
    if (MULTI_EN != 0) begin : g_two_beats
      assign buf_waddr = {seq_next_q[LK_SLOT_W-1:0], issue_second};
      assign buf_raddr = issue_second ? {second_seq_q[LK_SLOT_W-1:0], 1'b1} : {resend_slot, 1'b0};
      assign buf_wdata = {msg_ref, msg_data};
      assign buf_rref = buf_rdata[PAY_W+:FB_DREF_W];
    end else begin : g_one_beat
      assign buf_waddr = seq_next_q[LK_SLOT_W-1:0];
      assign buf_raddr = resend_slot;
      assign buf_wdata = msg_data;
      assign buf_rref = {FB_DREF_W{1'b0}};
    end
  endgenerate

  bl2_ram_1r1w #(
      .DEPTH(SLOTS * FLITS),
      .WIDTH(BUF_W)
  ) u_resend_buf (
      .clk(clk),
      .re(buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .we(buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata)
  );

  // ISSUE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      second_resend_q <= 1'b0;
      second_seq_q <= {FB_MSEQ_W{1'b0}};
      t1_valid_q <= 1'b0;
      t1_kind_q <= KIND_IDLE;
      t1_type_q <= 3'd0;
      t1_seq_q <= {FB_MSEQ_W{1'b0}};
      t1_beat_q <= 1'b0;
      t1_last_q <= 1'b0;
      t1_init_ack_q <= 1'b0;
      t1_init_credit_q <= 1'b0;
    end else begin
      t1_valid_q <= issue_init | issue_second | issue_resend | issue_new | issue_idle;
      t1_init_ack_q <= init_ack;
      t1_init_credit_q <= init_credit;
      if (issue_init) begin
        t1_kind_q <= KIND_INIT;
        t1_type_q <= INIT_TYPE;
        t1_seq_q <= {FB_MSEQ_W{1'b0}};
        t1_beat_q <= 1'b0;
        t1_last_q <= 1'b1;
      end else if (issue_second) begin
        t1_kind_q <= second_resend_q ? KIND_RESEND : KIND_NEW;
        t1_type_q <= MULTI_TYPE;
        t1_seq_q <= second_seq_q;
        t1_beat_q <= 1'b1;
        t1_last_q <= 1'b1;
      end else if (issue_resend) begin
        t1_kind_q <= KIND_RESEND;
        t1_type_q <= slot_type_q[resend_slot];
        t1_seq_q <= resend_seq;
        t1_beat_q <= 1'b0;
        t1_last_q <= ~resend_multi;
      end else if (issue_new) begin
        t1_kind_q <= KIND_NEW;
        t1_type_q <= msg_type;
        t1_seq_q <= seq_next_q;
        t1_beat_q <= 1'b0;
        t1_last_q <= ~new_multi;
      end else begin
        t1_kind_q <= KIND_IDLE;
        t1_type_q <= 3'd0;
        t1_seq_q <= seq_next_q;
        t1_beat_q <= 1'b0;
        t1_last_q <= 1'b1;
      end

      // The number and kind of a second flit load in every cycle without one, so that only
      // second_q waits for the slot type of a resend.
      if (!up) begin
        second_q <= 1'b0;
      end else if (issue_second) begin
        second_q <= 1'b0;
      end else begin
        second_q <= (issue_resend & resend_multi) | (issue_new & new_multi);
        second_resend_q <= issue_resend;
        second_seq_q <= issue_resend ? resend_seq : seq_next_q;
      end
    end
  end

  // Payload flops carry no control, so they take no reset.
  always @(posedge clk) begin
    if (take_new) t1_data_q <= msg_data;
    else t1_data_q <= {PAY_W{1'b0}};
    if (take_new) t1_ref_q <= msg_ref;
    else t1_ref_q <= {FB_DREF_W{1'b0}};
  end

  // FLIT BUILD
  reg [15:0] crc_run_q;
  wire [PAY_W-1:0] init_payload;

  assign init_payload[1:0] = die_id;
  assign init_payload[LK_INIT_ACK] = t1_init_ack_q;
  assign init_payload[LK_INIT_CREDIT] = t1_init_credit_q;
  assign init_payload[PAY_W-1:LK_INIT_CREDIT+1] = {(PAY_W - LK_INIT_CREDIT - 1) {1'b0}};

  wire [PAY_W-1:0] flit_payload = (t1_kind_q == KIND_RESEND) ? buf_rdata[PAY_W-1:0] :
                                  (t1_kind_q == KIND_INIT) ? init_payload : t1_data_q;
  wire [FB_DREF_W-1:0] flit_ref = (t1_kind_q == KIND_RESEND) ? buf_rref : t1_ref_q;
  wire ref_flit = (MULTI_EN != 0) && !t1_last_q && (t1_kind_q != KIND_INIT) && (t1_kind_q != KIND_IDLE);

  assign nak_taken = t1_carries_ack & nak_valid;
  assign ack_sent = t1_carries_ack;

  // The ack fields ride on the last flit, so beat 0 of a data message carries its tag reference
  // in the same bits.
  wire [FB_DREF_W-1:0] ack_fields = {
    t1_carries_ack & ack_held,
    nak_taken ? nak_seq : {FB_MSEQ_W{1'b0}},
    nak_taken,
    t1_carries_ack ? ack_value : {FB_MSEQ_W{1'b0}},
    t1_carries_ack
  };

  wire [FH_W-1:0] flit_hdr_body;
  assign flit_hdr_body[FH_TYPE_LSB+:3] = t1_type_q;
  assign flit_hdr_body[FH_MSEQ_LSB+:FB_MSEQ_W] = t1_seq_q;
  assign flit_hdr_body[FH_LAST] = t1_last_q;
  assign flit_hdr_body[FH_DREF_LSB+:FB_DREF_W] = ref_flit ? flit_ref : ack_fields;
  assign flit_hdr_body[FH_CRC_LSB+:FB_CRC_W] = {FB_CRC_W{1'b0}};

  wire [15:0] crc_in = t1_beat_q ? crc_run_q : LK_CRC_INIT;
  wire [15:0] crc_out;

  bl2_crc16 #(
      .DATA_W(LK_FLIT_CRC_W + PAY_W)
  ) u_crc (
      .crc_in(crc_in),
      .data({flit_hdr_body[LK_FLIT_CRC_W-1:0], flit_payload}),
      .crc_out(crc_out)
  );

  wire [FH_W-1:0] flit_hdr = t1_last_q ?
      {crc_out, flit_hdr_body[LK_FLIT_CRC_W-1:0]} : flit_hdr_body;

  wire [ECC_OUT_W-1:0] flit_ecc;

  genvar word;
  generate
    if (ECC_EN != 0) begin : g_ecc
      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        bl2_secded_enc #(
            .DATA_W(64)
        ) u_enc (
            .data(flit_payload[word*64+:64]),
            .check(flit_ecc[word*8+:8])
        );
      end
    end else begin : g_no_ecc
      assign flit_ecc = {ECC_OUT_W{1'b0}};
    end
  endgenerate

  // OUTPUT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_hdr <= {FH_W{1'b0}};
      crc_run_q <= LK_CRC_INIT;
      ack_last_q <= {FB_MSEQ_W{1'b1}};
      init1_sent <= 1'b0;
    end else begin
      tx_valid <= t1_valid_q;
      tx_hdr <= t1_valid_q ? flit_hdr : {FH_W{1'b0}};
      crc_run_q <= crc_out;
      if (!up) ack_last_q <= {FB_MSEQ_W{1'b1}};
      else if (t1_carries_ack) ack_last_q <= ack_value;
      init1_sent <= t1_valid_q & (t1_kind_q == KIND_INIT) & t1_init_ack_q;
    end
  end

  always @(posedge clk) begin
    tx_data <= flit_payload;
    tx_ecc <= flit_ecc;
  end

  // ACKS
  wire [FB_MSEQ_W-1:0] ack_base = peer_ack + 1'b1;
  wire [FB_MSEQ_W-1:0] ack_advance = ack_base - seq_base_q;
  wire ack_moves = up & peer_ack_valid & (ack_advance != {FB_MSEQ_W{1'b0}}) & (ack_advance <= unacked_q);

  // NAKS AND TIME-OUTS
  // A nak names a message still in the window unless it was resent within the last TO_LINK
  // cycles, which absorbs the two repeats of every nak. A zero TO_LINK turns the ack timer off.
  // The slot records of a nak are looked up a cycle early from the header before its CRC has
  // checked, because a lookup, a subtract and a compare do not fit in front of the resend issue.
  // A resend or a new message in that slot during the lookup cycle is applied afterwards.
  wire [LK_SLOT_W-1:0] early_slot = peer_nak_slot_early;
  wire [15:0] early_age = now_q + 16'd1 - slot_stamp_q[early_slot];
  wire [7:0] early_resends = slot_resends_q[early_slot];
  reg early_recent_q;
  reg early_hit_q;
  reg early_hit_next_q;
  reg [LK_SLOT_W-1:0] last_replay_slot_q;
  reg last_replay_q;
  reg [LK_SLOT_W-1:0] last_new_slot_q;
  reg last_new_q;

  wire [LK_SLOT_W-1:0] nak_slot = peer_nak[LK_SLOT_W-1:0];
  wire nak_replayed = last_replay_q & (last_replay_slot_q == nak_slot);
  wire nak_renewed = last_new_q & (last_new_slot_q == nak_slot);
  wire nak_recent = (early_recent_q & ~nak_renewed) | nak_replayed;
  wire nak_limit_hit = nak_renewed ? (replay_limit == 8'd0) : nak_replayed ? early_hit_next_q : early_hit_q;
  wire nak_in_window = ((peer_nak - seq_base_q) < unacked_q);
  wire nak_wants = up & peer_nak_valid & nak_in_window & ~nak_recent;

  // The receiver reports with each ack whether the message after it is held and only waits for
  // delivery. A time-out resend of that message is then a probe of a slow receiver: it is still
  // sent, but neither counts toward the replay limit nor is logged.
  reg peer_held_q;
  reg [FB_MSEQ_W-1:0] peer_held_seq_q;
  wire base_held = peer_held_q & (peer_held_seq_q == seq_base_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_held_q <= 1'b0;
      peer_held_seq_q <= {FB_MSEQ_W{1'b0}};
    end else if (!up) begin
      peer_held_q <= 1'b0;
    end else if (peer_ack_valid) begin
      peer_held_q <= peer_held;
      peer_held_seq_q <= peer_ack + 1'b1;
    end
  end

  wire timer_fire = up & (unacked_q != {FB_MSEQ_W{1'b0}}) & (to_link != 16'd0) & (timer_q >= to_link) &
                    ~ack_moves;
  wire timeout_wants = timer_fire & ~nak_wants;

  wire [LK_SLOT_W-1:0] replay_slot = nak_wants ? nak_slot : seq_base_q[LK_SLOT_W-1:0];
  wire replay_wants = nak_wants | timeout_wants;
  wire base_limit_hit = (slot_resends_q[seq_base_q[LK_SLOT_W-1:0]] >= replay_limit) & ~base_held;
  wire timeout_held = timeout_wants & base_held;
  wire replay_limit_hit = nak_wants ? nak_limit_hit : base_limit_hit;

  wire replay_go = replay_wants & ~replay_limit_hit;

  // A resend goes straight to the issue stage when nothing is queued or half sent, which saves
  // the queue's cycle on the replay path.
  assign direct_resend = up & ~second_q & resend_empty & replay_go & ~issue_new;
  assign resend_push = replay_go & ~direct_resend & ~resend_full;
  wire replay_taken = direct_resend | resend_push;

  // The timer keeps its count until the time-out resend is taken or the link goes down.
  wire timer_done = timeout_wants & (replay_taken | replay_limit_hit);
  assign resend_push_seq = nak_wants ? peer_nak : seq_base_q;

  // EARLY NAK LOOKUP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_recent_q <= 1'b0;
      early_hit_q <= 1'b0;
      early_hit_next_q <= 1'b0;
      last_replay_q <= 1'b0;
      last_replay_slot_q <= {LK_SLOT_W{1'b0}};
      last_new_q <= 1'b0;
      last_new_slot_q <= {LK_SLOT_W{1'b0}};
    end else begin
      early_recent_q <= slot_stamped_q[early_slot] & (early_age < to_link);
      early_hit_q <= (early_resends >= replay_limit);
      early_hit_next_q <= ({1'b0, early_resends} + 9'd1 >= {1'b0, replay_limit});
      last_replay_q <= replay_taken;
      last_replay_slot_q <= replay_slot;
      last_new_q <= issue_new;
      last_new_slot_q <= seq_next_q[LK_SLOT_W-1:0];
    end
  end

  // WINDOW REGISTERS
  // The unacknowledged count is registered and updated from the next base and the message step,
  // because a subtract and the window compare do not fit in front of msg_ready and the slice
  // arbiter behind it. The step comes late from the arbiter, so it only selects between two sums.
  wire seq_step = take_new & (~new_multi | issue_second);
  wire [FB_MSEQ_W-1:0] unacked_acked = seq_next_q - ack_base;
  wire [FB_MSEQ_W-1:0] unacked_kept = ack_moves ? unacked_acked : unacked_q;
  wire [FB_MSEQ_W-1:0] unacked_stepped = unacked_kept + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= {FB_MSEQ_W{1'b0}};
      seq_base_q <= {FB_MSEQ_W{1'b0}};
      unacked_q <= {FB_MSEQ_W{1'b0}};
      timer_q <= 16'd0;
      now_q <= 16'd0;
      slot_stamped_q <= {SLOTS{1'b0}};
      replay_over <= 1'b0;
      timeout_resend <= 1'b0;
    end else begin
      now_q <= now_q + 16'd1;
      replay_over <= replay_wants & replay_limit_hit;
      timeout_resend <= timeout_wants & replay_taken & ~base_held;
      if (!up) begin
        seq_next_q <= {FB_MSEQ_W{1'b0}};
        seq_base_q <= {FB_MSEQ_W{1'b0}};
        unacked_q <= {FB_MSEQ_W{1'b0}};
        timer_q <= 16'd0;
        slot_stamped_q <= {SLOTS{1'b0}};
      end else begin
        if (seq_step) seq_next_q <= seq_next_q + 1'b1;
        if (ack_moves) seq_base_q <= ack_base;
        unacked_q <= seq_step ? unacked_stepped : unacked_kept;

        if (ack_moves | timer_done | (unacked_q == {FB_MSEQ_W{1'b0}})) timer_q <= 16'd0;
        else if (timer_q != 16'hFFFF) timer_q <= timer_q + 16'd1;

        if (issue_new) slot_stamped_q[seq_next_q[LK_SLOT_W-1:0]] <= 1'b0;
        if (replay_taken) slot_stamped_q[replay_slot] <= 1'b1;
      end
    end
  end

  // SLOT RECORDS
  always @(posedge clk) begin
    if (issue_new) slot_type_q[seq_next_q[LK_SLOT_W-1:0]] <= msg_type;
    if (replay_taken) slot_stamp_q[replay_slot] <= now_q;
  end

  // Each slot adds one to its own resend count, so that no 64-way read of the replayed slot's
  // count follows the nak window compare.
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (replay_taken & ~timeout_held & (replay_slot == slot[LK_SLOT_W-1:0])) begin
        slot_resends_q[slot] <= slot_resends_q[slot] + 8'd1;
      end else if (issue_new & (seq_next_q[LK_SLOT_W-1:0] == slot[LK_SLOT_W-1:0])) begin
        slot_resends_q[slot] <= 8'd0;
      end
    end
  end

endmodule
