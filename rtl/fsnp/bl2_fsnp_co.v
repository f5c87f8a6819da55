// Home end of a remote cast-out, from its command to the home's answer
module bl2_fsnp_co #(
    parameter integer LINKS = 3,
    parameter integer NREQ = 56,
    parameter integer SNP_TRK = 16,
    parameter integer SLOTS = 4,
    parameter integer CO_TRK = 16
) (
    clk,
    rst_n,
    die_id,
    lnk_up,
    co_r1_valid,
    mux_r1_dlv_type,
    mux_r1_dlv_beat,
    mux_r1_dlv_data,
    co_r1_ready,
    co_r2_valid,
    mux_r2_dlv_data,
    co_r2_ready,
    co_tag_drop,
    snp_busy_valid,
    snp_busy_line,
    snp_read_valid,
    freq_hold_valid,
    freq_hold_reads,
    freq_hold_line,
    fsnp_cin_valid,
    fsnp_cin_trk,
    fsnp_cin_line,
    fsnp_cin_writeback,
    pipe_cin_ready,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    co_tb_rd_data,
    co_tb_rd_poison,
    fsnp_cow_valid,
    fsnp_cow_beat,
    fsnp_cow_line,
    fsnp_cow_data,
    fsnp_cow_poison,
    home_cow_ready,
    co_hold_valid,
    co_hold_line,
    co_busy_valid,
    co_arrive_valid,
    co_arrive_line,
    co_ans_valid,
    co_ans_link,
    co_ans_payload,
    co_ans_ready
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"

  localparam integer LW = (LINKS > 0) ? LINKS : 1;
  localparam integer SL_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer TAG_DEPTH = 4;  // data tags ahead of their data, per link
  localparam integer TAG_W = FB_RTAG_W + FB_SEQ_W + 1;
  // Each other die has at most its CO_TRK cast-outs of this slice outstanding here, so the
  // refusals always find room and a cast-out command never waits in its link.
  localparam integer REJ_DEPTH = LW * CO_TRK;
  localparam integer REJ_W = 2 + FB_RTAG_W + FB_SEQ_W + FB_LOW_ADR_W;
  localparam [31:0] LAST_SLOT_WORD = SLOTS - 1;
  localparam [SL_W-1:0] LAST_SLOT = LAST_SLOT_WORD[SL_W-1:0];

  // SLOT STATES
  localparam [2:0] S_FREE = 3'd0;
  localparam [2:0] S_DATA = 3'd1;  // command taken, line on its way
  localparam [2:0] S_WAIT = 3'd2;  // line held while the home is busy on it
  localparam [2:0] S_PASS = 3'd3;  // install pass to issue
  localparam [2:0] S_RESULT = 3'd4;  // install pass in the pipeline
  localparam [2:0] S_MEM = 3'd5;  // line to memory through the home
  localparam [2:0] S_ANSWER = 3'd6;

  // MEMORY HAND-OFF STEPS
  localparam [2:0] M_IDLE = 3'd0;
  localparam [2:0] M_READ0 = 3'd1;
  localparam [2:0] M_BEAT0 = 3'd2;
  localparam [2:0] M_READ1 = 3'd3;
  localparam [2:0] M_BEAT1 = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [LW-1:0] lnk_up;
  input wire [LW-1:0] co_r1_valid;  // R1_CO or cast-out data, per link
  input wire [LW*3-1:0] mux_r1_dlv_type;
  input wire [LW-1:0] mux_r1_dlv_beat;
  input wire [LW*BL2_BEAT_W-1:0] mux_r1_dlv_data;
  output reg [LW-1:0] co_r1_ready;
  input wire [LW-1:0] co_r2_valid;  // code-1 data tags, per link
  input wire [LW*R2_PAY_W-1:0] mux_r2_dlv_data;
  output wire [LW-1:0] co_r2_ready;
  input wire [LW-1:0] co_tag_drop;  // the link dropped this link's oldest code-1 data tag
  input wire [SNP_TRK-1:0] snp_busy_valid;
  input wire [SNP_TRK*BL2_LINE_W-1:0] snp_busy_line;
  input wire [SNP_TRK-1:0] snp_read_valid;  // combine named this home's memory
  input wire [NREQ-1:0] freq_hold_valid;
  input wire [NREQ-1:0] freq_hold_reads;
  input wire [NREQ*BL2_LINE_W-1:0] freq_hold_line;
  output wire fsnp_cin_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_cin_trk;
  output wire [BL2_LINE_W-1:0] fsnp_cin_line;
  output wire fsnp_cin_writeback;  // the install pass may only drop the line or send it to memory
  input wire pipe_cin_ready;
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] pipe_res_trk;  // a slot number in the low bits
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] pipe_res_code;
  input wire pipe_tb_rd_en;
  input wire [2:0] pipe_tb_rd_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] pipe_tb_rd_trk;  // a slot number in the low bits
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pipe_tb_rd_beat;
  output wire [BL2_BEAT_W-1:0] co_tb_rd_data;
  output wire co_tb_rd_poison;
  output wire fsnp_cow_valid;
  output wire fsnp_cow_beat;
  output wire [BL2_LINE_W-1:0] fsnp_cow_line;
  output wire [BL2_BEAT_W-1:0] fsnp_cow_data;
  output wire fsnp_cow_poison;
  input wire home_cow_ready;
  output wire [SLOTS-1:0] co_hold_valid;
  output wire [SLOTS*BL2_LINE_W-1:0] co_hold_line;
  output wire [SLOTS-1:0] co_busy_valid;  // line not yet with the home's cast-out path
  output reg co_arrive_valid;
  output reg [BL2_LINE_W-1:0] co_arrive_line;
  output wire co_ans_valid;
  output wire [1:0] co_ans_link;
  output wire [R2_PAY_W-1:0] co_ans_payload;
  input wire co_ans_ready;

  integer i;
  integer l;
  genvar gl;
  genvar gs;

  // SLOT REGISTERS
  reg [2:0] st_q[0:SLOTS-1];
  reg [1:0] link_q[0:SLOTS-1];
  reg [FB_RTAG_W-1:0] rtag_q[0:SLOTS-1];
  reg [FB_SEQ_W-1:0] seq_q[0:SLOTS-1];
  reg [BL2_LINE_W-1:0] line_q[0:SLOTS-1];
  reg [1:0] code_q[0:SLOTS-1];
  reg [SLOTS-1:0] writeback_q;  // a snooper's poisoned write-back
  reg [SLOTS-1:0] orphan_q;  // link down or replaced after the install pass was issued

  // LINK DOWN
  // A slot whose link goes down before its install pass is freed, because the sender keeps the
  // line and sends it again after link init. A slot already in the pipeline or the memory
  // hand-off finishes but sends no answer, since its sequence number belongs to the old link.
  reg [SLOTS-1:0] slot_down;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1)
      slot_down[i] = (st_q[i] != S_FREE) && !link_up_of(lnk_up, link_q[i]);
  end

  function link_up_of;
    input [LW-1:0] up;
    input [1:0] link;
    integer k;
    begin
      link_up_of = 1'b0;
      for (k = 0; k < LW; k = k + 1) begin
        if (link == k[1:0]) link_up_of = up[k];
      end
    end
  endfunction

  reg [SLOTS-1:0] free;
  reg [SL_W-1:0] free_idx;

  always @* begin
    free_idx = {SL_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      free[i] = (st_q[i] == S_FREE);
      if (free[i]) free_idx = i[SL_W-1:0];
    end
  end

  // DATA TAGS
  // A code-1 data tag can arrive ahead of its R1_CO, since the regions are not ordered, so tags
  // wait here per link and pair with the data messages in order.
  wire [LW-1:0] tag_full;
  wire [LW-1:0] tag_empty;
  wire [LW*TAG_W-1:0] tag_head;
  reg [LW-1:0] tag_pop;

  generate
    for (gl = 0; gl < LW; gl = gl + 1) begin : g_tag
      wire [R2_PAY_W-1:0] msg = mux_r2_dlv_data[gl*R2_PAY_W+:R2_PAY_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [$clog2(TAG_DEPTH+1)-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      bl2_fifo #(
          .DEPTH(TAG_DEPTH),
          .WIDTH(TAG_W)
      ) u_tags (
          .clk(clk),
          .rst_n(rst_n),
          .push(co_r2_valid[gl] && !tag_full[gl]),
          .wdata({msg[B2_RTAG_LSB+:FB_RTAG_W], msg[B2_SEQ_LSB+:FB_SEQ_W], msg[B2_POISON]}),
          .pop(tag_pop[gl] || co_tag_drop[gl] || (!lnk_up[gl] && !tag_empty[gl])),
          .rdata(tag_head[gl*TAG_W+:TAG_W]),
          .full(tag_full[gl]),
          .empty(tag_empty[gl]),
          .count(count)
      );

      assign co_r2_ready[gl] = co_r2_valid[gl] && !tag_full[gl];
    end
  endgenerate

  // REGION 1 INTAKE
  // One region-1 message is taken per cycle, round-robin over the links, because the line
  // buffer has one write port.
  wire rej_full;
  wire rej_empty;
  reg [LW-1:0] in_want;
  wire [LW-1:0] in_grant;

  wire co_room = (free != {SLOTS{1'b0}}) || !rej_full;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      if (mux_r1_dlv_type[l*3+:3] == R1_CO) in_want[l] = co_r1_valid[l] && co_room;
      else in_want[l] = co_r1_valid[l] && !tag_empty[l];
    end
  end

  bl2_rr_arb #(
      .N(LW)
  ) u_in_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(in_want),
      .adv(1'b1),
      .grant(in_grant)
  );

  reg [1:0] in_link;

  always @* begin
    in_link = 2'd0;
    for (l = 0; l < LW; l = l + 1) begin
      if (in_grant[l]) in_link = l[1:0];
    end
    co_r1_ready = in_grant;
  end

  wire in_any = (in_grant != {LW{1'b0}});
  wire [BL2_BEAT_W-1:0] in_data = mux_r1_dlv_data[in_link*BL2_BEAT_W+:BL2_BEAT_W];
  wire in_co = in_any && (mux_r1_dlv_type[in_link*3+:3] == R1_CO);
  wire in_dat = in_any && !in_co;
  wire in_beat = mux_r1_dlv_beat[in_link];
  wire [TAG_W-1:0] in_tag = tag_head[in_link*TAG_W+:TAG_W];
  wire in_take = in_co && (free != {SLOTS{1'b0}});
  wire in_reject = in_co && !in_take;

  // A command from the same sender tracker for a line still held here is a later send of that
  // cast-out. It replaces the earlier copy, whose answer the sender would discard as a stray.
  reg [SLOTS-1:0] superseded;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1)
      superseded[i] = in_take && (st_q[i] != S_FREE) && (link_q[i] == in_link) &&
          (rtag_q[i] == in_data[B1_RTAG_LSB+:FB_RTAG_W]) &&
          (line_q[i] == in_data[B1_LINE_LSB+:BL2_LINE_W]);
  end

  // A data message goes to the slot whose command it follows. One that matches none belongs to
  // a rejected cast-out and is dropped.
  reg [SLOTS-1:0] dat_match;
  reg [SL_W-1:0] dat_idx;

  always @* begin
    dat_idx = {SL_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      dat_match[i] = in_dat && (st_q[i] == S_DATA) && (link_q[i] == in_link) &&
          (rtag_q[i] == in_tag[TAG_W-1-:FB_RTAG_W]) && (seq_q[i] == in_tag[1+:FB_SEQ_W]);
      if (dat_match[i]) dat_idx = i[SL_W-1:0];
    end
    tag_pop = {LW{1'b0}};
    if (in_dat && in_beat) tag_pop = in_grant;
  end

  wire dat_write = (dat_match != {SLOTS{1'b0}});

  // REJECTED COMMANDS
  // With every slot taken the cast-out is refused at once, and its answer waits here. A command
  // is only taken with room here, so the push is masked by the full flag to keep the queue's pop,
  // which waits for the answer sender, off the write enables.
  wire [REJ_W-1:0] rej_head;
  wire rej_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(REJ_DEPTH+1)-1:0] rej_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(REJ_DEPTH),
      .WIDTH(REJ_W)
  ) u_reject (
      .clk(clk),
      .rst_n(rst_n),
      .push(in_reject && !rej_full),
      .wdata({
        in_link,
        in_data[B1_LINE_LSB+:FB_LOW_ADR_W],
        in_data[B1_SEQ_LSB+:FB_SEQ_W],
        in_data[B1_RTAG_LSB+:FB_RTAG_W]
      }),
      .pop(rej_pop),
      .rdata(rej_head),
      .full(rej_full),
      .empty(rej_empty),
      .count(rej_count)
  );

  // LINE BUFFER
  // The install pass reads at fixed offsets and has the read port first. The memory hand-off
  // reads in the cycles it leaves.
  wire tb_mine = pipe_tb_rd_en && (pipe_tb_rd_class == PC_CO);
  reg [2:0] mem_q;
  reg [SL_W-1:0] mem_slot_q;
  wire mem_read = ((mem_q == M_READ0) || (mem_q == M_READ1)) && !tb_mine;
  wire [SL_W:0] mem_addr = {mem_slot_q, (mem_q == M_READ1)};
  wire [BL2_BEAT_W:0] buf_rdata;
  reg [SLOTS-1:0] poison_q;
  reg mem_pend_q;

  bl2_ram_1r1w #(
      .DEPTH(SLOTS * 2),
      .WIDTH(BL2_BEAT_W + 1)
  ) u_lines (
      .clk(clk),
      .re(tb_mine || mem_read),
      .raddr(tb_mine ? {pipe_tb_rd_trk[SL_W-1:0], pipe_tb_rd_beat} : mem_addr),
      .rdata(buf_rdata),
      .we(dat_write),
      .waddr({dat_idx, in_beat}),
      .wdata({in_tag[0], in_data})
  );

  assign co_tb_rd_data = buf_rdata[BL2_BEAT_W-1:0];
  assign co_tb_rd_poison = buf_rdata[BL2_BEAT_W];

  // BUSY CHECK
  // One waiting slot a cycle is compared against the snoop trackers and the local requests.
  // While any of them holds the line, a snoop answer or a broadcast of the home on it is not yet
  // combined, and an install now could be overwritten by its outcome. A holder that has
  // combined with this home's memory as the source is a reader instead. Its read must return
  // the cast-out's data, so the line goes to memory at once and the read is held at the home's
  // read port until the posted write buffer has it.
  reg [SL_W-1:0] chk_q;
  reg line_busy;
  reg line_read;
  wire [BL2_LINE_W-1:0] chk_line = line_q[chk_q];

  always @* begin
    line_busy = 1'b0;
    line_read = 1'b0;
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if (snp_busy_line[i*BL2_LINE_W+:BL2_LINE_W] == chk_line) begin
        if (snp_busy_valid[i]) line_busy = 1'b1;
        if (snp_read_valid[i]) line_read = 1'b1;
      end
    end
    for (i = 0; i < NREQ; i = i + 1) begin
      if (freq_hold_line[i*BL2_LINE_W+:BL2_LINE_W] == chk_line) begin
        if (freq_hold_valid[i]) line_busy = 1'b1;
        if (freq_hold_reads[i]) line_read = 1'b1;
      end
    end
  end

  wire chk_mem = (st_q[chk_q] == S_WAIT) && line_read;
  wire chk_go = (st_q[chk_q] == S_WAIT) && !line_busy;

  // INSTALL PASS
  reg [SL_W-1:0] pass_idx;
  reg pass_any;

  always @* begin
    pass_idx = {SL_W{1'b0}};
    pass_any = 1'b0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (st_q[i] == S_PASS) begin
        pass_idx = i[SL_W-1:0];
        pass_any = 1'b1;
      end
    end
  end

  assign fsnp_cin_valid = pass_any;
  assign fsnp_cin_trk = {{(BL2_TRK_ID_W - SL_W) {1'b0}}, pass_idx};
  assign fsnp_cin_line = line_q[pass_idx];
  assign fsnp_cin_writeback = writeback_q[pass_idx];
  wire pass_fire = pass_any && pipe_cin_ready;
  wire res_mine = pipe_res_valid && (pipe_res_class == PC_CO);
  wire [SL_W-1:0] res_idx = pipe_res_trk[SL_W-1:0];

  // MEMORY HAND-OFF
  // One slot at a time gives its two beats to the home's cast-out path, which then protects the
  // line until the posted write buffer has taken it.
  reg [SL_W-1:0] wm_idx;
  reg wm_any;

  always @* begin
    wm_idx = {SL_W{1'b0}};
    wm_any = 1'b0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (st_q[i] == S_MEM) begin
        wm_idx = i[SL_W-1:0];
        wm_any = 1'b1;
      end
    end
  end

  reg [BL2_BEAT_W-1:0] mem_data_q;
  wire mem_shown = (mem_q == M_BEAT0) || (mem_q == M_BEAT1);

  assign fsnp_cow_valid = mem_shown && !mem_pend_q;
  assign fsnp_cow_beat = (mem_q == M_BEAT1);
  assign fsnp_cow_line = line_q[mem_slot_q];
  assign fsnp_cow_data = mem_data_q;
  assign fsnp_cow_poison = poison_q[mem_slot_q];
  wire cow_fire = fsnp_cow_valid && home_cow_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_q <= M_IDLE;
      mem_slot_q <= {SL_W{1'b0}};
      mem_pend_q <= 1'b0;
    end else begin
      mem_pend_q <= mem_read;
      case (mem_q)
        M_IDLE: begin
          if (wm_any) begin
            mem_q <= M_READ0;
            mem_slot_q <= wm_idx;
          end
        end
        M_READ0: if (mem_read) mem_q <= M_BEAT0;
        M_BEAT0: if (cow_fire) mem_q <= M_READ1;
        M_READ1: if (mem_read) mem_q <= M_BEAT1;
        default: if (cow_fire) mem_q <= M_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (mem_pend_q) mem_data_q <= buf_rdata[BL2_BEAT_W-1:0];
  end

  // ANSWERS
  // Slot answers go first. A refused command is answered from the reject queue.
  reg [SL_W-1:0] ans_idx;
  reg ans_slot;

  always @* begin
    ans_idx = {SL_W{1'b0}};
    ans_slot = 1'b0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if ((st_q[i] == S_ANSWER) && !orphan_q[i] && !slot_down[i]) begin
        ans_idx = i[SL_W-1:0];
        ans_slot = 1'b1;
      end
    end
  end

  reg [R2_PAY_W-1:0] ans_payload;
  reg [1:0] ans_link;

  always @* begin
    ans_payload = {R2_PAY_W{1'b0}};
    ans_payload[B2_SRC_LSB+:2] = die_id;
    if (ans_slot) begin
      ans_link = link_q[ans_idx];
      ans_payload[B2_RTAG_LSB+:FB_RTAG_W] = rtag_q[ans_idx];
      ans_payload[B2_SEQ_LSB+:FB_SEQ_W] = seq_q[ans_idx];
      ans_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = line_q[ans_idx][FB_LOW_ADR_W-1:0];
      ans_payload[B2_CODE_LSB+:4] = {2'b00, code_q[ans_idx]};
    end else begin
      ans_link = rej_head[REJ_W-1-:2];
      ans_payload[B2_RTAG_LSB+:FB_RTAG_W+FB_SEQ_W+FB_LOW_ADR_W] = rej_head[REJ_W-3:0];
      ans_payload[B2_CODE_LSB+:4] = {2'b00, FR_CO_REJECT};
    end
  end

  wire rej_head_down = !rej_empty && !link_up_of(lnk_up, rej_head[REJ_W-1-:2]);

  assign co_ans_valid = ans_slot || (!rej_empty && !rej_head_down);
  assign co_ans_link = ans_link;
  assign co_ans_payload = ans_payload;
  wire ans_fire = co_ans_valid && co_ans_ready;
  assign rej_pop = (ans_fire && !ans_slot) || (!ans_slot && rej_head_down);

  // SLOT UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        st_q[i] <= S_FREE;
        link_q[i] <= 2'd0;
        rtag_q[i] <= {FB_RTAG_W{1'b0}};
        seq_q[i] <= {FB_SEQ_W{1'b0}};
        line_q[i] <= {BL2_LINE_W{1'b0}};
        code_q[i] <= FR_CO_REJECT;
      end
      poison_q <= {SLOTS{1'b0}};
      writeback_q <= {SLOTS{1'b0}};
      orphan_q <= {SLOTS{1'b0}};
      chk_q <= {SL_W{1'b0}};
    end else begin
      chk_q <= (chk_q == LAST_SLOT) ? {SL_W{1'b0}} : chk_q + 1'b1;

      if (in_take) begin
        st_q[free_idx] <= S_DATA;
        link_q[free_idx] <= in_link;
        rtag_q[free_idx] <= in_data[B1_RTAG_LSB+:FB_RTAG_W];
        seq_q[free_idx] <= in_data[B1_SEQ_LSB+:FB_SEQ_W];
        line_q[free_idx] <= in_data[B1_LINE_LSB+:BL2_LINE_W];
        writeback_q[free_idx] <= in_data[B1_FLAG_LSB+RF_WRITEBACK];
      end

      if (dat_write) begin
        poison_q[dat_idx] <= in_tag[0];
        if (in_beat) st_q[dat_idx] <= S_WAIT;
      end

      if (chk_mem) st_q[chk_q] <= S_MEM;
      else if (chk_go) st_q[chk_q] <= S_PASS;
      if (pass_fire) st_q[pass_idx] <= S_RESULT;

      // installed, no way for it, or a local tracker holds the line
      if (res_mine && (st_q[res_idx] == S_RESULT)) begin
        if (pipe_res_code == RC_FILLED) begin
          st_q[res_idx] <= S_ANSWER;
          code_q[res_idx] <= FR_CO_INSTALL;
        end else if (pipe_res_code == RC_NO_WAY) begin
          st_q[res_idx] <= S_MEM;
        end else begin
          st_q[res_idx] <= S_ANSWER;
          code_q[res_idx] <= FR_CO_REJECT;
        end
      end

      if (cow_fire && fsnp_cow_beat) begin
        st_q[mem_slot_q] <= S_ANSWER;
        code_q[mem_slot_q] <= FR_CO_MEMORY;
      end

      if (ans_fire && ans_slot) st_q[ans_idx] <= S_FREE;

      // link down, or replaced by a later send
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (slot_down[i] || superseded[i]) begin
          if ((st_q[i] == S_DATA) || (st_q[i] == S_WAIT) || (st_q[i] == S_ANSWER) ||
              ((st_q[i] == S_PASS) && !(pass_fire && (pass_idx == i[SL_W-1:0]))))
            st_q[i] <= S_FREE;
          else orphan_q[i] <= 1'b1;
        end
        if ((st_q[i] == S_ANSWER) && orphan_q[i]) st_q[i] <= S_FREE;
        if (st_q[i] == S_FREE) orphan_q[i] <= 1'b0;
      end
    end
  end

  // LINES HELD FOR CONFLICT RULE 4
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_hold
      assign co_hold_valid[gs] = (st_q[gs] != S_FREE) && !orphan_q[gs];
      assign co_hold_line[gs*BL2_LINE_W+:BL2_LINE_W] = line_q[gs];
      assign co_busy_valid[gs] = (st_q[gs] != S_FREE);
    end
  endgenerate

  // ARRIVALS
  // Every command taken is shown to the home's readers a cycle later, so that a memory read
  // issued before it is discarded and read again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_arrive_valid <= 1'b0;
      co_arrive_line <= {BL2_LINE_W{1'b0}};
    end else begin
      co_arrive_valid <= in_take;
      if (in_take) co_arrive_line <= in_data[B1_LINE_LSB+:BL2_LINE_W];
    end
  end

endmodule
