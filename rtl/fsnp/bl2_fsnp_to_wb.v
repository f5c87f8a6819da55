// Poisoned write-back of a timed-out snoop tracker, merged into the I/O write port of the home
module bl2_fsnp_to_wb #(
    parameter integer IO_TRK = 8
) (
    clk,
    rst_n,
    snp_wb_valid,
    snp_wb_ready,
    snp_wb_line,
    io_wr_valid,
    io_wr_ready,
    io_wr_trk,
    io_wr_line,
    io_wr_beat,
    io_wr_data,
    io_wr_poison,
    io_wr_done_valid,
    io_wr_done_trk,
    home_wr_valid,
    home_wr_ready,
    home_wr_trk,
    home_wr_line,
    home_wr_beat,
    home_wr_data,
    home_wr_poison,
    home_wr_done_valid,
    home_wr_done_trk
);

  `include "bl2_defs.vh"

  localparam integer IO_W = $clog2(IO_TRK);

  input wire clk;
  input wire rst_n;
  input wire snp_wb_valid;
  output wire snp_wb_ready;  // beat 0 taken, the line is held here for beat 1
  input wire [BL2_LINE_W-1:0] snp_wb_line;
  input wire io_wr_valid;
  output wire io_wr_ready;
  input wire [IO_W-1:0] io_wr_trk;
  input wire [BL2_LINE_W-1:0] io_wr_line;
  input wire io_wr_beat;
  input wire [BL2_BEAT_W-1:0] io_wr_data;
  input wire io_wr_poison;
  output wire io_wr_done_valid;
  output wire [IO_W-1:0] io_wr_done_trk;
  output wire home_wr_valid;
  input wire home_wr_ready;
  output wire [IO_W-1:0] home_wr_trk;
  output wire [BL2_LINE_W-1:0] home_wr_line;
  output wire home_wr_beat;
  output wire [BL2_BEAT_W-1:0] home_wr_data;
  output wire home_wr_poison;
  input wire home_wr_done_valid;
  input wire [IO_W-1:0] home_wr_done_trk;

  integer t;

  // I/O LINES OUTSTANDING
  // The snooper borrows the ID of an I/O tracker with no write outstanding, and holds that
  // tracker's next write until its own completion is back, so every completion has one owner.
  reg [2:0] io_open_q[0:IO_TRK-1];
  reg io_mid_q;  // I/O beat 0 taken, beat 1 owed
  reg [IO_W-1:0] io_mid_trk_q;
  reg snp_mid_q;  // snooper beat 0 taken, beat 1 owed
  reg snp_wait_q;  // snooper line written, completion not back
  reg [IO_W-1:0] snp_id_q;
  reg [BL2_LINE_W-1:0] snp_line_q;
  reg [IO_W-1:0] id_pick;
  reg id_found;

  always @* begin
    id_pick = {IO_W{1'b0}};
    id_found = 1'b0;
    for (t = IO_TRK - 1; t >= 0; t = t - 1) begin
      if ((io_open_q[t] == 3'd0) && !(io_mid_q && (io_mid_trk_q == t[IO_W-1:0]))) begin
        id_pick = t[IO_W-1:0];
        id_found = 1'b1;
      end
    end
  end

  // PORT SELECT
  // The snooper starts only at a line boundary of the I/O stream, and then owns both beats.
  wire snp_start = snp_wb_valid && !snp_mid_q && !snp_wait_q && !io_mid_q && id_found;
  wire sel_snp = snp_mid_q || snp_start;
  wire io_held = snp_wait_q && !io_wr_beat && (io_wr_trk == snp_id_q);
  wire io_offer = io_wr_valid && !io_held;

  assign home_wr_valid = sel_snp || io_offer;
  assign home_wr_trk = snp_mid_q ? snp_id_q : snp_start ? id_pick : io_wr_trk;
  assign home_wr_line = snp_mid_q ? snp_line_q : snp_start ? snp_wb_line : io_wr_line;
  assign home_wr_beat = sel_snp ? snp_mid_q : io_wr_beat;
  assign home_wr_data = sel_snp ? {BL2_BEAT_W{1'b0}} : io_wr_data;
  assign home_wr_poison = sel_snp || io_wr_poison;
  assign io_wr_ready = home_wr_ready && !sel_snp && !io_held;
  assign snp_wb_ready = snp_start && home_wr_ready;

  wire io_fire = io_offer && io_wr_ready;
  wire snp_fire = sel_snp && home_wr_ready;
  wire done_snp = home_wr_done_valid && snp_wait_q && (home_wr_done_trk == snp_id_q) &&
      (io_open_q[snp_id_q] == 3'd0);

  assign io_wr_done_valid = home_wr_done_valid && !done_snp;
  assign io_wr_done_trk = home_wr_done_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < IO_TRK; t = t + 1) io_open_q[t] <= 3'd0;
      io_mid_q <= 1'b0;
      io_mid_trk_q <= {IO_W{1'b0}};
      snp_mid_q <= 1'b0;
      snp_wait_q <= 1'b0;
      snp_id_q <= {IO_W{1'b0}};
      snp_line_q <= {BL2_LINE_W{1'b0}};
    end else begin
      if (io_fire && !io_wr_beat) begin
        io_mid_q <= 1'b1;
        io_mid_trk_q <= io_wr_trk;
      end
      if (io_fire && io_wr_beat) io_mid_q <= 1'b0;
      for (t = 0; t < IO_TRK; t = t + 1) begin
        if ((io_fire && io_wr_beat && (io_wr_trk == t[IO_W-1:0])) &&
            !(io_wr_done_valid && (home_wr_done_trk == t[IO_W-1:0])))
          io_open_q[t] <= io_open_q[t] + 3'd1;
        else if (!(io_fire && io_wr_beat && (io_wr_trk == t[IO_W-1:0])) &&
                 (io_wr_done_valid && (home_wr_done_trk == t[IO_W-1:0])) && (io_open_q[t] != 3'd0))
          io_open_q[t] <= io_open_q[t] - 3'd1;
      end

      if (snp_fire && !snp_mid_q) begin
        snp_mid_q <= 1'b1;
        snp_id_q <= id_pick;
        snp_line_q <= snp_wb_line;
      end
      if (snp_fire && snp_mid_q) begin
        snp_mid_q <= 1'b0;
        snp_wait_q <= 1'b1;
      end
      if (done_snp) snp_wait_q <= 1'b0;
    end
  end

endmodule
