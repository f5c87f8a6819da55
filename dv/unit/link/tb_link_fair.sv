// Unit test of the pass-over bound of a link's region-2 slice choice for data tags
module tb_link_fair;

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  localparam int SLICES = 4;
  localparam int DELAY = 24;
  localparam int BOUND = 2 * (SLICES - 1);  // other tags sent while a tag waits
  localparam int WAIT_LIMIT = 2000;  // cycles a tag may wait before the case gives up
  localparam int ROUNDS = 200;
  localparam int FILL_CYCLES = 100;  // slice 0 holds its data this long, so the tag queue fills
  localparam int DRAIN_LIMIT = 2000;
  localparam int WATCHDOG = 40000;

  // The round robin passes a slice over when the slice below it has a tag that fills each freed
  // entry of the tag order queue and the slice above it has a response taken in each cycle the
  // queue is full, because each freed entry then comes just after a grant to the slice above.
  localparam int FILLER = 0;
  localparam int VICTIM = 1;
  localparam int RESPONDER = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_link_fair: watchdog expired at cycle %0d", cycle);
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("tb_link_fair: FAIL at cycle %0d: %s", cycle, text);
  endfunction

  // LINKS
  logic [1:0] link_en = 2'b00;
  logic init_done = 1'b0;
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

  tb_link_pair #(
      .SLICES(SLICES),
      .DELAY (DELAY)
  ) u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .die_ids(4'b0100),
      .init_done(init_done),
      .link_en(link_en),
      .link_rst(2'b00),
      .to_link(16'd256),
      .replay_limit(8'd16),
      .stall_limit(16'd16384),
      .lnk_up(lnk_up),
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
      .lnk_evt_valid(lnk_evt_valid),
      .lnk_evt_unit(lnk_evt_unit),
      .lnk_evt_code(lnk_evt_code),
      .lnk_evt_addr(lnk_evt_addr),
      .lnk_evt_syndrome(lnk_evt_syndrome),
      .lnk_evt_fatal(lnk_evt_fatal)
  );

  wire order_full = u_pair.g_die[0].u_link.order_full;

  // MESSAGES
  // Each slice names its own slice in the rtag, so die 1 delivers to the same slice. The tracker
  // and sequence fields count, so every data tag has a reference of its own.
  int made = 0;

  function automatic logic [63:0] r2_message(int slice);
    logic [63:0] value = {$urandom(), $urandom()};
    value[B2_RTAG_LSB+:10] = {2'd0, 2'(slice), 6'(made)};
    value[B2_SEQ_LSB+:8] = 8'(made >> 6);
    value[B2_CODE_LSB+:4] = 4'd0;
    made++;
    return value;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] value;
    for (int part = 0; part < 8; part++) value[part*32+:32] = $urandom();
    return value;
  endfunction

  // SCOREBOARD
  typedef struct {
    logic [2:0] kind;
    logic [63:0] data;
  } r2_item_t;

  typedef struct {
    logic [255:0] beat0;
    logic [255:0] beat1;
  } data_item_t;

  r2_item_t exp_r2[SLICES][$];
  data_item_t exp_data[SLICES][$];
  data_item_t owed[SLICES][$];  // data of tags taken, still to be offered

  // SLICE DRIVERS OF DIE 0
  bit tags_on[SLICES];
  bit responses_on[SLICES];
  bit data_on[SLICES];
  int victim_tags = 0;
  bit r1_second[SLICES];
  data_item_t r1_item[SLICES];

  // VICTIM MEASURE
  bit waiting = 1'b0;
  longint wait_start;
  int passed = 0;
  int worst_passed = 0;
  int worst_wait = 0;
  int victim_sent = 0;
  int full_offers = 0;  // cycles the victim offered its tag with the queue full
  int full_responses = 0;  // responses of the third slice taken in those cycles
  int filler_tags = 0;
  bit gave_up = 1'b0;

  always @(posedge clk) begin
    data_item_t item;
    bit other_tag;

    if (rst_n && lnk_up[0]) begin
      // victim measure, from the takes of this cycle
      other_tag = 1'b0;
      for (int slice = 0; slice < SLICES; slice++) begin
        if (slice != VICTIM && fab_r2_valid[0][slice] && lnk_r2_ready[0][slice] &&
            fab_r2_type[0][slice*3+:3] == R2_DTAG)
          other_tag = 1'b1;
      end
      if (waiting) begin
        if (order_full) begin
          full_offers++;
          if (lnk_r2_ready[0][RESPONDER]) full_responses++;
        end
        if (lnk_r2_ready[0][VICTIM]) begin
          waiting = 1'b0;
          victim_sent++;
          if (passed > worst_passed) worst_passed = passed;
          if (cycle - wait_start > worst_wait) worst_wait = int'(cycle - wait_start);
        end else begin
          if (other_tag) passed++;
          if (cycle - wait_start >= WAIT_LIMIT && !gave_up) begin
            fail($sformatf("slice %0d's data tag not sent in %0d cycles, passed over by %0d other tags",
                           VICTIM, WAIT_LIMIT, passed));
            gave_up = 1'b1;
          end
        end
      end

      for (int slice = 0; slice < SLICES; slice++) begin
        // region 2 taken
        if (fab_r2_valid[0][slice] && lnk_r2_ready[0][slice]) begin
          exp_r2[slice].push_back('{fab_r2_type[0][slice*3+:3], fab_r2_data[0][slice*R2_PAY_W+:R2_PAY_W]});
          if (fab_r2_type[0][slice*3+:3] == R2_DTAG) begin
            item.beat0 = random_beat();
            item.beat1 = random_beat();
            owed[slice].push_back(item);
            if (slice == FILLER) filler_tags++;
          end
          fab_r2_valid[0][slice] <= 1'b0;
        end

        // next region 2 message
        if (!fab_r2_valid[0][slice] || lnk_r2_ready[0][slice]) begin
          if (slice == VICTIM && tags_on[slice] && !gave_up && victim_tags < ROUNDS) begin
            fab_r2_valid[0][slice] <= 1'b1;
            fab_r2_type[0][slice*3+:3] <= R2_DTAG;
            fab_r2_data[0][slice*R2_PAY_W+:R2_PAY_W] <= r2_message(slice);
            victim_tags++;
            waiting = 1'b1;
            passed = 0;
            wait_start = cycle + 1;
          end else if (slice != VICTIM && (tags_on[slice] || responses_on[slice])) begin
            fab_r2_valid[0][slice] <= 1'b1;
            fab_r2_type[0][slice*3+:3] <= tags_on[slice] ? R2_DTAG : R2_PRESP;
            fab_r2_data[0][slice*R2_PAY_W+:R2_PAY_W] <= r2_message(slice);
          end
        end

        // region 1, each data message in two beats in tag order
        if (fab_r1_valid[0][slice] && lnk_r1_ready[0][slice]) begin
          if (r1_second[slice]) begin
            r1_second[slice] = 1'b0;
            fab_r1_valid[0][slice] <= 1'b0;
          end else begin
            exp_data[slice].push_back(r1_item[slice]);
            r1_second[slice] = 1'b1;
            fab_r1_data[0][slice*BL2_BEAT_W+:BL2_BEAT_W] <= r1_item[slice].beat1;
          end
        end
        if (!r1_second[slice] && (!fab_r1_valid[0][slice] || lnk_r1_ready[0][slice])) begin
          if (data_on[slice] && owed[slice].size() > 0) begin
            r1_item[slice] = owed[slice].pop_front();
            fab_r1_valid[0][slice] <= 1'b1;
            fab_r1_type[0][slice*3+:3] <= R1_DATA;
            fab_r1_data[0][slice*BL2_BEAT_W+:BL2_BEAT_W] <= r1_item[slice].beat0;
          end else begin
            fab_r1_valid[0][slice] <= 1'b0;
          end
        end
      end
    end
  end

  // DELIVERY CHECK AT DIE 1
  bit mid_data[SLICES];
  data_item_t due[SLICES];
  int delivered = 0;

  always @(posedge clk) begin
    r2_item_t expected;
    if (rst_n && lnk_up[1]) begin
      if (lnk_tag_drop[1] != '0) fail("die 1 dropped a data tag");
      for (int slice = 0; slice < SLICES; slice++) begin
        if (lnk_r2_dlv_valid[1][slice] && fab_r2_dlv_ready[1][slice]) begin
          if (exp_r2[slice].size() == 0) begin
            fail($sformatf("slice %0d: region 2 message delivered that was not sent", slice));
          end else begin
            expected = exp_r2[slice].pop_front();
            if (expected.kind != lnk_r2_dlv_type[1] || expected.data != lnk_r2_dlv_data[1])
              fail($sformatf("slice %0d: region 2 delivery type %0d data %h, expected type %0d data %h", slice,
                             lnk_r2_dlv_type[1], lnk_r2_dlv_data[1], expected.kind, expected.data));
          end
          delivered++;
        end
        if (lnk_r1_dlv_valid[1][slice] && fab_r1_dlv_ready[1][slice]) begin
          if (lnk_r1_dlv_type[1] != R1_DATA) begin
            fail($sformatf("slice %0d: region 1 delivery of type %0d", slice, lnk_r1_dlv_type[1]));
          end else if (!lnk_r1_dlv_beat[1]) begin
            if (mid_data[slice] || exp_data[slice].size() == 0) begin
              fail($sformatf("slice %0d: data beat 0 out of turn", slice));
            end else begin
              due[slice] = exp_data[slice].pop_front();
              if (lnk_r1_dlv_data[1] !== due[slice].beat0) fail($sformatf("slice %0d: data beat 0 wrong", slice));
              mid_data[slice] = 1'b1;
            end
          end else begin
            if (!mid_data[slice]) fail($sformatf("slice %0d: data beat 1 without beat 0", slice));
            else if (lnk_r1_dlv_data[1] !== due[slice].beat1) fail($sformatf("slice %0d: data beat 1 wrong", slice));
            mid_data[slice] = 1'b0;
            delivered++;
          end
        end
      end
    end
  end

  // EVENTS
  // Clean wires give no link event, and die 1 sees no stray.
  always @(posedge clk) begin
    if (rst_n && (lnk_evt_valid[0] != '0 || lnk_evt_valid[1] != '0)) begin
      for (int side = 0; side < 2; side++) begin
        for (int port = 0; port < 5; port++) begin
          if (lnk_evt_valid[side][port])
            fail($sformatf("die %0d event code %0d", side, lnk_evt_code[side][port*8+:8]));
        end
      end
    end
  end

  function automatic bit all_delivered();
    for (int slice = 0; slice < SLICES; slice++) begin
      if (exp_r2[slice].size() != 0 || exp_data[slice].size() != 0 || owed[slice].size() != 0 ||
          fab_r1_valid[0][slice] || fab_r2_valid[0][slice])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // SEQUENCE
  initial begin
    longint start;

    for (int side = 0; side < 2; side++) begin
      fab_r1_valid[side] = '0;
      fab_r1_type[side] = '0;
      fab_r1_data[side] = '0;
      fab_r2_valid[side] = '0;
      fab_r2_type[side] = '0;
      fab_r2_data[side] = '0;
      fab_r1_dlv_ready[side] = '1;
      fab_r2_dlv_ready[side] = '1;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      tags_on[slice] = 1'b0;
      responses_on[slice] = 1'b0;
      data_on[slice] = 1'b0;
      r1_second[slice] = 1'b0;
      mid_data[slice] = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    link_en = 2'b11;
    @(posedge clk);
    init_done = 1'b1;
    start = cycle;
    while (!(lnk_up[0] && lnk_up[1])) begin
      @(posedge clk);
      if (cycle - start > 3000) $fatal(1, "tb_link_fair: links not up after 3000 cycles");
    end
    repeat (8) @(posedge clk);

    // The filler's tags and the responder's responses fill the tag order queue, then the filler
    // sends its data back to back and the victim starts to offer tags.
    tags_on[FILLER] = 1'b1;
    responses_on[RESPONDER] = 1'b1;
    data_on[VICTIM] = 1'b1;
    repeat (FILL_CYCLES) @(posedge clk);
    if (!order_full) fail("the tag order queue did not fill");
    data_on[FILLER] = 1'b1;
    repeat (20) @(posedge clk);
    tags_on[VICTIM] = 1'b1;

    start = cycle;
    while ((victim_sent < ROUNDS) && !gave_up) begin
      @(posedge clk);
      if (cycle - start > ROUNDS * WAIT_LIMIT) $fatal(1, "tb_link_fair: victim rounds did not end");
    end

    tags_on[FILLER] = 1'b0;
    tags_on[VICTIM] = 1'b0;
    responses_on[RESPONDER] = 1'b0;
    start = cycle;
    while (!all_delivered() || mid_data[FILLER] || mid_data[VICTIM]) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail("messages not delivered after the traffic stopped");
        break;
      end
    end
    repeat (20) @(posedge clk);

    if (victim_sent < ROUNDS && !gave_up)
      fail($sformatf("slice %0d sent %0d of %0d data tags", VICTIM, victim_sent, ROUNDS));
    if (worst_passed > BOUND)
      fail($sformatf("slice %0d's data tag passed over by %0d other tags, bound %0d", VICTIM, worst_passed, BOUND));
    if (full_offers == 0 || full_responses == 0)
      fail($sformatf("pattern not made: %0d cycles offered with the queue full, %0d responses taken then",
                     full_offers, full_responses));
    $display("tb_link_fair: victim sent %0d tags, passed over at most %0d times, waited at most %0d cycles",
             victim_sent, worst_passed, worst_wait);
    $display("tb_link_fair: %0d filler tags, %0d cycles offered with the queue full, %0d responses taken then, %0d deliveries",
             filler_tags, full_offers, full_responses, delivered);
    if (errors != 0) $fatal(1, "tb_link_fair: FAIL with %0d errors", errors);
    $display("tb_link_fair: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
