// Unit test of two links joined back to back through faulty wires, against a message scoreboard

module tb_link #(
    parameter int SLICES = 4
);

`include "bl2_defs.vh"
`include "bl2_fabric.vh"
`include "bl2_regs.vh"

  localparam int DELAY = 24;
  localparam int REPLAY_TARGET = 64;
  localparam int DRAIN_LIMIT = 20000;
  localparam int UP_LIMIT = 3000;
  localparam int LONE_LIMIT = 2 * DELAY + REPLAY_TARGET + 16;  // lone message, taken to delivered
  localparam int NAK_TRIP = 2 * DELAY + 10;  // wire back on at die 0 to the nak at its sender
  localparam int CROSSING_TARGET = 29;  // send to use of a data message's first beat, from the budget

  // RUN SETTINGS
  int cycles = 40000;
  int load = 100;
  int ready_pct = 90;
  int flip_ppm = 100;
  int double_ppm = 0;
  int drop_ppm = 0;
  int dup_ppm = 0;
  int dup_flit_ppm = 0;
  int reset_at = 0;
  int reset_len = 40;
  int reset_side = 0;
  int reset_enable = 0;  // clear the enable instead of setting the reset bit
  int blackout_at = 0;
  int blackout_len = 0;
  int stall_at = 0;
  int stall_len = 0;
  int stall_limit = 16384;  // TO_LINK.STALL at its reset value
  int to_link = 256;
  int replay_limit = 16;
  int watchdog = 400000;
  int seed = 1;
  int strict_replay = 1;
  int lone = 0;  // messages sent alone on a quiet link, each lost once on the wire
  int lone_losses = 1;  // copies of each lone message lost in a row, its resends included
  int wrong_die = 0;  // die 1 starts with a die id that its neighbour does not expect
  int ack_loss = 1;  // one message whose acks are lost, so that it is resent on the ack timer
  int nak_window = 0;  // trials that bring a nak close to the end of the sender's ignore window
  int crossing = 0;  // trials that time each kind of message across a quiet link
  int wire_delay = DELAY;  // every wire of the pair, at most DELAY
  bit faults_on;
  bit stall_trip;  // the stall outlasts TO_LINK.STALL

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIDE SIGNALS, index 0 is die 0 and index 1 is die 1
  logic link_en[2];
  logic link_rst[2];
  logic init_done = 1'b0;
  logic [1:0] die_of[2];
  wire lnk_up[2];


  logic [SLICES-1:0] fab_r1_valid[2];
  logic [SLICES*3-1:0] fab_r1_type[2];
  logic [SLICES*BL2_BEAT_W-1:0] fab_r1_data[2];
  wire [SLICES-1:0] lnk_r1_ready[2];
  logic [SLICES-1:0] fab_r2_valid[2];
  logic [SLICES*3-1:0] fab_r2_type[2];
  logic [SLICES*R2_PAY_W-1:0] fab_r2_data[2];
  wire [SLICES-1:0] lnk_r2_ready[2];
  wire [SLICES-1:0] lnk_r1_dlv_valid[2];
  wire [2:0] lnk_r1_dlv_type[2];
  wire lnk_r1_dlv_beat[2];
  wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data[2];
  logic [SLICES-1:0] fab_r1_dlv_ready[2];
  wire [SLICES-1:0] lnk_r2_dlv_valid[2];
  wire [2:0] lnk_r2_dlv_type[2];
  wire [R2_PAY_W-1:0] lnk_r2_dlv_data[2];
  logic [SLICES-1:0] fab_r2_dlv_ready[2];
  wire [SLICES-1:0] lnk_tag_drop[2];
  wire [4:0] lnk_evt_valid[2];
  wire [19:0] lnk_evt_unit[2];
  wire [39:0] lnk_evt_code[2];
  wire [5*BL2_PA_W-1:0] lnk_evt_addr[2];
  wire [79:0] lnk_evt_syndrome[2];
  wire [4:0] lnk_evt_fatal[2];

  // LINKS AND WIRES
  tb_link_pair #(
      .SLICES(SLICES),
      .DELAY(DELAY)
  ) u_pair (
      .die_ids({die_of[1], die_of[0]}),
      .link_en({link_en[1], link_en[0]}),
      .link_rst({link_rst[1], link_rst[0]}),
      .to_link(16'(to_link)),
      .replay_limit(8'(replay_limit)),
      .stall_limit(16'(stall_limit)),
      .*
  );

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state = rng_state * 32'd1103515245 + 32'd12345;
    return rng_state ^ (rng_state >> 16);
  endfunction

  function automatic bit chance_pct(int pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] value;
    for (int part = 0; part < 8; part++) value[part*32+:32] = next_random();
    return value;
  endfunction

  // SCOREBOARD
  // Every message taken by a link is queued per direction, region and destination slice. A
  // delivery must match the head of its queue. Entries older than the latest link-down may be
  // lost and are skipped, while no other entry may be skipped.
  typedef struct {
    logic [2:0] kind;
    logic [255:0] beat0;
    logic [255:0] beat1;
    int downs;
    longint taken;
  } expect_t;

  typedef struct {
    logic [255:0] beat0;
    logic [255:0] beat1;
    int slice;
  } data_item_t;

  expect_t exp_r1[2][SLICES][$];
  expect_t exp_r2[2][SLICES][$];
  data_item_t pending_data[2][SLICES][$];

  int downs = 0;
  int errors = 0;
  int parked_passed = 0;  // deliveries that passed a data message parked for its tag
  int sent_r1[2];
  int sent_r2[2];
  int got_r1[2];
  int got_r2[2];
  int lost = 0;
  int got_after_reset = 0;
  longint reset_done_at = 0;
  longint last_progress = 0;
  bit traffic_on = 1'b0;
  bit stalled = 1'b0;
  logic gen_up_q[2];
  int first_cycle_takes = 0;
  int downs_before_blackout = 0;
  bit mid_data[2][SLICES];
  logic up_q[2];
  bit lone_r1[2][SLICES];
  bit lone_r2[2][SLICES];
  int lone_sent = 0;
  int lone_worst = 0;
  int delivered_worst = 0;
  bit cross_tag[2][SLICES];
  bit measuring = 1'b0;
  int cross_data = 0;
  int cross_r1 = 0;
  int cross_r2 = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("tb_link: cycle %0d: %s", cycle, text);
  endfunction

  // The head of a queue is checked in place, because the queues are indexed by direction and slice.
  function automatic bit head_matches(expect_t entry, logic [2:0] kind, logic [255:0] beat0, int width);
    logic [255:0] mask = (width >= 256) ? {256{1'b1}} : ((256'd1 << width) - 1);
    return entry.kind == kind && ((entry.beat0 ^ beat0) & mask) == 0;
  endfunction

  // A data message parked for its tag may be passed by the message behind it, which is then moved
  // to the head.
  function automatic bit match_r1(int source, int slice, logic [2:0] kind, logic [255:0] beat0);
    expect_t passed;
    while (exp_r1[source][slice].size() > 0) begin
      if (head_matches(exp_r1[source][slice][0], kind, beat0, 256)) return 1'b1;
      if (exp_r1[source][slice][0].downs >= downs) begin
        if (kind != R1_DATA && exp_r1[source][slice][0].kind == R1_DATA && exp_r1[source][slice].size() > 1 &&
            head_matches(exp_r1[source][slice][1], kind, beat0, 256)) begin
          passed = exp_r1[source][slice][1];
          exp_r1[source][slice].delete(1);
          exp_r1[source][slice].push_front(passed);
          parked_passed++;
          return 1'b1;
        end
        return 1'b0;
      end
      void'(exp_r1[source][slice].pop_front());
      lost++;
    end
    return 1'b0;
  endfunction

  function automatic bit match_r2(int source, int slice, logic [2:0] kind, logic [255:0] beat0);
    while (exp_r2[source][slice].size() > 0) begin
      if (head_matches(exp_r2[source][slice][0], kind, beat0, 64)) return 1'b1;
      if (exp_r2[source][slice][0].downs >= downs) return 1'b0;
      void'(exp_r2[source][slice].pop_front());
      lost++;
    end
    return 1'b0;
  endfunction

  // LANE STATE OF THE SENDING SLICES
  logic r1_busy[2][SLICES];
  logic r1_second[2][SLICES];
  int r1_dst[2][SLICES];
  logic [255:0] r1_beat1[2][SLICES];
  logic r2_busy[2][SLICES];
  int r2_dst[2][SLICES];
  data_item_t r2_item[2][SLICES];

  function automatic logic [255:0] r1_command(int dst);
    logic [255:0] value = random_beat();
    value[B1_RTAG_LSB+6+:2] = 2'(dst);
    return value;
  endfunction

  function automatic logic [63:0] r2_message(int dst);
    logic [63:0] value = {next_random(), next_random()};
    value[B2_RTAG_LSB+6+:2] = 2'(dst);
    return value;
  endfunction

  // TRAFFIC AND ACCEPTANCE
  always @(posedge clk) begin
    expect_t entry;
    data_item_t item;
    int dst;
    logic [2:0] kind;

    for (int side = 0; side < 2; side++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        // region 2 taken
        if (fab_r2_valid[side][slice] && lnk_r2_ready[side][slice]) begin
          entry.kind = fab_r2_type[side][slice*3+:3];
          entry.beat0 = '0;
          entry.beat0[63:0] = fab_r2_data[side][slice*R2_PAY_W+:R2_PAY_W];
          entry.beat1 = '0;
          entry.downs = downs;
          entry.taken = cycle;
          exp_r2[side][r2_dst[side][slice]].push_back(entry);
          if (entry.kind == R2_DTAG) pending_data[side][slice].push_back(r2_item[side][slice]);
          r2_busy[side][slice] = 1'b0;
          sent_r2[side]++;
        end

        // region 1 taken
        if (fab_r1_valid[side][slice] && lnk_r1_ready[side][slice]) begin
          kind = fab_r1_type[side][slice*3+:3];
          if (r1_second[side][slice]) begin
            r1_second[side][slice] = 1'b0;
            r1_busy[side][slice] = 1'b0;
          end else begin
            entry.kind = kind;
            entry.beat0 = fab_r1_data[side][slice*BL2_BEAT_W+:BL2_BEAT_W];
            entry.beat1 = (kind == R1_DATA) ? r1_beat1[side][slice] : '0;
            entry.downs = downs;
            entry.taken = cycle;
            exp_r1[side][r1_dst[side][slice]].push_back(entry);
            sent_r1[side]++;
            if (kind == R1_DATA) r1_second[side][slice] = 1'b1;
            else r1_busy[side][slice] = 1'b0;
          end
        end else if (r1_second[side][slice]) begin
          if (lnk_up[side]) fail($sformatf("die %0d slice %0d: beat 1 of a data message was not taken", side, slice));
          r1_second[side][slice] = 1'b0;
          r1_busy[side][slice] = 1'b0;
        end

        // When its link goes down a slice forgets the data owed for tags already sent, and
        // keeps offering anything else, so that it is taken in the first cycle the link is up.
        if (gen_up_q[side] && !lnk_up[side]) begin
          if (r1_busy[side][slice] && fab_r1_type[side][slice*3+:3] == R1_DATA) r1_busy[side][slice] = 1'b0;
          r1_second[side][slice] = 1'b0;
          pending_data[side][slice].delete();
        end
        if (!gen_up_q[side] && lnk_up[side] &&
            ((fab_r1_valid[side][slice] && lnk_r1_ready[side][slice]) ||
             (fab_r2_valid[side][slice] && lnk_r2_ready[side][slice]))) begin
          first_cycle_takes++;
        end

        // new region 2 message
        if (!r2_busy[side][slice] && ((traffic_on && chance_pct(load)) || lone_r2[side][slice] ||
                                      cross_tag[side][slice])) begin
          dst = (next_random() % 4 == 0) ? (next_random() % SLICES) : slice;
          r2_dst[side][slice] = dst;
          r2_busy[side][slice] = 1'b1;
          case (next_random() % 5)
            0: kind = R2_PRESP;
            1: kind = R2_CRESP;
            2: kind = R2_FRESP;
            3: kind = R2_QUERY;
            default: kind = R2_DTAG;
          endcase
          if (lone_r2[side][slice]) kind = R2_PRESP;
          if (cross_tag[side][slice]) kind = R2_DTAG;
          lone_r2[side][slice] = 1'b0;
          cross_tag[side][slice] = 1'b0;
          if (kind == R2_DTAG) begin
            if (pending_data[side][slice].size() >= 6) kind = R2_FRESP;
            item.beat0 = random_beat();
            item.beat1 = random_beat();
            item.slice = dst;
            r2_item[side][slice] = item;
          end
          fab_r2_type[side][slice*3+:3] <= kind;
          fab_r2_data[side][slice*R2_PAY_W+:R2_PAY_W] <= r2_message(dst);
        end
        fab_r2_valid[side][slice] <= r2_busy[side][slice];

        // new region 1 message, data ahead of commands when a tag has gone
        if (r1_second[side][slice]) begin
          fab_r1_data[side][slice*BL2_BEAT_W+:BL2_BEAT_W] <= r1_beat1[side][slice];
        end else if (!r1_busy[side][slice] &&
                     (traffic_on || lone_r1[side][slice] || pending_data[side][slice].size() > 0)) begin
          if (pending_data[side][slice].size() > 0 && chance_pct(70)) begin
            item = pending_data[side][slice].pop_front();
            r1_dst[side][slice] = item.slice;
            r1_beat1[side][slice] = item.beat1;
            r1_busy[side][slice] = 1'b1;
            fab_r1_type[side][slice*3+:3] <= R1_DATA;
            fab_r1_data[side][slice*BL2_BEAT_W+:BL2_BEAT_W] <= item.beat0;
          end else if ((traffic_on && chance_pct(load)) || lone_r1[side][slice]) begin
            lone_r1[side][slice] = 1'b0;
            dst = (next_random() % 4 == 0) ? (next_random() % SLICES) : slice;
            r1_dst[side][slice] = dst;
            r1_busy[side][slice] = 1'b1;
            fab_r1_type[side][slice*3+:3] <= (next_random() % 3 == 0) ? R1_CO : R1_BCAST;
            fab_r1_data[side][slice*BL2_BEAT_W+:BL2_BEAT_W] <= r1_command(dst);
          end
        end
        fab_r1_valid[side][slice] <= r1_busy[side][slice];

        fab_r1_dlv_ready[side][slice] <= (measuring || chance_pct(ready_pct)) && !(side == 1 && stalled);
        fab_r2_dlv_ready[side][slice] <= (measuring || chance_pct(ready_pct)) && !(side == 1 && stalled);
      end
      gen_up_q[side] = lnk_up[side];
    end
  end

  // DELIVERY CHECK
  always @(posedge clk) begin
    int source;
    int taken_r1;
    int taken_r2;
    expect_t entry;

    for (int side = 0; side < 2; side++) begin
      if (up_q[side] && !lnk_up[side]) begin
        downs++;
        for (int slice = 0; slice < SLICES; slice++) mid_data[side][slice] = 1'b0;
      end
      up_q[side] = lnk_up[side];
    end

    for (int side = 0; side < 2; side++) begin
      source = 1 - side;
      taken_r1 = 0;
      taken_r2 = 0;

      if (!lnk_up[side] && (lnk_r1_ready[side] != 0 || lnk_r2_ready[side] != 0 ||
                            lnk_r1_dlv_valid[side] != 0 || lnk_r2_dlv_valid[side] != 0)) begin
        fail($sformatf("die %0d: transfer offered while the link is down", side));
      end
      if ($countones(lnk_r1_dlv_valid[side]) > 1 || $countones(lnk_r2_dlv_valid[side]) > 1) begin
        fail($sformatf("die %0d: delivery valid to more than one slice", side));
      end

      for (int slice = 0; slice < SLICES; slice++) begin
        if (lnk_r2_dlv_valid[side][slice] && fab_r2_dlv_ready[side][slice]) begin
          taken_r2++;
          got_r2[side]++;
          if (!match_r2(source, slice, lnk_r2_dlv_type[side], {192'd0, lnk_r2_dlv_data[side]})) begin
            fail($sformatf("die %0d slice %0d: region 2 delivery type %0d data %h not expected (%0d queued)",
                           side, slice, lnk_r2_dlv_type[side], lnk_r2_dlv_data[side],
                           exp_r2[source][slice].size()));
          end else begin
            entry = exp_r2[source][slice].pop_front();
            if (cycle - entry.taken > delivered_worst) delivered_worst = int'(cycle - entry.taken);
            if (measuring && cycle - entry.taken > cross_r2) cross_r2 = int'(cycle - entry.taken);
          end
        end

        if (lnk_r1_dlv_valid[side][slice] && fab_r1_dlv_ready[side][slice]) begin
          taken_r1++;
          if (lnk_r1_dlv_type[side] == R1_DATA && lnk_r1_dlv_beat[side]) begin
            if (!mid_data[side][slice] || exp_r1[source][slice].size() == 0) begin
              fail($sformatf("die %0d slice %0d: data beat 1 without beat 0", side, slice));
            end else begin
              entry = exp_r1[source][slice].pop_front();
              if (entry.beat1 !== lnk_r1_dlv_data[side]) begin
                fail($sformatf("die %0d slice %0d: data beat 1 corrupted", side, slice));
              end
              got_r1[side]++;
            end
            mid_data[side][slice] = 1'b0;
          end else begin
            if (mid_data[side][slice]) fail($sformatf("die %0d slice %0d: data beat 1 missing", side, slice));
            mid_data[side][slice] = 1'b0;
            if (lnk_r1_dlv_beat[side]) fail($sformatf("die %0d slice %0d: beat 1 on a one-beat message", side, slice));
            if (!match_r1(source, slice, lnk_r1_dlv_type[side], lnk_r1_dlv_data[side])) begin
              fail($sformatf("die %0d slice %0d: region 1 delivery type %0d not expected (%0d queued)",
                             side, slice, lnk_r1_dlv_type[side], exp_r1[source][slice].size()));
            end else if (lnk_r1_dlv_type[side] == R1_DATA) begin
              mid_data[side][slice] = 1'b1;
              entry = exp_r1[source][slice][0];
              if (measuring && cycle - entry.taken > cross_data) cross_data = int'(cycle - entry.taken);
            end else begin
              entry = exp_r1[source][slice].pop_front();
              if (cycle - entry.taken > delivered_worst) delivered_worst = int'(cycle - entry.taken);
              if (measuring && cycle - entry.taken > cross_r1) cross_r1 = int'(cycle - entry.taken);
              got_r1[side]++;
            end
          end
        end
      end

      if (taken_r1 + taken_r2 > 0) begin
        last_progress = cycle;
        if (reset_done_at != 0 && lnk_up[0] && lnk_up[1]) got_after_reset++;
      end
    end
  end

  // REPLAY MEASUREMENT
  // A replay starts when the receiver queues a nak for a number it found missing and ends when it
  // takes the good copy of that number. A number whose resend the sender queued on its ack timer
  // is counted apart.
  longint detect_at[4][256];
  bit detect_on[4][256];
  bit by_timer[4][256];
  int replays[4];
  int replay_max = 0;
  int replay_over = 0;
  int timer_replays = 0;
  int timer_max = 0;
  int timeouts = 0;

  function automatic void replay_probe(int index, bit up, bit nak_push, logic [7:0] nak_seq,
                                       bit timer_push, logic [7:0] timer_seq, bit accept,
                                       logic [7:0] accept_seq);
    int latency;
    if (!up) begin
      for (int seq = 0; seq < 256; seq++) begin
        detect_on[index][seq] = 1'b0;
        by_timer[index][seq] = 1'b0;
      end
      return;
    end
    if (timer_push) begin
      by_timer[index][timer_seq] = 1'b1;
      timeouts++;
    end
    if (nak_push && !detect_on[index][nak_seq]) begin
      detect_on[index][nak_seq] = 1'b1;
      detect_at[index][nak_seq] = cycle;
    end
    if (accept && detect_on[index][accept_seq]) begin
      latency = int'(cycle - detect_at[index][accept_seq]);
      if (by_timer[index][accept_seq]) begin
        timer_replays++;
        if (latency > timer_max) timer_max = latency;
      end else begin
        replays[index]++;
        if (latency > replay_max) replay_max = latency;
        if (latency > REPLAY_TARGET) replay_over++;
      end
      detect_on[index][accept_seq] = 1'b0;
    end
    if (accept) by_timer[index][accept_seq] = 1'b0;
  endfunction

`define TB_LINK_PROBE(INDEX, RX, TX) \
  always @(posedge clk) begin \
    replay_probe(INDEX, RX.up, RX.fresh_push, RX.fresh_push_seq, \
                 TX.timeout_wants & TX.replay_taken, TX.seq_base_q, RX.m_arrived, RX.m_seq_q); \
  end

  `TB_LINK_PROBE(0, u_pair.g_die[1].u_link.u_rx_r1, u_pair.g_die[0].u_link.u_tx_r1)
  `TB_LINK_PROBE(1, u_pair.g_die[1].u_link.u_rx_r2, u_pair.g_die[0].u_link.u_tx_r2)
  `TB_LINK_PROBE(2, u_pair.g_die[0].u_link.u_rx_r1, u_pair.g_die[1].u_link.u_tx_r1)
  `TB_LINK_PROBE(3, u_pair.g_die[0].u_link.u_rx_r2, u_pair.g_die[1].u_link.u_tx_r2)

  // NAK WINDOW CHECK
  // A nak for a message in the send window must be taken as a resend unless that message was
  // resent less than TO_LINK cycles before. The cycles are counted at the sender, from the cycle
  // a resend is taken to the cycle the nak is acted on.
  longint resent_at[4][1<<LK_SLOT_W];
  bit resent[4][1<<LK_SLOT_W];
  int nak_boundary = 0;  // naks acted on exactly TO_LINK cycles after a resend

  function automatic void nak_window_probe(int index, bit up, bit nak_valid, logic [7:0] nak_seq,
                                           bit in_window, bit taken, logic [LK_SLOT_W-1:0] slot,
                                           bit new_taken, logic [LK_SLOT_W-1:0] new_slot,
                                           bit limit_hit, bit queue_full);
    logic [LK_SLOT_W-1:0] nak_slot = nak_seq[LK_SLOT_W-1:0];
    longint age;
    if (!up) begin
      for (int slot_index = 0; slot_index < (1 << LK_SLOT_W); slot_index++) resent[index][slot_index] = 1'b0;
      return;
    end
    if (nak_valid && in_window) begin
      age = resent[index][nak_slot] ? cycle - resent_at[index][nak_slot] : -1;
      if (nak_window > 0 && age >= 0) $display("tb_link: nak for message %0d acted on %0d cycles after its resend", nak_seq, age);
      if (age == to_link) nak_boundary++;
      if ((age < 0 || age >= to_link) && !(taken && slot == nak_slot) && !limit_hit && !queue_full) begin
        fail($sformatf("probe %0d: nak for message %0d ignored %0d cycles after its resend, TO_LINK %0d",
                       index, nak_seq, age, to_link));
      end
    end
    if (new_taken) resent[index][new_slot] = 1'b0;
    if (taken) begin
      resent[index][slot] = 1'b1;
      resent_at[index][slot] = cycle;
    end
  endfunction

