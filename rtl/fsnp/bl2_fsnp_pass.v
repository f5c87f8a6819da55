// Snooper snoop-queue passes and their partial responses
module bl2_fsnp_pass #(
    parameter integer CORES = 16,
    parameter integer LINKS = 3,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer SNP_TRK = 16,
    parameter integer SNPQ_DEPTH = 24
) (
    clk,
    rst_n,
    die_id,
    pipe_snp_ready,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_state,
    pipe_res_vec,
    pipe_res_home_local,
    freq_hold_valid,
    freq_hold_open,
    freq_hold_line,
    freq_hold_fv,
    lnk_up,
    sq_empty,
    sq_head,
    sq_head_aborted,
    abort_valid,
    abort_link,
    abort_rtag,
    abort_seq,
    out_room,
    trk_pass,
    tp_idx,
    tp_type,
    tst_all,
    t_role_all,
    t_line_all,
    t_free,
    co_hold_valid,
    co_hold_line,
    fsnp_pass_valid,
    fsnp_pass_trk,
    fsnp_pass_type,
    fsnp_lost_valid,
    fsnp_lost_trk,
    sq_pop,
    sq_drop,
    inflight_q,
    trk_grant,
    res_queue,
    res_trk,
    t_allowed,
    res_line,
    res_cmd,
    res_seq,
    res_rtag,
    res_link,
    role,
    xi_vec,
    xi_kind,
    found_flags,
    take_trk,
    presp_payload
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_fabric.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"
  `include "bl2_fsnp.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire pipe_snp_ready;
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TRK_ID_W-1:0] pipe_res_trk;  // queue results come in grant order
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] pipe_res_code;
  input wire [BL2_STATE_W-1:0] pipe_res_state;
  input wire [CORES-1:0] pipe_res_vec;
  input wire pipe_res_home_local;
  input wire [NREQ-1:0] freq_hold_valid;
  input wire [NREQ-1:0] freq_hold_open;
  input wire [NREQ*BL2_LINE_W-1:0] freq_hold_line;
  input wire [NREQ-1:0] freq_hold_fv;
  input wire [LW-1:0] lnk_up;
  input wire sq_empty;
  input wire [SQ_W-1:0] sq_head;
  input wire sq_head_aborted;
  input wire abort_valid;  // ABORT answered for a broadcast that no tracker holds
  input wire [1:0] abort_link;
  input wire [FB_RTAG_W-1:0] abort_rtag;
  input wire [FB_SEQ_W-1:0] abort_seq;
  input wire [LW-1:0] out_room;
  input wire trk_pass;
  input wire [ST_W-1:0] tp_idx;
  input wire [3:0] tp_type;
  input wire [SNP_TRK*4-1:0] tst_all;
  input wire [SNP_TRK*2-1:0] t_role_all;
  input wire [SNP_TRK*BL2_LINE_W-1:0] t_line_all;
  input wire [SNP_TRK-1:0] t_free;
  input wire [CO_SLOTS-1:0] co_hold_valid;
  input wire [CO_SLOTS*BL2_LINE_W-1:0] co_hold_line;
  output wire fsnp_pass_valid;
  output wire [BL2_TRK_ID_W-1:0] fsnp_pass_trk;
  output wire [3:0] fsnp_pass_type;
  output reg fsnp_lost_valid;
  output reg [BL2_TRK_ID_W-1:0] fsnp_lost_trk;
  output wire sq_pop;
  output wire sq_drop;  // head dropped, its ABORT already answered
  output reg [FL_W:0] inflight_q;
  output wire trk_grant;
  output wire res_queue;  // a snoop-queue pass result that is answered
  output wire res_trk;
  output wire [SNP_TRK-1:0] t_allowed;  // trackers this snoop may take
  output wire [BL2_LINE_W-1:0] res_line;
  output wire [2:0] res_cmd;
  output wire [FB_SEQ_W-1:0] res_seq;
  output wire [FB_RTAG_W-1:0] res_rtag;
  output wire [1:0] res_link;
  output reg [1:0] role;  // role, XIs and flags that a take loads
  output reg [CORES-1:0] xi_vec;
  output reg xi_kind;
  output reg [RF_W-1:0] found_flags;
  output wire take_trk;
  output reg [R2_PAY_W-1:0] presp_payload;

  integer i;
  genvar gf;

  // ARRAYS FROM THE OTHER PARTS
  wire [3:0] tst_q[0:SNP_TRK-1];
  wire [1:0] t_role_q[0:SNP_TRK-1];
  wire [BL2_LINE_W-1:0] t_line_q[0:SNP_TRK-1];

  // SNOOP-QUEUE PASSES
  reg [SQ_W-1:0] flight_q[0:FLIGHT-1];
  reg [FL_W-1:0] flight_ptr_q;
  wire all_room = (out_room == {LW{1'b1}});
  // A downed die's queued snoops are dropped from the head, one a cycle.
  wire sq_head_down = !sq_empty && !link_live(lnk_up, sq_head[SQ_W-1-:2]);
  // A snoop whose ABORT was answered while it was queued has had its final response, so it is
  // dropped without a pass, one a cycle.
  assign sq_drop = !sq_empty && !sq_head_down && sq_head_aborted;
  wire queue_pass = !sq_empty && !sq_head_down && !sq_head_aborted && all_room && !trk_pass;
  wire queue_grant = queue_pass && pipe_snp_ready;
  assign trk_grant = trk_pass && pipe_snp_ready;
  wire res_flight = pipe_res_valid && (pipe_res_class == PC_SNOOP) && pipe_res_trk[5];
  assign res_trk = pipe_res_valid && (pipe_res_class == PC_SNOOP) && !pipe_res_trk[5];

  assign sq_pop = queue_grant || sq_head_down || sq_drop;
  assign fsnp_pass_valid = queue_pass || trk_pass;
  assign fsnp_pass_trk = trk_pass ? {{(BL2_TRK_ID_W - ST_W) {1'b0}}, tp_idx} :
      (QUEUE_TRK_BASE | {3'd0, flight_ptr_q});
  assign fsnp_pass_type = trk_pass ? tp_type : PT_SNOOP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_ptr_q <= {FL_W{1'b0}};
      inflight_q <= {(FL_W + 1) {1'b0}};
    end else begin
      if (queue_grant) flight_ptr_q <= flight_ptr_q + 1'b1;
      inflight_q <= inflight_q + {{FL_W{1'b0}}, queue_grant} - {{FL_W{1'b0}}, res_flight};
    end
  end

  // The slot at the pointer takes the head in every cycle, granted or not, which keeps the late
  // grant off the slots' enables. That slot is never in flight, because at most five passes are
  // (a_inflight), and the grant only moves the pointer past it.
  always @(posedge clk) begin
    flight_q[flight_ptr_q] <= sq_head;
  end

  // ABORTED IN FLIGHT
  // An ABORT answered while its snoop is between the queue and its result ends the snoop at the
  // result, before the partial response, the tracker or the lost mark. The pass itself changes
  // nothing, so there is nothing to undo. The ABORT of the grant cycle is compared with the
  // head, since the head flag of the queue is a cycle old, and the ABORT of the result cycle
  // is passed through.
  localparam integer KEY_W = 2 + FB_RTAG_W + FB_SEQ_W;
  wire [KEY_W-1:0] abort_key = {abort_link, abort_rtag, abort_seq};
  wire [KEY_W-1:0] head_key = sq_head[SQ_W-1-:KEY_W];
  reg [FLIGHT-1:0] flight_aborted_q;
  reg [FLIGHT-1:0] abort_hit;

  always @* begin
    for (i = 0; i < FLIGHT; i = i + 1) abort_hit[i] = abort_valid && (flight_q[i][SQ_W-1-:KEY_W] == abort_key);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_aborted_q <= {FLIGHT{1'b0}};
    end else begin
      for (i = 0; i < FLIGHT; i = i + 1) begin
        if (flight_ptr_q == i[FL_W-1:0]) flight_aborted_q[i] <= abort_valid && (head_key == abort_key);
        else if (abort_hit[i]) flight_aborted_q[i] <= 1'b1;
      end
    end
  end

  // PASS RESULT AND PARTIAL RESPONSE
  // The pipeline returns every pass four cycles after its grant, so queue results come back in
  // grant order. The oldest slot in flight is therefore the next result's, and its entry is
  // read into a register ahead of the result, which keeps the slot decode and the flight
  // multiplexer out of the conflict compares.
  reg [FL_W-1:0] res_slot_q;
  reg [SQ_W-1:0] res_entry_q;
  wire [FL_W-1:0] res_slot_next = res_slot_q + {{(FL_W - 1) {1'b0}}, res_flight};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_slot_q <= {FL_W{1'b0}};
    else res_slot_q <= res_slot_next;
  end

  always @(posedge clk) begin
    res_entry_q <= (flight_ptr_q == res_slot_next) ? sq_head : flight_q[res_slot_next];
  end

  wire [SQ_W-1:0] res_entry = res_entry_q;
  wire res_aborted = flight_aborted_q[res_slot_q] ||
      (abort_valid && (res_entry_q[SQ_W-1-:KEY_W] == abort_key));
  assign res_queue = res_flight && !res_aborted;
  assign res_line = res_entry[BL2_LINE_W-1:0];
  wire [3:0] res_flags = res_entry[BL2_LINE_W+:4];
  assign res_cmd = res_entry[BL2_LINE_W+4+:3];
  assign res_seq = res_entry[BL2_LINE_W+7+:FB_SEQ_W];
  assign res_rtag = res_entry[BL2_LINE_W+7+FB_SEQ_W+:FB_RTAG_W];
  assign res_link = res_entry[SQ_W-1-:2];
  wire [1:0] res_die = res_rtag[FB_RTAG_W-1-:2];
  wire res_up = link_live(lnk_up, res_link);
  wire res_excl = (res_cmd == FC_READ_EX) || (res_cmd == FC_IO_WRITE);

  // Tracker n below LINKS is kept for the FV snoops of link n, so that the FV request of every
  // other die always finds a tracker here.
  genvar gr;
  generate
    for (gr = 0; gr < SNP_TRK; gr = gr + 1) begin : g_allowed
      if (gr < LW) begin : g_reserved
        assign t_allowed[gr] = res_flags[RF_FV] && (res_link == gr);
      end else begin : g_general
        assign t_allowed[gr] = 1'b1;
      end
    end
  endgenerate

  // Conflict rules 2 and 3 against this slice's own requests. Every entry is compared on its
  // own, and of the open ones the highest numbered is picked one-hot for the lost mark. Rule 3
  // takes the FV flag of that entry from a tree of pairs instead, in which the upper half wins
  // where it has an open hit, so that no chain over all the entries reaches the answer.
  localparam integer HOLD_LEVELS = (NREQ > 1) ? $clog2(NREQ) : 1;
  localparam integer HOLD_LEAVES = 1 << HOLD_LEVELS;
  reg [NREQ-1:0] hold_hit;
  reg [NREQ-1:0] hold_open_hit;
  reg [NREQ-1:0] hold_pick;
  reg hold_owned;
  wire hold_open;
  wire hold_fv;
  reg [BL2_TRK_ID_W-1:0] hold_trk;
  integer r;

  // FV tree, node n over nodes 2n and 2n+1, leaves from HOLD_LEAVES on
  wire [2*HOLD_LEAVES-1:1] fv_node_open;
  wire [2*HOLD_LEAVES-1:1] fv_node_flag;
  genvar gn;

  generate
    for (gn = 0; gn < HOLD_LEAVES; gn = gn + 1) begin : g_fv_leaf
      if (gn < NREQ) begin : g_entry
        assign fv_node_open[HOLD_LEAVES+gn] = hold_open_hit[gn];
        assign fv_node_flag[HOLD_LEAVES+gn] = hold_open_hit[gn] && freq_hold_fv[gn];
      end else begin : g_pad
        assign fv_node_open[HOLD_LEAVES+gn] = 1'b0;
        assign fv_node_flag[HOLD_LEAVES+gn] = 1'b0;
      end
    end
    for (gn = 1; gn < HOLD_LEAVES; gn = gn + 1) begin : g_fv_node
      assign fv_node_open[gn] = fv_node_open[2*gn] || fv_node_open[2*gn+1];
      assign fv_node_flag[gn] = fv_node_open[2*gn+1] ? fv_node_flag[2*gn+1] : fv_node_flag[2*gn];
    end
  endgenerate

  assign hold_open = fv_node_open[1];
  assign hold_fv = fv_node_flag[1];

  always @* begin
    for (r = 0; r < NREQ; r = r + 1) begin
      hold_hit[r] = freq_hold_valid[r] && (freq_hold_line[r*BL2_LINE_W+:BL2_LINE_W] == res_line);
      hold_open_hit[r] = hold_hit[r] && freq_hold_open[r];
    end
    for (r = 0; r < NREQ; r = r + 1) begin
      hold_pick[r] = hold_open_hit[r] && ((hold_open_hit >> (r + 1)) == {NREQ{1'b0}});
    end
    hold_owned = ((hold_hit & ~freq_hold_open) != {NREQ{1'b0}});
    hold_trk = {BL2_TRK_ID_W{1'b0}};
    for (r = 0; r < NREQ; r = r + 1) begin
      if (hold_pick[r]) hold_trk = hold_trk | r[BL2_TRK_ID_W-1:0];
    end
  end

  // Conflict rule 4 at the home: memory data owed for the line. A tracker that sources or gives
  // up the line holds it under rule 1.
  reg home_owes;
  reg line_held;

  always @* begin
    home_owes = 1'b0;
    line_held = 1'b0;
    for (i = 0; i < SNP_TRK; i = i + 1) begin
      if ((tst_q[i] != T_FREE) && (t_line_q[i] == res_line)) begin
        if (t_role_q[i] == ROLE_HOME) home_owes = 1'b1;
        else line_held = 1'b1;
      end
    end
    for (i = 0; i < CO_SLOTS; i = i + 1) begin
      if (co_hold_valid[i] && (co_hold_line[i*BL2_LINE_W+:BL2_LINE_W] == res_line)) home_owes = 1'b1;
    end
  end

  // Priority is FV first, then the lower die.
  wire mine_first = (hold_fv && !res_flags[RF_FV]) || ((hold_fv == res_flags[RF_FV]) && (die_id < res_die));

  reg [2:0] answer;
  reg need_trk;
  reg mark_lost;
  wire res_cx = (pipe_res_state == DS_IM_CX) || (pipe_res_state == DS_IM_CX_CH) ||
      (pipe_res_state == DS_IM_CX_LC);
  wire res_im = res_cx || (pipe_res_state == DS_IM_RO) || (pipe_res_state == DS_IM_RO_CH) ||
      (pipe_res_state == DS_IM_MC_RO) || (pipe_res_state == DS_IM_MC_RO_CH) ||
      (pipe_res_state == DS_IM_EX) || (pipe_res_state == DS_IM_EX_CH);
  wire res_ch = (pipe_res_state == DS_IM_RO_CH) || (pipe_res_state == DS_IM_MC_RO_CH) ||
      (pipe_res_state == DS_IM_EX_CH) || (pipe_res_state == DS_IM_CX_CH) ||
      (pipe_res_state == DS_IM_CX_LC);
  wire res_any_vec = (pipe_res_vec != {CORES{1'b0}});
  wire res_miss = (pipe_res_code == RC_MISS) ||
      ((pipe_res_code == RC_CONFLICT) && (pipe_res_state == DS_INV));

  // What the pass found, which is what a tracker taken for it loads. None of it depends on the
  // conflict rules, so the tracker fields are formed beside them and only the take waits.
  always @* begin
    role = ROLE_HOME;
    xi_vec = {CORES{1'b0}};
    xi_kind = XI_INV;
    found_flags = {RF_W{1'b0}};
    if (!res_miss && (pipe_res_state == DS_MC_RO)) begin
      // An exclusive request takes every read-only copy away.
      if (res_excl) begin
        role = ROLE_RO;
        xi_vec = pipe_res_vec;
      end
    end else if (!res_miss && res_im) begin
      role = ROLE_IM;
      // An owner may store until it acknowledges the XI, so an IM_CX answer carries CH.
      found_flags[RF_CH] = res_ch || res_cx;
      if (res_excl && res_any_vec) begin
        xi_vec = pipe_res_vec;
      end else if (res_cx && (res_cmd != FC_IO_READ)) begin
        // A CEX on an LC owner takes the line away, any other core read demotes the owner.
        // A DMA read allocates nothing, so it leaves the owner alone.
        xi_vec = pipe_res_vec;
        if ((res_cmd == FC_READ_CEX) && (pipe_res_state == DS_IM_CX_LC)) begin
          found_flags[RF_LC] = 1'b1;
        end else begin
          xi_kind = XI_DEMOTE;
        end
      end
    end
  end

  reg [RF_W-1:0] presp_flags;

  always @* begin
    answer = PR_IM_REJ;
    need_trk = 1'b0;
    mark_lost = 1'b0;
    presp_flags = {RF_W{1'b0}};
    // A local requester in broadcast is active in the pipeline compare, so a conflict that comes
    // with an open hold on the line is taken to be that requester's, and rule 3 decides.
    if (line_held || hold_owned || (hold_open && mine_first) ||
        ((pipe_res_code == RC_CONFLICT) && !hold_open)) begin
      answer = PR_IM_REJ;
    end else if (pipe_res_home_local && home_owes && !hold_open) begin
      answer = PR_MM_REJ;
    end else begin
      mark_lost = hold_open;
      presp_flags = found_flags;
      if (res_miss) begin
        answer = PR_MISS;
        need_trk = pipe_res_home_local;
      end else if ((pipe_res_state == DS_MC_RO) && !res_excl) begin
        answer = PR_RO_HIT;
        need_trk = pipe_res_home_local;
      end else if (pipe_res_state == DS_MC_RO) begin
        answer = res_any_vec ? PR_RO_HIT_XI : PR_RO_HIT;
        need_trk = 1'b1;
      end else if (res_im) begin
        need_trk = 1'b1;
        answer = (xi_vec != {CORES{1'b0}}) ? PR_IM_HIT_XI : PR_IM_HIT;
      end else begin
        // an I/O lock
        answer = PR_IM_REJ;
      end
      if (need_trk && ((t_free & t_allowed) == {SNP_TRK{1'b0}})) begin
        answer = PR_IM_REJ;
        need_trk = 1'b0;
      end
    end
  end

  assign take_trk = res_queue && need_trk && res_up;

  always @* begin
    presp_payload = {R2_PAY_W{1'b0}};
    presp_payload[B2_RTAG_LSB+:FB_RTAG_W] = res_rtag;
    presp_payload[B2_SEQ_LSB+:FB_SEQ_W] = res_seq;
    presp_payload[B2_ADR_LSB+:FB_LOW_ADR_W] = res_line[FB_LOW_ADR_W-1:0];
    presp_payload[B2_SRC_LSB+:2] = die_id;
    presp_payload[B2_CODE_LSB+:4] = {1'b0, answer};
    presp_payload[B2_FLAG_LSB+:RF_W] = presp_flags;
    presp_payload[B2_FLAG_LSB+3] = !need_trk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsnp_lost_valid <= 1'b0;
      fsnp_lost_trk <= {BL2_TRK_ID_W{1'b0}};
    end else begin
      fsnp_lost_valid <= res_queue && mark_lost && res_up;
      fsnp_lost_trk <= hold_trk;
    end
  end

  // ARRAYS FROM THE OTHER PARTS
  generate
    for (gf = 0; gf < SNP_TRK; gf = gf + 1) begin : g_flat_snp_trk
      assign tst_q[gf] = tst_all[gf*4+:4];
      assign t_role_q[gf] = t_role_all[gf*2+:2];
      assign t_line_q[gf] = t_line_all[gf*BL2_LINE_W+:BL2_LINE_W];
    end
  endgenerate

endmodule
