// Per-address linked lists of the local fetch trackers
module bl2_lfc_list #(
    parameter integer LFC_TRK = 48
) (
    clk,
    rst_n,
    trk_valid,
    trk_line,
    trk_done,
    done_early,
    done_late,
    late_mask,
    link,
    link_trk,
    link_line,
    link_head,
    link_head_stay,
    link_head_leave,
    promote_stay,
    promote_leave,
    next_valid,
    next_trk
);

  `include "bl2_defs.vh"

  localparam integer TRK_W = $clog2(LFC_TRK);

  input wire clk;
  input wire rst_n;
  input wire [LFC_TRK-1:0] trk_valid;
  input wire [LFC_TRK*BL2_LINE_W-1:0] trk_line;
  input wire [LFC_TRK-1:0] trk_done;  // completes this cycle
  input wire [LFC_TRK-1:0] done_early;  // the part of trk_done known early in the cycle
  input wire done_late;  // the rest of trk_done, which can only be the tracker in late_mask
  input wire [LFC_TRK-1:0] late_mask;
  input wire link;
  input wire [TRK_W-1:0] link_trk;
  input wire [BL2_LINE_W-1:0] link_line;
  output wire link_head;
  output wire link_head_stay;  // head if the late leaver stays
  output wire link_head_leave;  // head if it leaves
  output wire [LFC_TRK-1:0] promote_stay;
  output wire [LFC_TRK-1:0] promote_leave;
  output wire [LFC_TRK-1:0] next_valid;
  output wire [LFC_TRK*TRK_W-1:0] next_trk;

  reg [LFC_TRK-1:0] next_valid_q;
  wire [LFC_TRK-1:0] link_tail;
  reg [TRK_W-1:0] next_trk_q[0:LFC_TRK-1];

  // TAIL COMPARE
  // A tail that completes in the linking cycle is skipped, and the new tracker
  // becomes head instead of waiting behind a tracker that is gone. A tail that leaves at the
  // grant of its bank write is known only late in the cycle, so it enters the head decision
  // last, through the one tracker it can be.
  genvar index;
  generate
    for (index = 0; index < LFC_TRK; index = index + 1) begin : g_tail
      localparam [TRK_W-1:0] SELF = index;
      assign link_tail[index] = link && trk_valid[index] && !done_early[index] &&
          !next_valid_q[index] && (link_trk != SELF) &&
          (trk_line[index*BL2_LINE_W+:BL2_LINE_W] == link_line);
    end
  endgenerate

  wire other_tail = ((link_tail & ~late_mask) != {LFC_TRK{1'b0}});
  wire late_tail = ((link_tail & late_mask) != {LFC_TRK{1'b0}});
  assign link_head_stay = !other_tail && !late_tail;
  assign link_head_leave = !other_tail;
  assign link_head = done_late ? link_head_leave : link_head_stay;

  // SUCCESSION
  // The successor of the late leaver is decoded ahead of its leave.
  reg [LFC_TRK-1:0] promote_c;
  reg [LFC_TRK-1:0] late_next;
  integer from;

  always @(*) begin
    promote_c = {LFC_TRK{1'b0}};
    for (from = 0; from < LFC_TRK; from = from + 1) begin
      if (done_early[from] && next_valid_q[from]) promote_c[next_trk_q[from]] = 1'b1;
    end
    late_next = {LFC_TRK{1'b0}};
    for (from = 0; from < LFC_TRK; from = from + 1) begin
      if (late_mask[from] && next_valid_q[from]) late_next[next_trk_q[from]] = 1'b1;
    end
  end

  assign promote_stay = promote_c;
  assign promote_leave = promote_c | late_next;

  // LINKS
  // A link is written whether or not its tail leaves late in the same cycle, because it is read
  // only while the valid bit stands, and so the late leave reaches the valid bit alone.
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= {LFC_TRK{1'b0}};
      for (slot = 0; slot < LFC_TRK; slot = slot + 1) next_trk_q[slot] <= {TRK_W{1'b0}};
    end else begin
      for (slot = 0; slot < LFC_TRK; slot = slot + 1) begin
        if (trk_done[slot]) next_valid_q[slot] <= 1'b0;
        else if (link_tail[slot]) next_valid_q[slot] <= 1'b1;
        if (link_tail[slot]) next_trk_q[slot] <= link_trk;
      end
    end
  end

  generate
    for (index = 0; index < LFC_TRK; index = index + 1) begin : g_export
      assign next_trk[index*TRK_W+:TRK_W] = next_trk_q[index];
    end
  endgenerate

  assign next_valid = next_valid_q;

endmodule
