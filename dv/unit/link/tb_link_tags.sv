// Unit test of data tag pairing at one link and its slice multiplexers, against a remote-die model
module tb_link_tags;

  import bl2_tb_pkg::*;
  import bl2_rdie_pkg::*;

`include "bl2_defs.vh"
`include "bl2_fabric.vh"
`include "bl2_regs.vh"

  localparam int SLICES = 2;
  localparam int WIRE_DELAY = 8;
  localparam int FRQ = 0;
  localparam int SNP = 1;
  localparam int STRAY_PORT = 4;
  localparam int DOWN_PORT = 3;
  localparam int DEPTH = 16;  // data tags a link holds, from the interface specification

  // RUN SETTINGS
  int to_link = 256;
  int stall_limit = 16384;
  int ready_pct = 70;
  int seed = 1;
  int watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $error("tb_link_tags: cycle %0d: %s", cycle, text);
  endfunction

  // LINK UNDER TEST
  logic link_en = 1'b0;
  logic init_done = 1'b0;
  wire lnk_up;
  wire tx_r1_valid;
  wire [FH_W-1:0] tx_r1_hdr;
  wire [BL2_BEAT_W-1:0] tx_r1_data;
  wire [FB_R1_ECC_W-1:0] tx_r1_ecc;
  wire tx_r2_valid;
  wire [FH_W-1:0] tx_r2_hdr;
  wire [R2_PAY_W-1:0] tx_r2_data;
  wire [SLICES-1:0] fab_r1_valid;
  wire [SLICES*3-1:0] fab_r1_type;
  wire [SLICES*BL2_BEAT_W-1:0] fab_r1_data;
  wire [SLICES-1:0] lnk_r1_ready;
  wire [SLICES-1:0] fab_r2_valid;
  wire [SLICES*3-1:0] fab_r2_type;
  wire [SLICES*R2_PAY_W-1:0] fab_r2_data;
  wire [SLICES-1:0] lnk_r2_ready;
  wire [SLICES-1:0] lnk_r1_dlv_valid;
  wire [2:0] lnk_r1_dlv_type;
  wire lnk_r1_dlv_beat;
  wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data;
  wire [SLICES-1:0] fab_r1_dlv_ready;
  wire [SLICES-1:0] lnk_r2_dlv_valid;
  wire [2:0] lnk_r2_dlv_type;
  wire [R2_PAY_W-1:0] lnk_r2_dlv_data;
  wire [SLICES-1:0] fab_r2_dlv_ready;
  wire [SLICES-1:0] lnk_tag_drop;
  wire [4:0] evt_valid;
  wire [19:0] evt_unit;
  wire [39:0] evt_code;
  wire [5*BL2_PA_W-1:0] evt_addr;
  wire [79:0] evt_syndrome;
  wire [4:0] evt_fatal;

  // WIRES
  localparam int R1_W = 1 + FH_W + BL2_BEAT_W + FB_R1_ECC_W;
  localparam int R2_W = 1 + FH_W + R2_PAY_W;
  logic [R1_W-1:0] to_die_r1[WIRE_DELAY];
  logic [R2_W-1:0] to_die_r2[WIRE_DELAY];
  logic [R1_W-1:0] from_die_r1[WIRE_DELAY];
  logic [R2_W-1:0] from_die_r2[WIRE_DELAY];
  logic die_r1_valid;
  logic [46:0] die_r1_hdr;
  logic [255:0] die_r1_data;
  logic [31:0] die_r1_ecc;
  logic die_r2_valid;
  logic [46:0] die_r2_hdr;
  logic [63:0] die_r2_data;
  wire die_progress;

  always @(posedge clk) begin
    for (int k = WIRE_DELAY - 1; k > 0; k--) begin
      to_die_r1[k] <= to_die_r1[k-1];
      to_die_r2[k] <= to_die_r2[k-1];
      from_die_r1[k] <= from_die_r1[k-1];
      from_die_r2[k] <= from_die_r2[k-1];
    end
    to_die_r1[0] <= rst_n ? {tx_r1_valid, tx_r1_hdr, tx_r1_data, tx_r1_ecc} : '0;
    to_die_r2[0] <= rst_n ? {tx_r2_valid, tx_r2_hdr, tx_r2_data} : '0;
    from_die_r1[0] <= rst_n ? {die_r1_valid, die_r1_hdr, die_r1_data, die_r1_ecc} : '0;
    from_die_r2[0] <= rst_n ? {die_r2_valid, die_r2_hdr, die_r2_data} : '0;
  end

  wire [R1_W-1:0] rx_r1 = from_die_r1[WIRE_DELAY-1];
  wire [R2_W-1:0] rx_r2 = from_die_r2[WIRE_DELAY-1];
  wire [R1_W-1:0] far_r1 = to_die_r1[WIRE_DELAY-1];
  wire [R2_W-1:0] far_r2 = to_die_r2[WIRE_DELAY-1];

  bl2_link #(
      .SLICES(SLICES),
      .LINK_ID(0)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(2'd0),
      .init_done(init_done),
      .ras_link_en(link_en),
      .ras_link_rst(1'b0),
      .ras_to_link(16'(to_link)),
      .ras_replay_limit(8'd16),
      .ras_stall_limit(16'(stall_limit)),
      .lnk_up(lnk_up),
      .lnk_tx_r1_valid(tx_r1_valid),
      .lnk_tx_r1_hdr(tx_r1_hdr),
      .lnk_tx_r1_data(tx_r1_data),
      .lnk_tx_r1_ecc(tx_r1_ecc),
      .lnk_tx_r2_valid(tx_r2_valid),
      .lnk_tx_r2_hdr(tx_r2_hdr),
      .lnk_tx_r2_data(tx_r2_data),
      .lnk_rx_r1_valid(rx_r1[R1_W-1]),
      .lnk_rx_r1_hdr(rx_r1[R1_W-2-:FH_W]),
      .lnk_rx_r1_data(rx_r1[FB_R1_ECC_W+:BL2_BEAT_W]),
      .lnk_rx_r1_ecc(rx_r1[FB_R1_ECC_W-1:0]),
      .lnk_rx_r2_valid(rx_r2[R2_W-1]),
      .lnk_rx_r2_hdr(rx_r2[R2_W-2-:FH_W]),
      .lnk_rx_r2_data(rx_r2[R2_PAY_W-1:0]),
      .fab_r1_valid(fab_r1_valid),
      .fab_r1_type(fab_r1_type),
      .fab_r1_data(fab_r1_data),
      .lnk_r1_ready(lnk_r1_ready),
      .fab_r2_valid(fab_r2_valid),
      .fab_r2_type(fab_r2_type),
      .fab_r2_data(fab_r2_data),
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
      .lnk_evt_valid(evt_valid),
      .lnk_evt_unit(evt_unit),
      .lnk_evt_code(evt_code),
      .lnk_evt_addr(evt_addr),
      .lnk_evt_syndrome(evt_syndrome),
      .lnk_evt_fatal(evt_fatal),
      .fab_reinit(1'b0),
      .fab_loss(1'b0),
      .lnk_credit_hold(),
      .lnk_credit_fail()
  );

  bl2_rdie_bfm #(
      .DIE (1),
      .PEER(0)
  ) u_die (
      .clk(clk),
      .rst_n(rst_n),
      .tx_r1_valid(die_r1_valid),
      .tx_r1_hdr(die_r1_hdr),
      .tx_r1_data(die_r1_data),
      .tx_r1_ecc(die_r1_ecc),
      .tx_r2_valid(die_r2_valid),
      .tx_r2_hdr(die_r2_hdr),
      .tx_r2_data(die_r2_data),
      .rx_r1_valid(far_r1[R1_W-1]),
      .rx_r1_hdr(far_r1[R1_W-2-:FH_W]),
      .rx_r1_data(far_r1[FB_R1_ECC_W+:BL2_BEAT_W]),
      .rx_r1_ecc(far_r1[FB_R1_ECC_W-1:0]),
      .rx_r2_valid(far_r2[R2_W-1]),
      .rx_r2_hdr(far_r2[R2_W-2-:FH_W]),
      .rx_r2_data(far_r2[R2_PAY_W-1:0]),
      .progress(die_progress)
  );

  // SLICE MULTIPLEXERS AND UNIT MODELS
  // The units send nothing but the requester's broadcasts that a case queues. Each takes region 2
  // at once, as the requester does, and region 1 at random, and keeps the references of its own
  // data tags in the order it got them.
  bcast_t here_bcasts[SLICES][$];
  logic [SLICES-1:0] here_r1_valid;
  logic [BL2_BEAT_W-1:0] here_r1_data[SLICES];
  wire [SLICES-1:0] here_r1_ready;
  longint here_sent[SLICES][$];  // cycles at which the link took a broadcast of this die

  always @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      if (!rst_n) begin
        here_r1_valid[s] <= 1'b0;
      end else begin
        if (here_r1_valid[s] && here_r1_ready[s]) begin
          here_sent[s].push_back(cycle);
          void'(here_bcasts[s].pop_front());
        end
        here_r1_valid[s] <= here_bcasts[s].size() != 0;
        if (here_bcasts[s].size() != 0) here_r1_data[s] <= pack_bcast(here_bcasts[s][0]);
      end
    end
  end

  logic [SLICES-1:0][1:0] unit_r1_ready;
  wire [SLICES-1:0][1:0] unit_r1_dlv_valid;
  wire [SLICES-1:0][1:0] unit_r2_dlv_valid;
  wire [SLICES-1:0][1:0] unit_tag_drop;
  wire [2:0] mux_r1_dlv_type[SLICES];
  wire mux_r1_dlv_beat[SLICES];
  wire [BL2_BEAT_W-1:0] mux_r1_dlv_data[SLICES];
  wire [2:0] mux_r2_dlv_type[SLICES];
  wire [R2_PAY_W-1:0] mux_r2_dlv_data[SLICES];

  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_slice
      bl2_fab_mux u_mux (
          .clk(clk),
          .rst_n(rst_n),
          .lnk_up(lnk_up),
          .fab_r1_valid(fab_r1_valid[gs]),
          .fab_r1_type(fab_r1_type[gs*3+:3]),
          .fab_r1_data(fab_r1_data[gs*BL2_BEAT_W+:BL2_BEAT_W]),
          .lnk_r1_ready(lnk_r1_ready[gs]),
          .fab_r2_valid(fab_r2_valid[gs]),
          .fab_r2_type(fab_r2_type[gs*3+:3]),
          .fab_r2_data(fab_r2_data[gs*R2_PAY_W+:R2_PAY_W]),
          .lnk_r2_ready(lnk_r2_ready[gs]),
          .lnk_r1_dlv_valid(lnk_r1_dlv_valid[gs]),
          .lnk_r1_dlv_type(lnk_r1_dlv_type),
          .lnk_r1_dlv_beat(lnk_r1_dlv_beat),
          .lnk_r1_dlv_data(lnk_r1_dlv_data),
          .fab_r1_dlv_ready(fab_r1_dlv_ready[gs]),
          .lnk_r2_dlv_valid(lnk_r2_dlv_valid[gs]),
          .lnk_r2_dlv_type(lnk_r2_dlv_type),
          .lnk_r2_dlv_data(lnk_r2_dlv_data),
          .fab_r2_dlv_ready(fab_r2_dlv_ready[gs]),
          .lnk_tag_drop(lnk_tag_drop[gs]),
          .frq_r1_valid(here_r1_valid[gs]),
          .frq_r1_type(R1_BCAST),
          .frq_r1_data(here_r1_data[gs]),
          .mux_frq_r1_ready(here_r1_ready[gs]),
          .frq_r2_valid(1'b0),
          .frq_r2_type(3'd0),
          .frq_r2_data('0),
          .mux_frq_r2_ready(),
          .snp_r1_valid(1'b0),
          .snp_r1_type(3'd0),
          .snp_r1_data('0),
          .mux_snp_r1_ready(),
          .snp_r2_valid(1'b0),
          .snp_r2_type(3'd0),
          .snp_r2_data('0),
          .mux_snp_r2_ready(),
          .mux_r1_dlv_type(mux_r1_dlv_type[gs]),
          .mux_r1_dlv_beat(mux_r1_dlv_beat[gs]),
          .mux_r1_dlv_data(mux_r1_dlv_data[gs]),
          .mux_frq_r1_dlv_valid(unit_r1_dlv_valid[gs][FRQ]),
          .frq_r1_dlv_ready(unit_r1_ready[gs][FRQ]),
          .mux_snp_r1_dlv_valid(unit_r1_dlv_valid[gs][SNP]),
          .snp_r1_dlv_ready(unit_r1_ready[gs][SNP]),
          .mux_r2_dlv_type(mux_r2_dlv_type[gs]),
          .mux_r2_dlv_data(mux_r2_dlv_data[gs]),
          .mux_frq_r2_dlv_valid(unit_r2_dlv_valid[gs][FRQ]),
          .frq_r2_dlv_ready(1'b1),
          .mux_snp_r2_dlv_valid(unit_r2_dlv_valid[gs][SNP]),
          .snp_r2_dlv_ready(1'b1),
          .mux_frq_tag_drop(unit_tag_drop[gs][FRQ]),
          .mux_snp_tag_drop(unit_tag_drop[gs][SNP])
      );
    end
  endgenerate

  // MESSAGE MARKS
  // Each data message carries the reference it names in beat 0 bits [18:0] and a number of its
  // own in bits [63:32], so a unit can check which tag it was paired with.
  function automatic logic [18:0] ref_of(int slice, int tracker, int seq, int code);
    return data_ref((slice << 6) | tracker, seq, code);
  endfunction

  int unsigned message_serial = 0;

  function automatic ldata_t data_value(logic [18:0] dref, int number);
    ldata_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    value[18:0] = dref;
    value[63:32] = 32'(number);
    value[256+:32] = ~32'(number);
    return value;
  endfunction

  // Tag with its reference and data message, sent by the remote die.
  function automatic void send_tag(logic [18:0] dref, int delay = 0);
    u_die.send_r2(u_die.reply(T2_DTAG, int'(dref[9:0]), int'(dref[17:10]), line_t'(dref[9:0]), int'(dref[18])), delay);
  endfunction

  function automatic int send_message(logic [18:0] dref, int delay = 0);
    msg_t msg = '{default: '0};
    ldata_t value;
    message_serial++;
    value = data_value(dref, message_serial);
    msg.kind = T1_DATA;
    msg.dref = dref;
    msg.beat0 = value[255:0];
    msg.beat1 = value[511:256];
    u_die.send(0, msg, delay);
    return message_serial;
  endfunction

  function automatic void send_broadcast(int slice, int tracker);
    msg_t msg = '{default: '0};
    bcast_t b = '{default: 0};
    b.rtag = (slice << 6) | tracker;
    b.seq = 1;
    b.cmd = FC_READ_RO;
    b.line = line_t'(tracker);
    msg.kind = T1_BCAST;
    msg.beat0 = pack_bcast(b);
    u_die.send(0, msg);
  endfunction

  // Broadcast of this die's requester tracker, sent by the slice through the link.
  function automatic void broadcast_here(int slice, int tracker, int seq);
    bcast_t b = '{default: 0};
    b.rtag = (slice << 6) | tracker;
    b.seq = seq;
    b.cmd = FC_READ_RO;
    b.line = line_t'(tracker);
    here_bcasts[slice].push_back(b);
  endfunction

  function automatic void send_castout_cmd(int slice, int tracker, int seq, int delay = 0);
    msg_t msg = '{default: '0};
    bcast_t b = '{default: 0};
    b.rtag = (slice << 6) | tracker;
    b.seq = seq;
    b.cmd = FC_CASTOUT;
    b.line = line_t'(tracker);
    msg.kind = T1_CO;
    msg.beat0 = pack_bcast(b);
    u_die.send(0, msg, delay);
  endfunction

  // Waits for a unit to take the data message numbered, and gives the cycle, or -1 past the limit.
  task automatic wait_taken(int s, int u, int number, int limit, output longint at);
    longint start = cycle;
    at = -1;
    while (cycle - start < limit) begin
      @(posedge clk);
      foreach (taken[s][u][k])
        if (taken[s][u][k] == number) begin
          at = cycle;
          return;
        end
    end
  endtask

  // UNIT SCOREBOARD
  // Per unit: the references of the tags it holds, and the data messages it took, by number.
  logic [18:0] held_tags[SLICES][2][$];
  int taken[SLICES][2][$];
  bit mid_data[SLICES][2];
  int mid_number[SLICES][2];
  int drops[SLICES][2];
  longint bcasts_taken[SLICES][$];  // cycles at which the snooper took a broadcast
  longint cmds_taken[SLICES][$];  // cycles at which the snooper took a cast-out command

  typedef struct {
    longint at;
    int code;
    logic [15:0] syndrome;
  } event_t;

  event_t stray_events[$];
  int down_events = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLICES; s++) unit_r1_ready[s] <= '0;
    end else begin
      for (int s = 0; s < SLICES; s++) begin
        for (int u = 0; u < 2; u++) begin
          unit_r1_ready[s][u] <= ($urandom % 100) < ready_pct;

          if (!lnk_up) begin
            held_tags[s][u].delete();
            mid_data[s][u] = 0;
          end

          // A drop notice in the cycle the link goes down is one of the pops that empty the queues.
          if (unit_tag_drop[s][u] && lnk_up) begin
            drops[s][u]++;
            if (held_tags[s][u].size() == 0) fail($sformatf("slice %0d unit %0d: tag drop with no tag held", s, u));
            else void'(held_tags[s][u].pop_front());
          end

          if (unit_r2_dlv_valid[s][u] && mux_r2_dlv_type[s] == R2_DTAG) begin
            held_tags[s][u].push_back({mux_r2_dlv_data[s][B2_CODE_LSB], mux_r2_dlv_data[s][B2_SEQ_LSB+:8],
                                       mux_r2_dlv_data[s][B2_RTAG_LSB+:10]});
            if ((mux_r2_dlv_data[s][B2_CODE_LSB+:4] == 4'd1) != (u == SNP))
              fail($sformatf("slice %0d: data tag with code %0d given to unit %0d", s,
                             mux_r2_dlv_data[s][B2_CODE_LSB+:4], u));
          end

          if (unit_r1_dlv_valid[s][u] && unit_r1_ready[s][u]) begin
            if (mux_r1_dlv_type[s] == R1_BCAST && u == SNP) begin
              bcasts_taken[s].push_back(cycle);
            end else if (mux_r1_dlv_type[s] == R1_CO && u == SNP) begin
              cmds_taken[s].push_back(cycle);
            end else if (mux_r1_dlv_type[s] != R1_DATA) begin
              fail($sformatf("slice %0d unit %0d: region 1 type %0d delivered", s, u, mux_r1_dlv_type[s]));
            end else if (!mux_r1_dlv_beat[s]) begin
              if (mid_data[s][u]) fail($sformatf("slice %0d unit %0d: beat 0 before the last beat 1", s, u));
              mid_data[s][u] = 1;
              mid_number[s][u] = int'(mux_r1_dlv_data[s][63:32]);
              if (held_tags[s][u].size() == 0) begin
                fail($sformatf("slice %0d unit %0d: data message %0d with no tag held", s, u, mid_number[s][u]));
              end else if (held_tags[s][u][0] !== mux_r1_dlv_data[s][18:0]) begin
                fail($sformatf("slice %0d unit %0d: data message %0d names %05h, paired with tag %05h", s, u,
                               mid_number[s][u], mux_r1_dlv_data[s][18:0], held_tags[s][u][0]));
              end
            end else begin
              if (!mid_data[s][u]) fail($sformatf("slice %0d unit %0d: beat 1 without beat 0", s, u));
              else if (mux_r1_dlv_data[s][31:0] !== ~32'(mid_number[s][u]))
                fail($sformatf("slice %0d unit %0d: beat 1 of another message", s, u));
              mid_data[s][u] = 0;
              taken[s][u].push_back(mid_number[s][u]);
              if (held_tags[s][u].size() != 0) void'(held_tags[s][u].pop_front());
            end
          end
        end
      end

      if (evt_valid[STRAY_PORT]) begin
        event_t e;
        e.at = cycle;
        e.code = int'(evt_code[STRAY_PORT*8+:8]);
        e.syndrome = evt_syndrome[STRAY_PORT*16+:16];
        stray_events.push_back(e);
        if (evt_unit[STRAY_PORT*4+:4] != BL2_UNIT_FREQ) fail("pairing event not logged for the requester");
      end
      if (evt_valid[DOWN_PORT] && evt_code[DOWN_PORT*8+:8] == LK_EVT_DOWN) down_events++;
    end
  end

  // CASE HELPERS
  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Waits until no message is on its way, then gives the slices time to take what was offered.
  task automatic quiet(int limit = 4000);
    longint start = cycle;
    while ((u_die.txq[0].size() != 0 || u_die.txq[1].size() != 0 || u_die.later.size() != 0 ||
            u_die.unacked[0].size() != 0 || u_die.unacked[1].size() != 0) && cycle - start < limit)
      @(posedge clk);
    settle(200);
  endtask

  function automatic void clear_marks();
    for (int s = 0; s < SLICES; s++)
      for (int u = 0; u < 2; u++) begin
        taken[s][u].delete();
        drops[s][u] = 0;
        bcasts_taken[s].delete();
        cmds_taken[s].delete();
        here_sent[s].delete();
      end
    stray_events.delete();
  endfunction

  function automatic void expect_taken(string what, int s, int u, int numbers[$]);
    string got = "";
    string want = "";
    foreach (taken[s][u][k]) got = {got, $sformatf(" %0d", taken[s][u][k])};
    foreach (numbers[k]) want = {want, $sformatf(" %0d", numbers[k])};
    if (got != want) fail($sformatf("%s: slice %0d unit %0d took data messages [%s ], expected [%s ]", what, s, u, got, want));
  endfunction

  function automatic void expect_drops(string what, int s, int u, int count);
    if (drops[s][u] != count) fail($sformatf("%s: slice %0d unit %0d dropped %0d tags, expected %0d", what, s, u, drops[s][u], count));
  endfunction

  function automatic void expect_held(string what, int s, int u, int count);
    if (held_tags[s][u].size() != count)
      fail($sformatf("%s: slice %0d unit %0d holds %0d tags, expected %0d", what, s, u, held_tags[s][u].size(), count));
  endfunction

  // Requester code 5 with the sequence number given, or 0 for a stray data message, and link,
  // remote die 1 in the syndrome.
  function automatic void expect_events(string what, int seqs[$]);
    string got = "";
    string want = "";
    foreach (stray_events[k]) begin
      got = {got, $sformatf(" %0d/%04h", stray_events[k].code, stray_events[k].syndrome)};
    end
    foreach (seqs[k]) want = {want, $sformatf(" %0d/%04h", FQ_EVT_STRAY, {8'(seqs[k]), 8'h04})};
    if (got != want) fail($sformatf("%s: pairing events [%s ], expected [%s ]", what, got, want));
  endfunction

  function automatic void expect_up(string what);
    if (!lnk_up || down_events != 0) fail($sformatf("%s: the link went down", what));
  endfunction

  // CASES
  // A second copy of a tag whose data was taken, then a tag and data message for slice 1: the
  // copy is dropped with one event naming its sequence number, and the data pairs with its tag.
  task automatic case_duplicate_tag();
    logic [18:0] first = ref_of(0, 5, 17, 0);
    logic [18:0] second = ref_of(1, 9, 3, 0);
    int number[2];
    clear_marks();
    send_tag(first);
    number[0] = send_message(first);
    quiet();
    send_tag(first);
    quiet();
    send_tag(second);
    number[1] = send_message(second);
    quiet();
    expect_taken("duplicate tag", 0, FRQ, '{number[0]});
    expect_taken("duplicate tag", 1, FRQ, '{number[1]});
    expect_drops("duplicate tag", 0, FRQ, 1);
    expect_held("duplicate tag", 0, FRQ, 0);
    expect_events("duplicate tag", '{17});
    expect_up("duplicate tag");
  endtask

  // Tags whose data never comes, on both units of both slices, then a cast-out tag and its data
  // message: all four are dropped, in order, with one event, and the cast-out data pairs.
  task automatic case_missing_data();
    logic [18:0] lost[4];
    logic [18:0] castout = ref_of(1, 2, 44, 1);
    int number;
    lost[0] = ref_of(1, 20, 7, 0);
    lost[1] = ref_of(0, 3, 8, 1);
    lost[2] = ref_of(0, 21, 9, 0);
    lost[3] = ref_of(1, 4, 10, 1);
    clear_marks();
    foreach (lost[k]) send_tag(lost[k]);
    send_tag(castout);
    number = send_message(castout);
    quiet();
    expect_taken("missing data", 1, SNP, '{number});
    expect_drops("missing data", 1, FRQ, 1);
    expect_drops("missing data", 0, SNP, 1);
    expect_drops("missing data", 0, FRQ, 1);
    expect_drops("missing data", 1, SNP, 1);
    for (int s = 0; s < SLICES; s++)
      for (int u = 0; u < 2; u++) expect_held("missing data", s, u, 0);
    expect_events("missing data", '{7});
    expect_up("missing data");
  endtask

  // A stale tag waits while the next data message comes 150 cycles ahead of its own tag: the data
  // waits, then drops the stale tag and pairs. Nothing is dropped as a stray.
  task automatic case_early_data();
    logic [18:0] stale = ref_of(0, 30, 1, 0);
    logic [18:0] late = ref_of(0, 31, 2, 0);
    int number;
    clear_marks();
    send_tag(stale);
    quiet();
    number = send_message(late);
    send_tag(late, 150);
    quiet();
    expect_taken("early data behind a stale tag", 0, FRQ, '{number});
    expect_drops("early data behind a stale tag", 0, FRQ, 1);
    expect_events("early data behind a stale tag", '{1});
    expect_up("early data behind a stale tag");
  endtask

  // A data message that names no tag, on a link with no tag waiting and nothing after it, is
  // dropped as a stray at the pairing bound, well ahead of the stall limit, and the data message
  // behind it is then paired with its own tag.
  task automatic case_lone_stray(int bound);
    logic [18:0] stray = ref_of(1, 63, 200, 0);
    logic [18:0] good = ref_of(1, 12, 5, 0);
    longint start;
    int number;
    clear_marks();
    start = cycle;
    void'(send_message(stray));
    while (stray_events.size() == 0 && lnk_up && cycle - start < 3 * bound + 2000) @(posedge clk);
    if (stray_events.size() == 0) begin
      fail($sformatf("lone stray: not dropped %0d cycles after it was sent", cycle - start));
    end else if (cycle - start < bound || cycle - start > bound + 4 * WIRE_DELAY + 40) begin
      fail($sformatf("lone stray: dropped %0d cycles after it was sent, the pairing bound is %0d", cycle - start, bound));
    end
    send_tag(good);
    number = send_message(good);
    quiet();
    expect_taken("lone stray", 1, FRQ, '{number});
    expect_events("lone stray", '{0});
    expect_up("lone stray");
  endtask

  // A stray data message while a tag waits: it is parked, the data message behind it pairs with
  // the waiting tag, and that drops the parked one at once, well inside the pairing bound.
  task automatic case_stray_behind_tag(int bound);
    logic [18:0] tag = ref_of(0, 14, 77, 1);
    logic [18:0] stray = ref_of(0, 15, 78, 1);
    longint start;
    int number;
    clear_marks();
    send_tag(tag);
    quiet();
    start = cycle;
    void'(send_message(stray));
    number = send_message(tag);
    while (stray_events.size() == 0 && cycle - start < 3 * bound + 2000) @(posedge clk);
    if (cycle - start > 4 * WIRE_DELAY + 40)
      fail($sformatf("stray while a tag waits: dropped %0d cycles after it was sent", cycle - start));
    quiet();
    expect_taken("stray while a tag waits", 0, SNP, '{number});
    expect_drops("stray while a tag waits", 0, SNP, 0);
    expect_events("stray while a tag waits", '{0});
    expect_up("stray while a tag waits");
  endtask

  // Sixteen tags whose data never comes fill the queue and hold the next tag on region 2. The
  // data message of that tag drops all of them and pairs.
  task automatic case_full_queue();
    logic [18:0] stale;
    logic [18:0] good = ref_of(1, 40, 99, 0);
    int number;
    clear_marks();
    for (int k = 0; k < DEPTH; k++) begin
      stale = ref_of(k % 2, 32 + k, 100 + k, k % 2);
      send_tag(stale);
    end
    send_tag(good);
    quiet();
    number = send_message(good);
    quiet();
    expect_taken("full tag queue", 1, FRQ, '{number});
    expect_drops("full tag queue", 0, FRQ, DEPTH / 2);
    expect_drops("full tag queue", 1, SNP, DEPTH / 2);
    for (int s = 0; s < SLICES; s++)
      for (int u = 0; u < 2; u++) expect_held("full tag queue", s, u, 0);
    expect_events("full tag queue", '{100});
    expect_up("full tag queue");
  endtask

  // Ordinary traffic after the cases: every data message pairs with its own tag.
  task automatic case_plain_run();
    int numbers[SLICES][2][$];
    int none[$];
    logic [18:0] dref;
    clear_marks();
    for (int k = 0; k < 40; k++) begin
      int s = $urandom % SLICES;
      int u = $urandom % 2;
      dref = ref_of(s, k, k + 1, u);
      send_tag(dref, k * 6);
      numbers[s][u].push_back(send_message(dref, k * 6 + ($urandom % 5)));
    end
    quiet();
    for (int s = 0; s < SLICES; s++)
      for (int u = 0; u < 2; u++) begin
        expect_taken("plain run", s, u, numbers[s][u]);
        expect_drops("plain run", s, u, 0);
      end
    expect_events("plain run", none);
    expect_up("plain run");
  endtask

  // Sixteen tags whose data never came fill the queue, a stray data message is parked, and the
  // next data message waits behind it for its own tag, which comes inside the pairing bound. The
  // data message drops the parked one and the sixteen tags and pairs, and the link stays up,
  // because each dropped tag restarts the stall count.
  task automatic case_drops_at_bound(int bound);
    logic [18:0] stale;
    logic [18:0] stray = ref_of(1, 60, 210, 0);
    logic [18:0] good = ref_of(0, 50, 150, 0);
    int number;
    int lead = (bound > 24) ? bound - 22 : 2;
    longint pushed = -1;
    int waited = -1;
    clear_marks();
    for (int k = 0; k < DEPTH; k++) begin
      stale = ref_of(k % 2, 34 + k, 120 + k, k % 2);
      send_tag(stale);
    end
    quiet();
    void'(send_message(stray));
    number = send_message(good);
    while (!(u_link.r1_dlv_valid && u_link.r1_dlv_type == R1_DATA && !u_link.r1_dlv_beat && u_link.r1_dlv_ref == good) &&
           lnk_up)
      @(posedge clk);
    settle(lead);
    send_tag(good);
    while (pushed < 0 && lnk_up && stray_events.size() < 2) begin
      @(posedge clk);
      if (u_link.r2_tag_named) begin
        pushed = cycle;
        waited = int'(u_link.r1_stall_q);
      end
    end
    $display("tb_link_tags: drops at the bound: tag seen on region 2 after the data message waited %0d cycles, bound %0d",
             waited, bound);
    if (waited < 0 || waited >= bound) fail("drops at the bound: the tag did not come inside the pairing bound");
    quiet();
    expect_taken("drops at the bound", 0, FRQ, '{number});
    expect_drops("drops at the bound", 0, FRQ, DEPTH / 2);
    expect_drops("drops at the bound", 1, SNP, DEPTH / 2);
    expect_events("drops at the bound", '{0, 120});
    expect_up("drops at the bound");
  endtask

  // A data message comes well ahead of its tag, with a broadcast behind it: the broadcast is
  // delivered at once, and the data message pairs when its tag comes, with nothing dropped.
  task automatic case_early_data_passed(int bound);
    logic [18:0] early = ref_of(0, 33, 9, 0);
    longint start;
    longint at;
    int number;
    int none[$];
    clear_marks();
    start = cycle;
    number = send_message(early);
    send_broadcast(1, 7);
    send_tag(early, bound / 2);
    while (bcasts_taken[1].size() == 0 && cycle - start < bound + 2000) @(posedge clk);
    if (bcasts_taken[1].size() == 0 || bcasts_taken[1][0] - start > 4 * WIRE_DELAY + 30)
      fail($sformatf("early data: the broadcast behind it waited until cycle %0d, sent at %0d",
                     (bcasts_taken[1].size() != 0) ? bcasts_taken[1][0] : cycle, start));
    wait_taken(0, FRQ, number, bound + 2000, at);
    if (at < 0) fail("early data: never delivered");
    else if (at - start < bound / 2) fail($sformatf("early data: delivered %0d cycles after it was sent, before its tag", at - start));
    quiet();
    expect_taken("early data", 0, FRQ, '{number});
    expect_drops("early data", 0, FRQ, 0);
    expect_events("early data", none);
    expect_up("early data");
  endtask

  // Two copies in a row of a data message already taken, then a tag and its data message: the
  // second copy is dropped at once as a copy of the parked one, the parked one when the data
  // message behind pairs, and that data message is delivered without waiting for the bound.
  task automatic case_two_copies();
    logic [18:0] first = ref_of(1, 22, 40, 0);
    logic [18:0] next = ref_of(0, 23, 41, 1);
    longint start;
    longint at;
    int number[2];
    clear_marks();
    send_tag(first);
    number[0] = send_message(first);
    quiet();
    start = cycle;
    void'(send_message(first));
    void'(send_message(first));
    send_tag(next);
    number[1] = send_message(next);
    wait_taken(0, SNP, number[1], 4000, at);
    if (at < 0 || at - start > 4 * WIRE_DELAY + 40)
      fail($sformatf("two copies: the data message behind them was delivered at cycle %0d, sent at %0d", at, start));
    quiet();
    expect_taken("two copies", 1, FRQ, '{number[0]});
    expect_taken("two copies", 0, SNP, '{number[1]});
    expect_drops("two copies", 0, SNP, 0);
    expect_events("two copies", '{0, 0});
    expect_up("two copies");
  endtask

  // A stale tag waits, and two data messages come ahead of their tags. The first is parked and
  // the second waits at the head. When the tags come, the parked one drops the stale tag and is
  // delivered first, and the second pairs behind it. One event names the stale tag.
  task automatic case_two_early();
    logic [18:0] stale = ref_of(1, 44, 61, 0);
    logic [18:0] first = ref_of(0, 45, 62, 0);
    logic [18:0] second = ref_of(1, 46, 63, 1);
    longint start;
    int number[2];
    clear_marks();
    send_tag(stale);
    quiet();
    number[0] = send_message(first);
    number[1] = send_message(second);
    send_tag(first, 100);
    send_tag(second, 100);
    start = cycle;
    while (!(u_link.park_valid_q && u_link.r1_data_first) && cycle - start < 400) @(posedge clk);
    if (cycle - start >= 400) fail("two early: no data message waited behind a parked one");
    quiet();
    expect_taken("two early", 0, FRQ, '{number[0]});
    expect_taken("two early", 1, SNP, '{number[1]});
    expect_drops("two early", 1, FRQ, 1);
    for (int s = 0; s < SLICES; s++)
      for (int u = 0; u < 2; u++) expect_held("two early", s, u, 0);
    expect_events("two early", '{61});
    expect_up("two early");
  endtask

  // A data message is parked when the link goes down. It is discarded, and after link init a tag
  // with the same reference pairs with the data message sent after it, not with the parked one.
  task automatic case_parked_at_down();
    logic [18:0] early = ref_of(0, 47, 64, 0);
    longint start;
    int number;
    int none[$];
    clear_marks();
    void'(send_message(early));
    start = cycle;
    while (!u_link.park_valid_q && cycle - start < 400) @(posedge clk);
    if (!u_link.park_valid_q) fail("parked at down: the data message was not parked");
    link_en <= 1'b0;
    settle(40);
    link_en <= 1'b1;
    start = cycle;
    while (!(lnk_up && u_die.link_up()) && cycle - start < 3000) @(posedge clk);
    if (!lnk_up) fail("parked at down: link not up 3000 cycles after the restart");
    settle(50);
    down_events = 0;
    send_tag(early);
    number = send_message(early);
    quiet();
    expect_taken("parked at down", 0, FRQ, '{number});
    for (int s = 0; s < SLICES; s++)
      for (int u = 0; u < 2; u++) begin
        expect_drops("parked at down", s, u, 0);
        expect_held("parked at down", s, u, 0);
      end
    expect_events("parked at down", none);
    expect_up("parked at down");
  endtask

  // A copy of a data message already taken is parked while this die's requester broadcasts with
  // the same tracker 256 times, the sequence numbers coming round to the copy's. The copy is a
  // stray at the first of those broadcasts, and the data message of the last one pairs with its
  // own tag. The pairing bound is set far past the case, so only the broadcast ends the park.
  task automatic case_copy_past_wrap();
    logic [18:0] dref = ref_of(0, 40, 1, 0);
    longint start;
    int number[2];
    clear_marks();
    send_tag(dref);
    number[0] = send_message(dref);
    quiet();
    void'(send_message(dref));
    start = cycle;
    while (!u_link.park_valid_q && cycle - start < 400) @(posedge clk);
    if (!u_link.park_valid_q) fail("copy past the wrap: the copy was not parked");
    for (int k = 2; k <= 257; k++) broadcast_here(0, 40, k % 256);
    start = cycle;
    while (here_bcasts[0].size() != 0 && cycle - start < 4000) @(posedge clk);
    if (here_bcasts[0].size() != 0) fail($sformatf("copy past the wrap: %0d broadcasts not sent", here_bcasts[0].size()));
    if (stray_events.size() == 0) fail("copy past the wrap: the copy was not dropped at the broadcasts");
    else if (here_sent[0].size() == 0 || stray_events[0].at - here_sent[0][0] > 8)
      fail($sformatf("copy past the wrap: the copy was dropped at cycle %0d, the first broadcast left at %0d",
                     stray_events[0].at, (here_sent[0].size() != 0) ? here_sent[0][0] : -1));
    quiet();
    send_tag(dref);
    number[1] = send_message(dref);
    quiet();
    expect_taken("copy past the wrap", 0, FRQ, '{number[0], number[1]});
    expect_drops("copy past the wrap", 0, FRQ, 0);
    expect_held("copy past the wrap", 0, FRQ, 0);
    expect_events("copy past the wrap", '{0});
    expect_up("copy past the wrap");
  endtask

  // The same for a cast-out: a copy of cast-out data already taken is parked, and its tracker's
  // sequence number comes round on sends to other homes, which this link does not see. The
  // command of the send that comes round arrives ahead of its tag and drops the copy as a stray,
  // and the data message of that send pairs with its own tag.
  task automatic case_castout_copy_past_wrap();
    logic [18:0] dref = ref_of(1, 7, 1, 1);
    longint start;
    int number[2];
    clear_marks();
    send_tag(dref);
    number[0] = send_message(dref);
    quiet();
    void'(send_message(dref));
    start = cycle;
    while (!u_link.park_valid_q && cycle - start < 400) @(posedge clk);
    if (!u_link.park_valid_q) fail("cast-out copy past the wrap: the copy was not parked");
    send_castout_cmd(1, 7, 1);
    send_tag(dref, 40);
    number[1] = send_message(dref, 40);
    quiet();
    if (cmds_taken[1].size() != 1) fail("cast-out copy past the wrap: the command was not delivered");
    expect_taken("cast-out copy past the wrap", 1, SNP, '{number[0], number[1]});
    expect_drops("cast-out copy past the wrap", 1, SNP, 0);
    expect_held("cast-out copy past the wrap", 1, SNP, 0);
    expect_events("cast-out copy past the wrap", '{0});
    expect_up("cast-out copy past the wrap");
  endtask

  // SEQUENCE
  initial begin
    longint start;
    int bound;

    void'($value$plusargs("to_link=%d", to_link));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    u_die.to_link = to_link;
    bound = 4 * to_link;
    if (bound > 65535) bound = 65535;
    if (stall_limit != 0 && (stall_limit + 1) / 2 < bound) bound = (stall_limit + 1) / 2;
    $display("tb_link_tags: seed %0d, TO_LINK %0d, TO_LINK.STALL %0d, pairing bound %0d", seed, to_link, stall_limit, bound);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    link_en <= 1'b1;
    @(posedge clk);
    init_done = 1'b1;
    u_die.set_enable(1);
    start = cycle;
    while (!(lnk_up && u_die.link_up()) && cycle - start < 3000) @(posedge clk);
    if (!lnk_up) fail("link not up 3000 cycles after reset");
    settle(100);

    if ($test$plusargs("drops_only")) begin
      case_drops_at_bound(bound);
    end else if ($test$plusargs("early_only")) begin
      case_early_data_passed(bound);
    end else if ($test$plusargs("copies_only")) begin
      case_two_copies();
    end else if ($test$plusargs("two_early_only")) begin
      case_two_early();
    end else if ($test$plusargs("park_down_only")) begin
      case_parked_at_down();
    end else if ($test$plusargs("wrap_only")) begin
      case_copy_past_wrap();
      case_castout_copy_past_wrap();
      case_plain_run();
    end else begin
      case_plain_run();
      case_duplicate_tag();
      case_missing_data();
      case_early_data();
      case_lone_stray(bound);
      case_stray_behind_tag(bound);
      case_full_queue();
      case_early_data_passed(bound);
      case_two_copies();
      case_plain_run();
      case_drops_at_bound(bound);
    end

    if (tb_errors != 0) fail($sformatf("%0d remote-die model errors", tb_errors));
    if (errors == 0) $display("tb_link_tags: PASS, %0d cycles", cycle);
    else $fatal(1, "tb_link_tags failed with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "tb_link_tags: watchdog expired at cycle %0d", cycle);
  end

endmodule
