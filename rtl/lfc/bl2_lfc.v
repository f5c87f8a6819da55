// Local fetch trackers of one slice with per-address lists, miss handling and line buffers
module bl2_lfc #(
    parameter integer CORES = 16,
    parameter integer LFC_TRK = 48,
    parameter integer EGR_SLOTS = 2,
    parameter integer BACKOFF = 8,
    parameter integer FABRIC = 0,
    parameter integer FAB_SRC = 4
) (
    clk,
    rst_n,
    ras_core_cap,
    ras_pf_thresh,
    cif_fch_valid,
    cif_fch_core,
    cif_fch_cmd,
    cif_fch_tag,
    cif_fch_line,
    lfc_fch_pop,
    lfc_fch_block,
    lfc_pf_ok,
    lfc_new_valid,
    lfc_new_trk,
    lfc_new_cmd,
    lfc_new_core,
    lfc_new_tag,
    lfc_new_line,
    pipe_new_ready,
    lfc_rep_valid,
    lfc_rep_trk,
    lfc_rep_type,
    lfc_rep_cmd,
    lfc_rep_core,
    lfc_rep_tag,
    lfc_rep_line,
    lfc_rep_way,
    lfc_rep_xi_vec,
    lfc_rep_xi_kind,
    lfc_rep_poison,
    lfc_rep_status,
    lfc_rep_vic_rd,
    lfc_rep_entry,
    pipe_rep_ready,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_way,
    pipe_res_state,
    pipe_res_xi_vec,
    pipe_res_xi_kind,
    pipe_res_vic_valid,
    pipe_res_vic_line,
    pipe_res_vic_way,
    pipe_res_vic_state,
    pipe_res_vic_vec,
    pipe_rsp_valid,
    pipe_rsp_core,
    pipe_rsp_tag,
    pipe_rsp_last,
    cif_rsp_free,
    lfc_frsp_first,
    lfc_frsp_second,
    lfc_frsp_tag,
    lfc_frsp_status,
    lfc_frsp_data,
    lfc_frsp_line,
    lfc_frsp_open,
    lfc_fslot_open,
    lfc_fslot_drop,
    cif_frsp_free,
    lfc_fslot_valid,
    lfc_fslot_line,
    lfc_fill_hold,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    lfc_tb_rd_data,
    lfc_tb_rd_poison,
    lfc_xi_valid,
    lfc_xi_trk,
    lfc_xi_vec,
    lfc_xi_kind,
    lfc_xi_ro,
    lfc_xi_line,
    xi_job_ready_lfc,
    xi_done_valid,
    xi_done_class,
    xi_done_trk,
    xi_early_valid,
    xi_early_class,
    xi_early_trk,
    home_rd_valid,
    home_rd_class,
    home_rd_trk,
    home_rd_line,
    home_rd_ready,
    home_mrd_blocked,
    home_rdat_valid,
    home_rdat_class,
    home_rdat_trk,
    home_mem_trk,
    home_rdat_beat,
    home_rdat_data,
    home_rdat_poison,
    home_rdat_fab,
    fab_rdat_pick,
    fab_src_pick,
    fab_src_sel,
    fab_src_beat,
    fsnp_co_arrive_valid,
    fsnp_co_arrive_line,
    lfc_act_valid,
    lfc_act_line,
    lfc_act_core,
    lfc_vic_valid,
    lfc_vic_lock,
    lfc_vic_line,
    lfc_pin_valid,
    lfc_pin_way,
    freq_fab_on,
    freq_busy,
    freq_released,
    pipe_res_home_local,
    lfc_fab_valid,
    lfc_fab_trk,
    lfc_fab_cmd,
    lfc_fab_line,
    lfc_fab_local_im,
    lfc_fab_upgrade,
    lfc_fab_first,
    lfc_fab_done_valid,
    lfc_fab_done_trk,
    freq_go_valid,
    freq_go_trk,
    freq_go_fill,
    freq_go_data,
    freq_rej_valid,
    freq_rej_trk,
    freq_rej_kind,
    lfc_evt_valid,
    lfc_evt_code,
    lfc_evt_addr,
    lfc_evt_syndrome,
    lfc_nohome_valid,
    lfc_nohome_line
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam integer TRK_W = $clog2(LFC_TRK);
  localparam integer CORE_W = 4;
  localparam integer WAY_W = 4;
  localparam integer CNT_W = 6;
  localparam integer TOK_W = TRK_W + 1;
  localparam [31:0] LFC_TRK_WORD = LFC_TRK;
  localparam [CNT_W-1:0] FREE_ALL = LFC_TRK_WORD[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] ras_core_cap;  // zero disables the cap
  input wire [CNT_W-1:0] ras_pf_thresh;
  input wire cif_fch_valid;
  input wire [CORE_W-1:0] cif_fch_core;
  input wire [BL2_CMD_W-1:0] cif_fch_cmd;
  input wire [BL2_TAG_W-1:0] cif_fch_tag;
  input wire [BL2_LINE_W-1:0] cif_fch_line;
  output wire lfc_fch_pop;
  output wire [CORES-1:0] lfc_fch_block;
  output wire lfc_pf_ok;
  output wire lfc_new_valid;
  output wire [BL2_TRK_ID_W-1:0] lfc_new_trk;
  output wire [BL2_CMD_W-1:0] lfc_new_cmd;
  output wire [CORE_W-1:0] lfc_new_core;
  output wire [BL2_TAG_W-1:0] lfc_new_tag;
  output wire [BL2_LINE_W-1:0] lfc_new_line;
  input wire pipe_new_ready;
  output wire lfc_rep_valid;
  output wire [BL2_TRK_ID_W-1:0] lfc_rep_trk;
  output wire [3:0] lfc_rep_type;
  output wire [BL2_CMD_W-1:0] lfc_rep_cmd;
  output wire [CORE_W-1:0] lfc_rep_core;
  output wire [BL2_TAG_W-1:0] lfc_rep_tag;
  output wire [BL2_LINE_W-1:0] lfc_rep_line;
  output wire [WAY_W-1:0] lfc_rep_way;
  output wire [CORES-1:0] lfc_rep_xi_vec;
  output wire lfc_rep_xi_kind;
  output wire lfc_rep_poison;
  output wire [BL2_STAT_W-1:0] lfc_rep_status;
  output wire lfc_rep_vic_rd;
  output wire lfc_rep_entry;
  input wire pipe_rep_ready;
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_res_trk;
  input wire [3:0] pipe_res_code;
  input wire [WAY_W-1:0] pipe_res_way;
  input wire [BL2_STATE_W-1:0] pipe_res_state;
  input wire [CORES-1:0] pipe_res_xi_vec;
  input wire pipe_res_xi_kind;
  input wire pipe_res_vic_valid;
  input wire [BL2_LINE_W-1:0] pipe_res_vic_line;
  input wire [WAY_W-1:0] pipe_res_vic_way;
  input wire [BL2_STATE_W-1:0] pipe_res_vic_state;
  input wire [CORES-1:0] pipe_res_vic_vec;
  input wire pipe_rsp_valid;
  input wire [CORE_W-1:0] pipe_rsp_core;
  input wire [BL2_TAG_W-1:0] pipe_rsp_tag;
  input wire pipe_rsp_last;
  input wire [CORES-1:0] cif_rsp_free;
  output reg [CORES-1:0] lfc_frsp_first;  // first beat from the return bus into that core's fill slot
  output reg [CORES-1:0] lfc_frsp_second;  // second beat into that core's fill slot
  output reg [BL2_TAG_W-1:0] lfc_frsp_tag;
  output reg [BL2_STAT_W-1:0] lfc_frsp_status;
  output wire [BL2_BEAT_W-1:0] lfc_frsp_data;
  output reg [BL2_LINE_W-1:0] lfc_frsp_line;
  output reg lfc_frsp_open;  // the line's entry is written, so it may leave once both beats are in
  output reg [CORES-1:0] lfc_fslot_open;  // the entry of the line held in a core's fill slot is written now
  output reg [CORES-1:0] lfc_fslot_drop;  // its entry pass failed, so the held line is dropped
  input wire [CORES-1:0] cif_frsp_free;
  output wire [CORES-1:0] lfc_fslot_valid;  // a core's fill slot holds a grant not yet taken
  output wire [CORES*BL2_LINE_W-1:0] lfc_fslot_line;
  output wire [LFC_TRK-1:0] lfc_fill_hold;  // entry written, bank write not yet granted
  input wire pipe_tb_rd_en;
  input wire [2:0] pipe_tb_rd_class;
  input wire [BL2_TRK_ID_W-1:0] pipe_tb_rd_trk;
  input wire pipe_tb_rd_beat;
  output wire [BL2_BEAT_W-1:0] lfc_tb_rd_data;
  output wire lfc_tb_rd_poison;
  output wire lfc_xi_valid;
  output wire [BL2_TRK_ID_W-1:0] lfc_xi_trk;
  output wire [CORES-1:0] lfc_xi_vec;
  output wire lfc_xi_kind;
  output wire lfc_xi_ro;
  output wire [BL2_LINE_W-1:0] lfc_xi_line;
  input wire xi_job_ready_lfc;
  input wire xi_done_valid;
  input wire [2:0] xi_done_class;
  input wire [BL2_TRK_ID_W-1:0] xi_done_trk;
  input wire xi_early_valid;
  input wire [2:0] xi_early_class;
  input wire [BL2_TRK_ID_W-1:0] xi_early_trk;
  output wire home_rd_valid;
  output wire [2:0] home_rd_class;
  output wire [BL2_TRK_ID_W-1:0] home_rd_trk;
  output wire [BL2_LINE_W-1:0] home_rd_line;
  input wire home_rd_ready;
  input wire [LFC_TRK-1:0] home_mrd_blocked;  // the tracker's read ID still owes late data
  input wire home_rdat_valid;
  input wire [2:0] home_rdat_class;
  input wire [BL2_TRK_ID_W-1:0] home_rdat_trk;
  input wire [BL2_TRK_ID_W-1:0] home_mem_trk;  // home_rdat_trk of a memory return, before the fabric's joins it
  input wire home_rdat_beat;
  input wire [BL2_BEAT_W-1:0] home_rdat_data;
  input wire home_rdat_poison;
  input wire home_rdat_fab;  // the return carries fabric data for the tracker
  input wire [LFC_TRK-1:0] fab_rdat_pick;  // that tracker one-hot, zero with no fabric return
  input wire [FAB_SRC*LFC_TRK-1:0] fab_src_pick;  // each fabric source's tracker before the select
  input wire [FAB_SRC-1:0] fab_src_sel;  // the source that is fab_rdat_pick now, at most one
  input wire [FAB_SRC-1:0] fab_src_beat;
  input wire fsnp_co_arrive_valid;  // a remote cast-out of this line reached the home
  input wire [BL2_LINE_W-1:0] fsnp_co_arrive_line;
  output wire [LFC_TRK-1:0] lfc_act_valid;
  output wire [LFC_TRK*BL2_LINE_W-1:0] lfc_act_line;
  output wire [LFC_TRK*4-1:0] lfc_act_core;
  output wire [LFC_TRK-1:0] lfc_vic_valid;
  output wire [LFC_TRK-1:0] lfc_vic_lock;  // victim of a miss that has combined non-reject
  output wire [LFC_TRK*BL2_LINE_W-1:0] lfc_vic_line;
  output wire [LFC_TRK-1:0] lfc_pin_valid;
  output wire [LFC_TRK*WAY_W-1:0] lfc_pin_way;
  input wire freq_fab_on;
  input wire [LFC_TRK-1:0] freq_busy;  // requester still holds the tracker's last request
  input wire [LFC_TRK-1:0] freq_released;  // rejected on the fabric and waiting to retry
  input wire pipe_res_home_local;
  output wire lfc_fab_valid;
  output wire [BL2_TRK_ID_W-1:0] lfc_fab_trk;
  output reg [2:0] lfc_fab_cmd;
  output wire [BL2_LINE_W-1:0] lfc_fab_line;
  output wire lfc_fab_local_im;
  output wire lfc_fab_upgrade;
  output wire lfc_fab_first;
  output wire lfc_fab_done_valid;
  output reg [BL2_TRK_ID_W-1:0] lfc_fab_done_trk;
  input wire freq_go_valid;
  input wire [BL2_TRK_ID_W-1:0] freq_go_trk;
  input wire [2:0] freq_go_fill;
  input wire freq_go_data;
  input wire freq_rej_valid;
  input wire [BL2_TRK_ID_W-1:0] freq_rej_trk;
  input wire [1:0] freq_rej_kind;
  output wire lfc_evt_valid;
  output wire [7:0] lfc_evt_code;
  output wire [BL2_PA_W-1:0] lfc_evt_addr;
  output wire [15:0] lfc_evt_syndrome;
  output reg lfc_nohome_valid;  // a miss whose home is out of reach with no die live
  output reg [BL2_LINE_W-1:0] lfc_nohome_line;

  // TRACKER OUTPUTS
  wire [LFC_TRK-1:0] trk_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [LFC_TRK-1:0] trk_head;
  wire [LFC_TRK-1:0] retire;
  wire [LFC_TRK-1:0] rsp_emitted;
  wire [LFC_TRK-1:0] next_valid;
  wire [LFC_TRK*TRK_W-1:0] next_trk;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LFC_TRK-1:0] trk_active;
  wire [LFC_TRK*CORE_W-1:0] trk_core;
  wire [LFC_TRK*BL2_CMD_W-1:0] trk_cmd;
  wire [LFC_TRK*BL2_TAG_W-1:0] trk_tag;
  wire [LFC_TRK*BL2_LINE_W-1:0] trk_line;
  wire [LFC_TRK-1:0] want_new;
  wire [LFC_TRK-1:0] want_rep;
  wire [LFC_TRK*4-1:0] rep_type;
  wire [LFC_TRK*WAY_W-1:0] rep_way;
  wire [LFC_TRK*CORES-1:0] rep_xi_vec;
  wire [LFC_TRK-1:0] rep_xi_kind;
  wire [LFC_TRK-1:0] rep_poison;
  wire [LFC_TRK*BL2_STAT_W-1:0] rep_status;
  wire [LFC_TRK-1:0] rep_vic_rd;
  wire [LFC_TRK-1:0] rep_entry;
  wire [LFC_TRK-1:0] ready_now;
  wire [LFC_TRK-1:0] ready_entry;
  wire [LFC_TRK-1:0] ready_poison;
  wire [LFC_TRK*BL2_STAT_W-1:0] ready_status;
  wire [LFC_TRK-1:0] want_xi;
  wire [LFC_TRK*CORES-1:0] xi_vec;
  wire [LFC_TRK-1:0] xi_kind;
  wire [LFC_TRK-1:0] xi_ro;
  wire [LFC_TRK*BL2_LINE_W-1:0] xi_line;
  wire [LFC_TRK-1:0] want_rd;
  wire [LFC_TRK-1:0] wait_rsp;
  wire [LFC_TRK-1:0] fab_req;
  wire [LFC_TRK-1:0] fab_first;
  wire [LFC_TRK-1:0] fab_done;
  wire [LFC_TRK-1:0] vic_held;
  wire [LFC_TRK-1:0] vic_locked;
  wire [LFC_TRK-1:0] mem_block;
  wire [LFC_TRK-1:0] rd_held;
  wire [LFC_TRK-1:0] fill_hold;
  wire [LFC_TRK-1:0] byp_sent;
  wire [LFC_TRK*BL2_STAT_W-1:0] byp_status;
  wire [LFC_TRK-1:0] byp_mem_ok;
  wire [LFC_TRK-1:0] byp_fab_ok;
  wire [LFC_TRK-1:0] byp_open;
  wire [LFC_TRK-1:0] slot_open;
  wire [LFC_TRK-1:0] slot_drop;
  wire [LFC_TRK-1:0] retire_rsp;
  wire [LFC_TRK-1:0] list_member;
  wire [LFC_TRK-1:0] list_done;
  wire [LFC_TRK-1:0] bank_go;
  reg [LFC_TRK-1:0] byp_take;

  // ADMISSION
  // The fetch head is taken into a free tracker at once and compared against
  // the lists in the next cycle, when the entry is visible to every compare.
  // A tracker whose read ID is blocked behind a timed-out read is not taken, because its next
  // miss could not issue a read and would hold every later read of the slice behind it.
  // The lowest free tracker is found by a prefix OR of the free bits below each position, in
  // log2(LFC_TRK) levels, because the carry chain of x & -x is as slow as a 48-bit adder and
  // feeds the load enable of every tracker.
  localparam integer FREE_LEVELS = (LFC_TRK > 1) ? $clog2(LFC_TRK) : 1;

  function automatic [LFC_TRK-1:0] lowest_free;
    input [LFC_TRK-1:0] bits;
    reg [LFC_TRK-1:0] below;
    integer level;
    integer bit_index;
    begin
      below = bits;
      for (level = 0; level < FREE_LEVELS; level = level + 1) begin
        for (bit_index = LFC_TRK - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (bit_index >= (1 << level))
            below[bit_index] = below[bit_index] | below[bit_index-(1<<level)];
        end
      end
      lowest_free = bits;
      for (bit_index = 1; bit_index < LFC_TRK; bit_index = bit_index + 1)
        lowest_free[bit_index] = bits[bit_index] & !below[bit_index-1];
    end
  endfunction

  wire [LFC_TRK-1:0] free_vec = ~trk_valid & ~freq_busy & ~rd_held & ~home_mrd_blocked;
  wire [LFC_TRK-1:0] alloc_onehot = lowest_free(free_vec);
  wire have_free = (free_vec != {LFC_TRK{1'b0}});
  wire admit = cif_fch_valid && have_free;

  reg [TRK_W-1:0] alloc_idx;
  integer scan;

  always @(*) begin
    alloc_idx = {TRK_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      if (alloc_onehot[scan]) alloc_idx = alloc_idx | scan[TRK_W-1:0];
    end
  end

  reg link_q;
  reg [TRK_W-1:0] link_trk_q;
  reg [BL2_LINE_W-1:0] link_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b0;
      link_trk_q <= {TRK_W{1'b0}};
      link_line_q <= {BL2_LINE_W{1'b0}};
    end else begin
      link_q <= admit;
      if (admit) begin
        link_trk_q <= alloc_idx;
        link_line_q <= cif_fch_line;
      end
    end
  end

  assign lfc_fch_pop = admit;

  // PER-CORE CAP AND PREFETCH THRESHOLD
  // The block flags are computed from the next counts, which keeps them exact and
  // lets the core interface take them from flops. The prefetch threshold uses the
  // free count of the previous cycle.
  wire [CORES-1:0] core_done;
  wire leave_late;
  reg [CNT_W-1:0] core_cnt_q[0:CORES-1];
  reg [CNT_W-1:0] core_cnt_next[0:CORES-1];
  reg [CORES-1:0] block_q;
  reg [CNT_W-1:0] free_cnt_q;
  reg [CNT_W-1:0] free_count;
  integer core;

  always @(*) begin
    free_count = {CNT_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      free_count = free_count + {{(CNT_W - 1) {1'b0}}, free_vec[scan]};
    end
    // Trackers of one core can end in one cycle, one by its pipeline answer and others by
    // their fill slots. The tracker freed at the grant of its bank write is taken off last.
    for (core = 0; core < CORES; core = core + 1) begin
      core_cnt_next[core] = core_cnt_q[core] +
          {{(CNT_W - 1) {1'b0}}, admit && (cif_fch_core == core[CORE_W-1:0])};
      for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
        if (retire_rsp[scan] && (trk_core[scan*CORE_W+:CORE_W] == core[CORE_W-1:0]))
          core_cnt_next[core] = core_cnt_next[core] - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cnt_q <= FREE_ALL;
      block_q <= {CORES{1'b0}};
      for (core = 0; core < CORES; core = core + 1) core_cnt_q[core] <= {CNT_W{1'b0}};
    end else begin
      free_cnt_q <= free_count;
      for (core = 0; core < CORES; core = core + 1) begin
        if (leave_late && (lfc_rep_core == core[CORE_W-1:0])) begin
          core_cnt_q[core] <= core_cnt_next[core] - 1'b1;
          block_q[core] <= (ras_core_cap != {CNT_W{1'b0}}) &&
              ((core_cnt_next[core] - 1'b1) >= ras_core_cap);
        end else begin
          core_cnt_q[core] <= core_cnt_next[core];
          block_q[core] <= (ras_core_cap != {CNT_W{1'b0}}) && (core_cnt_next[core] >= ras_core_cap);
        end
      end
    end
  end

  assign lfc_fch_block = block_q;
  assign lfc_pf_ok = (free_cnt_q >= ras_pf_thresh);

  // LISTS
  wire link_head;
  wire link_head_stay;
  wire link_head_leave;
  wire [LFC_TRK-1:0] promote_stay;
  wire [LFC_TRK-1:0] promote_leave;
  wire [LFC_TRK-1:0] trk_done;
  wire [LFC_TRK-1:0] leave_mask;

  bl2_lfc_list #(
      .LFC_TRK(LFC_TRK)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .trk_valid(list_member),
      .trk_line(trk_line),
      .trk_done(trk_done),
      .done_early(retire_rsp & list_member),
      .done_late(leave_late),
      .late_mask(leave_mask),
      .link(link_q),
      .link_trk(link_trk_q),
      .link_line(link_line_q),
      .link_head(link_head),
      .link_head_stay(link_head_stay),
      .link_head_leave(link_head_leave),
      .promote_stay(promote_stay),
      .promote_leave(promote_leave),
      .next_valid(next_valid),
      .next_trk(next_trk)
  );

  // BANK WRITES IN FLIGHT
  // A tracker does not wait for the result of its bank write and may be free by then, so that
  // result is dropped here rather than taken by the tracker's next request.
  reg [LFC_TRK-1:0] write_flight_q;
  wire [LFC_TRK-1:0] write_res;

  // RESULTS
  wire res_mine = pipe_res_valid && ((pipe_res_class == PC_NEW) || (pipe_res_class == PC_REPASS)) &&
      ((pipe_res_trk >> TRK_W) == 0);
  wire [TRK_W-1:0] res_trk = pipe_res_trk[TRK_W-1:0];
  wire res_miss = res_mine && ((pipe_res_code == RC_MISS) ||
      ((pipe_res_code == RC_INSTALLED) && !rep_entry[pipe_res_trk[TRK_W-1:0]]));
  wire go_mine = freq_go_valid && ((freq_go_trk >> TRK_W) == 0);
  wire rdat_mine = home_rdat_valid && (home_rdat_class == PC_REPASS) &&
      ((home_rdat_trk >> TRK_W) == 0);
  wire [TRK_W-1:0] go_trk = freq_go_trk[TRK_W-1:0];
  wire [TRK_W-1:0] rdat_trk = home_rdat_trk[TRK_W-1:0];
  wire mem_mine = !home_rdat_fab && (home_rdat_class == PC_REPASS) && ((home_mem_trk >> TRK_W) == 0);
  reg [BL2_LINE_W-1:0] res_line;
  reg [CORE_W-1:0] res_core;
  reg [BL2_TAG_W-1:0] res_tag;
  reg [BL2_CMD_W-1:0] res_cmd;

  always @(*) begin
    res_line = {BL2_LINE_W{1'b0}};
    res_core = {CORE_W{1'b0}};
    res_tag = {BL2_TAG_W{1'b0}};
    res_cmd = {BL2_CMD_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      if (res_trk == scan[TRK_W-1:0]) begin
        res_cmd = trk_cmd[scan*BL2_CMD_W+:BL2_CMD_W];
        res_line = trk_line[scan*BL2_LINE_W+:BL2_LINE_W];
        res_core = trk_core[scan*CORE_W+:CORE_W];
        res_tag = trk_tag[scan*BL2_TAG_W+:BL2_TAG_W];
      end
    end
  end

  genvar gw;
  generate
    for (gw = 0; gw < LFC_TRK; gw = gw + 1) begin : g_write
      localparam [TRK_W-1:0] TRK_ID = gw;
      assign write_res[gw] = write_flight_q[gw] && res_mine && (res_trk == TRK_ID) &&
          (pipe_res_code == RC_FILLED);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_flight_q <= {LFC_TRK{1'b0}};
    else write_flight_q <= (write_flight_q & ~write_res) | bank_go;
  end

  // PASS, XI AND MEMORY PORTS
  // Each port holds one tracker's request in a register until it is taken. A head
  // found at linking goes straight to the new-pass port when no older head waits, and
  // a miss result goes straight to the memory read port in the same way. The new-pass and
  // re-pass ports have a second slot, so that their picks do not wait on the arbiter's grant.
  localparam integer NEW_W = TRK_W + BL2_CMD_W + CORE_W + BL2_TAG_W + BL2_LINE_W;
  localparam integer REP_W = TRK_W + 4 + BL2_CMD_W + CORE_W + BL2_TAG_W + BL2_LINE_W + WAY_W +
      CORES + 4 + BL2_STAT_W;
  localparam integer XI_W = TRK_W + CORES + 2 + BL2_LINE_W;
  localparam integer RD_W = TRK_W + BL2_LINE_W;

  wire [LFC_TRK*NEW_W-1:0] new_fields;
  wire [LFC_TRK*REP_W-1:0] rep_fields;
  wire [ LFC_TRK*XI_W-1:0] xi_fields;
  wire [ LFC_TRK*RD_W-1:0] rd_fields;

  genvar gf;
  generate
    for (gf = 0; gf < LFC_TRK; gf = gf + 1) begin : g_fields
      localparam [TRK_W-1:0] TRK_ID = gf;
      wire [BL2_CMD_W-1:0] cmd = trk_cmd[gf*BL2_CMD_W+:BL2_CMD_W];
      wire [CORE_W-1:0] core_id = trk_core[gf*CORE_W+:CORE_W];
      wire [BL2_TAG_W-1:0] tag = trk_tag[gf*BL2_TAG_W+:BL2_TAG_W];
      wire [BL2_LINE_W-1:0] line = trk_line[gf*BL2_LINE_W+:BL2_LINE_W];

      assign new_fields[gf*NEW_W+:NEW_W] = {TRK_ID, cmd, core_id, tag, line};
      assign rep_fields[gf*REP_W+:REP_W] = {
        TRK_ID,
        rep_type[gf*4+:4],
        cmd,
        core_id,
        tag,
        line,
        rep_way[gf*WAY_W+:WAY_W],
        rep_xi_vec[gf*CORES+:CORES],
        rep_xi_kind[gf],
        rep_poison[gf],
        rep_status[gf*BL2_STAT_W+:BL2_STAT_W],
        rep_vic_rd[gf],
        rep_entry[gf]
      };
      assign xi_fields[gf*XI_W+:XI_W] = {
        TRK_ID, xi_vec[gf*CORES+:CORES], xi_kind[gf], xi_ro[gf], xi_line[gf*BL2_LINE_W+:BL2_LINE_W]
      };
      assign rd_fields[gf*RD_W+:RD_W] = {TRK_ID, line};
    end
  endgenerate

  // The linking tracker's fields are read straight from its entry.
  reg [BL2_CMD_W-1:0] link_cmd;
  reg [CORE_W-1:0] link_core;
  reg [BL2_TAG_W-1:0] link_tag;

  always @(*) begin
    link_cmd = {BL2_CMD_W{1'b0}};
    link_core = {CORE_W{1'b0}};
    link_tag = {BL2_TAG_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      if (link_trk_q == scan[TRK_W-1:0]) begin
        link_cmd = trk_cmd[scan*BL2_CMD_W+:BL2_CMD_W];
        link_core = trk_core[scan*CORE_W+:CORE_W];
        link_tag = trk_tag[scan*BL2_TAG_W+:BL2_TAG_W];
      end
    end
  end

  // A re-pass that becomes ready on its last data beat or on its combined response goes
  // straight to the re-pass port when no tracker waits there, which saves the port's pick cycle.
  // The ready tracker is one-hot (the return's pick, else the go's decode), so that its fields
  // are read by one AND-OR.
  reg [LFC_TRK-1:0] rdat_pick;
  reg [LFC_TRK-1:0] ready_hot;
  reg [REP_W-1:0] ready_fields;
  reg [BL2_STAT_W-1:0] ready_hot_status;

  always @(*) begin
    ready_fields = {REP_W{1'b0}};
    ready_hot_status = {BL2_STAT_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      ready_hot[scan] = rdat_mine ? rdat_pick[scan] : (go_trk == scan[TRK_W-1:0]);
      ready_fields = ready_fields | ({REP_W{ready_hot[scan]}} & rep_fields[scan*REP_W+:REP_W]);
      ready_hot_status = ready_hot_status | ({BL2_STAT_W{ready_hot[scan]}} & ready_status[scan*BL2_STAT_W+:BL2_STAT_W]);
    end
    ready_fields[BL2_STAT_W+2] = |(ready_hot & ready_poison);
    ready_fields[2+:BL2_STAT_W] = ready_hot_status;
    ready_fields[0] = |(ready_hot & ready_entry);
  end

  wire ready_alt = (rdat_mine || go_mine) && |(ready_hot & ready_now);

  wire [NEW_W-1:0] new_out;
  wire [REP_W-1:0] rep_out;
  wire [XI_W-1:0] xi_out;
  wire [RD_W-1:0] rd_out;
  wire [LFC_TRK-1:0] new_pick;
  wire [LFC_TRK-1:0] rep_pick;
  wire [LFC_TRK-1:0] xi_pick;
  wire [LFC_TRK-1:0] rd_pick;
  wire new_bypass;

  /* verilator lint_off UNUSEDSIGNAL */
  // The new-pass, re-pass and memory read ports have a second source
  wire xi_alt_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rep_alt_pick;
  wire rd_alt_pick;
  wire new_spare_valid;
  wire rep_spare_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tracker number of a spare slot is read, and the XI and memory read ports have one
  // slot.
  wire [NEW_W-1:0] new_spare;
  wire [REP_W-1:0] rep_spare;
  wire xi_spare_valid;
  wire rd_spare_valid;
  wire [XI_W-1:0] xi_spare;
  wire [RD_W-1:0] rd_spare;
  /* verilator lint_on UNUSEDSIGNAL */

  bl2_lfc_pick #(
      .N(LFC_TRK),
      .W(NEW_W),
      .SLOTS(2)
  ) u_new_port (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_new),
      .fields(new_fields),
      .alt_valid(link_q && link_head),
      .alt_fields({link_trk_q, link_cmd, link_core, link_tag, link_line_q}),
      .ready(pipe_new_ready),
      .out_valid(lfc_new_valid),
      .out_fields(new_out),
      .pick(new_pick),
      .alt_pick(new_bypass),
      .spare_valid(new_spare_valid),
      .spare_fields(new_spare)
  );

  bl2_lfc_pick #(
      .N(LFC_TRK),
      .W(REP_W),
      .SLOTS(2)
  ) u_rep_port (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_rep),
      .fields(rep_fields),
      .alt_valid(ready_alt),
      .alt_fields(ready_fields),
      .ready(pipe_rep_ready),
      .out_valid(lfc_rep_valid),
      .out_fields(rep_out),
      .pick(rep_pick),
      .alt_pick(rep_alt_pick),
      .spare_valid(rep_spare_valid),
      .spare_fields(rep_spare)
  );

  bl2_lfc_pick #(
      .N(LFC_TRK),
      .W(XI_W)
  ) u_xi_port (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_xi),
      .fields(xi_fields),
      .alt_valid(1'b0),
      .alt_fields({XI_W{1'b0}}),
      .ready(xi_job_ready_lfc),
      .out_valid(lfc_xi_valid),
      .out_fields(xi_out),
      .pick(xi_pick),
      .alt_pick(xi_alt_pick),
      .spare_valid(xi_spare_valid),
      .spare_fields(xi_spare)
  );

  bl2_lfc_pick #(
      .N(LFC_TRK),
      .W(RD_W)
  ) u_rd_port (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_rd),
      .fields(rd_fields),
      .alt_valid(res_miss && pipe_res_home_local),
      .alt_fields({res_trk, res_line}),
      .ready(home_rd_ready),
      .out_valid(home_rd_valid),
      .out_fields(rd_out),
      .pick(rd_pick),
      .alt_pick(rd_alt_pick),
      .spare_valid(rd_spare_valid),
      .spare_fields(rd_spare)
  );

  // PORT FIELDS
  wire [TRK_W-1:0] new_trk;
  wire [TRK_W-1:0] rep_trk;
  wire [TRK_W-1:0] xi_trk;
  wire [TRK_W-1:0] rd_trk;

  assign {new_trk, lfc_new_cmd, lfc_new_core, lfc_new_tag, lfc_new_line} = new_out;
  assign {
    rep_trk,
    lfc_rep_type,
    lfc_rep_cmd,
    lfc_rep_core,
    lfc_rep_tag,
    lfc_rep_line,
    lfc_rep_way,
    lfc_rep_xi_vec,
    lfc_rep_xi_kind,
    lfc_rep_poison,
    lfc_rep_status,
    lfc_rep_vic_rd,
    lfc_rep_entry
  } = rep_out;
  assign {xi_trk, lfc_xi_vec, lfc_xi_kind, lfc_xi_ro, lfc_xi_line} = xi_out;
  assign {rd_trk, home_rd_line} = rd_out;

  // The bank write of an installed line is granted when the pipeline takes it from the port.
  // A tracker whose line is already in the fill slot leaves at that grant, which comes late in
  // the cycle, so its list and count updates are formed ahead and wait only on the grant.
  wire write_offer = lfc_rep_valid && (lfc_rep_type == PT_FILL) && (lfc_rep_status == FK_WRITE);
  reg [LFC_TRK-1:0] write_onehot;

  always @(*) begin
    write_onehot = {LFC_TRK{1'b0}};
    if (write_offer) write_onehot[rep_trk] = 1'b1;
  end

  assign leave_mask = write_onehot & fill_hold & byp_sent;
  assign leave_late = pipe_rep_ready && (leave_mask != {LFC_TRK{1'b0}});

  // The linking tracker's straight pick into the new-pass port, for both outcomes of the late
  // leave, as the port makes it.
  wire new_alt_open = !new_spare_valid && (want_new == {LFC_TRK{1'b0}});
  wire link_pick_stay = link_q && link_head_stay && new_alt_open;
  wire link_pick_leave = link_q && link_head_leave && new_alt_open;

  assign lfc_new_trk = {{(BL2_TRK_ID_W - TRK_W) {1'b0}}, new_trk};
  assign lfc_rep_trk = {{(BL2_TRK_ID_W - TRK_W) {1'b0}}, rep_trk};
  assign lfc_xi_trk = {{(BL2_TRK_ID_W - TRK_W) {1'b0}}, xi_trk};
  assign home_rd_trk = {{(BL2_TRK_ID_W - TRK_W) {1'b0}}, rd_trk};
  assign home_rd_class = PC_REPASS;

  // RETURNS FOR THIS UNIT
  // Other classes share the return buses, and a tracker number above this unit's
  // range is never taken.
  wire done_mine = xi_done_valid && (xi_done_class == PC_REPASS) && ((xi_done_trk >> TRK_W) == 0);
  wire early_mine = xi_early_valid && (xi_early_class == PC_REPASS) &&
      ((xi_early_trk >> TRK_W) == 0);
  wire tb_rd_mine = pipe_tb_rd_en &&
      ((pipe_tb_rd_class == PC_NEW) || (pipe_tb_rd_class == PC_REPASS)) &&
      ((pipe_tb_rd_trk >> TRK_W) == 0);
  wire [TRK_W-1:0] done_trk = xi_done_trk[TRK_W-1:0];
  wire [TRK_W-1:0] early_trk = xi_early_trk[TRK_W-1:0];

  // RESPONSE ORDER
  // Slots come back in response order per core. Each core keeps a queue of the
  // responses in its egress and the owning tracker, if any. The slot return is
  // registered first to keep the core interface's logic out of the completion and
  // list paths, at the cost of one cycle of tracker occupancy.
  reg [CORES-1:0] rsp_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_free_q <= {CORES{1'b0}};
    else rsp_free_q <= cif_rsp_free;
  end

  wire rsp_end = pipe_rsp_valid && pipe_rsp_last;
  reg [LFC_TRK-1:0] rsp_match;

  always @(*) begin
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      rsp_match[scan] = rsp_end && wait_rsp[scan] &&
          (trk_core[scan*CORE_W+:CORE_W] == pipe_rsp_core) &&
          (trk_tag[scan*BL2_TAG_W+:BL2_TAG_W] == pipe_rsp_tag);
    end
  end

  reg [TRK_W-1:0] rsp_trk;

  always @(*) begin
    rsp_trk = {TRK_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      if (rsp_match[scan]) rsp_trk = rsp_trk | scan[TRK_W-1:0];
    end
  end

  wire [TOK_W-1:0] rsp_token = {(rsp_match != {LFC_TRK{1'b0}}), rsp_trk};
  wire [CORES*TOK_W-1:0] head_token;
  wire [CORES-1:0] tok_empty;

  genvar gc;
  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_egress
      localparam [CORE_W-1:0] CORE_ID = gc;
      /* verilator lint_off UNUSEDSIGNAL */
      wire tok_full;
      wire [$clog2(EGR_SLOTS+1)-1:0] tok_count;
      /* verilator lint_on UNUSEDSIGNAL */

      bl2_fifo #(
          .DEPTH(EGR_SLOTS),
          .WIDTH(TOK_W)
      ) u_tok (
          .clk  (clk),
          .rst_n(rst_n),
          .push (rsp_end && (pipe_rsp_core == CORE_ID)),
          .wdata(rsp_token),
          .pop  (rsp_free_q[gc]),
          .rdata(head_token[gc*TOK_W+:TOK_W]),
          .full (tok_full),
          .empty(tok_empty[gc]),
          .count(tok_count)
      );

      assign core_done[gc] = rsp_free_q[gc] && !tok_empty[gc] && head_token[gc*TOK_W+TRK_W];
    end
  endgenerate

  reg [LFC_TRK-1:0] done_c;

  always @(*) begin
    done_c = {LFC_TRK{1'b0}};
    for (core = 0; core < CORES; core = core + 1) begin
      if (core_done[core]) done_c[head_token[core*TOK_W+:TRK_W]] = 1'b1;
    end
  end

  assign trk_done = list_done;

  // FILL SLOTS
  // Each core has one fill slot per slice in its egress. The first beat of an installed line
  // takes the slot when it is free, and the second beat follows into the same slot. A line whose
  // first beat finds the slot taken is answered from its buffer once its bank write is granted.
  // Fabric data may take the slot while its entry pass is still on its way. The slot then holds
  // the line until that pass has written the entry, or drops it if the pass fails.
  reg [CORES-1:0] fslot_busy_q;
  reg [BL2_LINE_W-1:0] fslot_line_q[0:CORES-1];
  reg [BL2_TAG_W-1:0] rdat_tag;
  reg [BL2_LINE_W-1:0] rdat_line;
  reg [BL2_STAT_W-1:0] rdat_status;
  reg rdat_open;
  reg [LFC_TRK-1:0] mem_pick;  // the tracker of a memory return
  reg [LFC_TRK-1:0] byp_ok;  // a beat of this return may go to the core's fill slot
  reg [LFC_TRK-1:0] slot_free;  // the fill slot of the tracker's core is free

  // The return's tracker is one-hot, and a fabric return brings it so from the requester's data
  // tag queue heads. Each tracker forms its bypass and fill slot state ahead of the return, so
  // that the select lies in one AND-OR on the way to the core's fill slot. A memory return is
  // decoded from the home's own number, because the requester's number joins the return bus
  // late.
  always @(*) begin
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      mem_pick[scan] = mem_mine && (home_mem_trk[TRK_W-1:0] == scan[TRK_W-1:0]);
      rdat_pick[scan] = home_rdat_fab ? fab_rdat_pick[scan] : mem_pick[scan];
      byp_ok[scan] = home_rdat_fab ? byp_fab_ok[scan] : byp_mem_ok[scan];
      slot_free[scan] = !fslot_busy_q[trk_core[scan*CORE_W+:CORE_W]];
    end
  end

  always @(*) begin
    rdat_tag = {BL2_TAG_W{1'b0}};
    rdat_status = {BL2_STAT_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      rdat_tag = rdat_tag | ({BL2_TAG_W{rdat_pick[scan]}} & trk_tag[scan*BL2_TAG_W+:BL2_TAG_W]);
      rdat_status = rdat_status | ({BL2_STAT_W{rdat_pick[scan]}} & byp_status[scan*BL2_STAT_W+:BL2_STAT_W]);
    end
  end

  wire [LFC_TRK-1:0] first_pick = rdat_pick & byp_ok & slot_free & {LFC_TRK{!home_rdat_beat}};

  // TAKES BY SOURCE
  // A fabric return is one of the requester's sources (a link's data tag head or the poisoned
  // fill), chosen late by fab_src_sel. Each source's core, slot bypass and open flag are read
  // from its head ahead of that choice, so the choice passes one AND-OR on its way to the slots.
  // Only those few bits load a head's pick, because the same pick leads to the requester's
  // select. A memory return is a source of its own. The line follows the return's pick.
  localparam integer SRC = FAB_SRC + 1;  // the fabric sources, then the memory return
  reg [SRC*LFC_TRK-1:0] src_pick;
  reg [SRC*CORE_W-1:0] src_core;
  reg [SRC-1:0] src_first;  // the source's first beat may take its core's slot
  reg [SRC-1:0] src_second;
  reg [SRC-1:0] src_open;
  reg [SRC-1:0] src_go;
  reg [SRC-1:0] src_beat;
  reg [CORES-1:0] fslot_take;
  integer source;

  always @(*) begin
    src_pick = {mem_pick, fab_src_pick};
    src_core = {(SRC * CORE_W) {1'b0}};
    src_first = {SRC{1'b0}};
    src_second = {SRC{1'b0}};
    src_open = {SRC{1'b0}};
    for (source = 0; source < SRC; source = source + 1) begin
      for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
        src_core[source*CORE_W+:CORE_W] = src_core[source*CORE_W+:CORE_W] |
            ({CORE_W{src_pick[source*LFC_TRK+scan]}} & trk_core[scan*CORE_W+:CORE_W]);
        src_first[source] = src_first[source] || (src_pick[source*LFC_TRK+scan] &&
            ((source == FAB_SRC) ? byp_mem_ok[scan] : byp_fab_ok[scan]) && slot_free[scan]);
        src_second[source] = src_second[source] || (src_pick[source*LFC_TRK+scan] &&
            ((source == FAB_SRC) ? byp_mem_ok[scan] : byp_fab_ok[scan]) && byp_sent[scan]);
        src_open[source] = src_open[source] || (src_pick[source*LFC_TRK+scan] && byp_open[scan]);
      end
    end
  end

  always @(*) begin
    src_go = {!home_rdat_fab, {FAB_SRC{home_rdat_fab}} & fab_src_sel};
    src_beat = {home_rdat_beat, fab_src_beat};
    fslot_take = {CORES{1'b0}};
    lfc_frsp_second = {CORES{1'b0}};
    rdat_open = 1'b0;
    for (source = 0; source < SRC; source = source + 1) begin
      for (core = 0; core < CORES; core = core + 1) begin
        if (src_core[source*CORE_W+:CORE_W] == core[CORE_W-1:0]) begin
          fslot_take[core] = fslot_take[core] || (src_go[source] && !src_beat[source] && src_first[source]);
          lfc_frsp_second[core] = lfc_frsp_second[core] ||
              (src_go[source] && src_beat[source] && src_second[source]);
        end
      end
      rdat_open = rdat_open || (src_go[source] && src_open[source]);
    end
  end

  always @(*) begin
    rdat_line = {BL2_LINE_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      rdat_line = rdat_line | ({BL2_LINE_W{rdat_pick[scan]}} & trk_line[scan*BL2_LINE_W+:BL2_LINE_W]);
    end
  end

  always @(*) begin
    lfc_frsp_first = fslot_take;
    lfc_frsp_tag = rdat_tag;
    lfc_frsp_line = rdat_line;
    lfc_frsp_status = rdat_status;
    lfc_frsp_open = rdat_open;
    byp_take = first_pick;
  end

  // Only the tracker of a pass result opens or drops its line, so the result's core names the slot.
  always @(*) begin
    lfc_fslot_open = {CORES{1'b0}};
    lfc_fslot_drop = {CORES{1'b0}};
    lfc_fslot_open[res_core] = res_mine && slot_open[res_trk];
    lfc_fslot_drop[res_core] = res_mine && slot_drop[res_trk];
  end

  assign lfc_frsp_data = home_rdat_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fslot_busy_q <= {CORES{1'b0}};
    end else begin
      for (core = 0; core < CORES; core = core + 1) begin
        if (fslot_take[core]) fslot_busy_q[core] <= 1'b1;
        else if (cif_frsp_free[core]) fslot_busy_q[core] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (core = 0; core < CORES; core = core + 1) begin
      if (fslot_take[core]) fslot_line_q[core] <= rdat_line;
    end
  end

  // The tracker of a line in a fill slot is free, so the slot stands in for it in the compare
  // that keeps an UNTOUCH from clearing the bit of its own core's grant.
  genvar gs;
  generate
    for (gs = 0; gs < CORES; gs = gs + 1) begin : g_fslot
      assign lfc_fslot_line[gs*BL2_LINE_W+:BL2_LINE_W] = fslot_line_q[gs];
    end
  endgenerate
  assign lfc_fslot_valid = fslot_busy_q;

  assign lfc_fill_hold = fill_hold;

  // TRACKERS
  genvar gt;
  generate
    for (gt = 0; gt < LFC_TRK; gt = gt + 1) begin : g_trk
      localparam [TRK_W-1:0] TRK_ID = gt;

      bl2_lfc_trk #(
          .CORES  (CORES),
          .BACKOFF(BACKOFF),
          .FABRIC (FABRIC)
      ) u_trk (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(admit && alloc_onehot[gt]),
          .alloc_core(cif_fch_core),
          .alloc_cmd(cif_fch_cmd),
          .alloc_tag(cif_fch_tag),
          .alloc_line(cif_fch_line),
          .link(link_q && (link_trk_q == TRK_ID)),
          .link_head_stay(link_head_stay),
          .link_head_leave(link_head_leave),
          .link_pick_stay(link_pick_stay),
          .link_pick_leave(link_pick_leave),
          .promote_stay(promote_stay[gt]),
          .promote_leave(promote_leave[gt]),
          .new_pick(new_pick[gt]),
          .rep_pick(rep_pick[gt]),
          .ready_pick(rep_alt_pick && ready_hot[gt]),
          .res_valid(res_mine && (res_trk == TRK_ID) && !write_res[gt]),
          .res_code(pipe_res_code),
          .res_way(pipe_res_way),
          .res_state(pipe_res_state),
          .res_xi_vec(pipe_res_xi_vec),
          .res_xi_kind(pipe_res_xi_kind),
          .res_vic_valid(pipe_res_vic_valid),
          .res_vic_line(pipe_res_vic_line),
          .res_vic_way(pipe_res_vic_way),
          .res_vic_state(pipe_res_vic_state),
          .res_vic_vec(pipe_res_vic_vec),
          .xi_pick(xi_pick[gt]),
          .xi_cpl((done_mine && (done_trk == TRK_ID)) || (early_mine && (early_trk == TRK_ID))),
          .rd_pick(rd_pick[gt]),
          .rd_bypass(rd_alt_pick),
          .rdat_valid(rdat_pick[gt]),
          .rdat_beat(home_rdat_beat),
          .rdat_poison(home_rdat_poison),
          .rdat_fab(home_rdat_fab),
          .co_meet(fsnp_co_arrive_valid && (trk_line[gt*BL2_LINE_W+:BL2_LINE_W] == fsnp_co_arrive_line)),
          .fab_on(freq_fab_on),
          .res_home_local(pipe_res_home_local),
          .fab_go(freq_go_valid && (freq_go_trk == {{(BL2_TRK_ID_W - TRK_W) {1'b0}}, TRK_ID})),
          .fab_go_fill(freq_go_fill),
          .fab_go_data(freq_go_data),
          .fab_rej(freq_rej_valid && (freq_rej_trk == {{(BL2_TRK_ID_W - TRK_W) {1'b0}}, TRK_ID})),
          .fab_rej_kind(freq_rej_kind),
          .rsp_seen(rsp_match[gt]),
          .complete(done_c[gt]),
          .byp_take(byp_take[gt]),
          .write_sel(write_onehot[gt]),
          .grant(pipe_rep_ready),
          .retire(retire[gt]),
          .retire_rsp(retire_rsp[gt]),
          .list_member(list_member[gt]),
          .list_done(list_done[gt]),
          .bank_go(bank_go[gt]),
          .trk_valid(trk_valid[gt]),
          .trk_head(trk_head[gt]),
          .trk_active(trk_active[gt]),
          .trk_core(trk_core[gt*CORE_W+:CORE_W]),
          .trk_cmd(trk_cmd[gt*BL2_CMD_W+:BL2_CMD_W]),
          .trk_tag(trk_tag[gt*BL2_TAG_W+:BL2_TAG_W]),
          .trk_line(trk_line[gt*BL2_LINE_W+:BL2_LINE_W]),
          .want_new(want_new[gt]),
          .want_rep(want_rep[gt]),
          .rep_type(rep_type[gt*4+:4]),
          .rep_way(rep_way[gt*WAY_W+:WAY_W]),
          .rep_xi_vec(rep_xi_vec[gt*CORES+:CORES]),
          .rep_xi_kind(rep_xi_kind[gt]),
          .rep_poison(rep_poison[gt]),
          .rep_status(rep_status[gt*BL2_STAT_W+:BL2_STAT_W]),
          .rep_vic_rd(rep_vic_rd[gt]),
          .rep_entry(rep_entry[gt]),
          .ready_now(ready_now[gt]),
          .ready_poison(ready_poison[gt]),
          .ready_status(ready_status[gt*BL2_STAT_W+:BL2_STAT_W]),
          .ready_entry(ready_entry[gt]),
          .want_xi(want_xi[gt]),
          .xi_vec(xi_vec[gt*CORES+:CORES]),
          .xi_kind(xi_kind[gt]),
          .xi_ro(xi_ro[gt]),
          .xi_line(xi_line[gt*BL2_LINE_W+:BL2_LINE_W]),
          .want_rd(want_rd[gt]),
          .vic_valid(vic_held[gt]),
          .vic_lock(vic_locked[gt]),
          .vic_line(lfc_vic_line[gt*BL2_LINE_W+:BL2_LINE_W]),
          .pin_valid(lfc_pin_valid[gt]),
          .pin_way(lfc_pin_way[gt*WAY_W+:WAY_W]),
          .wait_rsp(wait_rsp[gt]),
          .rsp_emitted(rsp_emitted[gt]),
          .fab_req(fab_req[gt]),
          .fab_first(fab_first[gt]),
          .fab_done(fab_done[gt]),
          .mem_block(mem_block[gt]),
          .rd_held(rd_held[gt]),
          .byp_sent(byp_sent[gt]),
          .byp_status(byp_status[gt*BL2_STAT_W+:BL2_STAT_W]),
          .byp_mem_ok(byp_mem_ok[gt]),
          .byp_fab_ok(byp_fab_ok[gt]),
          .byp_open(byp_open[gt]),
          .slot_open(slot_open[gt]),
          .slot_drop(slot_drop[gt]),
          .fill_hold(fill_hold[gt])
      );
    end
  endgenerate

  // FABRIC REQUESTS
  // A miss or upgrade result becomes a broadcast request in the same cycle. The requester's own
  // entry is Local IM Hit when it is master of a multicopy line.
  assign lfc_fab_valid = (fab_req != {LFC_TRK{1'b0}});
  assign lfc_fab_trk = pipe_res_trk;
  assign lfc_fab_line = res_line;
  assign lfc_fab_upgrade = (pipe_res_code == RC_FABRIC);
  assign lfc_fab_local_im = lfc_fab_upgrade &&
      ((pipe_res_state == DS_IM_MC_RO) || (pipe_res_state == DS_IM_MC_RO_CH));
  assign lfc_fab_first = fab_first[res_trk];
  assign lfc_fab_done_valid = (fab_done != {LFC_TRK{1'b0}});

  always @(*) begin
    case (res_cmd)
      CMD_FETCH_EX: lfc_fab_cmd = FC_READ_EX;
      CMD_FETCH_CEX: lfc_fab_cmd = FC_READ_CEX;
      CMD_PREFETCH: lfc_fab_cmd = FC_PREFETCH;
      default: lfc_fab_cmd = FC_READ_RO;
    endcase
    if (lfc_fab_upgrade) lfc_fab_cmd = FC_READ_EX;
    lfc_fab_done_trk = {BL2_TRK_ID_W{1'b0}};
    for (scan = 0; scan < LFC_TRK; scan = scan + 1) begin
      if (fab_done[scan]) lfc_fab_done_trk = lfc_fab_done_trk | scan[BL2_TRK_ID_W-1:0];
    end
  end

  // A request rejected on the fabric gives up its line and victim while it waits to retry, so
  // that the request that beat it is not refused in turn.
  // A pass that waits in a port's spare slot would not yet have been picked with one slot, so a
  // tracker that became active by that pick starts to protect its line only when the pass
  // reaches the port's output register.
  reg [LFC_TRK-1:0] spare_trk;
  reg [LFC_TRK-1:0] picked;
  reg [LFC_TRK-1:0] fresh_q;  // was not active when last picked

  always @(*) begin
    spare_trk = {LFC_TRK{1'b0}};
    if (new_spare_valid) spare_trk[new_spare[NEW_W-1-:TRK_W]] = 1'b1;
    if (rep_spare_valid) spare_trk[rep_spare[REP_W-1-:TRK_W]] = 1'b1;
    picked = new_pick | rep_pick;
    if (new_bypass) picked[link_trk_q] = 1'b1;
    if (rep_alt_pick) picked = picked | ready_hot;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= {LFC_TRK{1'b0}};
    else fresh_q <= (fresh_q & ~picked) | (picked & ~trk_active);
  end

  assign lfc_act_valid = trk_active & ~(spare_trk & fresh_q) & ~freq_released;
  assign lfc_vic_valid = vic_held & ~freq_released;
  assign lfc_vic_lock = vic_locked & ~freq_released;
  assign lfc_act_line = trk_line;
  assign lfc_act_core = trk_core;

  // LINE BUFFERS
  bl2_lfc_buf #(
      .LFC_TRK(LFC_TRK)
  ) u_buf (
      .clk(clk),
      .wr_en(rdat_mine && (home_rdat_fab || !mem_block[rdat_trk])),
      .wr_trk(rdat_trk),
      .wr_beat(home_rdat_beat),
      .wr_data(home_rdat_data),
      .wr_poison(home_rdat_poison),
      .rd_en(tb_rd_mine),
      .rd_trk(pipe_tb_rd_trk[TRK_W-1:0]),
      .rd_beat(pipe_tb_rd_beat),
      .rd_data(lfc_tb_rd_data),
      .rd_poison(lfc_tb_rd_poison)
  );

  // EVENTS
  reg [15:0] fabric_syndrome;
  reg [15:0] stray_syndrome;
  wire ev_fabric = (FABRIC == 0) && res_mine && (pipe_res_code == RC_FABRIC) && !freq_fab_on;
  wire [CORES-1:0] stray_free = rsp_free_q & tok_empty;
  wire ev_free = (stray_free != {CORES{1'b0}});

  reg [CORE_W-1:0] stray_core;

  always @(*) begin
    stray_core = {CORE_W{1'b0}};
    for (core = CORES - 1; core >= 0; core = core - 1) begin
      if (stray_free[core]) stray_core = core[CORE_W-1:0];
    end
    fabric_syndrome = 16'd0;
    fabric_syndrome[BL2_LFC_SYN_TRK_LSB+:BL2_TRK_ID_W] = pipe_res_trk;
    fabric_syndrome[BL2_LFC_SYN_TAG_LSB+:BL2_TAG_W] = res_tag;
    fabric_syndrome[BL2_LFC_SYN_CORE_LSB+:CORE_W] = res_core;
    stray_syndrome = 16'd0;
    stray_syndrome[BL2_LFC_SYN_CORE_LSB+:CORE_W] = stray_core;
  end

  reg evt_valid_q;
  reg [7:0] evt_code_q;
  reg [BL2_PA_W-1:0] evt_addr_q;
  reg [15:0] evt_syndrome_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_code_q <= 8'd0;
      evt_addr_q <= {BL2_PA_W{1'b0}};
      evt_syndrome_q <= 16'd0;
    end else begin
      evt_valid_q <= ev_fabric || ev_free;
      if (ev_fabric) begin
        evt_code_q <= BL2_LFC_EVT_FABRIC;
        evt_addr_q <= {res_line, {BL2_LINE_OFF_W{1'b0}}};
        evt_syndrome_q <= fabric_syndrome;
      end else if (ev_free) begin
        evt_code_q <= BL2_LFC_EVT_FREE_STRAY;
        evt_addr_q <= {BL2_PA_W{1'b0}};
        evt_syndrome_q <= stray_syndrome;
      end
    end
  end

  // HOME OUT OF REACH
  // With no die live a miss of a line homed on another die reads no memory and fills POISON.
  // The requester logs it with its own poisoned fills.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfc_nohome_valid <= 1'b0;
      lfc_nohome_line <= {BL2_LINE_W{1'b0}};
    end else begin
      lfc_nohome_valid <= res_miss && !freq_fab_on && !pipe_res_home_local;
      if (res_miss) lfc_nohome_line <= res_line;
    end
  end

  assign lfc_evt_valid = evt_valid_q;
  assign lfc_evt_code = evt_code_q;
  assign lfc_evt_addr = evt_addr_q;
  assign lfc_evt_syndrome = evt_syndrome_q;

endmodule
