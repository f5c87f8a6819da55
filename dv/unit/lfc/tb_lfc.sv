// Unit test of the local fetch trackers against a scripted pipe, memory and XI engine

module tb_lfc;

  parameter int CORES = 4;
  parameter int LFC_TRK = 8;
  parameter int NREQ = 3000;
  parameter int WATCHDOG = 400000;
  parameter int CORE_CAP = 3;  // zero runs without a cap, so that every tracker fills

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam int TRK_W = $clog2(LFC_TRK);
  localparam int EGR_SLOTS = 2;
  localparam int BACKOFF = 8;
  localparam int PF_THRESH = 3;
  localparam int NLINES = 10;
  localparam int MAXREQ = NREQ + 64;
  localparam int FETCH_TAGS = 32;  // stores use the upper tags
  localparam int RESET_AT = NREQ / 2;

  // SCRIPT KINDS
  localparam int K_HIT = 0;
  localparam int K_XI = 1;
  localparam int K_MISS = 2;
  localparam int K_MISS_VIC = 3;
  localparam int K_RETRY_HIT = 4;
  localparam int K_FABRIC = 5;
  localparam int K_POISON = 6;
  localparam int K_XI_EMPTY = 7;
  localparam int K_RETRY_MISS = 8;
  localparam int K_FILL_LOST = 9;  // the victim way is lost before the fill
  localparam int KINDS = 10;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cif_fch_valid = 1'b0;
  logic [3:0] cif_fch_core = '0;
  logic [BL2_CMD_W-1:0] cif_fch_cmd = '0;
  logic [BL2_TAG_W-1:0] cif_fch_tag = '0;
  logic [BL2_LINE_W-1:0] cif_fch_line = '0;
  wire lfc_fch_pop;
  wire [CORES-1:0] lfc_fch_block;
  wire lfc_pf_ok;
  wire lfc_new_valid;
  wire [5:0] lfc_new_trk;
  wire [BL2_CMD_W-1:0] lfc_new_cmd;
  wire [3:0] lfc_new_core;
  wire [BL2_TAG_W-1:0] lfc_new_tag;
  wire [BL2_LINE_W-1:0] lfc_new_line;
  wire pipe_new_ready;
  wire lfc_rep_valid;
  wire [5:0] lfc_rep_trk;
  wire [3:0] lfc_rep_type;
  wire [BL2_CMD_W-1:0] lfc_rep_cmd;
  wire [3:0] lfc_rep_core;
  wire [BL2_TAG_W-1:0] lfc_rep_tag;
  wire [BL2_LINE_W-1:0] lfc_rep_line;
  wire [3:0] lfc_rep_way;
  wire [CORES-1:0] lfc_rep_xi_vec;
  wire lfc_rep_xi_kind;
  wire lfc_rep_poison;
  wire [BL2_STAT_W-1:0] lfc_rep_status;
  wire pipe_rep_ready;
  logic pipe_res_valid = 1'b0;
  logic [2:0] pipe_res_class = '0;
  logic [5:0] pipe_res_trk = '0;
  logic [3:0] pipe_res_code = '0;
  logic [3:0] pipe_res_way = '0;
  logic [3:0] pipe_res_state = '0;
  logic [CORES-1:0] pipe_res_xi_vec = '0;
  logic pipe_res_xi_kind = 1'b0;
  logic pipe_res_vic_valid = 1'b0;
  logic [BL2_LINE_W-1:0] pipe_res_vic_line = '0;
  logic [3:0] pipe_res_vic_way = '0;
  logic [3:0] pipe_res_vic_state = '0;
  logic [CORES-1:0] pipe_res_vic_vec = '0;
  logic pipe_rsp_valid = 1'b0;
  logic [3:0] pipe_rsp_core = '0;
  logic [BL2_TAG_W-1:0] pipe_rsp_tag = '0;
  logic pipe_rsp_last = 1'b0;
  logic [CORES-1:0] cif_rsp_free = '0;
  // The scripted pipeline never writes an entry at lookup, so no line reaches a fill slot.
  logic [CORES-1:0] cif_frsp_free = '0;
  wire [CORES-1:0] lfc_frsp_first;
  wire [CORES-1:0] lfc_frsp_second;
  wire [BL2_TAG_W-1:0] lfc_frsp_tag;
  wire [BL2_STAT_W-1:0] lfc_frsp_status;
  wire [BL2_BEAT_W-1:0] lfc_frsp_data;
  wire [BL2_LINE_W-1:0] lfc_frsp_line;
  wire [CORES-1:0] lfc_fslot_valid;
  wire [CORES*42-1:0] lfc_fslot_line;
  wire [LFC_TRK-1:0] lfc_fill_hold;
  logic pipe_tb_rd_en = 1'b0;
  logic [2:0] pipe_tb_rd_class = '0;
  logic [5:0] pipe_tb_rd_trk = '0;
  logic pipe_tb_rd_beat = 1'b0;
  wire [BL2_BEAT_W-1:0] lfc_tb_rd_data;
  wire lfc_tb_rd_poison;
  wire lfc_xi_valid;
  wire [5:0] lfc_xi_trk;
  wire [CORES-1:0] lfc_xi_vec;
  wire lfc_xi_kind;
  wire lfc_xi_ro;
  wire [BL2_LINE_W-1:0] lfc_xi_line;
  wire xi_job_ready_lfc;
  logic xi_done_valid = 1'b0;
  logic [2:0] xi_done_class = '0;
  logic [5:0] xi_done_trk = '0;
  logic xi_early_valid = 1'b0;
  logic [2:0] xi_early_class = '0;
  logic [5:0] xi_early_trk = '0;
  wire home_rd_valid;
  wire [2:0] home_rd_class;
  wire [5:0] home_rd_trk;
  wire [BL2_LINE_W-1:0] home_rd_line;
  wire home_rd_ready;
  logic home_rdat_valid = 1'b0;
  logic [2:0] home_rdat_class = '0;
  logic [5:0] home_rdat_trk = '0;
  logic home_rdat_beat = 1'b0;
  logic [BL2_BEAT_W-1:0] home_rdat_data = '0;
  logic home_rdat_poison = 1'b0;
  wire [LFC_TRK-1:0] lfc_act_valid;
  wire [LFC_TRK*BL2_LINE_W-1:0] lfc_act_line;
  wire [LFC_TRK-1:0] lfc_vic_valid;
  wire [LFC_TRK-1:0] lfc_vic_lock;
  wire [LFC_TRK*BL2_LINE_W-1:0] lfc_vic_line;
  wire [LFC_TRK-1:0] lfc_pin_valid;
  wire [LFC_TRK*4-1:0] lfc_pin_way;
  wire lfc_evt_valid;
  wire [7:0] lfc_evt_code;
  wire [BL2_PA_W-1:0] lfc_evt_addr;
  wire [15:0] lfc_evt_syndrome;

  // Readiness is drawn at random each cycle and gated by valid, as the pipe's
  // arbiter grants in the cycle it sees the request.
  logic new_gate = 1'b0;
  logic rep_gate = 1'b0;
  logic xi_gate = 1'b0;
  logic rd_gate = 1'b0;
  assign pipe_new_ready = lfc_new_valid && new_gate;
  assign pipe_rep_ready = lfc_rep_valid && rep_gate && !pipe_new_ready;
  assign xi_job_ready_lfc = xi_gate;
  assign home_rd_ready = rd_gate;

  bl2_lfc #(
      .CORES(CORES),
      .LFC_TRK(LFC_TRK),
      .EGR_SLOTS(EGR_SLOTS),
      .BACKOFF(BACKOFF)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ras_core_cap(6'(CORE_CAP)),
      .ras_pf_thresh(6'(PF_THRESH)),
      .cif_fch_valid(cif_fch_valid),
      .cif_fch_core(cif_fch_core),
      .cif_fch_cmd(cif_fch_cmd),
      .cif_fch_tag(cif_fch_tag),
      .cif_fch_line(cif_fch_line),
      .lfc_fch_pop(lfc_fch_pop),
      .lfc_fch_block(lfc_fch_block),
      .lfc_pf_ok(lfc_pf_ok),
      .lfc_new_valid(lfc_new_valid),
      .lfc_new_trk(lfc_new_trk),
      .lfc_new_cmd(lfc_new_cmd),
      .lfc_new_core(lfc_new_core),
      .lfc_new_tag(lfc_new_tag),
      .lfc_new_line(lfc_new_line),
      .pipe_new_ready(pipe_new_ready),
      .lfc_rep_valid(lfc_rep_valid),
      .lfc_rep_trk(lfc_rep_trk),
      .lfc_rep_type(lfc_rep_type),
      .lfc_rep_cmd(lfc_rep_cmd),
      .lfc_rep_core(lfc_rep_core),
      .lfc_rep_tag(lfc_rep_tag),
      .lfc_rep_line(lfc_rep_line),
      .lfc_rep_way(lfc_rep_way),
      .lfc_rep_xi_vec(lfc_rep_xi_vec),
      .lfc_rep_xi_kind(lfc_rep_xi_kind),
      .lfc_rep_poison(lfc_rep_poison),
      .lfc_rep_status(lfc_rep_status),
      .pipe_rep_ready(pipe_rep_ready),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_way(pipe_res_way),
      .pipe_res_state(pipe_res_state),
      .pipe_res_xi_vec(pipe_res_xi_vec),
      .pipe_res_xi_kind(pipe_res_xi_kind),
      .pipe_res_vic_valid(pipe_res_vic_valid),
      .pipe_res_vic_line(pipe_res_vic_line),
      .pipe_res_vic_way(pipe_res_vic_way),
      .pipe_res_vic_state(pipe_res_vic_state),
      .pipe_res_vic_vec(pipe_res_vic_vec),
      .pipe_rsp_valid(pipe_rsp_valid),
      .pipe_rsp_core(pipe_rsp_core),
      .pipe_rsp_tag(pipe_rsp_tag),
      .pipe_rsp_last(pipe_rsp_last),
      .cif_rsp_free(cif_rsp_free),
      .lfc_frsp_first(lfc_frsp_first),
      .lfc_frsp_second(lfc_frsp_second),
      .lfc_frsp_tag(lfc_frsp_tag),
      .lfc_frsp_status(lfc_frsp_status),
      .lfc_frsp_data(lfc_frsp_data),
      .lfc_frsp_line(lfc_frsp_line),
      .cif_frsp_free(cif_frsp_free),
      .lfc_fslot_valid(lfc_fslot_valid),
      .lfc_fslot_line(lfc_fslot_line),
      .lfc_fill_hold(lfc_fill_hold),
      .pipe_tb_rd_en(pipe_tb_rd_en),
      .pipe_tb_rd_class(pipe_tb_rd_class),
      .pipe_tb_rd_trk(pipe_tb_rd_trk),
      .pipe_tb_rd_beat(pipe_tb_rd_beat),
      .lfc_tb_rd_data(lfc_tb_rd_data),
      .lfc_tb_rd_poison(lfc_tb_rd_poison),
      .lfc_xi_valid(lfc_xi_valid),
      .lfc_xi_trk(lfc_xi_trk),
      .lfc_xi_vec(lfc_xi_vec),
      .lfc_xi_kind(lfc_xi_kind),
      .lfc_xi_ro(lfc_xi_ro),
      .lfc_xi_line(lfc_xi_line),
      .xi_job_ready_lfc(xi_job_ready_lfc),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .xi_early_valid(xi_early_valid),
      .xi_early_class(xi_early_class),
      .xi_early_trk(xi_early_trk),
      .home_rd_valid(home_rd_valid),
      .home_rd_class(home_rd_class),
      .home_rd_trk(home_rd_trk),
      .home_rd_line(home_rd_line),
      .home_rd_ready(home_rd_ready),
      .home_mrd_blocked({LFC_TRK{1'b0}}),
      .home_rdat_valid(home_rdat_valid),
      .home_rdat_class(home_rdat_class),
      .home_rdat_trk(home_rdat_trk),
      .home_mem_trk(home_rdat_trk),
      .home_rdat_beat(home_rdat_beat),
      .home_rdat_data(home_rdat_data),
      .home_rdat_poison(home_rdat_poison),
      .home_rdat_fab(1'b0),
      .fab_rdat_pick('0),
      .fab_src_pick('0),
      .fab_src_sel('0),
      .fab_src_beat('0),
      .fsnp_co_arrive_valid(1'b0),
      .fsnp_co_arrive_line({BL2_LINE_W{1'b0}}),
      .lfc_act_valid(lfc_act_valid),
      .lfc_act_line(lfc_act_line),
      .lfc_vic_valid(lfc_vic_valid),
      .lfc_vic_lock(lfc_vic_lock),
      .lfc_vic_line(lfc_vic_line),
      .lfc_pin_valid(lfc_pin_valid),
      .lfc_pin_way(lfc_pin_way),
      .freq_fab_on(1'b0),
      .freq_busy('0),
      .freq_released('0),
      .pipe_res_home_local(1'b1),
      .lfc_fab_valid(),
      .lfc_fab_trk(),
      .lfc_fab_cmd(),
      .lfc_fab_line(),
      .lfc_fab_local_im(),
      .lfc_fab_upgrade(),
      .lfc_fab_first(),
      .lfc_fab_done_valid(),
      .lfc_fab_done_trk(),
      .freq_go_valid(1'b0),
      .freq_go_trk('0),
      .freq_go_fill('0),
      .freq_go_data(1'b0),
      .freq_rej_valid(1'b0),
      .freq_rej_trk('0),
      .freq_rej_kind('0),
      .lfc_evt_valid(lfc_evt_valid),
      .lfc_evt_code(lfc_evt_code),
      .lfc_evt_addr(lfc_evt_addr),
      .lfc_evt_syndrome(lfc_evt_syndrome)
  );

  always #5 clk = ~clk;

  // REFERENCE MODEL STATE
  int errors = 0;
  int cycle = 0;
  int created = 0;
  int finished = 0;
  int resets = 0;
  int stat_kind[KINDS];
  int stat_hold = 0;
  int stat_conflict = 0;
  int stat_early = 0;
  int stat_order = 0;
  int stat_events = 0;
  int stat_full = 0;  // cycles with a fetch offered and every tracker busy
  longint evt_line = -1;  // fabric event expected in this cycle

  longint pool[NLINES];

  // per request
  int r_core[MAXREQ];
  int r_tag[MAXREQ];
  int r_cmd[MAXREQ];
  int r_li[MAXREQ];  // index into the line pool
  int r_kind[MAXREQ];
  int r_step[MAXREQ];  // next script step
  int r_trk[MAXREQ];
  int r_type[MAXREQ];  // next expected pass type
  bit r_live[MAXREQ];
  bit r_active[MAXREQ];
  bit r_vic[MAXREQ];  // victim protected
  bit r_pin[MAXREQ];
  int r_way[MAXREQ];
  int r_xivec[MAXREQ];
  int r_xikind[MAXREQ];
  int r_state[MAXREQ];
  bit r_vic_valid[MAXREQ];
  int r_vic_li[MAXREQ];
  int r_vic_state[MAXREQ];
  int r_vic_vec[MAXREQ];
  bit r_want_xi[MAXREQ];  // job expected and not yet posted
  bit r_xi_req[MAXREQ];  // the current wait needs an XI job
  bit r_xi_cpl[MAXREQ];
  bit r_want_rd[MAXREQ];
  int r_beats[MAXREQ];
  bit r_poison[MAXREQ];
  bit r_bpois[MAXREQ][2];
  bit r_rsp[MAXREQ];  // response decided

  int trk_rid[LFC_TRK];
  int line_order[NLINES][$];
  int core_out[CORES];  // admitted and not completed
  int core_slots[CORES];  // egress slots spent
  bit tag_busy[CORES][64];
  int prev_total = 0;
  int total_out = 0;

  // result pipeline from ready to P4
  bit rp_valid[5];
  bit rp_new[5];
  int rp_rid[5];
  int rp_code[5];

  // response beats
  int rsp_q_core[$];
  int rsp_q_tag[$];
  int rsp_q_last[$];
  int rsp_q_rid[$];
  bit rsp_q_store[$];

  // core egress, per core, in order
  int egr_rid[CORES][$];
  int egr_wait[CORES];
  logic [CORES-1:0] free_prev;  // slot returns as the trackers see them, one cycle later

  // memory beats and XI completions
  int mem_due[$];
  int mem_rid[$];
  int mem_beat[$];
  bit mem_poison[$];
  int xi_due[$];
  int xi_rid[$];
  bit xi_early[$];

  // tracker buffer reads
  int tbr_rid[$];
  int tbr_beat[$];
  int tbc_rid[2];
  int tbc_beat[2];
  bit tbc_valid[2];

  task automatic fail(input string what);
    errors++;
    $error("tb_lfc cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [BL2_BEAT_W-1:0] beat_data(input int rid, input int beat);
    logic [BL2_BEAT_W-1:0] value;
    for (int w = 0; w < 8; w++) value[w*32+:32] = 32'(rid * 7919 + beat * 104729 + w * 31 + 1);
    return value;
  endfunction

  function automatic bit owned(input int state);
    return (state == DS_IM_CX) || (state == DS_IM_CX_CH) || (state == DS_IM_CX_LC);
  endfunction

  function automatic int rand_state();
    case ($urandom_range(
        0, 4
    ))
      0: return DS_IM_RO;
      1: return DS_MC_RO;
      2: return DS_IM_CX;
      3: return DS_IM_CX_LC;
      default: return DS_IM_MC_RO;
    endcase
  endfunction

  function automatic int find_rid(input int core, input int tag);
    for (int rid = 0; rid < created; rid++) begin
      if (r_live[rid] && r_core[rid] == core && r_tag[rid] == tag) return rid;
    end
    return -1;
  endfunction

  // A victim line is never a line with a request in flight or another victim.
  function automatic int pick_victim(input int own_li);
    int tries;
    for (tries = 0; tries < 8; tries++) begin
      int li = $urandom_range(0, NLINES - 1);
      bit ok = (li != own_li) && (line_order[li].size() == 0);
      for (int rid = 0; rid < created; rid++) begin
        if (r_live[rid] && r_vic[rid] && r_vic_li[rid] == li) ok = 0;
      end
      if (ok) return li;
    end
    return -1;
  endfunction

  function automatic bit victim_protected(input int li);
    for (int rid = 0; rid < created; rid++) begin
      if (r_live[rid] && r_vic[rid] && r_vic_li[rid] == li) return 1;
    end
    return 0;
  endfunction

  function automatic int script_code(input int rid);
    int k = r_kind[rid];
    int s = r_step[rid];
    if (r_cmd[rid] == CMD_PREFETCH && k == K_HIT) return RC_DONE;
    case (k)
      K_HIT: return RC_GRANT;
      K_XI, K_XI_EMPTY: return (s == 0) ? RC_XI : RC_GRANT;
      K_MISS, K_MISS_VIC: return (s == 0) ? RC_MISS : RC_FILLED;
      K_RETRY_HIT: begin
        if (s == 0) begin
          case ($urandom_range(
              0, 2
          ))
            0: return RC_CONFLICT;
            1: return RC_NO_WAY;
            default: return RC_TAG_ERROR;
          endcase
        end
        return RC_GRANT;
      end
      K_RETRY_MISS: return (s == 0) ? RC_NO_WAY : (s == 1) ? RC_MISS : RC_FILLED;
      K_FILL_LOST: begin
        if (s == 0 || s == 2) return RC_MISS;
        if (s == 1) return ($urandom_range(0, 1) == 0) ? RC_NO_WAY : RC_TAG_ERROR;
        return RC_FILLED;
      end
      K_FABRIC: return (s == 0) ? RC_FABRIC : RC_DONE;
      default: return RC_POISON;
    endcase
  endfunction

  function automatic bit is_rsp_code(input int code);
    return code == RC_GRANT || code == RC_DONE || code == RC_POISON || code == RC_FILLED;
  endfunction

  // RESET OF THE WHOLE TEST ENVIRONMENT
  task automatic flush_model();
    for (int rid = 0; rid < created; rid++) begin
      if (r_live[rid]) begin
        r_live[rid] = 0;
        finished++;
      end
    end
    for (int t = 0; t < LFC_TRK; t++) trk_rid[t] = -1;
    for (int li = 0; li < NLINES; li++) line_order[li].delete();
    for (int c = 0; c < CORES; c++) begin
      core_out[c] = 0;
      core_slots[c] = 0;
      egr_rid[c].delete();
      egr_wait[c] = 0;
      for (int t = 0; t < 64; t++) tag_busy[c][t] = 0;
    end
    for (int k = 0; k < 5; k++) rp_valid[k] = 0;
    rsp_q_core.delete();
    rsp_q_tag.delete();
    rsp_q_last.delete();
    rsp_q_rid.delete();
    rsp_q_store.delete();
    mem_due.delete();
    mem_rid.delete();
    mem_beat.delete();
    mem_poison.delete();
    xi_due.delete();
    xi_rid.delete();
    xi_early.delete();
    tbr_rid.delete();
    tbr_beat.delete();
    tbc_valid[0] = 0;
    tbc_valid[1] = 0;
    total_out = 0;
    prev_total = 0;
    free_prev = '0;
    evt_line = -1;
  endtask

  // PASS ACCEPTED AT P0
  task automatic accept_pass(input int rid, input bit is_new);
    int code;
    int li = r_li[rid];
    if (is_new) begin
      if (line_order[li].size() == 0 || line_order[li][0] != rid)
        fail($sformatf("request %0d started ahead of an older request on its line", rid));
      else if (line_order[li].size() > 1) stat_order++;
    end else begin
      if (lfc_rep_type != 4'(r_type[rid]))
        fail($sformatf("request %0d pass type %0d, expected %0d", rid, lfc_rep_type, r_type[rid]));
      if (lfc_rep_line != pool[li] || lfc_rep_core != 4'(r_core[rid]) ||
          lfc_rep_tag != 6'(r_tag[rid]) || lfc_rep_cmd != 4'(r_cmd[rid]))
        fail($sformatf("request %0d re-pass fields wrong", rid));
      if (r_type[rid] == PT_FINISH) begin
        if (lfc_rep_way != 4'(r_way[rid]) || lfc_rep_xi_vec != CORES'(r_xivec[rid]) ||
            lfc_rep_xi_kind != r_xikind[rid][0])
          fail($sformatf("request %0d finish pass way or vector wrong", rid));
        if (r_xivec[rid] != 0 && !r_xi_cpl[rid])
          fail($sformatf("request %0d finish pass before its XIs completed", rid));
      end
      if (r_type[rid] == PT_FILL) begin
        if (r_beats[rid] != 3) fail($sformatf("request %0d fill before both beats", rid));
        if (r_xi_req[rid] && !r_xi_cpl[rid])
          fail($sformatf("request %0d fill before its victim XIs completed", rid));
        if (lfc_rep_way != 4'(r_way[rid])) fail($sformatf("request %0d fill way wrong", rid));
        if (lfc_rep_poison != r_poison[rid])
          fail($sformatf(
               "request %0d fill poison %0b, expected %0b", rid, lfc_rep_poison, r_poison[rid]));
      end
      if (r_type[rid] == PT_RESPOND) begin
        if (lfc_rep_status != ((r_cmd[rid] == CMD_PREFETCH) ? ST_DROPPED : ST_ERROR))
          fail($sformatf("request %0d respond status %0d", rid, lfc_rep_status));
      end
    end

    // The line of a lookup must not be held by another tracker of this unit.
    for (int other = 0; other < created; other++) begin
      if (other != rid && r_live[other] && r_active[other] && r_li[other] == li)
        fail($sformatf("requests %0d and %0d active on one line", rid, other));
    end

    // Result of this pass
    if (r_type[rid] == PT_FETCH && victim_protected(li)) begin
      code = RC_CONFLICT;
      stat_conflict++;
    end else if (!is_new && $urandom_range(0, 9) == 0) begin
      code = RC_HOLD;
      stat_hold++;
    end else begin
      code = script_code(rid);
      if (is_rsp_code(code) && core_slots[r_core[rid]] == EGR_SLOTS) begin
        code = RC_HOLD;
        stat_hold++;
      end else begin
        r_step[rid]++;
        if (is_rsp_code(code)) core_slots[r_core[rid]]++;
      end
    end
    if (rp_valid[0]) fail("two passes accepted in one cycle");
    rp_valid[0] = 1;
    rp_new[0] = is_new;
    rp_rid[0] = rid;
    rp_code[0] = code;
  endtask

  // RESULT DRIVEN AT P4
  task automatic drive_result(input int rid, input int code, input bit is_new);
    pipe_res_valid <= 1'b1;
    pipe_res_class <= is_new ? PC_NEW : PC_REPASS;
    pipe_res_trk <= 6'(r_trk[rid]);
    pipe_res_code <= 4'(code);
    pipe_res_way <= 4'(r_way[rid]);
    pipe_res_state <= 4'(r_state[rid]);
    pipe_res_xi_vec <= CORES'(r_xivec[rid]);
    pipe_res_xi_kind <= r_xikind[rid][0];
    pipe_res_vic_valid <= r_vic_valid[rid];
    pipe_res_vic_line <= r_vic_valid[rid] ? pool[r_vic_li[rid]] : '0;
    pipe_res_vic_way <= 4'(r_way[rid]);
    pipe_res_vic_state <= 4'(r_vic_state[rid]);
    pipe_res_vic_vec <= CORES'(r_vic_vec[rid]);
  endtask

  // Script details of a result are drawn when the result is driven.
  task automatic prepare_result(input int rid, input int code);
    if ((code == RC_GRANT || code == RC_POISON) && !r_pin[rid]) r_way[rid] = $urandom_range(0, 15);
    if (code != RC_XI && code != RC_MISS) return;
    r_way[rid] = $urandom_range(0, 15);
    r_state[rid] = rand_state();
    r_xikind[rid] = $urandom_range(0, 1);
    r_xivec[rid] = (r_kind[rid] == K_XI_EMPTY) ? 0 : $urandom_range(1, (1 << CORES) - 1);
    r_vic_valid[rid] = 0;
    r_vic_vec[rid] = 0;
    r_vic_state[rid] = DS_INV;
    if (code == RC_MISS && r_kind[rid] != K_MISS) begin
      int li = pick_victim(r_li[rid]);
      if (li >= 0) begin
        r_vic_valid[rid] = 1;
        r_vic_li[rid] = li;
        r_vic_state[rid] = rand_state();
        r_vic_vec[rid] = $urandom_range(0, (1 << CORES) - 1);
      end
    end
  endtask

  // RESULT SEEN BY THE TRACKER
  task automatic apply_result(input int rid, input int code);
    if (is_rsp_code(code)) begin
      int beats = (code == RC_DONE) ? 1 : 2;
      r_rsp[rid] = 1;
      if (code == RC_GRANT || code == RC_POISON) r_pin[rid] = 1;
      for (int b = 0; b < beats; b++) begin
        rsp_q_core.push_back(r_core[rid]);
        rsp_q_tag.push_back(r_tag[rid]);
        rsp_q_last.push_back(b == beats - 1);
        rsp_q_rid.push_back(rid);
        rsp_q_store.push_back(0);
      end
    end else begin
      case (code)
        RC_XI: begin
          r_pin[rid] = 1;
          r_type[rid] = PT_FINISH;
          r_want_xi[rid] = (r_xivec[rid] != 0);
          r_xi_req[rid] = r_want_xi[rid];
          r_xi_cpl[rid] = 0;
        end
        RC_MISS: begin
          r_pin[rid] = 1;
          r_vic[rid] = r_vic_valid[rid];
          r_type[rid] = PT_FILL;
          r_want_xi[rid] = r_vic_valid[rid] && (r_vic_vec[rid] != 0);
          r_xi_req[rid] = r_want_xi[rid];
          r_xi_cpl[rid] = 0;
          r_want_rd[rid] = 1;
          r_beats[rid] = 0;
          r_poison[rid] = 0;
        end
        RC_FABRIC: begin
          r_type[rid] = PT_RESPOND;
          evt_line = pool[r_li[rid]];
        end
        RC_CONFLICT: if (r_type[rid] == PT_FETCH) r_active[rid] = 0;
        RC_NO_WAY, RC_TAG_ERROR: begin
          if (r_type[rid] == PT_FILL) begin
            r_type[rid] = PT_FETCH;
            r_vic[rid] = 0;
            r_pin[rid] = 0;
          end
        end
        default: ;
      endcase
    end
  endtask

  // COMPLETION AT THE CORE
  task automatic complete(input int rid);
    int li = r_li[rid];
    int c = r_core[rid];
    if (!r_rsp[rid]) fail($sformatf("request %0d completed with no response", rid));
    if (line_order[li].size() == 0 || line_order[li][0] != rid)
      fail($sformatf("request %0d completed out of line order", rid));
    else void'(line_order[li].pop_front());
    r_live[rid] = 0;
    r_active[rid] = 0;
    r_vic[rid] = 0;
    r_pin[rid] = 0;
    trk_rid[r_trk[rid]] = -1;
    core_out[c]--;
    total_out--;
    tag_busy[c][r_tag[rid]] = 0;
    finished++;
  endtask

  // COMPARE EXPORTS BEFORE THE EDGE
  task automatic compare_exports();
    for (int t = 0; t < LFC_TRK; t++) begin
      int rid = trk_rid[t];
      bit exp_act = (rid >= 0) && r_active[rid];
      bit exp_vic = (rid >= 0) && r_vic[rid];
      bit exp_pin = (rid >= 0) && r_pin[rid];
      if (lfc_act_valid[t] !== exp_act)
        fail($sformatf("tracker %0d active %0b, expected %0b", t, lfc_act_valid[t], exp_act));
      if (rid >= 0 && lfc_act_line[t*BL2_LINE_W+:BL2_LINE_W] !== pool[r_li[rid]])
        fail($sformatf("tracker %0d line wrong", t));
      if (lfc_vic_valid[t] !== exp_vic)
        fail($sformatf("tracker %0d victim %0b, expected %0b", t, lfc_vic_valid[t], exp_vic));
      if (exp_vic && lfc_vic_line[t*BL2_LINE_W+:BL2_LINE_W] !== pool[r_vic_li[rid]])
        fail($sformatf("tracker %0d victim line wrong", t));
      if (lfc_pin_valid[t] !== exp_pin)
        fail($sformatf("tracker %0d pin %0b, expected %0b", t, lfc_pin_valid[t], exp_pin));
      if (exp_pin && lfc_pin_way[t*4+:4] !== 4'(r_way[rid]))
        fail($sformatf("tracker %0d pinned way wrong", t));
    end
    for (int c = 0; c < CORES; c++) begin
      if (lfc_fch_block[c] !== (CORE_CAP != 0 && core_out[c] >= CORE_CAP))
        fail($sformatf("core %0d block %0b with %0d outstanding", c, lfc_fch_block[c], core_out[c]
             ));
    end
    if (lfc_pf_ok !== ((LFC_TRK - prev_total) >= PF_THRESH))
      fail($sformatf("prefetch ok %0b with %0d trackers busy", lfc_pf_ok, prev_total));
    if (lfc_fch_pop !== (cif_fch_valid && total_out < LFC_TRK))
      fail("fetch pop does not follow tracker occupancy");
  endtask

  // MAIN LOOP
  initial begin
    for (int li = 0; li < NLINES; li++)
    pool[li] = {$urandom, $urandom} & ((64'd1 << BL2_LINE_W) - 1);
    for (int k = 0; k < KINDS; k++) stat_kind[k] = 0;
    flush_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog: %0d of %0d requests finished", finished, created));
      $fatal(1, "tb_lfc: watchdog expired");
    end
    if (rst_n) step();
  end

  task automatic step();
    int rid;

    // passes shown at the ports
    if (lfc_new_valid) begin
      rid = find_rid(lfc_new_core, lfc_new_tag);
      if (rid < 0) begin
        fail("new pass for no outstanding request");
      end else begin
        if (r_trk[rid] < 0) begin
          r_trk[rid] = lfc_new_trk;
          if (trk_rid[lfc_new_trk] >= 0) fail("new pass on a tracker already in use");
          trk_rid[lfc_new_trk] = rid;
        end else if (r_trk[rid] != lfc_new_trk || r_step[rid] != 0) begin
          fail($sformatf("request %0d made a second first pass", rid));
        end
        if (lfc_new_line != pool[r_li[rid]] || lfc_new_cmd != 4'(r_cmd[rid]))
          fail($sformatf("request %0d new pass fields wrong", rid));
        r_active[rid] = 1;
      end
    end
    if (lfc_rep_valid) begin
      rid = trk_rid[lfc_rep_trk];
      if (rid < 0) fail("re-pass from a tracker with no request");
      else if (lfc_rep_type == PT_FETCH) r_active[rid] = 1;
    end

    compare_exports();
    if (cif_fch_valid && total_out == LFC_TRK) stat_full++;
    prev_total = total_out;
    if (lfc_evt_valid !== (evt_line >= 0)) fail("event valid differs from the model");
    if (evt_line >= 0) begin
      stat_events++;
      if (lfc_evt_code !== BL2_LFC_EVT_FABRIC || lfc_evt_addr !== {evt_line[BL2_LINE_W-1:0], 6'd0})
        fail("fabric event code or address wrong");
    end
    evt_line = -1;

    // accepted passes
    if (pipe_new_ready) begin
      rid = trk_rid[lfc_new_trk];
      if (rid >= 0) accept_pass(rid, 1'b1);
    end
    if (pipe_rep_ready) begin
      rid = trk_rid[lfc_rep_trk];
      if (rid >= 0) accept_pass(rid, 1'b0);
    end

    // result the tracker takes at this edge
    if (pipe_res_valid) apply_result(rp_rid[4], rp_code[4]);

    // response leaving the pipe
    if (pipe_rsp_valid && pipe_rsp_last) begin
      egr_rid[pipe_rsp_core].push_back(rsp_q_store[0] ? -1 : rsp_q_rid[0]);
    end
    if (pipe_rsp_valid) begin
      void'(rsp_q_core.pop_front());
      void'(rsp_q_tag.pop_front());
      void'(rsp_q_last.pop_front());
      void'(rsp_q_rid.pop_front());
      void'(rsp_q_store.pop_front());
    end

    // slot returns: the pipe counts them at once, the trackers a cycle later
    for (int c = 0; c < CORES; c++) begin
      if (cif_rsp_free[c]) core_slots[c]--;
      if (free_prev[c]) begin
        if (egr_rid[c].size() == 0) begin
          fail($sformatf("core %0d slot returned with no response", c));
          continue;
        end
        rid = egr_rid[c].pop_front();
        if (rid >= 0) complete(rid);
      end
    end
    free_prev = cif_rsp_free;

    // memory reads
    if (home_rd_valid && home_rd_ready) begin
      rid = trk_rid[home_rd_trk];
      if (home_rd_class != PC_REPASS) fail("memory read with a class other than the trackers'");
      if (rid < 0 || !r_want_rd[rid]) begin
        fail("memory read from a tracker that has no miss");
      end else begin
        if (home_rd_line != pool[r_li[rid]]) fail($sformatf("request %0d read line wrong", rid));
        r_want_rd[rid] = 0;
        for (int b = 0; b < 2; b++) begin
          mem_due.push_back(cycle + $urandom_range(2, 40));
          mem_rid.push_back(rid);
          mem_beat.push_back(b);
          mem_poison.push_back($urandom_range(0, 15) == 0);
        end
      end
    end
    if (home_rdat_valid && home_rdat_class == PC_REPASS) begin
      rid = trk_rid[home_rdat_trk];
      r_beats[rid] |= (1 << home_rdat_beat);
      r_poison[rid] |= home_rdat_poison;
      r_bpois[rid][home_rdat_beat] = home_rdat_poison;
    end

    // XI jobs
    if (lfc_xi_valid && xi_job_ready_lfc) begin
      rid = trk_rid[lfc_xi_trk];
      if (rid < 0 || !r_want_xi[rid]) begin
        fail("XI job from a tracker that needs none");
      end else begin
        bit miss = (r_type[rid] == PT_FILL);
        int vec = miss ? r_vic_vec[rid] : r_xivec[rid];
        int kind = miss ? XI_INV : r_xikind[rid];
        int state = miss ? r_vic_state[rid] : r_state[rid];
        longint line = miss ? pool[r_vic_li[rid]] : pool[r_li[rid]];
        bit ro = (kind == XI_INV) && !owned(state);
        if (lfc_xi_vec != CORES'(vec) || lfc_xi_kind != kind[0] || lfc_xi_line != line ||
            lfc_xi_ro != ro)
          fail($sformatf("request %0d XI job fields wrong", rid));
        r_want_xi[rid] = 0;
        xi_due.push_back(cycle + $urandom_range(1, 30));
        xi_rid.push_back(rid);
        xi_early.push_back(ro && $urandom_range(0, 1));
      end
    end
    if (xi_done_valid && xi_done_class == PC_REPASS) r_xi_cpl[trk_rid[xi_done_trk]] = 1;
    if (xi_early_valid && xi_early_class == PC_REPASS) begin
      r_xi_cpl[trk_rid[xi_early_trk]] = 1;
      stat_early++;
    end

    // tracker buffer data
    if (tbc_valid[1]) begin
      rid = tbc_rid[1];
      if (lfc_tb_rd_data !== beat_data(
              rid, tbc_beat[1]
          ) || lfc_tb_rd_poison !== r_bpois[rid][tbc_beat[1]])
        fail($sformatf("request %0d buffer beat %0d data wrong", rid, tbc_beat[1]));
    end

    // admission
    if (cif_fch_valid && lfc_fch_pop) begin
      rid = created;
      created++;
      r_core[rid] = cif_fch_core;
      r_tag[rid] = cif_fch_tag;
      r_cmd[rid] = cif_fch_cmd;
      r_live[rid] = 1;
      r_step[rid] = 0;
      r_trk[rid] = -1;
      r_type[rid] = PT_FETCH;
      r_active[rid] = 0;
      r_vic[rid] = 0;
      r_pin[rid] = 0;
      r_want_xi[rid] = 0;
      r_xi_req[rid] = 0;
      r_want_rd[rid] = 0;
      r_rsp[rid] = 0;
      r_xi_cpl[rid] = 0;
      r_beats[rid] = 0;
      r_poison[rid] = 0;
      r_kind[rid] = $urandom_range(0, KINDS - 1);
      if (r_cmd[rid] == CMD_PREFETCH && r_kind[rid] != K_MISS) r_kind[rid] = K_HIT;
      stat_kind[r_kind[rid]]++;
      for (int li = 0; li < NLINES; li++) if (pool[li] == cif_fch_line) r_li[rid] = li;
      line_order[r_li[rid]].push_back(rid);
      core_out[cif_fch_core]++;
      total_out++;
      tag_busy[cif_fch_core][cif_fch_tag] = 1;
    end

    drive_next();
  endtask

  // INPUTS FOR THE NEXT CYCLE
  task automatic drive_next();
    int pick;

    // result pipeline
    for (int k = 4; k > 0; k--) begin
      rp_valid[k] = rp_valid[k-1];
      rp_new[k] = rp_new[k-1];
      rp_rid[k] = rp_rid[k-1];
      rp_code[k] = rp_code[k-1];
    end
    rp_valid[0] = 0;
    if (rp_valid[4]) begin
      prepare_result(rp_rid[4], rp_code[4]);
      drive_result(rp_rid[4], rp_code[4], rp_new[4]);
    end else begin
      pipe_res_valid <= 1'b0;
    end

    // response beats, with store answers mixed in
    if (rsp_q_core.size() == 0 && $urandom_range(0, 19) == 0) begin
      int c = $urandom_range(0, CORES - 1);
      if (core_slots[c] < EGR_SLOTS) begin
        core_slots[c]++;
        rsp_q_core.push_back(c);
        rsp_q_tag.push_back(FETCH_TAGS + $urandom_range(0, 31));
        rsp_q_last.push_back(1);
        rsp_q_rid.push_back(-1);
        rsp_q_store.push_back(1);
      end
    end
    if (rsp_q_core.size() != 0) begin
      pipe_rsp_valid <= 1'b1;
      pipe_rsp_core <= 4'(rsp_q_core[0]);
      pipe_rsp_tag <= 6'(rsp_q_tag[0]);
      pipe_rsp_last <= rsp_q_last[0][0];
    end else begin
      pipe_rsp_valid <= 1'b0;
      pipe_rsp_last <= 1'b0;
    end

    // core egress
    for (int c = 0; c < CORES; c++) begin
      bit free = 0;
      if (egr_rid[c].size() != 0 && !cif_rsp_free[c] && !free_prev[c]) begin
        if (egr_wait[c] == 0) begin
          free = 1;
          egr_wait[c] = $urandom_range(0, 6);
        end else begin
          egr_wait[c]--;
        end
      end
      cif_rsp_free[c] <= free;
    end

    // memory beats
    // I/O returns share the bus and must be ignored
    home_rdat_valid <= ($urandom_range(0, 7) == 0);
    home_rdat_class <= PC_IO;
    home_rdat_trk <= 6'($urandom_range(0, LFC_TRK - 1));
    home_rdat_beat <= 1'($urandom_range(0, 1));
    home_rdat_data <= {8{$urandom}};
    home_rdat_poison <= 1'b1;
    for (int k = 0; k < mem_due.size(); k++) begin
      if (mem_due[k] <= cycle) begin
        home_rdat_valid <= 1'b1;
        home_rdat_class <= PC_REPASS;
        home_rdat_trk <= 6'(r_trk[mem_rid[k]]);
        home_rdat_beat <= mem_beat[k][0];
        home_rdat_data <= beat_data(mem_rid[k], mem_beat[k]);
        home_rdat_poison <= mem_poison[k];
        mem_due.delete(k);
        mem_rid.delete(k);
        mem_beat.delete(k);
        mem_poison.delete(k);
        break;
      end
    end

    // XI completions, done and early on their own ports
    xi_done_valid <= ($urandom_range(0, 15) == 0);
    xi_done_class <= PC_IO;
    xi_done_trk <= 6'($urandom_range(0, LFC_TRK - 1));
    xi_early_valid <= 1'b0;
    xi_early_class <= PC_REPASS;
    for (int k = 0; k < xi_due.size(); k++) begin
      if (xi_due[k] <= cycle) begin
        if (xi_early[k]) begin
          xi_early_valid <= 1'b1;
          xi_early_trk <= 6'(r_trk[xi_rid[k]]);
        end else begin
          xi_done_valid <= 1'b1;
          xi_done_class <= PC_REPASS;
          xi_done_trk <= 6'(r_trk[xi_rid[k]]);
        end
        xi_due.delete(k);
        xi_rid.delete(k);
        xi_early.delete(k);
        break;
      end
    end

    // fills read the tracker buffer
    if (pipe_rep_ready && lfc_rep_type == PT_FILL && trk_rid[lfc_rep_trk] >= 0) begin
      tbr_rid.push_back(trk_rid[lfc_rep_trk]);
      tbr_beat.push_back(0);
      tbr_rid.push_back(trk_rid[lfc_rep_trk]);
      tbr_beat.push_back(1);
    end
    tbc_valid[1] = tbc_valid[0];
    tbc_rid[1] = tbc_rid[0];
    tbc_beat[1] = tbc_beat[0];
    tbc_valid[0] = 0;
    pipe_tb_rd_en <= 1'b0;
    if (tbr_rid.size() != 0) begin
      pipe_tb_rd_en <= 1'b1;
      pipe_tb_rd_class <= PC_REPASS;
      pipe_tb_rd_trk <= 6'(r_trk[tbr_rid[0]]);
      pipe_tb_rd_beat <= tbr_beat[0][0];
      tbc_valid[0] = 1;
      tbc_rid[0] = tbr_rid.pop_front();
      tbc_beat[0] = tbr_beat.pop_front();
    end

    // fetch head from the core interface
    if (!(cif_fch_valid && !lfc_fch_pop) || $urandom_range(0, 3) == 0) begin
      cif_fch_valid <= 1'b0;
      if (created < NREQ && $urandom_range(0, 2) != 0) begin
        int c = $urandom_range(0, CORES - 1);
        int tag = $urandom_range(0, FETCH_TAGS - 1);
        if ((CORE_CAP == 0 || core_out[c] < CORE_CAP) && !tag_busy[c][tag]) begin
          cif_fch_valid <= 1'b1;
          cif_fch_core <= 4'(c);
          cif_fch_tag <= 6'(tag);
          cif_fch_cmd <= ($urandom_range(0, 9) == 0) ? CMD_PREFETCH : 4'($urandom_range(0, 2));
          cif_fch_line <= pool[$urandom_range(0, NLINES - 1)];
        end
      end
    end

    pick = $urandom_range(0, 9);
    new_gate <= (pick < 6);
    rep_gate <= (pick != 9);
    xi_gate <= ($urandom_range(0, 3) != 0);
    rd_gate <= ($urandom_range(0, 3) != 0);
  endtask

  // RESET UNDER TRAFFIC AND END OF TEST
  initial begin
    wait (created >= RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    cif_fch_valid = 1'b0;
    pipe_res_valid = 1'b0;
    pipe_rsp_valid = 1'b0;
    cif_rsp_free = '0;
    home_rdat_valid = 1'b0;
    xi_done_valid = 1'b0;
    xi_early_valid = 1'b0;
    pipe_tb_rd_en = 1'b0;
    flush_model();
    resets++;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cif_fch_valid = 1'b1;
    cif_fch_core = 4'd0;
    cif_fch_tag = 6'd0;
    cif_fch_cmd = CMD_FETCH_EX;
    cif_fch_line = pool[0];

    wait (created >= NREQ && finished == created);
    repeat (20) @(posedge clk);
    if (u_dut.trk_valid != '0) fail("trackers still busy after every request finished");
    if (errors == 0) begin
      $display(
          "tb_lfc: PASS, %0d requests, %0d cycles, %0d holds, %0d victim conflicts, %0d early XIs, %0d queued starts, %0d events, %0d full cycles, %0d resets",
          created, cycle, stat_hold, stat_conflict, stat_early, stat_order, stat_events, stat_full,
          resets);
      for (int k = 0; k < KINDS; k++)
      $display("tb_lfc: script kind %0d used %0d times", k, stat_kind[k]);
    end else begin
      $display("tb_lfc: FAIL, %0d errors", errors);
      $fatal(1, "tb_lfc failed");
    end
    $finish;
  end

endmodule
