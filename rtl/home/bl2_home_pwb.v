// Posted write buffer of the die memory master, with its AXI write channels
module bl2_home_pwb #(
    parameter integer SLICES = 4,
    parameter integer PWB_LINES = 48
) (
    clk,
    rst_n,
    home_mwr_valid,
    home_mwr_ready,
    home_mwr_id,
    home_mwr_line,
    home_mwr_beat,
    home_mwr_data,
    home_mwr_poison,
    home_mwr_done_valid,
    home_mwr_done_id,
    pwb_cmp_line,
    pwb_cmp_hit,
    pwb_cmp_idx,
    pwb_fwd_take,
    pwb_fwd_re,
    pwb_fwd_idx,
    pwb_fwd_beat,
    pwb_fwd_done,
    pwb_fwd_rdata,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    pwb_done_ok,
    pwb_done_fail,
    pwb_done_line,
    pwb_tick,
    pwb_evt_block,
    pwb_evt_valid,
    pwb_evt_code,
    pwb_evt_addr,
    pwb_evt_syndrome
);

`include "bl2_defs.vh"
`include "bl2_regs.vh"

  localparam integer LID_W = BL2_AXIM_ID_W - BL2_SLICE_IDX_W;
  localparam integer SEL_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam integer PWB = PWB_LINES;
  localparam integer PWB_W = $clog2(PWB_LINES);
  localparam integer PWB_IDX = 1 << PWB_W;
  localparam integer PWB_RAM_DEPTH = 2 * PWB_LINES;
  localparam [31:0] PWB_LAST_WORD = PWB_LINES - 1;
  localparam [PWB_W-1:0] PWB_LAST = PWB_LAST_WORD[PWB_W-1:0];
  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer ID_W = BL2_AXIM_ID_W;

  localparam [1:0] AXI_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [7:0] AXI_LEN_2 = 8'd1;

  input wire clk;
  input wire rst_n;
  input wire [SLICES-1:0] home_mwr_valid;
  output wire [SLICES-1:0] home_mwr_ready;
  input wire [SLICES*LID_W-1:0] home_mwr_id;
  input wire [SLICES*LINE_W-1:0] home_mwr_line;
  input wire [SLICES-1:0] home_mwr_beat;
  input wire [SLICES*BEAT_W-1:0] home_mwr_data;
  input wire [SLICES-1:0] home_mwr_poison;
  output reg [SLICES-1:0] home_mwr_done_valid;
  output reg [SLICES*LID_W-1:0] home_mwr_done_id;
  input wire [LINE_W-1:0] pwb_cmp_line;
  output reg pwb_cmp_hit;
  output reg [PWB_W-1:0] pwb_cmp_idx;
  input wire pwb_fwd_take;  // the compare result is taken for a forward
  input wire pwb_fwd_re;
  input wire [PWB_W-1:0] pwb_fwd_idx;
  input wire pwb_fwd_beat;
  input wire pwb_fwd_done;  // last forward read of the entry
  output wire [BEAT_W:0] pwb_fwd_rdata;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [ID_W-1:0] m_axi_awid;
  output wire [BL2_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [BL2_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [BL2_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire [BL2_AXI_USER_W-1:0] m_axi_wuser;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output wire pwb_done_ok;  // memory took a buffered line
  output wire pwb_done_fail;  // memory refused the newest copy of a line twice
  output wire [LINE_W-1:0] pwb_done_line;
  input wire pwb_tick;  // one step of TO_MEM, a quarter of it
  input wire pwb_evt_block;
  output wire pwb_evt_valid;
  output wire [7:0] pwb_evt_code;
  output wire [BL2_PA_W-1:0] pwb_evt_addr;
  output wire [15:0] pwb_evt_syndrome;

  integer i;
  genvar gi;

  // WRITE BUFFER ENTRY STATE
  // The entry views are padded to a power of two, so that an index read from the response
  // channel can never select past their end.
  wire [PWB-1:0] pwb_alloc;
  wire [PWB_IDX-1:0] pwb_full;  // newest copy of its line, matched by reads and writes
  wire [PWB_IDX-1:0] pwb_issued;
  wire [PWB_IDX-1:0] pwb_blk;
  wire [PWB_IDX-1:0] pwb_retried;
  wire [PWB_IDX*PWB_W-1:0] pwb_blk_idx;
  wire [PWB_IDX*LINE_W-1:0] pwb_line;
  wire [PWB-1:0] pwb_late;  // sent, TO_MEM expired, event not yet logged

  generate
    if (PWB_IDX > PWB) begin : g_pad
      assign pwb_full[PWB_IDX-1:PWB] = {(PWB_IDX - PWB) {1'b0}};
      assign pwb_issued[PWB_IDX-1:PWB] = {(PWB_IDX - PWB) {1'b0}};
      assign pwb_blk[PWB_IDX-1:PWB] = {(PWB_IDX - PWB) {1'b0}};
      assign pwb_retried[PWB_IDX-1:PWB] = {(PWB_IDX - PWB) {1'b0}};
      assign pwb_blk_idx[PWB_IDX*PWB_W-1:PWB*PWB_W] = {(PWB_IDX - PWB) * PWB_W{1'b0}};
      assign pwb_line[PWB_IDX*LINE_W-1:PWB*LINE_W] = {(PWB_IDX - PWB) * LINE_W{1'b0}};
    end
  endgenerate

  // COMPARE FOR READS
  reg [PWB-1:0] a_match;

  always @* begin
    pwb_cmp_hit = 1'b0;
    pwb_cmp_idx = {PWB_W{1'b0}};
    for (i = 0; i < PWB; i = i + 1) begin
      a_match[i] = pwb_full[i] && (pwb_line[i*LINE_W+:LINE_W] == pwb_cmp_line);
      if (a_match[i]) begin
        pwb_cmp_hit = 1'b1;
        pwb_cmp_idx = i[PWB_W-1:0];
      end
    end
  end

  // WRITE ACCEPT
  // A slice is locked in from beat 0 until its beat 1, so a line's two beats land back to back.
  reg [SLICES-1:0] wr_req;
  wire [SLICES-1:0] wr_grant;
  reg [SEL_W-1:0] wr_sel;
  reg lock_q;
  reg [SEL_W-1:0] lock_sel_q;
  reg [PWB_W-1:0] lock_idx_q;
  reg [LID_W-1:0] lock_id_q;
  reg lock_old_hit_q;
  reg [PWB_W-1:0] lock_old_idx_q;
  reg nf_valid_q;
  reg [PWB_W-1:0] nf_idx_q;
  wire w0_fire = !lock_q && nf_valid_q && (wr_grant != {SLICES{1'b0}});
  wire w1_fire = lock_q && home_mwr_valid[lock_sel_q];
  wire [LINE_W-1:0] w0_line = home_mwr_line[wr_sel*LINE_W+:LINE_W];
  reg [PWB-1:0] w0_match;
  reg w0_hit;
  reg [PWB_W-1:0] w0_hit_idx;

  always @* begin
    for (i = 0; i < SLICES; i = i + 1) begin
      wr_req[i] = home_mwr_valid[i] && !home_mwr_beat[i];
    end
    wr_sel = {SEL_W{1'b0}};
    for (i = 0; i < SLICES; i = i + 1) begin
      if (wr_grant[i]) wr_sel = i[SEL_W-1:0];
    end
    w0_hit = 1'b0;
    w0_hit_idx = {PWB_W{1'b0}};
    for (i = 0; i < PWB; i = i + 1) begin
      w0_match[i] = pwb_full[i] && (pwb_line[i*LINE_W+:LINE_W] == w0_line);
      if (w0_match[i]) begin
        w0_hit = 1'b1;
        w0_hit_idx = i[PWB_W-1:0];
      end
    end
  end

  bl2_rr_arb #(
      .N(SLICES)
  ) u_wr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wr_req),
      .adv(w0_fire),
      .grant(wr_grant)
  );

  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_wr_ready
      assign home_mwr_ready[gs] = lock_q ? (lock_sel_q == gs) : (wr_grant[gs] && nf_valid_q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_sel_q <= {SEL_W{1'b0}};
      lock_idx_q <= {PWB_W{1'b0}};
      lock_id_q <= {LID_W{1'b0}};
      lock_old_hit_q <= 1'b0;
      lock_old_idx_q <= {PWB_W{1'b0}};
      home_mwr_done_valid <= {SLICES{1'b0}};
      home_mwr_done_id <= {SLICES * LID_W{1'b0}};
    end else begin
      if (w0_fire) begin
        lock_q <= 1'b1;
        lock_sel_q <= wr_sel;
        lock_idx_q <= nf_idx_q;
        lock_id_q <= home_mwr_id[wr_sel*LID_W+:LID_W];
        lock_old_hit_q <= w0_hit;
        lock_old_idx_q <= w0_hit_idx;
      end else if (w1_fire) begin
        lock_q <= 1'b0;
      end
      for (i = 0; i < SLICES; i = i + 1) begin
        home_mwr_done_valid[i] <= w1_fire && (lock_sel_q == i[SEL_W-1:0]);
        if (w1_fire && (lock_sel_q == i[SEL_W-1:0])) home_mwr_done_id[i*LID_W+:LID_W] <= lock_id_q;
      end
    end
  end

  // NEXT FREE ENTRY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nf_valid_q <= 1'b0;
      nf_idx_q <= {PWB_W{1'b0}};
    end else begin
      nf_valid_q <= 1'b0;
      for (i = PWB - 1; i >= 0; i = i - 1) begin
        if (!pwb_alloc[i]) begin
          nf_valid_q <= 1'b1;
          nf_idx_q <= i[PWB_W-1:0];
        end
      end
    end
  end

  // BUFFER DATA
  // Two copies take every write, one read by the W channel and one by read forwarding.
  wire ram_we = w0_fire || w1_fire;
  wire [PWB_W:0] ram_waddr = w0_fire ? {nf_idx_q, 1'b0} : {lock_idx_q, 1'b1};
  wire [SEL_W-1:0] ram_wsel = w0_fire ? wr_sel : lock_sel_q;
  wire [BEAT_W:0] ram_wdata = {home_mwr_poison[ram_wsel], home_mwr_data[ram_wsel*BEAT_W+:BEAT_W]};
  wire w_ram_re;
  wire [PWB_W:0] w_ram_raddr;
  wire [BEAT_W:0] w_ram_rdata;

  bl2_ram_1r1w #(
      .DEPTH(PWB_RAM_DEPTH),
      .WIDTH(BEAT_W + 1)
  ) u_pwb_wdata (
      .clk(clk),
      .re(w_ram_re),
      .raddr(w_ram_raddr),
      .rdata(w_ram_rdata),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  bl2_ram_1r1w #(
      .DEPTH(PWB_RAM_DEPTH),
      .WIDTH(BEAT_W + 1)
  ) u_pwb_fdata (
      .clk(clk),
      .re(pwb_fwd_re),
      .raddr({pwb_fwd_idx, pwb_fwd_beat}),
      .rdata(pwb_fwd_rdata),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // WRITE COMPLETION AND REPLACEMENT
  // A newer write of a buffered line takes a new entry. An older copy not yet sent is dropped,
  // and one already sent stays until its response while the new copy waits, because AXI keeps
  // no order between writes of different IDs. The older copy is not picked while the newer one
  // is being written, which keeps the pick out of the replacement path for timing.
  wire pick_fire;
  wire [PWB_W-1:0] pick_idx;
  reg b_q_valid;
  reg [ID_W-1:0] b_q_id;
  reg [1:0] b_q_resp;
  wire b_proc;
  wire [PWB_W-1:0] b_idx = b_q_id[PWB_W-1:0];
  wire b_bad = ((b_q_id >> PWB_W) != {ID_W{1'b0}}) || (b_idx > PWB_LAST) || !pwb_issued[b_idx];
  wire old_live = lock_old_hit_q && pwb_full[lock_old_idx_q];
  wire old_held = lock_q && lock_old_hit_q;

  // A refused write is sent once more while it is still the newest copy of its line. A copy
  // that a newer write of the line is replacing, from its beat 0 on, is let go instead, because
  // the new copy would wait on the retry.
  wire b_newest = pwb_full[b_idx] && !(old_held && (lock_old_idx_q == b_idx));
  wire b_retry = b_proc && !b_bad && b_q_resp[1] && b_newest && !pwb_retried[b_idx];
  wire b_free_entry = b_proc && !b_bad && !b_retry;

  assign pwb_done_ok = b_free_entry && !b_q_resp[1];
  assign pwb_done_fail = b_free_entry && b_q_resp[1] && b_newest;
  assign pwb_done_line = pwb_line[b_idx*LINE_W+:LINE_W];

  wire old_sent = pwb_issued[lock_old_idx_q];
  wire old_blk_idx_match = pwb_blk_idx[lock_old_idx_q*PWB_W+:PWB_W] == b_idx;
  wire new_blk = old_live && (old_sent ? !(b_free_entry && (b_idx == lock_old_idx_q)) :
      (pwb_blk[lock_old_idx_q] && !(b_free_entry && old_blk_idx_match)));
  wire [PWB_W-1:0] new_blk_idx = old_sent ? lock_old_idx_q :
      pwb_blk_idx[lock_old_idx_q*PWB_W+:PWB_W];

  reg [PWB-1:0] pick_ready;
  wire [PWB-1:0] pick_grant;
  reg [PWB_W-1:0] pick_enc;
  wire awq_full;
  wire awq_empty;
  wire wq_full;
  wire wq_empty;

  always @* begin
    pick_enc = {PWB_W{1'b0}};
    for (i = 0; i < PWB; i = i + 1) begin
      pick_ready[i] = pwb_full[i] && !pwb_issued[i] && !pwb_blk[i] &&
          !(old_held && (lock_old_idx_q == i[PWB_W-1:0]));
      if (pick_grant[i]) pick_enc = i[PWB_W-1:0];
    end
  end

  assign pick_idx = pick_enc;
  assign pick_fire = (pick_ready != {PWB{1'b0}}) && !awq_full && !wq_full;

  bl2_rr_arb #(
      .N(PWB)
  ) u_pick_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pick_ready),
      .adv(pick_fire),
      .grant(pick_grant)
  );

  // WRITE TIMEOUT
  // A write is timed from its AW handshake. The expiry is logged once and changes nothing
  // else: the entry keeps the line and serves reads until the response arrives, which is then
  // handled as if it had come in time.
  wire [PWB_W+LINE_W-1:0] awq_head;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire [PWB_W-1:0] aw_idx = awq_head[LINE_W+:PWB_W];
  wire b_evt_wait = b_q_valid && (b_bad || b_q_resp[1]);
  wire late_any = (pwb_late != {PWB{1'b0}});
  wire late_take = late_any && !pwb_evt_block && !b_evt_wait;
  reg [PWB_W-1:0] late_idx;

  always @* begin
    late_idx = {PWB_W{1'b0}};
    for (i = PWB - 1; i >= 0; i = i - 1) begin
      if (pwb_late[i]) late_idx = i[PWB_W-1:0];
    end
  end

  generate
    for (gi = 0; gi < PWB; gi = gi + 1) begin : g_pwb
      reg alloc_q;
      reg full_q;
      reg issued_q;
      reg blk_q;
      reg retried_q;
      reg [PWB_W-1:0] blk_idx_q;
      reg [2:0] fwd_cnt_q;
      reg rel_q;  // released, freed once no forward reads it
      reg [LINE_W-1:0] line_q;
      reg timed_q;  // response owed and not yet expired
      reg [1:0] age_q;
      reg late_q;
      wire fwd_inc = pwb_fwd_take && (pwb_cmp_idx == gi);
      wire fwd_dec = pwb_fwd_done && (pwb_fwd_idx == gi);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alloc_q <= 1'b0;
          full_q <= 1'b0;
          issued_q <= 1'b0;
          blk_q <= 1'b0;
          retried_q <= 1'b0;
          blk_idx_q <= {PWB_W{1'b0}};
          fwd_cnt_q <= 3'd0;
          rel_q <= 1'b0;
          line_q <= {LINE_W{1'b0}};
          timed_q <= 1'b0;
          age_q <= 2'd0;
          late_q <= 1'b0;
        end else begin
          // timer
          if (aw_fire && (aw_idx == gi)) begin
            timed_q <= 1'b1;
            age_q <= 2'd0;
            late_q <= 1'b0;
          end else begin
            if ((b_retry || b_free_entry) && (b_idx == gi)) timed_q <= 1'b0;
            else if (pwb_tick && timed_q) begin
              if (age_q == 2'd3) begin
                timed_q <= 1'b0;
                late_q <= 1'b1;
              end else begin
                age_q <= age_q + 1'b1;
              end
            end
            if (late_take && (late_idx == gi)) late_q <= 1'b0;
          end

          if (fwd_inc && !fwd_dec) fwd_cnt_q <= fwd_cnt_q + 1'b1;
          else if (fwd_dec && !fwd_inc) fwd_cnt_q <= fwd_cnt_q - 1'b1;

          if (w0_fire && (nf_idx_q == gi)) begin
            alloc_q <= 1'b1;
            full_q <= 1'b0;
            issued_q <= 1'b0;
            blk_q <= 1'b0;
            retried_q <= 1'b0;
            rel_q <= 1'b0;
            line_q <= w0_line;
          end else begin
            if (rel_q && (fwd_cnt_q == 3'd0)) begin
              alloc_q <= 1'b0;
              rel_q <= 1'b0;
            end

            if (w1_fire && (lock_idx_q == gi)) begin
              full_q <= 1'b1;
              blk_q <= new_blk;
              blk_idx_q <= new_blk_idx;
            end

            if (w1_fire && old_live && (lock_old_idx_q == gi)) begin
              full_q <= 1'b0;
              if (!old_sent) rel_q <= 1'b1;
            end

            if (pick_fire && (pick_idx == gi)) issued_q <= 1'b1;

            if (b_retry && (b_idx == gi)) begin
              issued_q <= 1'b0;
              retried_q <= 1'b1;
            end

            if (b_free_entry && (b_idx == gi)) begin
              issued_q <= 1'b0;
              full_q <= 1'b0;
              rel_q <= 1'b1;
            end

            if (b_free_entry && blk_q && (blk_idx_q == b_idx)) blk_q <= 1'b0;
          end
        end
      end

      assign pwb_alloc[gi] = alloc_q;
      assign pwb_full[gi] = full_q;
      assign pwb_issued[gi] = issued_q;
      assign pwb_blk[gi] = blk_q;
      assign pwb_retried[gi] = retried_q;
      assign pwb_blk_idx[gi*PWB_W+:PWB_W] = blk_idx_q;
      assign pwb_line[gi*LINE_W+:LINE_W] = line_q;
      assign pwb_late[gi] = late_q;
    end
  endgenerate

  // WRITE ADDRESS
  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] awq_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(PWB_W + LINE_W)
  ) u_awq (
      .clk(clk),
      .rst_n(rst_n),
      .push(pick_fire),
      .wdata({pick_idx, pwb_line[pick_idx*LINE_W+:LINE_W]}),
      .pop(m_axi_awvalid && m_axi_awready),
      .rdata(awq_head),
      .full(awq_full),
      .empty(awq_empty),
      .count(awq_count_unused)
  );

  assign m_axi_awvalid = !awq_empty;
  assign m_axi_awid = {{(ID_W - PWB_W) {1'b0}}, awq_head[LINE_W+:PWB_W]};
  assign m_axi_awaddr = {awq_head[LINE_W-1:0], {BL2_LINE_OFF_W{1'b0}}};
  assign m_axi_awlen = AXI_LEN_2;
  assign m_axi_awsize = AXI_SIZE_32;
  assign m_axi_awburst = AXI_INCR;

  // WRITE DATA
  wire [PWB_W-1:0] wq_head;
  reg w_beat_q;
  reg w_inflight_q;
  reg w_inflight_last_q;
  wire [2:0] wsk_count;
  wire wsk_empty;
  wire [BEAT_W+1:0] wsk_head;
  wire w_rd_now = !wq_empty && ((wsk_count + {2'b00, w_inflight_q}) < 3'd3);

  assign w_ram_re = w_rd_now;
  assign w_ram_raddr = {wq_head, w_beat_q};

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] wq_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(PWB_W)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .push(pick_fire),
      .wdata(pick_idx),
      .pop(w_rd_now && w_beat_q),
      .rdata(wq_head),
      .full(wq_full),
      .empty(wq_empty),
      .count(wq_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
      w_inflight_q <= 1'b0;
      w_inflight_last_q <= 1'b0;
    end else begin
      if (w_rd_now) w_beat_q <= !w_beat_q;
      w_inflight_q <= w_rd_now;
      w_inflight_last_q <= w_beat_q;
    end
  end

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire wskid_full_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(BEAT_W + 2)
  ) u_wskid (
      .clk(clk),
      .rst_n(rst_n),
      .push(w_inflight_q),
      .wdata({w_inflight_last_q, w_ram_rdata}),
      .pop(m_axi_wvalid && m_axi_wready),
      .rdata(wsk_head),
      .full(wskid_full_unused),
      .empty(wsk_empty),
      .count(wsk_count)
  );

  assign m_axi_wvalid = !wsk_empty;
  assign m_axi_wdata = wsk_head[BEAT_W-1:0];
  assign m_axi_wuser = wsk_head[BEAT_W];
  assign m_axi_wlast = wsk_head[BEAT_W+1];
  assign m_axi_wstrb = {BL2_AXI_STRB_W{1'b1}};

  // WRITE RESPONSE
  // A response that needs an event waits while the event slot is taken.
  wire b_needs_evt = b_bad || b_q_resp[1];

  // The response channel stays closed until the first cycle after reset.
  reg b_open_q;

  assign b_proc = b_q_valid && (!b_needs_evt || !pwb_evt_block);
  assign m_axi_bready = b_open_q && (!b_q_valid || b_proc);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_open_q <= 1'b0;
    else b_open_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_q_valid <= 1'b0;
      b_q_id <= {ID_W{1'b0}};
      b_q_resp <= 2'b00;
    end else if (m_axi_bready) begin
      b_q_valid <= m_axi_bvalid;
      if (m_axi_bvalid) begin
        b_q_id <= m_axi_bid;
        b_q_resp <= m_axi_bresp;
      end
    end
  end

  // EVENTS
  // A response event goes first, and an expired write waits for a free cycle.
  wire [LINE_W-1:0] evt_line = late_take ? pwb_line[late_idx*LINE_W+:LINE_W] : pwb_line[b_idx*LINE_W+:LINE_W];

  assign pwb_evt_valid = (b_proc && b_needs_evt) || late_take;
  assign pwb_evt_code = late_take ? BL2_HOME_EVT_WR_TIMEOUT :
      (b_bad ? BL2_HOME_EVT_WR_STRAY : BL2_HOME_EVT_WR_RESP);
  assign pwb_evt_addr = (b_bad && !late_take) ? {BL2_PA_W{1'b0}} : {evt_line, {BL2_LINE_OFF_W{1'b0}}};
  assign pwb_evt_syndrome = late_take ? {8'd0, {(ID_W - PWB_W) {1'b0}}, late_idx} : {6'd0, b_q_resp, b_q_id};

endmodule