`define TB_LINK_NAK_CHECK(INDEX, TX) \
  always @(posedge clk) begin \
    nak_window_probe(INDEX, TX.up, TX.peer_nak_valid, TX.peer_nak, TX.nak_in_window, TX.replay_taken, \
                     TX.replay_slot, TX.issue_new, TX.seq_next_q[LK_SLOT_W-1:0], TX.replay_limit_hit, \
                     TX.resend_full); \
  end

  `TB_LINK_NAK_CHECK(0, u_pair.g_die[0].u_link.u_tx_r1)
  `TB_LINK_NAK_CHECK(1, u_pair.g_die[0].u_link.u_tx_r2)
  `TB_LINK_NAK_CHECK(2, u_pair.g_die[1].u_link.u_tx_r1)
  `TB_LINK_NAK_CHECK(3, u_pair.g_die[1].u_link.u_tx_r2)

  // EVENT COUNTS
  int events[2][8];
  int down_causes[2][8];
  int fatal_events = 0;
  int init_id_die[2];

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      for (int port = 0; port < 5; port++) begin
        if (lnk_evt_valid[side][port]) begin
          if (lnk_evt_unit[side][port*4+:4] != 4'd10) fail("event with a unit other than the link");
          if (lnk_evt_code[side][port*8+:8] < 8) events[side][lnk_evt_code[side][port*8+:8]]++;
          if (lnk_evt_code[side][port*8+:8] == BL2_LINK_EVT_DOWN &&
              lnk_evt_syndrome[side][port*16+BL2_LINK_SYN_INFO_LSB+:8] < 8) begin
            down_causes[side][lnk_evt_syndrome[side][port*16+BL2_LINK_SYN_INFO_LSB+:8]]++;
          end
          if (lnk_evt_code[side][port*8+:8] == BL2_LINK_EVT_INIT_ID) begin
            init_id_die[side] = int'(lnk_evt_syndrome[side][port*16+BL2_LINK_SYN_INFO_LSB+:8]);
          end
          if (lnk_evt_fatal[side][port]) fatal_events++;
        end
      end
    end
  end

  // SEQUENCE
  // Every message must be delivered and slice 0 of the sending die idle within the bound.
  task automatic wait_lone_done(int sender);
    longint start = cycle;
    while (!queues_settled() || lone_r1[sender][0] || lone_r2[sender][0] || r1_busy[sender][0] ||
           r2_busy[sender][0]) begin
      @(posedge clk);
      if (cycle - start > 4 * to_link + 1000) break;
    end
  endtask

  // Lone message i goes from die (i mod 4) / 2, in region 1 when i is even and region 2 when odd.
  task automatic lone_wire(int index, output int drops, output int armed);
    case (index % 4)
      0: begin
        drops = u_pair.g_die[0].u_wire_r1.drops;
        armed = u_pair.g_die[0].u_wire_r1.drop_next;
      end
      1: begin
        drops = u_pair.g_die[0].u_wire_r2.drops;
        armed = u_pair.g_die[0].u_wire_r2.drop_next;
      end
      2: begin
        drops = u_pair.g_die[1].u_wire_r1.drops;
        armed = u_pair.g_die[1].u_wire_r1.drop_next;
      end
      default: begin
        drops = u_pair.g_die[1].u_wire_r2.drops;
        armed = u_pair.g_die[1].u_wire_r2.drop_next;
      end
    endcase
  endtask

  function automatic bit queues_settled();
    for (int side = 0; side < 2; side++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int index = 0; index < exp_r1[side][slice].size(); index++) begin
          if (exp_r1[side][slice][index].downs >= downs) return 1'b0;
        end
        for (int index = 0; index < exp_r2[side][slice].size(); index++) begin
          if (exp_r2[side][slice][index].downs >= downs) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_up(string what);
    longint start = cycle;
    while (!(lnk_up[0] && lnk_up[1])) begin
      @(posedge clk);
      if (cycle - start > UP_LIMIT) begin
        fail($sformatf("links not up %0d cycles after %s", UP_LIMIT, what));
        return;
      end
    end
    $display("tb_link: links up %0d cycles after %s", cycle - start, what);
  endtask

  initial begin
    longint drain_start;

    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("load=%d", load));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("flip_ppm=%d", flip_ppm));
    void'($value$plusargs("double_ppm=%d", double_ppm));
    void'($value$plusargs("drop_ppm=%d", drop_ppm));
    void'($value$plusargs("dup_ppm=%d", dup_ppm));
    void'($value$plusargs("dup_flit_ppm=%d", dup_flit_ppm));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_len=%d", reset_len));
    void'($value$plusargs("reset_side=%d", reset_side));
    void'($value$plusargs("reset_enable=%d", reset_enable));
    void'($value$plusargs("blackout_at=%d", blackout_at));
    void'($value$plusargs("blackout_len=%d", blackout_len));
    void'($value$plusargs("stall_at=%d", stall_at));
    void'($value$plusargs("stall_len=%d", stall_len));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("to_link=%d", to_link));
    void'($value$plusargs("replay_limit=%d", replay_limit));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("strict_replay=%d", strict_replay));
    void'($value$plusargs("lone=%d", lone));
    void'($value$plusargs("lone_losses=%d", lone_losses));
    void'($value$plusargs("wrong_die=%d", wrong_die));
    void'($value$plusargs("ack_loss=%d", ack_loss));
    void'($value$plusargs("nak_window=%d", nak_window));
    void'($value$plusargs("crossing=%d", crossing));
    void'($value$plusargs("wire_delay=%d", wire_delay));
    // The simulator's seed reaches the test through $urandom unless +seed is given.
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 1000000);
    rng_state = 32'(seed) * 32'd2654435761 + 32'd7;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    die_of[0] = 2'd0;
    die_of[1] = (wrong_die != 0) ? 2'd3 : 2'd1;
    for (int side = 0; side < 2; side++) begin
      link_en[side] = 1'b0;
      link_rst[side] = 1'b0;
      fab_r1_valid[side] = '0;
      fab_r1_type[side] = '0;
      fab_r1_data[side] = '0;
      fab_r2_valid[side] = '0;
      fab_r2_type[side] = '0;
      fab_r2_data[side] = '0;
      fab_r1_dlv_ready[side] = '0;
      fab_r2_dlv_ready[side] = '0;
      up_q[side] = 1'b0;
      gen_up_q[side] = 1'b0;
      sent_r1[side] = 0;
      sent_r2[side] = 0;
      got_r1[side] = 0;
      got_r2[side] = 0;
      for (int slice = 0; slice < SLICES; slice++) begin
        r1_busy[side][slice] = 1'b0;
        r1_second[side][slice] = 1'b0;
        r2_busy[side][slice] = 1'b0;
        mid_data[side][slice] = 1'b0;
        lone_r1[side][slice] = 1'b0;
        lone_r2[side][slice] = 1'b0;
      end
      for (int code = 0; code < 8; code++) begin
        events[side][code] = 0;
        down_causes[side][code] = 0;
      end
      init_id_die[side] = -1;
    end
    for (int index = 0; index < 4; index++) replays[index] = 0;

    u_pair.g_die[0].u_wire_r1.delay = wire_delay;
    u_pair.g_die[1].u_wire_r1.delay = wire_delay;
    u_pair.g_die[0].u_wire_r2.delay = wire_delay;
    u_pair.g_die[1].u_wire_r2.delay = wire_delay;
    u_pair.g_die[0].u_wire_r1.flip_ppm = flip_ppm;
    u_pair.g_die[1].u_wire_r1.flip_ppm = flip_ppm;
    u_pair.g_die[0].u_wire_r2.flip_ppm = flip_ppm;
    u_pair.g_die[1].u_wire_r2.flip_ppm = flip_ppm;
    u_pair.g_die[0].u_wire_r1.double_ppm = double_ppm;
    u_pair.g_die[1].u_wire_r1.double_ppm = double_ppm;
    u_pair.g_die[0].u_wire_r1.drop_ppm = drop_ppm;
    u_pair.g_die[1].u_wire_r1.drop_ppm = drop_ppm;
    u_pair.g_die[0].u_wire_r2.drop_ppm = drop_ppm;
    u_pair.g_die[1].u_wire_r2.drop_ppm = drop_ppm;
    u_pair.g_die[0].u_wire_r1.dup_flit_ppm = dup_flit_ppm;
    u_pair.g_die[1].u_wire_r1.dup_flit_ppm = dup_flit_ppm;
    u_pair.g_die[0].u_wire_r2.dup_flit_ppm = dup_flit_ppm;
    u_pair.g_die[1].u_wire_r2.dup_flit_ppm = dup_flit_ppm;
    u_pair.g_die[0].u_wire_r1.dup_ppm = dup_ppm;
    u_pair.g_die[1].u_wire_r1.dup_ppm = dup_ppm;
    u_pair.g_die[0].u_wire_r2.dup_ppm = dup_ppm;
    u_pair.g_die[1].u_wire_r2.dup_ppm = dup_ppm;

    $display("tb_link: wire delay %0d cycles", wire_delay);
    $display("tb_link: seed %0d, %0d cycles, load %0d%%, ready %0d%%, flips %0d ppm, double %0d ppm, drops %0d ppm, dups %0d ppm, flit dups %0d ppm, reset at %0d",
             seed, cycles, load, ready_pct, flip_ppm, double_ppm, drop_ppm, dup_ppm, dup_flit_ppm, reset_at);

    // Both ends leave reset, the enables are set, and the init sweep ends some cycles later at
    // die 1, so the two handshakes start apart.
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    link_en[0] = 1'b1;
    link_en[1] = 1'b1;
    @(posedge clk);
    init_done = 1'b1;

    // A neighbour with the wrong die id must keep both ends down and be logged by both, and the
    // link must come up once the id is right.
    if (wrong_die != 0) begin
      repeat (UP_LIMIT) begin
        @(posedge clk);
        if (lnk_up[0] || lnk_up[1]) begin
          fail("link up with a neighbour of the wrong die id");
          break;
        end
      end
      for (int side = 0; side < 2; side++) begin
        if (events[side][BL2_LINK_EVT_INIT_ID] != 1) begin
          fail($sformatf("die %0d logged %0d wrong-neighbour events, expected 1", side, events[side][BL2_LINK_EVT_INIT_ID]));
        end
      end
      // Die 0 hears die id 3 in place of 1, and die 1 (posing as 3) expects die 2 and hears 0.
      if (init_id_die[0] != 3 || init_id_die[1] != 0) begin
        fail($sformatf("wrong-neighbour events name dies %0d/%0d, expected 3/0", init_id_die[0], init_id_die[1]));
      end
      $display("tb_link: wrong neighbour id for %0d cycles, wrong-neighbour events %0d/%0d naming dies %0d/%0d",
               UP_LIMIT, events[0][BL2_LINK_EVT_INIT_ID], events[1][BL2_LINK_EVT_INIT_ID], init_id_die[0], init_id_die[1]);
      die_of[1] = 2'd1;
    end
    wait_up("reset");

    // Each lone message is lost on the wire and then followed only by idle flits, so that its
    // loss can be seen from the idle flits alone. With lone_losses above 1 its resends are lost
    // too, and each of those faults must again be repaired within the replay target.
    if (lone > 0) begin
      for (int index = 0; index < lone; index++) begin
        int sender;
        int drops_before;
        int gaps_before;
        int replays_before;
        int drops_after;
        int armed;
        sender = index % 4 / 2;
        repeat (4 * DELAY + 100) @(posedge clk);
        lone_wire(index, drops_before, armed);
        gaps_before = events[1-sender][LK_EVT_GAP];
        replays_before = replays[index % 4];
        case (index % 4)
          0: u_pair.g_die[0].u_wire_r1.drop_next = lone_losses;
          1: u_pair.g_die[0].u_wire_r2.drop_next = lone_losses;
          2: u_pair.g_die[1].u_wire_r1.drop_next = lone_losses;
          default: u_pair.g_die[1].u_wire_r2.drop_next = lone_losses;
        endcase
        if (index % 2 == 0) lone_r1[sender][0] = 1'b1;
        else lone_r2[sender][0] = 1'b1;
        lone_sent++;
        delivered_worst = 0;
        wait_lone_done(sender);
        if (!queues_settled()) fail($sformatf("lone message %0d not delivered", index));
        if (delivered_worst > lone_worst) lone_worst = delivered_worst;
        lone_wire(index, drops_after, armed);
        if (drops_after != drops_before + lone_losses || armed != 0) begin
          fail($sformatf("lone message %0d: %0d flits lost on its wire, expected %0d", index,
                         drops_after - drops_before, lone_losses));
        end
        if (events[1-sender][LK_EVT_GAP] == gaps_before) fail($sformatf("loss of lone message %0d logged no gap", index));
        if (lone_losses == 1 && replays[index % 4] == replays_before) begin
          fail($sformatf("lone message %0d was not resent on a nak", index));
        end
      end
      $display("tb_link: lone messages %0d, each lost %0d times, worst taken to delivered %0d cycles, limit %0d",
               lone_sent, lone_losses, lone_worst, LONE_LIMIT + (lone_losses - 1) * REPLAY_TARGET);
      if (lone_worst > LONE_LIMIT + (lone_losses - 1) * REPLAY_TARGET) begin
        fail("a lone message lost on the wire was not recovered within the replay target of each loss");
      end
      last_progress = cycle;
    end

    // Both wires from die 1 go dark as die 0 sends a lone region 2 message, so its acks are
    // lost and die 0 resends it on the ack timer. The resend counts toward the replay limit but
    // is far below it, so the link must stay up.
    if (ack_loss != 0) begin
      int downs_before;
      int timeouts_before;
      downs_before = downs;
      timeouts_before = timeouts;
      repeat (4 * DELAY + 100) @(posedge clk);
      u_pair.g_die[1].u_wire_r1.blackout = 1'b1;
      u_pair.g_die[1].u_wire_r2.blackout = 1'b1;
      lone_r2[0][0] = 1'b1;
      repeat (to_link + to_link / 2 + 4 * DELAY) @(posedge clk);
      u_pair.g_die[1].u_wire_r1.blackout = 1'b0;
      u_pair.g_die[1].u_wire_r2.blackout = 1'b0;
      wait_lone_done(0);
      repeat (4 * DELAY) @(posedge clk);
      if (!queues_settled()) fail("the message whose acks were lost was not delivered");
      if (timeouts == timeouts_before) fail("no time-out resend while the acks were lost");
      if (downs != downs_before) fail("a time-out resend well below the replay limit took the link down");
      $display("tb_link: acks lost for %0d cycles, time-out resends %0d, link downs %0d",
               to_link + to_link / 2 + 4 * DELAY, timeouts - timeouts_before, downs - downs_before);
      last_progress = cycle;
    end

    // A message and its time-out resend are lost while die 0's region 2 wire is dark, and the
    // first idle flit after the wire comes back draws a nak. The wire comes back one cycle later
    // on each trial, so that the naks reach die 0 on both sides of TO_LINK after the resend.
    // Idle flits go out every other cycle, so TO_LINK alternates between odd and even to let a
    // nak land on TO_LINK itself.
    if (nak_window > 0) begin
      int base_to_link;
      base_to_link = to_link;
      for (int trial = 0; trial < nak_window; trial++) begin
        int timeouts_before;
        longint start;
        repeat (4 * DELAY + 100) @(posedge clk);
        to_link = base_to_link - trial % 2;
        timeouts_before = timeouts;
        u_pair.g_die[0].u_wire_r2.blackout = 1'b1;
        lone_r2[0][0] = 1'b1;
        start = cycle;
        while (timeouts == timeouts_before && cycle - start < 4 * to_link) @(posedge clk);
        if (timeouts == timeouts_before) fail("no time-out resend while the wire was dark");
        repeat (to_link - NAK_TRIP - nak_window / 2 + trial) @(posedge clk);
        u_pair.g_die[0].u_wire_r2.blackout = 1'b0;
        wait_lone_done(0);
        if (!queues_settled()) fail($sformatf("message of nak window trial %0d not delivered", trial));
      end
      to_link = base_to_link;
      $display("tb_link: nak window trials %0d, naks exactly TO_LINK after a resend %0d", nak_window, nak_boundary);
      if (nak_boundary == 0) fail("no nak reached the sender at the end of its ignore window");
      last_progress = cycle;
    end

    // CROSSING TIME
    // One command, one data tag and its data message go across the quiet link in turn, each from
    // the cycle the sending link takes it to the cycle the far slice takes it, with every slice
    // ready.
    if (crossing > 0) begin
      measuring = 1'b1;
      for (int trial = 0; trial < crossing; trial++) begin
        int sender;
        sender = trial % 2;
        repeat (4 * DELAY + 100) @(posedge clk);
        lone_r1[sender][0] = 1'b1;
        wait_lone_done(sender);
        repeat (4 * DELAY + 100) @(posedge clk);
        cross_tag[sender][0] = 1'b1;
        @(posedge clk);
        wait_lone_done(sender);
        while (pending_data[sender][0].size() != 0 || r1_busy[sender][0]) @(posedge clk);
        wait_lone_done(sender);
        if (!queues_settled()) fail($sformatf("crossing trial %0d not delivered", trial));
      end
      measuring = 1'b0;
      $display("tb_link: crossing on a quiet link, command %0d cycles, region 2 message %0d cycles, data beat 0 %0d cycles",
               cross_r1, cross_r2, cross_data);
      $display("figure link_crossing: measured %0d cycles, target %0d", cross_data, CROSSING_TARGET);
      if (cross_data > CROSSING_TARGET) fail("a data message took longer than the budget to cross the quiet link");
      last_progress = cycle;
    end

    traffic_on = 1'b1;
    last_progress = cycle;

    // Every region-1 flit from die 0 is lost for a while, which must end in a replay-limit
    // link down and a new link init. Die 1 stops taking deliveries for a while.
    if (blackout_at > 0) begin
      fork
        begin
          repeat (blackout_at) @(posedge clk);
          $display("tb_link: region 1 wire from die 0 dark at cycle %0d", cycle);
          downs_before_blackout = downs;
          u_pair.g_die[0].u_wire_r1.blackout = 1'b1;
          repeat (blackout_len) @(posedge clk);
          u_pair.g_die[0].u_wire_r1.blackout = 1'b0;
          wait_up("the dark wire");
          if (downs == downs_before_blackout) fail("the dark wire did not take the link down");
          reset_done_at = cycle;
        end
      join_none
    end
    if (stall_at > 0) begin
      fork
        begin
          repeat (stall_at) @(posedge clk);
          $display("tb_link: die 1 stops taking deliveries at cycle %0d", cycle);
          stalled = 1'b1;
          repeat (stall_len) @(posedge clk);
          stalled = 1'b0;

          // A stall past TO_LINK.STALL takes the link down once, with a fatal event at die 1
          // and an INIT event at die 0, and the link stays down until die 1's enable is
          // cleared and set again.
          if (stall_trip) begin
            if (lnk_up[0] || lnk_up[1]) fail("link up at the end of a stall past the limit");
            if (events[1][BL2_LINK_EVT_DOWN] != 1 || down_causes[1][BL2_LINK_DOWN_STALL] != 1) begin
              fail($sformatf("die 1 logged %0d down events, %0d of them a delivery stall, expected 1 and 1",
                             events[1][BL2_LINK_EVT_DOWN], down_causes[1][BL2_LINK_DOWN_STALL]));
            end
            if (events[0][BL2_LINK_EVT_DOWN] != 1 || down_causes[0][BL2_LINK_DOWN_INIT] != 1) begin
              fail($sformatf("die 0 logged %0d down events, %0d of them an INIT while up, expected 1 and 1",
                             events[0][BL2_LINK_EVT_DOWN], down_causes[0][BL2_LINK_DOWN_INIT]));
            end
            if (fatal_events != 2) fail($sformatf("%0d fatal events after a stall past the limit, expected 2", fatal_events));
            $display("tb_link: stall past the limit, down events %0d/%0d, stall causes %0d, fatal %0d",
                     events[0][BL2_LINK_EVT_DOWN], events[1][BL2_LINK_EVT_DOWN],
                     down_causes[1][BL2_LINK_DOWN_STALL], fatal_events);
            link_en[1] <= 1'b0;
            repeat (10) @(posedge clk);
            link_en[1] <= 1'b1;
            wait_up("the restart after a stall");
            reset_done_at = cycle;
          end
        end
      join_none
    end
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      $display("tb_link: %s of die %0d at cycle %0d", reset_enable ? "link disable" : "per-link reset",
               reset_side, cycle);
      if (reset_enable != 0) link_en[reset_side] <= 1'b0;
      else link_rst[reset_side] <= 1'b1;
      repeat (reset_len) @(posedge clk);
      link_en[reset_side] <= 1'b1;
      link_rst[reset_side] <= 1'b0;
      wait_up("the per-link reset");
      reset_done_at = cycle;
      repeat (cycles - reset_at) @(posedge clk);
    end else begin
      repeat (cycles) @(posedge clk);
    end

    traffic_on = 1'b0;
    drain_start = cycle;
    while (!queues_settled() && cycle - drain_start < DRAIN_LIMIT) @(posedge clk);
    repeat (200) @(posedge clk);

    for (int side = 0; side < 2; side++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int index = 0; index < exp_r1[side][slice].size(); index++) begin
          if (exp_r1[side][slice][index].downs >= downs) begin
            fail($sformatf("die %0d to slice %0d: region 1 message taken at cycle %0d never delivered",
                           side, slice, exp_r1[side][slice][index].taken));
          end else begin
            lost++;
          end
        end
        for (int index = 0; index < exp_r2[side][slice].size(); index++) begin
          if (exp_r2[side][slice][index].downs >= downs) begin
            fail($sformatf("die %0d to slice %0d: region 2 message taken at cycle %0d never delivered",
                           side, slice, exp_r2[side][slice][index].taken));
          end else begin
            lost++;
          end
        end
      end
    end

    if ((reset_at > 0 || blackout_at > 0 || stall_trip) && got_after_reset == 0) fail("no traffic after the link came back");
    if (reset_at > 0 && load == 100 && first_cycle_takes == 0) fail("nothing taken in the first cycle after link init");
    if (got_r1[0] + got_r1[1] + got_r2[0] + got_r2[1] == 0) fail("nothing delivered");
    if (stall_at > 0 && !faults_on && downs != 0) fail("delivery backpressure alone took the link down");

    $display("tb_link: transfers taken in the first cycle of link up %0d", first_cycle_takes);
    $display("tb_link: deliveries that passed a parked data message %0d", parked_passed);
    $display("tb_link: sent r1 %0d/%0d r2 %0d/%0d, delivered r1 %0d/%0d r2 %0d/%0d, lost at link down %0d, link downs %0d",
             sent_r1[0], sent_r1[1], sent_r2[0], sent_r2[1], got_r1[1], got_r1[0], got_r2[1], got_r2[0], lost, downs);
    $display("tb_link: wire faults r1 flips %0d/%0d doubles %0d/%0d drops %0d/%0d dups %0d/%0d flit dups %0d/%0d, r2 flips %0d/%0d drops %0d/%0d dups %0d/%0d flit dups %0d/%0d",
             u_pair.g_die[0].u_wire_r1.flips, u_pair.g_die[1].u_wire_r1.flips, u_pair.g_die[0].u_wire_r1.doubles,
             u_pair.g_die[1].u_wire_r1.doubles, u_pair.g_die[0].u_wire_r1.drops, u_pair.g_die[1].u_wire_r1.drops,
             u_pair.g_die[0].u_wire_r1.dups, u_pair.g_die[1].u_wire_r1.dups, u_pair.g_die[0].u_wire_r1.dup_flits,
             u_pair.g_die[1].u_wire_r1.dup_flits, u_pair.g_die[0].u_wire_r2.flips, u_pair.g_die[1].u_wire_r2.flips,
             u_pair.g_die[0].u_wire_r2.drops, u_pair.g_die[1].u_wire_r2.drops, u_pair.g_die[0].u_wire_r2.dups,
             u_pair.g_die[1].u_wire_r2.dups, u_pair.g_die[0].u_wire_r2.dup_flits, u_pair.g_die[1].u_wire_r2.dup_flits);
    $display("tb_link: events corrected %0d bad %0d gap %0d duplicate %0d time-out %0d down %0d (fatal %0d)",
             events[0][1] + events[1][1], events[0][2] + events[1][2], events[0][3] + events[1][3],
             events[0][4] + events[1][4], events[0][5] + events[1][5], events[0][6] + events[1][6],
             fatal_events);
    $display("tb_link: nak replays %0d, over %0d cycles %0d, ack-timer recoveries %0d (max %0d cycles), time-out resends %0d",
             replays[0] + replays[1] + replays[2] + replays[3], REPLAY_TARGET, replay_over,
             timer_replays, timer_max, timeouts);
    // A run without a nak replay measures nothing, so it prints no figure.
    $display("replay max %0d cycles, target %0d", replay_max, REPLAY_TARGET);
    if (replays[0] + replays[1] + replays[2] + replays[3] > 0) begin
      $display("figure link_replay: measured %0d cycles, target %0d", replay_max, REPLAY_TARGET);
    end else if (events[0][LK_EVT_GAP] + events[1][LK_EVT_GAP] > 0 && nak_window == 0 && lone_losses == 1) begin
      // Every gap of the nak window trials follows a time-out resend, so it counts as an
      // ack-timer recovery.
      fail("gaps were found but no nak replay was measured");
    end else begin
      $display("tb_link: no nak replay in this run, so no replay figure");
    end
    if (strict_replay != 0 && replay_max > REPLAY_TARGET) fail("a nak replay took longer than the target");

    if (errors == 0) begin
      $display("tb_link: PASS, %0d cycles", cycle);
    end else begin
      $fatal(1, "tb_link failed with %0d errors", errors);
    end
    $finish;
  end

  // BACKPRESSURE
  // With a clean wire and no reset the links must stay up, however long the slices stall.
  assign stall_trip = stall_at > 0 && stall_limit > 0 && stall_len > stall_limit;
  assign faults_on = (flip_ppm | double_ppm | drop_ppm | dup_ppm | dup_flit_ppm | reset_at | blackout_at |
                      wrong_die | lone) != 0 || stall_trip;

  // $fell is taken of whole signals, because Verilator refuses it on an unpacked array element.
  wire die0_up = lnk_up[0];
  wire die1_up = lnk_up[1];

  a_no_down_from_backpressure :
  assert property (@(posedge clk) disable iff (!rst_n || faults_on) !($fell(die0_up) || $fell(die1_up)))
  else fail("a link went down with no wire fault and no reset");

  // Every data tag here has its data message, so no tag is ever dropped.
  a_no_tag_drop :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_tag_drop[0] == '0 && lnk_tag_drop[1] == '0)
  else fail("a data tag was dropped although its data message was sent");

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "tb_link: watchdog expired at cycle %0d", cycle);
    if (traffic_on && !stalled && cycle - last_progress > 5000) begin
      $fatal(1, "tb_link: no delivery for 5000 cycles at cycle %0d", cycle);
    end
  end

endmodule
