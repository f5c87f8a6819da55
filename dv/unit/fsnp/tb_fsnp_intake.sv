// Unit test of the snoop-queue intake behind three link multiplexers, with the snoop passes held

module tb_fsnp_intake;

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  localparam int LINKS = 3;
  localparam int CREDITS = 24;  // SNP_CRD at its maximum
  localparam int WAIT_MAX = LINKS - 1;  // round robin over the links that deliver together
  localparam int OUT_W = 3 + R2_PAY_W;
  localparam int FL_W = 3;
  localparam int SQ_W = 2 + FB_RTAG_W + FB_SEQ_W + 3 + 4 + BL2_LINE_W;
  localparam int ENTRY_W = SQ_W - 2;
  localparam int BATCH_LIMIT = 2000;  // cycles a batch may take to be delivered

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // LINK DELIVERY SIDE
  logic [LINKS-1:0] lnk_r1_dlv_valid = '0;
  logic [2:0] lnk_r1_dlv_type[LINKS];
  logic lnk_r1_dlv_beat[LINKS];
  logic [BL2_BEAT_W-1:0] lnk_r1_dlv_data[LINKS];
  wire [LINKS-1:0] fab_r1_dlv_ready;
  logic [LINKS-1:0] lnk_r2_dlv_valid = '0;
  logic [2:0] lnk_r2_dlv_type[LINKS];
  logic [R2_PAY_W-1:0] lnk_r2_dlv_data[LINKS];
  wire [LINKS-1:0] fab_r2_dlv_ready;

  // MULTIPLEXER TO UNITS
  wire [LINKS*3-1:0] mux_r1_dlv_type;
  wire [LINKS-1:0] mux_r1_dlv_beat;
  wire [LINKS*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  wire [LINKS-1:0] mux_frq_r1_dlv_valid;
  wire [LINKS-1:0] mux_snp_r1_dlv_valid;
  wire [LINKS-1:0] mux_frq_r2_dlv_valid;
  wire [LINKS-1:0] mux_snp_r2_dlv_valid;
  wire [LINKS-1:0] mux_snp_r2_ready;
  wire [LINKS-1:0] snp_r1_dlv_ready;
  wire [LINKS-1:0] fab_r1_valid;
  wire [LINKS-1:0] fab_r2_valid;

  // SNOOPER SIDE
  logic sq_pop = 1'b0;
  wire [LINKS-1:0] co_r1_ready;
  wire [LINKS-1:0] snp_r2_valid;
  wire sq_empty;
  wire [SQ_W-1:0] sq_head;
  wire [LINKS-1:0] r1_bcast;
  wire fsnp_fv_valid;

  // The requester takes every delivery at once, and the cast-out intake has room for every
  // cast-out command.
  for (genvar l = 0; l < LINKS; l++) begin : g_link
    wire [2:0] mux_type = mux_r1_dlv_type[l*3+:3];
    assign co_r1_ready[l] = mux_snp_r1_dlv_valid[l] && (mux_type == R1_CO);

    bl2_fab_mux u_mux (
        .clk(clk),
        .rst_n(rst_n),
        .lnk_up(1'b1),
        .fab_r1_valid(fab_r1_valid[l]),
        .fab_r1_type(),
        .fab_r1_data(),
        .lnk_r1_ready(fab_r1_valid[l]),
        .fab_r2_valid(fab_r2_valid[l]),
        .fab_r2_type(),
        .fab_r2_data(),
        .lnk_r2_ready(fab_r2_valid[l]),
        .lnk_r1_dlv_valid(lnk_r1_dlv_valid[l]),
        .lnk_r1_dlv_type(lnk_r1_dlv_type[l]),
        .lnk_r1_dlv_beat(lnk_r1_dlv_beat[l]),
        .lnk_r1_dlv_data(lnk_r1_dlv_data[l]),
        .fab_r1_dlv_ready(fab_r1_dlv_ready[l]),
        .lnk_r2_dlv_valid(lnk_r2_dlv_valid[l]),
        .lnk_r2_dlv_type(lnk_r2_dlv_type[l]),
        .lnk_r2_dlv_data(lnk_r2_dlv_data[l]),
        .fab_r2_dlv_ready(fab_r2_dlv_ready[l]),
        .lnk_tag_drop(1'b0),
        .frq_r1_valid(1'b0),
        .frq_r1_type(3'd0),
        .frq_r1_data({BL2_BEAT_W{1'b0}}),
        .mux_frq_r1_ready(),
        .frq_r2_valid(1'b0),
        .frq_r2_type(3'd0),
        .frq_r2_data({R2_PAY_W{1'b0}}),
        .mux_frq_r2_ready(),
        .snp_r1_valid(1'b0),
        .snp_r1_type(3'd0),
        .snp_r1_data({BL2_BEAT_W{1'b0}}),
        .mux_snp_r1_ready(),
        .snp_r2_valid(snp_r2_valid[l]),
        .snp_r2_type(3'd0),
        .snp_r2_data({R2_PAY_W{1'b0}}),
        .mux_snp_r2_ready(mux_snp_r2_ready[l]),
        .mux_r1_dlv_type(mux_r1_dlv_type[l*3+:3]),
        .mux_r1_dlv_beat(mux_r1_dlv_beat[l]),
        .mux_r1_dlv_data(mux_r1_dlv_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
        .mux_frq_r1_dlv_valid(mux_frq_r1_dlv_valid[l]),
        .frq_r1_dlv_ready(1'b1),
        .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid[l]),
        .snp_r1_dlv_ready(snp_r1_dlv_ready[l]),
        .mux_r2_dlv_type(),
        .mux_r2_dlv_data(),
        .mux_frq_r2_dlv_valid(mux_frq_r2_dlv_valid[l]),
        .frq_r2_dlv_ready(1'b1),
        .mux_snp_r2_dlv_valid(mux_snp_r2_dlv_valid[l]),
        .snp_r2_dlv_ready(1'b0),
        .mux_frq_tag_drop(),
        .mux_snp_tag_drop()
    );
  end

  bl2_fsnp_intake #(
      .CORES(16),
      .LINKS(LINKS),
      .LFC_TRK(48),
      .IO_TRK(8),
      .SNP_TRK(16)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .mux_snp_r2_ready(mux_snp_r2_ready),
      .mux_r1_dlv_type(mux_r1_dlv_type),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .mux_snp_r1_dlv_valid(mux_snp_r1_dlv_valid),
      .lnk_up({LINKS{1'b1}}),
      .sq_pop(sq_pop),
      .co_r1_ready(co_r1_ready),
      .out_push({LINKS{1'b0}}),
      .out_wdata_all({(LINKS * OUT_W) {1'b0}}),
      .inflight_q({(FL_W + 1) {1'b0}}),
      .abort_valid(1'b0),
      .abort_link(2'd0),
      .abort_rtag({FB_RTAG_W{1'b0}}),
      .abort_seq({FB_SEQ_W{1'b0}}),
      .fsnp_fv_valid(fsnp_fv_valid),
      .fsnp_fv_link(),
      .fsnp_fv_rtag(),
      .fsnp_fv_line(),
      .snp_r2_valid(snp_r2_valid),
      .snp_r2_type(),
      .snp_r2_data(),
      .snp_r1_dlv_ready(snp_r1_dlv_ready),
      .sq_empty(sq_empty),
      .sq_head(sq_head),
      .sq_head_aborted(),
      .r1_bcast(r1_bcast),
      .out_full(),
      .out_room()
  );

  // RANDOM NUMBERS
  function automatic int unsigned next_random();
    return $urandom();
  endfunction

  function automatic bit chance_pct(int pct);
    return (next_random() % 100) < pct;
  endfunction

  int errors = 0;
  int checks = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("tb_fsnp_intake: ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // MESSAGES
  // A broadcast carries its link and a serial number in the requester tag and sequence bits, so
  // that each queue entry names the broadcast it came from.
  typedef struct {
    logic [2:0] kind;
    logic beat;
    logic [BL2_BEAT_W-1:0] data;
  } r1_msg_t;

  r1_msg_t r1_pending[LINKS][$];
  logic [R2_PAY_W-1:0] tag_pending[LINKS][$];
  logic [ENTRY_W-1:0] expected[LINKS][$];
  int serial[LINKS];

  function automatic logic [BL2_BEAT_W-1:0] random_beat();
    logic [BL2_BEAT_W-1:0] value;
    for (int part = 0; part < BL2_BEAT_W / 32; part++) value[part*32+:32] = next_random();
    return value;
  endfunction

  function automatic void add_broadcast(int l);
    r1_msg_t m;
    logic [FB_RTAG_W-1:0] rtag = FB_RTAG_W'({l[1:0], serial[l][7:0]});
    logic [FB_SEQ_W-1:0] seq = FB_SEQ_W'(serial[l] >> 8);
    logic [2:0] cmd = 3'(next_random() % 6);
    logic [3:0] flags = 4'(next_random());
    logic [BL2_LINE_W-1:0] line = {next_random(), next_random()};
    m.kind = R1_BCAST;
    m.beat = 1'b0;
    m.data = random_beat();
    m.data[B1_RTAG_LSB+:FB_RTAG_W] = rtag;
    m.data[B1_SEQ_LSB+:FB_SEQ_W] = seq;
    m.data[B1_CMD_LSB+:3] = cmd;
    m.data[B1_FLAG_LSB+:4] = flags;
    m.data[B1_LINE_LSB+:BL2_LINE_W] = line;
    r1_pending[l].push_back(m);
    expected[l].push_back({rtag, seq, cmd, flags, line});
    serial[l]++;
  endfunction

  function automatic void add_castout(int l);
    r1_msg_t m;
    m.kind = R1_CO;
    m.beat = 1'b0;
    m.data = random_beat();
    r1_pending[l].push_back(m);
  endfunction

  // A data message for the requester follows its data tag (code 0), which goes on region 2 now.
  function automatic void add_data(int l);
    r1_msg_t m;
    logic [R2_PAY_W-1:0] tag = {next_random(), next_random()};
    tag[B2_CODE_LSB+:4] = 4'd0;
    tag_pending[l].push_back(tag);
    for (int b = 0; b < 2; b++) begin
      m.kind = R1_DATA;
      m.beat = 1'(b);
      m.data = random_beat();
      r1_pending[l].push_back(m);
    end
  endfunction

  // LINK MODEL
  // Each link offers the head of its region-1 messages in every cycle and counts how long the
  // head waits. Data tags go to the requester ahead of their data messages.
  int head_wait[LINKS];
  int worst_wait[3];  // broadcast, cast-out command, data beat
  int taken_bcast[LINKS];
  int taken_castout[LINKS];
  int taken_data[LINKS];
  int outstanding[LINKS];  // broadcasts whose credit has not come back
  int tags_taken[LINKS];
  int data_started[LINKS];

  // The link pairs a data message with its tag before either reaches the slice, so beat 0 is
  // offered only once its tag has been taken.
  function automatic bit head_ready(int l);
    if (r1_pending[l].size() == 0) return 1'b0;
    if (r1_pending[l][0].kind == R1_DATA && !r1_pending[l][0].beat) return tags_taken[l] > data_started[l];
    return 1'b1;
  endfunction

  function automatic int kind_index(logic [2:0] kind);
    return (kind == R1_BCAST) ? 0 : (kind == R1_CO) ? 1 : 2;
  endfunction

  function automatic string kind_name(int index);
    return (index == 0) ? "broadcast" : (index == 1) ? "cast-out command" : "data beat";
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        if (lnk_r2_dlv_valid[l] && fab_r2_dlv_ready[l]) begin
          void'(tag_pending[l].pop_front());
          tags_taken[l]++;
        end
        if (lnk_r1_dlv_valid[l]) begin
          automatic int k = kind_index(lnk_r1_dlv_type[l]);
          if (fab_r1_dlv_ready[l]) begin
            if (head_wait[l] > worst_wait[k]) worst_wait[k] = head_wait[l];
            checks++;
            if (head_wait[l] > WAIT_MAX)
              fail($sformatf("%s on link %0d taken after %0d cycles, at most %0d allowed", kind_name(k), l,
                             head_wait[l], WAIT_MAX));
            case (k)
              0: taken_bcast[l]++;
              1: taken_castout[l]++;
              default: taken_data[l]++;
            endcase
            if (k == 2 && !lnk_r1_dlv_beat[l]) data_started[l]++;
            void'(r1_pending[l].pop_front());
            head_wait[l] = 0;
          end else begin
            head_wait[l]++;
            if (head_wait[l] == WAIT_MAX + 1)
              fail($sformatf("%s on link %0d waits more than %0d cycles, %0d broadcasts of it taken so far",
                             kind_name(k), l, WAIT_MAX, taken_bcast[l]));
          end
        end
      end
    end
    for (int l = 0; l < LINKS; l++) begin
      lnk_r1_dlv_valid[l] <= rst_n && head_ready(l);
      if (r1_pending[l].size() > 0) begin
        lnk_r1_dlv_type[l] <= r1_pending[l][0].kind;
        lnk_r1_dlv_beat[l] <= r1_pending[l][0].beat;
        lnk_r1_dlv_data[l] <= r1_pending[l][0].data;
      end
      lnk_r2_dlv_valid[l] <= rst_n && (tag_pending[l].size() > 0);
      if (tag_pending[l].size() > 0) begin
        lnk_r2_dlv_type[l] <= R2_DTAG;
        lnk_r2_dlv_data[l] <= tag_pending[l][0];
      end
    end
  end

  // ROUTING CHECKS
  // Broadcasts and cast-out commands go to the snooper, and data beats with a code-0 tag to the
  // requester.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        if (lnk_r1_dlv_valid[l] && fab_r1_dlv_ready[l]) begin
          if ((lnk_r1_dlv_type[l] == R1_DATA) != mux_frq_r1_dlv_valid[l])
            fail($sformatf("region-1 message of type %0d on link %0d delivered to the wrong unit",
                           lnk_r1_dlv_type[l], l));
        end
      end
    end
  end

  // SNOOP PASSES
  // The passes take queue entries only while pop_pct is above 0. Each entry must be the oldest
  // broadcast of its link not yet seen, and its credit comes back some cycles after the pop, as
  // the final response would bring it.
  int pop_pct = 0;
  int popped = 0;
  int credit_delay[LINKS][$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (sq_pop) begin
        automatic logic [1:0] link = sq_head[SQ_W-1-:2];
        checks++;
        if (link >= LINKS) begin
          fail($sformatf("queue head names link %0d", link));
        end else if (expected[link].size() == 0) begin
          fail($sformatf("queue head from link %0d, which has no broadcast outstanding", link));
        end else begin
          automatic logic [ENTRY_W-1:0] want = expected[link].pop_front();
          if (sq_head[ENTRY_W-1:0] !== want)
            fail($sformatf("queue head from link %0d is 0x%0h, expected 0x%0h", link, sq_head[ENTRY_W-1:0],
                           want));
          credit_delay[link].push_back(int'(cycle) + 1 + int'(next_random() % 40));
        end
        popped++;
      end
      for (int l = 0; l < LINKS; l++) begin
        while (credit_delay[l].size() > 0 && credit_delay[l][0] <= int'(cycle)) begin
          void'(credit_delay[l].pop_front());
          outstanding[l]--;
        end
      end
    end
    sq_pop <= rst_n && !sq_empty && !sq_pop && (pop_pct > 0) && chance_pct(pop_pct);
  end

  // PHASES
  task automatic wait_delivered(string name);
    int waited = 0;
    bit busy;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int l = 0; l < LINKS; l++) busy |= (r1_pending[l].size() > 0) || (tag_pending[l].size() > 0);
    end while (busy && waited < BATCH_LIMIT);
    checks++;
    if (busy) begin
      for (int l = 0; l < LINKS; l++)
        fail($sformatf("%s: link %0d still holds %0d region-1 messages after %0d cycles, %0d broadcasts taken",
                       name, l, r1_pending[l].size(), waited, taken_bcast[l]));
    end
  endtask

  task automatic drain(string name);
    int waited = 0;
    pop_pct = 100;
    while ((!sq_empty || sq_pop) && waited < BATCH_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    pop_pct = 0;
    repeat (50) @(posedge clk);
    checks++;
    for (int l = 0; l < LINKS; l++) begin
      if (expected[l].size() != 0)
        fail($sformatf("%s: %0d broadcasts of link %0d never left the queue", name, expected[l].size(), l));
      if (outstanding[l] != 0)
        fail($sformatf("%s: %0d credits of link %0d not back after the queue emptied", name, outstanding[l], l));
    end
  endtask

  // Every link delivers a full set of credits of broadcasts at once while no pass takes an entry,
  // then a cast-out command and a data message behind them.
  task automatic full_credits();
    int start[LINKS];
    for (int l = 0; l < LINKS; l++) start[l] = taken_bcast[l];
    for (int n = 0; n < CREDITS; n++)
      for (int l = 0; l < LINKS; l++) begin
        add_broadcast(l);
        outstanding[l]++;
      end
    for (int l = 0; l < LINKS; l++) begin
      add_castout(l);
      add_data(l);
    end
    wait_delivered("full credits");
    checks++;
    for (int l = 0; l < LINKS; l++) begin
      if (taken_bcast[l] - start[l] != CREDITS)
        fail($sformatf("full credits: %0d broadcasts of link %0d taken, expected %0d", taken_bcast[l] - start[l],
                       l, CREDITS));
    end
    $display("tb_fsnp_intake: full credits: %0d broadcasts taken with no pass, longest waits %0d, %0d and %0d cycles",
             taken_bcast[0] + taken_bcast[1] + taken_bcast[2] - start[0] - start[1] - start[2],
             worst_wait[0], worst_wait[1], worst_wait[2]);
    drain("full credits");
  endtask

  // Random traffic within the credits, with the passes taking an entry in few cycles, so that the
  // queue stays near what the credits allow.
  task automatic random_traffic(int messages, int pass_pct);
    int sent[LINKS];
    bit more;
    pop_pct = pass_pct;
    for (int l = 0; l < LINKS; l++) sent[l] = 0;
    do begin
      @(negedge clk);
      more = 1'b0;
      for (int l = 0; l < LINKS; l++) begin
        if (sent[l] < messages && r1_pending[l].size() < 4 && chance_pct(80)) begin
          int pick = int'(next_random() % 10);
          if (pick < 8) begin
            if (outstanding[l] < CREDITS) begin
              add_broadcast(l);
              outstanding[l]++;
              sent[l]++;
            end
          end else if (pick == 8) begin
            add_castout(l);
            sent[l]++;
          end else if (tag_pending[l].size() < 4) begin
            add_data(l);
            sent[l]++;
          end
        end
        more |= sent[l] < messages;
      end
    end while (more);
    wait_delivered("random traffic");
    drain("random traffic");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int l = 0; l < LINKS; l++) begin
      serial[l] = 0;
      head_wait[l] = 0;
      outstanding[l] = 0;
      tags_taken[l] = 0;
      data_started[l] = 0;
    end
    for (int k = 0; k < 3; k++) worst_wait[k] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    full_credits();
    random_traffic(400, 3);
    random_traffic(400, 20);
    full_credits();
    checks++;
    if (popped != serial[0] + serial[1] + serial[2])
      fail($sformatf("%0d queue entries taken for %0d broadcasts", popped, serial[0] + serial[1] + serial[2]));
    if (errors == 0) begin
      $display("tb_fsnp_intake: PASS, %0d checks, %0d broadcasts, longest waits %0d, %0d and %0d cycles", checks,
               popped, worst_wait[0], worst_wait[1], worst_wait[2]);
    end else begin
      $display("tb_fsnp_intake: FAIL, %0d errors", errors);
      $fatal(1, "tb_fsnp_intake failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #5000000;
    $display("tb_fsnp_intake: FAIL, watchdog expired at cycle %0d", cycle);
    $fatal(1, "tb_fsnp_intake: watchdog expired");
  end

endmodule
