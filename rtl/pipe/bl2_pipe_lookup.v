// Slice pipeline directory stages from the P2 tag match to the P4 result registers
module bl2_pipe_lookup #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer SLICES = 4,
    parameter integer SLICE_ID = 0,
    parameter integer FABRIC = 1
) (
    clk,
    rst_n,
    die_id,
    ras_home_shift,
    ras_home_map,
    ras_rsv_ways,
    stage_valid,
    pass_p2,
    pass_p3,
    dir_rd_info,
    dir_rd_sbe,
    dir_rd_dbe,
    dir_rd_syndrome,
    plru_rd_bits,
    cmp_conflict_p2,
    cmp_own_fetch_p2,
    cmp_pinned_p2,
    cmp_snooped_p2,
    booked6,
    booked7_p4,
    install_ok,
    co_spare,
    co_take_p3,
    match,
    dec_way,
    dec_rsp_beats,
    dec_rsp_tb,
    dec_rsp_late,
    dec_rsp_status,
    dec_rd_line,
    dec_rd_half,
    dec_wr_tb,
    dec_wr_merge,
    dec_io_merge,
    dec_dat_out,
    dec_co_out,
    dec_scrub,
    vic_line,
    pipe_res_code,
    pipe_res_way,
    pipe_res_state,
    pipe_res_vec,
    pipe_res_xi_vec,
    pipe_res_xi_kind,
    pipe_res_vic_valid,
    pipe_res_vic_line,
    pipe_res_vic_way,
    pipe_res_vic_state,
    pipe_res_vic_vec,
    pipe_res_home_local,
    row_p4,
    dir_we_p4,
    plru_we_p4,
    plru_p4,
    co_release_p4,
    evt_p4,
    evt_code_p4,
    evt_syndrome_p4
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_pass.vh"
  `include "bl2_pipe_fields.vh"

  // SIZES
  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer TAG_W = BL2_LINE_W - SLICE_BITS - SET_BITS;
  localparam integer INFO_W = TAG_W + BL2_STATE_W + CORES;
  localparam integer ROW_INFO_W = WAYS * INFO_W;
  localparam integer TREE_W = WAYS - 1;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [1:0] die_id;
  input wire [5:0] ras_home_shift;
  input wire [7:0] ras_home_map;
  input wire [15:0] ras_rsv_ways;  // ways victim choice skips
  input wire [3:2] stage_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PASS_W-1:0] pass_p2;  // line and port claim only
  input wire [PASS_W-1:0] pass_p3;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ROW_INFO_W-1:0] dir_rd_info;
  input wire [WAYS-1:0] dir_rd_sbe;
  input wire [WAYS-1:0] dir_rd_dbe;
  input wire [WAYS*8-1:0] dir_rd_syndrome;
  input wire [TREE_W-1:0] plru_rd_bits;
  input wire cmp_conflict_p2;
  input wire cmp_own_fetch_p2;
  input wire [WAYS-1:0] cmp_pinned_p2;
  input wire [WAYS-1:0] cmp_snooped_p2;
  input wire booked6;  // response port offset 6 held by an older pass
  input wire booked7_p4;  // offset 7 held by the pass at P4
  input wire install_ok;  // misses go to no other die now
  input wire co_spare;
  output wire co_take_p3;  // cast-out tracker taken by a lookup at P3
  output reg [WAYS-1:0] match;
  output wire [3:0] dec_way;
  output wire [1:0] dec_rsp_beats;
  output wire dec_rsp_tb;
  output wire dec_rsp_late;
  output wire [2:0] dec_rsp_status;
  output wire dec_rd_line;
  output wire dec_rd_half;
  output wire dec_wr_tb;
  output wire dec_wr_merge;
  output wire dec_io_merge;
  output wire dec_dat_out;
  output wire dec_co_out;
  output wire dec_scrub;
  output wire [41:0] vic_line;
  output reg [3:0] pipe_res_code;
  output reg [3:0] pipe_res_way;
  output reg [3:0] pipe_res_state;
  output reg [CORES-1:0] pipe_res_vec;
  output reg [CORES-1:0] pipe_res_xi_vec;
  output reg pipe_res_xi_kind;
  output reg pipe_res_vic_valid;
  output reg [41:0] pipe_res_vic_line;
  output reg [3:0] pipe_res_vic_way;
  output reg [3:0] pipe_res_vic_state;
  output reg [CORES-1:0] pipe_res_vic_vec;
  output reg pipe_res_home_local;
  output reg [ROW_INFO_W-1:0] row_p4;
  output reg dir_we_p4;
  output reg plru_we_p4;
  output reg [TREE_W-1:0] plru_p4;
  output reg co_release_p4;
  output reg evt_p4;
  output reg [7:0] evt_code_p4;
  output reg [15:0] evt_syndrome_p4;

  // ADDRESS HELPERS
  // These take whole lines and keep only their set or tag bits, so unused-bit lint is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SET_W-1:0] set_of;
    input [41:0] line;
    begin
      set_of = (SETS > 1) ? line[SLICE_BITS+:SET_W] : {SET_W{1'b0}};
    end
  endfunction

  function [TAG_W-1:0] tag_of;
    input [41:0] line;
    begin
      tag_of = line[41-:TAG_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer SLICE_LOW = (SLICES > 1) ? (SLICE_ID % SLICES) : 0;
  localparam [41:0] SLICE_FIELD = {10'd0, SLICE_LOW[31:0]};

  function [41:0] line_of;
    input [TAG_W-1:0] tag;
    input [SET_W-1:0] set;
    reg [41:0] wide_set;
    begin
      wide_set = (SETS > 1) ? {{(42 - SET_W) {1'b0}}, set} : 42'd0;
      line_of = ({{(42 - TAG_W) {1'b0}}, tag} << (SLICE_BITS + SET_BITS)) | (wide_set << SLICE_BITS) |
                SLICE_FIELD;
    end
  endfunction

  // P2 TAG MATCH
  // The tag compare and the way classes are done on the corrected row in P2 to keep them out of
  // the P3 decision path.
  wire [TAG_W-1:0] tag_p2 = tag_of(pass_p2[PF_LINE+:42]);
  wire [ WAYS-1:0] match_p2;
  wire [ WAYS-1:0] avail_p2;
  wire [ WAYS-1:0] invalid_p2;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [3:0] state = dir_rd_info[way*INFO_W+CORES+:4];
      wire live = (state != DS_INV) && (state != DS_DEL) && (state != DS_RSV) && !dir_rd_dbe[way];
      assign match_p2[way] = live && (dir_rd_info[way*INFO_W+CORES+4+:TAG_W] == tag_p2);
      assign avail_p2[way] = (state != DS_DEL) && (state != DS_RSV) && (state != DS_IOLOCK) &&
                             !dir_rd_dbe[way] && !cmp_pinned_p2[way] && !ras_rsv_ways[way];
      assign invalid_p2[way] = (state == DS_INV);
    end
  endgenerate

  // P2 CAPTURE
  // The directory read data is valid only in P2, so the corrected row is registered here.
  reg [ROW_INFO_W-1:0] row_p3;
  reg [WAYS-1:0] avail;
  reg [WAYS-1:0] invalid;
  reg [WAYS-1:0] sbe_p3;
  reg [WAYS-1:0] dbe_p3;
  reg [WAYS*8-1:0] syndrome_p3;
  reg [TREE_W-1:0] plru_p3;
  reg conflict_p3;
  reg own_fetch_p3;
  reg [WAYS-1:0] pinned_p3;
  reg [WAYS-1:0] snooped_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_p3 <= {WAYS{1'b0}};
      dbe_p3 <= {WAYS{1'b0}};
      syndrome_p3 <= {(WAYS * 8) {1'b0}};
      plru_p3 <= {TREE_W{1'b0}};
      conflict_p3 <= 1'b0;
      own_fetch_p3 <= 1'b0;
      pinned_p3 <= {WAYS{1'b0}};
      snooped_p3 <= {WAYS{1'b0}};
      match <= {WAYS{1'b0}};
      avail <= {WAYS{1'b0}};
      invalid <= {WAYS{1'b0}};
    end else if (stage_valid[2]) begin
      match <= match_p2;
      avail <= avail_p2;
      invalid <= invalid_p2;
      sbe_p3 <= dir_rd_sbe;
      dbe_p3 <= dir_rd_dbe;
      syndrome_p3 <= dir_rd_syndrome;
      plru_p3 <= plru_rd_bits;
      conflict_p3 <= cmp_conflict_p2;
      own_fetch_p3 <= cmp_own_fetch_p2;
      pinned_p3 <= cmp_pinned_p2;
      snooped_p3 <= cmp_snooped_p2;
    end
  end

  always @(posedge clk) begin
    if (stage_valid[2]) row_p3 <= dir_rd_info;
  end

  // P3 HIT
  // A line sits in at most one way, so the hit entry is an AND-OR over the match vector.
  wire [41:0] line_p3 = pass_p3[PF_LINE+:42];
  wire [SET_W-1:0] set_p3 = set_of(line_p3);
  wire [TAG_W-1:0] tag_p3 = tag_of(line_p3);
  wire [3:0] pass_way_p3 = pass_p3[PF_WAY+:4];
  wire hit = |match;
  reg [3:0] hit_way;
  reg [3:0] hit_state;
  reg [CORES-1:0] hit_vec;
  integer scan;

  always @* begin
    hit_way   = 4'd0;
    hit_state = 4'd0;
    hit_vec   = {CORES{1'b0}};
    for (scan = 0; scan < WAYS; scan = scan + 1) begin
      if (match[scan]) begin
        hit_way   = hit_way | scan[3:0];
        hit_state = hit_state | row_p3[scan*INFO_W+CORES+:4];
        hit_vec   = hit_vec | row_p3[scan*INFO_W+:CORES];
      end
    end
  end

  wire [INFO_W-1:0] way_info = row_p3[pass_way_p3*INFO_W+:INFO_W];
  wire pass_way_ok = ({28'd0, pass_way_p3} < WAYS);
  reg pass_way_dbe;
  reg pass_way_pinned;
  reg pass_way_snooped;
  integer pick;

  always @* begin
    pass_way_dbe = 1'b0;
    pass_way_pinned = 1'b0;
    pass_way_snooped = 1'b0;
    for (pick = 0; pick < WAYS; pick = pick + 1) begin
      if (pass_way_p3 == pick[3:0]) begin
        pass_way_dbe = dbe_p3[pick];
        pass_way_pinned = pinned_p3[pick];
        pass_way_snooped = snooped_p3[pick];
      end
    end
  end

  // P3 VICTIM AND DECISION
  wire vic_found;
  wire [3:0] vic_way;
  wire [TREE_W-1:0] plru_next;
  wire [3:0] dec_code;
  wire dec_we;
  wire [3:0] dec_state;
  wire [CORES-1:0] dec_vec;
  wire dec_new_tag;
  wire [CORES-1:0] dec_xi_vec;
  wire dec_xi_kind;
  wire dec_co_release;
  wire dec_vic_valid;
  wire dec_vic_from_way;
  wire dec_plru_touch;
  wire dec_illegal;
  wire dec_co_take;

  bl2_pipe_plru #(
      .WAYS(WAYS)
  ) u_plru (
      .plru_bits(plru_p3),
      .avail(avail),
      .invalid(invalid),
      .touch(dec_plru_touch),
      .touch_way(dec_way),
      .vic_found(vic_found),
      .vic_way(vic_way),
      .plru_next(plru_next)
  );

  // A first pass that hits needs the response port at offsets 6 and 7. Older passes that
  // decided at P3 and a younger pass that booked at P0 may already hold them.
  wire busy7 = booked7_p4 || (stage_valid[2] && pass_p2[PF_CLAIM]);

  // CAST-OUT PORT AT LOOKUP
  // The cast-out port carries a victim's beats at P6 and P7, so a lookup may not take it when
  // the pass ahead of it sends a victim, or when the pass behind it is a fill or a delete that
  // may send one. A lookup behind it sees this one's victim here in the next cycle.
  reg co_p4_q;
  wire p2_may_cast_out = stage_valid[2] &&
      (((pass_p2[PF_TYPE+:4] == PT_FILL) &&
        !((pass_p2[PF_CLASS+:3] == PC_REPASS) && (pass_p2[PF_STATUS+:3] == FK_WRITE))) ||
       (pass_p2[PF_TYPE+:4] == PT_DELETE));
  wire co_port_free = !co_p4_q && !p2_may_cast_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) co_p4_q <= 1'b0;
    else co_p4_q <= stage_valid[3] && dec_co_out;
  end

  bl2_pipe_decide #(
      .CORES (CORES),
      .FABRIC(FABRIC)
  ) u_decide (
      .pass_class(pass_p3[PF_CLASS+:3]),
      .pass_type(pass_p3[PF_TYPE+:4]),
      .pass_cmd(pass_p3[PF_CMD+:4]),
      .pass_core(pass_p3[PF_CORE+:4]),
      .pass_way(pass_way_p3),
      .pass_xi_vec(pass_p3[PF_XI_VEC+:CORES]),
      .pass_xi_kind(pass_p3[PF_XI_KIND]),
      .pass_status(pass_p3[PF_STATUS+:3]),
      .pass_poison(pass_p3[PF_POISON]),
      .pass_rd_booked(pass_p3[PF_BANK_MASK]),
      .pass_entry(pass_p3[PF_ENTRY]),
      .conflict(conflict_p3),
      .own_fetch(own_fetch_p3),
      .hit(hit),
      .hit_way(hit_way),
      .hit_state(hit_state),
      .hit_vec(hit_vec),
      .way_state(pass_way_ok ? way_info[CORES+:4] : DS_DEL),
      .way_vec(way_info[0+:CORES]),
      .way_bad(!pass_way_ok || pass_way_dbe),
      .way_pinned(pass_way_pinned),
      .way_snooped(pass_way_snooped),
      .vic_found(vic_found),
      .vic_way(vic_way),
      .vic_invalid((avail & invalid) != {WAYS{1'b0}}),
      .vic_state(row_p3[vic_way*INFO_W+CORES+:4]),
      .vic_vec(row_p3[vic_way*INFO_W+:CORES]),
      .install_ok(install_ok),
      .co_spare(co_spare && co_port_free),
      .port_busy({busy7, booked6}),
      .dec_code(dec_code),
      .dec_we(dec_we),
      .dec_way(dec_way),
      .dec_state(dec_state),
      .dec_vec(dec_vec),
      .dec_new_tag(dec_new_tag),
      .dec_xi_vec(dec_xi_vec),
      .dec_xi_kind(dec_xi_kind),
      .dec_rsp_beats(dec_rsp_beats),
      .dec_rsp_tb(dec_rsp_tb),
      .dec_rsp_late(dec_rsp_late),
      .dec_rsp_status(dec_rsp_status),
      .dec_rd_line(dec_rd_line),
      .dec_rd_half(dec_rd_half),
      .dec_wr_tb(dec_wr_tb),
      .dec_wr_merge(dec_wr_merge),
      .dec_io_merge(dec_io_merge),
      .dec_dat_out(dec_dat_out),
      .dec_co_out(dec_co_out),
      .dec_co_release(dec_co_release),
      .dec_scrub(dec_scrub),
      .dec_vic_valid(dec_vic_valid),
      .dec_vic_from_way(dec_vic_from_way),
      .dec_plru_touch(dec_plru_touch),
      .dec_illegal(dec_illegal),
      .dec_co_take(dec_co_take)
  );

  assign co_take_p3 = stage_valid[3] && dec_co_take;

  // P3 DIRECTORY ROW
  // Uncorrectable ways are written back as DEL, and any corrected way is written back
  // with the row, since the macro has no write mask.
  reg [ROW_INFO_W-1:0] row_next;
  reg row_write;
  integer entry;

  always @* begin
    row_next = row_p3;
    for (entry = 0; entry < WAYS; entry = entry + 1) begin
      if (dbe_p3[entry]) row_next[entry*INFO_W+:INFO_W] = {{TAG_W{1'b0}}, DS_DEL, {CORES{1'b0}}};
    end
    if (dec_we) begin
      row_next[dec_way*INFO_W+CORES+:4] = dec_state;
      row_next[dec_way*INFO_W+:CORES]   = dec_vec;
      if (dec_new_tag) row_next[dec_way*INFO_W+CORES+4+:TAG_W] = tag_p3;
    end
    row_write = dec_we || (|sbe_p3) || (|dbe_p3);
  end

  // P3 RESULT FIELDS
  wire [INFO_W-1:0] vic_info = dec_vic_from_way ? way_info : row_p3[vic_way*INFO_W+:INFO_W];
  assign vic_line = line_of(vic_info[CORES+4+:TAG_W], set_p3);
  wire [47:0] pa_p3 = {line_p3, 6'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] home_bits = pa_p3 >> ras_home_shift;  // low two bits pick the home map entry
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] home_die = ras_home_map[home_bits[1:0]*2+:2];
  wire home_local = (FABRIC == 0) || (home_die == die_id);

  // P3 PASS EVENT
  reg [7:0] evt_code_next;
  reg [15:0] evt_syndrome_next;
  reg evt_next;
  integer bad;

  always @* begin
    evt_next = 1'b0;
    evt_code_next = EV_DIR_CE;
    evt_syndrome_next = 16'd0;
    for (bad = WAYS - 1; bad >= 0; bad = bad - 1) begin
      if (sbe_p3[bad]) begin
        evt_next = 1'b1;
        evt_syndrome_next = {bad[3:0], 4'd0, syndrome_p3[bad*8+:8]};
      end
    end
    if (dec_illegal) begin
      evt_next = 1'b1;
      evt_code_next = EV_STORE_OWNER;
      evt_syndrome_next = 16'd0;
    end
    for (bad = WAYS - 1; bad >= 0; bad = bad - 1) begin
      if (dbe_p3[bad]) begin
        evt_next = 1'b1;
        evt_code_next = EV_DIR_UE;
        evt_syndrome_next = {bad[3:0], 4'd0, syndrome_p3[bad*8+:8]};
      end
    end
  end

  // P4 REGISTERS

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_res_code <= RC_DONE;
      pipe_res_way <= 4'd0;
      pipe_res_state <= DS_INV;
      pipe_res_vec <= {CORES{1'b0}};
      pipe_res_xi_vec <= {CORES{1'b0}};
      pipe_res_xi_kind <= 1'b0;
      pipe_res_vic_valid <= 1'b0;
      pipe_res_vic_line <= 42'd0;
      pipe_res_vic_way <= 4'd0;
      pipe_res_vic_state <= DS_INV;
      pipe_res_vic_vec <= {CORES{1'b0}};
      pipe_res_home_local <= 1'b0;
      dir_we_p4 <= 1'b0;
      plru_we_p4 <= 1'b0;
      plru_p4 <= {TREE_W{1'b0}};
      co_release_p4 <= 1'b0;
      evt_p4 <= 1'b0;
      evt_code_p4 <= 8'd0;
      evt_syndrome_p4 <= 16'd0;
    end else if (stage_valid[3]) begin
      pipe_res_code <= dec_code;
      pipe_res_way <= dec_way;
      pipe_res_state <= dec_state;
      pipe_res_vec <= dec_vec;
      pipe_res_xi_vec <= dec_xi_vec;
      pipe_res_xi_kind <= dec_xi_kind;
      pipe_res_vic_valid <= dec_vic_valid && (vic_info[CORES+:4] != DS_INV);
      pipe_res_vic_line <= vic_line;
      pipe_res_vic_way <= dec_vic_from_way ? pass_way_p3 : vic_way;
      pipe_res_vic_state <= vic_info[CORES+:4];
      pipe_res_vic_vec <= vic_info[0+:CORES];
      pipe_res_home_local <= home_local;
      dir_we_p4 <= row_write;
      plru_we_p4 <= dec_plru_touch;
      plru_p4 <= plru_next;
      co_release_p4 <= dec_co_release;
      evt_p4 <= evt_next;
      evt_code_p4 <= evt_code_next;
      evt_syndrome_p4 <= evt_syndrome_next;
    end else begin
      dir_we_p4 <= 1'b0;
      plru_we_p4 <= 1'b0;
      evt_p4 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stage_valid[3]) row_p4 <= row_next;
  end

endmodule
