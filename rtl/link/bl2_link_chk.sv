// Assertions on the link layer windows, delivery order and slice handshakes, bound to every bl2_link
module bl2_link_chk #(
    parameter integer SLICES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire go,
    input wire lnk_up,
    input wire lnk_up_next,
    input wire pair_up,  // the receive pairing's copy of lnk_up
    input wire [1:0] dlv_up,  // the delivery valids' copies of lnk_up, region 2 high
    input wire lnk_tx_r1_valid,
    input wire lnk_tx_r2_valid,
    input wire [SLICES-1:0] fab_r1_valid,
    input wire [SLICES*3-1:0] fab_r1_type,
    input wire [SLICES*256-1:0] fab_r1_data,
    input wire [SLICES-1:0] lnk_r1_ready,
    input wire [SLICES-1:0] fab_r2_valid,
    input wire [SLICES*3-1:0] fab_r2_type,
    input wire [SLICES-1:0] lnk_r2_ready,
    input wire [SLICES-1:0] lnk_r1_dlv_valid,
    input wire [2:0] lnk_r1_dlv_type,
    input wire lnk_r1_dlv_beat,
    input wire [255:0] lnk_r1_dlv_data,
    input wire [SLICES-1:0] fab_r1_dlv_ready,
    input wire [SLICES-1:0] lnk_r2_dlv_valid,
    input wire [2:0] lnk_r2_dlv_type,
    input wire [63:0] lnk_r2_dlv_data,
    input wire [SLICES-1:0] fab_r2_dlv_ready,
    input wire [SLICES-1:0] lnk_tag_drop,
    // data tag pairing
    input wire r1_dlv_valid,
    input wire [2:0] r1_dlv_type,
    input wire r1_dlv_beat,
    input wire [15:0] r1_stall,
    input wire [15:0] pair_bound,
    // region 1 window
    input wire r1_up,
    input wire [7:0] r1_tx_next,
    input wire [7:0] r1_tx_base,
    input wire r1_tx_we,
    input wire [5:0] r1_tx_wslot,
    input wire r1_rx_accept,
    input wire [7:0] r1_rx_accept_seq,
    input wire r1_rx_release,
    input wire r1_rx_pass,
    input wire [7:0] r1_rx_expect,
    input wire [7:0] r1_rx_newest,
    input wire r1_timeout_held,
    input wire r1_replay_over,
    // region 2 window
    input wire r2_up,
    input wire [7:0] r2_tx_next,
    input wire [7:0] r2_tx_base,
    input wire r2_tx_we,
    input wire [5:0] r2_tx_wslot,
    input wire r2_rx_accept,
    input wire [7:0] r2_rx_accept_seq,
    input wire r2_rx_release,
    input wire r2_rx_pass,
    input wire [7:0] r2_rx_expect,
    input wire [7:0] r2_rx_newest,
    input wire r2_timeout_held,
    input wire r2_replay_over,
    // parked data message
    input wire park_valid,
    input wire park_tagged,
    input wire park_fill,
    input wire park_send,
    input wire park_leave,
    input wire [15:0] park_time,
    input wire [18:0] park_ref,
    input wire r2_head_valid,  // a region 2 message waits for delivery, offered or held
    input wire r2_tag_held,
    // oldest tag named by the region 1 delivery
    input wire head_named,  // from the registered tag hits
    input wire head_compare,  // from the references themselves
    // region 1 beat mux select and the one the pass slots give
    input wire [4:0] r1_data_src,
    input wire [4:0] r1_data_src_slots,
    // receive tag queue full, registered and read from the live bits
    input wire tag_full,
    input wire tag_full_slot
);

  localparam [7:0] WINDOW = 8'd64;
  localparam [2:0] TYPE_BCAST = 3'd1;
  localparam [2:0] TYPE_CO = 3'd2;
  localparam [2:0] TYPE_DATA = 3'd3;
  localparam [2:0] TYPE_DTAG = 3'd4;

  // RECEIVE MODEL
  // Each region's accepted numbers are tracked apart from the design, so that a number is taken
  // at most once and released only after it was taken, one after another. A message passed
  // straight to the slices is taken and released in one cycle.
  logic [255:0] r1_taken_q;
  logic [255:0] r2_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_taken_q <= '0;
      r2_taken_q <= '0;
    end else begin
      if (!r1_up) begin
        r1_taken_q <= '0;
      end else begin
        if (r1_rx_accept) r1_taken_q[r1_rx_accept_seq] <= 1'b1;
        if (r1_rx_release) r1_taken_q[r1_rx_expect] <= 1'b0;
      end
      if (!r2_up) begin
        r2_taken_q <= '0;
      end else begin
        if (r2_rx_accept) r2_taken_q[r2_rx_accept_seq] <= 1'b1;
        if (r2_rx_release) r2_taken_q[r2_rx_expect] <= 1'b0;
      end
    end
  end

  a_r1_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n) r1_rx_accept |-> !r1_taken_q[r1_rx_accept_seq])
  else $error("bl2_link: region 1 message %0d taken twice", r1_rx_accept_seq);

  a_r2_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n) r2_rx_accept |-> !r2_taken_q[r2_rx_accept_seq])
  else $error("bl2_link: region 2 message %0d taken twice", r2_rx_accept_seq);

  a_r1_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) r1_rx_release |-> r1_taken_q[r1_rx_expect])
  else $error("bl2_link: region 1 message %0d delivered without being taken", r1_rx_expect);

  a_r2_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) r2_rx_release |-> r2_taken_q[r2_rx_expect])
  else $error("bl2_link: region 2 message %0d delivered without being taken", r2_rx_expect);

  a_r1_pass_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) r1_rx_pass |-> !r1_taken_q[r1_rx_expect] && !r1_rx_release)
  else $error("bl2_link: region 1 message %0d passed while it is also held", r1_rx_expect);

  a_r1_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) r1_up && (r1_rx_release || r1_rx_pass) |=> !r1_up || (r1_rx_expect == $past(r1_rx_expect) + 8'd1))
  else $error("bl2_link: region 1 delivery out of order");

  a_r2_pass_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) r2_rx_pass |-> !r2_taken_q[r2_rx_expect] && !r2_rx_release)
  else $error("bl2_link: region 2 message %0d passed while it is also held", r2_rx_expect);

  a_r2_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) r2_up && (r2_rx_release || r2_rx_pass) |=> !r2_up || (r2_rx_expect == $past(r2_rx_expect) + 8'd1))
  else $error("bl2_link: region 2 delivery out of order");

  a_r1_expect_still :
  assert property (@(posedge clk) disable iff (!rst_n) r1_up && !r1_rx_release && !r1_rx_pass |=>
                   !r1_up || $stable(r1_rx_expect))
  else $error("bl2_link: region 1 delivery pointer moved without a release");

  a_r2_expect_still :
  assert property (@(posedge clk) disable iff (!rst_n) r2_up && !r2_rx_release && !r2_rx_pass |=>
                   !r2_up || $stable(r2_rx_expect))
  else $error("bl2_link: region 2 delivery pointer moved without a release");

  // WINDOWS
  wire [7:0] r1_unacked = r1_tx_next - r1_tx_base;
  wire [7:0] r2_unacked = r2_tx_next - r2_tx_base;
  wire [7:0] r1_held_span = r1_rx_newest - r1_rx_expect;
  wire [7:0] r2_held_span = r2_rx_newest - r2_rx_expect;

  a_r1_tx_window :
  assert property (@(posedge clk) disable iff (!rst_n) (r1_unacked <= WINDOW))
  else $error("bl2_link: region 1 has more than 64 messages unacknowledged");

  a_r2_tx_window :
  assert property (@(posedge clk) disable iff (!rst_n) (r2_unacked <= WINDOW))
  else $error("bl2_link: region 2 has more than 64 messages unacknowledged");

  a_r1_rx_window :
  assert property (@(posedge clk) disable iff (!rst_n) (r1_held_span <= WINDOW))
  else $error("bl2_link: region 1 receive window overrun");

  a_r2_rx_window :
  assert property (@(posedge clk) disable iff (!rst_n) (r2_held_span <= WINDOW))
  else $error("bl2_link: region 2 receive window overrun");

  a_r1_base_forward :
  assert property (@(posedge clk) disable iff (!rst_n) r1_up |=> !r1_up ||
                   (r1_tx_base - $past(r1_tx_base) <= $past(r1_unacked)))
  else $error("bl2_link: region 1 acknowledged a message never sent");

  a_r2_base_forward :
  assert property (@(posedge clk) disable iff (!rst_n) r2_up |=> !r2_up ||
                   (r2_tx_base - $past(r2_tx_base) <= $past(r2_unacked)))
  else $error("bl2_link: region 2 acknowledged a message never sent");

  // BACKPRESSURE
  // A message that the receiver holds while its slices are slow must never bring the link down.
  a_r1_held_not_over :
  assert property (@(posedge clk) disable iff (!rst_n) r1_timeout_held |=> !r1_replay_over)
  else $error("bl2_link: region 1 declared down on a message the receiver holds for delivery");

  a_r2_held_not_over :
  assert property (@(posedge clk) disable iff (!rst_n) r2_timeout_held |=> !r2_replay_over)
  else $error("bl2_link: region 2 declared down on a message the receiver holds for delivery");

  // RESEND BUFFER
  // A write goes only to the slot of the next new message, and only while that slot holds no
  // unacknowledged message.
  a_r1_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) r1_tx_we |->
                   (r1_tx_wslot == r1_tx_next[5:0]) && (r1_unacked < WINDOW))
  else $error("bl2_link: region 1 resend slot overwritten while unacknowledged");

  a_r2_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) r2_tx_we |->
                   (r2_tx_wslot == r2_tx_next[5:0]) && (r2_unacked < WINDOW))
  else $error("bl2_link: region 2 resend slot overwritten while unacknowledged");

  // SLICE HANDSHAKES
  a_no_ready_down :
  assert property (@(posedge clk) disable iff (!rst_n) !lnk_up |-> (lnk_r1_ready == '0) && (lnk_r2_ready == '0))
  else $error("bl2_link: a slice transfer accepted while the link is down");

  a_no_delivery_down :
  assert property (@(posedge clk) disable iff (!rst_n) !lnk_up |-> (lnk_r1_dlv_valid == '0) && (lnk_r2_dlv_valid == '0))
  else $error("bl2_link: a delivery offered while the link is down");

  // The flit already in the output stages still leaves when the enable falls.
  a_no_flit_off :
  assert property (@(posedge clk) disable iff (!rst_n) !go [*4] |-> !lnk_tx_r1_valid && !lnk_tx_r2_valid)
  else $error("bl2_link: a flit sent while the link is off");

  a_one_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lnk_r1_dlv_valid) && $onehot0(lnk_r2_dlv_valid))
  else $error("bl2_link: a delivery offered to two slices");

  a_r1_dlv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lnk_r1_dlv_valid != '0) && ((lnk_r1_dlv_valid & fab_r1_dlv_ready) == '0) |=>
                   !lnk_up || ((lnk_r1_dlv_valid == $past(lnk_r1_dlv_valid)) && $stable(lnk_r1_dlv_data) &&
                               $stable(lnk_r1_dlv_type) && $stable(lnk_r1_dlv_beat)))
  else $error("bl2_link: a region 1 delivery changed before it was taken");

  a_r2_dlv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lnk_r2_dlv_valid != '0) && ((lnk_r2_dlv_valid & fab_r2_dlv_ready) == '0) |=>
                   !lnk_up || ((lnk_r2_dlv_valid == $past(lnk_r2_dlv_valid)) && $stable(lnk_r2_dlv_data)))
  else $error("bl2_link: a region 2 delivery changed before it was taken");

  // WHOLE DATA MESSAGES
  // While the link stays up, a slice that takes beat 0 of a data message takes beat 1 of it as the
  // link's next region 1 delivery, and a beat 1 is never delivered alone. Tags and data messages
  // are paired by count, so a partial message would pair every later one with the wrong tag.
  wire [SLICES-1:0] r1_dlv_taken = lnk_r1_dlv_valid & fab_r1_dlv_ready;
  wire r1_taken_any = r1_dlv_taken != '0;
  wire r1_taken_data = r1_taken_any && (lnk_r1_dlv_type == TYPE_DATA);
  logic r1_beat1_due_q;
  logic [SLICES-1:0] r1_beat1_slice_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_beat1_due_q <= 1'b0;
      r1_beat1_slice_q <= '0;
    end else if (!lnk_up) begin
      r1_beat1_due_q <= 1'b0;
    end else if (r1_taken_any) begin
      r1_beat1_due_q <= r1_taken_data && !lnk_r1_dlv_beat;
      r1_beat1_slice_q <= r1_dlv_taken;
    end
  end

  a_data_whole :
  assert property (@(posedge clk) disable iff (!rst_n) r1_taken_any && r1_beat1_due_q |->
                   r1_taken_data && lnk_r1_dlv_beat && (r1_dlv_taken == r1_beat1_slice_q))
  else $error("bl2_link: a data message delivered without its beat 1");

  a_data_beat1_paired :
  assert property (@(posedge clk) disable iff (!rst_n) r1_taken_any && lnk_r1_dlv_beat |->
                   r1_beat1_due_q && r1_taken_data)
  else $error("bl2_link: a data beat 1 delivered without its beat 0");

  // DATA TAG PAIRING
  // A data message is offered to a slice or dropped as a stray within the pairing bound, plus
  // two cycles for each tag that it drops on the way.
  localparam int TAG_DEPTH = 16;

  a_tag_drop_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lnk_tag_drop))
  else $error("bl2_link: a data tag dropped at two slices in one cycle");

  a_tag_drop_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) (lnk_tag_drop != '0) |->
                   !((lnk_r1_dlv_valid != '0) && (lnk_r1_dlv_type == TYPE_DATA)))
  else $error("bl2_link: a data tag dropped while a data message is offered");

  // A data message at the head waits for a parked one at most until the parked one is dropped at
  // the pairing bound, and a dropped tag restarts the stall count. Waiting for a tag that region 2
  // holds for its slice is a region 2 stall and is left out.
  localparam int PAIR_SLACK = 4;

  a_pair_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lnk_up && r1_dlv_valid && (r1_dlv_type == TYPE_DATA) && !r1_dlv_beat && (lnk_r1_dlv_valid == '0) &&
                   !r2_tag_held && (pair_bound != 16'd0) |-> 32'(r1_stall) <= 32'(pair_bound) + PAIR_SLACK)
  else $error("bl2_link: a data message waited %0d cycles for its tag, past the pairing bound of %0d", r1_stall,
              pair_bound);

  // PARKED DATA MESSAGE
  // A parked message without its tag is dropped at the pairing bound, and it is gone once a later
  // data message from the head is offered, because the slices pair data with tags by order.
  a_park_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lnk_up && park_valid && !park_tagged && !park_fill && (pair_bound != 16'd0) |->
                   park_time <= pair_bound)
  else $error("bl2_link: a parked data message waited %0d cycles, past the pairing bound of %0d", park_time,
              pair_bound);

  a_park_before_later :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lnk_up && !park_send && (lnk_r1_dlv_valid != '0) && (lnk_r1_dlv_type == TYPE_DATA) && !lnk_r1_dlv_beat |->
                   !park_valid || park_leave)
  else $error("bl2_link: a later data message offered while a data message is parked");

  a_park_whole :
  assert property (@(posedge clk) disable iff (!rst_n) park_send |-> park_valid && !park_fill && park_tagged)
  else $error("bl2_link: a parked data message offered before both beats and its tag were in");

  // PARKED MESSAGE AND A LATER SEND
  // Once the parked message's tracker has sent again with the parked reference (a broadcast taken
  // for code 0, a cast-out command taken by a slice for code 1), a tag with that reference belongs
  // to the later send. The parked message must be gone when such a tag reaches region 2, or it
  // would be paired with it. A parked message already offered keeps the tag it was offered with.
  wire [18:0] r2_head_ref = {lnk_r2_dlv_data[28], lnk_r2_dlv_data[17:0]};
  wire r2_head_parked_tag = r2_head_valid && (lnk_r2_dlv_type == TYPE_DTAG) && (r2_head_ref == park_ref);
  wire r1_co_taken = ((lnk_r1_dlv_valid & fab_r1_dlv_ready) != '0) && (lnk_r1_dlv_type == TYPE_CO) &&
      (lnk_r1_dlv_data[17:0] == park_ref[17:0]);
  logic bcast_taken;
  logic park_later_q;

  always_comb begin
    bcast_taken = 1'b0;
    for (int s = 0; s < SLICES; s++) begin
      if (fab_r1_valid[s] && lnk_r1_ready[s] && (fab_r1_type[s*3+:3] == TYPE_BCAST) &&
          (fab_r1_data[s*256+:18] == park_ref[17:0]))
        bcast_taken = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) park_later_q <= 1'b0;
    else if (!lnk_up || !park_valid || park_leave) park_later_q <= 1'b0;
    else if (park_ref[18] ? r1_co_taken : bcast_taken) park_later_q <= 1'b1;
  end

  a_park_not_later :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(lnk_up && park_valid && !park_leave && !park_send && park_later_q && r2_head_parked_tag))
  else $error("bl2_link: the tag of a later send with reference %05h came while a data message naming it was parked",
              park_ref);

  // The slices drop one queued tag or code a cycle while the link is down, and hold at most
  // TAG_DEPTH, so the link must stay down that long before it is up again. Reset empties them.
  int down_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) down_cycles_q <= TAG_DEPTH;
    else if (lnk_up) down_cycles_q <= 0;
    else if (down_cycles_q < TAG_DEPTH) down_cycles_q <= down_cycles_q + 1;
  end

  a_down_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lnk_up) |-> down_cycles_q >= TAG_DEPTH)
  else $error("bl2_link: up again %0d cycles after it went down, before the slices' tag queues emptied",
              down_cycles_q);

  // DATA BEATS FROM THE SLICES
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire first_data = fab_r1_valid[slice] & lnk_r1_ready[slice] & (fab_r1_type[slice*3+:3] == TYPE_DATA);
      logic beat1_due_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) beat1_due_q <= 1'b0;
        else if (beat1_due_q) beat1_due_q <= 1'b0;
        else beat1_due_q <= first_data;
      end

      a_beat1_follows :
      assert property (@(posedge clk) disable iff (!rst_n) beat1_due_q && lnk_up |->
                       fab_r1_valid[slice] && lnk_r1_ready[slice] && (fab_r1_type[slice*3+:3] == TYPE_DATA))
      else $error("bl2_link: slice %0d did not send data beat 1 right after beat 0", slice);
    end
  endgenerate

  // DATA TAG PASS-OVER BOUND
  // A slice starts to wait in a cycle in which it offers a data tag and another slice is taken,
  // and waits until it is taken or stops offering, whatever it offers meanwhile. Each data tag of
  // another slice taken while it waits counts as one pass.
  wire [SLICES-1:0] r2_tag_taken;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_tag_pass
      assign r2_tag_taken[slice] = fab_r2_valid[slice] & lnk_r2_ready[slice] &
          (fab_r2_type[slice*3+:3] == TYPE_DTAG);
    end

    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_tag_wait
      wire offer_tag = fab_r2_valid[slice] & (fab_r2_type[slice*3+:3] == TYPE_DTAG);
      wire [SLICES-1:0] others = ~(SLICES'(1) << slice);
      wire other_taken = (lnk_r2_ready & others) != '0;
      wire other_tag = (r2_tag_taken & others) != '0;
      logic waiting_q;
      int passed_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting_q <= 1'b0;
          passed_q <= 0;
        end else if (!lnk_up || !fab_r2_valid[slice] || lnk_r2_ready[slice]) begin
          waiting_q <= 1'b0;
          passed_q <= 0;
        end else begin
          if (offer_tag && other_taken) waiting_q <= 1'b1;
          if ((waiting_q || offer_tag) && other_tag) passed_q <= passed_q + 1;
        end
      end

      a_tag_passed_over :
      assert property (@(posedge clk) disable iff (!rst_n) passed_q <= 2 * (SLICES - 1))
      else $error("bl2_link: slice %0d's data tag passed over by %0d other tags", slice, passed_q);
    end
  endgenerate

  // PAIRING COPY OF LINK UP
  a_pair_up_copy :
  assert property (@(posedge clk) disable iff (!rst_n) pair_up == lnk_up)
  else $error("bl2_link: the pairing's copy of link up differs from link up");

  // DELIVERY COPIES OF LINK UP
  a_dlv_up_copy :
  assert property (@(posedge clk) disable iff (!rst_n) dlv_up == {2{lnk_up}})
  else $error("bl2_link: the delivery copies of link up %b differ from link up %b", dlv_up, lnk_up);

  // TAG HITS
  a_head_named :
  assert property (@(posedge clk) disable iff (!rst_n) r1_dlv_valid |-> (head_named == head_compare))
  else $error("bl2_link: the tag hits say %0b for the oldest tag, the references %0b", head_named, head_compare);

  // BEAT SELECT
  a_data_src :
  assert property (@(posedge clk) disable iff (!rst_n) r1_data_src == r1_data_src_slots)
  else $error("bl2_link: region 1 beat select %b, the pass slots give %b", r1_data_src, r1_data_src_slots);

  // TAG QUEUE FULL
  a_tag_full :
  assert property (@(posedge clk) disable iff (!rst_n) tag_full == tag_full_slot)
  else $error("bl2_link: tag queue full flag %b, the live bit at the write pointer %b", tag_full, tag_full_slot);

  // The port copy of link up
  a_up_port :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_up == (r1_up && r2_up))
  else $error("bl2_link: lnk_up %b, the init states give %b", lnk_up, r1_up && r2_up);

  // The slices keep copies of link up loaded from lnk_up_next.
  a_up_next :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_up == $past(lnk_up_next))
  else $error("bl2_link: link up differs from the last cycle's lnk_up_next");

