module bl2_rdie_bfm #(
    parameter int DIE = 1,
    parameter int PEER = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         tx_r1_valid,
    output logic [46:0]  tx_r1_hdr,
    output logic [255:0] tx_r1_data,
    output logic [31:0]  tx_r1_ecc,
    output logic         tx_r2_valid,
    output logic [46:0]  tx_r2_hdr,
    output logic [63:0]  tx_r2_data,
    input  logic         rx_r1_valid,
    input  logic [46:0]  rx_r1_hdr,
    input  logic [255:0] rx_r1_data,
    input  logic [31:0]  rx_r1_ecc,
    input  logic         rx_r2_valid,
    input  logic [46:0]  rx_r2_hdr,
    input  logic [63:0]  rx_r2_data,
    output logic         progress
);

  import bl2_tb_pkg::*;
  import bl2_rdie_pkg::*;

  localparam int WINDOW = 64;
  localparam int DOWN = 0;
  localparam int INIT = 1;
  localparam int UP = 2;

  // KNOBS
  bit          enabled = 0;
  int          to_link = 256;
  int          to_presp = 512;
  int          to_fresp = 4096;
  int          backoff = 16;
  int          reject_limit = 64;
  int          snoop_latency = 11;     // receive to answer, as the remote side of the budget
  int          xi_cycles = 6;          // XI to a core of this die and its acknowledgment
  int          mem_latency = 120;
  logic [3:0]  siblings = '0;          // other BFM dies that this die's requests reach
  bit          verbose = 0;
  int          credit_limit = 24;      // SNP_CRD of the far end
  int          cresp_hold = 0;         // cycles a combined response is held back, -1 for never
  int          cresp_copy_delay = 0;   // cycles to a second copy of the combined response, 0 for none
  int          co_answer_delay = 2;    // home: data in to cast-out answer
  int          co_resend = 0;          // sender: sends again after to_fresp with no answer, at most this often
  int          co_first_delay = 0;     // sender: cycles the first copy of the next cast-out is held back
  int          co_data_hold = 0;       // sender: cycles the first data message trails its command and tag
  bit          co_writeback = 0;       // sender: the next cast-out goes as a snooper's poisoned write-back
  int          abort_after = -1;       // requester: the next first attempt is aborted this many cycles after its broadcast
  bit          keep_record = 0;        // requester: record every message that the far end sends to its requests

  // COUNTERS
  int unsigned n_sent[2];
  int unsigned n_delivered[2];
  int unsigned n_corrected;
  int unsigned n_bad;
  int unsigned n_duplicates;
  int unsigned n_naks_sent;
  int unsigned n_resends;
  int unsigned n_ack_timeouts;
  int unsigned n_inits;
  int unsigned n_snoops;
  int unsigned n_stray;
  int unsigned n_cresp_after_final;
  int unsigned n_queries;
  int unsigned n_fv_snoops;
  int unsigned n_notices;
  int unsigned n_muted_cresps;
  int unsigned n_credit_returns;
  int unsigned n_late_finals;
  int unsigned n_peer_codes[16];       // partial responses of the far end to this die's requests
  int unsigned n_co_sends;
  int unsigned n_co_late_answers;     // answers to an earlier send of a cast-out
  longint      up_cycle = -1;

  longint      cycle;
  int unsigned rng = 1;

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = seed_mix(seed, 900 + DIE);
    verbose = $test$plusargs("verbose");
    me = new(DIE);
    dies[DIE] = me;
  end

  function automatic string who();
    return $sformatf("die %0d", DIE);
  endfunction

  die_model me;

  // LINK LAYER STATE, per region
  int          lstate[2];
  bit          got_init[2];
  bit          sent_ready[2];
  msg_t        txq[2][$];
  msg_t        unacked[2][int];
  bit          resent_once[2][int];
  int          tx_next[2];
  int          tx_oldest[2];
  int          resendq[2][$];
  longint      nak_quiet_until[2][256];
  longint      ack_moved_at[2];
  bit          second_flit_due;
  hdr_t        second_hdr;
  logic [255:0] second_data;
  bit          second_bad;
  int          bad_beat_mseq = -1;     // message number of the last data message sent with a bad beat
  logic [255:0] part_tx_beat0;
  hdr_t        part_tx_hdr0;

  int          rx_expected[2];
  msg_t        held[2][int];
  bit          delivered_any[2];
  int          ack_sent[2];
  bit          ack_due[2];
  int          nakq[2][$];
  int          nak_left[2][$];
  bit          naked[2][256];
  bit          part_valid;
  hdr_t        part_hdr;
  logic [255:0] part_beat0;
  bit          part_bad;

  function automatic bit link_up();
    return lstate[0] == UP && lstate[1] == UP;
  endfunction

  function automatic void reset_region(int r);
    txq[r].delete();
    unacked[r].delete();
    resent_once[r].delete();
    resendq[r].delete();
    held[r].delete();
    nakq[r].delete();
    nak_left[r].delete();
    foreach (naked[r][i]) naked[r][i] = 0;
    foreach (nak_quiet_until[r][i]) nak_quiet_until[r][i] = 0;
    tx_next[r] = 0;
    tx_oldest[r] = 0;
    rx_expected[r] = 0;
    delivered_any[r] = 0;
    ack_sent[r] = -1;
    ack_due[r] = 0;
    ack_moved_at[r] = cycle;
    got_init[r] = 0;
    sent_ready[r] = 0;
  endfunction

  // Starts link init on both regions, from power-up or after the far end restarted.
  function automatic void start_init();
    for (int r = 0; r < 2; r++) begin
      reset_region(r);
      lstate[r] = INIT;
    end
    second_flit_due = 0;
    part_valid = 0;
    up_cycle = -1;
    n_inits++;
    drop_link_state();
  endfunction

  function automatic void set_enable(bit value);
    enabled = value;
    if (value) start_init();
    else begin
      lstate[0] = DOWN;
      lstate[1] = DOWN;
      drop_link_state();
    end
  endfunction

  // FLIT TRANSMIT
  function automatic hdr_t header(logic [2:0] kind, int mseq, bit last);
    hdr_t hdr = '0;
    hdr[2:0] = kind;
    hdr[10:3] = 8'(mseq);
    hdr[11] = last;
    return hdr;
  endfunction

  // ack and nak ride on the last flit of every message
  function automatic hdr_t add_acks(int r, hdr_t hdr);
    if (delivered_any[r]) begin
      hdr[12] = 1'b1;
      hdr[20:13] = 8'(rx_expected[r] - 1);
      ack_sent[r] = (rx_expected[r] - 1) & 255;
    end
    ack_due[r] = 0;
    if (nakq[r].size() != 0) begin
      hdr[21] = 1'b1;
      hdr[29:22] = 8'(nakq[r][0]);
      nak_left[r][0]--;
      if (nak_left[r][0] == 0) begin
        void'(nakq[r].pop_front());
        void'(nak_left[r].pop_front());
      end else begin
        // a repeat goes behind newer naks
        int number = nakq[r].pop_front();
        int left = nak_left[r].pop_front();
        nakq[r].push_back(number);
        nak_left[r].push_back(left);
      end
      n_naks_sent++;
    end
    return hdr;
  endfunction

  function automatic int payload_w(int r);
    return r == 0 ? FLIT_R1_W : FLIT_R2_W;
  endfunction

  function automatic logic [15:0] crc_of(int r, hdr_t first_hdr, logic [255:0] first, bit two,
                                         hdr_t last_hdr, logic [255:0] second);
    logic [15:0] crc = 16'hffff;
    crc = crc_flit(crc, first_hdr, first, payload_w(r));
    if (two) crc = crc_flit(crc, last_hdr, second, payload_w(r));
    return crc;
  endfunction

  typedef struct {
    bit           valid;
    hdr_t         hdr;
    logic [255:0] data;
    bit           bad;
  } flit_out_t;

  // Builds the flit sent this cycle in region r, or none.
  function automatic flit_out_t next_flit(int r);
    flit_out_t out = '{default: '0};
    msg_t msg;
    int number;
    bit have = 0;
    bit resend = 0;

    if (lstate[r] == DOWN) return out;

    // link init
    if (lstate[r] == INIT) begin
      out.valid = 1;
      out.hdr = header(r == 0 ? T1_INIT : T2_INIT, 0, 1'b1);
      out.data = '0;
      out.data[1:0] = 2'(DIE);
      out.data[2] = got_init[r];
      if (got_init[r]) sent_ready[r] = 1;
      out.hdr[46:31] = crc_of(r, out.hdr, out.data, 0, '0, '0);
      return out;
    end

    // second flit of a data message
    if (r == 0 && second_flit_due) begin
      second_flit_due = 0;
      out.valid = 1;
      out.hdr = add_acks(0, second_hdr);
      out.data = second_data;
      out.bad = second_bad;
      out.hdr[46:31] = crc_of(0, part_tx_hdr0, part_tx_beat0, 1, out.hdr, out.data);
      return out;
    end

    // resend, new message or idle
    while (resendq[r].size() != 0 && !have) begin
      number = resendq[r].pop_front();
      if (unacked[r].exists(number)) begin
        msg = unacked[r][number];
        msg.bad_ecc = 0;
        have = 1;
        resend = 1;
        n_resends++;
      end
    end
    if (!have && txq[r].size() != 0 && ((tx_next[r] - tx_oldest[r]) & 255) < WINDOW) begin
      msg = txq[r].pop_front();
      number = tx_next[r];
      tx_next[r] = (tx_next[r] + 1) & 255;
      if (unacked[r].size() == 0) ack_moved_at[r] = cycle;
      unacked[r][number] = msg;
      unacked[r][number].bad_ecc = 0;
      have = 1;
      n_sent[r]++;
    end
    if (!have) begin
      if (!ack_due[r] && nakq[r].size() == 0) return out;
      out.valid = 1;
      out.hdr = add_acks(r, header(r == 0 ? T1_IDLE : T2_IDLE, tx_next[r], 1'b1));
      out.hdr[46:31] = crc_of(r, out.hdr, '0, 0, '0, '0);
      return out;
    end

    out.valid = 1;
    if (r == 0 && msg.kind == T1_DATA) begin
      out.hdr = header(T1_DATA, number, 1'b0);
      out.hdr[30:12] = msg.dref;
      out.data = msg.beat0;
      part_tx_beat0 = msg.beat0;
      part_tx_hdr0 = out.hdr;
      second_flit_due = 1;
      second_hdr = header(T1_DATA, number, 1'b1);
      second_data = msg.beat1;
      second_bad = msg.bad_ecc && !resend;
      if (second_bad) bad_beat_mseq = number;
      return out;
    end
    out.hdr = add_acks(r, header(msg.kind, number, 1'b1));
    out.data = msg.beat0;
    out.hdr[46:31] = crc_of(r, out.hdr, out.data, 0, '0, '0);
    return out;
  endfunction

  // FLIT RECEIVE
  function automatic bit defined_type(int r, logic [2:0] kind);
    if (r == 0) return kind inside {T1_IDLE, T1_BCAST, T1_CO, T1_DATA, T1_INIT};
    return kind inside {T2_IDLE, T2_PRESP, T2_CRESP, T2_FRESP, T2_DTAG, T2_QUERY, T2_INIT};
  endfunction

  function automatic void act_on_header(int r, hdr_t hdr);
    if (hdr[12]) begin
      int ack = hdr[20:13];
      // free every unacknowledged message up to and including ack
      while (unacked[r].size() != 0 && ((ack - tx_oldest[r]) & 255) < WINDOW &&
             ((ack - tx_oldest[r]) & 255) < ((tx_next[r] - tx_oldest[r]) & 255)) begin
        unacked[r].delete(tx_oldest[r]);
        resent_once[r].delete(tx_oldest[r]);
        tx_oldest[r] = (tx_oldest[r] + 1) & 255;
        ack_moved_at[r] = cycle;
      end
    end
    if (hdr[21]) begin
      int nak = hdr[29:22];
      if (unacked[r].exists(nak) && cycle >= nak_quiet_until[r][nak]) begin
        resendq[r].push_back(nak);
        nak_quiet_until[r][nak] = cycle + to_link;
      end
    end
  endfunction

  function automatic void add_nak(int r, int number);
    if (naked[r][number]) return;
    naked[r][number] = 1;
    nakq[r].push_front(number);
    nak_left[r].push_front(3);
  endfunction

  function automatic void take_message(int r, hdr_t hdr, msg_t msg);
    int number = hdr[10:3];
    int distance = (number - rx_expected[r]) & 255;
    act_on_header(r, hdr);
    if (distance == 0) begin
      deliver(r, msg);
      naked[r][rx_expected[r]] = 0;
      rx_expected[r] = (rx_expected[r] + 1) & 255;
      while (held[r].exists(rx_expected[r])) begin
        msg_t next = held[r][rx_expected[r]];
        held[r].delete(rx_expected[r]);
        deliver(r, next);
        naked[r][rx_expected[r]] = 0;
        rx_expected[r] = (rx_expected[r] + 1) & 255;
      end
      delivered_any[r] = 1;
      ack_due[r] = 1;
    end else if (distance < WINDOW) begin
      if (held[r].exists(number)) n_duplicates++;
      else begin
        held[r][number] = msg;
        for (int k = rx_expected[r]; k != number; k = (k + 1) & 255)
          if (!held[r].exists(k)) add_nak(r, k);
      end
    end else begin
      // already delivered: the ack that covered it may have been lost
      n_duplicates++;
      ack_due[r] = 1;
    end
  endfunction

  function automatic void receive(int r, hdr_t hdr, logic [255:0] data, logic [31:0] ecc);
    logic [2:0] kind = hdr[2:0];
    bit bad = 0;

    if (r == 0) begin
      for (int k = 0; k < 4; k++) begin
        logic [63:0] word = data[64*k +: 64];
        int fix = secded_fix(word, ecc[8*k +: 8]);
        if (fix == 1) n_corrected++;
        if (fix == 2) bad = 1;
        data[64*k +: 64] = word;
      end
    end else data = {192'b0, data[63:0]};

    // first flit of a data message waits for its second
    if (r == 0 && !hdr[11]) begin
      if (part_valid) n_bad++;
      part_valid = 1;
      part_hdr = hdr;
      part_beat0 = data;
      part_bad = bad || kind != T1_DATA;
      return;
    end

    begin
      logic [15:0] crc;
      bit two = r == 0 && part_valid;
      if (r == 0 && kind == T1_DATA && !part_valid) bad = 1;
      if (two) begin
        crc = crc_of(0, part_hdr, part_beat0, 1, hdr, data);
        if (part_bad || part_hdr[10:3] != hdr[10:3] || kind != T1_DATA) bad = 1;
      end else crc = crc_of(r, hdr, data, 0, '0, '0);
      if (r == 0) part_valid = 0;
      if (crc != hdr[46:31] || !defined_type(r, kind)) bad = 1;
      if (bad) begin
        n_bad++;
        return;
      end

      // link init
      if (kind == 3'd7) begin
        if (lstate[r] == INIT) begin
          got_init[r] = 1;
          if (data[2] && sent_ready[r]) begin
            lstate[r] = UP;
            if (link_up()) begin
              up_cycle = cycle;
              reset_credits();
              if (verbose) $display("%s: link up in cycle %0d", who(), cycle);
            end
          end
        end else if (lstate[r] == UP && !data[2]) begin
          if (verbose) $display("%s: INIT from the far end while up, link init again", who());
          start_init();
          got_init[r] = 1;
        end
        return;
      end
      if (lstate[r] != UP) return;

      if (kind == 3'd0) begin
        act_on_header(r, hdr);
        return;
      end
      begin
        msg_t msg;
        msg.kind = kind;
        msg.beat0 = two ? part_beat0 : data;
        msg.beat1 = two ? data : '0;
        msg.bad_ecc = 0;
        msg.dref = two ? part_hdr[30:12] : '0;
        take_message(r, hdr, msg);
      end
    end
  endfunction

  // LINK PROCESS
  flit_out_t   flit_r1;
  flit_out_t   flit_r2;
  int unsigned delivered_before;
  logic [31:0] tx_ecc;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      tx_r1_valid <= 1'b0;
      tx_r2_valid <= 1'b0;
      progress <= 1'b0;
    end else begin
      // Only a delivered message counts as progress for the watchdog, so that a link that
      // keeps going through link init does not hide a hang.
      delivered_before = n_delivered[0] + n_delivered[1];
      if (rx_r1_valid && lstate[0] != DOWN) receive(0, rx_r1_hdr, rx_r1_data, rx_r1_ecc);
      if (rx_r2_valid && lstate[1] != DOWN) receive(1, rx_r2_hdr, 256'(rx_r2_data), '0);
      progress <= n_delivered[0] + n_delivered[1] != delivered_before;
      protocol_step();

      // resend the oldest message when the ack has not moved for TO_LINK cycles
      for (int r = 0; r < 2; r++)
        if (lstate[r] == UP && unacked[r].size() != 0 && cycle - ack_moved_at[r] >= to_link) begin
          resendq[r].push_back(tx_oldest[r]);
          ack_moved_at[r] = cycle;
          n_ack_timeouts++;
        end

      flit_r1 = next_flit(0);
      flit_r2 = next_flit(1);
      tx_r1_valid <= flit_r1.valid;
      tx_r1_hdr <= flit_r1.hdr;
      tx_r1_data <= flit_r1.data;
      tx_ecc = r1_ecc(flit_r1.data);
      if (flit_r1.bad) tx_ecc[7:0] ^= 8'h03;    // two check bits of word 0: a double error
      tx_r1_ecc <= tx_ecc;
      tx_r2_valid <= flit_r2.valid;
      tx_r2_hdr <= flit_r2.hdr;
      tx_r2_data <= flit_r2.data[63:0];
    end
  end

  // PROTOCOL: SENDING
  typedef struct {
    longint at;
    int     region;
    msg_t   msg;
  } timed_t;

  timed_t later[$];

  function automatic void send(int r, msg_t msg, int delay = 0);
    timed_t entry;
    entry.at = cycle + delay;
    entry.region = r;
    entry.msg = msg;
    later.push_back(entry);
  endfunction

  function automatic void send_r2(r2_t m, int delay = 0);
    msg_t msg = '{default: '0};
    msg.kind = m.kind;
    msg.beat0 = 256'(pack_r2(m));
    send(1, msg, delay);
  endfunction

  function automatic r2_t reply(logic [2:0] kind, int rtag, int seq, line_t line, int code, int flags = 0);
    r2_t m = '{default: 0};
    m.kind = kind;
    m.rtag = rtag;
    m.seq = seq;
    m.adr = line[7:0];
    m.src = DIE;
    m.code = code;
    m.flags = flags;
    return m;
  endfunction

  // A data tag and its data message leave together, so tag order equals data order.
  bit bad_ecc_next = 0;
  bit tag_only_next = 0;
  r2_t dtag_sent[line_t];              // newest data tag sent for each line

  function automatic void send_data(int rtag, int seq, line_t line, int code, ldata_t value, int delay = 0,
                                    bit poison = 0, int tag_delay = 0);
    r2_t tag = reply(T2_DTAG, rtag, seq, line, code);
    msg_t msg = '{default: '0};
    tag.poison = poison;
    msg.kind = T1_DATA;
    msg.dref = data_ref(rtag, seq, code);
    msg.beat0 = value[255:0];
    msg.beat1 = value[511:256];
    msg.bad_ecc = bad_ecc_next;
    bad_ecc_next = 0;
    dtag_sent[line] = tag;
    send_r2(tag, delay + tag_delay);
    if (!tag_only_next) send(0, msg, delay);
    tag_only_next = 0;
  endfunction

  // A copy of the newest data tag sent for a line, as a new region-2 message. Returns the copy's
  // sequence number, or -1 when no data tag was sent for the line.
  function automatic int send_tag_copy(line_t line, int delay = 0);
    if (!dtag_sent.exists(line)) return -1;
    send_r2(dtag_sent[line], delay);
    return dtag_sent[line].seq;
  endfunction

  function automatic void protocol_step();
    for (int i = 0; i < later.size(); i++)
      if (later[i].at <= cycle) begin
        if (link_up()) txq[later[i].region].push_back(later[i].msg);
        later.delete(i);
        i--;
      end
  endfunction

  // Messages owed to or by the far end are lost with the link.
  function automatic void drop_link_state();
    later.delete();
    dtag_fifo.delete();
    data_fifo.delete();
  endfunction

  // PROTOCOL: RECEIVING
  r2_t    dtag_fifo[$];
  ldata_t data_fifo[$];
  r2_t    req_inbox[$];             // responses to this die's requests and cast-outs
  typedef struct {
    r2_t    tag;
    ldata_t value;
  } data_t;
  data_t  req_data[$];

  // MESSAGES TO THIS DIE'S REQUESTS, as delivered
  seen_t seen_record[$];

  function automatic void record(int r, msg_t msg);
    seen_t entry = '{default: 0};
    entry.at = cycle;
    entry.region = r;
    entry.kind = msg.kind;
    if (r == 0) begin
      if (msg.kind != T1_DATA) return;
      entry.rtag = int'(msg.dref[9:0]);
      entry.seq = int'(msg.dref[17:10]);
      entry.code = int'(msg.dref[18]);
    end else begin
      r2_t m = unpack_r2(msg.kind, msg.beat0[63:0]);
      entry.rtag = m.rtag;
      entry.seq = m.seq;
      entry.code = m.code;
      entry.flags = m.flags;
      entry.poison = m.poison;
    end
    if ((entry.rtag >> 8) == DIE) seen_record.push_back(entry);
  endfunction

  function automatic void deliver(int r, msg_t msg);
    n_delivered[r]++;
    if (keep_record) record(r, msg);
    if (r == 0) begin
      case (msg.kind)
        T1_BCAST: on_snoop(unpack_bcast(msg.beat0));
        T1_CO: on_castout_cmd(unpack_bcast(msg.beat0));
        T1_DATA: data_fifo.push_back({msg.beat1, msg.beat0});
        default: ;
      endcase
    end else begin
      r2_t m = unpack_r2(msg.kind, msg.beat0[63:0]);
      case (m.kind)
        T2_DTAG: dtag_fifo.push_back(m);
        T2_CRESP: on_cresp(m);
        T2_QUERY: on_query(m);
        default: begin
          if ((m.rtag >> 8) == DIE) begin
            if (m.kind == T2_PRESP) n_peer_codes[m.code]++;
            take_credit_return(m);
            req_inbox.push_back(m);
          end
          else begin
            n_stray++;
            if (verbose) $display("%s: stray %0d message for rtag %0h discarded", who(), m.kind, m.rtag);
          end
        end
      endcase
    end
    while (dtag_fifo.size() != 0 && data_fifo.size() != 0) begin
      data_t d;
      d.tag = dtag_fifo.pop_front();
      d.value = data_fifo.pop_front();
      if (d.tag.code == 1) on_castout_data(d);
      else if ((d.tag.rtag >> 8) == DIE) req_data.push_back(d);
      else n_stray++;
    end
  endfunction

  // SNOOPER
  misbehave_t next_snoop[$];
  int         forced_code[line_t];

  function automatic misbehave_t plain();
    return misbehave_none();
  endfunction

  typedef struct {
    bcast_t     b;
    int         code;
    bit         final_sent;
    int         on_combine;  // state if the combined response is not a reject
    int         on_reject;   // state if it is
    bit         home;
    misbehave_t how;
  } snoop_t;

  snoop_t snoops[longint];
  bit     answered[longint];
  int     snoop_seqs[line_t][$];    // sequence number of every broadcast of a line, in arrival order
  int     snoop_rtags[line_t][$];   // and its requester tag
  bit     muted[longint];
  bit     im_pending[line_t];

  function automatic longint snoop_key(int rtag, int seq);
    return (longint'(rtag) << 8) | longint'(seq & 255);
  endfunction

  // own requests: 1 broadcast and not combined, 2 combined non-reject and not complete
  int     req_phase[line_t];
  bit     req_lost[line_t];
  bit     req_fv[line_t];
  bit     co_busy[line_t];
  bit     home_busy[line_t];

  // Answer of this die from its state alone, with the XI it implies.
  function automatic int answer_from_state(int cmd, int st, bit cores_held);
    bit exclusive = is_exclusive_cmd(cmd);
    if (!st_valid(st)) return R_MISS;
    if (st == S_MC_RO) return exclusive && cores_held ? R_RO_HIT_XI : R_RO_HIT;
    if (st >= S_IM_CX) return cmd == FC_IO_READ ? R_IM_HIT : R_IM_HIT_XI;
    return exclusive && cores_held ? R_IM_HIT_XI : R_IM_HIT;
  endfunction

  // State once the snoop's XIs are done, and after a combined response that is not a reject.
  function automatic void snoop_effect(int cmd, int st, bit cores_held, output int after_xi,
                                       output bit cores_after_xi, output int after_combine);
    bit exclusive = is_exclusive_cmd(cmd);
    after_xi = st;
    cores_after_xi = cores_held;
    if (exclusive) begin
      cores_after_xi = 0;
      if (st >= S_IM_CX) after_xi = st == S_IM_CX ? S_IM_EX : S_IM_EX_CH;
    end else if (st >= S_IM_CX && cmd != FC_IO_READ) begin
      if (cmd == FC_READ_CEX && st == S_IM_CX_LC) begin
        after_xi = S_IM_EX_CH;
        cores_after_xi = 0;
      end else after_xi = st == S_IM_CX ? S_IM_RO : S_IM_RO_CH;
    end
    after_combine = after_xi;
    if (!st_valid(st) || cmd == FC_IO_READ) return;
    if (exclusive) after_combine = S_INV;
    else if (st_im(st)) begin
      if (cmd == FC_READ_CEX && st == S_IM_CX_LC) after_combine = S_INV;
      else after_combine = S_MC_RO;
    end
  endfunction

  function automatic bit wins_over_snoop(bcast_t b, line_t line);
    bit their_fv = (b.flags & FL_FV) != 0;
    int their_die = b.rtag >> 8;
    if (req_fv[line] != their_fv) return req_fv[line];
    return DIE < their_die;
  endfunction

  function automatic void on_snoop(bcast_t b);
    line_t line = b.line;
    int st = me.get_state(line);
    bit cores_held = me.get_cores(line);
    bit home = home_of(line) == DIE;
    misbehave_t how = next_snoop.size() != 0 ? next_snoop.pop_front() : plain();
    snoop_t s;
    int code;
    int after_xi;
    bit cores_after_xi;
    int after_combine;
    bit final_answer;
    int flags = 0;
    bit xi = 0;

    n_snoops++;
    snoop_seqs[line].push_back(b.seq);
    snoop_rtags[line].push_back(b.rtag);
    if ((b.flags & FL_FV) != 0) n_fv_snoops++;
    if (forced_code.exists(line) && how.code < 0) how.code = forced_code[line];

    // conflict rules, then the state
    if (co_busy.exists(line) || im_pending.exists(line)) code = R_IM_REJECT;
    else if (req_phase.exists(line) && req_phase[line] == 2) code = R_IM_REJECT;
    else if (req_phase.exists(line) && req_phase[line] == 1 && wins_over_snoop(b, line)) code = R_IM_REJECT;
    else if (home && home_busy.exists(line)) code = R_MM_REJECT;
    else code = answer_from_state(b.cmd, st, cores_held);
    if (req_phase.exists(line) && req_phase[line] == 1 && code != R_IM_REJECT) req_lost[line] = 1;
    if (how.code >= 0) code = how.code;

    snoop_effect(b.cmd, st, cores_held, after_xi, cores_after_xi, after_combine);
    final_answer = is_reject(code) || (code == R_MISS && !home) ||
                   (code == R_RO_HIT && !home && !is_exclusive_cmd(b.cmd));
    if (code == R_IM_HIT || code == R_IM_HIT_XI || code == R_RO_HIT_XI) xi = cores_held != cores_after_xi ||
                                                                          after_xi != st;
    if (answer_ch(st)) flags |= FL_CH;
    if (st == S_IM_CX_LC) flags |= FL_LC;
    if (final_answer) flags |= FL_FINAL;

    if (verbose)
      $display("%s: cycle %0d snoop %0d of %s from rtag %0h seq %0d, state %s, answer %s%s", who(), cycle,
               b.cmd, bl2_ref_model::lname(line), b.rtag, b.seq, st_name(st), resp_name(code),
               final_answer ? ", final" : "");

    // XIs done before the answer when this die gives its copy up
    if (!is_reject(code) && code != R_NONE && code != R_MISS) begin
      me.state[line] = after_xi;
      me.cores[line] = cores_after_xi;
      // RO Hit and XI Sent keeps the hold until the combined response is applied, because
      // the requester must wait for this die's final response before an exclusive grant.
      if (code == R_IM_HIT || code == R_IM_HIT_XI || (is_exclusive_cmd(b.cmd) && code != R_RO_HIT_XI))
        bl2_ref_model::remote_hold(DIE, line, st_hold(after_combine));
    end

    if (code != R_NONE) begin
      int delay = snoop_latency + (xi ? xi_cycles : 0) + how.delay;
      r2_t m = reply(T2_PRESP, b.rtag, b.seq, line, code, flags);
      int presp_delay = how.data_first ? delay + 4 : delay;
      if ((code == R_IM_HIT || code == R_IM_HIT_XI) && !how.no_data && how.data_first) begin
        ldata_t value = st_valid(st) ? me.data[line] : bl2_ref_model::value_of(line);
        bad_ecc_next = how.bad_ecc;
        tag_only_next = how.tag_only;
        send_data(b.rtag, b.seq, line, 0, value, delay, 0, how.tag_delay);
        im_pending[line] = 1;
      end
      send_r2(m, presp_delay);
      if (how.duplicate) send_r2(m, presp_delay + how.dup_delay);
      if ((code == R_IM_HIT || code == R_IM_HIT_XI) && !how.no_data && !how.data_first) begin
        ldata_t value = st_valid(st) ? me.data[line] : bl2_ref_model::value_of(line);
        bad_ecc_next = how.bad_ecc;
        tag_only_next = how.tag_only;
        send_data(b.rtag, b.seq, line, 0, value, delay, 0, how.tag_delay);
        im_pending[line] = 1;
      end
    end

    if (!final_answer && code != R_NONE) begin
      s.b = b;
      s.code = code;
      s.final_sent = 0;
      s.on_combine = after_combine;
      s.on_reject = (code == R_IM_HIT || code == R_IM_HIT_XI || code == R_RO_HIT_XI) ? after_xi : st;
      s.home = home;
      s.how = how;
      snoops[snoop_key(b.rtag, b.seq)] = s;
    end else answered[snoop_key(b.rtag, b.seq)] = 1;
  endfunction

  function automatic void on_cresp(r2_t m);
    longint key = snoop_key(m.rtag, m.seq);
    snoop_t s;
    line_t line;
    int delay = 1;

    if (!snoops.exists(key)) begin
      if ((m.flags & FL_FINAL) != 0) begin       // NOTICE copy of an FV request
        n_notices++;
        return;
      end
      if (muted.exists(key)) begin
        n_muted_cresps++;
        return;
      end
      if (answered.exists(key)) n_cresp_after_final++;
      else n_stray++;
      send_r2(reply(T2_FRESP, m.rtag, m.seq, line_t'(m.adr), FR_DONE));
      return;
    end
    s = snoops[key];
    snoops.delete(key);
    answered[key] = 1;
    line = s.b.line;
    if (m.adr != line[7:0]) begin
      n_stray++;
      snoops[key] = s;
      return;
    end
    if (im_pending.exists(line)) im_pending.delete(line);

    if (is_reject(m.code)) begin
      if (st_valid(s.on_reject) || me.state.exists(line)) me.state[line] = s.on_reject;
      bl2_ref_model::remote_hold(DIE, line, st_hold(s.on_reject));
    end else begin
      me.state[line] = s.on_combine;
      if (!st_valid(s.on_combine)) me.cores[line] = 0;
      bl2_ref_model::remote_hold(DIE, line, st_hold(s.on_combine));

      // home memory data when the combined response names it
      if (m.dsrc == DSRC_MEMORY && m.ddie == DIE) begin
        if (!s.home) tb_fail(who(), $sformatf("combined response names die %0d memory for %s, which it does not home",
                                              DIE, bl2_ref_model::lname(line)));
        home_busy[line] = 1;
        if (!s.how.no_data) begin
          tag_only_next = s.how.tag_only;
          send_data(s.b.rtag, s.b.seq, line, 0, me.read_memory(line), mem_latency, me.memory_poisoned(line));
        end
        delay = mem_latency + 1;
        fork_home_release(line, mem_latency);
      end
    end
    if (s.how.mute) muted[key] = 1;
    if (!s.how.no_fresp && !s.how.mute)
      send_r2(reply(T2_FRESP, m.rtag, m.seq, line, FR_DONE), delay + s.how.fresp_delay);
    if (s.how.fresp_copy > 0)
      send_r2(reply(T2_FRESP, m.rtag, m.seq, line, FR_DONE), delay + s.how.fresp_delay + s.how.fresp_copy);
    if (verbose)
      $display("%s: cycle %0d combined %s for %s, now %s", who(), cycle, resp_name(m.code),
               bl2_ref_model::lname(line), st_name(me.get_state(line)));
  endfunction

  longint home_free_at[line_t];

  function automatic void fork_home_release(line_t line, int delay);
    home_free_at[line] = cycle + delay;
  endfunction

  always @(posedge clk)
    foreach (home_free_at[line])
      if (home_free_at[line] <= cycle) begin
        home_busy.delete(line);
        home_free_at.delete(line);
      end

  // HOME OF A CAST-OUT FROM THE FAR END
  typedef struct {
    bcast_t b;
    bit     waiting;
  } co_in_t;

  co_in_t co_in[longint];
  int     co_reject_next = 0;
  int unsigned n_castouts_in;
  int unsigned n_writebacks_in;        // cast-outs marked as a snooper's write-back
  int unsigned n_writebacks_clean;     // of those, ones whose data tag lacked poison

  function automatic void on_castout_cmd(bcast_t b);
    co_in_t c;
    if (home_of(b.line) != DIE)
      tb_fail(who(), $sformatf("cast-out of %s received, which die %0d does not home", bl2_ref_model::lname(b.line), DIE));
    c.b = b;
    c.waiting = 1;
    co_in[snoop_key(b.rtag, b.seq)] = c;
    home_busy[b.line] = 1;
  endfunction

  function automatic void on_castout_data(data_t d);
    longint key = snoop_key(d.tag.rtag, d.tag.seq);
    line_t line;
    int code;
    bit writeback;
    if (!co_in.exists(key)) begin
      n_stray++;
      tb_fail(who(), $sformatf("cast-out data for rtag %0h seq %0d with no cast-out command", d.tag.rtag, d.tag.seq));
      return;
    end
    line = co_in[key].b.line;
    writeback = (co_in[key].b.flags & FL_WRITEBACK) != 0;
    co_in.delete(key);
    home_busy.delete(line);
    n_castouts_in++;
    // A snooper's write-back carries no data, only poison. It goes to memory, unless this die
    // is master of the line and so holds a newer copy.
    if (writeback) begin
      n_writebacks_in++;
      if (!d.tag.poison) n_writebacks_clean++;
      code = st_im(me.get_state(line)) ? FR_CO_INSTALL : FR_CO_MEMORY;
      if (code == FR_CO_MEMORY) begin
        me.memory[line] = d.value;
        me.memory_poison[line] = 1;
      end
      if (verbose) $display("%s: write-back of %s in, answered %0d", who(), bl2_ref_model::lname(line), code);
      send_r2(reply(T2_FRESP, d.tag.rtag, d.tag.seq, line, code), co_answer_delay);
      return;
    end
    bl2_ref_model::check_read($sformatf("%s cast-out in", who()), line, d.value, bl2_ref_model::commits_of(line));
    if (co_reject_next > 0) begin
      co_reject_next--;
      code = FR_CO_REJECT;
    end else if (st_valid(me.get_state(line)) || !me.set_full) begin
      code = FR_CO_INSTALL;
      me.state[line] = S_IM_MC_CH;
      me.data[line] = d.value;
      bl2_ref_model::remote_hold(DIE, line, HOLD_RO);
    end else begin
      code = FR_CO_MEMORY;
      me.memory[line] = d.value;
      me.memory_poison[line] = 0;
    end
    if (verbose) $display("%s: cast-out of %s in, answered %0d", who(), bl2_ref_model::lname(line), code);
    send_r2(reply(T2_FRESP, d.tag.rtag, d.tag.seq, line, code), co_answer_delay);
  endfunction

  // SNOOP CREDITS TOWARD THE FAR END
  // One count per slice of the far end. A broadcast or a cast-out command takes one, and the
  // first final response for it (a final response, or a partial response with FINAL) returns it.
  int     credits[4];
  int     credit_owed[longint];     // slice of each broadcast whose credit is still out
  bit     cresp_sent[longint];
  r2_t    cresp_msg[longint];       // combined responses sent, for a query

  function automatic void reset_credits();
    foreach (credits[s]) credits[s] = credit_limit;
    credit_owed.delete();
  endfunction

  task automatic take_credit(int slice, longint key);
    longint deadline = cycle + to_fresp * 2;
    while (credits[slice] == 0 && cycle < deadline) @(posedge clk);
    if (credits[slice] == 0) begin
      tb_fail(who(), $sformatf("no snoop credit toward die %0d slice %0d for %0d cycles", PEER, slice, to_fresp * 2));
      return;
    end
    credits[slice]--;
    credit_owed[key] = slice;
  endtask

  function automatic void take_credit_return(r2_t m);
    longint key = snoop_key(m.rtag, m.seq);
    bit final_answer = m.kind == T2_FRESP || (m.kind == T2_PRESP && (m.flags & FL_FINAL) != 0);
    if (!final_answer) return;
    if (m.kind == T2_FRESP && !cresp_sent.exists(key) && (m.code == FR_DONE))
      tb_fail(who(), $sformatf("final response from die %0d for rtag %0h seq %0d, which got no combined response",
                               PEER, m.rtag, m.seq));
    if (credit_owed.exists(key)) begin
      credits[credit_owed[key]]++;
      credit_owed.delete(key);
      n_credit_returns++;
    end else if (m.kind == T2_FRESP) n_late_finals++;
  endfunction

  function automatic int unsigned credits_out();
    return credit_owed.size();
  endfunction

  // Every credit is back, or owed by a broadcast that is listed, when the die is idle.
  function automatic void check_credits();
    int owed[4] = '{0, 0, 0, 0};
    if (!link_up()) return;
    foreach (credit_owed[key]) owed[credit_owed[key]]++;
    foreach (credits[s])
      if (credits[s] + owed[s] != credit_limit || credits[s] < 0)
        tb_fail(who(), $sformatf("snoop credits toward die %0d slice %0d: %0d held and %0d owed, SNP_CRD %0d",
                                 PEER, s, credits[s], owed[s], credit_limit));
  endfunction

  function automatic void on_query(r2_t m);
    longint key = snoop_key(m.rtag, m.seq);
    n_queries++;
    if ((m.rtag >> 8) != DIE) begin
      n_stray++;
      return;
    end
    if (cresp_msg.exists(key) && cresp_hold == 0) send_r2(cresp_msg[key]);
  endfunction

  // REQUESTER
  int     tracker_seq[48];
  bit     tracker_busy[48];
  bit     fill_poisoned[line_t];    // the data tag of the last fill of the line had poison set
  int     aborted_rtag = -1;        // the attempt aborted by abort_after
  int     aborted_seq = -1;
  int     co_seq[16];

  typedef struct {
    int     die;
    int     code;
    int     flags;
  } answer_t;

  // Waits for a region-2 message of a kind for rtag and seq, up to limit cycles.
  task automatic wait_inbox(logic [2:0] kind, int rtag, int seq, int limit, output bit found, output r2_t m);
    longint deadline = cycle + limit;
    found = 0;
    while (!found && cycle < deadline) begin
      foreach (req_inbox[i])
        if (req_inbox[i].kind == kind && req_inbox[i].rtag == rtag && req_inbox[i].seq == seq) begin
          m = req_inbox[i];
          req_inbox.delete(i);
          found = 1;
          break;
        end
      if (!found) @(posedge clk);
    end
  endtask

  task automatic wait_data(int rtag, int seq, int limit, output bit found, output ldata_t value, output bit poison);
    longint deadline = cycle + limit;
    found = 0;
    poison = 0;
    while (!found && cycle < deadline) begin
      foreach (req_data[i])
        if (req_data[i].tag.rtag == rtag && req_data[i].tag.seq == seq) begin
          value = req_data[i].value;
          poison = req_data[i].tag.poison;
          req_data.delete(i);
          found = 1;
          break;
        end
      if (!found) @(posedge clk);
    end
  endtask

  function automatic int combine(answer_t answers[$], int home, output int dsrc, output int ddie,
                                 output int flags);
    int best = R_MISS;
    int im_hits = 0;
    bit local_im = 0;
    bit im_reject = 0;
    bit mm_reject = 0;
    int seen[4] = '{0, 0, 0, 0};
    dsrc = DSRC_NONE;
    ddie = 0;
    flags = 0;
    foreach (answers[i]) begin
      seen[answers[i].die]++;
      if (answers[i].code == R_IM_HIT || answers[i].code == R_IM_HIT_XI) begin
        im_hits++;
        ddie = answers[i].die;
        flags = answers[i].flags & (FL_CH | FL_LC);
      end
      if (answers[i].code == R_LOCAL_IM) local_im = answers[i].die == DIE;
      if (answers[i].code == R_LOCAL_IM && answers[i].die != DIE) return R_ABORT;
      if (answers[i].code == R_MM_REJECT && answers[i].die != home) return R_ABORT;
      if (answers[i].code == R_IM_REJECT) im_reject = 1;
      if (answers[i].code == R_MM_REJECT) mm_reject = 1;
      if (answers[i].code < best) best = answers[i].code;
    end
    foreach (seen[d]) if (seen[d] > 1) return R_ABORT;
    if (im_hits > 1 || (im_hits == 1 && local_im)) return R_ABORT;
    if (im_reject) return R_IM_REJECT;
    if (mm_reject) return R_MM_REJECT;
    // The requester's own Local IM Hit makes it the source even under a higher RO Hit, so
    // that it keeps its changed data. The combined response still carries the highest rank.
    if (best == R_IM_HIT || best == R_IM_HIT_XI) dsrc = DSRC_IM_DIE;
    else if (local_im) begin
      dsrc = DSRC_REQUESTER;
      ddie = DIE;
    end else begin
      dsrc = DSRC_MEMORY;
      ddie = home;
    end
    return best;
  endfunction

  // A fabric request of this die, run to completion with retries. result is the
  // combined response that completed it, or R_ABORT past the reject limit.
  task automatic request(int cmd, line_t line, output int result, input bit fv = 0);
    int t = -1;
    int rtag;
    int home = home_of(line);
    int own_st;
    int attempts = 0;
    bit peer_up;
    int unsigned lo_commit;

    for (int i = 0; i < 48; i++) if (!tracker_busy[i]) begin
      t = i;
      break;
    end
    if (t < 0) begin
      tb_fail(who(), "no free request tracker");
      result = R_ABORT;
      return;
    end
    tracker_busy[t] = 1;
    rtag = (DIE << 8) | (int'(line[1:0]) << 6) | t;
    result = R_ABORT;

    while (attempts <= reject_limit) begin
      answer_t answers[$];
      answer_t a;
      r2_t m;
      bit found;
      bit sent_cresp = 0;
      int dsrc;
      int ddie;
      int flags;
      int code;
      int seq;
      int sib_after[4];
      ldata_t value;
      bit poisoned = 0;
      bit have_value = 0;
      bit peer_final = 1;
      bit aborting = 0;

      attempts++;
      tracker_seq[t] = (tracker_seq[t] + 1) & 255;
      seq = tracker_seq[t];
      cresp_sent.delete(snoop_key(rtag, seq));
      cresp_msg.delete(snoop_key(rtag, seq));
      own_st = me.get_state(line);
      lo_commit = bl2_ref_model::commits_of(line);
      req_phase[line] = 1;
      req_lost[line] = 0;
      req_fv[line] = fv;

      // own entry
      a.die = DIE;
      a.code = (own_st == S_IM_MC || own_st == S_IM_MC_CH) ? R_LOCAL_IM : R_MISS;
      a.flags = st_ch(own_st) ? FL_CH : 0;
      answers.push_back(a);

      // broadcast to the far end of the link
      peer_up = link_up();
      if (peer_up) take_credit(int'(line[1:0]), snoop_key(rtag, seq));
      if (peer_up) begin
        bcast_t b;
        msg_t msg = '{default: '0};
        b.rtag = rtag;
        b.seq = seq;
        b.cmd = cmd;
        b.flags = fv ? FL_FV : 0;
        b.line = line;
        msg.kind = T1_BCAST;
        msg.beat0 = pack_bcast(b);
        send(0, msg);
      end

      // the other BFM dies answer at transaction level
      for (int d = 0; d < 4; d++)
        if (siblings[d] && dies[d] != null) begin
          int st = dies[d].get_state(line);
          int xi_st;
          bit xi_cores;
          a.die = d;
          a.code = answer_from_state(cmd, st, dies[d].get_cores(line));
          a.flags = (answer_ch(st) ? FL_CH : 0) | (st == S_IM_CX_LC ? FL_LC : 0);
          if (dies[d].castout_busy.exists(line)) begin
            a.code = R_IM_REJECT;
            a.flags = 0;
            answers.push_back(a);
            sib_after[d] = st;
            continue;
          end
          answers.push_back(a);
          snoop_effect(cmd, st, dies[d].get_cores(line), xi_st, xi_cores, sib_after[d]);
          if (a.code == R_IM_HIT || a.code == R_IM_HIT_XI) begin
            value = dies[d].data[line];
            have_value = 1;
          end
          if (st_valid(st)) dies[d].state[line] = xi_st;
          dies[d].cores[line] = xi_cores;
        end

      // The requester's own ABORT at a chosen cycle, as when TO_PRESP expires early. A partial
      // response for it that comes later is left unread.
      if (peer_up && attempts == 1 && abort_after >= 0) begin
        repeat (abort_after) @(posedge clk);
        abort_after = -1;
        aborted_rtag = rtag;
        aborted_seq = seq;
        found = 0;
        peer_final = 0;
        aborting = 1;
      end else if (peer_up) begin
        wait_inbox(T2_PRESP, rtag, seq, to_presp, found, m);
        if (found) begin
          a.die = PEER;
          a.code = m.code;
          a.flags = m.flags;
          answers.push_back(a);
          peer_final = (m.flags & FL_FINAL) != 0;
          // a second partial response from the same die makes the set inconsistent
          repeat (2) @(posedge clk);
          foreach (req_inbox[i])
            if (req_inbox[i].kind == T2_PRESP && req_inbox[i].rtag == rtag && req_inbox[i].seq == seq) begin
              answers.push_back(a);
              req_inbox.delete(i);
              break;
            end
        end else begin
          a.die = PEER;
          a.code = R_ABORT;
          a.flags = 0;
          peer_final = 1;
        end
      end

      code = found || !peer_up ? combine(answers, home, dsrc, ddie, flags) : R_ABORT;
      if (code != R_ABORT && req_lost[line]) code = R_IM_REJECT;
      if (is_reject(code)) begin
        dsrc = DSRC_NONE;
        ddie = 0;
      end
      if (verbose)
        $display("%s: cycle %0d request %0d of %s attempt %0d combined %s", who(), cycle, cmd,
                 bl2_ref_model::lname(line), attempts, resp_name(code));

      // combined response to the far end when it must act
      if (peer_up && !peer_final) begin
        r2_t c = reply(T2_CRESP, rtag, seq, line, code, flags | (fv ? FL_FV : 0));
        c.dsrc = dsrc;
        c.ddie = ddie;
        // A requester that never sends its combined response leaves the far end's snooper
        // to time out, so the attempt ends here with nothing installed.
        if (cresp_hold < 0) begin
          if (verbose) $display("%s: cycle %0d combined response for %s held back", who(), cycle, bl2_ref_model::lname(line));
          result = code;
          req_phase.delete(line);
          tracker_busy[t] = 0;
          return;
        end
        send_r2(c, cresp_hold);
        if (cresp_copy_delay > 0) send_r2(c, cresp_hold + cresp_copy_delay);
        cresp_sent[snoop_key(rtag, seq)] = 1;
        cresp_msg[snoop_key(rtag, seq)] = c;
        sent_cresp = 1;
      end
      req_phase[line] = is_reject(code) ? 1 : 2;

      // siblings apply it at once
      for (int d = 0; d < 4; d++)
        if (siblings[d] && dies[d] != null && !is_reject(code)) begin
          dies[d].state[line] = sib_after[d];
          if (!st_valid(sib_after[d])) dies[d].cores[line] = 0;
          bl2_ref_model::remote_hold(d, line, st_hold(sib_after[d]));
        end

      if (!is_reject(code)) begin
        bit got = 1;
        if (dsrc == DSRC_IM_DIE && ddie == PEER) wait_data(rtag, seq, to_fresp, got, value, poisoned);
        else if (dsrc == DSRC_MEMORY && ddie == PEER) wait_data(rtag, seq, to_fresp, got, value, poisoned);
        else if (dsrc == DSRC_MEMORY && ddie == DIE) begin
          repeat (mem_latency) @(posedge clk);
          value = me.read_memory(line);
        end else if (dsrc == DSRC_MEMORY && dies[ddie] != null) value = dies[ddie].read_memory(line);
        else if (dsrc == DSRC_REQUESTER) value = me.data[line];
        else if (!have_value) got = 0;
        if (!got) tb_fail(who(), $sformatf("no data for %s after %s", bl2_ref_model::lname(line), resp_name(code)));
        if (sent_cresp) begin
          wait_inbox(T2_FRESP, rtag, seq, to_fresp + cresp_hold, found, m);
          if (!found) tb_fail(who(), $sformatf("no final response for %s", bl2_ref_model::lname(line)));
        end
        if (got) install(cmd, line, code, flags, dsrc == DSRC_REQUESTER, value, lo_commit);
        fill_poisoned[line] = poisoned;
        result = code;
        req_phase.delete(line);
        tracker_busy[t] = 0;
        return;
      end

      // rejected: collect the final response of the attempt, back off and retry
      if (sent_cresp) begin
        wait_inbox(T2_FRESP, rtag, seq, to_fresp + cresp_hold, found, m);
        if (!found) tb_fail(who(), $sformatf("no final response to a rejected attempt on %s", bl2_ref_model::lname(line)));
        // once the final response is in, a query for the aborted attempt names a request that
        // has moved on
        if (aborting) cresp_msg.delete(snoop_key(rtag, seq));
      end
      req_phase.delete(line);
      repeat (backoff) @(posedge clk);
    end
    tracker_busy[t] = 0;
    tb_fail(who(), $sformatf("request on %s rejected %0d times", bl2_ref_model::lname(line), attempts));
  endtask

  // Resulting state of the requester.
  function automatic void install(int cmd, line_t line, int code, int flags, bit own_source, ldata_t value,
                                 int unsigned lo_commit);
    int st;
    bit ch = (flags & FL_CH) != 0;
    bit im_hit = code == R_IM_HIT || code == R_IM_HIT_XI;
    bit exclusive;
    case (cmd)
      FC_READ_EX, FC_IO_WRITE:
        st = own_source ? (st_ch(me.get_state(line)) ? S_IM_CX_CH : S_IM_CX) : (ch ? S_IM_CX_CH : S_IM_CX);
      FC_READ_CEX:
        st = im_hit && (flags & FL_LC) != 0 ? S_IM_CX_CH : (im_hit ? (ch ? S_IM_MC_CH : S_IM_MC) :
             (code == R_RO_HIT || code == R_RO_HIT_XI) ? S_MC_RO : S_IM_RO);
      FC_PREFETCH:
        st = im_hit ? (ch ? S_IM_MC_CH : S_IM_MC) : (code == R_RO_HIT || code == R_RO_HIT_XI) ? S_MC_RO : S_IM_EX;
      default:
        st = im_hit ? (ch ? S_IM_MC_CH : S_IM_MC) : (code == R_RO_HIT || code == R_RO_HIT_XI) ? S_MC_RO : S_IM_RO;
    endcase
    if (cmd == FC_IO_READ) return;
    exclusive = st_hold(st) == HOLD_EX;
    bl2_ref_model::remote_grant(DIE, line, exclusive, value, lo_commit);
    me.state[line] = st;
    me.data[line] = value;
    me.cores[line] = cmd != FC_PREFETCH;
    if (verbose) $display("%s: cycle %0d installed %s as %s", who(), cycle, bl2_ref_model::lname(line), st_name(st));
  endfunction

  // STORE BY A CORE OF THIS DIE
  function automatic void store(line_t line, lmask_t mask, ldata_t value);
    int st = me.get_state(line);
    if (st_hold(st) != HOLD_EX || (st != S_IM_EX && st != S_IM_EX_CH && st < S_IM_CX)) begin
      tb_fail(who(), $sformatf("test stores to %s held %s", bl2_ref_model::lname(line), st_name(st)));
      return;
    end
    bl2_ref_model::remote_store(DIE, line, mask, value);
    me.data[line] = merge_line(me.data[line], mask, value);
    me.state[line] = S_IM_CX_LC;
    me.cores[line] = 1;
  endfunction

  // Puts a line straight into this die's model, as if it had been filled earlier.
  function automatic void preload(line_t line, int st, bit cores_held);
    me.state[line] = st;
    me.cores[line] = cores_held;
    me.data[line] = bl2_ref_model::value_of(line);
    bl2_ref_model::remote_hold(DIE, line, st_hold(st));
  endfunction

  // Changes the state of a line this die holds and keeps its data.
  function automatic void preload_state(line_t line, int st, bit cores_held);
    me.state[line] = st;
    me.cores[line] = cores_held;
    bl2_ref_model::remote_hold(DIE, line, st_hold(st));
  endfunction

  // CAST-OUT TO THE FAR END
  task automatic castout(line_t line, output int answer);
    int t;
    int tries = 0;
    int sends = 0;
    int st = me.get_state(line);
    bit writeback = co_writeback;
    answer = -1;
    if ((!writeback && !st_ch(st)) || home_of(line) != PEER) begin
      tb_fail(who(), $sformatf("cast-out of %s held %s, home die %0d", bl2_ref_model::lname(line), st_name(st),
                               home_of(line)));
      return;
    end
    co_busy[line] = 1;
    me.castout_busy[line] = 1;
    t = int'(line[5:2]);
    while (tries < reject_limit) begin
      bcast_t b;
      msg_t msg = '{default: '0};
      r2_t m;
      bit found;
      int rtag = (DIE << 8) | (int'(line[1:0]) << 6) | t;
      int hold = sends == 0 ? co_first_delay : 0;
      int data_hold = sends == 0 ? co_data_hold : 0;
      tries++;
      co_seq[t] = (co_seq[t] + 1) & 255;
      b.rtag = rtag;
      b.seq = co_seq[t];
      b.cmd = FC_CASTOUT;
      b.flags = writeback ? FL_WRITEBACK : 0;
      b.line = line;
      msg.kind = T1_CO;
      msg.beat0 = pack_bcast(b);

      // a resend waits for the link, as after a loss nothing can reach the home
      if (sends > 0) while (!link_up()) @(posedge clk);
      take_credit(int'(line[1:0]), snoop_key(rtag, b.seq));
      send(0, msg, hold);
      if (data_hold == 0) send_data(rtag, b.seq, line, 1, me.data.exists(line) ? me.data[line] : '0, hold, writeback);
      else begin
        // the data tag goes with the command and the data message trails it
        msg_t data_msg = '{default: '0};
        send_r2(reply(T2_DTAG, rtag, b.seq, line, 1), hold);
        data_msg.kind = T1_DATA;
        data_msg.dref = data_ref(rtag, b.seq, 1);
        data_msg.beat0 = me.data[line][255:0];
        data_msg.beat1 = me.data[line][511:256];
        send(0, data_msg, hold + data_hold);
      end
      sends++;
      n_co_sends++;
      wait_inbox(T2_FRESP, rtag, b.seq, to_fresp, found, m);
      if (!found && sends <= co_resend) begin
        if (verbose) $display("%s: cycle %0d no answer to the cast-out of %s, sent again", who(), cycle,
                              bl2_ref_model::lname(line));
        continue;
      end
      if (!found) begin
        tb_fail(who(), $sformatf("no answer to the cast-out of %s", bl2_ref_model::lname(line)));
        break;
      end
      answer = m.code;
      if (m.code == FR_CO_INSTALL || m.code == FR_CO_MEMORY) begin
        me.state[line] = S_INV;
        me.cores[line] = 0;
        bl2_ref_model::remote_hold(DIE, line, HOLD_NONE);
        break;
      end
      if (m.code != FR_CO_REJECT)
        tb_fail(who(), $sformatf("cast-out of %s answered code %0d", bl2_ref_model::lname(line), m.code));
      repeat (backoff) @(posedge clk);
    end
    co_busy.delete(line);
    me.castout_busy.delete(line);
    co_first_delay = 0;
    co_data_hold = 0;
    co_writeback = 0;
  endtask

  // Answers that reached this die for earlier sends of a cast-out, which the sender treats as
  // strays. Each is taken from the inbox when counted.
  function automatic int unsigned count_late_answers(line_t line);
    int unsigned found = 0;
    int t = int'(line[5:2]);
    int rtag = (DIE << 8) | (int'(line[1:0]) << 6) | t;
    for (int i = 0; i < req_inbox.size(); i++)
      if (req_inbox[i].kind == T2_FRESP && req_inbox[i].rtag == rtag && req_inbox[i].adr == int'(line[7:0])) begin
        found++;
        req_inbox.delete(i);
        i--;
      end
    n_co_late_answers += found;
    return found;
  endfunction

  // MISBEHAVIOUR
  function automatic void misbehave_next(misbehave_t how);
    next_snoop.push_back(how);
  endfunction

  function automatic void force_answer(line_t line, int code);
    if (code < 0) forced_code.delete(line);
    else forced_code[line] = code;
  endfunction

  // Any region-2 message, for stray and late cases that the test builds itself.
  function automatic void send_raw(logic [2:0] kind, int rtag, int seq, line_t line, int code, int flags = 0);
    if (kind == T2_CRESP) cresp_sent[snoop_key(rtag, seq)] = 1;
    send_r2(reply(kind, rtag, seq, line, code, flags));
  endfunction

  // A response that matches no request of the far end.
  function automatic void send_stray(logic [2:0] kind, line_t line);
    r2_t m = reply(kind, (PEER << 8) | 10'h3f, int'(xorshift(rng) & 255), line, R_MISS, FL_FINAL);
    send_r2(m);
  endfunction

  // A data message with no data tag sent ahead of it or after it. By default it names tracker 63
  // of the far end's slice 0, which no request uses.
  function automatic void send_stray_data(ldata_t value, logic [18:0] dref = data_ref((PEER << 8) | 10'h3f, 0, 0));
    msg_t msg = '{default: '0};
    msg.kind = T1_DATA;
    msg.dref = dref;
    msg.beat0 = value[255:0];
    msg.beat1 = value[511:256];
    send(0, msg);
  endfunction

  // SEQUENCE NUMBERS SEEN
  // The index-th broadcast of a line received here, counted from 0, or from the newest with a
  // negative index. -1 when there is no such broadcast.
  function automatic int snoop_seq(line_t line, int index);
    if (!snoop_seqs.exists(line)) return -1;
    if (index < 0) index += snoop_seqs[line].size();
    if (index < 0 || index >= snoop_seqs[line].size()) return -1;
    return snoop_seqs[line][index];
  endfunction

  function automatic int snoop_rtag(line_t line, int index);
    if (!snoop_rtags.exists(line)) return -1;
    if (index < 0) index += snoop_rtags[line].size();
    if (index < 0 || index >= snoop_rtags[line].size()) return -1;
    return snoop_rtags[line][index];
  endfunction

  function automatic int snoop_count(line_t line);
    return snoop_seqs.exists(line) ? snoop_seqs[line].size() : 0;
  endfunction

  function automatic void report();
    $display("%s: link %s, %0d/%0d sent, %0d/%0d delivered, %0d corrected, %0d bad, %0d duplicates, %0d naks, %0d resends, %0d ack time-outs, %0d snoops, %0d stray",
             who(), link_up() ? "up" : "down", n_sent[0], n_sent[1], n_delivered[0], n_delivered[1],
             n_corrected, n_bad, n_duplicates, n_naks_sent, n_resends, n_ack_timeouts, n_snoops, n_stray);
    $display("%s: %0d snoop credits returned, %0d owed, %0d late final responses, %0d queries, %0d notices",
             who(), n_credit_returns, credit_owed.size(), n_late_finals, n_queries, n_notices);
  endfunction

  function automatic bit quiet();
    return later.size() == 0 && txq[0].size() == 0 && txq[1].size() == 0 && unacked[0].size() == 0 &&
           unacked[1].size() == 0 && snoops.size() == 0 && co_in.size() == 0;
  endfunction

endmodule
