// Head flags of one link queue against a memo read of each candidate head
module bl2_fsnp_sq_chk #(
    parameter integer ENTRY_W = 69,
    parameter integer CNT_W = 5,
    parameter integer TAGS = 56,
    parameter integer LFC_TRK = 48,
    parameter integer UPPER_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire do_pop,
    input wire [CNT_W-1:0] count_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ENTRY_W-1:0] stay_head,
    input wire [ENTRY_W-1:0] pop_head,
    input wire [ENTRY_W-1:0] head_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire head_aborted,
    input wire head_older,
    input wire abort_valid,
    input wire [9:0] abort_rtag,
    input wire [7:0] abort_seq,
    input wire [TAGS-1:0] memo_valid_q,
    input wire [UPPER_W-1:0] memo_upper_q[0:TAGS-1],
    input wire [7:0] memo_seq_q[0:TAGS-1]
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"

  localparam integer TAG_W = FB_RTAG_W - UPPER_W;

  function automatic logic [TAG_W-1:0] tag_of(input int index);
    if (index < LFC_TRK) return TAG_W'(index);
    return TAG_W'(BL2_IO_TRK_BASE + index - LFC_TRK);
  endfunction

  // The flags as the queue formed them before its memo was read once: each candidate head is
  // looked up with this cycle's ABORT passed through, and the pop picks.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] flags_of(input logic [ENTRY_W-1:0] cand, input logic clear);
    logic [FB_RTAG_W-1:0] rtag;
    logic [FB_SEQ_W-1:0] seq;
    logic valid;
    logic [UPPER_W-1:0] upper;
    logic [FB_SEQ_W-1:0] memo_seq;
    logic [FB_SEQ_W-1:0] behind;
    logic match;
    rtag = cand[ENTRY_W-1-:FB_RTAG_W];
    seq = cand[ENTRY_W-FB_RTAG_W-1-:FB_SEQ_W];
    valid = 1'b0;
    upper = '0;
    memo_seq = '0;
    for (int k = 0; k < TAGS; k++) begin
      if (rtag[TAG_W-1:0] == tag_of(k)) begin
        valid = memo_valid_q[k];
        upper = memo_upper_q[k];
        memo_seq = memo_seq_q[k];
      end
    end
    if (abort_valid && (abort_rtag[TAG_W-1:0] == rtag[TAG_W-1:0])) begin
      behind = abort_seq - seq;
      match = link_up && (abort_rtag[FB_RTAG_W-1-:UPPER_W] == rtag[FB_RTAG_W-1-:UPPER_W]) &&
          !behind[FB_SEQ_W-1];
    end else begin
      behind = memo_seq - seq;
      match = link_up && valid && !(clear && (head_q[ENTRY_W-FB_RTAG_W+:TAG_W] == rtag[TAG_W-1:0])) &&
          (upper == rtag[FB_RTAG_W-1-:UPPER_W]) && !behind[FB_SEQ_W-1];
    end
    return {match, match && (behind != '0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] expect_flags;

  always_comb begin
    if (do_pop) expect_flags = flags_of(pop_head, link_up && !head_older);
    else expect_flags = flags_of(stay_head, 1'b0);
  end

  a_head_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (count_q != '0) |-> {head_aborted, head_older} == $past(expect_flags))
  else $error("bl2_fsnp_sq: head flags aborted %b older %b, a read of the memo gave %b", head_aborted,
              head_older, $past(expect_flags));

endmodule

bind bl2_fsnp_sq bl2_fsnp_sq_chk #(
    .ENTRY_W(ENTRY_W),
    .CNT_W(CNT_W),
    .TAGS(TAGS),
    .LFC_TRK(LFC_TRK),
    .UPPER_W(UPPER_W)
) u_bl2_fsnp_sq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .do_pop(do_pop),
    .count_q(count_q),
    .stay_head(stay_head),
    .pop_head(pop_head),
    .head_q(head_q),
    .head_aborted(head_aborted),
    .head_older(head_older),
    .abort_valid(abort_valid),
    .abort_rtag(abort_rtag),
    .abort_seq(abort_seq),
    .memo_valid_q(memo_valid_q),
    .memo_upper_q(memo_upper_q),
    .memo_seq_q(memo_seq_q)
);
