// P1 address compare against every tracker's line and victim, with the pinned ways of the set
module bl2_pipe_cmp #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer SLICES = 4,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SNP_TRK = 16,
    parameter integer CIN_SLOTS = 4
) (
    clk,
    rst_n,
    cmp_valid_p1,
    cmp_class_p1,
    cmp_trk_p1,
    cmp_line_p1,
    cmp_core_p1,
    lfc_act_valid,
    lfc_act_line,
    lfc_act_core,
    lfc_fslot_valid,
    lfc_fslot_line,
    lfc_vic_valid,
    lfc_vic_lock,
    lfc_vic_line,
    lfc_pin_valid,
    lfc_pin_way,
    io_act_valid,
    io_act_line,
    io_vic_valid,
    io_vic_line,
    io_pin_valid,
    io_pin_way,
    home_co_act_valid,
    home_co_act_line,
    home_co_pin_valid,
    home_co_pin_way,
    fsnp_act_valid,
    fsnp_act_line,
    fsnp_pin_valid,
    fsnp_pin_way,
    fsnp_cin_hold_valid,
    fsnp_cin_hold_line,
    mnt_act_valid,
    mnt_act_line,
    mnt_claim_valid,
    mnt_claim_line,
    mnt_pin_valid,
    mnt_pin_line,
    mnt_pin_way,
    cmp_conflict_p2,
    cmp_own_fetch_p2,
    cmp_pinned_p2,
    cmp_snooped_p2,
    cmp_type_p1,
    cmp_status_p1,
    io_claim_valid
);

  `include "bl2_defs.vh"
  `include "bl2_pass.vh"

  // SIZES
  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer PINS = LFC_TRK + IO_TRK + CO_TRK + SNP_TRK;

  input wire clk;
  input wire rst_n;
  input wire cmp_valid_p1;
  input wire [2:0] cmp_class_p1;
  input wire [5:0] cmp_trk_p1;
  input wire [41:0] cmp_line_p1;
  input wire [3:0] cmp_core_p1;
  input wire [LFC_TRK-1:0] lfc_act_valid;
  input wire [LFC_TRK*42-1:0] lfc_act_line;
  input wire [LFC_TRK*4-1:0] lfc_act_core;
  input wire [CORES-1:0] lfc_fslot_valid;  // a core's grant waits in its fill slot
  input wire [CORES*42-1:0] lfc_fslot_line;
  input wire [LFC_TRK-1:0] lfc_vic_valid;
  input wire [LFC_TRK-1:0] lfc_vic_lock;
  input wire [LFC_TRK*42-1:0] lfc_vic_line;
  input wire [LFC_TRK-1:0] lfc_pin_valid;
  input wire [LFC_TRK*4-1:0] lfc_pin_way;
  input wire [IO_TRK-1:0] io_act_valid;
  input wire [IO_TRK*42-1:0] io_act_line;
  input wire [IO_TRK-1:0] io_vic_valid;
  input wire [IO_TRK*42-1:0] io_vic_line;
  input wire [IO_TRK-1:0] io_pin_valid;
  input wire [IO_TRK*4-1:0] io_pin_way;
  input wire [CO_TRK-1:0] home_co_act_valid;
  input wire [CO_TRK*42-1:0] home_co_act_line;
  input wire [CO_TRK-1:0] home_co_pin_valid;
  input wire [CO_TRK*4-1:0] home_co_pin_way;
  input wire [SNP_TRK-1:0] fsnp_act_valid;
  input wire [SNP_TRK*42-1:0] fsnp_act_line;
  input wire [SNP_TRK-1:0] fsnp_pin_valid;
  input wire [SNP_TRK*4-1:0] fsnp_pin_way;
  input wire [CIN_SLOTS-1:0] fsnp_cin_hold_valid;  // remote cast-outs held at this home
  input wire [CIN_SLOTS*42-1:0] fsnp_cin_hold_line;
  input wire mnt_act_valid;
  input wire [41:0] mnt_act_line;
  input wire mnt_claim_valid;
  input wire [41:0] mnt_claim_line;
  input wire mnt_pin_valid;
  input wire [41:0] mnt_pin_line;
  input wire [3:0] mnt_pin_way;
  output wire cmp_conflict_p2;
  output reg cmp_own_fetch_p2;  // a tracker of the pass's own core is active on the line
  output reg [WAYS-1:0] cmp_pinned_p2;
  output reg [WAYS-1:0] cmp_snooped_p2;  // ways held by snoop trackers
  input wire [3:0] cmp_type_p1;
  input wire [2:0] cmp_status_p1;
  input wire [IO_TRK-1:0] io_claim_valid;

  // The helper takes whole lines and keeps only their set bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SET_W-1:0] set_of;
    input [41:0] line;
    begin
      set_of = (SETS > 1) ? line[SLICE_BITS+:SET_W] : {SET_W{1'b0}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // P1 LINE COMPARE
  // A pass never conflicts with its own tracker, which is active on the line it works on.
  wire lfc_owner = (cmp_class_p1 == PC_NEW) || (cmp_class_p1 == PC_REPASS);
  wire io_owner = (cmp_class_p1 == PC_IO);
  wire [SET_W-1:0] set_p1 = set_of(cmp_line_p1);
  wire [LFC_TRK-1:0] lfc_match;
  wire [IO_TRK-1:0] io_match;
  wire [CO_TRK-1:0] co_match;
  wire [PINS-1:0] pin_match;
  wire [SNP_TRK-1:0] snp_match;
  wire [PINS*4-1:0] pin_way = {fsnp_pin_way, home_co_pin_way, io_pin_way, lfc_pin_way};
  // The snooper compares its own passes against its trackers.
  wire snp_owner = (cmp_class_p1 == PC_SNOOP);
  // A new snoop meets the victim of a miss only once that miss has combined non-reject, and a
  // snoop tracker's own passes never meet it.
  wire snp_new = snp_owner && (cmp_type_p1 == PT_SNOOP);
  wire [LFC_TRK-1:0] vic_seen = snp_owner ? (lfc_vic_valid & lfc_vic_lock & {LFC_TRK{snp_new}}) :
      lfc_vic_valid;

  // MAINTENANCE ENTRY
  // Maintenance passes never meet the delete's own hold, so that its passes, the scrub and the
  // poison write-back of that entry go ahead.
  wire mnt_owner = (cmp_class_p1 == PC_MAINT);
  wire mnt_match = !mnt_owner && mnt_act_valid && (mnt_act_line == cmp_line_p1);
  wire mnt_pin_match = !mnt_owner && mnt_pin_valid && (set_of(mnt_pin_line) == set_p1);
  reg mnt_match_p2;
  reg mnt_pin_match_p2;
  reg [3:0] mnt_pin_way_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_match_p2 <= 1'b0;
      mnt_pin_match_p2 <= 1'b0;
      mnt_pin_way_p2 <= 4'd0;
    end else if (cmp_valid_p1) begin
      mnt_match_p2 <= mnt_match;
      mnt_pin_match_p2 <= mnt_pin_match;
      mnt_pin_way_p2 <= mnt_pin_way;
    end
  end

  wire [LFC_TRK-1:0] own_match;
  reg own_fill;
  integer fill_core;

  always @* begin
    own_fill = 1'b0;
    for (fill_core = 0; fill_core < CORES; fill_core = fill_core + 1) begin
      if (lfc_fslot_valid[fill_core] && (fill_core == {28'd0, cmp_core_p1}) &&
          (lfc_fslot_line[fill_core*42+:42] == cmp_line_p1))
        own_fill = 1'b1;
    end
  end

  genvar trk;
  generate
    for (trk = 0; trk < LFC_TRK; trk = trk + 1) begin : g_lfc
      wire [41:0] line = lfc_act_line[trk*42+:42];
      wire self = lfc_owner && (cmp_trk_p1 == trk);
      assign lfc_match[trk] = !self && ((lfc_act_valid[trk] && (line == cmp_line_p1)) ||
                                        (vic_seen[trk] && (lfc_vic_line[trk*42+:42] == cmp_line_p1)));
      assign own_match[trk] = lfc_act_valid[trk] && (line == cmp_line_p1) &&
          (lfc_act_core[trk*4+:4] == cmp_core_p1);
      assign pin_match[trk] = lfc_pin_valid[trk] && (set_of(line) == set_p1);
    end
    for (trk = 0; trk < IO_TRK; trk = trk + 1) begin : g_io
      wire [41:0] line = io_act_line[trk*42+:42];
      wire self = io_owner && (cmp_trk_p1 == trk);
      assign io_match[trk] = !self && ((io_act_valid[trk] && (line == cmp_line_p1)) ||
                                       (io_vic_valid[trk] && (io_vic_line[trk*42+:42] == cmp_line_p1)));
      assign pin_match[LFC_TRK+trk] = io_pin_valid[trk] && (set_of(line) == set_p1);
    end
    for (trk = 0; trk < CO_TRK; trk = trk + 1) begin : g_co
      wire [41:0] line = home_co_act_line[trk*42+:42];
      assign co_match[trk] = home_co_act_valid[trk] && (line == cmp_line_p1);
      assign pin_match[LFC_TRK+IO_TRK+trk] = home_co_pin_valid[trk] && (set_of(line) == set_p1);
    end
    for (trk = 0; trk < SNP_TRK; trk = trk + 1) begin : g_snp
      wire [41:0] line = fsnp_act_line[trk*42+:42];
      assign snp_match[trk] = !snp_owner && fsnp_act_valid[trk] && (line == cmp_line_p1);
      assign pin_match[LFC_TRK+IO_TRK+CO_TRK+trk] = fsnp_pin_valid[trk] && (set_of(line) == set_p1);
    end
  endgenerate

  // DMA START HOLD
  // A DMA line operation or a line delete that met a holder keeps new holders off its line. Only the passes
  // that would take the line afresh meet the claim: a core lookup and a new snoop. A lookup
  // after a non-reject combine carries its fill kind in the status field and is not held,
  // because its request already holds the line on the fabric.
  wire start_pass = (cmp_class_p1 == PC_NEW) ||
      ((cmp_class_p1 == PC_REPASS) && (cmp_type_p1 == PT_FETCH) && (cmp_status_p1 == FK_ALONE)) ||
      ((cmp_class_p1 == PC_SNOOP) && (cmp_type_p1 == PT_SNOOP));
  wire [IO_TRK-1:0] claim_match;

  generate
    for (trk = 0; trk < IO_TRK; trk = trk + 1) begin : g_claim
      assign claim_match[trk] = start_pass && io_claim_valid[trk] &&
          (io_act_line[trk*42+:42] == cmp_line_p1);
    end
  endgenerate

  // CAST-OUTS HELD AT THE HOME
  // A core lookup waits while the home holds a remote cast-out of its line, from the command to
  // the answer. A miss then would start its memory read before the cast-out reaches memory.
  wire core_start = start_pass && !snp_owner;
  wire [CIN_SLOTS-1:0] cin_match;

  generate
    for (trk = 0; trk < CIN_SLOTS; trk = trk + 1) begin : g_cin
      assign cin_match[trk] = core_start && fsnp_cin_hold_valid[trk] &&
          (fsnp_cin_hold_line[trk*42+:42] == cmp_line_p1);
    end
  endgenerate

  // P2 REDUCE
  reg [LFC_TRK-1:0] lfc_match_p2;
  reg [IO_TRK-1:0] io_match_p2;
  reg [CO_TRK-1:0] co_match_p2;
  reg [SNP_TRK-1:0] snp_match_p2;
  reg claim_match_p2;
  reg cin_match_p2;
  reg [PINS-1:0] pin_match_p2;
  reg [PINS*4-1:0] pin_way_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfc_match_p2 <= {LFC_TRK{1'b0}};
      io_match_p2  <= {IO_TRK{1'b0}};
      co_match_p2  <= {CO_TRK{1'b0}};
      snp_match_p2 <= {SNP_TRK{1'b0}};
      cmp_own_fetch_p2 <= 1'b0;
      claim_match_p2 <= 1'b0;
      cin_match_p2 <= 1'b0;
      pin_match_p2 <= {PINS{1'b0}};
      pin_way_p2   <= {(PINS * 4) {1'b0}};
    end else if (cmp_valid_p1) begin
      lfc_match_p2 <= lfc_match;
      io_match_p2  <= io_match;
      co_match_p2  <= co_match;
      snp_match_p2 <= snp_match;
      cmp_own_fetch_p2 <= (|own_match) || own_fill;
      claim_match_p2 <= (|claim_match) ||
          (start_pass && mnt_claim_valid && (mnt_claim_line == cmp_line_p1));
      cin_match_p2 <= |cin_match;
      pin_match_p2 <= pin_match;
      pin_way_p2   <= pin_way;
    end
  end

  assign cmp_conflict_p2 = (|lfc_match_p2) || (|io_match_p2) || (|co_match_p2) || (|snp_match_p2) ||
                           mnt_match_p2 || claim_match_p2 || cin_match_p2;

  integer pin;
  integer way;

  always @* begin
    cmp_pinned_p2 = {WAYS{1'b0}};
    cmp_snooped_p2 = {WAYS{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      for (pin = 0; pin < PINS; pin = pin + 1) begin
        if (pin_match_p2[pin] && (pin_way_p2[pin*4+:4] == way[3:0])) cmp_pinned_p2[way] = 1'b1;
      end
      for (pin = PINS - SNP_TRK; pin < PINS; pin = pin + 1) begin
        if (pin_match_p2[pin] && (pin_way_p2[pin*4+:4] == way[3:0])) cmp_snooped_p2[way] = 1'b1;
      end
      if (mnt_pin_match_p2 && (mnt_pin_way_p2 == way[3:0])) cmp_pinned_p2[way] = 1'b1;
    end
  end

endmodule
