module bl2_fab_wire #(
    parameter int DELAY = 24,
    parameter int SALT = 0
) (
    input  logic         clk,
    input  logic         a_tx_r1_valid,
    input  logic [46:0]  a_tx_r1_hdr,
    input  logic [255:0] a_tx_r1_data,
    input  logic [31:0]  a_tx_r1_ecc,
    input  logic         a_tx_r2_valid,
    input  logic [46:0]  a_tx_r2_hdr,
    input  logic [63:0]  a_tx_r2_data,
    input  logic         b_tx_r1_valid,
    input  logic [46:0]  b_tx_r1_hdr,
    input  logic [255:0] b_tx_r1_data,
    input  logic [31:0]  b_tx_r1_ecc,
    input  logic         b_tx_r2_valid,
    input  logic [46:0]  b_tx_r2_hdr,
    input  logic [63:0]  b_tx_r2_data,
    output logic         a_rx_r1_valid,
    output logic [46:0]  a_rx_r1_hdr,
    output logic [255:0] a_rx_r1_data,
    output logic [31:0]  a_rx_r1_ecc,
    output logic         a_rx_r2_valid,
    output logic [46:0]  a_rx_r2_hdr,
    output logic [63:0]  a_rx_r2_data,
    output logic         b_rx_r1_valid,
    output logic [46:0]  b_rx_r1_hdr,
    output logic [255:0] b_rx_r1_data,
    output logic [31:0]  b_rx_r1_ecc,
    output logic         b_rx_r2_valid,
    output logic [46:0]  b_rx_r2_hdr,
    output logic [63:0]  b_rx_r2_data
);

  import bl2_tb_pkg::*;

  // Direction 0 carries A's transmit to B, direction 1 carries B's transmit to A. Every
  // knob and counter is indexed [direction][region - 1].
  localparam int FLIT_W = 47 + 256 + 32;
  localparam int MAX_DELAY = 4096;
  localparam int BUDGET_DELAY = 24;  // wire of the replay budget

  typedef logic [FLIT_W-1:0] flit_t;   // {ecc, data, hdr}, region 2 uses the low 47 + 64 bits

  typedef struct {
    longint due;
    flit_t  flit;
    bit     bad;      // the receiver must discard it: a header flip, a region 2 flip or a double
    bit     message;  // last flit of a numbered message
    int     mseq;     // its number as sent
    longint sent;     // cycle the copy entered the wire
  } slot_t;

  // INJECTION KNOBS
  int          delay[2] = '{DELAY, DELAY};
  int          region_lag[2][2];            // cycles added to one region's delay, 0 off
  int          flip_one_in[2][2];           // single-bit flip, one flit in N, 0 off
  int          drop_one_in[2][2];           // whole message dropped, one in N, 0 off
  int          dup_one_in[2][2];            // whole message sent twice, one in N, 0 off
  bit          flip_payload_only = 0;       // keep random flips off the header
  bit          numbered_only[2][2];         // drops and duplicates spare idle and init flits
  bit          cut[2];                      // nothing passes while set

  // One-shot faults waiting for the next matching flit (type, or -1 for any non-idle one).
  int          next_flip[2][2][$];          // bit index, or -1 for a random one
  int          next_flip_type[2][2][$];
  int          next_double_type[2][2][$];
  int          double_mseq[2][2] = '{'{-1, -1}, '{-1, -1}};  // message number of the last double flip
  int          next_drop_type[2][2][$];
  int          next_dup_type[2][2][$];
  int          next_beat_drop[2][$];        // beat (0 or 1) of the next region 1 data message to lose
  int          beat_drop_mseq[2] = '{-1, -1};  // message number of the last data message cut short

  // COUNTERS
  int unsigned n_flits[2][2];
  int unsigned n_messages[2][2];
  int unsigned n_numbered[2][2];
  int unsigned n_flips[2][2];
  int unsigned n_doubles[2][2];
  int unsigned n_drops[2][2];
  int unsigned n_dups[2][2];
  int unsigned n_beat_drops[2];
  bit          beat1_alone[2];              // beat 0 of the message on the wire was lost

  longint      cycle;
  int unsigned rng = 1;
  slot_t       line_q[2][2][$];
  longint      last_due[2][2];

  // REPLAY TIMING
  // A message copy that the receiver must discard, or a dropped one, opens a replay at its
  // detection: the arrival of the bad copy, or for a drop the arrival of the next flit of
  // that region. The replay closes when a good copy of the same number arrives. Copies of a
  // message that already arrived good are not replays.
  //
  // A resend that is itself spoiled or dropped is a second fault. The first replay closes where
  // its resend arrived, or would have, and a new one opens at the second detection, so each
  // fault is timed alone. A copy counts as a resend when it entered the wire after the replay
  // opened, which leaves out the duplicates of the first bad copy.
  //
  // Each time is also given as it would be on the wires of the budget: the cycles by which this
  // direction and the way back differ from BUDGET_DELAY are taken off. The bound is checked on
  // that time, and the longest time as run is reported beside it.
  int          next_new[2][2];
  bit          got_good[2][2][256];
  longint      replay_open[2][2][int];      // number to detection cycle
  longint      drop_due[2][2][$];           // cycle a dropped message would have arrived
  int          drop_mseq[2][2][$];
  longint      drop_sent[2][2][$];
  int          undetected[2][2][$];         // dropped numbers waiting for the next flit
  longint      undetected_due[2][2][$];
  longint      undetected_sent[2][2][$];
  bit          msg_bad[2][2];
  int unsigned n_replays;
  int unsigned n_refaults;                  // resends hit by a second fault
  longint      replay_worst;                // on the wires of the budget
  longint      replay_sum;
  string       replay_worst_at;
  longint      replay_worst_raw;            // on the wires as run

  // message being dropped or duplicated, flit by flit until its last flit
  bit          dropping[2][2];
  bit          copying[2][2];
  flit_t       copy_flits[2][2][$];

  bit          trace_replays = $test$plusargs("trace_replays");

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = seed_mix(seed, 700 + SALT);
  end

  function automatic string direction(int d);
    return d != 0 ? "B to A" : "A to B";
  endfunction

  // CONTROL
  task automatic set_delay(bit dir_ba, int cycles);
    if (cycles < 1 || cycles > MAX_DELAY) begin
      tb_fail("wire", $sformatf("delay %0d outside 1 to %0d", cycles, MAX_DELAY));
      return;
    end
    delay[dir_ba] = cycles;
  endtask

  // The regions of a link are not ordered, so one region may lag the other. A change takes
  // effect with the next flit and keeps the region's flits in order.
  function automatic void set_region_lag(bit dir_ba, int region, int cycles);
    region_lag[dir_ba][region-1] = cycles;
  endfunction

  function automatic void set_flip_rate(bit dir_ba, int region, int one_in);
    flip_one_in[dir_ba][region-1] = one_in;
  endfunction

  function automatic void set_drop_rate(bit dir_ba, int region, int one_in);
    drop_one_in[dir_ba][region-1] = one_in;
  endfunction

  function automatic void set_dup_rate(bit dir_ba, int region, int one_in);
    dup_one_in[dir_ba][region-1] = one_in;
  endfunction

  function automatic void set_all_rates(int flip, int drop, int dup);
    for (int d = 0; d < 2; d++)
      for (int r = 0; r < 2; r++) begin
        flip_one_in[d][r] = flip;
        drop_one_in[d][r] = drop;
        dup_one_in[d][r] = dup;
        numbered_only[d][r] = 0;
      end
  endfunction

  // Flips on every flit, drops and duplicates on the responses and data tags of region 2. An
  // idle flit is not a response, so it is neither dropped nor duplicated.
  function automatic void set_response_rates(int flip, int drop, int dup);
    set_all_rates(flip, 0, 0);
    for (int d = 0; d < 2; d++) begin
      drop_one_in[d][1] = drop;
      dup_one_in[d][1] = dup;
      numbered_only[d][1] = 1;
    end
  endfunction

  function automatic void set_cut(bit dir_ba, bit value);
    cut[dir_ba] = value;
  endfunction

  function automatic void inject_flip(bit dir_ba, int region, int bit_index = -1, int flit_type = -1);
    next_flip[dir_ba][region-1].push_back(bit_index);
    next_flip_type[dir_ba][region-1].push_back(flit_type);
  endfunction

  function automatic void inject_double(bit dir_ba, int region, int flit_type = -1);
    next_double_type[dir_ba][region-1].push_back(flit_type);
  endfunction

  function automatic void inject_drop(bit dir_ba, int region, int flit_type = -1);
    next_drop_type[dir_ba][region-1].push_back(flit_type);
  endfunction

  function automatic void inject_dup(bit dir_ba, int region, int flit_type = -1);
    next_dup_type[dir_ba][region-1].push_back(flit_type);
  endfunction

  // Exactly one beat of the next region 1 data message is lost, and its other beat passes.
  function automatic void inject_beat_drop(bit dir_ba, int beat);
    next_beat_drop[dir_ba].push_back(beat);
  endfunction

  function automatic int unsigned injected(bit dir_ba, int region);
    return n_flips[dir_ba][region-1] + n_doubles[dir_ba][region-1] + n_drops[dir_ba][region-1] +
           n_dups[dir_ba][region-1];
  endfunction

  function automatic bit pending_injections();
    for (int d = 0; d < 2; d++)
      for (int r = 0; r < 2; r++)
        if (next_flip[d][r].size() != 0 || next_double_type[d][r].size() != 0 ||
            next_drop_type[d][r].size() != 0 || next_dup_type[d][r].size() != 0 ||
            next_beat_drop[d].size() != 0)
          return 1;
    return 0;
  endfunction

  function automatic void report();
    for (int d = 0; d < 2; d++)
      for (int r = 0; r < 2; r++)
        if (n_flits[d][r] != 0)
          $display("wire %0d %s r%0d: %0d flits, %0d messages (%0d numbered), %0d flips, %0d double flips, %0d drops, %0d duplicates",
                   SALT, direction(d), r + 1, n_flits[d][r], n_messages[d][r], n_numbered[d][r], n_flips[d][r],
                   n_doubles[d][r], n_drops[d][r], n_dups[d][r]);
    for (int d = 0; d < 2; d++)
      if (n_beat_drops[d] != 0)
        $display("wire %0d %s r1: %0d single data beats lost", SALT, direction(d), n_beat_drops[d]);
  endfunction

  function automatic int open_replays();
    int total = 0;
    for (int d = 0; d < 2; d++)
      for (int r = 0; r < 2; r++) total += replay_open[d][r].size() + undetected[d][r].size() + drop_due[d][r].size();
    return total;
  endfunction

  function automatic void report_open_replays();
    foreach (replay_open[d, r, m])
      $display("wire %0d %s r%0d: message %0d discarded at cycle %0d has no good copy yet", SALT,
                   direction(d), r + 1, m, replay_open[d][r][m]);
  endfunction

  // FAULTS
  function automatic int unsigned rnd(int unsigned range);
    return range == 0 ? 0 : xorshift(rng) % range;
  endfunction

  function automatic bit wanted(int want, logic [2:0] flit_type);
    return want < 0 ? flit_type != 3'd0 : flit_type == 3'(want);
  endfunction

  // Region 1 flits are 335 bits wide and region 2 flits 111. A random flip lands on any of
  // them, or only on the payload and check bits with flip_payload_only set.
  function automatic int flit_bits(int region);
    return region == 1 ? FLIT_W : 47 + 64;
  endfunction

  function automatic flit_t flip_random(flit_t flit, int region);
    int low = flip_payload_only ? 47 : 0;
    flit[low + rnd(flit_bits(region) - low)] ^= 1'b1;
    return flit;
  endfunction

  // Two bits of one 64-bit payload word in region 1, so that SECDED sees a double error,
  // and two payload bits in region 2, where only the CRC catches it.
  function automatic flit_t flip_double(flit_t flit, int region);
    int word = region == 1 ? rnd(4) : 0;
    int first = rnd(64);
    int second = (first + 1 + rnd(63)) % 64;
    flit[47 + 64*word + first] ^= 1'b1;
    flit[47 + 64*word + second] ^= 1'b1;
    return flit;
  endfunction

  function automatic int take_match(ref int types[$], input logic [2:0] flit_type);
    foreach (types[i])
      if (wanted(types[i], flit_type)) begin
        types.delete(i);
        return i;
      end
    return -1;
  endfunction

  function automatic void enqueue(int d, int r, flit_t flit, bit bad = 0, bit message = 0, int mseq = 0);
    slot_t slot;
    slot.sent = cycle;
    slot.due = cycle + longint'(delay[d] + region_lag[d][r]) - 1;
    if (slot.due <= last_due[d][r]) slot.due = last_due[d][r] + 1;
    slot.flit = flit;
    slot.bad = bad;
    slot.message = message;
    slot.mseq = mseq;
    last_due[d][r] = slot.due;
    line_q[d][r].push_back(slot);
  endfunction

  // A single flip is corrected by the region 1 check bits unless it hits the header.
  function automatic bit spoils(int r, flit_t original, flit_t carried);
    if (original == carried) return 0;
    if (r == 2 || original[46:0] != carried[46:0]) return 1;
    for (int w = 0; w < 4; w++) begin
      int flips = $countones(original[47 + 64*w +: 64] ^ carried[47 + 64*w +: 64]) +
                  $countones(original[303 + 8*w +: 8] ^ carried[303 + 8*w +: 8]);
      if (flips > 1) return 1;
    end
    return 0;
  endfunction

  // Numbers restart at link init, and a number seen for the first time is a new message. An idle
  // flit must name the next new number, since the receiver naks every number below it.
  function automatic void track_send(int d, int r, logic [2:0] flit_type, bit last, int mseq);
    if (flit_type == 3'd7) begin
      next_new[d][r] = 0;
      replay_open[d][r].delete();
      undetected[d][r].delete();
      undetected_due[d][r].delete();
      undetected_sent[d][r].delete();
      drop_due[d][r].delete();
      drop_mseq[d][r].delete();
      drop_sent[d][r].delete();
      return;
    end
    if (flit_type == 3'd0) begin
      if (mseq != next_new[d][r])
        tb_fail("wire", $sformatf("%0d %s r%0d: idle flit in cycle %0d names message %0d, next new is %0d",
                                  SALT, direction(d), r + 1, cycle, mseq, next_new[d][r]));
      return;
    end
    if (!last) return;
    if (mseq == next_new[d][r]) begin
      got_good[d][r][mseq] = 0;
      next_new[d][r] = (next_new[d][r] + 1) % 256;
    end
  endfunction

  function automatic void close_replay(int d, int r, int mseq, longint ended);
    longint took = ended - replay_open[d][r][mseq];
    longint budget_time = took - (delay[d] - BUDGET_DELAY) - (delay[1-d] - BUDGET_DELAY);
    n_replays++;
    replay_sum += budget_time;
    if (took > replay_worst_raw) replay_worst_raw = took;
    if (budget_time > replay_worst) begin
      replay_worst = budget_time;
      replay_worst_at = $sformatf("wire %0d %s region %0d message %0d at cycle %0d, %0d cycles on wires of %0d and %0d",
                                  SALT, direction(d), r + 1, mseq, ended, took, delay[d], delay[1-d]);
    end
    if (trace_replays)
      $display("wire %0d %s r%0d: message %0d replay closed at cycle %0d after %0d cycles (%0d on the budget's wires)",
               SALT, direction(d), r + 1, mseq, ended, took, budget_time);
    replay_open[d][r].delete(mseq);
  endfunction

  // A fault on a copy sent after the replay opened is the resend's own fault, so the first
  // replay ends where that copy arrived, or would have, and a second one opens now.
  function automatic void open_replay(int d, int r, int mseq, string how, longint sent, longint due);
    if (got_good[d][r][mseq]) return;
    if (replay_open[d][r].exists(mseq)) begin
      if (sent < replay_open[d][r][mseq]) return;
      n_refaults++;
      close_replay(d, r, mseq, due);
    end
    replay_open[d][r][mseq] = cycle;
    if (trace_replays)
      $display("wire %0d %s r%0d: message %0d %s at cycle %0d", SALT, direction(d), r + 1, mseq, how, cycle);
  endfunction

  function automatic void arrive(int d, int r, slot_t slot);
    for (int i = 0; i < undetected[d][r].size(); i++)
      open_replay(d, r, undetected[d][r][i], "dropped", undetected_sent[d][r][i], undetected_due[d][r][i]);
    undetected[d][r].delete();
    undetected_due[d][r].delete();
    undetected_sent[d][r].delete();
    if (!slot.message) return;
    if (slot.bad) begin
      open_replay(d, r, slot.mseq, "discarded", slot.sent, cycle);
      return;
    end
    if (replay_open[d][r].exists(slot.mseq)) close_replay(d, r, slot.mseq, cycle);
    got_good[d][r][slot.mseq] = 1;
  endfunction

  // One flit entering the wire. Drops and duplicates take whole messages, so that a
  // two-flit data message keeps its flits in consecutive cycles.
  function automatic void take(int d, int r, flit_t flit);
    logic [2:0] flit_type = flit[2:0];
    bit last = flit[11];
    bit first_flit = !dropping[d][r] && !copying[d][r];
    int index;
    int mseq = int'(flit[10:3]);
    bit message = last && flit_type != 3'd0 && flit_type != 3'd7;
    flit_t sent = flit;
    bit bad;
    bit lose_beat;

    track_send(d, r, flit_type, last, mseq);

    n_flits[d][r]++;
    if (last) n_messages[d][r]++;
    if (message) n_numbered[d][r]++;

    // single-bit flips, commanded first
    index = take_match(next_flip_type[d][r], flit_type);
    if (index >= 0) begin
      int bit_index = next_flip[d][r][index];
      next_flip[d][r].delete(index);
      if (bit_index < 0) flit = flip_random(flit, r + 1);
      else flit[bit_index] ^= 1'b1;
      n_flips[d][r]++;
    end else if (flip_one_in[d][r] > 0 && rnd(flip_one_in[d][r]) == 0) begin
      flit = flip_random(flit, r + 1);
      n_flips[d][r]++;
    end

    if (take_match(next_double_type[d][r], flit_type) >= 0) begin
      flit = flip_double(flit, r + 1);
      n_doubles[d][r]++;
      double_mseq[d][r] = mseq;
    end

    // drop or duplicate decided on the first flit of a message
    if (first_flit && (!numbered_only[d][r] || (flit_type != 3'd0 && flit_type != 3'd7))) begin
      if (take_match(next_drop_type[d][r], flit_type) >= 0 ||
          (drop_one_in[d][r] > 0 && rnd(drop_one_in[d][r]) == 0)) begin
        dropping[d][r] = 1;
        n_drops[d][r]++;
      end else if (take_match(next_dup_type[d][r], flit_type) >= 0 ||
                   (dup_one_in[d][r] > 0 && rnd(dup_one_in[d][r]) == 0)) begin
        copying[d][r] = 1;
        n_dups[d][r]++;
      end
    end

    // One beat of a data message lost. Without beat 1 the message never ends, as if dropped, and
    // a beat 1 alone is discarded by the receiver when it arrives.
    lose_beat = r == 0 && flit_type == 3'd3 && !dropping[d][r] && !copying[d][r] &&
                next_beat_drop[d].size() != 0 && next_beat_drop[d][0] == int'(last);
    if (lose_beat) begin
      void'(next_beat_drop[d].pop_front());
      n_beat_drops[d]++;
      beat_drop_mseq[d] = mseq;
    end

    // a two-flit message is bad when either flit is
    if (first_flit) msg_bad[d][r] = 0;
    msg_bad[d][r] |= spoils(r + 1, sent, flit);
    bad = msg_bad[d][r];
    if (r == 0 && flit_type == 3'd3 && last && beat1_alone[d]) bad = 1;
    if (r == 0 && flit_type == 3'd3) beat1_alone[d] = lose_beat && !last;

    if ((dropping[d][r] || lose_beat) && message) begin
      drop_due[d][r].push_back(cycle + longint'(delay[d] + region_lag[d][r]) - 1);
      drop_mseq[d][r].push_back(mseq);
      drop_sent[d][r].push_back(cycle);
    end
    if (!dropping[d][r] && !lose_beat) enqueue(d, r, flit, bad, message, mseq);
    if (copying[d][r]) copy_flits[d][r].push_back(flit);
    if (last) begin
      dropping[d][r] = 0;
      if (copying[d][r]) begin
        copying[d][r] = 0;
        for (int i = 0; i < copy_flits[d][r].size(); i++)
          enqueue(d, r, copy_flits[d][r][i], bad, i == copy_flits[d][r].size() - 1 && message, mseq);
        copy_flits[d][r].delete();
      end
    end
  endfunction

  // A cut wire loses the flit, but the sender's numbering still advances, so that the idle flits
  // after the cut are checked against the number the sender really reached.
  function automatic void enter(int d, int r, flit_t flit);
    if (cut[d]) track_send(d, r, flit[2:0], flit[11], int'(flit[10:3]));
    else take(d, r, flit);
  endfunction

  // WIRE
  flit_t out_flit[2][2];
  bit    out_valid[2][2];

  always @(posedge clk) begin
    cycle++;
    for (int d = 0; d < 2; d++)
      for (int r = 0; r < 2; r++)
        while (drop_due[d][r].size() != 0 && drop_due[d][r][0] <= cycle) begin
          undetected_due[d][r].push_back(drop_due[d][r].pop_front());
          undetected_sent[d][r].push_back(drop_sent[d][r].pop_front());
          undetected[d][r].push_back(drop_mseq[d][r].pop_front());
        end
    if (a_tx_r1_valid) enter(0, 0, {a_tx_r1_ecc, a_tx_r1_data, a_tx_r1_hdr});
    if (a_tx_r2_valid) enter(0, 1, flit_t'({a_tx_r2_data, a_tx_r2_hdr}));
    if (b_tx_r1_valid) enter(1, 0, {b_tx_r1_ecc, b_tx_r1_data, b_tx_r1_hdr});
    if (b_tx_r2_valid) enter(1, 1, flit_t'({b_tx_r2_data, b_tx_r2_hdr}));
    for (int d = 0; d < 2; d++)
      for (int r = 0; r < 2; r++) begin
        out_valid[d][r] <= 1'b0;
        out_flit[d][r] <= '0;
        if (line_q[d][r].size() != 0 && line_q[d][r][0].due <= cycle) begin
          out_valid[d][r] <= 1'b1;
          out_flit[d][r] <= line_q[d][r][0].flit;
          arrive(d, r, line_q[d][r][0]);
          void'(line_q[d][r].pop_front());
        end
      end
  end

  // The output register is the last cycle of the delay, so a flit sent in cycle t is
  // valid at the far end in cycle t + delay.
  assign b_rx_r1_valid = out_valid[0][0];
  assign b_rx_r1_hdr   = out_flit[0][0][46:0];
  assign b_rx_r1_data  = out_flit[0][0][47 +: 256];
  assign b_rx_r1_ecc   = out_flit[0][0][303 +: 32];
  assign b_rx_r2_valid = out_valid[0][1];
  assign b_rx_r2_hdr   = out_flit[0][1][46:0];
  assign b_rx_r2_data  = out_flit[0][1][47 +: 64];
  assign a_rx_r1_valid = out_valid[1][0];
  assign a_rx_r1_hdr   = out_flit[1][0][46:0];
  assign a_rx_r1_data  = out_flit[1][0][47 +: 256];
  assign a_rx_r1_ecc   = out_flit[1][0][303 +: 32];
  assign a_rx_r2_valid = out_valid[1][1];
  assign a_rx_r2_hdr   = out_flit[1][1][46:0];
  assign a_rx_r2_data  = out_flit[1][1][47 +: 64];

endmodule
