// Unit test of the pass-over bounds of the core interface's XI port and response port
module tb_cif_fair;

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"

  // PARAMETERS
  parameter int CYCLES = 4000;  // measured cycles per case
  parameter int WATCHDOG = 20000;

  localparam int XI_SLICES = 4;
  localparam int XI_BOUND = 2 * (XI_SLICES - 1);
  localparam int EGR_SLICES = 2;
  localparam int EGR_SOURCES = 2 * EGR_SLICES + 2;
  localparam int EGR_WAIT = 8 * EGR_SOURCES;  // cycles a line slot may wait in this traffic

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_cif_fair: watchdog expired at cycle %0d", cycle);
  end

  task automatic fail(input string what);
    errors++;
    $display("tb_cif_fair: FAIL at cycle %0d: %s", cycle, what);
  endtask

  // XI PORT
  logic [XI_SLICES-1:0] xi_valid = '0;
  logic [XI_SLICES*BL2_XI_SLOT_W-1:0] xi_slot = '0;
  wire [XI_SLICES-1:0] xi_take;
  wire [XI_SLICES-1:0] xi_dlv;
  wire [XI_SLICES-1:0] xia_valid;
  wire [BL2_XI_SLOT_W-1:0] xia_slot;
  wire core_xi_valid;
  wire [BL2_XI_ID_W-1:0] core_xi_id;
  wire core_xi_kind;
  wire [BL2_LINE_W-1:0] core_xi_line;
  logic core_xia_valid = 1'b0;
  logic [BL2_XI_ID_W-1:0] core_xia_id = '0;
  wire xi_evt_valid;
  wire [7:0] xi_evt_code;
  wire [15:0] xi_evt_syndrome;

  bl2_cif_xi #(
      .SLICES (XI_SLICES),
      .CORE_ID(4'd0)
  ) u_xi (
      .clk(clk),
      .rst_n(rst_n),
      .fence(1'b0),
      .xi_valid(xi_valid),
      .xi_slot(xi_slot),
      .xi_kind({XI_SLICES{1'b0}}),
      .xi_line({XI_SLICES{42'h123}}),
      .xi_hold({XI_SLICES{1'b0}}),
      .xi_fill_hold({XI_SLICES{1'b0}}),
      .xi_take(xi_take),
      .xi_dlv(xi_dlv),
      .xia_valid(xia_valid),
      .xia_slot(xia_slot),
      .core_xi_valid(core_xi_valid),
      .core_xi_ready(1'b1),
      .core_xi_id(core_xi_id),
      .core_xi_kind(core_xi_kind),
      .core_xi_line(core_xi_line),
      .core_xia_valid(core_xia_valid),
      .core_xia_id(core_xia_id),
      .evt_valid(xi_evt_valid),
      .evt_code(xi_evt_code),
      .evt_syndrome(xi_evt_syndrome)
  );

  // Slices 0 and 2 always offer. Slice 1 offers in the cycle after slice 2 is taken, as its XI
  // engine would if it turned between two jobs in step with that slice, and otherwise at least
  // every fourth cycle. Slice 3 is idle. The core takes every XI at once and acks it a cycle later.
  task automatic xi_case();
    int passed[XI_SLICES];
    int worst[XI_SLICES];
    int takes[XI_SLICES];
    int quiet = 0;
    bit slice2_taken = 0;
    logic [BL2_XI_SLOT_W-1:0] next_slot[XI_SLICES];

    for (int s = 0; s < XI_SLICES; s++) begin
      passed[s] = 0;
      worst[s] = 0;
      takes[s] = 0;
      next_slot[s] = '0;
    end

    for (int n = 0; n < CYCLES + 100; n++) begin
      @(posedge clk);
      // this cycle's takes, sampled before the edge updates the port
      slice2_taken = xi_take[2];
      if (n >= 100) begin
        for (int s = 0; s < XI_SLICES; s++) begin
          if (xi_take[s]) begin
            takes[s]++;
            passed[s] = 0;
          end else if (xi_valid[s] && (xi_take != '0)) begin
            passed[s]++;
            if (passed[s] > worst[s]) worst[s] = passed[s];
          end
        end
      end
      for (int s = 0; s < XI_SLICES; s++) begin
        if (xi_take[s]) next_slot[s] = next_slot[s] + 1'b1;
      end
      core_xia_valid <= core_xi_valid;
      core_xia_id <= core_xi_id;

      xi_valid[0] <= 1'b1;
      xi_valid[2] <= 1'b1;
      xi_valid[3] <= 1'b0;
      if (slice2_taken || (quiet >= 3)) begin
        xi_valid[1] <= 1'b1;
        quiet = 0;
      end else begin
        xi_valid[1] <= 1'b0;
        quiet++;
      end
      for (int s = 0; s < XI_SLICES; s++) xi_slot[s*BL2_XI_SLOT_W+:BL2_XI_SLOT_W] <= next_slot[s];
    end
    xi_valid <= '0;
    @(posedge clk);
    core_xia_valid <= 1'b0;
    repeat (4) @(posedge clk);

    for (int s = 0; s < 3; s++) begin
      if (worst[s] > XI_BOUND)
        fail($sformatf("XI port: slice %0d passed over %0d times in a row, bound %0d", s, worst[s], XI_BOUND));
      if (takes[s] < CYCLES / 16)
        fail($sformatf("XI port: slice %0d taken %0d times in %0d cycles", s, takes[s], CYCLES));
    end
    $display("tb_cif_fair: XI port takes %0d/%0d/%0d, at most %0d/%0d/%0d passed over in a row",
             takes[0], takes[1], takes[2], worst[0], worst[1], worst[2]);
  endtask

  // RESPONSE PORT
  logic [EGR_SLICES-1:0] wr_valid = '0;
  logic [EGR_SLICES*BL2_TAG_W-1:0] rsp_tag = '0;
  logic [EGR_SLICES*BL2_STAT_W-1:0] rsp_status = '0;
  logic [EGR_SLICES-1:0] rsp_beat = '0;
  logic [EGR_SLICES-1:0] rsp_last = '0;
  logic [EGR_SLICES*BL2_LINE_W-1:0] rsp_line = '0;
  logic [EGR_SLICES-1:0] fill_valid = '0;
  logic [EGR_SLICES*BL2_TAG_W-1:0] fill_tag = '0;
  logic [EGR_SLICES*BL2_STAT_W-1:0] fill_status = '0;
  logic [EGR_SLICES-1:0] fill_beat = '0;
  logic [EGR_SLICES*BL2_LINE_W-1:0] fill_line = '0;
  logic [EGR_SLICES-1:0] fill_open = '0;
  logic [EGR_SLICES*BL2_TAG_W-1:0] fill_tag_q;
  logic [EGR_SLICES*BL2_LINE_W-1:0] fill_line_q;
  wire err_pop;
  wire spare_pop;
  wire tag_done_valid;
  wire [BL2_TAG_W-1:0] tag_done_tag;
  wire core_rsp_valid;
  wire [BL2_TAG_W-1:0] core_rsp_tag;
  wire [BL2_STAT_W-1:0] core_rsp_status;
  wire core_rsp_beat;
  wire [BL2_BEAT_W-1:0] core_rsp_data;
  wire [EGR_SLICES-1:0] rsp_free;
  wire [EGR_SLICES-1:0] fill_free;
  wire [EGR_SLICES-1:0] egr_xi_hold;
  wire [EGR_SLICES-1:0] egr_xi_fill_hold;

  // the core interface's copy of the fill fields, a cycle after the beat
  always_ff @(posedge clk) begin
    fill_tag_q <= fill_tag;
    fill_line_q <= fill_line;
  end

  bl2_cif_egress #(
      .SLICES(EGR_SLICES),
      .EGR_SLOTS(2)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .rsp_tag(rsp_tag),
      .rsp_status(rsp_status),
      .rsp_beat(rsp_beat),
      .rsp_last(rsp_last),
      .rsp_data({EGR_SLICES{256'h0}}),
      .rsp_line(rsp_line),
      .fill_first(fill_valid & ~fill_beat),
      .fill_second(fill_valid & fill_beat),
      .fill_status(fill_status),
      .fill_tag_q(fill_tag_q),
      .fill_data_q({EGR_SLICES{256'h0}}),
      .fill_line_q(fill_line_q),
      .fill_open(fill_open),
      .fill_release({EGR_SLICES{1'b0}}),
      .fill_drop({EGR_SLICES{1'b0}}),
      .err_valid(1'b0),
      .err_tag(6'd0),
      .err_status(ST_ERROR),
      .err_pop(err_pop),
      .spare_valid(1'b0),
      .spare_tag(6'd0),
      .spare_pop(spare_pop),
      .tag_done_valid(tag_done_valid),
      .tag_done_tag(tag_done_tag),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(1'b1),
      .core_rsp_tag(core_rsp_tag),
      .core_rsp_status(core_rsp_status),
      .core_rsp_beat(core_rsp_beat),
      .core_rsp_data(core_rsp_data),
      .rsp_free(rsp_free),
      .fill_free(fill_free),
      .xi_line({EGR_SLICES{42'h3ff}}),
      .xi_hold(egr_xi_hold),
      .xi_port_line(42'h3ff),
      .xi_fill_hold(egr_xi_fill_hold)
  );

  // Slice 0 keeps its line slots full of two-beat grants. Slice 1 refills its fill slot as soon
  // as the slot is free, and after a settling time puts one DONE answer (tag 63) in its line
  // slot, which must reach the core within EGR_WAIT cycles.
  localparam logic [5:0] PROBE_TAG = 6'd63;

  task automatic egress_case();
    int slots0 = 2;
    int fill_room = 1;
    bit second0 = 0;
    bit second1 = 0;
    logic [5:0] tag0 = '0;
    logic [5:0] tag1 = '0;
    longint probe_at = -1;
    longint probe_seen = -1;
    int fills = 0;

    for (int n = 0; n < CYCLES; n++) begin
      @(posedge clk);
      if (rsp_free[0]) slots0++;
      if (fill_free[1]) fill_room++;
      if (core_rsp_valid && (core_rsp_tag == PROBE_TAG) && (probe_seen < 0)) probe_seen = cycle;
      if (core_rsp_valid && core_rsp_beat && (core_rsp_tag[5] == 1'b1)) fills++;

      // slice 0 line slots
      wr_valid[0] <= 1'b0;
      if (second0) begin
        wr_valid[0] <= 1'b1;
        rsp_beat[0] <= 1'b1;
        rsp_last[0] <= 1'b1;
        second0 = 0;
      end else if (slots0 > 0) begin
        slots0--;
        tag0 = (tag0 == 6'd31) ? 6'd0 : tag0 + 1'b1;
        wr_valid[0] <= 1'b1;
        rsp_tag[0+:6] <= tag0;
        rsp_status[0+:3] <= ST_GRANT_RO;
        rsp_beat[0] <= 1'b0;
        rsp_last[0] <= 1'b0;
        rsp_line[0+:42] <= 42'h1000 + tag0;
        second0 = 1;
      end

      // slice 1 line slot, one answer
      wr_valid[1] <= 1'b0;
      if (n == 200) begin
        wr_valid[1] <= 1'b1;
        rsp_tag[6+:6] <= PROBE_TAG;
        rsp_status[3+:3] <= ST_DONE;
        rsp_beat[1] <= 1'b0;
        rsp_last[1] <= 1'b1;
        rsp_line[42+:42] <= 42'h2000;
        probe_at = cycle;
      end

      // slice 1 fill slot
      fill_valid[1] <= 1'b0;
      fill_open[1] <= 1'b0;
      if (second1) begin
        fill_valid[1] <= 1'b1;
        fill_beat[1] <= 1'b1;
        fill_open[1] <= 1'b1;
        second1 = 0;
      end else if (fill_room > 0) begin
        fill_room--;
        tag1 = (tag1 == 6'd63) ? 6'd32 : ((tag1 < 6'd32) ? 6'd32 : tag1 + 1'b1);
        if (tag1 == PROBE_TAG) tag1 = 6'd32;
        fill_valid[1] <= 1'b1;
        fill_beat[1] <= 1'b0;
        fill_open[1] <= 1'b1;
        fill_tag[6+:6] <= tag1;
        fill_status[3+:3] <= ST_GRANT_RO;
        fill_line[42+:42] <= 42'h3000 + tag1;
        second1 = 1;
      end
    end
    wr_valid <= '0;
    fill_valid <= '0;
    repeat (20) @(posedge clk);

    if (fills < CYCLES / 16) fail($sformatf("response port: only %0d fill lines went out", fills));
    if (probe_seen < 0)
      fail($sformatf("response port: slice 1's line slot never reached the core in %0d cycles", CYCLES - 200));
    else if (probe_seen - probe_at > EGR_WAIT)
      fail($sformatf("response port: slice 1's line slot waited %0d cycles, bound %0d", probe_seen - probe_at, EGR_WAIT));
    $display("tb_cif_fair: response port %0d fill lines, slice 1's line slot waited %0d cycles", fills,
             (probe_seen < 0) ? -1 : probe_seen - probe_at);
  endtask

  // MAIN SEQUENCE
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    xi_case();
    egress_case();
    if (errors != 0) $fatal(1, "tb_cif_fair: FAIL with %0d errors", errors);
    $display("tb_cif_fair: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
