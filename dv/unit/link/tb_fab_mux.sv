// Unit test of the per-link multiplexer between a link model and two unit models

module tb_fab_mux;

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  localparam int ORDER_LIMIT = 16;
  localparam int FRQ = 0;
  localparam int SNP = 1;

  // RUN SETTINGS
  int cycles = 20000;
  int seed = 1;
  int watchdog = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic lnk_up = 1'b0;
  wire fab_r1_valid;
  wire [2:0] fab_r1_type;
  wire [BL2_BEAT_W-1:0] fab_r1_data;
  wire lnk_r1_ready;
  wire fab_r2_valid;
  wire [2:0] fab_r2_type;
  wire [R2_PAY_W-1:0] fab_r2_data;
  wire lnk_r2_ready;
  logic lnk_r1_dlv_valid = 1'b0;
  logic [2:0] lnk_r1_dlv_type = '0;
  logic lnk_r1_dlv_beat = 1'b0;
  logic [BL2_BEAT_W-1:0] lnk_r1_dlv_data = '0;
  wire fab_r1_dlv_ready;
  logic lnk_r2_dlv_valid = 1'b0;
  logic [2:0] lnk_r2_dlv_type = '0;
  logic [R2_PAY_W-1:0] lnk_r2_dlv_data = '0;
  wire fab_r2_dlv_ready;

  logic unit_r1_valid[2];
  logic [2:0] unit_r1_type[2];
  logic [BL2_BEAT_W-1:0] unit_r1_data[2];
  wire unit_r1_ready[2];
  logic unit_r2_valid[2];
  logic [2:0] unit_r2_type[2];
  logic [R2_PAY_W-1:0] unit_r2_data[2];
  wire unit_r2_ready[2];
  wire [2:0] mux_r1_dlv_type;
  wire mux_r1_dlv_beat;
  wire [BL2_BEAT_W-1:0] mux_r1_dlv_data;
  wire unit_r1_dlv_valid[2];
  logic unit_r1_dlv_ready[2];
  wire [2:0] mux_r2_dlv_type;
  wire [R2_PAY_W-1:0] mux_r2_dlv_data;
  wire unit_r2_dlv_valid[2];
  logic unit_r2_dlv_ready[2];

  bl2_fab_mux u_dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .lnk_tag_drop(1'b0),
      .frq_r1_valid(unit_r1_valid[FRQ]),
      .frq_r1_type(unit_r1_type[FRQ]),
      .frq_r1_data(unit_r1_data[FRQ]),
      .mux_frq_r1_ready(unit_r1_ready[FRQ]),
      .frq_r2_valid(unit_r2_valid[FRQ]),
      .frq_r2_type(unit_r2_type[FRQ]),
      .frq_r2_data(unit_r2_data[FRQ]),
      .mux_frq_r2_ready(unit_r2_ready[FRQ]),
      .snp_r1_valid(unit_r1_valid[SNP]),
      .snp_r1_type(unit_r1_type[SNP]),
      .snp_r1_data(unit_r1_data[SNP]),
      .mux_snp_r1_ready(unit_r1_ready[SNP]),
      .snp_r2_valid(unit_r2_valid[SNP]),
      .snp_r2_type(unit_r2_type[SNP]),
      .snp_r2_data(unit_r2_data[SNP]),
      .mux_snp_r2_ready(unit_r2_ready[SNP]),
      .mux_r1_dlv_type(mux_r1_dlv_type),
      .mux_r1_dlv_beat(mux_r1_dlv_beat),
      .mux_r1_dlv_data(mux_r1_dlv_data),
      .mux_frq_r1_dlv_valid(unit_r1_dlv_valid[FRQ]),
      .frq_r1_dlv_ready(unit_r1_dlv_ready[FRQ]),
      .mux_snp_r1_dlv_valid(unit_r1_dlv_valid[SNP]),
      .snp_r1_dlv_ready(unit_r1_dlv_ready[SNP]),
      .mux_r2_dlv_type(mux_r2_dlv_type),
      .mux_r2_dlv_data(mux_r2_dlv_data),
      .mux_frq_r2_dlv_valid(unit_r2_dlv_valid[FRQ]),
      .frq_r2_dlv_ready(unit_r2_dlv_ready[FRQ]),
      .mux_snp_r2_dlv_valid(unit_r2_dlv_valid[SNP]),
      .snp_r2_dlv_ready(unit_r2_dlv_ready[SNP])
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

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("tb_fab_mux: cycle %0d: %s", cycle, text);
  endfunction

  // PAYLOAD MARKS
  // Region 1: bits [15:0] the unit's message count, [16] unit, [17] beat, [33:18] the tag count.
  // Region 2: bits [63:48] the unit's message count, [47] unit, [46:32] the tag count.
  function automatic logic [255:0] r1_payload(int unit, int serial, int beat, int tag);
    logic [255:0] value = random_beat();
    value[15:0] = 16'(serial);
    value[16] = 1'(unit);
    value[17] = 1'(beat);
    value[33:18] = 16'(tag);
    return value;
  endfunction

  function automatic logic [63:0] r2_payload(int unit, int serial, logic [2:0] kind, int tag);
    logic [63:0] value = {next_random(), next_random()};
    value[63:48] = 16'(serial);
    value[47] = 1'(unit);
    value[46:32] = 15'(tag);
    value[B2_CODE_LSB+:4] = (kind == R2_DTAG) ? ((unit == FRQ) ? 4'd1 : 4'd0) : 4'(next_random() % 9);
    return value;
  endfunction

  // LINK MODEL, TRANSMIT
  // The link takes a first flit when it chooses to, and beat 1 of a data message in the next cycle.
  logic r1_take_en = 1'b0;
  logic r2_take_en = 1'b0;
  logic link_lock = 1'b0;
  int r1_take_pct = 70;
  int r2_take_pct = 70;

  assign lnk_r1_ready = lnk_up & (link_lock | (fab_r1_valid & r1_take_en));
  assign lnk_r2_ready = lnk_up & fab_r2_valid & r2_take_en;

  typedef struct {
    int unit;
    int tag;
  } owed_t;

  owed_t link_order[$];
  logic [255:0] link_beat1;
  int link_beat1_unit;
  int link_r1_last[2];
  int link_r2_last[2];
  int r2_last_winner = -1;
  int r1_last_winner = -1;

  // UNIT MODELS, TRANSMIT
  int unit_r1_serial[2];
  int unit_r2_serial[2];
  int unit_tag_serial[2];
  int unit_owed[2][$];
  logic unit_r1_second[2];
  logic [255:0] unit_r1_beat1[2];

  // LINK MODEL, RECEIVE
  logic rx_codes[$];
  bit rx_r1_second = 1'b0;
  logic [255:0] rx_r1_beat1;

  // COUNTS
  int data_sent[2];
  int tags_sent[2];
  int r1_sent[2];
  int r2_sent[2];
  int held_for_order = 0;
  int held_for_full = 0;
  int r1_alternations = 0;
  int r2_alternations = 0;
  int r1_dlv[2];
  int r1_data_dlv[2];
  int r2_dlv[2][8];
  int tag_dlv[2];
  int same_cycle_checks = 0;
  int downs = 0;
  longint last_progress = 0;

  function automatic bit eligible_r1(int unit);
    if (!unit_r1_valid[unit]) return 1'b0;
    if (unit_r1_type[unit] != R1_DATA) return 1'b1;
    return link_order.size() > 0 && link_order[0].unit == unit;
  endfunction

  // The mux frees an order entry with beat 1, the model with beat 0, hence the lock term.
  function automatic int order_count();
    return link_order.size() + (link_lock ? 1 : 0);
  endfunction

  function automatic bit eligible_r2(int unit);
    if (!unit_r2_valid[unit]) return 1'b0;
    return unit_r2_type[unit] != R2_DTAG || order_count() < ORDER_LIMIT;
  endfunction

  // TRANSMIT CHECK AND TRAFFIC
  always @(posedge clk) begin
    int taken_unit;
    owed_t head;
    owed_t entry;
    bit r1_eligible[2];

    if (rst_n && lnk_up) begin
      r1_eligible[FRQ] = eligible_r1(FRQ);
      r1_eligible[SNP] = eligible_r1(SNP);

      // region 2 offer and take
      if (fab_r2_valid !== (eligible_r2(FRQ) | eligible_r2(SNP))) begin
        fail($sformatf("region 2 offer %0b with eligible units %0b%0b", fab_r2_valid, eligible_r2(SNP), eligible_r2(FRQ)));
      end
      if (unit_r2_valid[FRQ] && unit_r2_type[FRQ] == R2_DTAG && order_count() >= ORDER_LIMIT) held_for_full++;
      if (unit_r2_valid[SNP] && unit_r2_type[SNP] == R2_DTAG && order_count() >= ORDER_LIMIT) held_for_full++;
      if (lnk_r2_ready) begin
        taken_unit = int'(fab_r2_data[47]);
        if (!unit_r2_ready[taken_unit] || unit_r2_ready[1-taken_unit]) fail("region 2 ready does not name the unit whose flit was taken");
        if (fab_r2_data !== unit_r2_data[taken_unit] || fab_r2_type !== unit_r2_type[taken_unit]) fail("region 2 flit differs from the unit's");
        if (int'(fab_r2_data[63:48]) <= link_r2_last[taken_unit]) fail("region 2 messages of one unit out of order");
        link_r2_last[taken_unit] = int'(fab_r2_data[63:48]);
        if (eligible_r2(FRQ) && eligible_r2(SNP)) begin
          if (taken_unit == r2_last_winner) fail("region 2 arbitration is not round-robin");
          else r2_alternations++;
        end
        r2_last_winner = taken_unit;
        if (fab_r2_type == R2_DTAG) begin
          if (order_count() >= ORDER_LIMIT) fail("data tag taken with the order queue full");
          entry.unit = taken_unit;
          entry.tag = int'(fab_r2_data[46:32]);
          link_order.push_back(entry);
        end
      end else if (unit_r2_ready[FRQ] || unit_r2_ready[SNP]) begin
        fail("region 2 ready to a unit while the link took nothing");
      end

      // region 1 offer and take
      if (link_lock) begin
        if (!lnk_r1_ready) fail("link model did not take beat 1");
        if (!fab_r1_valid || fab_r1_type != R1_DATA || fab_r1_data !== link_beat1) fail("beat 1 of a data message is not the one owed");
        if (!unit_r1_ready[link_beat1_unit] || unit_r1_ready[1-link_beat1_unit]) fail("beat 1 taken from the wrong unit");
        link_lock <= 1'b0;
      end else begin
        if (fab_r1_valid !== (r1_eligible[FRQ] | r1_eligible[SNP])) begin
          fail($sformatf("region 1 offer %0b with eligible units %0b%0b", fab_r1_valid, r1_eligible[SNP], r1_eligible[FRQ]));
        end
        for (int unit = 0; unit < 2; unit++) begin
          if (unit_r1_valid[unit] && unit_r1_type[unit] == R1_DATA && !r1_eligible[unit]) held_for_order++;
        end
        if (lnk_r1_ready) begin
          taken_unit = int'(fab_r1_data[16]);
          if (!unit_r1_ready[taken_unit] || unit_r1_ready[1-taken_unit]) fail("region 1 ready does not name the unit whose flit was taken");
          if (fab_r1_data !== unit_r1_data[taken_unit] || fab_r1_type !== unit_r1_type[taken_unit]) fail("region 1 flit differs from the unit's");
          if (int'(fab_r1_data[15:0]) <= link_r1_last[taken_unit]) fail("region 1 messages of one unit out of order");
          link_r1_last[taken_unit] = int'(fab_r1_data[15:0]);
          if (r1_eligible[FRQ] && r1_eligible[SNP]) begin
            if (taken_unit == r1_last_winner) fail("region 1 arbitration is not round-robin");
            else r1_alternations++;
          end
          r1_last_winner = taken_unit;
          if (fab_r1_type == R1_DATA) begin
            if (link_order.size() == 0) begin
              fail("data message with no data tag before it");
            end else begin
              head = link_order.pop_front();
              if (head.unit != taken_unit || head.tag != int'(fab_r1_data[33:18])) begin
                fail($sformatf("data message of unit %0d tag %0d, tag order expects unit %0d tag %0d",
                               taken_unit, fab_r1_data[33:18], head.unit, head.tag));
              end
            end
            link_lock <= 1'b1;
            link_beat1_unit = taken_unit;
            link_beat1 = unit_r1_beat1[taken_unit];
          end
        end else if (unit_r1_ready[FRQ] || unit_r1_ready[SNP]) begin
          fail("region 1 ready to a unit while the link took nothing");
        end
      end
    end

    // units see their takes
    for (int unit = 0; unit < 2; unit++) begin
      if (!rst_n) continue;
      if (unit_r2_valid[unit] && unit_r2_ready[unit]) begin
        r2_sent[unit]++;
        last_progress = cycle;
        if (unit_r2_type[unit] == R2_DTAG) begin
          unit_owed[unit].push_back(unit_tag_serial[unit]);
          unit_tag_serial[unit]++;
          tags_sent[unit]++;
        end
        unit_r2_valid[unit] <= 1'b0;
      end
      if (unit_r1_valid[unit] && unit_r1_ready[unit]) begin
        last_progress = cycle;
        if (unit_r1_second[unit]) begin
          unit_r1_second[unit] = 1'b0;
          unit_r1_valid[unit] <= 1'b0;
          data_sent[unit]++;
        end else if (unit_r1_type[unit] == R1_DATA) begin
          unit_r1_second[unit] = 1'b1;
          unit_r1_data[unit] <= unit_r1_beat1[unit];
        end else begin
          unit_r1_valid[unit] <= 1'b0;
          r1_sent[unit]++;
        end
      end
    end

    r1_take_en <= chance_pct(r1_take_pct);
    r2_take_en <= chance_pct(r2_take_pct);
  end

  // New messages are chosen a cycle after the previous one left, from the unit's own stream.
  always @(negedge clk) begin
    logic [2:0] kind;
    int tag;

    if (rst_n && lnk_up) begin
      for (int unit = 0; unit < 2; unit++) begin
        if (!unit_r2_valid[unit] && chance_pct(60)) begin
          case (next_random() % 4)
            0: kind = R2_DTAG;
            1: kind = R2_DTAG;
            2: kind = (unit == FRQ) ? R2_CRESP : R2_PRESP;
            default: kind = (unit == FRQ) ? R2_CRESP : ((next_random() % 2) ? R2_FRESP : R2_QUERY);
          endcase
          if (unit_owed[unit].size() >= 24) kind = (unit == FRQ) ? R2_CRESP : R2_FRESP;
          unit_r2_serial[unit]++;
          unit_r2_type[unit] <= kind;
          unit_r2_data[unit] <= r2_payload(unit, unit_r2_serial[unit], kind, unit_tag_serial[unit]);
          unit_r2_valid[unit] <= 1'b1;
        end
        if (!unit_r1_valid[unit] && !unit_r1_second[unit]) begin
          if (unit_owed[unit].size() > 0 && (unit == SNP || chance_pct(60))) begin
            tag = unit_owed[unit].pop_front();
            unit_r1_serial[unit]++;
            unit_r1_type[unit] <= R1_DATA;
            unit_r1_data[unit] <= r1_payload(unit, unit_r1_serial[unit], 0, tag);
            unit_r1_beat1[unit] = r1_payload(unit, unit_r1_serial[unit], 1, tag);
            unit_r1_valid[unit] <= 1'b1;
          end else if (unit == FRQ && chance_pct(40)) begin
            unit_r1_serial[unit]++;
            unit_r1_type[unit] <= chance_pct(50) ? R1_BCAST : R1_CO;
            unit_r1_data[unit] <= r1_payload(unit, unit_r1_serial[unit], 0, 0);
            unit_r1_valid[unit] <= 1'b1;
          end
        end
      end
    end
  end

  // LINK MODEL, RECEIVE
  // Deliveries are held until taken. A data message is offered only after its tag was taken,
  // and beat 1 follows beat 0 with or without idle cycles between, as the link does.
  always @(posedge clk) begin
    int want;
    logic castout;

    if (rst_n && lnk_up) begin
      // region 2 routing
      if (lnk_r2_dlv_valid) begin
        castout = (lnk_r2_dlv_data[B2_CODE_LSB+:4] == 4'd1);
        want = (lnk_r2_dlv_type == R2_CRESP || (lnk_r2_dlv_type == R2_DTAG && castout)) ? SNP : FRQ;
        same_cycle_checks++;
        if (!unit_r2_dlv_valid[want] || unit_r2_dlv_valid[1-want]) begin
          fail($sformatf("region 2 type %0d not offered to unit %0d alone in its cycle", lnk_r2_dlv_type, want));
        end
        if (mux_r2_dlv_type !== lnk_r2_dlv_type || mux_r2_dlv_data !== lnk_r2_dlv_data) fail("region 2 delivery altered");
        if (fab_r2_dlv_ready !== unit_r2_dlv_ready[want]) fail("region 2 delivery ready is not the routed unit's");
        if (fab_r2_dlv_ready) begin
          r2_dlv[want][lnk_r2_dlv_type]++;
          if (lnk_r2_dlv_type == R2_DTAG) begin
            rx_codes.push_back(castout);
            tag_dlv[want]++;
          end
          lnk_r2_dlv_valid <= 1'b0;
        end
      end else if (unit_r2_dlv_valid[FRQ] || unit_r2_dlv_valid[SNP]) begin
        fail("region 2 delivery offered to a unit with none from the link");
      end

      // region 1 routing
      if (lnk_r1_dlv_valid) begin
        if (lnk_r1_dlv_type == R1_DATA) begin
          if (rx_codes.size() == 0) fail("bench error: data offered with no tag");
          want = (rx_codes.size() > 0 && rx_codes[0]) ? SNP : FRQ;
        end else begin
          want = SNP;
        end
        same_cycle_checks++;
        if (!unit_r1_dlv_valid[want] || unit_r1_dlv_valid[1-want]) begin
          fail($sformatf("region 1 type %0d beat %0d not offered to unit %0d alone in its cycle",
                         lnk_r1_dlv_type, lnk_r1_dlv_beat, want));
        end
        if (mux_r1_dlv_type !== lnk_r1_dlv_type || mux_r1_dlv_beat !== lnk_r1_dlv_beat ||
            mux_r1_dlv_data !== lnk_r1_dlv_data) begin
          fail("region 1 delivery altered");
        end
        if (fab_r1_dlv_ready !== unit_r1_dlv_ready[want]) fail("region 1 delivery ready is not the routed unit's");
        if (fab_r1_dlv_ready) begin
          r1_dlv[want]++;
          lnk_r1_dlv_valid <= 1'b0;
          if (lnk_r1_dlv_type == R1_DATA && !lnk_r1_dlv_beat) begin
            rx_r1_second = 1'b1;
          end else if (lnk_r1_dlv_type == R1_DATA) begin
            r1_data_dlv[want]++;
            void'(rx_codes.pop_front());
          end
        end
      end else if (unit_r1_dlv_valid[FRQ] || unit_r1_dlv_valid[SNP]) begin
        fail("region 1 delivery offered to a unit with none from the link");
      end
    end

    for (int unit = 0; unit < 2; unit++) begin
      unit_r1_dlv_ready[unit] <= chance_pct(75);
      unit_r2_dlv_ready[unit] <= chance_pct(75);
    end
  end

  always @(negedge clk) begin
    logic [2:0] kind;
    logic [R2_PAY_W-1:0] payload;

    if (rst_n && lnk_up) begin
      if (!lnk_r2_dlv_valid && chance_pct(50)) begin
        payload = {next_random(), next_random()};
        case (next_random() % 6)
          0: kind = R2_PRESP;
          1: kind = R2_CRESP;
          2: kind = R2_FRESP;
          3: kind = R2_QUERY;
          default: kind = R2_DTAG;
        endcase
        if (kind == R2_DTAG) begin
          if (rx_codes.size() >= ORDER_LIMIT) kind = R2_FRESP;
          else payload[B2_CODE_LSB+:4] = 4'(next_random() % 2);
        end
        lnk_r2_dlv_type <= kind;
        lnk_r2_dlv_data <= payload;
        lnk_r2_dlv_valid <= 1'b1;
      end
      if (!lnk_r1_dlv_valid) begin
        if (rx_r1_second) begin
          if (chance_pct(70)) begin
            lnk_r1_dlv_type <= R1_DATA;
            lnk_r1_dlv_beat <= 1'b1;
            lnk_r1_dlv_data <= rx_r1_beat1;
            lnk_r1_dlv_valid <= 1'b1;
            rx_r1_second = 1'b0;
          end
        end else if (chance_pct(50)) begin
          lnk_r1_dlv_beat <= 1'b0;
          lnk_r1_dlv_data <= random_beat();
          rx_r1_beat1 = random_beat();
          if (rx_codes.size() > 0 && chance_pct(60)) kind = R1_DATA;
          else kind = chance_pct(50) ? R1_BCAST : R1_CO;
          lnk_r1_dlv_type <= kind;
          lnk_r1_dlv_valid <= 1'b1;
        end
      end
    end
  end

  // LINK DOWN
  // The link and both units drop everything in flight, and the mux must forget its order and
  // tag codes with them.
  // The changes are made just after a rising edge, when no other bench process runs.
  task automatic link_down(int length);
    @(posedge clk);
    #1;
    lnk_up <= 1'b0;
    downs++;
    link_order.delete();
    link_lock <= 1'b0;
    rx_codes.delete();
    rx_r1_second = 1'b0;
    lnk_r1_dlv_valid <= 1'b0;
    lnk_r2_dlv_valid <= 1'b0;
    for (int unit = 0; unit < 2; unit++) begin
      unit_owed[unit].delete();
      unit_r1_second[unit] = 1'b0;
      if (unit_r1_type[unit] == R1_DATA) unit_r1_valid[unit] <= 1'b0;
      if (unit_r2_type[unit] == R2_DTAG) unit_r2_valid[unit] <= 1'b0;
    end
    repeat (length) @(negedge clk);
    lnk_up <= 1'b1;
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 1000000);
    rng_state = 32'(seed) * 32'd2654435761 + 32'd7;

    for (int unit = 0; unit < 2; unit++) begin
      unit_r1_valid[unit] = 1'b0;
      unit_r1_type[unit] = '0;
      unit_r1_data[unit] = '0;
      unit_r2_valid[unit] = 1'b0;
      unit_r2_type[unit] = '0;
      unit_r2_data[unit] = '0;
      unit_r1_dlv_ready[unit] = 1'b0;
      unit_r2_dlv_ready[unit] = 1'b0;
      unit_r1_serial[unit] = 0;
      unit_r2_serial[unit] = 0;
      unit_tag_serial[unit] = 0;
      unit_r1_second[unit] = 1'b0;
      link_r1_last[unit] = 0;
      link_r2_last[unit] = 0;
      data_sent[unit] = 0;
      tags_sent[unit] = 0;
      r1_sent[unit] = 0;
      r2_sent[unit] = 0;
      r1_dlv[unit] = 0;
      r1_data_dlv[unit] = 0;
      tag_dlv[unit] = 0;
      for (int kind = 0; kind < 8; kind++) r2_dlv[unit][kind] = 0;
    end
    $display("tb_fab_mux: seed %0d, %0d cycles", seed, cycles);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    lnk_up = 1'b1;
    last_progress = cycle;

    // Phases: free traffic, a stretch in which the link takes no region-1 flit so that the tag
    // order fills, a link down in mid-traffic, then free traffic again.
    repeat (cycles / 4) @(negedge clk);
    r1_take_pct = 0;
    repeat (600) @(negedge clk);
    r1_take_pct = 70;
    repeat (cycles / 4) @(negedge clk);
    link_down(40);
    repeat (cycles / 4) @(negedge clk);
    r1_take_pct = 100;
    r2_take_pct = 100;
    repeat (cycles / 8) @(negedge clk);
    r1_take_pct = 70;
    r2_take_pct = 70;
    link_down(25);
    repeat (cycles / 8) @(negedge clk);

    $display("tb_fab_mux: sent by requester r1 %0d r2 %0d tags %0d data %0d, by snooper r2 %0d tags %0d data %0d",
             r1_sent[FRQ], r2_sent[FRQ], tags_sent[FRQ], data_sent[FRQ], r2_sent[SNP], tags_sent[SNP], data_sent[SNP]);
    $display("tb_fab_mux: data held behind the other unit's tag %0d cycles, tags held at a full order %0d cycles, round-robin turns r1 %0d r2 %0d",
             held_for_order, held_for_full, r1_alternations, r2_alternations);
    $display("tb_fab_mux: delivered to requester r1 %0d (data %0d) r2 %0d, to snooper r1 %0d (data %0d) r2 %0d, tags %0d/%0d, link downs %0d",
             r1_dlv[FRQ], r1_data_dlv[FRQ], r2_dlv[FRQ][R2_PRESP] + r2_dlv[FRQ][R2_FRESP] + r2_dlv[FRQ][R2_QUERY] + r2_dlv[FRQ][R2_DTAG],
             r1_dlv[SNP], r1_data_dlv[SNP], r2_dlv[SNP][R2_CRESP] + r2_dlv[SNP][R2_DTAG], tag_dlv[FRQ], tag_dlv[SNP], downs);
    $display("tb_fab_mux: receive deliveries checked in the link's own cycle %0d, added receive latency 0 cycles", same_cycle_checks);

    // Every case must have been reached, so that the checks above are not vacuous.
    if (data_sent[FRQ] == 0 || data_sent[SNP] == 0) fail("a unit sent no data message");
    if (r1_sent[FRQ] == 0 || r2_sent[SNP] == 0) fail("a unit sent no command or response");
    if (held_for_order == 0) fail("no data message was held behind the other unit's tag");
    if (held_for_full == 0) fail("no data tag met a full order queue");
    if (r1_alternations == 0 || r2_alternations == 0) fail("no arbitration between two eligible units");
    if (r1_data_dlv[FRQ] == 0 || r1_data_dlv[SNP] == 0) fail("data not delivered to both units");
    if (r1_dlv[SNP] == r1_data_dlv[SNP] * 2) fail("no command delivered to the snooper");
    if (r2_dlv[FRQ][R2_PRESP] == 0 || r2_dlv[FRQ][R2_FRESP] == 0 || r2_dlv[FRQ][R2_QUERY] == 0 || r2_dlv[SNP][R2_CRESP] == 0) begin
      fail("a region-2 type was never delivered");
    end
    if (tag_dlv[FRQ] == 0 || tag_dlv[SNP] == 0) fail("data tags not delivered to both units");

    if (errors == 0) begin
      $display("tb_fab_mux: PASS, %0d cycles", cycle);
    end else begin
      $fatal(1, "tb_fab_mux failed with %0d errors", errors);
    end
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "tb_fab_mux: watchdog expired at cycle %0d", cycle);
    if (lnk_up && cycle - last_progress > 2000) $fatal(1, "tb_fab_mux: nothing sent for 2000 cycles at cycle %0d", cycle);
  end

endmodule
