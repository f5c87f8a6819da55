// Response egress of one core: line slots per slice, the core's own answers and the response port
module bl2_cif_egress #(
    parameter integer SLICES = 4,
    parameter integer EGR_SLOTS = 2
) (
    clk,
    rst_n,
    wr_valid,
    rsp_tag,
    rsp_status,
    rsp_beat,
    rsp_last,
    rsp_data,
    rsp_line,
    fill_first,
    fill_second,
    fill_status,
    fill_tag_q,
    fill_data_q,
    fill_line_q,
    fill_open,
    fill_release,
    fill_drop,
    err_valid,
    err_tag,
    err_status,
    err_pop,
    spare_valid,
    spare_tag,
    spare_pop,
    tag_done_valid,
    tag_done_tag,
    core_rsp_valid,
    core_rsp_ready,
    core_rsp_tag,
    core_rsp_status,
    core_rsp_beat,
    core_rsp_data,
    rsp_free,
    fill_free,
    xi_line,
    xi_hold,
    xi_port_line,
    xi_fill_hold
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"

  localparam integer SRC = 2 * SLICES + 2;  // slices, answers with a credit, answers without, fills
  localparam integer FILL_SRC = SLICES + 2;
  localparam integer SLOT_W = (EGR_SLOTS > 1) ? $clog2(EGR_SLOTS) : 1;
  localparam [31:0] SLOT_LAST_WORD = EGR_SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_WORD[SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [SLICES-1:0] wr_valid;
  input wire [SLICES*BL2_TAG_W-1:0] rsp_tag;
  input wire [SLICES*BL2_STAT_W-1:0] rsp_status;
  input wire [SLICES-1:0] rsp_beat;
  input wire [SLICES-1:0] rsp_last;
  input wire [SLICES*BL2_BEAT_W-1:0] rsp_data;
  input wire [SLICES*BL2_LINE_W-1:0] rsp_line;
  input wire [SLICES-1:0] fill_first;  // fill beats straight from a slice's receive path
  input wire [SLICES-1:0] fill_second;
  input wire [SLICES*BL2_STAT_W-1:0] fill_status;
  input wire [SLICES*BL2_TAG_W-1:0] fill_tag_q;  // the slice's fill tag, data and line of the cycle before
  input wire [SLICES*BL2_BEAT_W-1:0] fill_data_q;
  input wire [SLICES*BL2_LINE_W-1:0] fill_line_q;
  input wire [SLICES-1:0] fill_open;  // with a beat: the line's entry is written
  input wire [SLICES-1:0] fill_release;  // the entry of the held line is written now
  input wire [SLICES-1:0] fill_drop;  // the entry pass of the held line failed
  input wire err_valid;
  input wire [BL2_TAG_W-1:0] err_tag;
  input wire [BL2_STAT_W-1:0] err_status;
  output wire err_pop;
  input wire spare_valid;
  input wire [BL2_TAG_W-1:0] spare_tag;
  output wire spare_pop;
  output wire tag_done_valid;
  output wire [BL2_TAG_W-1:0] tag_done_tag;
  output wire core_rsp_valid;
  input wire core_rsp_ready;
  output wire [BL2_TAG_W-1:0] core_rsp_tag;
  output wire [BL2_STAT_W-1:0] core_rsp_status;
  output wire core_rsp_beat;
  output wire [BL2_BEAT_W-1:0] core_rsp_data;
  output wire [SLICES-1:0] rsp_free;
  output wire [SLICES-1:0] fill_free;
  input wire [SLICES*BL2_LINE_W-1:0] xi_line;
  output wire [SLICES-1:0] xi_hold;
  input wire [BL2_LINE_W-1:0] xi_port_line;  // line in the XI output register
  output wire [SLICES-1:0] xi_fill_hold;

  // SOURCE HEADS
  wire [SRC-1:0] head_valid;
  wire [SRC-1:0] head_ready;  // head_valid from registers alone
  wire [SLICES-1:0] fill_waiting;  // both beats in, entry not yet written
  wire [SRC-1:0] head_pair;
  wire [SRC-1:0] head_second;
  wire [SRC*BL2_TAG_W-1:0] head_tag;
  wire [SRC*BL2_STAT_W-1:0] head_status;
  wire [SRC*BL2_BEAT_W-1:0] head_data0;
  wire [SRC*BL2_BEAT_W-1:0] head_data1;

  // PORT ARBITRATION
  // The grant moves between lines only. A response that is shown and not taken stays chosen,
  // and after the first beat of a two-beat line the source stays chosen for its second beat.
  reg held_q;
  reg second_q;
  reg [SRC-1:0] held_src_q;
  wire [SRC-1:0] grant;
  wire [SRC-1:0] rr_grant;
  wire [SRC-1:0] pick = held_q ? held_src_q : grant;
  wire first_hs;
  wire done_hs;

  // A slice's line slots wait while its fill slot holds a line, so that a later grant of the
  // same line to this core never overtakes the one in the fill slot.
  wire [SLICES-1:0] fill_busy;
  wire [SRC-1:0] arb_req = head_ready & ~{{(SRC - SLICES) {1'b0}}, fill_busy};

  // The round robin sees each slice's fill slot just ahead of that slice's line slots. The line
  // slots are held while the fill slot has a line, and this order puts them first in turn once
  // that line has gone, so that a stream of fills cannot keep them waiting.
  wire [SRC-1:0] turn_req;
  wire [SRC-1:0] turn_grant;

  genvar turn;
  generate
    for (turn = 0; turn < SLICES; turn = turn + 1) begin : gen_turn
      assign turn_req[2*turn] = arb_req[FILL_SRC+turn];
      assign turn_req[2*turn+1] = arb_req[turn];
      assign rr_grant[FILL_SRC+turn] = turn_grant[2*turn];
      assign rr_grant[turn] = turn_grant[2*turn+1];
    end
  endgenerate

  assign turn_req[2*SLICES+:2] = arb_req[SLICES+:2];
  assign rr_grant[SLICES+:2] = turn_grant[2*SLICES+:2];

  // The arbiter sees registered heads only, so that no pipeline result reaches the port's data.
  // A fill slot whose entry pass may report in this cycle is chosen ahead of that report when no
  // other source asks, and its valid then follows the report, so an unloaded fill still leaves
  // in the cycle of its directory write.
  reg [SLICES-1:0] wait_grant;
  integer w;
  always @(*) begin
    wait_grant = {SLICES{1'b0}};
    for (w = SLICES - 1; w >= 0; w = w - 1) begin
      if (fill_waiting[w]) begin
        wait_grant = {SLICES{1'b0}};
        wait_grant[w] = 1'b1;
      end
    end
  end

  assign grant = (arb_req != {SRC{1'b0}}) ? rr_grant :
      {wait_grant, {(SRC - SLICES) {1'b0}}};

  bl2_rr_arb #(
      .N(SRC)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (turn_req),
      .adv  (first_hs),
      .grant(turn_grant)
  );

  reg port_valid;
  reg [BL2_TAG_W-1:0] port_tag;
  reg [BL2_STAT_W-1:0] port_status;
  reg [BL2_BEAT_W-1:0] port_data;
  reg port_pair;
  integer i;
  always @(*) begin
    port_valid = 1'b0;
    port_tag = {BL2_TAG_W{1'b0}};
    port_status = {BL2_STAT_W{1'b0}};
    port_data = {BL2_BEAT_W{1'b0}};
    port_pair = 1'b0;
    for (i = 0; i < SRC; i = i + 1) begin
      if (pick[i]) begin
        port_valid = second_q ? head_second[i] : head_valid[i];
        port_tag = head_tag[i*BL2_TAG_W+:BL2_TAG_W];
        port_status = head_status[i*BL2_STAT_W+:BL2_STAT_W];
        port_data = second_q ? head_data1[i*BL2_BEAT_W+:BL2_BEAT_W] :
            head_data0[i*BL2_BEAT_W+:BL2_BEAT_W];
        port_pair = head_pair[i];
      end
    end
  end

  wire port_hs = port_valid & core_rsp_ready;
  assign first_hs = port_hs & ~second_q;
  assign done_hs  = port_hs & (second_q | ~port_pair);
  wire [SRC-1:0] done_src = done_hs ? pick : {SRC{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      second_q <= 1'b0;
      held_src_q <= {SRC{1'b0}};
    end else begin
      if (done_hs) second_q <= 1'b0;
      else if (first_hs & port_pair) second_q <= 1'b1;
      held_q <= ~done_hs & (held_q | port_valid);
      if (~held_q) held_src_q <= grant;
    end
  end

  assign core_rsp_valid = port_valid;
  assign core_rsp_tag = port_tag;
  assign core_rsp_status = port_status;
  assign core_rsp_beat = second_q;
  assign core_rsp_data = port_data;

  // OWN ANSWERS
  assign head_valid[SLICES+:2] = {spare_valid, err_valid};
  assign head_ready[SLICES+:2] = {spare_valid, err_valid};
  assign head_pair[SLICES+:2] = 2'b00;
  assign head_second[SLICES+:2] = 2'b00;
  assign head_tag[SLICES*BL2_TAG_W+:2*BL2_TAG_W] = {spare_tag, err_tag};
  assign head_status[SLICES*BL2_STAT_W+:2*BL2_STAT_W] = {ST_ERROR, err_status};
  assign head_data0[SLICES*BL2_BEAT_W+:2*BL2_BEAT_W] = {(2 * BL2_BEAT_W) {1'b0}};
  assign head_data1[SLICES*BL2_BEAT_W+:2*BL2_BEAT_W] = {(2 * BL2_BEAT_W) {1'b0}};
  assign err_pop = done_src[SLICES];
  assign spare_pop = done_src[SLICES+1];

  // TAG RETURN
  // Own ERROR answers go to requests that failed the checks and took no tag.
  assign tag_done_valid = done_hs & ~spare_pop & ~(err_pop & (err_status == ST_ERROR));
  assign tag_done_tag = port_tag;

  // SLICE SLOTS
  genvar s;
  genvar k;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_slice
      wire [BL2_STAT_W-1:0] in_status = rsp_status[s*BL2_STAT_W+:BL2_STAT_W];
      wire [BL2_LINE_W-1:0] in_line = rsp_line[s*BL2_LINE_W+:BL2_LINE_W];
      wire [BL2_LINE_W-1:0] probe_line = xi_line[s*BL2_LINE_W+:BL2_LINE_W];
      wire in_first = wr_valid[s] & ~rsp_beat[s];
      wire in_second = wr_valid[s] & rsp_beat[s];
      wire in_grant = (in_status == ST_GRANT_RO) | (in_status == ST_GRANT_EX) |
          (in_status == ST_POISON);

      reg [EGR_SLOTS-1:0] used;
      reg [EGR_SLOTS-1:0] pair;
      reg [EGR_SLOTS-1:0] second;
      reg [EGR_SLOTS-1:0] grant_line;
      reg [BL2_TAG_W-1:0] tag[0:EGR_SLOTS-1];
      reg [BL2_STAT_W-1:0] status[0:EGR_SLOTS-1];
      reg [BL2_LINE_W-1:0] line[0:EGR_SLOTS-1];
      reg [BL2_BEAT_W-1:0] data0[0:EGR_SLOTS-1];
      reg [BL2_BEAT_W-1:0] data1[0:EGR_SLOTS-1];
      reg [SLOT_W-1:0] wr_slot;
      reg [SLOT_W-1:0] rd_slot;
      reg free_q;
      wire leave = done_src[s];
      wire [EGR_SLOTS-1:0] hold_match;

      always @(posedge clk) begin
        if (in_first) begin
          tag[wr_slot] <= rsp_tag[s*BL2_TAG_W+:BL2_TAG_W];
          status[wr_slot] <= in_status;
          line[wr_slot] <= in_line;
          data0[wr_slot] <= rsp_data[s*BL2_BEAT_W+:BL2_BEAT_W];
        end
        if (in_second) data1[wr_slot] <= rsp_data[s*BL2_BEAT_W+:BL2_BEAT_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          used <= {EGR_SLOTS{1'b0}};
          pair <= {EGR_SLOTS{1'b0}};
          second <= {EGR_SLOTS{1'b0}};
          grant_line <= {EGR_SLOTS{1'b0}};
          wr_slot <= {SLOT_W{1'b0}};
          rd_slot <= {SLOT_W{1'b0}};
          free_q <= 1'b0;
        end else begin
          free_q <= leave;
          if (leave) begin
            used[rd_slot] <= 1'b0;
            second[rd_slot] <= 1'b0;
            rd_slot <= (rd_slot == SLOT_LAST) ? {SLOT_W{1'b0}} : rd_slot + 1'b1;
          end
          if (in_first) begin
            used[wr_slot] <= 1'b1;
            pair[wr_slot] <= ~rsp_last[s];
            grant_line[wr_slot] <= in_grant;
          end
          if (in_second) second[wr_slot] <= 1'b1;
          if (wr_valid[s] & rsp_last[s]) begin
            wr_slot <= (wr_slot == SLOT_LAST) ? {SLOT_W{1'b0}} : wr_slot + 1'b1;
          end
        end
      end

      // A grant still in a slot, or arriving now, holds back this slice's XI to the same line.
      for (k = 0; k < EGR_SLOTS; k = k + 1) begin : gen_hold
        assign hold_match[k] = used[k] & grant_line[k] & (line[k] == probe_line);
      end
      // FILL SLOT
      // One line per slice, written beat by beat as the slice receives it. The second beat
      // carries the final status, so a poisoned second beat still reaches the core as POISON.
      // The line is shown only once both beats are in, because the port sends a line's beats
      // back to back and keeps a shown beat stable. Fabric data can arrive before its entry is
      // written. It is then held until the slice releases it, which may happen in the cycle the
      // entry pass writes the directory, so the core's first beat and that write share a cycle.
      // A held line that the slice drops was never shown, and frees the slot as if taken.
      //
      // The tag, line and data of a beat are written from the slice's copy in the cycle after
      // the beat, by enables from the flags of the cycle before. The first beat's fields are
      // written while the slot was empty a cycle earlier and the second beat's data while the
      // slot had no second beat, so the last write is the beat's own. The port reads them from
      // the cycle after the second beat on, and the XI compares in the cycle after the first
      // beat take the copy's line.
      wire fill_beat = fill_first[s] | fill_second[s];
      wire fill_leave = done_src[FILL_SRC+s];
      reg fill_used;
      reg fill_has_second;
      reg fill_opened;
      reg fill_free_q;
      reg fill_used_q;
      reg fill_has_second_q;
      reg [BL2_TAG_W-1:0] fill_slot_tag;
      reg [BL2_STAT_W-1:0] fill_slot_status;
      reg [BL2_LINE_W-1:0] fill_slot_line;
      reg [BL2_BEAT_W-1:0] fill_data0;
      reg [BL2_BEAT_W-1:0] fill_data1;
      wire [BL2_LINE_W-1:0] fill_held_line = fill_used_q ? fill_slot_line :
          fill_line_q[s*BL2_LINE_W+:BL2_LINE_W];

      always @(posedge clk) begin
        if (!fill_used_q) begin
          fill_slot_tag <= fill_tag_q[s*BL2_TAG_W+:BL2_TAG_W];
          fill_slot_line <= fill_line_q[s*BL2_LINE_W+:BL2_LINE_W];
          fill_data0 <= fill_data_q[s*BL2_BEAT_W+:BL2_BEAT_W];
        end
        if (fill_beat) fill_slot_status <= fill_status[s*BL2_STAT_W+:BL2_STAT_W];
        if (!fill_has_second_q) fill_data1 <= fill_data_q[s*BL2_BEAT_W+:BL2_BEAT_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_used <= 1'b0;
          fill_has_second <= 1'b0;
          fill_opened <= 1'b0;
          fill_free_q <= 1'b0;
          fill_used_q <= 1'b0;
          fill_has_second_q <= 1'b0;
        end else begin
          fill_free_q <= fill_leave | fill_drop[s];
          fill_used_q <= fill_used;
          fill_has_second_q <= fill_has_second;
          if (fill_first[s]) fill_used <= 1'b1;
          if (fill_second[s]) fill_has_second <= 1'b1;
          if ((fill_beat & fill_open[s]) | fill_release[s]) fill_opened <= 1'b1;
          if (fill_leave | fill_drop[s]) begin
            fill_used <= 1'b0;
            fill_has_second <= 1'b0;
            fill_opened <= 1'b0;
          end
        end
      end

      assign head_valid[FILL_SRC+s] = fill_used & fill_has_second & (fill_opened | fill_release[s]);
      assign head_ready[FILL_SRC+s] = fill_used & fill_has_second & fill_opened;
      assign fill_waiting[s] = fill_used & fill_has_second & ~fill_opened;
      assign head_pair[FILL_SRC+s] = 1'b1;
      assign head_second[FILL_SRC+s] = fill_has_second;
      assign head_tag[(FILL_SRC+s)*BL2_TAG_W+:BL2_TAG_W] = fill_slot_tag;
      assign head_status[(FILL_SRC+s)*BL2_STAT_W+:BL2_STAT_W] = fill_slot_status;
      assign head_data0[(FILL_SRC+s)*BL2_BEAT_W+:BL2_BEAT_W] = fill_data0;
      assign head_data1[(FILL_SRC+s)*BL2_BEAT_W+:BL2_BEAT_W] = fill_data1;
      assign fill_free[s] = fill_free_q;
      // A line held for its entry pass does not hold the line slots back. That pass may wait in
      // the slice behind a response pass that needs a line slot of this core, and the line is
      // not yet granted, so no later grant of it can be in those slots. A grant that the slice
      // writes in the cycle of the entry report is seen by the port a cycle later, when the
      // registered open flag holds it.
      assign fill_busy[s] = fill_used & fill_opened;

      // XI HOLD
      // The take compares the offer with registered slot state and with a grant arriving from the
      // pipeline, whose two-beat flag stands for its status because that status waits for the
      // data check. Fill data arriving now comes too late in the cycle for the take, so a line
      // that takes the fill slot in the cycle of the take holds the output register at its port
      // instead.
      assign xi_hold[s] = (hold_match != {EGR_SLOTS{1'b0}}) |
          (in_first & ~rsp_last[s] & (in_line == probe_line)) |
          (fill_used & (fill_held_line == probe_line));
      assign xi_fill_hold[s] = fill_used & (fill_held_line == xi_port_line);

      assign head_valid[s] = used[rd_slot];
      assign head_ready[s] = used[rd_slot];
      assign head_pair[s] = pair[rd_slot];
      assign head_second[s] = second[rd_slot];
      assign head_tag[s*BL2_TAG_W+:BL2_TAG_W] = tag[rd_slot];
      assign head_status[s*BL2_STAT_W+:BL2_STAT_W] = status[rd_slot];
      assign head_data0[s*BL2_BEAT_W+:BL2_BEAT_W] = data0[rd_slot];
      assign head_data1[s*BL2_BEAT_W+:BL2_BEAT_W] = data1[rd_slot];
      assign rsp_free[s] = free_q;
    end
  endgenerate

endmodule
