// P0 pass arbiter with set, directory bank, data bank, port and egress slot holds
module bl2_pipe_arb #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer SLICES = 4,
    parameter integer EGR_SLOTS = 2,
    parameter integer LFC_TRK = 48
) (
    clk,
    rst_n,
    dir_init_done,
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
    cif_st_valid,
    cif_st_core,
    cif_st_cmd,
    cif_st_tag,
    cif_st_line,
    cif_st_half,
    lfc_fill_hold,
    lfc_fill_line,
    install_ok,
    pipe_st_pop,
    io_pass_valid,
    io_pass_trk,
    io_pass_type,
    io_pass_line,
    io_pass_xi_vec,
    io_pass_way,
    io_pass_merge,
    io_pass_win,
    io_pass_owned,
    ras_rsv_ways,
    pipe_io_ready,
    fsnp_pass_valid,
    fsnp_pass_trk,
    fsnp_pass_type,
    fsnp_pass_line,
    fsnp_pass_way,
    fsnp_pass_xi_vec,
    fsnp_pass_xi_kind,
    fsnp_pass_status,
    pipe_snp_ready,
    fsnp_cin_valid,
    fsnp_cin_trk,
    fsnp_cin_line,
    fsnp_cin_writeback,
    pipe_cin_ready,
    ras_mnt_valid,
    ras_mnt_type,
    ras_mnt_line,
    ras_mnt_way,
    ras_mnt_status,
    ras_mnt_xi_vec,
    ras_mnt_quiet,
    ras_scrub_gap,
    pipe_mnt_ready,
    home_co_free,
    stage_valid,
    stage_pass,
    late_valid,
    late_pass,
    refund_valid,
    refund_core,
    cif_rsp_free,
    grant_valid,
    grant_pass,
    direct_valid,
    direct_pass
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_pass.vh"
  `include "bl2_pipe_fields.vh"

  // SIZES
  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer DATA_BANKS = (SETS >= 8) ? 8 : SETS;
  localparam integer DIR_BANKS = (SETS >= 4) ? 4 : SETS;
  localparam integer DATA_BANK_LAST = DATA_BANKS - 1;
  localparam integer DIR_BANK_LAST = DIR_BANKS - 1;
  localparam [2:0] DATA_BANK_MASK = DATA_BANK_LAST[2:0];
  localparam [1:0] DIR_BANK_MASK = DIR_BANK_LAST[1:0];
  localparam integer CNT_W = $clog2(EGR_SLOTS + 1);
  localparam integer LAST_WAY = WAYS - 1;
  localparam [3:0] SCRUB_LAST_WAY = LAST_WAY[3:0];
  localparam integer STAGES = 4;  // P1 to P4 seen by the holds
  localparam integer CANDS = PC_NUM;

  input wire clk;
  input wire rst_n;
  input wire dir_init_done;
  input wire lfc_new_valid;
  input wire [5:0] lfc_new_trk;
  input wire [3:0] lfc_new_cmd;
  input wire [3:0] lfc_new_core;
  input wire [5:0] lfc_new_tag;
  input wire [41:0] lfc_new_line;
  output wire pipe_new_ready;
  input wire lfc_rep_valid;
  input wire [5:0] lfc_rep_trk;
  input wire [3:0] lfc_rep_type;
  input wire [3:0] lfc_rep_cmd;
  input wire [3:0] lfc_rep_core;
  input wire [5:0] lfc_rep_tag;
  input wire [41:0] lfc_rep_line;
  input wire [3:0] lfc_rep_way;
  input wire [CORES-1:0] lfc_rep_xi_vec;
  input wire lfc_rep_xi_kind;
  input wire lfc_rep_poison;
  input wire [2:0] lfc_rep_status;
  input wire lfc_rep_vic_rd;  // fill books the victim read
  input wire lfc_rep_entry;  // fill writes the entry only, its data follows by a bank write
  output wire pipe_rep_ready;
  input wire cif_st_valid;
  input wire [3:0] cif_st_core;
  input wire [3:0] cif_st_cmd;
  input wire [5:0] cif_st_tag;
  input wire [41:0] cif_st_line;
  input wire cif_st_half;
  input wire [LFC_TRK-1:0] lfc_fill_hold;  // entry written, bank write still to come
  input wire [LFC_TRK*42-1:0] lfc_fill_line;
  input wire install_ok;  // lookups may write their entry and take a cast-out
  output wire pipe_st_pop;
  input wire io_pass_valid;
  input wire [2:0] io_pass_trk;
  input wire [3:0] io_pass_type;
  input wire [41:0] io_pass_line;
  input wire [CORES-1:0] io_pass_xi_vec;
  input wire [3:0] io_pass_way;
  input wire io_pass_merge;
  input wire io_pass_win;  // window access, the line field holds the window line index
  input wire io_pass_owned;  // write whose FC_IO_WRITE combine gave it the line
  input wire [15:0] ras_rsv_ways;
  output wire pipe_io_ready;
  input wire fsnp_pass_valid;
  input wire [5:0] fsnp_pass_trk;
  input wire [3:0] fsnp_pass_type;
  input wire [41:0] fsnp_pass_line;
  input wire [3:0] fsnp_pass_way;
  input wire [CORES-1:0] fsnp_pass_xi_vec;
  input wire fsnp_pass_xi_kind;
  input wire [2:0] fsnp_pass_status;
  output wire pipe_snp_ready;
  input wire fsnp_cin_valid;
  input wire [5:0] fsnp_cin_trk;
  input wire [41:0] fsnp_cin_line;
  input wire fsnp_cin_writeback;
  output wire pipe_cin_ready;
  input wire ras_mnt_valid;
  input wire [3:0] ras_mnt_type;
  input wire [41:0] ras_mnt_line;
  input wire [3:0] ras_mnt_way;
  input wire [2:0] ras_mnt_status;  // target state kind of a delete pass
  input wire [CORES-1:0] ras_mnt_xi_vec;  // cores whose XIs a delete pass writes back
  input wire ras_mnt_quiet;  // poison write-back scrub, logs nothing
  input wire [15:0] ras_scrub_gap;
  output wire pipe_mnt_ready;
  input wire home_co_free;
  input wire [STAGES:1] stage_valid;
  input wire [STAGES*PASS_W-1:0] stage_pass;  // P1 in the low record
  input wire [2:1] late_valid;  // P5 and P6
  input wire [2*PASS_W-1:0] late_pass;  // P5 in the low record
  input wire refund_valid;
  input wire [3:0] refund_core;
  input wire [CORES-1:0] cif_rsp_free;
  output wire grant_valid;
  output reg [PASS_W-1:0] grant_pass;
  output wire direct_valid;  // snoop tracker read enters at P4 in the next cycle
  output wire [PASS_W-1:0] direct_pass;

  // SET AND BANK OF A LINE
  // Address helpers take whole lines and keep only their set or tag bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SET_W-1:0] set_of;
    input [41:0] line;
    begin
      set_of = (SETS > 1) ? line[SLICE_BITS+:SET_W] : {SET_W{1'b0}};
    end
  endfunction

  function automatic [2:0] data_bank_of;
    input [SET_W-1:0] set;
    reg [SET_W+2:0] wide;
    begin
      wide = {3'b000, set};
      data_bank_of = wide[2:0] & DATA_BANK_MASK;
    end
  endfunction

  function automatic [1:0] dir_bank_of;
    input [SET_W-1:0] set;
    reg [SET_W+1:0] wide;
    begin
      wide = {2'b00, set};
      dir_bank_of = wide[1:0] & DIR_BANK_MASK;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PATROL SCRUB
  // A scrub pass is offered once the gap register's count of cycles has passed since the last
  // one, while no maintenance request waits. The walk visits every way of every set. The count
  // runs up and is compared with the register, so that a new gap applies at once, and a gap of
  // zero stops the walk.
  reg [15:0] scrub_wait;
  reg [SET_W-1:0] scrub_set;
  reg [3:0] scrub_way;
  wire scrub_due = (ras_scrub_gap != 16'd0) && (scrub_wait >= ras_scrub_gap);
  wire scrub_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait <= 16'd0;
      scrub_set  <= {SET_W{1'b0}};
      scrub_way  <= 4'd0;
    end else if (scrub_taken) begin
      scrub_wait <= 16'd1;
      if (scrub_way == SCRUB_LAST_WAY) begin
        scrub_way <= 4'd0;
        scrub_set <= (SETS > 1) ? (scrub_set + 1'b1) : {SET_W{1'b0}};
      end else begin
        scrub_way <= scrub_way + 1'b1;
      end
    end else if (scrub_wait != 16'hFFFF) begin
      scrub_wait <= scrub_wait + 1'b1;
    end
  end

  // WINDOW WAY
  // Window line n sits in the n[17:14]-th way named in RSV_WAYS, counted from way 0. The line
  // index carries the set in the bits a line address uses, so the holds below apply unchanged.
  wire [3:0] win_rank = io_pass_line[SLICE_BITS+SET_BITS+:4];
  reg [3:0] win_way;
  reg win_found;
  reg [4:0] win_seen;
  integer win_scan;

  always @* begin
    win_way = 4'd0;
    win_found = 1'b0;
    win_seen = 5'd0;
    for (win_scan = 0; win_scan < 16; win_scan = win_scan + 1) begin
      if (ras_rsv_ways[win_scan]) begin
        if (win_seen == {1'b0, win_rank}) begin
          win_way = win_scan[3:0];
          win_found = 1'b1;
        end
        win_seen = win_seen + 1'b1;
      end
    end
  end

  // CANDIDATE RECORDS
  reg [PASS_W-1:0] cand[0:CANDS-1];
  reg [CANDS-1:0] cand_valid;
  reg [CANDS-1:0] cand_full_check;  // re-pass that must never meet a busy port at P3
  reg [CANDS-1:0] cand_fill;
  reg [PASS_W-1:0] scrub_rec;
  reg [CANDS-1:0] cand_port;  // checks the response port at P0
  reg [3:0] store_type;
  reg respond_two;

  always @* begin
    case (cif_st_cmd)
      CMD_STORE: store_type = PT_STORE;
      CMD_DEMOTE: store_type = PT_DEMOTE;
      CMD_UNTOUCH: store_type = PT_UNTOUCH;
      default: store_type = 4'hf;
    endcase
    respond_two = (lfc_rep_status == ST_GRANT_RO) || (lfc_rep_status == ST_GRANT_EX) ||
                  (lfc_rep_status == ST_POISON);
  end

  always @* begin
    cand[PC_NEW] = {PASS_W{1'b0}};
    cand[PC_NEW][PF_CLASS+:3] = PC_NEW;
    cand[PC_NEW][PF_TRK+:6] = lfc_new_trk;
    cand[PC_NEW][PF_TYPE+:4] = PT_FETCH;
    cand[PC_NEW][PF_CMD+:4] = lfc_new_cmd;
    cand[PC_NEW][PF_CORE+:4] = lfc_new_core;
    cand[PC_NEW][PF_TAG+:6] = lfc_new_tag;
    cand[PC_NEW][PF_LINE+:42] = lfc_new_line;
    cand[PC_NEW][PF_BANK_MASK+:4] = 4'b0011;
    cand[PC_NEW][PF_NEW_POT] = 1'b1;
    cand[PC_NEW][PF_SPENT] = 1'b1;

    cand[PC_STORE] = {PASS_W{1'b0}};
    cand[PC_STORE][PF_CLASS+:3] = PC_STORE;
    cand[PC_STORE][PF_TYPE+:4] = store_type;
    cand[PC_STORE][PF_CMD+:4] = cif_st_cmd;
    cand[PC_STORE][PF_CORE+:4] = cif_st_core;
    cand[PC_STORE][PF_TAG+:6] = cif_st_tag;
    cand[PC_STORE][PF_LINE+:42] = cif_st_line;
    cand[PC_STORE][PF_HALF] = cif_st_half;
    cand[PC_STORE][PF_BANK_MASK+:4] = (store_type == PT_STORE) ? 4'b0101 : 4'b0000;
    cand[PC_STORE][PF_CLAIM+:3] = 3'b100;
    cand[PC_STORE][PF_SPENT] = 1'b1;

    cand[PC_REPASS] = {PASS_W{1'b0}};
    cand[PC_REPASS][PF_CLASS+:3] = PC_REPASS;
    cand[PC_REPASS][PF_TRK+:6] = lfc_rep_trk;
    cand[PC_REPASS][PF_TYPE+:4] = lfc_rep_type;
    cand[PC_REPASS][PF_CMD+:4] = lfc_rep_cmd;
    cand[PC_REPASS][PF_CORE+:4] = lfc_rep_core;
    cand[PC_REPASS][PF_TAG+:6] = lfc_rep_tag;
    cand[PC_REPASS][PF_LINE+:42] = lfc_rep_line;
    cand[PC_REPASS][PF_WAY+:4] = lfc_rep_way;
    cand[PC_REPASS][PF_XI_KIND] = lfc_rep_xi_kind;
    cand[PC_REPASS][PF_POISON] = lfc_rep_poison;
    cand[PC_REPASS][PF_STATUS+:3] = lfc_rep_status;
    cand[PC_REPASS][PF_XI_VEC+:CORES] = lfc_rep_xi_vec;
    case (lfc_rep_type)
      PT_FETCH, PT_FINISH: begin
        cand[PC_REPASS][PF_BANK_MASK+:4] = 4'b0011;
        cand[PC_REPASS][PF_CLAIM+:3] = 3'b011;
        cand[PC_REPASS][PF_SPENT] = 1'b1;
      end
      PT_FILL: begin
        cand[PC_REPASS][PF_BANK_MASK+:4] = lfc_rep_vic_rd ? 4'b1111 : 4'b1100;
        cand[PC_REPASS][PF_TB] = 1'b1;
        // the bank write of an installed line answers no core
        if (lfc_rep_status != FK_WRITE) begin
          cand[PC_REPASS][PF_CLAIM+:3] = 3'b011;
          cand[PC_REPASS][PF_SPENT] = 1'b1;
        end
        // An entry pass reads at most its victim. The core's data goes from the receive path.
        if (lfc_rep_entry) begin
          cand[PC_REPASS][PF_BANK_MASK+:4] = lfc_rep_vic_rd ? 4'b0011 : 4'b0000;
          cand[PC_REPASS][PF_TB] = 1'b0;
          cand[PC_REPASS][PF_CLAIM+:3] = 3'b000;
          cand[PC_REPASS][PF_SPENT] = 1'b0;
          cand[PC_REPASS][PF_ENTRY] = 1'b1;
        end
      end
      PT_RESPOND: begin
        cand[PC_REPASS][PF_CLAIM+:3] = respond_two ? 3'b011 : 3'b001;
        cand[PC_REPASS][PF_TB] = respond_two;
        cand[PC_REPASS][PF_SPENT] = 1'b1;
      end
      default: begin
      end
    endcase

    cand[PC_IO] = {PASS_W{1'b0}};
    cand[PC_IO][PF_CLASS+:3] = PC_IO;
    cand[PC_IO][PF_TRK+:6] = {3'b000, io_pass_trk};
    cand[PC_IO][PF_TYPE+:4] = io_pass_type;
    cand[PC_IO][PF_LINE+:42] = io_pass_line;
    cand[PC_IO][PF_XI_VEC+:CORES] = io_pass_xi_vec;
    cand[PC_IO][PF_WAY+:4] = io_pass_win ? win_way : io_pass_way;
    cand[PC_IO][PF_STATUS] = io_pass_win;
    cand[PC_IO][PF_STATUS+1] = io_pass_win && !win_found;
    cand[PC_IO][PF_STATUS+2] = io_pass_owned;
    case (io_pass_type)
      PT_IO_READ: begin
        cand[PC_IO][PF_BANK_MASK+:4] = 4'b0011;
        cand[PC_IO][PF_DAT] = 1'b1;
      end
      // A write with strobe holes books the read slots too, and that booking marks the merge.
      PT_IO_WRITE, PT_FINISH: begin
        cand[PC_IO][PF_BANK_MASK+:4] = io_pass_merge ? 4'b1111 : 4'b1100;
        cand[PC_IO][PF_TB] = 1'b1;
        cand[PC_IO][PF_DAT] = io_pass_merge;
      end
      PT_FILL: begin
        cand[PC_IO][PF_BANK_MASK+:4] = 4'b1111;
        cand[PC_IO][PF_TB] = 1'b1;
      end
      default: begin
      end
    endcase

    cand[PC_SNOOP] = {PASS_W{1'b0}};
    cand[PC_SNOOP][PF_CLASS+:3] = PC_SNOOP;
    cand[PC_SNOOP][PF_TRK+:6] = fsnp_pass_trk;
    cand[PC_SNOOP][PF_TYPE+:4] = fsnp_pass_type;
    cand[PC_SNOOP][PF_LINE+:42] = fsnp_pass_line;
    cand[PC_SNOOP][PF_WAY+:4] = fsnp_pass_way;
    cand[PC_SNOOP][PF_XI_VEC+:CORES] = fsnp_pass_xi_vec;
    cand[PC_SNOOP][PF_XI_KIND] = fsnp_pass_xi_kind;
    cand[PC_SNOOP][PF_STATUS+:3] = fsnp_pass_status;
    // A snoop lookup books the bank as a core lookup does, so that an IM hit reads its data in
    // the same pass. A snoop tracker that holds its line and way reads both beats with no lookup.
    if ((fsnp_pass_type == PT_SNOOP) || (fsnp_pass_type == PT_DIRECT_RD)) begin
      cand[PC_SNOOP][PF_BANK_MASK+:4] = 4'b0011;
      cand[PC_SNOOP][PF_DAT] = 1'b1;
    end

    cand[PC_CO] = {PASS_W{1'b0}};
    cand[PC_CO][PF_CLASS+:3] = PC_CO;
    cand[PC_CO][PF_TRK+:6] = fsnp_cin_trk;
    cand[PC_CO][PF_TYPE+:4] = fsnp_cin_writeback ? PT_CO_MEMORY : PT_CO_INSTALL;
    cand[PC_CO][PF_LINE+:42] = fsnp_cin_line;
    cand[PC_CO][PF_BANK_MASK+:4] = 4'b1100;
    cand[PC_CO][PF_TB] = 1'b1;

    cand[PC_MAINT] = {PASS_W{1'b0}};
    cand[PC_MAINT][PF_CLASS+:3] = PC_MAINT;
    cand[PC_MAINT][PF_TRK+:6] = (ras_mnt_type == PT_SCRUB) ? MT_PWB : MT_DELETE;
    cand[PC_MAINT][PF_TYPE+:4] = ras_mnt_type;
    cand[PC_MAINT][PF_LINE+:42] = ras_mnt_line;
    cand[PC_MAINT][PF_WAY+:4] = ras_mnt_way;
    cand[PC_MAINT][PF_STATUS+:3] = ras_mnt_status;
    cand[PC_MAINT][PF_XI_VEC+:CORES] = ras_mnt_xi_vec;
    cand[PC_MAINT][PF_POISON] = ras_mnt_quiet;
    // A delete reads both beats for a possible cast-out, and a write-back scrub also writes them.
    if (ras_mnt_type == PT_DELETE) cand[PC_MAINT][PF_BANK_MASK+:4] = 4'b0011;
    else if (ras_mnt_type == PT_SCRUB) cand[PC_MAINT][PF_BANK_MASK+:4] = 4'b1111;

    scrub_rec = {PASS_W{1'b0}};
    scrub_rec[PF_CLASS+:3] = PC_MAINT;
    scrub_rec[PF_TRK+:6] = MT_SCRUB;
    scrub_rec[PF_TYPE+:4] = PT_SCRUB;
    scrub_rec[PF_LINE+:42] = {{(42 - SET_W) {1'b0}}, scrub_set} << SLICE_BITS;
    scrub_rec[PF_WAY+:4] = scrub_way;
    scrub_rec[PF_BANK_MASK+:4] = 4'b1111;

    cand_valid = {
      ras_mnt_valid,
      fsnp_cin_valid,
      io_pass_valid,
      fsnp_pass_valid,
      lfc_rep_valid,
      cif_st_valid,
      lfc_new_valid
    };
    cand_full_check = {CANDS{1'b0}};
    cand_full_check[PC_REPASS] = (lfc_rep_type == PT_FETCH) || (lfc_rep_type == PT_FINISH);
    cand_port = {CANDS{1'b1}};
    cand_port[PC_NEW] = 1'b0;
    cand_fill = {CANDS{1'b0}};
    cand_fill[PC_REPASS] = (lfc_rep_type == PT_FILL) && (lfc_rep_status != FK_WRITE);
    cand_fill[PC_IO] = (io_pass_type == PT_FILL);
    cand_fill[PC_MAINT] = (ras_mnt_type == PT_DELETE);
  end

  // EGRESS SLOTS
  reg [CNT_W-1:0] egr_slots[0:CORES-1];
  wire [CANDS-1:0] grant;
  wire [PASS_W-1:0] granted = grant_pass;
  wire spend = grant_valid && granted[PF_SPENT];
  wire [3:0] spend_core = granted[PF_CORE+:4];

  // Slot counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CORES*4-1:0] slot_counts;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_egr
      wire take = spend && (spend_core == core);
      wire give = refund_valid && (refund_core == core);
      wire back = cif_rsp_free[core];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) egr_slots[core] <= EGR_SLOTS[CNT_W-1:0];
        else
          egr_slots[core] <= egr_slots[core] - {{(CNT_W - 1) {1'b0}}, take} +
                                {{(CNT_W - 1) {1'b0}}, give} + {{(CNT_W - 1) {1'b0}}, back};
      end

      assign slot_counts[core*4+:4] = {{(4 - CNT_W) {1'b0}}, egr_slots[core]};
    end
  endgenerate

  // HOLDS
  reg [15:0] slot_free;
  integer pick_core;
  integer index;

  always @* begin
    slot_free = 16'd0;
    for (pick_core = 0; pick_core < CORES; pick_core = pick_core + 1) begin
      slot_free[pick_core] = (egr_slots[pick_core] != {CNT_W{1'b0}});
    end
  end

  // Each of the two functions reads only a few fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_write;
    input [PASS_W-1:0] rec;
    begin
      bank_write = (rec[PF_CLASS+:3] == PC_REPASS) && (rec[PF_TYPE+:4] == PT_FILL) &&
          (rec[PF_STATUS+:3] == FK_WRITE);
    end
  endfunction

  // Fills other than a bank write, and deletes, may send a victim on the cast-out port.
  function automatic may_cast_out;
    input [PASS_W-1:0] rec;
    begin
      may_cast_out = ((rec[PF_TYPE+:4] == PT_FILL) && !bank_write(rec)) || (rec[PF_TYPE+:4] == PT_DELETE);
    end
  endfunction

  // Core lookups, stores and tracker passes name their real line. Scrub, delete and the other
  // classes keep the set hold against a bank write, because some of them address a way.
  function automatic core_pass;
    input [PASS_W-1:0] rec;
    begin
      core_pass = (rec[PF_CLASS+:3] == PC_NEW) || (rec[PF_CLASS+:3] == PC_STORE) ||
          (rec[PF_CLASS+:3] == PC_REPASS);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every signal the check reads comes in as an argument, so that @* sees it.
  function automatic held;
    input [PASS_W-1:0] rec;
    input port_check;  // books the response port at P0
    input full_check;  // also against the first passes in P1 and P2
    input fill;
    input [STAGES:1] live;
    input [STAGES*PASS_W-1:0] flight;
    input [15:0] slots;
    input co_free;
    reg [SET_W-1:0] rec_set;
    reg [SET_W-1:0] flight_set;
    reg [PASS_W-1:0] flight_rec;
    reg [2:0] other;
    reg same_bank;
    reg slot_clash;
    integer k;
    begin
      rec_set = set_of(rec[PF_LINE+:42]);
      held = 1'b0;
      for (k = 1; k <= STAGES; k = k + 1) begin
        flight_rec = flight[(k-1)*PASS_W+:PASS_W];
        flight_set = set_of(flight_rec[PF_LINE+:42]);

        // Older pass on the set. A merge writes its beat at P7, and a later pass to the set
        // reads the bank no earlier than five cycles after its own grant, so the hold through
        // P4 also covers the merge. The bank write of an installed line touches no directory
        // entry, so it is ordered only against passes on its own line, whose reads must come
        // after its writes at P7 and P8.
        if ((bank_write(rec) && core_pass(flight_rec)) || (bank_write(flight_rec) && core_pass(rec))) begin
          if (live[k] && (k <= 3) && (flight_rec[PF_LINE+:42] == rec[PF_LINE+:42])) held = 1'b1;
        end else if (live[k] && (flight_set == rec_set)) begin
          held = 1'b1;
        end

        // P1 read meets the P4 write of the pass now in P3
        if ((k == 3) && live[k] && !bank_write(flight_rec) &&
            (dir_bank_of(flight_set) == dir_bank_of(rec_set)))
          held = 1'b1;

        // data bank slots
        same_bank  = (data_bank_of(flight_set) == data_bank_of(rec_set));
        slot_clash = ((rec[PF_BANK_MASK+:4] & (flight_rec[PF_BANK_MASK+:4] >> k)) != 4'b0000);
        if ((k <= 3) && live[k] && same_bank && slot_clash) held = 1'b1;

        // response port, not checked by first passes, which yield at P3 instead
        other = flight_rec[PF_CLAIM+:3];
        if (full_check && flight_rec[PF_NEW_POT]) other = other | 3'b011;
        if (port_check && (k <= 2) && live[k] && ((rec[PF_CLAIM+:3] & (other >> k)) != 3'b000))
          held = 1'b1;

        // tracker buffer read port and tracker data port
        if ((k == 1) && live[k] && rec[PF_TB] && flight_rec[PF_TB]) held = 1'b1;
        if ((k == 1) && live[k] && rec[PF_DAT] && flight_rec[PF_DAT]) held = 1'b1;

        // An entry pass has no tracker buffer read, so the buffer port no longer keeps two fills
        // a cycle apart, and both would drive the cast-out port at P6 and P7.
        if ((k == 1) && live[k] && fill && may_cast_out(flight_rec)) held = 1'b1;
      end

      // egress slot and cast-out tracker
      if (rec[PF_SPENT] && !slots[rec[PF_CORE+:4]]) held = 1'b1;
      if (fill && !co_free) held = 1'b1;
    end
  endfunction

  // DIRECT BANK READ
  // A snoop tracker that holds its line and way reads it after its acknowledgments by entering at
  // P4 in the next cycle, with no lookup, when P3 is empty and its two bank cycles and the tracker
  // data port are free. A pass at Pk books the bank at P4 plus each set bit of its mask, so it
  // meets the read's P4 and P5 through bits k-3 and k-2. Otherwise the read takes its turn at P0.
  // A pass to the same set is not granted beside it, which keeps the set apart from P1 to P4.
  wire [PASS_W-1:0] direct_rec = cand[PC_SNOOP];
  wire [SET_W-1:0] direct_set = set_of(direct_rec[PF_LINE+:42]);
  wire [6:1] flight_valid = {late_valid, stage_valid};
  wire [6*PASS_W-1:0] flight_pass = {late_pass, stage_pass};
  reg direct_clash;
  reg [PASS_W-1:0] direct_flight;
  reg [3:0] direct_window;
  integer direct_k;

  always @* begin
    direct_clash = stage_valid[3];
    for (direct_k = 2; direct_k <= 6; direct_k = direct_k + 1) begin
      direct_flight = flight_pass[(direct_k-1)*PASS_W+:PASS_W];
      case (direct_k)
        2: direct_window = 4'b0001;
        4: direct_window = 4'b0110;
        5: direct_window = 4'b1100;
        6: direct_window = 4'b1000;
        default: direct_window = 4'b0011;
      endcase
      if (flight_valid[direct_k] && ((direct_flight[PF_BANK_MASK+:4] & direct_window) != 4'b0000) &&
          (data_bank_of(set_of(direct_flight[PF_LINE+:42])) == data_bank_of(direct_set)))
        direct_clash = 1'b1;
      // tracker data port at P6 and P7
      if (((direct_k == 2) || (direct_k == 4)) && flight_valid[direct_k] && direct_flight[PF_DAT])
        direct_clash = 1'b1;
    end
  end

  assign direct_valid = fsnp_pass_valid && (fsnp_pass_type == PT_DIRECT_RD) && dir_init_done && !direct_clash;
  assign direct_pass = direct_rec;

  // A STORE waits while its line has an entry written ahead of its bank write, because the new
  // owner may store as soon as its data is out, and the bank write would otherwise land over the
  // merge. DEMOTE and UNTOUCH touch no bank and pass in their turn, so that one sent beside the
  // core's own fetch still finds that fetch's tracker.
  reg store_fill_hold;
  integer fill_scan;

  always @* begin
    store_fill_hold = 1'b0;
    for (fill_scan = 0; fill_scan < LFC_TRK; fill_scan = fill_scan + 1) begin
      if (lfc_fill_hold[fill_scan] && (lfc_fill_line[fill_scan*42+:42] == cif_st_line))
        store_fill_hold = 1'b1;
    end
  end

  // Lookups that may write their entry are granted at least two cycles apart, because each may
  // send a changed victim on the cast-out port at P6 and P7.
  wire lookup_gap = install_ok && stage_valid[1] && (stage_pass[PF_TYPE+:4] == PT_FETCH);

  // The scrub has its own hold check, so that the maintenance request never waits on a mux.
  reg [CANDS-1:0] eligible;
  reg scrub_ok;

  always @* begin
    for (index = 0; index < CANDS; index = index + 1) begin
      eligible[index] = cand_valid[index] && dir_init_done && !held(
        cand[index],
        cand_port[index],
        cand_full_check[index],
        cand_fill[index],
        stage_valid,
        stage_pass,
        slot_free,
        home_co_free
      );
    end
    scrub_ok = scrub_due && dir_init_done &&
        !held(scrub_rec, 1'b0, 1'b0, 1'b0, stage_valid, stage_pass, slot_free, home_co_free);
    if (!ras_mnt_valid) eligible[PC_MAINT] = scrub_ok;
    if (direct_valid) begin
      eligible[PC_SNOOP] = 1'b0;
      for (index = 0; index < CANDS; index = index + 1) begin
        if (set_of(cand[index][PF_LINE+:42]) == direct_set) eligible[index] = 1'b0;
      end
      if (!ras_mnt_valid && (set_of(scrub_rec[PF_LINE+:42]) == direct_set)) eligible[PC_MAINT] = 1'b0;
    end
    if (store_fill_hold && (store_type == PT_STORE)) eligible[PC_STORE] = 1'b0;
    if (lookup_gap) begin
      eligible[PC_NEW] = 1'b0;
      if (lfc_rep_type == PT_FETCH) eligible[PC_REPASS] = 1'b0;
    end
  end

  // WAITING CLASSES
  // A class that is not held but loses the grant waits until granted or no longer requesting,
  // and waiting classes go oldest first ahead of the round robin. Only classes that waited before
  // it can then pass it, once each, so no pattern of holds can starve it.
  wire [CANDS-1:0] class_req = cand_valid | ({{(CANDS - 1) {1'b0}}, scrub_due} << PC_MAINT);
  wire [CANDS-1:0] direct_served = {{(CANDS - 1) {1'b0}}, direct_valid} << PC_SNOOP;
  wire [CANDS-1:0] rr_grant;
  reg [CANDS-1:0] wait_q;
  reg [CANDS*CANDS-1:0] ahead_q;  // bit x*CANDS+y: class y waits ahead of class x
  reg [CANDS-1:0] wait_ready;
  reg [CANDS-1:0] older_ready;
  reg [CANDS-1:0] wait_grant;
  reg [CANDS-1:0] wait_next;
  reg [CANDS-1:0] wait_enter;
  integer row;
  integer order_row;
  integer order_col;

  always @* begin
    wait_ready = eligible & wait_q;
    for (row = 0; row < CANDS; row = row + 1) begin
      older_ready[row] = |(wait_ready & ahead_q[row*CANDS+:CANDS]);
    end
    wait_grant = wait_ready & ~older_ready;
    wait_next  = (wait_q | (eligible & ~grant)) & class_req & ~grant & ~direct_served;
    wait_enter = wait_next & ~wait_q;
  end

  wire rr_adv = (|eligible) && !(|wait_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= {CANDS{1'b0}};
      ahead_q <= {(CANDS * CANDS) {1'b0}};
    end else begin
      wait_q <= wait_next;
      for (order_row = 0; order_row < CANDS; order_row = order_row + 1) begin
        for (order_col = 0; order_col < CANDS; order_col = order_col + 1) begin
          if (wait_enter[order_row])
            ahead_q[order_row*CANDS+order_col] <= (wait_q[order_col] && wait_next[order_col]) ||
                (wait_enter[order_col] && (order_col < order_row));
          else if (wait_enter[order_col]) ahead_q[order_row*CANDS+order_col] <= 1'b0;
        end
      end
    end
  end

  // ROUND ROBIN OVER CLASSES
  // The pointer moves only when the round robin's own grant is taken.
  bl2_rr_arb #(
      .N(CANDS)
  ) u_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eligible),
      .adv  (rr_adv),
      .grant(rr_grant)
  );

  // The grant of the waiting order and the round robin above, read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CANDS-1:0] grant_ordered = (|wait_ready) ? wait_grant : rr_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // FLAT GRANT
  // The same grant in one AND-OR after eligibility, because eligibility comes late and the
  // grant leads to every pass source. A class is granted when it is eligible and no eligible
  // class that it yields to requests. Whom it yields to follows from registers alone: a waiting
  // class yields to the waiting classes ahead of it, and any other class yields to every waiting
  // class and to those the round robin puts first. The round robin's priority mask is kept here
  // too, updated as the round robin updates its own.
  reg [CANDS-1:0] rr_upper_q;
  reg [CANDS*CANDS-1:0] yield_to;  // bit x*CANDS+y: class x yields to class y
  reg [CANDS-1:0] grant_flat;
  integer yield_row;
  integer yield_col;

  always @* begin
    for (yield_row = 0; yield_row < CANDS; yield_row = yield_row + 1) begin
      for (yield_col = 0; yield_col < CANDS; yield_col = yield_col + 1) begin
        if (yield_col == yield_row) yield_to[yield_row*CANDS+yield_col] = 1'b0;
        else if (wait_q[yield_row])
          yield_to[yield_row*CANDS+yield_col] = wait_q[yield_col] &&
              ahead_q[yield_row*CANDS+yield_col];
        else if (rr_upper_q[yield_row])
          yield_to[yield_row*CANDS+yield_col] = wait_q[yield_col] ||
              ((yield_col < yield_row) && rr_upper_q[yield_col]);
        else
          yield_to[yield_row*CANDS+yield_col] = wait_q[yield_col] || rr_upper_q[yield_col] ||
              (yield_col < yield_row);
      end
      grant_flat[yield_row] = eligible[yield_row] &&
          !(|(eligible & yield_to[yield_row*CANDS+:CANDS]));
    end
  end

  // After a round-robin grant the classes above the granted one come first.
  reg [CANDS-1:0] rr_upper_next;
  integer upper_bit;
  integer below_bit;

  always @* begin
    for (upper_bit = 0; upper_bit < CANDS; upper_bit = upper_bit + 1) begin
      rr_upper_next[upper_bit] = 1'b0;
      for (below_bit = 0; below_bit < upper_bit; below_bit = below_bit + 1) begin
        rr_upper_next[upper_bit] = rr_upper_next[upper_bit] || grant_flat[below_bit];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_upper_q <= {CANDS{1'b1}};
    else if (rr_adv) rr_upper_q <= rr_upper_next;
  end

  assign grant = grant_flat;

  integer pick;

  always @* begin
    grant_pass = {PASS_W{1'b0}};
    for (pick = 0; pick < CANDS; pick = pick + 1) begin
      if (grant[pick]) grant_pass = grant_pass | cand[pick];
    end
    if (grant[PC_MAINT] && !ras_mnt_valid) grant_pass = scrub_rec;
  end

  assign grant_valid = |grant;
  assign pipe_new_ready = grant[PC_NEW];
  assign pipe_st_pop = grant[PC_STORE];
  assign pipe_rep_ready = grant[PC_REPASS];
  assign pipe_snp_ready = grant[PC_SNOOP] || direct_valid;
  assign pipe_io_ready = grant[PC_IO];
  assign pipe_cin_ready = grant[PC_CO];
  assign pipe_mnt_ready = grant[PC_MAINT] && ras_mnt_valid;
  assign scrub_taken = grant[PC_MAINT] && !ras_mnt_valid;

endmodule

