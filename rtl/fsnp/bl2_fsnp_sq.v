// Snoop queue of one link, with the broadcasts of that link aborted ahead of their snoop
module bl2_fsnp_sq #(
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer DEPTH = 24
) (
    clk,
    rst_n,
    link_up,
    push,
    wdata,
    pop,
    abort_valid,
    abort_rtag,
    abort_seq,
    head,
    head_aborted,
    full,
    empty,
    count
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer ENTRY_W = FB_RTAG_W + FB_SEQ_W + 3 + 4 + BL2_LINE_W;
  localparam integer TAG_W = BL2_TRK_ID_W;  // tracker field of the rtag
  localparam integer TAGS = LFC_TRK + IO_TRK;  // requester tags of one die and slice
  localparam integer UPPER_W = FB_RTAG_W - TAG_W;  // die and slice fields of the rtag
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_WORD[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire link_up;
  input wire push;
  input wire [ENTRY_W-1:0] wdata;
  input wire pop;
  input wire abort_valid;  // ABORT answered for a broadcast of this link that no tracker holds
  input wire [FB_RTAG_W-1:0] abort_rtag;
  input wire [FB_SEQ_W-1:0] abort_seq;
  output wire [ENTRY_W-1:0] head;
  output reg head_aborted;  // the head is the remembered broadcast of its rtag or an older one
  output wire full;
  output wire empty;
  output wire [CNT_W-1:0] count;

  integer i;

  // Entry i holds the tag of requester tracker i, whose I/O trackers are numbered from
  // BL2_IO_TRK_BASE in the tag.
  function [TAG_W-1:0] tag_of;
    input integer index;
    begin
      if (index < LFC_TRK) tag_of = index[TAG_W-1:0];
      else tag_of = BL2_IO_TRK_BASE[TAG_W-1:0] + index[TAG_W-1:0] - LFC_TRK[TAG_W-1:0];
    end
  endfunction

  // STORAGE
  reg [ENTRY_W-1:0] entry[0:DEPTH-1];
  reg [ENTRY_W-1:0] head_q;
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [CNT_W-1:0] count_q;

  // The intake never pushes into a full queue, so the write enable does not wait for the pop,
  // which comes late from the pipeline arbiter.
  wire do_pop = pop & (count_q != {CNT_W{1'b0}});
  wire do_push = push & (count_q != CNT_FULL);
  wire [PTR_W-1:0] rd_after = (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;

  always @(posedge clk) begin
    if (do_push) entry[wr_ptr] <= wdata;
  end

  // POINTERS AND COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (do_push) wr_ptr <= (wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      if (do_pop) rd_ptr <= rd_after;
      if (do_push & ~do_pop) count_q <= count_q + 1'b1;
      else if (do_pop & ~do_push) count_q <= count_q - 1'b1;
    end
  end

  // HEAD
  // The head is kept in a register. Its next value with a pop and without one are formed apart
  // from the pop, which comes late from the pipeline arbiter, and the pop picks one at the end.
  wire [ENTRY_W-1:0] pop_head = (push && (wr_ptr == rd_after)) ? wdata : entry[rd_after];
  wire [ENTRY_W-1:0] stay_head = (push && (count_q == {CNT_W{1'b0}})) ? wdata : head_q;

  always @(posedge clk) begin
    head_q <= do_pop ? pop_head : stay_head;
  end

  assign head = head_q;
  assign full = (count_q == CNT_FULL);
  assign empty = (count_q == {CNT_W{1'b0}});
  assign count = count_q;

  // ABORTED BROADCASTS
  // One entry per requester tag of the die on this link, none for a tag outside that range. A newer ABORT overwrites the entry, and
  // taking a snoop of the tag clears it unless that snoop is older than the one remembered.
  reg [TAGS-1:0] memo_valid_q;
  reg [UPPER_W-1:0] memo_upper_q[0:TAGS-1];
  reg [FB_SEQ_W-1:0] memo_seq_q[0:TAGS-1];

  wire [TAG_W-1:0] abort_tag = abort_rtag[TAG_W-1:0];
  wire [TAG_W-1:0] head_tag = head_q[ENTRY_W-FB_RTAG_W+:TAG_W];
  reg head_older;  // the head is older than the remembered broadcast of its rtag
  wire take = do_pop && link_up && !head_older;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memo_valid_q <= {TAGS{1'b0}};
      for (i = 0; i < TAGS; i = i + 1) begin
        memo_upper_q[i] <= {UPPER_W{1'b0}};
        memo_seq_q[i] <= {FB_SEQ_W{1'b0}};
      end
    end else begin
      for (i = 0; i < TAGS; i = i + 1) begin
        if (!link_up) begin
          memo_valid_q[i] <= 1'b0;
        end else if (abort_valid && (abort_tag == tag_of(i))) begin
          memo_valid_q[i] <= 1'b1;
          memo_upper_q[i] <= abort_rtag[FB_RTAG_W-1-:UPPER_W];
          memo_seq_q[i] <= abort_seq;
        end else if (take && (head_tag == tag_of(i))) begin
          memo_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // HEAD ABORTED FLAG
  // The flags are registered with the head. A head that stays keeps its flags, changed only by an
  // ABORT of its own tag this cycle or by the link going down. The memo is read once, for the
  // entry a pop would bring to the head or for the entry pushed into an empty queue, so the pop,
  // which comes late from the pipeline arbiter, only picks between the two results at the end.
  // Only a pop can meet the clear of a taken head.
  function tag_kept;
    input [TAG_W-1:0] tag;
    integer t;
    begin
      tag_kept = 1'b0;
      for (t = 0; t < TAGS; t = t + 1) begin
        if (tag == tag_of(t)) tag_kept = 1'b1;
      end
    end
  endfunction

  // head that stays
  wire [UPPER_W-1:0] head_upper = head_q[ENTRY_W-1-:UPPER_W];
  wire [FB_SEQ_W-1:0] head_seq = head_q[ENTRY_W-FB_RTAG_W-1-:FB_SEQ_W];
  wire head_abort_here = abort_valid && (abort_tag == head_tag);
  wire [FB_SEQ_W-1:0] head_abort_behind = abort_seq - head_seq;
  wire head_abort_match = link_up && (abort_rtag[FB_RTAG_W-1-:UPPER_W] == head_upper) &&
      !head_abort_behind[FB_SEQ_W-1];
  wire head_abort_older = head_abort_match && (head_abort_behind != {FB_SEQ_W{1'b0}});
  wire head_memo = link_up && tag_kept(head_tag);
  wire stay_aborted = head_abort_here ? head_abort_match : (head_memo && head_aborted);
  wire stay_older = head_abort_here ? head_abort_older : (head_memo && head_older);

  // head from the entries or the push
  wire fresh = push && (count_q == {CNT_W{1'b0}});
  localparam integer KEY_W = FB_RTAG_W + FB_SEQ_W;
  wire [KEY_W-1:0] next_key = (push && ((count_q == {CNT_W{1'b0}}) || (wr_ptr == rd_after))) ?
      wdata[ENTRY_W-1-:KEY_W] : entry[rd_after][ENTRY_W-1-:KEY_W];
  wire [TAG_W-1:0] next_tag = next_key[FB_SEQ_W+:TAG_W];
  wire [UPPER_W-1:0] next_upper = next_key[KEY_W-1-:UPPER_W];
  wire [FB_SEQ_W-1:0] next_seq = next_key[FB_SEQ_W-1:0];
  reg memo_valid;
  reg [UPPER_W-1:0] memo_upper;
  reg [FB_SEQ_W-1:0] memo_seq;
  integer k;

  always @* begin
    memo_valid = 1'b0;
    memo_upper = {UPPER_W{1'b0}};
    memo_seq = {FB_SEQ_W{1'b0}};
    for (k = 0; k < TAGS; k = k + 1) begin
      if (next_tag == tag_of(k)) begin
        memo_valid = memo_valid_q[k];
        memo_upper = memo_upper_q[k];
        memo_seq = memo_seq_q[k];
      end
    end
  end

  // A request aborted twice before its first snoop leaves the queue leaves the second
  // attempt here, so the attempts up to 127 before it are dropped too. The ABORT of this
  // cycle comes late from the tracker compare, so the remembered entry and the ABORT are
  // each compared with the candidate apart, and the ABORT only picks one at the end.
  wire [FB_SEQ_W-1:0] memo_behind = memo_seq - next_seq;
  wire memo_match = link_up && memo_valid && (memo_upper == next_upper) && !memo_behind[FB_SEQ_W-1];
  wire memo_older = memo_match && (memo_behind != {FB_SEQ_W{1'b0}});
  wire memo_cleared = link_up && !head_older && (head_tag == next_tag);

  wire abort_here = abort_valid && (abort_tag == next_tag);
  wire [FB_SEQ_W-1:0] abort_behind = abort_seq - next_seq;
  wire abort_match = link_up && (abort_rtag[FB_RTAG_W-1-:UPPER_W] == next_upper) &&
      !abort_behind[FB_SEQ_W-1];
  wire abort_older = abort_match && (abort_behind != {FB_SEQ_W{1'b0}});

  wire fresh_aborted = abort_here ? abort_match : memo_match;
  wire fresh_older = abort_here ? abort_older : memo_older;
  wire pop_aborted = abort_here ? abort_match : (memo_match && !memo_cleared);
  wire pop_older = abort_here ? abort_older : (memo_older && !memo_cleared);

  // pick
  wire hold_aborted = fresh ? fresh_aborted : stay_aborted;
  wire hold_older = fresh ? fresh_older : stay_older;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_aborted <= 1'b0;
      head_older <= 1'b0;
    end else begin
      head_aborted <= do_pop ? pop_aborted : hold_aborted;
      head_older <= do_pop ? pop_older : hold_older;
    end
  end

endmodule