endmodule

bind bl2_link bl2_link_chk #(
    .SLICES(SLICES)
) u_bl2_link_chk (
    .clk(clk),
    .rst_n(rst_n),
    .go(go),
    .lnk_up(lnk_up),
    .lnk_up_next(lnk_up_next),
    .lnk_tx_r1_valid(lnk_tx_r1_valid),
    .lnk_tx_r2_valid(lnk_tx_r2_valid),
    .fab_r1_valid(fab_r1_valid),
    .fab_r1_type(fab_r1_type),
    .fab_r1_data(fab_r1_data),
    .lnk_r1_ready(lnk_r1_ready),
    .fab_r2_valid(fab_r2_valid),
    .fab_r2_type(fab_r2_type),
    .lnk_r2_ready(lnk_r2_ready),
    .lnk_r1_dlv_valid(lnk_r1_dlv_valid),
    .lnk_r1_dlv_type(lnk_r1_dlv_type),
    .lnk_r1_dlv_beat(lnk_r1_dlv_beat),
    .lnk_r1_dlv_data(lnk_r1_dlv_data),
    .fab_r1_dlv_ready(fab_r1_dlv_ready),
    .lnk_r2_dlv_valid(lnk_r2_dlv_valid),
    .lnk_r2_dlv_type(lnk_r2_dlv_type),
    .lnk_r2_dlv_data(lnk_r2_dlv_data),
    .fab_r2_dlv_ready(fab_r2_dlv_ready),
    .lnk_tag_drop(lnk_tag_drop),
    .r1_dlv_valid(r1_dlv_valid),
    .r1_dlv_type(r1_dlv_type),
    .r1_dlv_beat(r1_dlv_beat),
    .r1_stall(r1_stall_q),
    .pair_bound(pair_bound_q),
    .r1_up(r1_up),
    .r1_tx_next(u_tx_r1.seq_next_q),
    .r1_tx_base(u_tx_r1.seq_base_q),
    .r1_tx_we(u_tx_r1.buf_we),
    .r1_tx_wslot(u_tx_r1.buf_waddr[6:1]),
    .r1_rx_accept(u_rx_r1.m_accept),
    .r1_rx_accept_seq(u_rx_r1.m_seq_q),
    .r1_rx_release(u_rx_r1.release_slot),
    .r1_rx_pass(u_rx_r1.pass_now),
    .r1_rx_expect(u_rx_r1.expect_q),
    .r1_rx_newest(u_rx_r1.newest_q),
    .r1_timeout_held(u_tx_r1.timeout_held),
    .r1_replay_over(u_tx_r1.replay_over),
    .r2_up(r2_up),
    .r2_tx_next(u_tx_r2.seq_next_q),
    .r2_tx_base(u_tx_r2.seq_base_q),
    .r2_tx_we(u_tx_r2.buf_we),
    .r2_tx_wslot(u_tx_r2.buf_waddr),
    .r2_rx_accept(u_rx_r2.m_accept),
    .r2_rx_accept_seq(u_rx_r2.m_seq_q),
    .r2_rx_release(u_rx_r2.release_slot),
    .r2_rx_pass(u_rx_r2.pass_now),
    .r2_rx_expect(u_rx_r2.expect_q),
    .r2_rx_newest(u_rx_r2.newest_q),
    .r2_timeout_held(u_tx_r2.timeout_held),
    .r2_replay_over(u_tx_r2.replay_over),
    .park_valid(park_valid_q),
    .park_tagged(park_tagged_q),
    .park_fill(park_fill_q),
    .park_send(park_send),
    .park_leave(park_leave),
    .park_time(park_time_q),
    .park_ref(park_ref_q),
    .r2_head_valid(r2_dlv_valid),
    .r2_tag_held(r2_tag_named & ~dtag_push),
    .head_named(head_named),
    .head_compare(~dtag_empty & (r1_dlv_ref == dtag_head_ref)),
    .r1_data_src(u_rx_r1.data_src_q),
    .r1_data_src_slots({u_rx_r1.pass_busy & u_rx_r1.pass_rd_q & ~u_rx_r1.pass_head0,
                        u_rx_r1.pass_busy & u_rx_r1.pass_rd_q & u_rx_r1.pass_head0,
                        u_rx_r1.pass_busy & ~u_rx_r1.pass_rd_q & ~u_rx_r1.pass_head0,
                        u_rx_r1.pass_busy & ~u_rx_r1.pass_rd_q & u_rx_r1.pass_head0, ~u_rx_r1.pass_busy}),
    .tag_full(dtag_full_q),
    .tag_full_slot(tag_live_q[tag_wr_q]),
    .pair_up(pair_up_q),
    .dlv_up({r2_dlv_up_q, r1_dlv_up_q})
);
