// Per-slice home agent with the memory request port and the cast-out trackers
module bl2_home_slice #(
    parameter integer SLICE_ID = 0,
    parameter integer CO_TRK = 16,
    parameter integer IO_TRK = 8,
    parameter integer FABRIC = 1,
    parameter integer CIN_SLOTS = 4
) (
    clk,
    rst_n,
    die_id,
    ras_home_shift,
    ras_home_map,
    home_rd_valid,
    home_rd_ready,
    home_rd_class,
    home_rd_trk,
    home_rd_line,
    io_rd_valid,
    home_io_rd_ready,
    io_rd_trk,
    io_rd_line,
    home_rdat_valid,
    home_rdat_class,
    home_rdat_trk,
    home_rdat_beat,
    home_rdat_data,
    home_rdat_poison,
    home_wr_valid,
    home_wr_ready,
    home_wr_trk,
    home_wr_line,
    home_wr_beat,
    home_wr_data,
    home_wr_poison,
    home_wr_done_valid,
    home_wr_done_trk,
    home_co_free,
    home_co_spare,
    pipe_co_take,
    pipe_co_alloc,
    pipe_co_release,
    pipe_co_valid,
    pipe_co_beat,
    pipe_co_line,
    pipe_co_data,
    pipe_co_poison,
    fsnp_cow_valid,
    fsnp_cow_beat,
    fsnp_cow_line,
    fsnp_cow_data,
    fsnp_cow_poison,
    fsnp_cow_remote,
    home_cow_ready,
    fsnp_co_busy_valid,
    fsnp_co_busy_line,
    home_co_act_valid,
    home_co_act_line,
    home_co_pin_valid,
    home_co_pin_way,
    home_fco_valid,
    freq_fco_ready,
    home_fco_trk,
    home_fco_line,
    home_fco_writeback,
    freq_fco_done_valid,
    freq_fco_done_trk,
    freq_fco_rd_valid,
    freq_fco_rd_trk,
    freq_fco_rd_beat,
    home_fco_rd_ready,
    home_fco_rdata,
    home_mrd_valid,
    home_mrd_ready,
    home_mrd_id,
    home_mrd_line,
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
    home_evt_valid,
    home_evt_code,
    home_evt_addr,
    home_evt_syndrome,
    ras_partition
);

