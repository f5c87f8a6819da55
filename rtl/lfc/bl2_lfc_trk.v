// State of one local fetch tracker from admission until it is freed
module bl2_lfc_trk #(
    parameter integer CORES   = 16,
    parameter integer BACKOFF = 8,
    parameter integer FABRIC  = 0
) (
    clk,
    rst_n,
    alloc,
    alloc_core,
    alloc_cmd,
    alloc_tag,
    alloc_line,
    link,
    link_head_stay,
    link_head_leave,
    link_pick_stay,
    link_pick_leave,
    promote_stay,
    promote_leave,
    new_pick,
    rep_pick,
    ready_pick,
    res_valid,
    res_code,
    res_way,
    res_state,
    res_xi_vec,
    res_xi_kind,
    res_vic_valid,
    res_vic_line,
    res_vic_way,
    res_vic_state,
    res_vic_vec,
    xi_pick,
    xi_cpl,
    rd_pick,
    rd_bypass,
    rdat_valid,
    rdat_beat,
    rdat_poison,
    rdat_fab,
    co_meet,
    fab_on,
    res_home_local,
    fab_go,
    fab_go_fill,
    fab_go_data,
    fab_rej,
    fab_rej_kind,
    rsp_seen,
    complete,
    byp_take,
    write_sel,
    grant,
    retire,
    retire_rsp,
    list_member,
    list_done,
    bank_go,
    trk_valid,
    trk_head,
    trk_active,
    trk_core,
    trk_cmd,
    trk_tag,
    trk_line,
    want_new,
    want_rep,
    rep_type,
    rep_way,
    rep_xi_vec,
    rep_xi_kind,
    rep_poison,
    rep_status,
    rep_vic_rd,
    rep_entry,
    ready_now,
    ready_poison,
    ready_status,
    ready_entry,
    want_xi,
    xi_vec,
    xi_kind,
    xi_ro,
    xi_line,
    want_rd,
    vic_valid,
    vic_lock,
    vic_line,
    pin_valid,
    pin_way,
    wait_rsp,
    rsp_emitted,
    fab_req,
    fab_first,
    fab_done,
    mem_block,
    rd_held,
    byp_sent,
    byp_status,
    byp_mem_ok,
    byp_fab_ok,
    byp_open,
    slot_open,
    slot_drop,
    fill_hold
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"

  localparam integer WAY_W = 4;
  localparam integer BO_W = $clog2(BACKOFF + 1);
  localparam [BO_W-1:0] BO_START = BACKOFF[BO_W-1:0];

  // TRACKER STATES
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_LINK = 4'd1;  // compare against the lists this cycle
  localparam [3:0] S_QUEUED = 4'd2;  // behind a predecessor on the line
  localparam [3:0] S_NEW = 4'd3;  // head, first pass not yet picked
  localparam [3:0] S_PASS = 4'd4;  // pass picked, result not yet back
  localparam [3:0] S_BACKOFF = 4'd5;
  localparam [3:0] S_REP = 4'd6;  // wants a re-pass of rep_type
  localparam [3:0] S_XI = 4'd7;  // XI job posted or to post
  localparam [3:0] S_MISS = 4'd8;  // memory read and victim XIs
  localparam [3:0] S_RSP = 4'd9;  // response owed or in the egress

  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [3:0] alloc_core;
  input wire [BL2_CMD_W-1:0] alloc_cmd;
  input wire [BL2_TAG_W-1:0] alloc_tag;
  input wire [BL2_LINE_W-1:0] alloc_line;
  input wire link;
  // The lists' answers for the two outcomes of a tracker that may leave at the re-pass grant
  input wire link_head_stay;
  input wire link_head_leave;
  input wire link_pick_stay;
  input wire link_pick_leave;
  input wire promote_stay;
  input wire promote_leave;
  input wire new_pick;
  input wire rep_pick;
  input wire ready_pick;  // the re-pass is taken by the port in the cycle it becomes ready
  input wire res_valid;
  input wire [3:0] res_code;
  input wire [WAY_W-1:0] res_way;
  input wire [BL2_STATE_W-1:0] res_state;
  input wire [CORES-1:0] res_xi_vec;
  input wire res_xi_kind;
  input wire res_vic_valid;
  input wire [BL2_LINE_W-1:0] res_vic_line;
  input wire [WAY_W-1:0] res_vic_way;
  input wire [BL2_STATE_W-1:0] res_vic_state;
  input wire [CORES-1:0] res_vic_vec;
  input wire xi_pick;
  input wire xi_cpl;
  input wire rd_pick;
  input wire rd_bypass;  // memory read taken straight from the miss result
  input wire rdat_valid;
  input wire rdat_beat;
  input wire rdat_poison;
  input wire rdat_fab;  // the beat came over the fabric
  input wire co_meet;  // a remote cast-out of this line reached the home
  input wire fab_on;  // some die is enabled and up, so a miss goes to the fabric
  input wire res_home_local;
  input wire fab_go;  // non-reject combined response, fill may follow its data
  input wire [2:0] fab_go_fill;
  input wire fab_go_data;  // the line comes over the fabric, not from local memory
  input wire fab_rej;
  input wire [1:0] fab_rej_kind;
  input wire rsp_seen;
  input wire complete;
  input wire byp_take;  // the first data beat went to the core's fill slot
  input wire write_sel;  // the re-pass port holds this tracker's bank write
  input wire grant;  // the pipeline takes the re-pass port's pass now
  output wire retire;
  output wire retire_rsp;  // the part of retire that does not wait on a grant this cycle
  output wire list_member;  // still in its line's list
  output wire list_done;  // leaves its list this cycle, so its successor may start
  output wire bank_go;  // its bank write is granted now
  output wire trk_valid;
  output wire trk_head;
  output wire trk_active;
  output wire [3:0] trk_core;
  output wire [BL2_CMD_W-1:0] trk_cmd;
  output wire [BL2_TAG_W-1:0] trk_tag;
  output wire [BL2_LINE_W-1:0] trk_line;
  output wire want_new;
  output wire want_rep;
  output wire [3:0] rep_type;
  output wire [WAY_W-1:0] rep_way;
  output wire [CORES-1:0] rep_xi_vec;
  output wire rep_xi_kind;
  output wire rep_poison;
  output wire [BL2_STAT_W-1:0] rep_status;
  output wire rep_vic_rd;
  output wire rep_entry;  // fill writes the entry only, its data follows by a bank write
  output wire ready_now;
  output wire ready_poison;
  output wire [BL2_STAT_W-1:0] ready_status;
  output wire ready_entry;
  output wire want_xi;
  output wire [CORES-1:0] xi_vec;
  output wire xi_kind;
  output wire xi_ro;
  output wire [BL2_LINE_W-1:0] xi_line;
  output wire want_rd;
  output wire vic_valid;
  output wire vic_lock;  // victim rejects snoops too, from the non-reject combine on
  output wire [BL2_LINE_W-1:0] vic_line;
  output wire pin_valid;
  output wire [WAY_W-1:0] pin_way;
  output wire wait_rsp;
  output wire rsp_emitted;
  output wire fab_req;
  output wire fab_first;
  output wire fab_done;
  output wire mem_block;  // a memory beat must not overwrite fabric data
  output wire rd_held;  // a memory read under this tracker's ID is still outstanding
  output wire byp_sent;
  output wire [BL2_STAT_W-1:0] byp_status;
  output wire byp_mem_ok;  // a memory beat now may go to the core's fill slot
  output wire byp_fab_ok;  // a fabric beat now may go to the core's fill slot
  output wire byp_open;  // the entry is written, so the line in the fill slot may leave
  output wire slot_open;  // the entry of the line held in the fill slot is written now
  output wire slot_drop;  // the entry pass failed, the line held in the fill slot is dropped
  output wire fill_hold;

  // REQUEST FIELDS
  reg [3:0] core_q;
  reg [BL2_CMD_W-1:0] cmd_q;
  reg [BL2_TAG_W-1:0] tag_q;
  reg [BL2_LINE_W-1:0] line_q;

  always @(posedge clk) begin
    if (alloc) begin
      core_q <= alloc_core;
      cmd_q <= alloc_cmd;
      tag_q <= alloc_tag;
      line_q <= alloc_line;
    end
  end

  // CONTROL STATE
  reg [3:0] state_q;
  reg head_q;
  reg active_q;
  reg [3:0] type_q;  // pass type of the next or current pass
  reg [BO_W-1:0] backoff_q;
  reg [WAY_W-1:0] way_q;
  reg way_valid_q;
  reg [CORES-1:0] xi_vec_q;
  reg xi_kind_q;
  reg xi_ro_q;
  reg xi_need_q;  // a job is still to be posted
  reg xi_wait_q;  // a posted job has not completed
  reg vic_valid_q;
  reg [BL2_LINE_W-1:0] vic_line_q;
  reg vic_rd_q;  // fill books the bank for a victim read
  reg rd_need_q;
  reg [1:0] beats_q;
  reg poison_q;
  reg [BL2_STAT_W-1:0] status_q;
  reg emitted_q;
  reg rd_out_q;  // memory read issued for this attempt
  reg fab_used_q;  // this attempt went to the fabric
  reg fab_wait_q;  // combined response not yet heard
  reg fab_first_q;
  reg rej_q;
  reg [1:0] rej_kind_q;
  reg [1:0] fbeats_q;  // fabric beats of this attempt
  reg src_fab_q;
  reg stale_q;  // memory read issued before a cast-out of the line reached the home
  reg installed_q;  // the lookup wrote the new entry, the bank write is to come
  reg written_q;  // the bank write is granted
  reg byp_q;  // the data went to the core's fill slot
  reg left_q;  // left its list at the grant of its bank write
  reg entry_q;  // the fill pass writes the entry only, ahead of the fabric data
  reg entry_off_q;  // this attempt fills by one pass with its data

  // BANK WRITE GRANT
  wire write_hit = installed_q && !written_q && write_sel;
  wire write_go = write_hit && grant;
  wire leave_now = write_go && byp_q;

  // LINKING
  // Head, state and activity after the cycle in which the tracker is compared against the lists.
  function automatic [5:0] link_step;
    input head_now;
    input [3:0] state_now;
    input active_now;
    input linked;
    input at_head;
    input to_pass;  // the new-pass port takes it at once
    begin
      link_step = {head_now, state_now, active_now};
      if (linked && at_head) begin
        link_step = {1'b1, to_pass ? S_PASS : S_NEW, to_pass};
      end else if (linked) begin
        link_step = {head_now, S_QUEUED, active_now};
      end
    end
  endfunction

  // RESULT DECODE
  wire res_rsp = (res_code == RC_GRANT) || (res_code == RC_DONE) || (res_code == RC_POISON) ||
      (res_code == RC_FILLED) || (res_code == RC_ILLEGAL);
  wire res_install = (res_code == RC_INSTALLED);
  reg cex_ex_q;  // FETCH_CEX granted exclusive on an LC owner's line
  wire [BL2_STAT_W-1:0] grant_status = ((cmd_q == CMD_FETCH_EX) || cex_ex_q) ? ST_GRANT_EX : ST_GRANT_RO;
  wire res_retry = (res_code == RC_NO_WAY) || (res_code == RC_CONFLICT) ||
      (res_code == RC_HOLD) || (res_code == RC_TAG_ERROR);
  wire vic_owned = (res_vic_state == DS_IM_CX) || (res_vic_state == DS_IM_CX_CH) ||
      (res_vic_state == DS_IM_CX_LC);
  wire vic_changed = (res_vic_state == DS_IM_RO_CH) || (res_vic_state == DS_IM_MC_RO_CH) ||
      (res_vic_state == DS_IM_EX_CH) || vic_owned;
  wire line_owned = (res_state == DS_IM_CX) || (res_state == DS_IM_CX_CH) ||
      (res_state == DS_IM_CX_LC);
  wire vic_xi = res_vic_valid && (res_vic_vec != {CORES{1'b0}});
  wire xi_empty = (res_xi_vec == {CORES{1'b0}});
  // The beat arriving now counts, so the fill is asked for in the cycle after the last beat.
  wire [1:0] beats_in = (rdat_valid && !rdat_fab) ? (rdat_beat ? 2'b10 : 2'b01) : 2'b00;
  wire [1:0] fbeats_in = (rdat_valid && rdat_fab) ? (rdat_beat ? 2'b10 : 2'b01) : 2'b00;
  // A line from the fabric does not wait for a local memory read issued with the broadcast. The
  // tracker is not reused, and makes no new lookup, until that read has returned, so that its
  // beats never land in the buffer of a later request.
  wire mem_done = !rd_out_q || ((beats_q | beats_in) == 2'b11);
  wire data_done = src_fab_q ? ((fbeats_q | fbeats_in) == 2'b11) : ((beats_q | beats_in) == 2'b11);
  // A combined response that names fabric data for a line already coming over the fabric
  // releases the fill in its own cycle, which saves a cycle on the intervention path.
  wire go_now = fab_go && fab_go_data && src_fab_q;
  wire fill_ready = data_done && !rd_need_q && !xi_need_q && !xi_wait_q &&
      (!fab_wait_q || go_now) && !rej_q && !fab_rej && !stale_q && !co_meet;
  // ENTRY PASS
  // Data that an IM die sources after a non-reject combine is never reissued, only poisoned.
  // Such a fill writes its entry by a pass of its own once the combine and the victim's
  // acknowledgments are in, and the data goes from the receive path to the core's fill slot.
  // A line whose data arrived before the combine fills by one pass with it.
  wire [2:0] go_kind = fab_wait_q ? fab_go_fill : status_q;
  wire entry_kind = (go_kind == FK_MASTER) || (go_kind == FK_MASTER_CH) || (go_kind == FK_CEX_LC);
  wire entry_src = fab_wait_q ? (fab_go && fab_go_data) : src_fab_q;
  wire entry_ready = (state_q == S_MISS) && (type_q == PT_FILL) && fab_used_q && !installed_q &&
      !entry_off_q && entry_src && entry_kind && (fbeats_q == 2'b00) && (cmd_q != CMD_PREFETCH) &&
      !rd_need_q && !xi_need_q && !xi_wait_q && !rej_q && !fab_rej && !stale_q && !co_meet;
  wire entry_done = entry_q && (state_q == S_PASS) && res_valid && res_install;
  wire entry_fail = entry_q && (state_q == S_PASS) && res_valid && !res_install;

  // A rejected attempt waits for a memory read it already issued, so that no beat of it lands
  // in the buffer of the next attempt.
  wire rej_ready = rej_q && !rd_need_q && mem_done && !xi_need_q && !xi_wait_q;
  wire miss_fab = ((res_code == RC_MISS) || (res_code == RC_FABRIC)) && fab_on;
  // With no die live, a line homed on another die has no source, so its fill is poisoned
  // with no beats to wait for.
  wire home_gone = !fab_on && !res_home_local;

  // STALE MEMORY READ
  // A read issued before a remote cast-out of the line reached the home returns the older
  // line. Once that read is back and the combine has named memory, the line is read again,
  // and the home holds the new read until the cast-out is in the posted write buffer.
  wire read_issued = ((state_q == S_MISS) && (rd_out_q || rd_pick)) ||
      ((state_q == S_PASS) && res_valid && (res_code == RC_MISS) && rd_bypass);
  wire stale_mark = co_meet && read_issued && !((state_q == S_MISS) && src_fab_q);
  wire stale_back = (stale_q || stale_mark) && ((!rd_out_q && !rd_pick) || ((beats_q | beats_in) == 2'b11));
  wire reread = (state_q == S_MISS) && stale_back && !fab_wait_q && !src_fab_q && !rej_q && !fab_rej;

  // NEXT STATE
  // Formed as if the pass arbiter grants nothing this cycle. What its late grant changes is
  // formed beside it under LATE GRANT, and the grant picks between the two at the register.
  reg [3:0] state_d;
  reg head_d;
  reg active_d;
  reg [3:0] type_d;
  reg [BO_W-1:0] backoff_d;
  reg [WAY_W-1:0] way_d;
  reg way_valid_d;
  reg [CORES-1:0] xi_vec_d;
  reg xi_kind_d;
  reg xi_ro_d;
  reg xi_need_d;
  reg xi_wait_d;
  reg vic_valid_d;
  reg [BL2_LINE_W-1:0] vic_line_d;
  reg vic_rd_d;
  reg rd_need_d;
  reg [1:0] beats_d;
  reg poison_d;
  reg [BL2_STAT_W-1:0] status_d;
  reg emitted_d;
  reg rd_out_d;
  reg fab_used_d;
  reg fab_wait_d;
  reg fab_first_d;
  reg rej_d;
  reg [1:0] rej_kind_d;
  reg [1:0] fbeats_d;
  reg src_fab_d;
  reg stale_d;
  reg installed_d;
  reg written_d;
  reg byp_d;
  reg left_d;
  reg entry_d;
  reg entry_off_d;
  reg cex_ex_d;

  always @(*) begin
    state_d = state_q;
    head_d = head_q;
    active_d = active_q;
    type_d = type_q;
    backoff_d = backoff_q;
    way_d = way_q;
    way_valid_d = way_valid_q;
    xi_vec_d = xi_vec_q;
    xi_kind_d = xi_kind_q;
    xi_ro_d = xi_ro_q;
    xi_need_d = xi_need_q;
    xi_wait_d = xi_wait_q;
    vic_valid_d = vic_valid_q;
    vic_line_d = vic_line_q;
    vic_rd_d = vic_rd_q;
    rd_need_d = rd_need_q;
    beats_d = beats_q;
    poison_d = poison_q;
    status_d = status_q;
    emitted_d = emitted_q;
    rd_out_d = rd_out_q;
    fab_used_d = fab_used_q;
    fab_wait_d = fab_wait_q;
    fab_first_d = fab_first_q;
    rej_d = rej_q;
    rej_kind_d = rej_kind_q;
    fbeats_d = fbeats_q;
    src_fab_d = src_fab_q;
    stale_d = stale_q;
    installed_d = installed_q;
    written_d = written_q;
    byp_d = byp_q;
    left_d = left_q;
    entry_d = entry_q;
    entry_off_d = entry_off_q;
    cex_ex_d = cex_ex_q;

    if (stale_mark) stale_d = 1'b1;
    if ((state_q == S_MISS) && stale_q && src_fab_q && !fab_wait_q) stale_d = 1'b0;
    // Memory beats are counted in every state, because a read can outlast the fill.
    if (rdat_valid && !rdat_fab) beats_d = beats_q | beats_in;

    // Fabric beats keep coming while the entry pass waits for its result.
    if (entry_q) begin
      if (rdat_valid && rdat_fab) begin
        fbeats_d = fbeats_q | fbeats_in;
        poison_d = (fbeats_q == 2'b00) ? rdat_poison : (poison_q || rdat_poison);
      end
      if (byp_take) byp_d = 1'b1;
    end

    case (state_q)

      // ADMISSION AND LIST
      S_IDLE: begin
        if (alloc) begin
          state_d = S_LINK;
          head_d = 1'b0;
          active_d = 1'b0;
          type_d = PT_FETCH;
          status_d = FK_ALONE;
          way_valid_d = 1'b0;
          vic_valid_d = 1'b0;
          xi_need_d = 1'b0;
          xi_wait_d = 1'b0;
          rd_need_d = 1'b0;
          rd_out_d = 1'b0;
          beats_d = 2'b00;
          poison_d = 1'b0;
          emitted_d = 1'b0;
          fab_used_d = 1'b0;
          fab_wait_d = 1'b0;
          fab_first_d = 1'b1;
          rej_d = 1'b0;
          stale_d = 1'b0;
          installed_d = 1'b0;
          written_d = 1'b0;
          byp_d = 1'b0;
          left_d = 1'b0;
          entry_d = 1'b0;
          entry_off_d = 1'b0;
          cex_ex_d = 1'b0;
        end
      end
      S_LINK: begin
        {head_d, state_d, active_d} = link_step(head_q, state_q, active_q, link, link_head_stay,
                                                link_pick_stay);
      end
      S_QUEUED: begin
        if (promote_stay) begin
          head_d = 1'b1;
          state_d = S_NEW;
        end
      end
      S_NEW: begin
        if (new_pick) begin
          state_d = S_PASS;
          active_d = 1'b1;
        end
      end
      S_REP: begin
        if (rep_pick) begin
          state_d = S_PASS;
          active_d = 1'b1;
        end
      end
      S_BACKOFF: begin
        if (backoff_q != {BO_W{1'b0}}) backoff_d = backoff_q - 1'b1;
        else if ((type_q != PT_FETCH) || mem_done) state_d = S_REP;
      end

      // PASS RESULT
      S_PASS: begin
        if (res_valid && entry_q) begin
          // An entry pass that fails gives the line in the fill slot up, and the attempt
          // fills by one pass with its data as before.
          entry_d = 1'b0;
          state_d = S_MISS;
          if (res_install) begin
            status_d = FK_WRITE;
            installed_d = 1'b1;
          end else begin
            entry_off_d = 1'b1;
            byp_d = 1'b0;
            if (res_code == RC_HOLD) vic_rd_d = 1'b1;
            if (res_code == RC_NEW_VICTIM) begin
              way_d = res_vic_valid ? res_vic_way : res_way;
              vic_valid_d = res_vic_valid;
              vic_line_d = res_vic_line;
              vic_rd_d = res_vic_valid && vic_changed;
              xi_vec_d = res_vic_vec;
              xi_kind_d = XI_INV;
              xi_ro_d = !vic_owned;
              xi_need_d = vic_xi;
            end
          end
        end else if (res_valid) begin
          // A filled victim stays protected until completion, because the cast-out
          // tracker covers it only from its first beat, a few cycles after the result.
          if (res_rsp) begin
            state_d = S_RSP;
            emitted_d = 1'b0;
            // A granted line stays pinned until its last beat is taken, which
            // keeps a miss in the same set from choosing it as victim meanwhile.
            if ((res_code == RC_GRANT) || (res_code == RC_POISON)) begin
              way_d = res_way;
              way_valid_d = 1'b1;
            end
          end else if (res_code == RC_XI) begin
            way_d = res_way;
            way_valid_d = 1'b1;
            xi_vec_d = res_xi_vec;
            xi_kind_d = res_xi_kind;
            xi_ro_d = (res_xi_kind == XI_INV) && !line_owned;
            type_d = PT_FINISH;
            if (xi_empty) begin
              state_d = S_REP;
            end else begin
              state_d = S_XI;
              xi_need_d = 1'b1;
            end
          end else if (res_code == RC_NEW_VICTIM) begin
            // A snoop took the victim before the combine, so the fill chose another. The
            // line and its data stay, and the fill waits for the new victim's XIs.
            state_d = S_MISS;
            way_d = res_vic_valid ? res_vic_way : res_way;
            vic_valid_d = res_vic_valid;
            vic_line_d = res_vic_line;
            vic_rd_d = res_vic_valid && vic_changed;
            xi_vec_d = res_vic_vec;
            xi_kind_d = XI_INV;
            xi_ro_d = !vic_owned;
            xi_need_d = vic_xi;
          end else if (res_install) begin
            // The lookup wrote the entry over a victim that leaves silently. The line waits
            // only for its memory read and then its bank write.
            state_d = S_MISS;
            type_d = PT_FILL;
            way_d = res_way;
            way_valid_d = 1'b1;
            vic_valid_d = res_vic_valid;
            vic_line_d = res_vic_line;
            vic_rd_d = 1'b0;
            xi_need_d = 1'b0;
            rd_need_d = !rd_bypass && !home_gone;
            rd_out_d = rd_bypass;
            beats_d = home_gone ? 2'b11 : 2'b00;
            fbeats_d = 2'b00;
            src_fab_d = 1'b0;
            poison_d = home_gone;
            status_d = FK_WRITE;
            fab_used_d = 1'b0;
            fab_wait_d = 1'b0;
            rej_d = 1'b0;
            installed_d = 1'b1;
          end else if (res_code == RC_MISS) begin
            state_d = S_MISS;
            type_d = PT_FILL;
            way_d = res_vic_valid ? res_vic_way : res_way;
            way_valid_d = 1'b1;
            vic_valid_d = res_vic_valid;
            vic_line_d = res_vic_line;
            // Only a victim that is changed, or that its owner can still change by a store,
            // needs its read booked.
            vic_rd_d = res_vic_valid && vic_changed;
            xi_vec_d = res_vic_vec;
            xi_kind_d = XI_INV;
            xi_ro_d = !vic_owned;
            xi_need_d = vic_xi;
            // Only a line homed here is read from local memory, and its read starts with the
            // broadcast. Fabric data for a remote home arrives on the same return bus.
            rd_need_d = !rd_bypass && res_home_local;
            rd_out_d = rd_bypass;
            beats_d = home_gone ? 2'b11 : 2'b00;
            fbeats_d = 2'b00;
            src_fab_d = fab_on && !res_home_local;
            poison_d = home_gone;
            status_d = FK_ALONE;
            fab_used_d = fab_on;
            fab_wait_d = fab_on;
            rej_d = 1'b0;
            entry_off_d = 1'b0;
            if (fab_on) fab_first_d = 1'b0;
          end else if (res_retry) begin
            state_d = S_BACKOFF;
            backoff_d = BO_START;
            // Only a lookup gives up its claim on the line, so that a tracker of
            // another class that holds the line is not refused in turn.
            if ((res_code == RC_CONFLICT) && (type_q == PT_FETCH)) active_d = 1'b0;
            if ((type_q == PT_FILL) && (res_code == RC_HOLD)) vic_rd_d = 1'b1;

            // A victim way that was deleted or locked before the fill is given up,
            // and a new lookup chooses another victim and reads memory again.
            if ((type_q == PT_FILL) && ((res_code == RC_NO_WAY) || (res_code == RC_TAG_ERROR))) begin
              type_d = PT_FETCH;
              vic_valid_d = 1'b0;
              way_valid_d = 1'b0;
            end
          end else if (fab_on) begin
            // An exclusive request on a multicopy line keeps its line and way and waits for
            // the combine, then looks up again with the upgrade allowed. No data is needed.
            state_d = S_MISS;
            type_d = PT_FETCH;
            way_d = res_way;
            way_valid_d = 1'b1;
            vic_valid_d = 1'b0;
            xi_need_d = 1'b0;
            rd_need_d = 1'b0;
            rd_out_d = 1'b0;
            beats_d = 2'b11;
            fbeats_d = 2'b00;
            src_fab_d = 1'b0;
            poison_d = 1'b0;
            status_d = FK_ALONE;
            fab_used_d = 1'b1;
            fab_wait_d = 1'b1;
            rej_d = 1'b0;
            fab_first_d = 1'b0;
          end else if (FABRIC != 0) begin
            // With no live die the upgrade combines on its own entry at once, so the line and
            // its data stay and the next lookup grants it exclusive.
            state_d = S_REP;
            type_d = PT_FETCH;
            way_d = res_way;
            way_valid_d = 1'b1;
            status_d = FK_UPGRADE;
          end else begin
            // A build without the fabric answers a fabric result ERROR, or DROPPED for a
            // prefetch.
            state_d = S_REP;
            type_d = PT_RESPOND;
            status_d = (cmd_q == CMD_PREFETCH) ? ST_DROPPED : ST_ERROR;
          end
        end
      end

      // CROSS-INTERROGATE
      S_XI: begin
        if (xi_pick) begin
          xi_need_d = 1'b0;
          xi_wait_d = 1'b1;
        end
        if (xi_cpl) begin
          xi_wait_d = 1'b0;
          state_d = S_REP;
        end
      end

      // MISS
      S_MISS: begin
        if (rd_pick) begin
          rd_need_d = 1'b0;
          rd_out_d  = 1'b1;
        end
        if (fab_go) begin
          fab_wait_d = 1'b0;
          status_d = fab_go_fill;
          src_fab_d = fab_go_data;
        end
        if (fab_rej) begin
          rej_d = 1'b1;
          rej_kind_d = fab_rej_kind;
          if (!rd_pick) rd_need_d = 1'b0;
        end
        if (xi_pick) begin
          xi_need_d = 1'b0;
          xi_wait_d = 1'b1;
        end
        if (xi_cpl) xi_wait_d = 1'b0;
        if (byp_take) byp_d = 1'b1;
        if (rdat_valid && !rdat_fab && rdat_poison && !src_fab_q && (fbeats_q == 2'b00)) poison_d = 1'b1;
        if (rdat_valid && rdat_fab && (type_q == PT_FILL)) begin
          fbeats_d = fbeats_q | fbeats_in;
          src_fab_d = 1'b1;
          // the first fabric beat replaces anything memory wrote
          poison_d = (fbeats_q == 2'b00) ? rdat_poison : (poison_q || rdat_poison);
        end
        if (fill_ready) state_d = ready_pick ? S_PASS : S_REP;
        if (entry_ready) begin
          state_d = ready_pick ? S_PASS : S_REP;
          entry_d = 1'b1;
          cex_ex_d = (cmd_q == CMD_FETCH_CEX) && (go_kind == FK_CEX_LC);
        end

        if (reread) begin
          stale_d = 1'b0;
          beats_d = 2'b00;
          poison_d = 1'b0;
          rd_need_d = 1'b1;
          rd_out_d = 1'b0;
        end

        // After a reject the tracker gives up its line and victim. A retry makes a fresh
        // lookup, and an attempt past the reject limit or a prefetch is answered at once.
        if (rej_ready) begin
          state_d = S_REP;
          rej_d = 1'b0;
          stale_d = 1'b0;
          active_d = 1'b0;
          vic_valid_d = 1'b0;
          way_valid_d = 1'b0;
          rd_out_d = 1'b0;
          if (rej_kind_q == FJ_RETRY) begin
            type_d = PT_FETCH;
            status_d = FK_ALONE;
          end else begin
            type_d = PT_RESPOND;
            status_d = (rej_kind_q == FJ_DROP) ? ST_DROPPED : ST_ERROR;
          end
        end
      end

      // RESPONSE
      S_RSP: begin
        if (rsp_seen) emitted_d = 1'b1;
        if (retire_rsp) begin
          state_d = S_IDLE;
          head_d = 1'b0;
          active_d = 1'b0;
          way_valid_d = 1'b0;
          vic_valid_d = 1'b0;
        end
      end

      default: state_d = S_IDLE;
    endcase
  end

  // LATE GRANT
  // The grant of the re-pass port starts the bank write of the tracker whose pass the port holds,
  // and a tracker that leaves at that grant lets the tracker linking behind it, or queued behind
  // it, start at once.
  reg [3:0] state_g;
  reg head_g;
  reg active_g;
  reg [3:0] type_g;
  reg [BL2_STAT_W-1:0] status_g;
  reg written_g;
  reg left_g;
  reg way_valid_g;
  reg vic_valid_g;

  always @(*) begin
    state_g = state_d;
    head_g = head_d;
    active_g = active_d;
    type_g = type_d;
    status_g = status_d;
    written_g = written_d;
    left_g = left_d;
    way_valid_g = way_valid_d;
    vic_valid_g = vic_valid_d;
    if (state_q == S_LINK) begin
      {head_g, state_g, active_g} = link_step(head_q, state_q, active_q, link, link_head_leave,
                                              link_pick_leave);
    end
    if ((state_q == S_QUEUED) && promote_leave) begin
      head_g = 1'b1;
      state_g = S_NEW;
    end

    // BANK WRITE GRANTED
    // The pipeline keeps every later pass on the line behind the write, so the store hold ends
    // here. A line whose two beats are in the fill slot needs nothing more from its tracker,
    // which is freed, because the egress holds XIs to the line until the core has taken it. The
    // unit drops the write's result. Data that missed the fill slot is answered from the buffer
    // by a response pass, and its tracker keeps the line until the core takes the last beat,
    // because no XI for the line may reach the core ahead of its grant.
    if (write_hit) begin
      written_g = 1'b1;
      if (!byp_q) begin
        state_g = S_REP;
        type_g = PT_RESPOND;
        status_g = poison_q ? ST_POISON : grant_status;
      end else begin
        state_g = S_IDLE;
        left_g = 1'b1;
        head_g = 1'b0;
        active_g = 1'b0;
        way_valid_g = 1'b0;
        vic_valid_g = 1'b0;
      end
    end
  end

  // The grant reaches only a tracker that it can change, so that it drives few selects.
  wire grant_here = grant && (write_hit || (state_q == S_LINK) || (state_q == S_QUEUED));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      head_q <= 1'b0;
      active_q <= 1'b0;
      type_q <= PT_FETCH;
      backoff_q <= {BO_W{1'b0}};
      way_q <= {WAY_W{1'b0}};
      way_valid_q <= 1'b0;
      xi_vec_q <= {CORES{1'b0}};
      xi_kind_q <= XI_INV;
      xi_ro_q <= 1'b0;
      xi_need_q <= 1'b0;
      xi_wait_q <= 1'b0;
      vic_valid_q <= 1'b0;
      vic_line_q <= {BL2_LINE_W{1'b0}};
      vic_rd_q <= 1'b0;
      rd_need_q <= 1'b0;
      beats_q <= 2'b00;
      poison_q <= 1'b0;
      status_q <= ST_ERROR;
      emitted_q <= 1'b0;
      rd_out_q <= 1'b0;
      fab_used_q <= 1'b0;
      fab_wait_q <= 1'b0;
      fab_first_q <= 1'b0;
      rej_q <= 1'b0;
      rej_kind_q <= FJ_RETRY;
      fbeats_q <= 2'b00;
      src_fab_q <= 1'b0;
      stale_q <= 1'b0;
      installed_q <= 1'b0;
      written_q <= 1'b0;
      byp_q <= 1'b0;
      left_q <= 1'b0;
      entry_q <= 1'b0;
      entry_off_q <= 1'b0;
      cex_ex_q <= 1'b0;
    end else begin
      state_q <= grant_here ? state_g : state_d;
      head_q <= grant_here ? head_g : head_d;
      active_q <= grant_here ? active_g : active_d;
      type_q <= grant_here ? type_g : type_d;
      backoff_q <= backoff_d;
      way_q <= way_d;
      way_valid_q <= grant_here ? way_valid_g : way_valid_d;
      xi_vec_q <= xi_vec_d;
      xi_kind_q <= xi_kind_d;
      xi_ro_q <= xi_ro_d;
      xi_need_q <= xi_need_d;
      xi_wait_q <= xi_wait_d;
      vic_valid_q <= grant_here ? vic_valid_g : vic_valid_d;
      vic_line_q <= vic_line_d;
      vic_rd_q <= vic_rd_d;
      rd_need_q <= rd_need_d;
      beats_q <= beats_d;
      poison_q <= poison_d;
      status_q <= grant_here ? status_g : status_d;
      emitted_q <= emitted_d;
      rd_out_q <= rd_out_d;
      fab_used_q <= fab_used_d;
      fab_wait_q <= fab_wait_d;
      fab_first_q <= fab_first_d;
      rej_q <= rej_d;
      rej_kind_q <= rej_kind_d;
      fbeats_q <= fbeats_d;
      src_fab_q <= src_fab_d;
      stale_q <= stale_d;
      installed_q <= installed_d;
      written_q <= grant_here ? written_g : written_d;
      byp_q <= byp_d;
      left_q <= grant_here ? left_g : left_d;
      entry_q <= entry_d;
      entry_off_q <= entry_off_d;
      cex_ex_q <= cex_ex_d;
    end
  end

  // OUTPUTS
  assign trk_valid = (state_q != S_IDLE);
  assign trk_head = head_q;
  assign trk_active = active_q;
  assign trk_core = core_q;
  assign trk_cmd = cmd_q;
  assign trk_tag = tag_q;
  assign trk_line = line_q;

  assign want_new = (state_q == S_NEW);
  assign want_rep = (state_q == S_REP);
  assign rep_type = type_q;
  assign rep_way = way_q;
  assign rep_xi_vec = xi_vec_q;
  assign rep_xi_kind = xi_kind_q;
  assign rep_poison = poison_q;
  assign rep_status = status_q;
  assign rep_vic_rd = vic_rd_q;
  assign rep_entry = entry_q;

  // PORT BYPASS
  // The fields of a re-pass that becomes ready now, as the registers will hold them next cycle.
  reg poison_next;

  always @(*) begin
    poison_next = poison_q;
    if (rdat_valid && !rdat_fab && rdat_poison && !src_fab_q && (fbeats_q == 2'b00))
      poison_next = 1'b1;
    if (rdat_valid && rdat_fab && (type_q == PT_FILL))
      poison_next = (fbeats_q == 2'b00) ? rdat_poison : (poison_q || rdat_poison);
  end

  assign ready_now = (state_q == S_MISS) && (fill_ready || entry_ready);
  assign ready_entry = entry_ready;
  assign ready_poison = poison_next;
  assign ready_status = fab_go ? fab_go_fill : status_q;

  assign want_xi = ((state_q == S_XI) || (state_q == S_MISS)) && xi_need_q;
  assign xi_vec = xi_vec_q;
  assign xi_kind = xi_kind_q;
  assign xi_ro = xi_ro_q;
  assign xi_line = (state_q == S_MISS) ? vic_line_q : line_q;
  assign want_rd = (state_q == S_MISS) && rd_need_q;

  assign vic_valid = vic_valid_q;
  assign vic_lock = vic_valid_q && !fab_wait_q;
  assign vic_line = vic_line_q;
  assign pin_valid = way_valid_q;
  assign pin_way = way_q;

  assign fab_req = (state_q == S_PASS) && res_valid && miss_fab;
  assign fab_first = fab_first_q;
  assign mem_block = src_fab_q || (fbeats_q != 2'b00);
  assign rd_held = rd_out_q && (beats_q != 2'b11);
  // The requester keeps the line until the fill has written the directory, or until a fill
  // that lost its victim way goes back to a lookup.
  assign fab_done = (state_q == S_PASS) && res_valid && fab_used_q &&
      (entry_q ? res_install : (!installed_q && (res_rsp || ((type_q == PT_FILL) &&
      ((res_code == RC_NO_WAY) || (res_code == RC_TAG_ERROR))))));

  assign bank_go = write_go;
  assign list_member = (state_q != S_IDLE) && !left_q;
  assign list_done = leave_now || (retire && !left_q);
  assign byp_sent = byp_q;
  assign byp_status = (poison_q || rdat_poison) ? ST_POISON : grant_status;
  assign byp_mem_ok = installed_q && (state_q == S_MISS) && !src_fab_q && (fbeats_q == 2'b00);
  assign byp_fab_ok = (installed_q && (state_q == S_MISS) && src_fab_q) || (entry_q && !entry_fail) ||
      entry_ready;
  assign byp_open = installed_q || entry_done;
  assign slot_open = entry_done && byp_q;
  assign slot_drop = entry_fail && byp_q;
  assign fill_hold = installed_q && !written_q;
  assign retire_rsp = (state_q == S_RSP) && complete;
  assign retire = retire_rsp || leave_now;

  assign wait_rsp = (state_q == S_RSP) && !emitted_q;
  assign rsp_emitted = ((state_q == S_RSP) && emitted_q) || (leave_now && byp_q);

endmodule
