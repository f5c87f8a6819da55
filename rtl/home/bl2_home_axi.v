// Die-level AXI4 memory master with the posted write buffer
module bl2_home_axi #(
    parameter integer SLICES = 4,
    parameter integer PWB_LINES = 48
) (
    clk,
    rst_n,
    ras_to_mem,
    home_mrd_valid,
    home_mrd_ready,
    home_mrd_id,
    home_mrd_line,
    home_mrd_blocked,
    home_mwr_valid,
    home_mwr_ready,
    home_mwr_id,
    home_mwr_line,
    home_mwr_beat,
    home_mwr_data,
    home_mwr_poison,
    home_mwr_done_valid,
    home_mwr_done_id,
    home_mret_valid,
    home_mret_id,
    home_mret_beat,
    home_mret_data,
    home_mret_poison,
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
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    home_evt_valid,
    home_evt_code,
    home_evt_addr,
    home_evt_syndrome
);

`include "bl2_defs.vh"
`include "bl2_regs.vh"

  localparam integer LID_W = BL2_AXIM_ID_W - BL2_SLICE_IDX_W;  // ID inside a slice
  localparam integer SEL_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam integer TID_W = LID_W + ((SLICES > 1) ? $clog2(SLICES) : 0);
  localparam integer IDS = 1 << TID_W;
  localparam integer PWB_W = $clog2(PWB_LINES);
  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer ID_W = BL2_AXIM_ID_W;
  localparam integer AQ_W = ID_W + LINE_W + 1;
  localparam integer PLIST = 8;  // lines poisoned by failed writes
  localparam integer FQ_W = PWB_W + SEL_W + LID_W;

  localparam [1:0] ID_IDLE = 2'd0;
  localparam [1:0] ID_OUT = 2'd1;  // read issued, data owed
  localparam [1:0] ID_TOUT = 2'd2;  // timed out, poison being returned
  localparam [1:0] ID_ORPH = 2'd3;  // timed out, late data still expected, ID blocked

  localparam [1:0] TS_IDLE = 2'd0;
  localparam [1:0] TS_EVT = 2'd1;
  localparam [1:0] TS_EMIT = 2'd2;
  localparam [1:0] TS_RET = 2'd3;

  localparam [1:0] AXI_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [7:0] AXI_LEN_2 = 8'd1;

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TO_W-1:0] ras_to_mem;  // counted in quarters
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLICES-1:0] home_mrd_valid;
  output wire [SLICES-1:0] home_mrd_ready;
  input wire [SLICES*LID_W-1:0] home_mrd_id;
  input wire [SLICES*LINE_W-1:0] home_mrd_line;
  output wire [SLICES*(1<<LID_W)-1:0] home_mrd_blocked;  // per slice and ID, timed out and not yet answered
  input wire [SLICES-1:0] home_mwr_valid;
  output wire [SLICES-1:0] home_mwr_ready;
  input wire [SLICES*LID_W-1:0] home_mwr_id;
  input wire [SLICES*LINE_W-1:0] home_mwr_line;
  input wire [SLICES-1:0] home_mwr_beat;
  input wire [SLICES*BEAT_W-1:0] home_mwr_data;
  input wire [SLICES-1:0] home_mwr_poison;
  output reg [SLICES-1:0] home_mwr_done_valid;
  output reg [SLICES*LID_W-1:0] home_mwr_done_id;
  output reg [SLICES-1:0] home_mret_valid;
  output reg [SLICES*LID_W-1:0] home_mret_id;
  output reg [SLICES-1:0] home_mret_beat;
  output reg [SLICES*BEAT_W-1:0] home_mret_data;
  output reg [SLICES-1:0] home_mret_poison;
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
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [ID_W-1:0] m_axi_arid;
  output wire [BL2_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [ID_W-1:0] m_axi_rid;
  input wire [BL2_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire m_axi_rlast;  // beats are counted per ID instead
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BL2_AXI_USER_W-1:0] m_axi_ruser;
  output reg home_evt_valid;
  output reg [7:0] home_evt_code;
  output reg [BL2_PA_W-1:0] home_evt_addr;
  output reg [15:0] home_evt_syndrome;

  integer i;
  genvar gi;

  // ID FIELDS
  // A read ID is the slice above the slice's own ID (LFC trackers 0 to 47, I/O trackers 48 to
  // 55). A write ID is the write buffer entry, since only the buffer writes memory.
  function [ID_W-1:0] axi_id;
    input [SEL_W-1:0] slice;
    input [LID_W-1:0] lid;
    reg [BL2_SLICE_IDX_W-1:0] slice_field;
    begin
      slice_field = {BL2_SLICE_IDX_W{1'b0}};
      if (SLICES > 1) slice_field[SEL_W-1:0] = slice;
      axi_id = {slice_field, lid};
    end
  endfunction

  function [SEL_W-1:0] id_slice;
    input [BL2_SLICE_IDX_W-1:0] slice_field;
    begin
      id_slice = {SEL_W{1'b0}};
      if (SLICES > 1) id_slice = slice_field[SEL_W-1:0];
    end
  endfunction

  function id_outside;
    input [ID_W-1:0] id;
    begin
      id_outside = 1'b0;
      if (TID_W < ID_W) id_outside = (id >> TID_W) != {ID_W{1'b0}};
    end
  endfunction

  // PER-ID READ STATE
  wire [IDS*2-1:0] id_state;
  wire [IDS-1:0] id_cnt;
  wire [IDS-1:0] id_err;
  wire [IDS-1:0] id_exp;
  wire [IDS-1:0] id_poison;
  wire [IDS-1:0] id_lost;

  // READ ACCEPT
  // A slice whose request reuses an ID still waiting on late memory data is held back, so the
  // late beats can never land in the new read. The slices keep the owners of blocked IDs out of
  // use, so this hold is a backstop and never stops other reads of the slice.
  reg [SLICES-1:0] rd_req;
  wire [SLICES-1:0] rd_grant;
  reg a_valid_q;
  reg [SEL_W-1:0] a_sel_q;
  reg [LID_W-1:0] a_lid_q;
  reg [LINE_W-1:0] a_line_q;
  wire a_move;
  wire a_free = !a_valid_q || a_move;
  wire a_load = (rd_grant != {SLICES{1'b0}}) && a_free;
  reg [SEL_W-1:0] rd_sel;
  reg [ID_W-1:0] rd_id;
  reg [TID_W-1:0] rd_tid;

  always @* begin
    for (i = 0; i < SLICES; i = i + 1) begin
      rd_id = axi_id(i[SEL_W-1:0], home_mrd_id[i*LID_W+:LID_W]);
      rd_tid = rd_id[TID_W-1:0];
      rd_req[i] = home_mrd_valid[i] &&
          (id_state[rd_tid*2+:2] != ID_ORPH) && (id_state[rd_tid*2+:2] != ID_TOUT);
    end
    rd_sel = {SEL_W{1'b0}};
    for (i = 0; i < SLICES; i = i + 1) begin
      if (rd_grant[i]) rd_sel = i[SEL_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(SLICES)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_req),
      .adv(a_load),
      .grant(rd_grant)
  );

  assign home_mrd_ready = rd_grant & {SLICES{a_free}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_sel_q <= {SEL_W{1'b0}};
      a_lid_q <= {LID_W{1'b0}};
      a_line_q <= {LINE_W{1'b0}};
    end else if (a_free) begin
      a_valid_q <= a_load;
      if (a_load) begin
        a_sel_q <= rd_sel;
        a_lid_q <= home_mrd_id[rd_sel*LID_W+:LID_W];
        a_line_q <= home_mrd_line[rd_sel*LINE_W+:LINE_W];
      end
    end
  end

  // POISON LIST
  // A line whose write memory refused twice is listed, so that reads of the stale copy in
  // memory return poison. The list is updated in the cycle the buffer entry is freed, because
  // from the next cycle on the buffer no longer catches reads of the line.
  wire pwb_done_ok;
  wire pwb_done_fail;
  wire [LINE_W-1:0] pwb_done_line;
  reg [PLIST-1:0] pl_valid_q;
  reg [PLIST*LINE_W-1:0] pl_line_q;
  reg [PLIST-1:0] pl_done_match;
  reg pl_listed;
  reg pl_any_free;
  reg [$clog2(PLIST)-1:0] pl_free_idx;
  reg a_poison;
  wire pl_full = pwb_done_fail && !pl_listed && !pl_any_free;

  always @* begin
    pl_listed = 1'b0;
    pl_any_free = 1'b0;
    pl_free_idx = {$clog2(PLIST) {1'b0}};
    a_poison = 1'b0;
    for (i = PLIST - 1; i >= 0; i = i - 1) begin
      pl_done_match[i] = pl_valid_q[i] && (pl_line_q[i*LINE_W+:LINE_W] == pwb_done_line);
      if (pl_done_match[i]) pl_listed = 1'b1;
      if (!pl_valid_q[i]) begin
        pl_any_free = 1'b1;
        pl_free_idx = i[$clog2(PLIST)-1:0];
      end
      if (pl_valid_q[i] && (pl_line_q[i*LINE_W+:LINE_W] == a_line_q)) a_poison = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_valid_q <= {PLIST{1'b0}};
      pl_line_q <= {PLIST * LINE_W{1'b0}};
    end else if (pwb_done_ok) begin
      pl_valid_q <= pl_valid_q & ~pl_done_match;
    end else if (pwb_done_fail && !pl_listed && pl_any_free) begin
      pl_valid_q[pl_free_idx] <= 1'b1;
      pl_line_q[pl_free_idx*LINE_W+:LINE_W] <= pwb_done_line;
    end
  end

  // DISPATCH TO MEMORY OR TO THE BUFFER
  wire pwb_hit;
  wire [PWB_W-1:0] pwb_hit_idx;
  wire [BEAT_W:0] fwd_rdata;
  reg ev_ram_q;
  reg b_valid_q;
  reg b_hit_q;
  reg b_poison_q;
  reg [PWB_W-1:0] b_idx_q;
  reg [SEL_W-1:0] b_sel_q;
  reg [LID_W-1:0] b_lid_q;
  reg [LINE_W-1:0] b_line_q;
  wire arq_full;
  wire arq_empty;
  wire fwdq_full;
  wire fwdq_empty;
  wire b_move = b_valid_q && (b_hit_q ? !fwdq_full : !arq_full);
  wire b_free = !b_valid_q || b_move;
  wire a_fwd_inc = a_move && pwb_hit;

  assign a_move = a_valid_q && b_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_hit_q <= 1'b0;
      b_poison_q <= 1'b0;
      b_idx_q <= {PWB_W{1'b0}};
      b_sel_q <= {SEL_W{1'b0}};
      b_lid_q <= {LID_W{1'b0}};
      b_line_q <= {LINE_W{1'b0}};
    end else if (b_free) begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        b_hit_q <= pwb_hit;
        b_poison_q <= a_poison;
        b_idx_q <= pwb_hit_idx;
        b_sel_q <= a_sel_q;
        b_lid_q <= a_lid_q;
        b_line_q <= a_line_q;
      end
    end
  end

  // READ ADDRESS QUEUE
  wire [AQ_W-1:0] arq_head;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire [TID_W-1:0] ar_tid = m_axi_arid[TID_W-1:0];

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] arq_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(AQ_W)
  ) u_arq (
      .clk(clk),
      .rst_n(rst_n),
      .push(b_move && !b_hit_q),
      .wdata({b_poison_q, axi_id(b_sel_q, b_lid_q), b_line_q}),
      .pop(ar_fire),
      .rdata(arq_head),
      .full(arq_full),
      .empty(arq_empty),
      .count(arq_count_unused)
  );

  assign m_axi_arvalid = !arq_empty;
  assign m_axi_arid = arq_head[LINE_W+:ID_W];
  assign m_axi_araddr = {arq_head[LINE_W-1:0], {BL2_LINE_OFF_W{1'b0}}};
  assign m_axi_arlen = AXI_LEN_2;
  assign m_axi_arsize = AXI_SIZE_32;
  assign m_axi_arburst = AXI_INCR;

  // READ DATA CAPTURE
  reg rready_q;
  reg r1_valid_q;
  reg [ID_W-1:0] r1_id_q;
  reg [BEAT_W-1:0] r1_data_q;
  reg [1:0] r1_resp_q;
  reg r1_user_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      r1_valid_q <= 1'b0;
      r1_id_q <= {ID_W{1'b0}};
      r1_resp_q <= 2'b00;
      r1_user_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      r1_valid_q <= m_axi_rvalid && rready_q;
      if (m_axi_rvalid && rready_q) begin
        r1_id_q <= m_axi_rid;
        r1_resp_q <= m_axi_rresp;
        r1_user_q <= m_axi_ruser[0];
      end
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && rready_q) r1_data_q <= m_axi_rdata;
  end

  assign m_axi_rready = rready_q;

  reg [1:0] ts_q;
  reg [TID_W-1:0] to_tid_q;
  reg to_lost_q;

  // READ DATA ROUTING BY ID
  // The beat number comes from the per-ID count, not from RLAST, so a memory that drops RLAST
  // still fills the right half of the line.
  wire [TID_W-1:0] r1_tid = r1_id_q[TID_W-1:0];
  wire r1_outside = id_outside(r1_id_q);
  wire [1:0] r1_state = id_state[r1_tid*2+:2];
  wire r1_known = r1_valid_q && !r1_outside && (r1_state != ID_IDLE);
  wire r1_deliver = r1_known && (r1_state == ID_OUT);
  wire r1_beat = id_cnt[r1_tid];
  wire r1_bad_resp = r1_resp_q[1];
  wire r1_evt_resp = r1_deliver && r1_beat && (id_err[r1_tid] || r1_bad_resp);
  wire r1_evt_stray = r1_valid_q && !r1_known;
  wire r1_lost_now = ((r1_state == ID_ORPH) && id_lost[r1_tid]) ||
      ((r1_state == ID_TOUT) && (ts_q != TS_IDLE) && to_lost_q && (to_tid_q == r1_tid));
  wire r1_evt_late = r1_known && id_cnt[r1_tid] && r1_lost_now;
  wire r1_needs_ram = r1_evt_resp || r1_evt_stray || r1_evt_late;
  wire [SEL_W-1:0] r1_sel = id_slice(r1_id_q[ID_W-1:LID_W]);

  // MEMORY TIMEOUT
  // Each outstanding read ages one step per quarter of the timeout, so it expires between
  // three quarters of the count and the full count after issue.
  reg [BL2_TO_W-1:0] tick_cnt_q;
  wire tick = (tick_cnt_q >= {2'b00, ras_to_mem[BL2_TO_W-1:2]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick_cnt_q <= {BL2_TO_W{1'b0}};
    else if (tick) tick_cnt_q <= {BL2_TO_W{1'b0}};
    else tick_cnt_q <= tick_cnt_q + 1'b1;
  end

  reg to_beat_q;
  reg [TID_W-1:0] pick_tid;
  reg [IDS-1:0] pick_onehot;
  reg [TID_W-1:0] pick_tid_q;
  reg [IDS-1:0] pick_onehot_q;
  wire [IDS-1:0] pick_now;
  wire to_ret_valid = (ts_q == TS_RET);
  wire [SEL_W-1:0] to_sel;

  generate
    if (SLICES > 1) begin : g_to_sel
      assign to_sel = to_tid_q[TID_W-1:LID_W];
    end else begin : g_to_sel_one
      assign to_sel = 1'b0;
    end
  endgenerate
  wire to_taken;
  wire to_pick = (ts_q == TS_IDLE) && (pick_now != {IDS{1'b0}});
  wire to_end = ((ts_q == TS_EMIT) && to_lost_q) || (to_ret_valid && to_taken && to_beat_q);
  wire to_ram_rd = (ts_q == TS_EVT) && !r1_needs_ram;

  // The expired ID is chosen a cycle ahead and checked again by its own entry, to keep the
  // search over all IDs out of the path into the entries.
  always @* begin
    pick_tid = {TID_W{1'b0}};
    pick_onehot = {IDS{1'b0}};
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (id_exp[i]) begin
        pick_tid = i[TID_W-1:0];
        pick_onehot = {IDS{1'b0}};
        pick_onehot[i] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_tid_q <= {TID_W{1'b0}};
      pick_onehot_q <= {IDS{1'b0}};
    end else begin
      pick_tid_q <= pick_tid;
      pick_onehot_q <= pick_onehot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_q <= TS_IDLE;
      to_tid_q <= {TID_W{1'b0}};
      to_lost_q <= 1'b0;
      to_beat_q <= 1'b0;
    end else begin
      case (ts_q)
        TS_IDLE: begin
          if (to_pick) begin
            ts_q <= TS_EVT;
            to_tid_q <= pick_tid_q;
            to_lost_q <= (id_state[pick_tid_q*2+:2] == ID_ORPH);
            to_beat_q <= id_cnt[pick_tid_q];
          end
        end
        TS_EVT: begin
          if (to_ram_rd) ts_q <= TS_EMIT;
        end
        TS_EMIT: begin
          ts_q <= to_lost_q ? TS_IDLE : TS_RET;
        end
        default: begin
          if (to_taken) begin
            if (to_beat_q) ts_q <= TS_IDLE;
            to_beat_q <= 1'b1;
          end
        end
      endcase
    end
  end

  // PER-ID ENTRIES
  generate
    for (gi = 0; gi < IDS; gi = gi + 1) begin : g_id
      reg [1:0] state_q;
      reg [1:0] age_q;
      reg cnt_q;
      reg err_q;
      reg exp_q;
      reg gone_q;
      reg poison_q;
      reg lost_q;  // second expiry logged, waiting for the late data without a timer
      wire hit_r = r1_valid_q && !r1_outside && (r1_tid == gi) && (state_q != ID_IDLE);
      wire ends_now = hit_r && cnt_q;
      wire expired = exp_q && ((state_q == ID_OUT) || ((state_q == ID_ORPH) && !lost_q));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= ID_IDLE;
          age_q <= 2'd0;
          cnt_q <= 1'b0;
          err_q <= 1'b0;
          exp_q <= 1'b0;
          gone_q <= 1'b0;
          poison_q <= 1'b0;
          lost_q <= 1'b0;
        end else if (ar_fire && (ar_tid == gi)) begin
          state_q <= ID_OUT;
          age_q <= 2'd0;
          cnt_q <= 1'b0;
          err_q <= 1'b0;
          exp_q <= 1'b0;
          gone_q <= 1'b0;
          poison_q <= arq_head[AQ_W-1];
          lost_q <= 1'b0;
        end else begin
          if (tick && ((state_q == ID_OUT) || (state_q == ID_ORPH)) && !exp_q && !lost_q) begin
            if (age_q == 2'd3) exp_q <= 1'b1;
            else age_q <= age_q + 1'b1;
          end

          if (hit_r) begin
            cnt_q <= !cnt_q;
            if (state_q == ID_OUT) err_q <= err_q | r1_bad_resp;
            if (cnt_q) begin
              if (state_q == ID_TOUT) begin
                gone_q <= 1'b1;
              end else begin
                state_q <= ID_IDLE;
                exp_q <= 1'b0;
                lost_q <= 1'b0;
              end
            end
          end

          if (pick_now[gi]) begin
            state_q <= ID_TOUT;
            exp_q <= 1'b0;
            gone_q <= 1'b0;
          end

          // A second expiry does not free the ID. Memory may still answer, and its data must
          // not reach a later read that reuses the ID.
          if (to_end && (to_tid_q == gi)) begin
            state_q <= (gone_q || ends_now) ? ID_IDLE : ID_ORPH;
            lost_q <= to_lost_q && !ends_now;
            age_q <= 2'd0;
            exp_q <= 1'b0;
          end
        end
      end

      assign id_state[gi*2+:2] = state_q;
      assign id_cnt[gi] = cnt_q;
      assign id_err[gi] = err_q;
      assign id_poison[gi] = poison_q;
      assign id_lost[gi] = lost_q;
      assign id_exp[gi] = expired;
      if (gi < SLICES * (1 << LID_W)) begin : g_blocked
        assign home_mrd_blocked[gi] = (state_q == ID_TOUT) || (state_q == ID_ORPH);
      end
      assign pick_now[gi] = (ts_q == TS_IDLE) && pick_onehot_q[gi] && expired &&
          !(r1_valid_q && !r1_outside && (r1_tid == gi));
    end
  endgenerate

  // READ ADDRESS LOG
  // Addresses are kept per ID only for the error log.
  wire [LINE_W-1:0] log_line;
  wire log_re = r1_needs_ram || to_ram_rd;

  bl2_ram_1r1w #(
      .DEPTH(IDS),
      .WIDTH(LINE_W)
  ) u_addr_log (
      .clk(clk),
      .re(log_re),
      .raddr(r1_needs_ram ? r1_tid : to_tid_q),
      .rdata(log_line),
      .we(ar_fire),
      .waddr(ar_tid),
      .wdata(arq_head[LINE_W-1:0])
  );

  // FORWARD FROM THE BUFFER
  wire [FQ_W-1:0] fwdq_head;
  wire [PWB_W-1:0] fq_idx = fwdq_head[SEL_W+LID_W+:PWB_W];
  reg fw_beat_q;
  reg f1_valid_q;
  reg f1_fresh_q;
  reg [SEL_W-1:0] f1_sel_q;
  reg [LID_W-1:0] f1_lid_q;
  reg f1_beat_q;
  reg [BEAT_W:0] f1_hold_q;
  wire f1_taken;
  wire f1_free = !f1_valid_q || f1_taken;
  wire f0_read = !fwdq_empty && f1_free;
  wire f0_done = f0_read && fw_beat_q;
  wire [BEAT_W:0] f1_data = f1_fresh_q ? fwd_rdata : f1_hold_q;

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] fwdq_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(FQ_W)
  ) u_fwdq (
      .clk(clk),
      .rst_n(rst_n),
      .push(b_move && b_hit_q),
      .wdata({b_idx_q, b_sel_q, b_lid_q}),
      .pop(f0_done),
      .rdata(fwdq_head),
      .full(fwdq_full),
      .empty(fwdq_empty),
      .count(fwdq_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_beat_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f1_fresh_q <= 1'b0;
      f1_sel_q <= {SEL_W{1'b0}};
      f1_lid_q <= {LID_W{1'b0}};
      f1_beat_q <= 1'b0;
    end else begin
      if (f0_read) fw_beat_q <= !fw_beat_q;
      if (f1_free) begin
        f1_valid_q <= f0_read;
        f1_fresh_q <= f0_read;
        if (f0_read) begin
          f1_sel_q <= fwdq_head[LID_W+:SEL_W];
          f1_lid_q <= fwdq_head[LID_W-1:0];
          f1_beat_q <= fw_beat_q;
        end
      end else begin
        f1_fresh_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (f1_valid_q && !f1_taken) f1_hold_q <= f1_data;
  end

  // RETURN TO THE SLICES
  // Memory data always wins the slice's return bus because R is never stalled, then timeout
  // poison, then buffer forwards.
  // Any memory beat for the slice holds the poison beat back, not only a delivered one, to keep
  // the read-ID table out of the path into the entries.
  assign to_taken = to_ret_valid && !(r1_valid_q && (r1_sel == to_sel));
  assign f1_taken = f1_valid_q && !(r1_deliver && (r1_sel == f1_sel_q)) &&
      !(to_ret_valid && (to_sel == f1_sel_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_mret_valid <= {SLICES{1'b0}};
      home_mret_id <= {SLICES * LID_W{1'b0}};
      home_mret_beat <= {SLICES{1'b0}};
      home_mret_poison <= {SLICES{1'b0}};
    end else begin
      for (i = 0; i < SLICES; i = i + 1) begin
        home_mret_valid[i] <= 1'b0;
        if (r1_deliver && (r1_sel == i[SEL_W-1:0])) begin
          home_mret_valid[i] <= 1'b1;
          home_mret_id[i*LID_W+:LID_W] <= r1_id_q[LID_W-1:0];
          home_mret_beat[i] <= r1_beat;
          home_mret_poison[i] <= r1_user_q | r1_bad_resp | id_poison[r1_tid];
        end else if (to_taken && (to_sel == i[SEL_W-1:0])) begin
          home_mret_valid[i] <= 1'b1;
          home_mret_id[i*LID_W+:LID_W] <= to_tid_q[LID_W-1:0];
          home_mret_beat[i] <= to_beat_q;
          home_mret_poison[i] <= 1'b1;
        end else if (f1_taken && (f1_sel_q == i[SEL_W-1:0])) begin
          home_mret_valid[i] <= 1'b1;
          home_mret_id[i*LID_W+:LID_W] <= f1_lid_q;
          home_mret_beat[i] <= f1_beat_q;
          home_mret_poison[i] <= f1_data[BEAT_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLICES; i = i + 1) begin
      if (r1_deliver && (r1_sel == i[SEL_W-1:0])) begin
        home_mret_data[i*BEAT_W+:BEAT_W] <= r1_data_q;
      end else if (to_taken && (to_sel == i[SEL_W-1:0])) begin
        home_mret_data[i*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
      end else if (f1_taken && (f1_sel_q == i[SEL_W-1:0])) begin
        home_mret_data[i*BEAT_W+:BEAT_W] <= f1_data[BEAT_W-1:0];
      end
    end
  end

  // POSTED WRITE BUFFER
  wire pwb_evt_valid;
  wire [7:0] pwb_evt_code;
  wire [BL2_PA_W-1:0] pwb_evt_addr;
  wire [15:0] pwb_evt_syndrome;

  bl2_home_pwb #(
      .SLICES(SLICES),
      .PWB_LINES(PWB_LINES)
  ) u_pwb (
      .clk(clk),
      .rst_n(rst_n),
      .home_mwr_valid(home_mwr_valid),
      .home_mwr_ready(home_mwr_ready),
      .home_mwr_id(home_mwr_id),
      .home_mwr_line(home_mwr_line),
      .home_mwr_beat(home_mwr_beat),
      .home_mwr_data(home_mwr_data),
      .home_mwr_poison(home_mwr_poison),
      .home_mwr_done_valid(home_mwr_done_valid),
      .home_mwr_done_id(home_mwr_done_id),
      .pwb_cmp_line(a_line_q),
      .pwb_cmp_hit(pwb_hit),
      .pwb_cmp_idx(pwb_hit_idx),
      .pwb_fwd_take(a_fwd_inc),
      .pwb_fwd_re(f0_read),
      .pwb_fwd_idx(fq_idx),
      .pwb_fwd_beat(fw_beat_q),
      .pwb_fwd_done(f0_done),
      .pwb_fwd_rdata(fwd_rdata),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .pwb_done_ok(pwb_done_ok),
      .pwb_done_fail(pwb_done_fail),
      .pwb_done_line(pwb_done_line),
      .pwb_tick(tick),
      .pwb_evt_block(ev_ram_q),
      .pwb_evt_valid(pwb_evt_valid),
      .pwb_evt_code(pwb_evt_code),
      .pwb_evt_addr(pwb_evt_addr),
      .pwb_evt_syndrome(pwb_evt_syndrome)
  );

  // EVENTS
  // Events that need the address log are booked one cycle ahead, when the log is read, and
  // write response events take the free cycles.
  reg [7:0] ev_code_q;
  reg [15:0] ev_syn_q;
  reg ev_addr_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ram_q <= 1'b0;
      ev_code_q <= 8'd0;
      ev_syn_q <= 16'd0;
      ev_addr_ok_q <= 1'b0;
      home_evt_valid <= 1'b0;
      home_evt_code <= 8'd0;
      home_evt_addr <= {BL2_PA_W{1'b0}};
      home_evt_syndrome <= 16'd0;
    end else begin
      ev_ram_q <= log_re;
      if (r1_needs_ram) begin
        ev_code_q <= (r1_evt_stray || r1_evt_late) ? BL2_HOME_EVT_RD_STRAY : BL2_HOME_EVT_RD_RESP;
        ev_syn_q <= {6'd0, r1_resp_q, r1_id_q};
        ev_addr_ok_q <= !r1_evt_stray;
      end else if (to_ram_rd) begin
        ev_code_q <= to_lost_q ? BL2_HOME_EVT_RD_LOST : BL2_HOME_EVT_RD_TIMEOUT;
        ev_syn_q <= {8'd0, {(ID_W - TID_W) {1'b0}}, to_tid_q};
        ev_addr_ok_q <= 1'b1;
      end

      home_evt_valid <= 1'b0;
      if (ev_ram_q) begin
        home_evt_valid <= 1'b1;
        home_evt_code <= ev_code_q;
        home_evt_addr <= ev_addr_ok_q ? {log_line, {BL2_LINE_OFF_W{1'b0}}} : {BL2_PA_W{1'b0}};
        home_evt_syndrome <= ev_syn_q;
      end else if (pwb_evt_valid) begin
        home_evt_valid <= 1'b1;
        home_evt_code <= pl_full ? BL2_HOME_EVT_WR_LIST_FULL :
            pwb_done_fail ? BL2_HOME_EVT_WR_POISON : pwb_evt_code;
        home_evt_addr <= pwb_evt_addr;
        home_evt_syndrome <= pwb_evt_syndrome;
      end
    end
  end

endmodule
