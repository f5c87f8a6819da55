// Unit test of two links joined through faulty wires, each with a multiplexer and two unit models

module tb_fab_pair;

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  localparam int DELAY = 24;
  localparam int FRQ = 0;
  localparam int SNP = 1;
  localparam int DRAIN_LIMIT = 20000;

  // RUN SETTINGS
  int cycles = 30000;
  int flip_ppm = 200;
  int drop_ppm = 100;
  int dup_ppm = 100;
  int ready_pct = 80;
  int seed = 1;
  int watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // LINK SIGNALS, index 0 is die 0 and index 1 is die 1
  logic link_en = 1'b0;
  logic init_done = 1'b0;
  wire lnk_up[2];

  // SLICE PORT SIGNALS
  wire fab_r1_valid[2];
  wire [2:0] fab_r1_type[2];
  wire [BL2_BEAT_W-1:0] fab_r1_data[2];
  wire lnk_r1_ready[2];
  wire fab_r2_valid[2];
  wire [2:0] fab_r2_type[2];
  wire [R2_PAY_W-1:0] fab_r2_data[2];
  wire lnk_r2_ready[2];
  wire lnk_r1_dlv_valid[2];
  wire [2:0] lnk_r1_dlv_type[2];
  wire lnk_r1_dlv_beat[2];
  wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data[2];
  wire fab_r1_dlv_ready[2];
  wire lnk_r2_dlv_valid[2];
  wire [2:0] lnk_r2_dlv_type[2];
  wire [R2_PAY_W-1:0] lnk_r2_dlv_data[2];
  wire fab_r2_dlv_ready[2];
  wire lnk_tag_drop[2];

  // UNIT SIGNALS, indexed by die and unit
  logic unit_r1_valid[2][2];
  logic [2:0] unit_r1_type[2][2];
  logic [BL2_BEAT_W-1:0] unit_r1_data[2][2];
  wire unit_r1_ready[2][2];
  logic unit_r2_valid[2][2];
  logic [2:0] unit_r2_type[2][2];
  logic [R2_PAY_W-1:0] unit_r2_data[2][2];
  wire unit_r2_ready[2][2];
  wire [2:0] mux_r1_dlv_type[2];
  wire mux_r1_dlv_beat[2];
  wire [BL2_BEAT_W-1:0] mux_r1_dlv_data[2];
  wire unit_r1_dlv_valid[2][2];
  logic unit_r1_dlv_ready[2][2];
  wire [2:0] mux_r2_dlv_type[2];
  wire [R2_PAY_W-1:0] mux_r2_dlv_data[2];
  wire unit_r2_dlv_valid[2][2];
  logic unit_r2_dlv_ready[2][2];

  // LINKS AND WIRES
  tb_link_pair #(
      .SLICES(1),
      .DELAY(DELAY),
      .R1_SEED(31),
      .R2_SEED(41)
  ) u_pair (
      .die_ids(4'b0100),
      .link_en({2{link_en}}),
      .link_rst(2'b00),
      .to_link(16'd256),
      .replay_limit(8'd16),
      .stall_limit(16'h4000),
      .lnk_evt_valid(),
      .lnk_evt_unit(),
      .lnk_evt_code(),
      .lnk_evt_addr(),
      .lnk_evt_syndrome(),
      .lnk_evt_fatal(),
      .*
  );

  // MULTIPLEXERS
  genvar die;
  generate
    for (die = 0; die < 2; die = die + 1) begin : g_die
      bl2_fab_mux u_mux (
          .clk(clk),
          .rst_n(rst_n),
          .lnk_up(lnk_up[die]),
          .fab_r1_valid(fab_r1_valid[die]),
          .fab_r1_type(fab_r1_type[die]),
          .fab_r1_data(fab_r1_data[die]),
          .lnk_r1_ready(lnk_r1_ready[die]),
          .fab_r2_valid(fab_r2_valid[die]),
          .fab_r2_type(fab_r2_type[die]),
          .fab_r2_data(fab_r2_data[die]),
          .lnk_r2_ready(lnk_r2_ready[die]),
          .lnk_r1_dlv_valid(lnk_r1_dlv_valid[die]),
          .lnk_r1_dlv_type(lnk_r1_dlv_type[die]),
          .lnk_r1_dlv_beat(lnk_r1_dlv_beat[die]),
          .lnk_r1_dlv_data(lnk_r1_dlv_data[die]),
          .fab_r1_dlv_ready(fab_r1_dlv_ready[die]),
          .lnk_r2_dlv_valid(lnk_r2_dlv_valid[die]),
          .lnk_r2_dlv_type(lnk_r2_dlv_type[die]),
          .lnk_r2_dlv_data(lnk_r2_dlv_data[die]),
          .fab_r2_dlv_ready(fab_r2_dlv_ready[die]),
          .lnk_tag_drop(lnk_tag_drop[die]),
          .frq_r1_valid(unit_r1_valid[die][FRQ]),
          .frq_r1_type(unit_r1_type[die][FRQ]),
          .frq_r1_data(unit_r1_data[die][FRQ]),
          .mux_frq_r1_ready(unit_r1_ready[die][FRQ]),
          .frq_r2_valid(unit_r2_valid[die][FRQ]),
          .frq_r2_type(unit_r2_type[die][FRQ]),
          .frq_r2_data(unit_r2_data[die][FRQ]),
          .mux_frq_r2_ready(unit_r2_ready[die][FRQ]),
          .snp_r1_valid(unit_r1_valid[die][SNP]),
          .snp_r1_type(unit_r1_type[die][SNP]),
          .snp_r1_data(unit_r1_data[die][SNP]),
          .mux_snp_r1_ready(unit_r1_ready[die][SNP]),
          .snp_r2_valid(unit_r2_valid[die][SNP]),
          .snp_r2_type(unit_r2_type[die][SNP]),
          .snp_r2_data(unit_r2_data[die][SNP]),
          .mux_snp_r2_ready(unit_r2_ready[die][SNP]),
          .mux_r1_dlv_type(mux_r1_dlv_type[die]),
          .mux_r1_dlv_beat(mux_r1_dlv_beat[die]),
          .mux_r1_dlv_data(mux_r1_dlv_data[die]),
          .mux_frq_r1_dlv_valid(unit_r1_dlv_valid[die][FRQ]),
          .frq_r1_dlv_ready(unit_r1_dlv_ready[die][FRQ]),
          .mux_snp_r1_dlv_valid(unit_r1_dlv_valid[die][SNP]),
          .snp_r1_dlv_ready(unit_r1_dlv_ready[die][SNP]),
          .mux_r2_dlv_type(mux_r2_dlv_type[die]),
          .mux_r2_dlv_data(mux_r2_dlv_data[die]),
          .mux_frq_r2_dlv_valid(unit_r2_dlv_valid[die][FRQ]),
          .frq_r2_dlv_ready(unit_r2_dlv_ready[die][FRQ]),
          .mux_snp_r2_dlv_valid(unit_r2_dlv_valid[die][SNP]),
          .snp_r2_dlv_ready(unit_r2_dlv_ready[die][SNP])
      );
    end
  endgenerate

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
    if (errors <= 20) $error("tb_fab_pair: cycle %0d: %s", cycle, text);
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

  // Receiving unit of a message, from the interface tables: the snooper takes broadcasts,
  // cast-out commands, combined responses and cast-out data, the requester everything else.
  function automatic int r2_destination(logic [2:0] kind, logic [63:0] payload);
    if (kind == R2_CRESP) return SNP;
    if (kind == R2_DTAG && payload[B2_CODE_LSB+:4] == 4'd1) return SNP;
    return FRQ;
  endfunction

  // SCOREBOARD
  // Messages taken from a unit, per sending die, sending unit and region, in order. The data
  // owed for tags delivered to a unit, in delivery order.
  typedef struct {
    logic [2:0] kind;
    logic [255:0] beat0;
    logic [255:0] beat1;
  } sent_t;

  typedef struct {
    int unit;
    int tag;
  } owed_t;

  sent_t sent_r1[2][2][$];
  sent_t sent_r2[2][2][$];
  owed_t tags_at[2][2][$];
  bit mid_data[2][2];
  logic [255:0] mid_beat1[2][2];

  int unit_r1_serial[2][2];
  int unit_r2_serial[2][2];
  int unit_tag_serial[2][2];
  int unit_owed[2][2][$];
  logic unit_r1_second[2][2];
  logic [255:0] unit_r1_beat1[2][2];
  bit traffic_on = 1'b0;
  longint last_progress = 0;

  int r1_count[2][8];  // deliveries per receiving unit and type
  int r2_count[2][8];
  int data_count[2];
  int tag_count[2];
  int delivered = 0;

  // TRANSMIT
  always @(posedge clk) begin
    sent_t entry;

    if (rst_n) begin
      for (int side = 0; side < 2; side++) begin
        for (int unit = 0; unit < 2; unit++) begin
          if (unit_r2_valid[side][unit] && unit_r2_ready[side][unit]) begin
            entry.kind = unit_r2_type[side][unit];
            entry.beat0 = '0;
            entry.beat0[63:0] = unit_r2_data[side][unit];
            entry.beat1 = '0;
            sent_r2[side][unit].push_back(entry);
            if (entry.kind == R2_DTAG) begin
              unit_owed[side][unit].push_back(unit_tag_serial[side][unit]);
              unit_tag_serial[side][unit]++;
            end
            unit_r2_valid[side][unit] <= 1'b0;
          end
          if (unit_r1_valid[side][unit] && unit_r1_ready[side][unit]) begin
            if (unit_r1_second[side][unit]) begin
              unit_r1_second[side][unit] = 1'b0;
              unit_r1_valid[side][unit] <= 1'b0;
            end else begin
              entry.kind = unit_r1_type[side][unit];
              entry.beat0 = unit_r1_data[side][unit];
              entry.beat1 = unit_r1_beat1[side][unit];
              sent_r1[side][unit].push_back(entry);
              if (entry.kind == R1_DATA) begin
                unit_r1_second[side][unit] = 1'b1;
                unit_r1_data[side][unit] <= unit_r1_beat1[side][unit];
              end else begin
                unit_r1_valid[side][unit] <= 1'b0;
              end
            end
          end else if (unit_r1_second[side][unit]) begin
            fail($sformatf("die %0d unit %0d: data beat 1 not taken in the cycle after beat 0", side, unit));
            unit_r1_second[side][unit] = 1'b0;
            unit_r1_valid[side][unit] <= 1'b0;
          end
          unit_r1_dlv_ready[side][unit] <= chance_pct(ready_pct);
          unit_r2_dlv_ready[side][unit] <= chance_pct(ready_pct);
        end
      end
    end
  end

  always @(negedge clk) begin
    logic [2:0] kind;
    int tag;

    if (rst_n && lnk_up[0] && lnk_up[1]) begin
      for (int side = 0; side < 2; side++) begin
        for (int unit = 0; unit < 2; unit++) begin
          if (!unit_r2_valid[side][unit] && traffic_on && chance_pct(40)) begin
            case (next_random() % 4)
              0, 1: kind = R2_DTAG;
              2: kind = (unit == FRQ) ? R2_CRESP : R2_PRESP;
              default: kind = (unit == FRQ) ? R2_CRESP : ((next_random() % 2) ? R2_FRESP : R2_QUERY);
            endcase
            if (unit_owed[side][unit].size() >= 8) kind = (unit == FRQ) ? R2_CRESP : R2_FRESP;
            unit_r2_serial[side][unit]++;
            unit_r2_type[side][unit] <= kind;
            unit_r2_data[side][unit] <= r2_payload(unit, unit_r2_serial[side][unit], kind, unit_tag_serial[side][unit]);
            unit_r2_valid[side][unit] <= 1'b1;
          end
          if (!unit_r1_valid[side][unit] && !unit_r1_second[side][unit]) begin
            if (unit_owed[side][unit].size() > 0 && (unit == SNP || chance_pct(60))) begin
              tag = unit_owed[side][unit].pop_front();
              unit_r1_serial[side][unit]++;
              unit_r1_type[side][unit] <= R1_DATA;
              unit_r1_data[side][unit] <= r1_payload(unit, unit_r1_serial[side][unit], 0, tag);
              unit_r1_beat1[side][unit] = r1_payload(unit, unit_r1_serial[side][unit], 1, tag);
              unit_r1_valid[side][unit] <= 1'b1;
            end else if (unit == FRQ && traffic_on && chance_pct(30)) begin
              unit_r1_serial[side][unit]++;
              unit_r1_type[side][unit] <= chance_pct(50) ? R1_BCAST : R1_CO;
              unit_r1_data[side][unit] <= r1_payload(unit, unit_r1_serial[side][unit], 0, 0);
              unit_r1_valid[side][unit] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // RECEIVE CHECK
  always @(posedge clk) begin
    sent_t head;
    owed_t owed;
    owed_t tag;
    int source;
    int from_unit;
    int want;

    if (rst_n) begin
      for (int side = 0; side < 2; side++) begin
        source = 1 - side;
        if (lnk_tag_drop[side]) fail($sformatf("die %0d: a data tag was dropped although its data message was sent", side));
        for (int unit = 0; unit < 2; unit++) begin
          // region 2
          if (unit_r2_dlv_valid[side][unit] && unit_r2_dlv_ready[side][unit]) begin
            from_unit = int'(mux_r2_dlv_data[side][47]);
            want = r2_destination(mux_r2_dlv_type[side], mux_r2_dlv_data[side]);
            delivered++;
            last_progress = cycle;
            if (want != unit) fail($sformatf("die %0d: region 2 type %0d delivered to unit %0d", side, mux_r2_dlv_type[side], unit));
            if (sent_r2[source][from_unit].size() == 0) begin
              fail($sformatf("die %0d unit %0d: region 2 delivery that was never sent", side, unit));
            end else begin
              head = sent_r2[source][from_unit].pop_front();
              if (head.kind !== mux_r2_dlv_type[side] || head.beat0[63:0] !== mux_r2_dlv_data[side]) begin
                fail($sformatf("die %0d unit %0d: region 2 delivery is not the next one sent by unit %0d", side, unit, from_unit));
              end
            end
            r2_count[unit][mux_r2_dlv_type[side]]++;
            if (mux_r2_dlv_type[side] == R2_DTAG) begin
              tag.unit = from_unit;
              tag.tag = int'(mux_r2_dlv_data[side][46:32]);
              tags_at[side][unit].push_back(tag);
              tag_count[unit]++;
            end
          end

          // region 1
          if (unit_r1_dlv_valid[side][unit] && unit_r1_dlv_ready[side][unit]) begin
            last_progress = cycle;
            if (mux_r1_dlv_type[side] == R1_DATA && mux_r1_dlv_beat[side]) begin
              if (!mid_data[side][unit]) fail($sformatf("die %0d unit %0d: data beat 1 without beat 0", side, unit));
              else if (mux_r1_dlv_data[side] !== mid_beat1[side][unit]) fail($sformatf("die %0d unit %0d: data beat 1 corrupted", side, unit));
              mid_data[side][unit] = 1'b0;
              data_count[unit]++;
              delivered++;
            end else begin
              from_unit = int'(mux_r1_dlv_data[side][16]);
              if (mid_data[side][unit]) fail($sformatf("die %0d unit %0d: data beat 1 missing", side, unit));
              if (sent_r1[source][from_unit].size() == 0) begin
                fail($sformatf("die %0d unit %0d: region 1 delivery that was never sent", side, unit));
              end else begin
                // A data message parked for its tag may be passed by the message behind it.
                if (mux_r1_dlv_type[side] != R1_DATA && sent_r1[source][from_unit][0].kind == R1_DATA &&
                    sent_r1[source][from_unit].size() > 1 && sent_r1[source][from_unit][1].kind === mux_r1_dlv_type[side] &&
                    sent_r1[source][from_unit][1].beat0 === mux_r1_dlv_data[side]) begin
                  head = sent_r1[source][from_unit][1];
                  sent_r1[source][from_unit].delete(1);
                end else begin
                  head = sent_r1[source][from_unit].pop_front();
                end
                if (head.kind !== mux_r1_dlv_type[side] || head.beat0 !== mux_r1_dlv_data[side]) begin
                  fail($sformatf("die %0d unit %0d: region 1 delivery is not the next one sent by unit %0d", side, unit, from_unit));
                end
                if (mux_r1_dlv_type[side] == R1_DATA) begin
                  mid_data[side][unit] = 1'b1;
                  mid_beat1[side][unit] = head.beat1;
                  if (tags_at[side][unit].size() == 0) begin
                    fail($sformatf("die %0d unit %0d: data message with no data tag delivered before it", side, unit));
                  end else begin
                    owed = tags_at[side][unit].pop_front();
                    if (owed.unit != from_unit || owed.tag != int'(mux_r1_dlv_data[side][33:18])) begin
                      fail($sformatf("die %0d unit %0d: data of unit %0d tag %0d follows the tag of unit %0d tag %0d",
                                     side, unit, from_unit, mux_r1_dlv_data[side][33:18], owed.unit, owed.tag));
                    end
                  end
                end else begin
                  delivered++;
                  if (unit != SNP) fail($sformatf("die %0d: region 1 type %0d delivered to the requester", side, mux_r1_dlv_type[side]));
                end
              end
              r1_count[unit][mux_r1_dlv_type[side]]++;
            end
          end
        end
      end
    end
  end

  function automatic bit all_delivered();
    for (int side = 0; side < 2; side++) begin
      for (int unit = 0; unit < 2; unit++) begin
        if (sent_r1[side][unit].size() != 0 || sent_r2[side][unit].size() != 0) return 1'b0;
        if (unit_owed[side][unit].size() != 0 || unit_r1_valid[side][unit] || unit_r2_valid[side][unit]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // SEQUENCE
  initial begin
    longint start;

    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("flip_ppm=%d", flip_ppm));
    void'($value$plusargs("drop_ppm=%d", drop_ppm));
    void'($value$plusargs("dup_ppm=%d", dup_ppm));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 1000000);
    rng_state = 32'(seed) * 32'd2654435761 + 32'd7;

    for (int side = 0; side < 2; side++) begin
      for (int unit = 0; unit < 2; unit++) begin
        unit_r1_valid[side][unit] = 1'b0;
        unit_r1_type[side][unit] = '0;
        unit_r1_data[side][unit] = '0;
        unit_r2_valid[side][unit] = 1'b0;
        unit_r2_type[side][unit] = '0;
        unit_r2_data[side][unit] = '0;
        unit_r1_dlv_ready[side][unit] = 1'b0;
        unit_r2_dlv_ready[side][unit] = 1'b0;
        unit_r1_serial[side][unit] = 0;
        unit_r2_serial[side][unit] = 0;
        unit_tag_serial[side][unit] = 0;
        unit_r1_second[side][unit] = 1'b0;
        mid_data[side][unit] = 1'b0;
      end
    end
    for (int unit = 0; unit < 2; unit++) begin
      for (int kind = 0; kind < 8; kind++) begin
        r1_count[unit][kind] = 0;
        r2_count[unit][kind] = 0;
      end
      data_count[unit] = 0;
      tag_count[unit] = 0;
    end
    u_pair.g_die[0].u_wire_r1.flip_ppm = flip_ppm;
    u_pair.g_die[1].u_wire_r1.flip_ppm = flip_ppm;
    u_pair.g_die[0].u_wire_r2.flip_ppm = flip_ppm;
    u_pair.g_die[1].u_wire_r2.flip_ppm = flip_ppm;
    u_pair.g_die[0].u_wire_r1.drop_ppm = drop_ppm;
    u_pair.g_die[1].u_wire_r1.drop_ppm = drop_ppm;
    u_pair.g_die[0].u_wire_r2.drop_ppm = drop_ppm;
    u_pair.g_die[1].u_wire_r2.drop_ppm = drop_ppm;
    u_pair.g_die[0].u_wire_r1.dup_ppm = dup_ppm;
    u_pair.g_die[1].u_wire_r1.dup_ppm = dup_ppm;
    u_pair.g_die[0].u_wire_r2.dup_ppm = dup_ppm;
    u_pair.g_die[1].u_wire_r2.dup_ppm = dup_ppm;
    $display("tb_fab_pair: seed %0d, %0d cycles, flips %0d ppm, drops %0d ppm, dups %0d ppm, ready %0d%%",
             seed, cycles, flip_ppm, drop_ppm, dup_ppm, ready_pct);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    link_en = 1'b1;
    @(posedge clk);
    init_done = 1'b1;
    start = cycle;
    while (!(lnk_up[0] && lnk_up[1]) && cycle - start < 3000) @(posedge clk);
    if (!(lnk_up[0] && lnk_up[1])) fail("links not up 3000 cycles after reset");

    traffic_on = 1'b1;
    last_progress = cycle;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;

    start = cycle;
    while (!all_delivered() && cycle - start < DRAIN_LIMIT) @(posedge clk);
    repeat (200) @(posedge clk);
    if (!all_delivered()) fail("messages taken from the units were never delivered");

    $display("tb_fab_pair: delivered %0d messages; requester got presp %0d fresp %0d query %0d tags %0d data %0d; snooper got bcast %0d co %0d cresp %0d tags %0d data %0d",
             delivered, r2_count[FRQ][R2_PRESP], r2_count[FRQ][R2_FRESP], r2_count[FRQ][R2_QUERY],
             tag_count[FRQ], data_count[FRQ], r1_count[SNP][R1_BCAST], r1_count[SNP][R1_CO],
             r2_count[SNP][R2_CRESP], tag_count[SNP], data_count[SNP]);
    $display("tb_fab_pair: wire faults r1 flips %0d/%0d drops %0d/%0d dups %0d/%0d, r2 flips %0d/%0d drops %0d/%0d dups %0d/%0d",
             u_pair.g_die[0].u_wire_r1.flips, u_pair.g_die[1].u_wire_r1.flips, u_pair.g_die[0].u_wire_r1.drops, u_pair.g_die[1].u_wire_r1.drops,
             u_pair.g_die[0].u_wire_r1.dups, u_pair.g_die[1].u_wire_r1.dups, u_pair.g_die[0].u_wire_r2.flips, u_pair.g_die[1].u_wire_r2.flips,
             u_pair.g_die[0].u_wire_r2.drops, u_pair.g_die[1].u_wire_r2.drops, u_pair.g_die[0].u_wire_r2.dups, u_pair.g_die[1].u_wire_r2.dups);

    if (data_count[FRQ] == 0 || data_count[SNP] == 0 || tag_count[FRQ] == 0 || tag_count[SNP] == 0) fail("data did not reach both units");
    if (r2_count[FRQ][R2_PRESP] == 0 || r2_count[FRQ][R2_FRESP] == 0 || r2_count[FRQ][R2_QUERY] == 0 ||
        r2_count[SNP][R2_CRESP] == 0 || r1_count[SNP][R1_BCAST] == 0 || r1_count[SNP][R1_CO] == 0) begin
      fail("a message type never reached its unit");
    end
    if (u_pair.g_die[0].u_wire_r1.flips + u_pair.g_die[1].u_wire_r1.flips + u_pair.g_die[0].u_wire_r2.drops + u_pair.g_die[1].u_wire_r2.drops == 0 &&
        flip_ppm + drop_ppm > 0) begin
      fail("no wire fault was injected");
    end

    if (errors == 0) begin
      $display("tb_fab_pair: PASS, %0d cycles", cycle);
    end else begin
      $fatal(1, "tb_fab_pair failed with %0d errors", errors);
    end
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "tb_fab_pair: watchdog expired at cycle %0d", cycle);
    if (traffic_on && cycle - last_progress > 3000) $fatal(1, "tb_fab_pair: no delivery for 3000 cycles at cycle %0d", cycle);
  end

endmodule