`include "bl2_defs.vh"
`include "bl2_pass.vh"
`include "bl2_regs.vh"

  localparam integer LID_W = BL2_AXIM_ID_W - BL2_SLICE_IDX_W;
  localparam integer LINE_W = BL2_LINE_W;
  localparam integer BEAT_W = BL2_BEAT_W;
  localparam integer CO_W = (CO_TRK > 1) ? $clog2(CO_TRK) : 1;
  localparam integer IO_W = (IO_TRK > 1) ? $clog2(IO_TRK) : 1;
  localparam integer CO_CNT_W = $clog2(CO_TRK + 1);
  localparam integer CO_BUF_AW = $clog2(CO_TRK * 2);
  localparam [31:0] IO_ID_BASE_WORD = BL2_IO_TRK_BASE;
  localparam [LID_W-1:0] IO_ID_BASE = IO_ID_BASE_WORD[LID_W-1:0];
  localparam [LID_W-1:0] SNP_ID_BASE = IO_ID_BASE + 6'd8;
  localparam [31:0] CO_TRK_WORD = CO_TRK;
  localparam [LID_W-1:0] CO_ID_END = CO_TRK_WORD[LID_W-1:0];
  localparam integer WQ_W = LID_W + LINE_W + 1 + BEAT_W + 1;

  localparam [2:0] CS_FREE = 3'd0;
  localparam [2:0] CS_FILL = 3'd1;  // victim beats arriving
  localparam [2:0] CS_READY = 3'd2;  // whole line held, waiting for the write port
  localparam [2:0] CS_DRAIN = 3'd3;
  localparam [2:0] CS_WAIT = 3'd4;  // sent, waiting for the write buffer to take it
  localparam [2:0] CS_REMOTE = 3'd5;  // homed on another die, waiting for the fabric
  localparam [2:0] CS_FABRIC = 3'd6;  // handed to the fabric requester
  localparam [2:0] CS_DROP = 3'd7;  // remote line with no fabric, logged then freed

  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_CO = 2'd1;
  localparam [1:0] OWN_IO = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  input wire home_rd_valid;
  output wire home_rd_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] home_rd_class;  // the return class follows from the ID
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] home_rd_trk;
  input wire [LINE_W-1:0] home_rd_line;
  input wire io_rd_valid;
  output wire home_io_rd_ready;
  input wire [IO_W-1:0] io_rd_trk;
  input wire [LINE_W-1:0] io_rd_line;
  output reg home_rdat_valid;
  output reg [2:0] home_rdat_class;
  output reg [BL2_TRK_ID_W-1:0] home_rdat_trk;
  output reg home_rdat_beat;
  output reg [BEAT_W-1:0] home_rdat_data;
  output reg home_rdat_poison;
  input wire home_wr_valid;
  output wire home_wr_ready;
  input wire [IO_W-1:0] home_wr_trk;
  input wire [LINE_W-1:0] home_wr_line;
  input wire home_wr_beat;
  input wire [BEAT_W-1:0] home_wr_data;
  input wire home_wr_poison;
  output reg home_wr_done_valid;
  output reg [IO_W-1:0] home_wr_done_trk;
  output wire home_co_free;
  output wire home_co_spare;
  input wire pipe_co_take;  // a lookup took a tracker for its changed victim, at P3
  input wire pipe_co_alloc;
  input wire pipe_co_release;
  input wire pipe_co_valid;
  input wire pipe_co_beat;
  input wire [LINE_W-1:0] pipe_co_line;
  input wire [BEAT_W-1:0] pipe_co_data;
  input wire pipe_co_poison;
  input wire fsnp_cow_valid;  // line cast out to this home by another die, for memory
  input wire fsnp_cow_beat;
  input wire [LINE_W-1:0] fsnp_cow_line;
  input wire [BEAT_W-1:0] fsnp_cow_data;
  input wire fsnp_cow_poison;
  input wire fsnp_cow_remote;  // a snooper's write-back homed on another die
  output wire home_cow_ready;
  input wire [CIN_SLOTS-1:0] fsnp_co_busy_valid;  // remote cast-outs held at this home
  input wire [CIN_SLOTS*LINE_W-1:0] fsnp_co_busy_line;
  output wire [CO_TRK-1:0] home_co_act_valid;
  output wire [CO_TRK*LINE_W-1:0] home_co_act_line;
  output wire [CO_TRK-1:0] home_co_pin_valid;
  output wire [CO_TRK*4-1:0] home_co_pin_way;
  output wire home_fco_valid;
  input wire freq_fco_ready;
  output wire [CO_W-1:0] home_fco_trk;
  output wire [LINE_W-1:0] home_fco_line;
  output wire home_fco_writeback;  // a snooper's poisoned write-back, for the home's memory only
  input wire freq_fco_done_valid;
  input wire [CO_W-1:0] freq_fco_done_trk;
  input wire freq_fco_rd_valid;
  input wire [CO_W-1:0] freq_fco_rd_trk;
  input wire freq_fco_rd_beat;
  output wire home_fco_rd_ready;  // data follows one cycle after the read is taken
  output wire [BEAT_W:0] home_fco_rdata;  // {poison, beat}
  output wire home_mrd_valid;
  input wire home_mrd_ready;
  output wire [LID_W-1:0] home_mrd_id;
  output wire [LINE_W-1:0] home_mrd_line;
  output wire home_mwr_valid;
  input wire home_mwr_ready;
  output wire [LID_W-1:0] home_mwr_id;
  output wire [LINE_W-1:0] home_mwr_line;
  output wire home_mwr_beat;
  output wire [BEAT_W-1:0] home_mwr_data;
  output wire home_mwr_poison;
  input wire home_mwr_done_valid;
  input wire [LID_W-1:0] home_mwr_done_id;
  input wire home_mret_valid;
  input wire [LID_W-1:0] home_mret_id;
  input wire home_mret_beat;
  input wire [BEAT_W-1:0] home_mret_data;
  input wire home_mret_poison;
  output reg home_evt_valid;
  output reg [7:0] home_evt_code;
  output reg [BL2_PA_W-1:0] home_evt_addr;
  output reg [15:0] home_evt_syndrome;
  input wire ras_partition;

  integer i;
  genvar gi;

  // MEMORY READS
  // LFC trackers use IDs 0 to 47, I/O trackers 48 to 55 and the snooper's read slots 56 to 63,
  // which is also how returns are steered back to their tracker class. The snooper's reads share
  // the LFC port and carry their ID as the tracker number.
  reg rd_q_valid;
  reg [LID_W-1:0] rd_q_id;
  reg [LINE_W-1:0] rd_q_line;
  reg rd_prefer_io_q;
  wire rd_free = !rd_q_valid || home_mrd_ready;
  wire rd_take_io = io_rd_valid && (!home_rd_valid || rd_prefer_io_q);
  wire rd_take_lfc = home_rd_valid && !rd_take_io;

  assign home_rd_ready = rd_free && rd_take_lfc;
  assign home_io_rd_ready = rd_free && rd_take_io;

  // A read of a line that a cast-out tracker or a held remote cast-out still has waits here
  // until the posted write buffer has taken the line, because only that buffer is compared by
  // the memory master. A read already offered to the master stays offered.
  reg rd_shown_q;
  reg rd_line_held;

  always @* begin
    rd_line_held = 1'b0;
    for (i = 0; i < CO_TRK; i = i + 1) begin
      if (home_co_act_valid[i] && (home_co_act_line[i*LINE_W+:LINE_W] == rd_q_line)) rd_line_held = 1'b1;
    end
    for (i = 0; i < CIN_SLOTS; i = i + 1) begin
      if (fsnp_co_busy_valid[i] && (fsnp_co_busy_line[i*LINE_W+:LINE_W] == rd_q_line)) rd_line_held = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_shown_q <= 1'b0;
    else rd_shown_q <= home_mrd_valid && !home_mrd_ready;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q_valid <= 1'b0;
      rd_q_id <= {LID_W{1'b0}};
      rd_q_line <= {LINE_W{1'b0}};
      rd_prefer_io_q <= 1'b0;
    end else if (rd_free) begin
      rd_q_valid <= home_rd_valid || io_rd_valid;
      if (rd_take_io) begin
        rd_q_id <= IO_ID_BASE + {{(LID_W - IO_W) {1'b0}}, io_rd_trk};
        rd_q_line <= io_rd_line;
        rd_prefer_io_q <= 1'b0;
      end else if (rd_take_lfc) begin
        rd_q_id <= home_rd_trk;
        rd_q_line <= home_rd_line;
        rd_prefer_io_q <= io_rd_valid;
      end
    end
  end

  assign home_mrd_valid = rd_q_valid && (rd_shown_q || !rd_line_held);
  assign home_mrd_id = rd_q_id;
  assign home_mrd_line = rd_q_line;

  // READ RETURNS
  wire ret_is_snp = home_mret_id >= SNP_ID_BASE;
  wire ret_is_io = (home_mret_id >= IO_ID_BASE) && !ret_is_snp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_rdat_valid <= 1'b0;
      home_rdat_class <= PC_REPASS;
      home_rdat_trk <= {BL2_TRK_ID_W{1'b0}};
      home_rdat_beat <= 1'b0;
      home_rdat_poison <= 1'b0;
    end else begin
      home_rdat_valid <= home_mret_valid;
      if (home_mret_valid) begin
        home_rdat_class <= ret_is_snp ? PC_SNOOP : (ret_is_io ? PC_IO : PC_REPASS);
        home_rdat_trk <= ret_is_snp ? (home_mret_id - SNP_ID_BASE) :
            (ret_is_io ? (home_mret_id - IO_ID_BASE) : home_mret_id);
        home_rdat_beat <= home_mret_beat;
        // Fills and DMA reads from memory in the fabric partition state are poisoned, because a
        // lost die may have held the line changed.
        home_rdat_poison <= home_mret_poison || (ras_partition && !ret_is_snp);
      end
    end
  end

  always @(posedge clk) begin
    if (home_mret_valid) home_rdat_data <= home_mret_data;
  end

  // HOME OF A VICTIM
  wire co_start = pipe_co_valid && !pipe_co_beat;
  wire [BL2_PA_W-1:0] start_pa = {pipe_co_line, {BL2_LINE_OFF_W{1'b0}}};
  wire [BL2_PA_W+17:0] start_pa_wide = {18'd0, start_pa};  // any shift stays inside
  wire [1:0] start_map_idx = start_pa_wide[{1'b0, ras_home_shift}+:2];
  wire [BL2_DIE_W-1:0] start_home = ras_home_map[start_map_idx*BL2_DIE_W+:BL2_DIE_W];
  wire start_local = (start_home == die_id);

  // CAST-OUT TRACKERS
  localparam [CO_CNT_W:0] TWO_SPARE = 2;
  wire [CO_TRK*3-1:0] co_state;
  reg [CO_CNT_W-1:0] resv_q;
  reg [CO_CNT_W-1:0] free_cnt;
  reg [CO_W-1:0] free_idx;

  always @* begin
    free_cnt = {CO_CNT_W{1'b0}};
    free_idx = {CO_W{1'b0}};
    for (i = CO_TRK - 1; i >= 0; i = i - 1) begin
      if (co_state[i*3+:3] == CS_FREE) begin
        free_cnt = free_cnt + 1'b1;
        free_idx = i[CO_W-1:0];
      end
    end
  end

  assign home_co_free = free_cnt > resv_q;

  // A lookup takes its tracker at P3, while a fill or a delete granted at P0 or in P1 may not yet
  // be counted, so it leaves two trackers for them.
  assign home_co_spare = ({1'b0, free_cnt} > ({1'b0, resv_q} + TWO_SPARE));

  // SNOOPER LINES
  // An incoming cast-out for memory, or the poisoned write-back of a snoop tracker that gave up,
  // takes a free cast-out tracker as a victim does, in cycles with no victim beat. Beat 0 needs
  // three trackers beyond the reservations, because a fill and a lookup may each reserve one in
  // the same cycle. The pool therefore has at least three trackers.
  reg [CO_W-1:0] cow_trk_q;
  wire cow_room = ({1'b0, free_cnt} > ({1'b0, resv_q} + TWO_SPARE));
  wire cow_start = fsnp_cow_valid && !fsnp_cow_beat && !pipe_co_valid && cow_room;
  wire cow_end = fsnp_cow_valid && fsnp_cow_beat && !pipe_co_valid;

  assign home_cow_ready = cow_start || cow_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cow_trk_q <= {CO_W{1'b0}};
    else if (cow_start) cow_trk_q <= free_idx;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) resv_q <= {CO_CNT_W{1'b0}};
    else resv_q <= resv_q + {{(CO_CNT_W - 1) {1'b0}}, pipe_co_alloc} +
        {{(CO_CNT_W - 1) {1'b0}}, pipe_co_take} -
        {{(CO_CNT_W - 1) {1'b0}}, co_start} - {{(CO_CNT_W - 1) {1'b0}}, pipe_co_release};
  end

  // VICTIM DATA
  // Beat 1 belongs to the tracker that took the last beat 0.
  reg [CO_W-1:0] fill_trk_q;
  wire [CO_W-1:0] fill_trk = co_start ? free_idx : fill_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_trk_q <= {CO_W{1'b0}};
    else if (co_start) fill_trk_q <= free_idx;
  end

  // WRITE PORT OWNERSHIP
  // A line's two beats reach the die back to back, so the cast-out drain and the I/O writes
  // take the port one line at a time.
  reg [1:0] own_q;
  reg co_prefer_q;
  reg co_beat_q;
  reg [CO_W-1:0] co_trk_q;
  reg co_inflight_q;
  reg co_inflight_beat_q;
  reg [CO_W-1:0] co_inflight_trk_q;
  wire [2:0] wq_count;
  wire wq_empty;
  reg [CO_TRK-1:0] co_ready;
  wire [CO_TRK-1:0] co_grant;
  reg [CO_W-1:0] co_grant_idx;
  wire wq_room = (wq_count + {2'b00, co_inflight_q}) < 3'd4;
  wire co_want = (co_ready != {CO_TRK{1'b0}});
  wire co_begin = (own_q == OWN_NONE) && co_want && wq_room &&
      (!home_wr_valid || home_wr_beat || co_prefer_q);
  wire co_rd = co_begin || ((own_q == OWN_CO) && wq_room);
  wire [CO_W-1:0] co_rd_trk = co_begin ? co_grant_idx : co_trk_q;
  wire co_rd_beat = co_begin ? 1'b0 : co_beat_q;
  wire io_begin_ok = (own_q == OWN_NONE) && !co_begin;

  assign home_wr_ready = wq_room && !co_inflight_q &&
      (((own_q == OWN_IO) && home_wr_beat) || (io_begin_ok && !home_wr_beat));

  wire io_wr_fire = home_wr_valid && home_wr_ready;

  always @* begin
    co_grant_idx = {CO_W{1'b0}};
    for (i = 0; i < CO_TRK; i = i + 1) begin
      co_ready[i] = (co_state[i*3+:3] == CS_READY);
      if (co_grant[i]) co_grant_idx = i[CO_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(CO_TRK)
  ) u_co_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(co_ready),
      .adv(co_begin),
      .grant(co_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= OWN_NONE;
      co_prefer_q <= 1'b0;
      co_beat_q <= 1'b0;
      co_trk_q <= {CO_W{1'b0}};
      co_inflight_q <= 1'b0;
      co_inflight_beat_q <= 1'b0;
      co_inflight_trk_q <= {CO_W{1'b0}};
    end else begin
      co_inflight_q <= co_rd;
      co_inflight_beat_q <= co_rd_beat;
      co_inflight_trk_q <= co_rd_trk;
      if (co_begin) begin
        own_q <= OWN_CO;
        co_trk_q <= co_grant_idx;
        co_beat_q <= 1'b1;
        co_prefer_q <= 1'b0;
      end else if ((own_q == OWN_CO) && co_rd) begin
        own_q <= OWN_NONE;
        co_beat_q <= 1'b0;
      end else if (io_wr_fire && !home_wr_beat) begin
        own_q <= OWN_IO;
        co_prefer_q <= 1'b1;
      end else if (io_wr_fire && home_wr_beat) begin
        own_q <= OWN_NONE;
      end
    end
  end

  // CAST-OUT DATA BUFFER
  wire [BEAT_W:0] co_rdata;
  reg [LINE_W-1:0] co_line_mux;

  // The requester reads a remote cast-out in cycles the memory drain leaves free.
  wire fco_rd = freq_fco_rd_valid && !co_rd;

  assign home_fco_rd_ready = !co_rd;
  assign home_fco_rdata = co_rdata;

  // A single tracker leaves its number out of the address, so the buffer holds just its two beats.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CO_W:0] co_buf_raddr = co_rd ? {co_rd_trk, co_rd_beat} : {freq_fco_rd_trk, freq_fco_rd_beat};
  wire [CO_W:0] co_buf_waddr = pipe_co_valid ? {fill_trk, pipe_co_beat} :
      {cow_start ? free_idx : cow_trk_q, fsnp_cow_beat};
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_ram_1r1w #(
      .DEPTH(CO_TRK * 2),
      .WIDTH(BEAT_W + 1)
  ) u_co_buf (
      .clk(clk),
      .re(co_rd || fco_rd),
      .raddr(co_buf_raddr[CO_BUF_AW-1:0]),
      .rdata(co_rdata),
      .we(pipe_co_valid || home_cow_ready),
      .waddr(co_buf_waddr[CO_BUF_AW-1:0]),
      .wdata(pipe_co_valid ? {pipe_co_poison, pipe_co_data} : {fsnp_cow_poison, fsnp_cow_data})
  );

  // WRITES TO THE DIE
  wire [WQ_W-1:0] wq_head;
  wire [WQ_W-1:0] wq_in_co = {
    {{(LID_W - CO_W) {1'b0}}, co_inflight_trk_q}, co_line_mux, co_inflight_beat_q, co_rdata
  };
  wire [WQ_W-1:0] wq_in_io = {
    IO_ID_BASE + {{(LID_W - IO_W) {1'b0}}, home_wr_trk},
    home_wr_line,
    home_wr_beat,
    home_wr_poison,
    home_wr_data
  };

  always @* begin
    co_line_mux = home_co_act_line[co_inflight_trk_q*LINE_W+:LINE_W];
  end

  // Queue status that nothing here needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_full_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_fifo #(
      .DEPTH(4),
      .WIDTH(WQ_W)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .push(co_inflight_q || io_wr_fire),
      .wdata(co_inflight_q ? wq_in_co : wq_in_io),
      .pop(home_mwr_valid && home_mwr_ready),
      .rdata(wq_head),
      .full(wq_full_unused),
      .empty(wq_empty),
      .count(wq_count)
  );

  assign home_mwr_valid = !wq_empty;
  assign home_mwr_id = wq_head[WQ_W-1-:LID_W];
  assign home_mwr_line = wq_head[BEAT_W+2+:LINE_W];
  assign home_mwr_beat = wq_head[BEAT_W+1];
  assign home_mwr_poison = wq_head[BEAT_W];
  assign home_mwr_data = wq_head[BEAT_W-1:0];

  // WRITE COMPLETION
  wire done_io = home_mwr_done_valid && (home_mwr_done_id >= IO_ID_BASE);
  wire done_co = home_mwr_done_valid && (home_mwr_done_id < CO_ID_END);
  wire [IO_W-1:0] done_io_trk = home_mwr_done_id[IO_W-1:0];  // the I/O base is a multiple of 8

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_wr_done_valid <= 1'b0;
      home_wr_done_trk <= {IO_W{1'b0}};
    end else begin
      home_wr_done_valid <= done_io;
      if (done_io) home_wr_done_trk <= done_io_trk;
    end
  end

  // FABRIC HAND-OFF
  reg [CO_TRK-1:0] co_remote;
  wire [CO_TRK-1:0] co_writeback;
  wire [CO_TRK-1:0] fco_grant;
  reg [CO_W-1:0] fco_idx;
  reg drop_any;
  reg [CO_W-1:0] drop_idx;

  always @* begin
    fco_idx = {CO_W{1'b0}};
    drop_any = 1'b0;
    drop_idx = {CO_W{1'b0}};
    for (i = CO_TRK - 1; i >= 0; i = i - 1) begin
      co_remote[i] = (co_state[i*3+:3] == CS_REMOTE);
      if (co_state[i*3+:3] == CS_DROP) begin
        drop_any = 1'b1;
        drop_idx = i[CO_W-1:0];
      end
    end
    for (i = 0; i < CO_TRK; i = i + 1) begin
      if (fco_grant[i]) fco_idx = i[CO_W-1:0];
    end
  end

  bl2_rr_arb #(
      .N(CO_TRK)
  ) u_fco_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(co_remote),
      .adv(home_fco_valid && freq_fco_ready),
      .grant(fco_grant)
  );

  assign home_fco_valid = (co_remote != {CO_TRK{1'b0}});
  assign home_fco_trk = fco_idx;
  assign home_fco_line = home_co_act_line[fco_idx*LINE_W+:LINE_W];
  assign home_fco_writeback = co_writeback[fco_idx];

  // TRACKER STATE
  // A cast-out tracker holds a line that has already left the array, so it pins no way.
  generate
    for (gi = 0; gi < CO_TRK; gi = gi + 1) begin : g_co
      reg [2:0] state_q;
      reg [LINE_W-1:0] line_q;
      reg local_q;
      reg writeback_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= CS_FREE;
          line_q <= {LINE_W{1'b0}};
          local_q <= 1'b1;
          writeback_q <= 1'b0;
        end else begin
          case (state_q)
            CS_FREE: begin
              if (co_start && (free_idx == gi)) begin
                state_q <= CS_FILL;
                line_q <= pipe_co_line;
                local_q <= start_local;
                writeback_q <= 1'b0;
              end else if (cow_start && (free_idx == gi)) begin
                state_q <= CS_FILL;
                line_q <= fsnp_cow_line;
                local_q <= !fsnp_cow_remote;
                writeback_q <= fsnp_cow_remote;
              end
            end
            CS_FILL: begin
              if (cow_end && (cow_trk_q == gi)) begin
                if (local_q) state_q <= CS_READY;
                else if (FABRIC != 0) state_q <= CS_REMOTE;
                else state_q <= CS_DROP;
              end else if (pipe_co_valid && pipe_co_beat && (fill_trk_q == gi)) begin
                if (local_q) state_q <= CS_READY;
                else if (FABRIC != 0) state_q <= CS_REMOTE;
                else state_q <= CS_DROP;
              end
            end
            CS_READY: begin
              if (co_begin && (co_grant_idx == gi)) state_q <= CS_DRAIN;
            end
            CS_DRAIN: begin
              if ((own_q == OWN_CO) && co_rd && (co_trk_q == gi)) state_q <= CS_WAIT;
            end
            CS_WAIT: begin
              if (done_co && (home_mwr_done_id[CO_W-1:0] == gi)) state_q <= CS_FREE;
            end
            CS_REMOTE: begin
              if (home_fco_valid && freq_fco_ready && (fco_idx == gi)) state_q <= CS_FABRIC;
            end
            CS_FABRIC: begin
              if (freq_fco_done_valid && (freq_fco_done_trk == gi)) state_q <= CS_FREE;
            end
            default: begin
              if (drop_idx == gi) state_q <= CS_FREE;
            end
          endcase
        end
      end

      assign co_state[gi*3+:3] = state_q;
      assign home_co_act_valid[gi] = (state_q != CS_FREE);
      assign home_co_act_line[gi*LINE_W+:LINE_W] = line_q;
      assign co_writeback[gi] = writeback_q;
      assign home_co_pin_valid[gi] = 1'b0;
      assign home_co_pin_way[gi*4+:4] = 4'd0;
    end
  endgenerate

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_evt_valid <= 1'b0;
      home_evt_code <= 8'd0;
      home_evt_addr <= {BL2_PA_W{1'b0}};
      home_evt_syndrome <= 16'd0;
    end else begin
      home_evt_valid <= drop_any;
      if (drop_any) begin
        home_evt_code <= BL2_HOME_EVT_CO_REMOTE;
        home_evt_addr <= {home_co_act_line[drop_idx*LINE_W+:LINE_W], {BL2_LINE_OFF_W{1'b0}}};
        home_evt_syndrome <= {{(16 - CO_W) {1'b0}}, drop_idx};
      end
    end
  end

endmodule
