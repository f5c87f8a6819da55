// Line buffers of the local fetch trackers, filled by memory reads and read by fill passes
module bl2_lfc_buf #(
    parameter integer LFC_TRK = 48
) (
    clk,
    wr_en,
    wr_trk,
    wr_beat,
    wr_data,
    wr_poison,
    rd_en,
    rd_trk,
    rd_beat,
    rd_data,
    rd_poison
);

  `include "bl2_defs.vh"

  localparam integer TRK_W = $clog2(LFC_TRK);
  localparam integer DEPTH = LFC_TRK * BL2_BEATS;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer WIDTH = BL2_BEAT_W + 1;

  input wire clk;
  input wire wr_en;
  input wire [TRK_W-1:0] wr_trk;
  input wire wr_beat;
  input wire [BL2_BEAT_W-1:0] wr_data;
  input wire wr_poison;
  input wire rd_en;
  input wire [TRK_W-1:0] rd_trk;
  input wire rd_beat;
  output wire [BL2_BEAT_W-1:0] rd_data;
  output wire rd_poison;

  // BEAT STORAGE
  // Word {tracker, beat} holds one beat and its poison flag.
  wire [ WIDTH-1:0] rd_word;
  wire [ADDR_W-1:0] waddr = {wr_trk, wr_beat};
  wire [ADDR_W-1:0] raddr = {rd_trk, rd_beat};

  bl2_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .re(rd_en),
      .raddr(raddr),
      .rdata(rd_word),
      .we(wr_en),
      .waddr(waddr),
      .wdata({wr_poison, wr_data})
  );

  assign rd_data = rd_word[BL2_BEAT_W-1:0];
  assign rd_poison = rd_word[BL2_BEAT_W];

endmodule
