// AXI4 DMA slave front end that splits bursts into line operations for the slices
module bl2_io_front #(
    parameter integer SLICES = 4,
    parameter integer ROB_LINES = 32,
    parameter integer WBUF_LINES = 64,
    parameter integer WINDOW_JOBS = 1
) (
    clk,
    rst_n,
    init_done,
    ras_addr_lo,
    ras_addr_hi,
    ras_rsv_base,
    ras_rsv_size,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_ruser,
    iof_req_valid,
    iot_req_ready,
    iof_req_write,
    iof_req_tag,
    iof_req_line,
    iof_req_win,
    iof_req_data,
    iof_req_strb,
    iot_ret_valid,
    iof_ret_ready,
    iot_ret_write,
    iot_ret_tag,
    iot_ret_beat,
    iot_ret_data,
    iot_ret_poison,
    io_evt_valid,
    io_evt_code,
    io_evt_addr,
    io_evt_syndrome
);

`include "bl2_defs.vh"
`include "bl2_regs.vh"

  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer ID_W = BL2_AXIS_ID_W;
  localparam integer TAG_W = 5;
  localparam integer SEL_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam integer BQ = BL2_AXIS_RD_OUT;  // bursts in flight per direction
  localparam integer BQ_W = $clog2(BL2_AXIS_RD_OUT);
  localparam integer ROB_W = $clog2(ROB_LINES);
  localparam integer NL_W = 8;  // lines per burst, up to 128
  localparam integer RS_W = ID_W + BEAT_W + 1 + 2 + 1;
  localparam [31:0] BQ_WORD = BL2_AXIS_RD_OUT;
  localparam [31:0] ROB_WORD = ROB_LINES;
  localparam [BQ_W:0] BQ_FULL = BQ_WORD[BQ_W:0];
  localparam [ROB_W:0] ROB_FULL = ROB_WORD[ROB_W:0];
  localparam integer WBUF_W = $clog2(WBUF_LINES);
  localparam [31:0] WBUF_WORD = WBUF_LINES;
  localparam [WBUF_W:0] WBUF_FULL = WBUF_WORD[WBUF_W:0];
  localparam integer WBUF_DATA_W = 2 * BEAT_W + 2 * BL2_AXI_STRB_W;

  localparam [8:0] PAGE_BEATS = 9'd128;  // 4 KB of 32-byte beats
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [1:0] AXI_OKAY = 2'b00;
  localparam [1:0] AXI_SLVERR = 2'b10;
  localparam [1:0] AXI_DECERR = 2'b11;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [LINE_W-1:0] ras_addr_lo;
  input wire [LINE_W:0] ras_addr_hi;
  input wire [LINE_W-1:0] ras_rsv_base;
  input wire [LINE_W:0] ras_rsv_size;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [ID_W-1:0] s_axi_awid;
  input wire [BL2_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [7:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [BL2_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [BL2_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [ID_W-1:0] s_axi_arid;
  input wire [BL2_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [7:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [ID_W-1:0] s_axi_rid;
  output wire [BL2_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire [BL2_AXI_USER_W-1:0] s_axi_ruser;
  output wire [SLICES-1:0] iof_req_valid;
  input wire [SLICES-1:0] iot_req_ready;
  output wire iof_req_write;
  output wire [TAG_W-1:0] iof_req_tag;
  output wire [LINE_W-1:0] iof_req_line;
  output wire iof_req_win;  // io_job_win, the line field holds the window line index
  output wire [2*BEAT_W-1:0] iof_req_data;
  output wire [2*BL2_AXI_STRB_W-1:0] iof_req_strb;
  input wire [SLICES-1:0] iot_ret_valid;
  output wire [SLICES-1:0] iof_ret_ready;
  input wire [SLICES-1:0] iot_ret_write;
  input wire [SLICES*TAG_W-1:0] iot_ret_tag;
  input wire [SLICES-1:0] iot_ret_beat;
  input wire [SLICES*BEAT_W-1:0] iot_ret_data;
  input wire [SLICES-1:0] iot_ret_poison;
  output reg io_evt_valid;
  output reg [7:0] io_evt_code;
  output reg [BL2_PA_W-1:0] io_evt_addr;
  output reg [15:0] io_evt_syndrome;

  integer i;

  function [SEL_W-1:0] line_slice;
    input [BL2_SLICE_IDX_W-1:0] line_low;
    begin
      line_slice = {SEL_W{1'b0}};
      if (SLICES > 1) line_slice = line_low[SEL_W-1:0];
    end
  endfunction

  // SHAPE CHECKS
  // Only bursts of whole aligned lines inside one 4 KB page are carried. Anything else is
  // answered SLVERR and logged.
  wire ar_shape_ok = (s_axi_arburst == AXI_INCR) && (s_axi_arsize == AXI_SIZE_32) &&
      (s_axi_araddr[BL2_LINE_OFF_W-1:0] == {BL2_LINE_OFF_W{1'b0}}) && s_axi_arlen[0] &&
      (({2'b00, s_axi_araddr[11:5]} + {1'b0, s_axi_arlen}) < PAGE_BEATS);
  wire aw_shape_ok = (s_axi_awburst == AXI_INCR) && (s_axi_awsize == AXI_SIZE_32) &&
      (s_axi_awaddr[BL2_LINE_OFF_W-1:0] == {BL2_LINE_OFF_W{1'b0}}) && s_axi_awlen[0] &&
      (({2'b00, s_axi_awaddr[11:5]} + {1'b0, s_axi_awlen}) < PAGE_BEATS);

  // RANGE AND WINDOW DECODE
  // A burst goes to the window only when all its lines lie in it, and to the coherent space
  // only when all its lines lie in [ADDR_LO, ADDR_HI) and none in the window. Any other burst
  // is answered DECERR. A burst that passes the shape check stays inside one 4 KB page, so its
  // last line differs from the first only in the low six bits.
  // The window is taken in two steps, a copy of the registers and then the base, end and enable
  // together, two cycles behind the registers, so that the register block's wire and the add
  // of the end lie in separate cycles. Software writes them only while the block is disabled.
  reg [LINE_W-1:0] rsv_base_q;
  reg [LINE_W:0] rsv_size_q;
  reg [LINE_W-1:0] win_base_q;
  reg [LINE_W:0] win_end_q;
  reg win_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_base_q <= {LINE_W{1'b0}};
      rsv_size_q <= {(LINE_W + 1) {1'b0}};
      win_base_q <= {LINE_W{1'b0}};
      win_end_q <= {(LINE_W + 1) {1'b0}};
      win_on_q <= 1'b0;
    end else begin
      rsv_base_q <= ras_rsv_base;
      rsv_size_q <= ras_rsv_size;
      win_base_q <= rsv_base_q;
      win_end_q <= {1'b0, rsv_base_q} + rsv_size_q;
      win_on_q <= (rsv_size_q != {(LINE_W + 1) {1'b0}});
    end
  end

  function [1:0] burst_place;  // {window, decode error}
    input [LINE_W-1:0] first;
    input [5:0] span;  // lines after the first
    input [LINE_W-1:0] addr_lo;
    input [LINE_W:0] addr_hi;
    input window_on;
    input [LINE_W-1:0] window_base;
    input [LINE_W:0] window_end;
    reg [LINE_W-1:0] last;
    reg in_range;
    reg win_all;
    reg win_any;
    begin
      last = {first[LINE_W-1:6], first[5:0] + span};
      in_range = (first >= addr_lo) && ({1'b0, last} < addr_hi);
      win_all = window_on && (first >= window_base) && ({1'b0, last} < window_end);
      win_any = window_on && ({1'b0, first} < window_end) && (last >= window_base);
      burst_place = {win_all, !win_all && (win_any || !in_range)};
    end
  endfunction

  wire [LINE_W-1:0] ar_first = s_axi_araddr[BL2_PA_W-1:BL2_LINE_OFF_W];
  wire [LINE_W-1:0] aw_first = s_axi_awaddr[BL2_PA_W-1:BL2_LINE_OFF_W];
  wire [1:0] ar_place = burst_place(ar_first, s_axi_arlen[6:1], ras_addr_lo, ras_addr_hi, win_on_q,
                                     win_base_q, win_end_q);
  wire [1:0] aw_place = burst_place(aw_first, s_axi_awlen[6:1], ras_addr_lo, ras_addr_hi, win_on_q,
                                     win_base_q, win_end_q);
  wire ar_win = ar_shape_ok && ar_place[1];
  wire aw_win = aw_shape_ok && aw_place[1];
  wire ar_decerr = ar_shape_ok && ar_place[0];
  wire aw_decerr = aw_shape_ok && aw_place[0];

  // Until the slices serve window jobs, a window burst is refused as a failed line.
  wire ar_win_refused = ar_win && (WINDOW_JOBS == 0);
  wire aw_win_refused = aw_win && (WINDOW_JOBS == 0);
  wire [LINE_W-1:0] ar_line = ar_win ? ar_first - win_base_q : ar_first;
  wire [LINE_W-1:0] aw_line = aw_win ? aw_first - win_base_q : aw_first;

  // PORT OPEN
  // The port opens in the cycle after the sweep reports its end, together with the core ports.
  reg open_q;
  wire port_open = open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= init_done;
  end

  // EVENT HOLDING
  reg ev_ar_q;
  reg ev_aw_q;
  reg ev_wl_q;
  reg ev_rf_q;  // read burst with a failed line
  reg ev_bf_q;  // write burst with a failed line
  reg [7:0] ev_ar_code_q;
  reg [7:0] ev_aw_code_q;
  reg [BL2_PA_W-1:0] ev_ar_addr_q;
  reg [BL2_PA_W-1:0] ev_aw_addr_q;
  // A burst event keeps its line and window flag. The window base is added a cycle after the
  // event is chosen, so that the burst queue read, the choice and the add are in separate cycles.
  reg [LINE_W-1:0] ev_wl_line_q;
  reg [LINE_W-1:0] ev_rf_line_q;
  reg [LINE_W-1:0] ev_bf_line_q;
  reg ev_wl_win_q;
  reg ev_rf_win_q;
  reg ev_bf_win_q;
  reg [15:0] ev_ar_syn_q;
  reg [15:0] ev_aw_syn_q;
  reg [15:0] ev_wl_syn_q;
  reg [15:0] ev_rf_syn_q;
  reg [15:0] ev_bf_syn_q;
  reg ev_out_q;  // chosen event, address not yet formed
  reg [7:0] ev_out_code_q;
  reg [BL2_PA_W-1:0] ev_out_addr_q;
  reg ev_out_win_q;
  reg [15:0] ev_out_syn_q;

  // READ BURSTS
  reg [BQ*ID_W-1:0] rb_id_q;
  reg [BQ*LINE_W-1:0] rb_line_q;
  reg [BQ*NL_W-1:0] rb_lines_q;
  reg [BQ*9-1:0] rb_beats_q;
  reg [BQ-1:0] rb_err_q;  // refused, no line read
  reg [BQ-1:0] rb_dec_q;
  reg [BQ-1:0] rb_win_q;
  reg [BQ-1:0] rb_fail_q;  // a line failed, logged as code 5
  reg [BQ_W-1:0] rb_wp_q;
  reg [BQ_W-1:0] rb_ip_q;
  reg [BQ_W-1:0] rb_rp_q;
  reg [BQ_W:0] rb_cnt_q;  // accepted, last R beat not yet taken
  reg [BQ_W:0] rb_ocnt_q;  // accepted, last R beat not yet queued
  reg [BQ_W:0] rb_icnt_q;  // accepted, lines not all issued
  reg [NL_W-1:0] ri_off_q;

  wire ar_fire = s_axi_arvalid && s_axi_arready;
  wire r_last_fire = s_axi_rvalid && s_axi_rready && s_axi_rlast;

  assign s_axi_arready = port_open && (rb_cnt_q < BQ_FULL) && !ev_ar_q;

  // READ LINE ISSUE
  wire [LINE_W-1:0] ri_line = rb_line_q[rb_ip_q*LINE_W+:LINE_W] + {{(LINE_W - NL_W) {1'b0}}, ri_off_q};
  wire ri_err = rb_err_q[rb_ip_q];
  wire ri_last = (ri_off_q + 1'b1) == rb_lines_q[rb_ip_q*NL_W+:NL_W];
  reg [ROB_W:0] rob_cnt_q;
  reg [ROB_W-1:0] rob_wp_q;
  wire ri_want = (rb_icnt_q != 0) && !ri_err && (rob_cnt_q < ROB_FULL);
  wire ri_skip = (rb_icnt_q != 0) && ri_err;

  // WRITE BURSTS
  reg [BQ*ID_W-1:0] wb_id_q;
  reg [BQ*LINE_W-1:0] wb_line_q;  // first line, or first window index
  reg [BQ*9-1:0] wb_beats_q;
  reg [BQ*NL_W-1:0] wb_lines_q;
  reg [BQ-1:0] wb_err_q;  // answered SLVERR, no line sent
  reg [BQ-1:0] wb_noacc_q;  // refused at acceptance, W data not buffered
  reg [BQ-1:0] wb_dec_q;
  reg [BQ-1:0] wb_win_q;
  reg [BQ-1:0] wb_fail_q;  // a line failed, logged as code 5
  reg [BQ-1:0] wb_poison_q;  // a partial write met a poisoned line
  reg [BQ*NL_W-1:0] wb_out_q;  // lines sent and not yet visible
  reg [BQ_W-1:0] wb_wp_q;
  reg [BQ_W-1:0] wb_ip_q;  // burst whose lines are being sent
  reg [BQ_W-1:0] wb_dp_q;  // burst taking W beats
  reg [BQ_W-1:0] wb_bp_q;
  reg [BQ_W:0] wb_cnt_q;
  reg [BQ_W:0] wb_icnt_q;  // accepted, lines not all sent
  reg [BQ_W:0] wb_dcnt_q;  // accepted, W not all taken
  reg [8:0] wd_beat_q;
  reg [NL_W-1:0] wi_off_q;

  wire aw_fire = s_axi_awvalid && s_axi_awready;

  assign s_axi_awready = port_open && (wb_cnt_q < BQ_FULL) && !ev_aw_q;

  // WRITE DATA INTO THE BURST BUFFER
  // AWLEN bounds a burst, and a WLAST on any other beat fails it. Its lines wait in the buffer
  // until its last beat is in, so that a failed burst sends none of them. The buffer holds the
  // largest legal burst, 64 lines.
  reg [BEAT_W-1:0] wd_hold_q;
  reg [BL2_AXI_STRB_W-1:0] wd_hold_strb_q;
  reg [WBUF_W-1:0] wbuf_wp_q;
  reg [WBUF_W-1:0] wbuf_rp_q;
  reg [WBUF_W:0] wbuf_cnt_q;
  wire wd_active = (wb_dcnt_q != 0) && port_open;
  wire wd_err = wb_err_q[wb_dp_q];
  wire wd_noacc = wb_noacc_q[wb_dp_q];
  wire wd_beat1 = wd_beat_q[0];
  wire wd_last = (wd_beat_q + 1'b1) == wb_beats_q[wb_dp_q*9+:9];
  wire wd_room = wd_noacc || (wbuf_cnt_q < WBUF_FULL);

  assign s_axi_wready = wd_active && wd_room && !ev_wl_q;

  wire w_fire = s_axi_wvalid && s_axi_wready;
  wire wd_fault = w_fire && (s_axi_wlast != wd_last) && !wd_err;
  wire wbuf_we = w_fire && wd_beat1 && !wd_noacc;

  // WRITE LINE ISSUE
  // The burst at the issue pointer goes once all its data is in. A failed burst drops its
  // buffered lines in one step. A line is read from the buffer into the line register, and
  // a line with no strobe set is skipped there.
  reg wl_valid_q;
  reg [LINE_W-1:0] wl_line_q;
  reg wl_win_q;
  reg [2*BEAT_W-1:0] wl_data_q;
  reg [2*BL2_AXI_STRB_W-1:0] wl_strb_q;
  reg [BQ_W-1:0] wl_burst_q;
  reg wr_rd_q;  // buffer read in flight
  reg [LINE_W-1:0] wr_line_q;
  reg wr_win_q;
  reg [BQ_W-1:0] wr_burst_q;
  wire wl_fire;
  wire [WBUF_DATA_W-1:0] wbuf_rdata;
  wire wi_head = (wb_icnt_q != 0) && (wb_icnt_q != wb_dcnt_q);
  wire wi_drop = wi_head && wb_err_q[wb_ip_q];
  wire wi_last = (wi_off_q + 1'b1) == wb_lines_q[wb_ip_q*NL_W+:NL_W];
  wire wi_read = wi_head && !wb_err_q[wb_ip_q] && !wr_rd_q && (!wl_valid_q || wl_fire);
  wire [WBUF_W:0] wi_dropped = wb_noacc_q[wb_ip_q] ? {(WBUF_W + 1) {1'b0}} :
      wb_lines_q[wb_ip_q*NL_W+:WBUF_W+1];
  wire wr_line_ok = (wbuf_rdata[2*BEAT_W+:2*BL2_AXI_STRB_W] != {2 * BL2_AXI_STRB_W{1'b0}});

  bl2_ram_1r1w #(
      .DEPTH(WBUF_LINES),
      .WIDTH(WBUF_DATA_W)
  ) u_wbuf (
      .clk(clk),
      .re(wi_read),
      .raddr(wbuf_rp_q),
      .rdata(wbuf_rdata),
      .we(wbuf_we),
      .waddr(wbuf_wp_q),
      .wdata({s_axi_wstrb, wd_hold_strb_q, s_axi_wdata, wd_hold_q})
  );

  // SAME-ID WRITE ORDER
  // A line of a burst waits while an earlier burst of its AWID has a line not yet visible,
  // because lines in different slices complete in any order. Lines are sent in burst order, so
  // only earlier bursts can have lines out. A freed slot has none.
  wire [BQ-1:0] wl_order_wait;
  wire [ID_W-1:0] wl_id = wb_id_q[wl_burst_q*ID_W+:ID_W];

  genvar gb;
  generate
    for (gb = 0; gb < BQ; gb = gb + 1) begin : g_order
      localparam [BQ_W-1:0] SLOT = gb;
      assign wl_order_wait[gb] = (wb_id_q[gb*ID_W+:ID_W] == wl_id) &&
          (wb_out_q[gb*NL_W+:NL_W] != {NL_W{1'b0}}) && (SLOT != wl_burst_q);
    end
  endgenerate

  wire wl_ready = wl_valid_q && (wl_order_wait == {BQ{1'b0}});

  // REQUEST BUS
  // Read and write line operations share one bus to the slices and alternate when both wait.
  reg prefer_wr_q;
  wire wr_go = wl_ready && (!ri_want || prefer_wr_q);
  wire rd_go = ri_want && !wr_go;
  wire [SEL_W-1:0] req_slice = wr_go ? line_slice(wl_line_q[BL2_SLICE_IDX_W-1:0]) :
      line_slice(ri_line[BL2_SLICE_IDX_W-1:0]);
  wire req_any = wr_go || rd_go;
  wire req_fire = req_any && iot_req_ready[req_slice];
  wire ri_fire = rd_go && req_fire;

  assign wl_fire = wr_go && req_fire;

  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_req
      assign iof_req_valid[gs] = req_any && (req_slice == gs);
    end
  endgenerate

  assign iof_req_write = wr_go;
  assign iof_req_tag = wr_go ? {{(TAG_W - BQ_W) {1'b0}}, wl_burst_q} :
      {{(TAG_W - ROB_W) {1'b0}}, rob_wp_q};
  assign iof_req_line = wr_go ? wl_line_q : ri_line;
  assign iof_req_win = wr_go ? wl_win_q : rb_win_q[rb_ip_q];
  assign iof_req_data = wl_data_q;
  assign iof_req_strb = wl_strb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prefer_wr_q <= 1'b0;
    else if (req_fire) prefer_wr_q <= rd_go;
  end

  // RETURNS FROM THE SLICES
  wire [SLICES-1:0] ret_grant;
  reg [SEL_W-1:0] ret_sel;
  wire ret_fire = (iot_ret_valid != {SLICES{1'b0}});

  always @* begin
    ret_sel = {SEL_W{1'b0}};
    for (i = 0; i < SLICES; i = i + 1) begin
      if (ret_grant[i]) ret_sel = i[SEL_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(SLICES)
  ) u_ret_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(iot_ret_valid),
      .adv(ret_fire),
      .grant(ret_grant)
  );

  assign iof_ret_ready = ret_grant;

  wire ret_write = iot_ret_write[ret_sel];
  wire [TAG_W-1:0] ret_tag = iot_ret_tag[ret_sel*TAG_W+:TAG_W];
  wire ret_beat = iot_ret_beat[ret_sel];
  wire ret_rd = ret_fire && !ret_write;
  wire ret_wr = ret_fire && ret_write;
  wire [BQ_W-1:0] ret_burst = ret_tag[BQ_W-1:0];
  wire [ROB_W-1:0] ret_slot = ret_tag[ROB_W-1:0];

  // READ REORDER BUFFER
  reg [ROB_LINES*2-1:0] rob_got_q;
  reg [ROB_W-1:0] rob_rp_q;
  reg [ROB_LINES*2-1:0] rob_poison_q;
  wire rob_rd;
  reg rob_rd_beat_q;
  wire rob_free_slot = rob_rd && rob_rd_beat_q;
  wire [BEAT_W-1:0] rob_rdata;

  bl2_ram_1r1w #(
      .DEPTH(ROB_LINES * 2),
      .WIDTH(BEAT_W)
  ) u_rob (
      .clk(clk),
      .re(rob_rd),
      .raddr({rob_rp_q, rob_rd_beat_q}),
      .rdata(rob_rdata),
      .we(ret_rd),
      .waddr({ret_slot, ret_beat}),
      .wdata(iot_ret_data[ret_sel*BEAT_W+:BEAT_W])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_got_q <= {ROB_LINES * 2{1'b0}};
      rob_poison_q <= {ROB_LINES * 2{1'b0}};
      rob_wp_q <= {ROB_W{1'b0}};
      rob_rp_q <= {ROB_W{1'b0}};
      rob_cnt_q <= {(ROB_W + 1) {1'b0}};
    end else begin
      if (ret_rd) begin
        rob_got_q[{ret_slot, ret_beat}] <= 1'b1;
        rob_poison_q[{ret_slot, ret_beat}] <= iot_ret_poison[ret_sel];
      end
      if (rob_free_slot) begin
        rob_got_q[{rob_rp_q, 1'b0}] <= 1'b0;
        rob_got_q[{rob_rp_q, 1'b1}] <= 1'b0;
        rob_rp_q <= rob_rp_q + 1'b1;
      end
      if (ri_fire) rob_wp_q <= rob_wp_q + 1'b1;
      if (ri_fire && !rob_free_slot) rob_cnt_q <= rob_cnt_q + 1'b1;
      else if (rob_free_slot && !ri_fire) rob_cnt_q <= rob_cnt_q - 1'b1;
    end
  end

  // READ RESPONSE
  // Bursts answer in acceptance order, which keeps every ARID in order. A refused burst
  // still returns its full length, with SLVERR or DECERR on every beat.
  reg [8:0] ro_beat_q;
  reg rs_inflight_q;
  reg rs_inflight_last_q;
  reg rs_inflight_poison_q;
  wire [2:0] rs_count;
  wire rs_empty;
  wire [RS_W-1:0] rs_head;
  wire ro_active = (rb_ocnt_q != 0);
  wire ro_err = rb_err_q[rb_rp_q];
  wire [ID_W-1:0] ro_id = rb_id_q[rb_rp_q*ID_W+:ID_W];
  wire ro_last = (ro_beat_q + 1'b1) == rb_beats_q[rb_rp_q*9+:9];
  wire rs_room = (rs_count + {2'b00, rs_inflight_q}) < 3'd3;
  wire ro_line_ready = (rob_got_q[{rob_rp_q, 1'b0}] && rob_got_q[{rob_rp_q, 1'b1}]);
  wire ro_line_poison = rob_poison_q[{rob_rp_q, 1'b0}] || rob_poison_q[{rob_rp_q, 1'b1}];
  wire ro_err_push = ro_active && ro_err && rs_room && !rs_inflight_q && !ev_rf_q;

  assign rob_rd = ro_active && !ro_err && rs_room && ro_line_ready && !ev_rf_q;

  wire ro_step = rob_rd || ro_err_push;
  wire ro_done = ro_step && ro_last;
  wire ro_line_fail = rob_rd && ro_line_poison;
  wire ro_fail = rb_fail_q[rb_rp_q] || ro_line_fail;
  wire [1:0] ro_err_resp = rb_dec_q[rb_rp_q] ? AXI_DECERR : AXI_SLVERR;
  reg [ID_W-1:0] rs_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_beat_q <= 9'd0;
      rob_rd_beat_q <= 1'b0;
      rs_inflight_q <= 1'b0;
      rs_inflight_last_q <= 1'b0;
      rs_inflight_poison_q <= 1'b0;
      rs_id_q <= {ID_W{1'b0}};
    end else begin
      rs_inflight_q <= rob_rd;
      rs_inflight_last_q <= ro_last;
      rs_inflight_poison_q <= ro_line_poison;
      rs_id_q <= ro_id;
      if (rob_rd) rob_rd_beat_q <= !rob_rd_beat_q;
      if (ro_done) ro_beat_q <= 9'd0;
      else if (ro_step) ro_beat_q <= ro_beat_q + 1'b1;
    end
  end

  // Both beats of a poisoned line carry RUSER and SLVERR, even when only one beat was bad.
  wire [1:0] rs_resp = rs_inflight_poison_q ? AXI_SLVERR : AXI_OKAY;
  wire [RS_W-1:0] rs_in = rs_inflight_q ?
      {rs_id_q, rob_rdata, rs_inflight_poison_q, rs_resp, rs_inflight_last_q} :
      {ro_id, {BEAT_W{1'b0}}, rb_fail_q[rb_rp_q], ro_err_resp, ro_last};

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire rskid_full_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(RS_W)
  ) u_rskid (
      .clk(clk),
      .rst_n(rst_n),
      .push(rs_inflight_q || ro_err_push),
      .wdata(rs_in),
      .pop(s_axi_rvalid && s_axi_rready),
      .rdata(rs_head),
      .full(rskid_full_unused),
      .empty(rs_empty),
      .count(rs_count)
  );

  assign s_axi_rvalid = !rs_empty;
  assign s_axi_rid = rs_head[RS_W-1-:ID_W];
  assign s_axi_rdata = rs_head[4+:BEAT_W];
  assign s_axi_ruser = rs_head[3];
  assign s_axi_rresp = rs_head[2:1];
  assign s_axi_rlast = rs_head[0];

  // READ BURST QUEUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_id_q <= {BQ * ID_W{1'b0}};
      rb_line_q <= {BQ * LINE_W{1'b0}};
      rb_lines_q <= {BQ * NL_W{1'b0}};
      rb_beats_q <= {BQ * 9{1'b0}};
      rb_err_q <= {BQ{1'b0}};
      rb_dec_q <= {BQ{1'b0}};
      rb_win_q <= {BQ{1'b0}};
      rb_fail_q <= {BQ{1'b0}};
      rb_wp_q <= {BQ_W{1'b0}};
      rb_ip_q <= {BQ_W{1'b0}};
      rb_rp_q <= {BQ_W{1'b0}};
      rb_cnt_q <= {(BQ_W + 1) {1'b0}};
      rb_ocnt_q <= {(BQ_W + 1) {1'b0}};
      rb_icnt_q <= {(BQ_W + 1) {1'b0}};
      ri_off_q <= {NL_W{1'b0}};
    end else begin
      if (ar_fire) begin
        rb_id_q[rb_wp_q*ID_W+:ID_W] <= s_axi_arid;
        rb_line_q[rb_wp_q*LINE_W+:LINE_W] <= ar_line;
        rb_lines_q[rb_wp_q*NL_W+:NL_W] <= s_axi_arlen[7:1] + 1'b1;
        rb_beats_q[rb_wp_q*9+:9] <= {1'b0, s_axi_arlen} + 1'b1;
        rb_err_q[rb_wp_q] <= !ar_shape_ok || ar_decerr || ar_win_refused;
        rb_dec_q[rb_wp_q] <= ar_decerr;
        rb_win_q[rb_wp_q] <= ar_win;
        rb_fail_q[rb_wp_q] <= ar_win_refused;
        rb_wp_q <= rb_wp_q + 1'b1;
      end

      if (ro_line_fail) rb_fail_q[rb_rp_q] <= 1'b1;

      if ((ri_fire && ri_last) || ri_skip) begin
        rb_ip_q <= rb_ip_q + 1'b1;
        ri_off_q <= {NL_W{1'b0}};
      end else if (ri_fire) begin
        ri_off_q <= ri_off_q + 1'b1;
      end

      if (ro_done) rb_rp_q <= rb_rp_q + 1'b1;

      rb_cnt_q <= rb_cnt_q + {{BQ_W{1'b0}}, ar_fire} - {{BQ_W{1'b0}}, r_last_fire};
      rb_ocnt_q <= rb_ocnt_q + {{BQ_W{1'b0}}, ar_fire} - {{BQ_W{1'b0}}, ro_done};
      rb_icnt_q <= rb_icnt_q + {{BQ_W{1'b0}}, ar_fire} -
          {{BQ_W{1'b0}}, (ri_fire && ri_last) || ri_skip};
    end
  end

  // WRITE BURST QUEUE
  wire b_ready_now;
  wire b_fire = s_axi_bvalid && s_axi_bready;
  wire aw_noacc = !aw_shape_ok || aw_decerr || aw_win_refused;
  wire wi_step = wi_drop || (wi_read && wi_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_id_q <= {BQ * ID_W{1'b0}};
      wb_line_q <= {BQ * LINE_W{1'b0}};
      wb_beats_q <= {BQ * 9{1'b0}};
      wb_lines_q <= {BQ * NL_W{1'b0}};
      wb_err_q <= {BQ{1'b0}};
      wb_noacc_q <= {BQ{1'b0}};
      wb_dec_q <= {BQ{1'b0}};
      wb_win_q <= {BQ{1'b0}};
      wb_fail_q <= {BQ{1'b0}};
      wb_poison_q <= {BQ{1'b0}};
      wb_out_q <= {BQ * NL_W{1'b0}};
      wb_wp_q <= {BQ_W{1'b0}};
      wb_ip_q <= {BQ_W{1'b0}};
      wb_dp_q <= {BQ_W{1'b0}};
      wb_bp_q <= {BQ_W{1'b0}};
      wb_cnt_q <= {(BQ_W + 1) {1'b0}};
      wb_icnt_q <= {(BQ_W + 1) {1'b0}};
      wb_dcnt_q <= {(BQ_W + 1) {1'b0}};
      wd_beat_q <= 9'd0;
      wd_hold_strb_q <= {BL2_AXI_STRB_W{1'b0}};
      wi_off_q <= {NL_W{1'b0}};
      wbuf_wp_q <= {WBUF_W{1'b0}};
      wbuf_rp_q <= {WBUF_W{1'b0}};
      wbuf_cnt_q <= {(WBUF_W + 1) {1'b0}};
      wr_rd_q <= 1'b0;
      wr_line_q <= {LINE_W{1'b0}};
      wr_win_q <= 1'b0;
      wr_burst_q <= {BQ_W{1'b0}};
      wl_valid_q <= 1'b0;
      wl_line_q <= {LINE_W{1'b0}};
      wl_win_q <= 1'b0;
      wl_burst_q <= {BQ_W{1'b0}};
    end else begin
      if (aw_fire) begin
        wb_id_q[wb_wp_q*ID_W+:ID_W] <= s_axi_awid;
        wb_line_q[wb_wp_q*LINE_W+:LINE_W] <= aw_line;
        wb_beats_q[wb_wp_q*9+:9] <= {1'b0, s_axi_awlen} + 1'b1;
        wb_lines_q[wb_wp_q*NL_W+:NL_W] <= s_axi_awlen[7:1] + 1'b1;
        wb_err_q[wb_wp_q] <= aw_noacc;
        wb_noacc_q[wb_wp_q] <= aw_noacc;
        wb_dec_q[wb_wp_q] <= aw_decerr;
        wb_win_q[wb_wp_q] <= aw_win;
        wb_fail_q[wb_wp_q] <= aw_win_refused;
        wb_poison_q[wb_wp_q] <= 1'b0;
        wb_wp_q <= wb_wp_q + 1'b1;
      end

      // data
      if (w_fire) begin
        if (!wd_beat1) wd_hold_strb_q <= s_axi_wstrb;
        if (wd_last) begin
          wd_beat_q <= 9'd0;
          wb_dp_q <= wb_dp_q + 1'b1;
        end else begin
          wd_beat_q <= wd_beat_q + 1'b1;
        end
      end

      if (wd_fault) wb_err_q[wb_dp_q] <= 1'b1;

      // buffer
      if (wbuf_we) wbuf_wp_q <= wbuf_wp_q + 1'b1;
      if (wi_read) wbuf_rp_q <= wbuf_rp_q + 1'b1;
      else if (wi_drop) wbuf_rp_q <= wbuf_rp_q + wi_dropped[WBUF_W-1:0];
      wbuf_cnt_q <= wbuf_cnt_q + {{WBUF_W{1'b0}}, wbuf_we} - {{WBUF_W{1'b0}}, wi_read} -
          (wi_drop ? wi_dropped : {(WBUF_W + 1) {1'b0}});

      // issue
      if (wi_step) begin
        wb_ip_q <= wb_ip_q + 1'b1;
        wi_off_q <= {NL_W{1'b0}};
      end else if (wi_read) begin
        wi_off_q <= wi_off_q + 1'b1;
      end

      wr_rd_q <= wi_read;
      if (wi_read) begin
        wr_line_q <= wb_line_q[wb_ip_q*LINE_W+:LINE_W] + {{(LINE_W - NL_W) {1'b0}}, wi_off_q};
        wr_win_q <= wb_win_q[wb_ip_q];
        wr_burst_q <= wb_ip_q;
      end

      if (wl_fire) wl_valid_q <= 1'b0;
      if (wr_rd_q && wr_line_ok) begin
        wl_valid_q <= 1'b1;
        wl_line_q <= wr_line_q;
        wl_win_q <= wr_win_q;
        wl_burst_q <= wr_burst_q;
      end

      // lines out
      if (ret_wr && iot_ret_poison[ret_sel]) wb_poison_q[ret_burst] <= 1'b1;

      for (i = 0; i < BQ; i = i + 1) begin
        if ((wl_fire && (wl_burst_q == i[BQ_W-1:0])) && !(ret_wr && (ret_burst == i[BQ_W-1:0]))) begin
          wb_out_q[i*NL_W+:NL_W] <= wb_out_q[i*NL_W+:NL_W] + 1'b1;
        end else if (!(wl_fire && (wl_burst_q == i[BQ_W-1:0])) && (ret_wr && (ret_burst == i[BQ_W-1:0]))) begin
          wb_out_q[i*NL_W+:NL_W] <= wb_out_q[i*NL_W+:NL_W] - 1'b1;
        end
      end

      if (b_fire) wb_bp_q <= wb_bp_q + 1'b1;

      wb_cnt_q <= wb_cnt_q + {{BQ_W{1'b0}}, aw_fire} - {{BQ_W{1'b0}}, b_fire};
      wb_icnt_q <= wb_icnt_q + {{BQ_W{1'b0}}, aw_fire} - {{BQ_W{1'b0}}, wi_step};
      wb_dcnt_q <= wb_dcnt_q + {{BQ_W{1'b0}}, aw_fire} - {{BQ_W{1'b0}}, w_fire && wd_last};
    end
  end

  always @(posedge clk) begin
    if (w_fire && !wd_beat1) wd_hold_q <= s_axi_wdata;
    if (wr_rd_q && wr_line_ok) begin
      wl_data_q <= wbuf_rdata[2*BEAT_W-1:0];
      wl_strb_q <= wbuf_rdata[2*BEAT_W+:2*BL2_AXI_STRB_W];
    end
  end

  // WRITE RESPONSE
  // The oldest burst answers once all its lines have left the buffer and are visible.
  wire b_sent = (wb_cnt_q != wb_icnt_q);
  wire b_line_pending = (wl_valid_q && (wl_burst_q == wb_bp_q)) ||
      (wr_rd_q && (wr_burst_q == wb_bp_q));
  wire b_fail = wb_poison_q[wb_bp_q] || wb_fail_q[wb_bp_q];

  assign b_ready_now = (wb_cnt_q != 0) && b_sent && !b_line_pending &&
      (wb_out_q[wb_bp_q*NL_W+:NL_W] == {NL_W{1'b0}}) && !ev_bf_q;
  assign s_axi_bvalid = b_ready_now;
  assign s_axi_bid = wb_id_q[wb_bp_q*ID_W+:ID_W];
  assign s_axi_bresp = wb_dec_q[wb_bp_q] ? AXI_DECERR :
      (wb_err_q[wb_bp_q] || b_fail) ? AXI_SLVERR : AXI_OKAY;

  // EVENTS
  // Each source holds one event and stops its own channel until the event is out.

  wire [7:0] wd_awlen = wb_beats_q[wb_dp_q*9+:8] - 1'b1;
  wire [7:0] ro_arlen = rb_beats_q[rb_rp_q*9+:8] - 1'b1;
  wire [7:0] b_awlen = wb_beats_q[wb_bp_q*9+:8] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ar_q <= 1'b0;
      ev_aw_q <= 1'b0;
      ev_wl_q <= 1'b0;
      ev_rf_q <= 1'b0;
      ev_bf_q <= 1'b0;
      ev_ar_code_q <= 8'd0;
      ev_aw_code_q <= 8'd0;
      ev_ar_addr_q <= {BL2_PA_W{1'b0}};
      ev_aw_addr_q <= {BL2_PA_W{1'b0}};
      ev_wl_line_q <= {LINE_W{1'b0}};
      ev_rf_line_q <= {LINE_W{1'b0}};
      ev_bf_line_q <= {LINE_W{1'b0}};
      ev_wl_win_q <= 1'b0;
      ev_rf_win_q <= 1'b0;
      ev_bf_win_q <= 1'b0;
      ev_ar_syn_q <= 16'd0;
      ev_aw_syn_q <= 16'd0;
      ev_wl_syn_q <= 16'd0;
      ev_rf_syn_q <= 16'd0;
      ev_bf_syn_q <= 16'd0;
      ev_out_q <= 1'b0;
      ev_out_code_q <= 8'd0;
      ev_out_addr_q <= {BL2_PA_W{1'b0}};
      ev_out_win_q <= 1'b0;
      ev_out_syn_q <= 16'd0;
      io_evt_valid <= 1'b0;
      io_evt_code <= 8'd0;
      io_evt_addr <= {BL2_PA_W{1'b0}};
      io_evt_syndrome <= 16'd0;
    end else begin
      // output and window base
      io_evt_valid <= ev_out_q;
      if (ev_out_q) begin
        io_evt_code <= ev_out_code_q;
        io_evt_addr <= ev_out_win_q ?
            {ev_out_addr_q[BL2_PA_W-1:BL2_LINE_OFF_W] + win_base_q, {BL2_LINE_OFF_W{1'b0}}} :
            ev_out_addr_q;
        io_evt_syndrome <= ev_out_syn_q;
      end

      // choice
      ev_out_q <= 1'b0;
      ev_out_win_q <= 1'b0;
      if (ev_ar_q) begin
        ev_ar_q <= 1'b0;
        ev_out_q <= 1'b1;
        ev_out_code_q <= ev_ar_code_q;
        ev_out_addr_q <= ev_ar_addr_q;
        ev_out_syn_q <= ev_ar_syn_q;
      end else if (ev_aw_q) begin
        ev_aw_q <= 1'b0;
        ev_out_q <= 1'b1;
        ev_out_code_q <= ev_aw_code_q;
        ev_out_addr_q <= ev_aw_addr_q;
        ev_out_syn_q <= ev_aw_syn_q;
      end else if (ev_wl_q) begin
        ev_wl_q <= 1'b0;
        ev_out_q <= 1'b1;
        ev_out_code_q <= BL2_IO_EVT_WR_SHAPE;
        ev_out_addr_q <= {ev_wl_line_q, {BL2_LINE_OFF_W{1'b0}}};
        ev_out_win_q <= ev_wl_win_q;
        ev_out_syn_q <= ev_wl_syn_q;
      end else if (ev_rf_q) begin
        ev_rf_q <= 1'b0;
        ev_out_q <= 1'b1;
        ev_out_code_q <= BL2_IO_EVT_LINE_FAIL;
        ev_out_addr_q <= {ev_rf_line_q, {BL2_LINE_OFF_W{1'b0}}};
        ev_out_win_q <= ev_rf_win_q;
        ev_out_syn_q <= ev_rf_syn_q;
      end else if (ev_bf_q) begin
        ev_bf_q <= 1'b0;
        ev_out_q <= 1'b1;
        ev_out_code_q <= BL2_IO_EVT_LINE_FAIL;
        ev_out_addr_q <= {ev_bf_line_q, {BL2_LINE_OFF_W{1'b0}}};
        ev_out_win_q <= ev_bf_win_q;
        ev_out_syn_q <= ev_bf_syn_q;
      end

      if (ar_fire && (!ar_shape_ok || ar_decerr)) begin
        ev_ar_q <= 1'b1;
        ev_ar_code_q <= ar_shape_ok ? BL2_IO_EVT_RANGE : BL2_IO_EVT_RD_SHAPE;
        ev_ar_addr_q <= s_axi_araddr;
        ev_ar_syn_q <= {s_axi_arlen, s_axi_arid};
      end
      if (aw_fire && (!aw_shape_ok || aw_decerr)) begin
        ev_aw_q <= 1'b1;
        ev_aw_code_q <= aw_shape_ok ? BL2_IO_EVT_RANGE : BL2_IO_EVT_WR_SHAPE;
        ev_aw_addr_q <= s_axi_awaddr;
        ev_aw_syn_q <= {s_axi_awlen, s_axi_awid};
      end
      if (wd_fault) begin
        ev_wl_q <= 1'b1;
        ev_wl_line_q <= wb_line_q[wb_dp_q*LINE_W+:LINE_W];
        ev_wl_win_q <= wb_win_q[wb_dp_q];
        ev_wl_syn_q <= {wd_awlen, wb_id_q[wb_dp_q*ID_W+:ID_W]};
      end
      if (ro_done && ro_fail) begin
        ev_rf_q <= 1'b1;
        ev_rf_line_q <= rb_line_q[rb_rp_q*LINE_W+:LINE_W];
        ev_rf_win_q <= rb_win_q[rb_rp_q];
        ev_rf_syn_q <= {ro_arlen, ro_id};
      end
      if (b_fire && b_fail) begin
        ev_bf_q <= 1'b1;
        ev_bf_line_q <= wb_line_q[wb_bp_q*LINE_W+:LINE_W];
        ev_bf_win_q <= wb_win_q[wb_bp_q];
        ev_bf_syn_q <= {b_awlen, s_axi_bid};
      end
    end
  end

endmodule
