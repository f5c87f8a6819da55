// Assertions on the local fetch trackers, bound to every bl2_lfc
module bl2_lfc_chk #(
    parameter integer CORES   = 16,
    parameter integer LFC_TRK = 48,
    parameter integer TRK_W   = 6,
    parameter integer LINE_W  = 42,
    parameter integer FAB_SRC = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [LFC_TRK-1:0] trk_valid,
    input wire [LFC_TRK-1:0] trk_head,
    input wire [LFC_TRK-1:0] trk_active,
    input wire [LFC_TRK*LINE_W-1:0] trk_line,
    input wire [LFC_TRK-1:0] trk_done,  // leaves its list
    input wire [LFC_TRK-1:0] retire,  // frees
    input wire [LFC_TRK-1:0] retire_rsp,
    input wire [LFC_TRK-1:0] leave_mask,
    input wire leave_late,
    input wire [3:0] lfc_rep_core,
    input wire [LFC_TRK*4-1:0] trk_core,
    input wire [LFC_TRK-1:0] list_member,
    input wire [LFC_TRK-1:0] write_flight_q,  // bank write granted, its result not yet back
    input wire [LFC_TRK-1:0] rsp_emitted,
    input wire [LFC_TRK-1:0] next_valid,
    input wire [LFC_TRK*TRK_W-1:0] next_trk,
    input wire link_q,
    input wire [TRK_W-1:0] link_trk_q,
    input wire admit,
    input wire [3:0] cif_fch_core,
    input wire [CORES-1:0] lfc_fch_block,
    input wire pipe_res_valid,
    input wire [2:0] pipe_res_class,
    input wire [TRK_W-1:0] pipe_res_trk,
    input wire [CORES-1:0] rsp_free_q,
    input wire [CORES-1:0] tok_empty,
    input wire [TRK_W-1:0] alloc_idx,
    input wire home_rd_valid,
    input wire home_rd_ready,
    input wire [TRK_W-1:0] rd_trk,
    input wire rdat_mine,
    input wire home_rdat_fab,
    input wire [TRK_W-1:0] rdat_trk,
    input wire [5:0] home_rdat_trk,
    input wire [5:0] home_mem_trk,
    input wire [LFC_TRK-1:0] fab_rdat_pick,
    input wire [FAB_SRC*LFC_TRK-1:0] fab_src_pick,
    input wire [FAB_SRC-1:0] fab_src_sel,
    input wire [FAB_SRC-1:0] fab_src_beat,
    input wire home_rdat_beat,
    input wire [LFC_TRK-1:0] rdat_pick,
    input wire [LFC_TRK-1:0] first_pick,
    input wire [LFC_TRK-1:0] byp_ok,
    input wire [LFC_TRK-1:0] byp_sent,
    input wire [LFC_TRK-1:0] byp_open,
    input wire [CORES-1:0] lfc_frsp_first,
    input wire [CORES-1:0] lfc_frsp_second,
    input wire [LINE_W-1:0] lfc_frsp_line,
    input wire lfc_frsp_open
);

  `include "bl2_pass.vh"

  function automatic [LINE_W-1:0] line_of(input integer index);
    line_of = trk_line[index*LINE_W+:LINE_W];
  endfunction

  // ONE ACTIVE TRACKER PER LINE
  logic dup_active;
  always_comb begin
    dup_active = 1'b0;
    for (int i = 0; i < LFC_TRK; i++) begin
      for (int j = i + 1; j < LFC_TRK; j++) begin
        if (trk_active[i] && trk_active[j] && (line_of(i) == line_of(j))) dup_active = 1'b1;
      end
    end
  end

  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_active)
  else $error("bl2_lfc: two active trackers on one line");

  a_active_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_active & ~trk_head) == '0)
  else $error("bl2_lfc: active tracker that is not a list head");

  // LIST LINKS
  logic links_bad;
  int   pred_count[LFC_TRK];
  always_comb begin
    links_bad = 1'b0;
    for (int j = 0; j < LFC_TRK; j++) pred_count[j] = 0;
    for (int i = 0; i < LFC_TRK; i++) begin
      if (next_valid[i]) begin
        automatic int n = int'(next_trk[i*TRK_W+:TRK_W]);
        pred_count[n]++;
        if (!list_member[i] || !list_member[n] || trk_head[n] || (line_of(i) != line_of(n)) || (n == i))
          links_bad = 1'b1;
      end
    end
    for (int j = 0; j < LFC_TRK; j++) begin
      if (pred_count[j] > 1) links_bad = 1'b1;
      if (list_member[j] && trk_head[j] && (pred_count[j] != 0)) links_bad = 1'b1;
      if (list_member[j] && !trk_head[j] && (pred_count[j] != 1) &&
          !(link_q && (int'(link_trk_q) == j)))
        links_bad = 1'b1;
    end
  end

  a_links_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !links_bad)
  else $error("bl2_lfc: list links inconsistent");

  // COMPLETION
  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retire & ~(trk_valid & trk_head & rsp_emitted)) == '0)
  else $error("bl2_lfc: completion of a tracker with no response outstanding");

  a_complete_frees :
  assert property (@(posedge clk) disable iff (!rst_n) (retire != '0) |=> ((trk_valid & $past(
      retire
  )) == '0))
  else $error("bl2_lfc: completed tracker still valid");

  a_leave_member :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_done & ~list_member) == '0)
  else $error("bl2_lfc: a tracker left a list it was not in");

  a_leave_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_done != '0) |=> ((list_member & $past(trk_done)) == '0))
  else $error("bl2_lfc: a tracker stayed in the list it left");

  // The list and the per-core counts take the leave at a bank write grant apart from the rest.
  a_leave_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_done == ((retire_rsp & list_member) | (leave_mask & {LFC_TRK{leave_late}}))) &&
      (retire == (retire_rsp | (leave_mask & {LFC_TRK{leave_late}}))))
  else $error("bl2_lfc: leave at the bank write grant differs from the trackers' own");

  a_leave_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave_mask != '0) |-> (trk_core[$clog2(leave_mask)*4+:4] == lfc_rep_core))
  else $error("bl2_lfc: the tracker in the re-pass port belongs to another core");

  a_left_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_active & ~list_member) == '0)
  else $error("bl2_lfc: active tracker outside its list");

  // RESULTS AND CREDITS
  a_result_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_res_valid && ((pipe_res_class == PC_NEW) || (pipe_res_class == PC_REPASS)))
      |-> (int'(pipe_res_trk) < LFC_TRK) && (trk_valid[pipe_res_trk] || write_flight_q[pipe_res_trk]))
  else $error("bl2_lfc: pass result for a tracker that is not in use");

  a_no_free_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_free_q & tok_empty) == '0)
  else $error("bl2_lfc: response slot returned with none outstanding");

  // MEMORY READS UNDER A TRACKER'S ID
  // Beats still owed to each tracker, two per read issued. A tracker is never admitted again while
  // any are owed, because a late beat would land in its next request's buffer.
  logic [2:0] beats_owed[LFC_TRK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LFC_TRK; i++) beats_owed[i] <= '0;
    end else begin
      for (int i = 0; i < LFC_TRK; i++) begin
        automatic logic [2:0] owed = beats_owed[i];
        if (home_rd_valid && home_rd_ready && (int'(rd_trk) == i)) owed = owed + 3'd2;
        if (rdat_mine && !home_rdat_fab && (int'(rdat_trk) == i)) owed = owed - 3'd1;
        beats_owed[i] <= owed;
      end
    end
  end

  a_no_reuse_with_read_out :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> (beats_owed[alloc_idx] == '0))
  else $error("bl2_lfc: tracker %0d admitted while a memory read under its ID is outstanding", alloc_idx);

  a_no_stray_memory_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rdat_mine && !home_rdat_fab) |-> (beats_owed[rdat_trk] != '0))
  else $error("bl2_lfc: memory beat for tracker %0d with no read outstanding", rdat_trk);

  // FABRIC RETURN PICK
  // The requester's one-hot tracker of a fabric return names the same tracker as its number.
  a_fab_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_rdat_fab |-> (fab_rdat_pick == (rdat_mine ? ({{(LFC_TRK - 1) {1'b0}}, 1'b1} << rdat_trk) : '0)))
  else $error("bl2_lfc: fabric return pick %h does not name tracker %0d", fab_rdat_pick, rdat_trk);

  // FILL SLOT TAKES BY SOURCE
  // The fabric sources and their select give the requester's pick and beat, and the takes, line
  // and open flag formed per source equal those of the return's one-hot pick.
  logic [LFC_TRK-1:0] src_pick_sel;
  logic src_beat_sel;
  logic [CORES-1:0] pick_first;
  logic [CORES-1:0] pick_second;
  logic [LINE_W-1:0] pick_line;
  logic pick_open;

  always_comb begin
    src_pick_sel = '0;
    src_beat_sel = 1'b0;
    for (int k = 0; k < FAB_SRC; k++) begin
      if (fab_src_sel[k]) begin
        src_pick_sel = src_pick_sel | fab_src_pick[k*LFC_TRK+:LFC_TRK];
        src_beat_sel = src_beat_sel | fab_src_beat[k];
      end
    end
    pick_first = '0;
    pick_second = '0;
    pick_line = '0;
    pick_open = 1'b0;
    for (int i = 0; i < LFC_TRK; i++) begin
      if (first_pick[i]) pick_first[trk_core[i*4+:4]] = 1'b1;
      if (home_rdat_beat && rdat_pick[i] && byp_ok[i] && byp_sent[i]) pick_second[trk_core[i*4+:4]] = 1'b1;
      if (rdat_pick[i]) pick_line = pick_line | line_of(i);
      if (rdat_pick[i] && byp_open[i]) pick_open = 1'b1;
    end
  end

  a_mem_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !home_rdat_fab |-> (home_mem_trk == home_rdat_trk))
  else $error("bl2_lfc: memory return number %0d differs from the return bus (%0d)",
              $sampled(home_mem_trk), $sampled(home_rdat_trk));

  a_fab_src_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(fab_src_sel) && (!home_rdat_fab || (fab_rdat_pick == src_pick_sel)))
  else $error("bl2_lfc: fabric sources pick %h, the return names %h", $sampled(src_pick_sel),
              $sampled(fab_rdat_pick));

  a_fab_src_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (home_rdat_fab && (fab_src_sel != '0)) |-> (home_rdat_beat == src_beat_sel))
  else $error("bl2_lfc: fabric source beat differs from the return's beat");

  a_fill_takes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lfc_frsp_first == pick_first) && (lfc_frsp_second == pick_second) &&
      (lfc_frsp_line == pick_line) && (lfc_frsp_open == pick_open))
  else $error("bl2_lfc: fill slot takes %h %h differ from the return's pick (%h %h)",
              $sampled(lfc_frsp_first), $sampled(lfc_frsp_second), $sampled(pick_first),
              $sampled(pick_second));

  a_core_cap :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !lfc_fch_block[cif_fch_core])
  else $error("bl2_lfc: fetch admitted for core %0d at its cap", cif_fch_core);

endmodule

bind bl2_lfc bl2_lfc_chk #(
    .CORES  (CORES),
    .LFC_TRK(LFC_TRK),
    .TRK_W  (TRK_W),
    .LINE_W (BL2_LINE_W),
    .FAB_SRC(FAB_SRC)
) u_bl2_lfc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_valid(trk_valid),
    .trk_head(trk_head),
    .trk_active(trk_active),
    .trk_line(trk_line),
    .trk_done(trk_done),
    .retire(retire),
    .retire_rsp(retire_rsp),
    .leave_mask(leave_mask),
    .leave_late(leave_late),
    .lfc_rep_core(lfc_rep_core),
    .trk_core(trk_core),
    .list_member(list_member),
    .write_flight_q(write_flight_q),
    .rsp_emitted(rsp_emitted),
    .next_valid(next_valid),
    .next_trk(next_trk),
    .link_q(link_q),
    .link_trk_q(link_trk_q),
    .admit(admit),
    .cif_fch_core(cif_fch_core),
    .lfc_fch_block(lfc_fch_block),
    .pipe_res_valid(pipe_res_valid),
    .pipe_res_class(pipe_res_class),
    .pipe_res_trk(pipe_res_trk),
    .rsp_free_q(rsp_free_q),
    .tok_empty(tok_empty),
    .alloc_idx(alloc_idx),
    .home_rd_valid(home_rd_valid),
    .home_rd_ready(home_rd_ready),
    .rd_trk(rd_trk),
    .rdat_mine(rdat_mine),
    .home_rdat_fab(home_rdat_fab),
    .rdat_trk(rdat_trk),
    .home_rdat_trk(home_rdat_trk),
    .home_mem_trk(home_mem_trk),
    .fab_rdat_pick(fab_rdat_pick),
    .fab_src_pick(fab_src_pick),
    .fab_src_sel(fab_src_sel),
    .fab_src_beat(fab_src_beat),
    .home_rdat_beat(home_rdat_beat),
    .rdat_pick(rdat_pick),
    .first_pick(first_pick),
    .byp_ok(byp_ok),
    .byp_sent(byp_sent),
    .byp_open(byp_open),
    .lfc_frsp_first(lfc_frsp_first),
    .lfc_frsp_second(lfc_frsp_second),
    .lfc_frsp_line(lfc_frsp_line),
    .lfc_frsp_open(lfc_frsp_open)
);
