// Request ingress of one core with legality checks, credits, per-slice queues and own answers
module bl2_cif_ingress #(
    parameter integer SLICES = 4,
    parameter [3:0] CORE_ID = 4'd0
) (
    clk,
    rst_n,
    req_valid,
    req_cmd,
    req_tag,
    req_addr,
    req_mask,
    req_data,
    fence,
    addr_lo,
    addr_hi,
    rsv_base,
    rsv_end,
    pf_ok,
    fch_valid,
    fch_cmd,
    fch_tag,
    fch_line,
    fch_pop,
    st_valid,
    st_cmd,
    st_tag,
    st_line,
    st_half,
    st_mask,
    st_data,
    st_next_stay,
    st_next_take,
    st_pop,
    crd_fetch,
    crd_store,
    err_valid,
    err_tag,
    err_status,
    err_pop,
    spare_valid,
    spare_tag,
    spare_pop,
    tag_done_valid,
    tag_done_tag,
    req_hold,
    evt_valid,
    evt_code,
    evt_addr,
    evt_syndrome
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_regs.vh"

  localparam integer SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam integer FCH_DEPTH = BL2_DEF_FETCH_CREDITS;
  localparam integer ST_DEPTH = BL2_DEF_STORE_CREDITS;
  localparam integer FCH_PTR_W = (FCH_DEPTH > 1) ? $clog2(FCH_DEPTH) : 1;
  localparam integer ST_PTR_W = (ST_DEPTH > 1) ? $clog2(ST_DEPTH) : 1;
  localparam integer CRD_MAX = (FCH_DEPTH > ST_DEPTH) ? FCH_DEPTH : ST_DEPTH;
  localparam integer CRD_W = $clog2(CRD_MAX + 1);
  localparam integer ST_ENTRY_W = BL2_BEAT_BYTES + BL2_BEAT_W;
  localparam integer ST_CTL_W = BL2_CMD_W + BL2_TAG_W + 1;
  localparam integer FCH_ENTRY_W = BL2_CMD_W + BL2_TAG_W + BL2_LINE_W;
  localparam integer TAGS = 1 << BL2_TAG_W;

  localparam integer ANSWER_DEPTH = SLICES * (FCH_DEPTH + ST_DEPTH);
  localparam integer ANSWER_CNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam integer ANSWER_W = BL2_TAG_W + BL2_STAT_W + SLICE_W + 1;
  localparam integer SPARE_DEPTH = 2;
  localparam integer SPARE_CNT_W = $clog2(SPARE_DEPTH + 1);
  localparam [31:0] FCH_DEPTH_WORD = FCH_DEPTH;
  localparam [31:0] ST_DEPTH_WORD = ST_DEPTH;
  localparam [31:0] FCH_LAST_WORD = FCH_DEPTH - 1;
  localparam [31:0] ST_LAST_WORD = ST_DEPTH - 1;
  localparam [FCH_PTR_W-1:0] FCH_PTR_LAST = FCH_LAST_WORD[FCH_PTR_W-1:0];
  localparam [ST_PTR_W-1:0] ST_PTR_LAST = ST_LAST_WORD[ST_PTR_W-1:0];
  localparam [CRD_W-1:0] FCH_CRD_INIT = FCH_DEPTH_WORD[CRD_W-1:0];
  localparam [CRD_W-1:0] ST_CRD_INIT = ST_DEPTH_WORD[CRD_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire req_valid;
  input wire [BL2_CMD_W-1:0] req_cmd;
  input wire [BL2_TAG_W-1:0] req_tag;
  input wire [BL2_PA_W-1:0] req_addr;
  input wire [BL2_BEAT_BYTES-1:0] req_mask;
  input wire [BL2_BEAT_W-1:0] req_data;
  input wire fence;
  input wire [BL2_LINE_W-1:0] addr_lo;
  input wire [BL2_LINE_W:0] addr_hi;
  input wire [BL2_LINE_W-1:0] rsv_base;
  input wire [BL2_LINE_W:0] rsv_end;
  input wire [SLICES-1:0] pf_ok;
  output wire [SLICES-1:0] fch_valid;
  output wire [SLICES*BL2_CMD_W-1:0] fch_cmd;
  output wire [SLICES*BL2_TAG_W-1:0] fch_tag;
  output wire [SLICES*BL2_LINE_W-1:0] fch_line;
  input wire [SLICES-1:0] fch_pop;
  output wire [SLICES-1:0] st_valid;
  output wire [SLICES*BL2_CMD_W-1:0] st_cmd;
  output wire [SLICES*BL2_TAG_W-1:0] st_tag;
  output wire [SLICES*BL2_LINE_W-1:0] st_line;
  output wire [SLICES-1:0] st_half;
  output wire [SLICES*BL2_BEAT_BYTES-1:0] st_mask;
  output wire [SLICES*BL2_BEAT_W-1:0] st_data;
  output wire [SLICES-1:0] st_next_stay;  // head valid next cycle if the head stays
  output wire [SLICES-1:0] st_next_take;  // head valid next cycle if the head is taken
  input wire [SLICES-1:0] st_pop;
  output wire [SLICES-1:0] crd_fetch;
  output wire [SLICES-1:0] crd_store;
  output wire err_valid;
  output wire [BL2_TAG_W-1:0] err_tag;
  output wire [BL2_STAT_W-1:0] err_status;
  input wire err_pop;
  output wire spare_valid;
  output wire [BL2_TAG_W-1:0] spare_tag;
  input wire spare_pop;
  input wire tag_done_valid;
  input wire [BL2_TAG_W-1:0] tag_done_tag;
  output wire req_hold;
  output reg evt_valid;
  output reg [7:0] evt_code;
  output reg [BL2_PA_W-1:0] evt_addr;
  output reg [15:0] evt_syndrome;

  // REQUEST DECODE
  wire [BL2_LINE_W-1:0] req_line = req_addr[BL2_PA_W-1:BL2_LINE_OFF_W];
  wire [SLICE_W-1:0] req_slice;
  wire cmd_defined = (req_cmd <= CMD_LAST);
  wire cmd_store = (req_cmd == CMD_STORE);
  wire class_store = (req_cmd == CMD_STORE) | (req_cmd == CMD_DEMOTE) | (req_cmd == CMD_UNTOUCH);

  generate
    if (SLICES > 1) begin : gen_slice_bits
      assign req_slice = req_addr[BL2_SLICE_LSB+:SLICE_W];
    end else begin : gen_one_slice
      assign req_slice = 1'b0;
    end
  endgenerate

  // CREDIT STATE
  wire [SLICES-1:0] fch_crd_left;
  wire [SLICES-1:0] st_crd_left;
  wire has_credit = class_store ? st_crd_left[req_slice] : fch_crd_left[req_slice];

  // OUTSTANDING TAGS
  // Slices match a response to its tracker by core and tag, so a request may not carry the
  // tag of one that is still outstanding. A tag is taken by every request that passes the
  // checks and given back when the core takes the last beat of its response.
  reg [TAGS-1:0] tag_busy_q;
  wire tag_reused = tag_busy_q[req_tag];

  // LEGALITY
  wire [BL2_LINE_W:0] req_line_wide = {1'b0, req_line};
  wire out_of_range = (req_line < addr_lo) | (req_line_wide >= addr_hi);
  wire in_reserved = (req_line >= rsv_base) & (req_line_wide < rsv_end);
  wire [BL2_BEAT_BYTES-1:0] below_start = ({{(BL2_BEAT_BYTES - 1) {1'b0}}, 1'b1} << req_addr[4:0]) -
      {{(BL2_BEAT_BYTES - 1) {1'b0}}, 1'b1};
  wire mask_empty = cmd_store & (req_mask == {BL2_BEAT_BYTES{1'b0}});
  wire mask_cross = cmd_store & ((req_mask & below_start) != {BL2_BEAT_BYTES{1'b0}});

  reg [7:0] bad_code;
  always @(*) begin
    if (!cmd_defined) bad_code = BL2_CIF_EVT_BAD_CMD;
    else if (!has_credit) bad_code = BL2_CIF_EVT_NO_CREDIT;
    else if (fence) bad_code = BL2_CIF_EVT_FENCED;
    else if (tag_reused) bad_code = BL2_CIF_EVT_TAG_BUSY;
    else if (out_of_range) bad_code = BL2_CIF_EVT_RANGE;
    else if (in_reserved) bad_code = BL2_CIF_EVT_RSV;
    else if (mask_empty) bad_code = BL2_CIF_EVT_EMPTY_MASK;
    else if (mask_cross) bad_code = BL2_CIF_EVT_CROSS;
    else bad_code = 8'd0;
  end

  wire illegal = req_valid & (bad_code != 8'd0);
  wire uses_credit = req_valid & cmd_defined & has_credit;
  wire pf_drop = req_valid & ~illegal & (req_cmd == CMD_PREFETCH) & ~pf_ok[req_slice];
  wire push_fetch = req_valid & ~illegal & ~pf_drop & ~class_store;
  wire push_store = req_valid & ~illegal & class_store;
  wire [TAGS-1:0] tag_take = (req_valid & ~illegal) ? ({{(TAGS - 1) {1'b0}}, 1'b1} << req_tag) :
      {TAGS{1'b0}};
  wire [TAGS-1:0] tag_give = tag_done_valid ? ({{(TAGS - 1) {1'b0}}, 1'b1} << tag_done_tag) :
      {TAGS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_busy_q <= {TAGS{1'b0}};
    else tag_busy_q <= (tag_busy_q & ~tag_give) | tag_take;
  end

  // OWN ANSWERS
  // An answer to a request that spent a credit keeps the credit until the core takes the
  // answer, which bounds its queue. Answers to requests that had no credit wait in a small
  // queue of their own, and the request channel is held while that queue is full.
  wire answer_push = uses_credit & (illegal | pf_drop);
  wire [BL2_STAT_W-1:0] answer_status = illegal ? ST_ERROR : ST_DROPPED;
  wire [ANSWER_W-1:0] answer_wdata = {req_tag, answer_status, req_slice, class_store};
  wire [ANSWER_W-1:0] answer_rdata;
  wire answer_empty;
  wire spare_push = illegal & ~uses_credit;
  wire spare_empty;
  wire spare_full;
  // Only the bound checker reads the answer queue's full flag, and nothing reads the counts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire answer_full;
  wire [ANSWER_CNT_W-1:0] answer_count;
  wire [SPARE_CNT_W-1:0] spare_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(ANSWER_DEPTH),
      .WIDTH(ANSWER_W)
  ) u_answer (
      .clk  (clk),
      .rst_n(rst_n),
      .push (answer_push),
      .wdata(answer_wdata),
      .pop  (err_pop),
      .rdata(answer_rdata),
      .full (answer_full),
      .empty(answer_empty),
      .count(answer_count)
  );

  bl2_fifo #(
      .DEPTH(SPARE_DEPTH),
      .WIDTH(BL2_TAG_W)
  ) u_spare (
      .clk  (clk),
      .rst_n(rst_n),
      .push (spare_push),
      .wdata(req_tag),
      .pop  (spare_pop),
      .rdata(spare_tag),
      .full (spare_full),
      .empty(spare_empty),
      .count(spare_count)
  );

  wire [SLICE_W-1:0] head_slice = answer_rdata[SLICE_W:1];
  wire head_store = answer_rdata[0];

  assign err_valid = ~answer_empty;
  assign err_tag = answer_rdata[ANSWER_W-1-:BL2_TAG_W];
  assign err_status = answer_rdata[SLICE_W+1+:BL2_STAT_W];
  assign spare_valid = ~spare_empty;
  assign req_hold = spare_full;

  // EVENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_code <= 8'd0;
      evt_addr <= {BL2_PA_W{1'b0}};
      evt_syndrome <= 16'd0;
    end else begin
      evt_valid <= illegal;
      if (illegal) begin
        evt_code <= bad_code;
        evt_addr <= req_addr;
        evt_syndrome <= 16'd0;
        evt_syndrome[BL2_CIF_SYN_CMD_LSB+:BL2_CMD_W] <= req_cmd;
        evt_syndrome[BL2_CIF_SYN_TAG_LSB+:BL2_TAG_W] <= req_tag;
        evt_syndrome[BL2_CIF_SYN_CORE_LSB+:4] <= CORE_ID;
      end
    end
  end

  // PER-SLICE QUEUES AND CREDITS
  genvar s;
  genvar e;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_slice
      localparam [SLICE_W-1:0] SLICE_NUM = s;
      wire here = (req_slice == SLICE_NUM);

      // store-class queue
      reg [ST_DEPTH-1:0] st_used;
      reg [ST_PTR_W-1:0] st_wr;
      reg [ST_PTR_W-1:0] st_rd;
      reg [ST_ENTRY_W-1:0] st_entry[0:ST_DEPTH-1];
      reg [ST_CTL_W-1:0] st_entry_ctl[0:ST_DEPTH-1];
      reg [BL2_LINE_W-1:0] st_entry_line[0:ST_DEPTH-1];
      wire st_push = push_store & here;
      wire st_take = st_pop[s] & st_used[st_rd];
      wire [ST_DEPTH-1:0] st_freed;

      for (e = 0; e < ST_DEPTH; e = e + 1) begin : gen_st_freed
        localparam [ST_PTR_W-1:0] SLOT_NUM = e;
        assign st_freed[e] = st_take & (st_rd == SLOT_NUM);
      end

      always @(posedge clk) begin
        if (st_push) begin
          st_entry[st_wr] <= {req_mask, req_data};
          st_entry_ctl[st_wr] <= {req_cmd, req_tag, req_addr[5]};
          st_entry_line[st_wr] <= req_line;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_used <= {ST_DEPTH{1'b0}};
          st_wr   <= {ST_PTR_W{1'b0}};
          st_rd   <= {ST_PTR_W{1'b0}};
        end else begin
          if (st_take) begin
            st_used[st_rd] <= 1'b0;
            st_rd <= (st_rd == ST_PTR_LAST) ? {ST_PTR_W{1'b0}} : st_rd + 1'b1;
          end
          if (st_push) begin
            st_used[st_wr] <= 1'b1;
            st_wr <= (st_wr == ST_PTR_LAST) ? {ST_PTR_W{1'b0}} : st_wr + 1'b1;
          end
        end
      end

      // store-class head
      // The fields that the slice's pass arbiter decides on are held in registers that are
      // loaded with the entry the read pointer names next cycle, because the select by the read
      // pointer itself is too slow in front of that arbiter. Only the beat goes through it.
      localparam integer ST_HEAD_W = ST_CTL_W + BL2_LINE_W;

      wire [ST_PTR_W-1:0] st_rd_step = (st_rd == ST_PTR_LAST) ? {ST_PTR_W{1'b0}} : st_rd + 1'b1;
      wire [ST_HEAD_W-1:0] st_in_head = {req_cmd, req_tag, req_addr[5], req_line};
      wire st_stay_push = st_push & (st_wr == st_rd);
      wire st_step_push = st_push & (st_wr == st_rd_step);
      wire st_stay_valid = st_used[st_rd] | st_stay_push;
      wire st_step_valid = (st_used[st_rd_step] & (st_rd_step != st_rd)) | st_step_push;
      reg st_head_valid_q;
      reg [ST_HEAD_W-1:0] st_head_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) st_head_valid_q <= 1'b0;
        else st_head_valid_q <= st_take ? st_step_valid : st_stay_valid;
      end

      assign st_next_stay[s] = st_stay_valid;
      assign st_next_take[s] = st_used[st_rd] ? st_step_valid : st_stay_valid;

      always @(posedge clk) begin
        if (st_take) begin
          st_head_q <= st_step_push ? st_in_head :
              {st_entry_ctl[st_rd_step], st_entry_line[st_rd_step]};
        end else begin
          st_head_q <= st_stay_push ? st_in_head : {st_entry_ctl[st_rd], st_entry_line[st_rd]};
        end
      end

      wire [ST_ENTRY_W-1:0] st_head = st_entry[st_rd];
      assign st_valid[s] = st_head_valid_q;
      assign st_data[s*BL2_BEAT_W+:BL2_BEAT_W] = st_head[BL2_BEAT_W-1:0];
      assign st_mask[s*BL2_BEAT_BYTES+:BL2_BEAT_BYTES] = st_head[BL2_BEAT_W+:BL2_BEAT_BYTES];
      assign {st_cmd[s*BL2_CMD_W+:BL2_CMD_W], st_tag[s*BL2_TAG_W+:BL2_TAG_W], st_half[s],
              st_line[s*BL2_LINE_W+:BL2_LINE_W]} = st_head_q;

      // fetch-class queue
      // Each fetch remembers which queued store-class slots of the same line are older than
      // it, and is not offered until every one of them has left.
      reg [FCH_DEPTH-1:0] fch_used;
      reg [FCH_PTR_W-1:0] fch_wr;
      reg [FCH_PTR_W-1:0] fch_rd;
      reg [FCH_ENTRY_W-1:0] fch_entry[0:FCH_DEPTH-1];
      reg [ST_DEPTH-1:0] fch_after[0:FCH_DEPTH-1];
      wire fch_push = push_fetch & here;
      wire fch_take = fch_pop[s] & fch_used[fch_rd];
      wire [ST_DEPTH-1:0] same_line_older;

      for (e = 0; e < ST_DEPTH; e = e + 1) begin : gen_older
        assign same_line_older[e] = st_used[e] & ~st_freed[e] & (st_entry_line[e] == req_line);
      end

      always @(posedge clk) begin
        if (fch_push) fch_entry[fch_wr] <= {req_cmd, req_tag, req_line};
      end

      integer f;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fch_used <= {FCH_DEPTH{1'b0}};
          fch_wr   <= {FCH_PTR_W{1'b0}};
          fch_rd   <= {FCH_PTR_W{1'b0}};
          for (f = 0; f < FCH_DEPTH; f = f + 1) fch_after[f] <= {ST_DEPTH{1'b0}};
        end else begin
          for (f = 0; f < FCH_DEPTH; f = f + 1) fch_after[f] <= fch_after[f] & ~st_freed;
          if (fch_take) begin
            fch_used[fch_rd] <= 1'b0;
            fch_rd <= (fch_rd == FCH_PTR_LAST) ? {FCH_PTR_W{1'b0}} : fch_rd + 1'b1;
          end
          if (fch_push) begin
            fch_used[fch_wr] <= 1'b1;
            fch_after[fch_wr] <= same_line_older;
            fch_wr <= (fch_wr == FCH_PTR_LAST) ? {FCH_PTR_W{1'b0}} : fch_wr + 1'b1;
          end
        end
      end

      // fetch-class head
      // The head is held in registers in the same way, and its valid flag already leaves out
      // the older stores that go this cycle.
      wire [FCH_PTR_W-1:0] fch_rd_step = (fch_rd == FCH_PTR_LAST) ? {FCH_PTR_W{1'b0}} :
          fch_rd + 1'b1;
      wire [FCH_ENTRY_W-1:0] fch_in_entry = {req_cmd, req_tag, req_line};
      wire fch_stay_push = fch_push & (fch_wr == fch_rd);
      wire fch_step_push = fch_push & (fch_wr == fch_rd_step);
      wire [ST_DEPTH-1:0] fch_stay_after = fch_stay_push ? same_line_older :
          (fch_after[fch_rd] & ~st_freed);
      wire [ST_DEPTH-1:0] fch_step_after = fch_step_push ? same_line_older :
          (fch_after[fch_rd_step] & ~st_freed);
      wire fch_stay_valid = (fch_used[fch_rd] | fch_stay_push) &
          (fch_stay_after == {ST_DEPTH{1'b0}});
      wire fch_step_valid = ((fch_used[fch_rd_step] & (fch_rd_step != fch_rd)) | fch_step_push) &
          (fch_step_after == {ST_DEPTH{1'b0}});
      reg fch_head_valid_q;
      reg [FCH_ENTRY_W-1:0] fch_head_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fch_head_valid_q <= 1'b0;
        else fch_head_valid_q <= fch_take ? fch_step_valid : fch_stay_valid;
      end

      always @(posedge clk) begin
        if (fch_take) fch_head_q <= fch_step_push ? fch_in_entry : fch_entry[fch_rd_step];
        else fch_head_q <= fch_stay_push ? fch_in_entry : fch_entry[fch_rd];
      end

      assign fch_valid[s] = fch_head_valid_q;
      assign {fch_cmd[s*BL2_CMD_W+:BL2_CMD_W], fch_tag[s*BL2_TAG_W+:BL2_TAG_W],
              fch_line[s*BL2_LINE_W+:BL2_LINE_W]} = fch_head_q;

      // credit count and return pulses
      // Two credits of one kind can come back in one cycle, one by a slice pop and one by an
      // own answer, so the surplus waits in a pending count and goes out a cycle later.
      wire own_back = err_pop & (head_slice == SLICE_NUM);
      wire fch_own = own_back & ~head_store;
      wire st_own = own_back & head_store;
      reg [CRD_W-1:0] fch_crd;
      reg [CRD_W-1:0] st_crd;
      reg [CRD_W-1:0] fch_pend;
      reg [CRD_W-1:0] st_pend;
      reg fch_pulse_q;
      reg st_pulse_q;
      wire fch_pulse = (fch_pend != {CRD_W{1'b0}}) | fch_take | fch_own;
      wire st_pulse = (st_pend != {CRD_W{1'b0}}) | st_take | st_own;
      wire fch_spend = uses_credit & here & ~class_store;
      wire st_spend = uses_credit & here & class_store;

      // The store take comes late from the slice's pass arbiter, so the store counts are formed
      // for both outcomes and the take picks one.
      wire st_pulse_kept = (st_pend != {CRD_W{1'b0}}) | st_own;
      wire [CRD_W-1:0] st_crd_spent = st_crd - {{(CRD_W - 1) {1'b0}}, st_spend};
      wire [CRD_W-1:0] st_crd_kept = st_crd_spent + {{(CRD_W - 1) {1'b0}}, st_pulse_kept};
      wire [CRD_W-1:0] st_crd_taken = st_crd_spent + {{(CRD_W - 1) {1'b0}}, 1'b1};
      wire [CRD_W-1:0] st_pend_owned = st_pend + {{(CRD_W - 1) {1'b0}}, st_own};
      wire [CRD_W-1:0] st_pend_kept = st_pend_owned - {{(CRD_W - 1) {1'b0}}, st_pulse_kept};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fch_crd <= FCH_CRD_INIT;
          st_crd <= ST_CRD_INIT;
          fch_pend <= {CRD_W{1'b0}};
          st_pend <= {CRD_W{1'b0}};
          fch_pulse_q <= 1'b0;
          st_pulse_q <= 1'b0;
        end else begin
          fch_crd <= fch_crd - {{(CRD_W - 1) {1'b0}}, fch_spend} +
              {{(CRD_W - 1) {1'b0}}, fch_pulse};
          st_crd <= st_take ? st_crd_taken : st_crd_kept;
          fch_pend <= fch_pend + {{(CRD_W - 1) {1'b0}}, fch_take} +
              {{(CRD_W - 1) {1'b0}}, fch_own} -
              {{(CRD_W - 1) {1'b0}}, fch_pulse};
          st_pend <= st_take ? st_pend_owned : st_pend_kept;
          fch_pulse_q <= fch_pulse;
          st_pulse_q <= st_pulse;
        end
      end

      assign fch_crd_left[s] = (fch_crd != {CRD_W{1'b0}});
      assign st_crd_left[s] = (st_crd != {CRD_W{1'b0}});
      assign crd_fetch[s] = fch_pulse_q;
      assign crd_store[s] = st_pulse_q;
    end
  endgenerate

endmodule
