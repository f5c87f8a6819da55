// Lines into the home's cast-out intake: give-up write-backs and incoming cast-outs for memory
module bl2_fsnp_wb (
    clk,
    rst_n,
    die_id,
    ras_home_shift,
    ras_home_map,
    snp_wb_valid,
    snp_wb_ready,
    snp_wb_line,
    io_wb_valid,
    io_wb_ready,
    io_wb_line,
    co_wr_valid,
    co_wr_ready,
    co_wr_beat,
    co_wr_line,
    co_wr_data,
    co_wr_poison,
    home_cow_valid,
    home_cow_ready,
    home_cow_beat,
    home_cow_line,
    home_cow_data,
    home_cow_poison,
    home_cow_remote
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  input wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  input wire snp_wb_valid;
  output wire snp_wb_ready;  // beat 0 taken, the line is held here for beat 1
  input wire [BL2_LINE_W-1:0] snp_wb_line;
  input wire io_wb_valid;  // an owned DMA write given up
  output wire io_wb_ready;
  input wire [BL2_LINE_W-1:0] io_wb_line;
  input wire co_wr_valid;
  output wire co_wr_ready;
  input wire co_wr_beat;
  input wire [BL2_LINE_W-1:0] co_wr_line;
  input wire [BL2_BEAT_W-1:0] co_wr_data;
  input wire co_wr_poison;
  output wire home_cow_valid;
  input wire home_cow_ready;
  output wire home_cow_beat;
  output wire [BL2_LINE_W-1:0] home_cow_line;
  output wire [BL2_BEAT_W-1:0] home_cow_data;
  output wire home_cow_poison;
  output wire home_cow_remote;  // homed on another die, so the line leaves as a remote cast-out

  // PORT SELECT
  // Each source keeps the port from its beat 0 to its beat 1, because the home's intake pairs
  // the two beats by order. A write-back takes the port only at a line boundary of the cast-out
  // stream. An incoming cast-out goes first, except that a write-back that waited through the end
  // of a cast-out line goes next, and the two kinds of write-back take turns, so that no stream
  // can hold a waiting line without a bound.
  reg co_mid_q;  // cast-out beat 0 taken, beat 1 owed
  reg wb_mid_q;  // write-back beat 0 taken, beat 1 owed
  reg wb_turn_q;  // a cast-out line ended while a write-back waited
  reg io_turn_q;  // the last write-back was a snooper's
  reg [BL2_LINE_W-1:0] wb_line_q;
  reg wb_remote_q;

  wire wb_valid = snp_wb_valid || io_wb_valid;
  wire pick_io = io_wb_valid && (!snp_wb_valid || io_turn_q);
  wire wb_start = wb_valid && !wb_mid_q && !co_mid_q && (!co_wr_valid || wb_turn_q);
  wire sel_wb = wb_mid_q || wb_start;

  // HOME OF THE WRITE-BACK
  wire [BL2_LINE_W-1:0] wb_line = pick_io ? io_wb_line : snp_wb_line;
  wire [BL2_PA_W+17:0] wb_pa_wide = {18'd0, wb_line, {BL2_LINE_OFF_W{1'b0}}};  // any shift stays inside
  wire [1:0] wb_map_idx = wb_pa_wide[{1'b0, ras_home_shift}+:2];
  wire [BL2_DIE_W-1:0] wb_home = ras_home_map[wb_map_idx*BL2_DIE_W+:BL2_DIE_W];

  assign home_cow_valid = sel_wb || co_wr_valid;
  assign home_cow_beat = sel_wb ? wb_mid_q : co_wr_beat;
  assign home_cow_line = wb_mid_q ? wb_line_q : (wb_start ? wb_line : co_wr_line);
  assign home_cow_data = sel_wb ? {BL2_BEAT_W{1'b0}} : co_wr_data;
  assign home_cow_poison = sel_wb || co_wr_poison;
  assign home_cow_remote = wb_mid_q ? wb_remote_q : (wb_start && (wb_home != die_id));
  assign co_wr_ready = home_cow_ready && !sel_wb;
  assign snp_wb_ready = wb_start && home_cow_ready && !pick_io;
  assign io_wb_ready = wb_start && home_cow_ready && pick_io;

  wire co_fire = co_wr_valid && co_wr_ready;
  wire wb_fire = sel_wb && home_cow_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_mid_q <= 1'b0;
      wb_mid_q <= 1'b0;
      wb_turn_q <= 1'b0;
      io_turn_q <= 1'b0;
      wb_line_q <= {BL2_LINE_W{1'b0}};
      wb_remote_q <= 1'b0;
    end else begin
      if (co_fire) co_mid_q <= !co_wr_beat;
      if (co_fire && co_wr_beat) wb_turn_q <= wb_valid;
      if (wb_fire && !wb_mid_q) begin
        wb_mid_q <= 1'b1;
        wb_turn_q <= 1'b0;
        io_turn_q <= !pick_io;
        wb_line_q <= wb_line;
        wb_remote_q <= (wb_home != die_id);
      end
      if (wb_fire && wb_mid_q) wb_mid_q <= 1'b0;
    end
  end

endmodule
