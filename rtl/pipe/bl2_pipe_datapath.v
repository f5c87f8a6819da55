// Slice pipeline data stages from the P4 decision record to the P6 outputs and the P8 merge write
module bl2_pipe_datapath #(
    parameter integer CORES = 16
) (
    clk,
    rst_n,
    stage_valid,
    direct_valid,
    direct_way,
    pass_p4,
    pass_p5,
    pass_p6,
    pass_p7,
    pass_p8,
    st_data_p6,
    st_mask_p6,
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
    booked6,
    booked7_p4,
    refund_valid,
    evt_p4,
    evt_code_p4,
    evt_syndrome_p4,
    rd0_en,
    rd0_way,
    rd0_beat,
    rd1_en,
    rd1_way,
    wr0_en,
    wr0_way,
    wr0_beat,
    wr0_data,
    wr0_poison,
    wr1_en,
    wr1_way,
    wr1_data,
    wr1_poison,
    mrg_mask_p6,
    mrg_data_p6,
    dat_rd0_data,
    dat_rd0_sbe,
    dat_rd0_ue,
    dat_rd0_poison,
    dat_rd0_syndrome,
    dat_rd1_data,
    dat_rd1_sbe,
    dat_rd1_ue,
    dat_rd1_poison,
    dat_rd1_syndrome,
    dat_mrg_data,
    dat_mrg_poison,
    tb_rd_data,
    tb_rd_poison,
    tb_rd_strb,
    pipe_tb_rd_en,
    pipe_tb_rd_class,
    pipe_tb_rd_trk,
    pipe_tb_rd_beat,
    pipe_rsp_valid,
    pipe_rsp_core,
    pipe_rsp_tag,
    pipe_rsp_status,
    pipe_rsp_beat,
    pipe_rsp_last,
    pipe_rsp_data,
    pipe_rsp_line,
    pipe_dat_valid,
    pipe_dat_class,
    pipe_dat_trk,
    pipe_dat_beat,
    pipe_dat_data,
    pipe_dat_poison,
    pipe_co_valid,
    pipe_co_beat,
    pipe_co_line,
    pipe_co_data,
    pipe_co_poison,
    pipe_evt_valid,
    pipe_evt_code,
    pipe_evt_addr,
    pipe_evt_syndrome,
    rsp6,
    rsp7,
    rsp8,
    tb0,
    tb1,
    dat6,
    dat7,
    co6,
    co7,
    pipe_pwb_valid,
    pipe_pwb_line,
    pipe_pwb_way
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_pass.vh"
  `include "bl2_pipe_fields.vh"

  // SIZES
  localparam integer EVT_SRC = 3;

  // DECISION RECORD FIELDS, P4 TO P8
  localparam integer DF_WAY = 0;  // 4
  localparam integer DF_RD_LINE = 4;
  localparam integer DF_RD_HALF = 5;
  localparam integer DF_WR_TB = 6;
  localparam integer DF_WR_MERGE = 7;
  localparam integer DF_DAT = 8;
  localparam integer DF_CO = 9;
  localparam integer DF_BEATS = 10;  // 2
  localparam integer DF_RSP_TB = 12;
  localparam integer DF_LATE = 13;
  localparam integer DF_STATUS = 14;  // 3
  localparam integer DF_USED = 17;  // 3, response port at offsets 6 to 8
  localparam integer DF_VIC_LINE = 20;  // 42
  localparam integer DF_SCRUB = 62;  // both beats written back from the read
  localparam integer DF_IO_MERGE = 63;  // both beats merged with an I/O write buffer
  localparam integer DEC_W = 64;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [8:3] stage_valid;
  input wire direct_valid;  // a direct read enters P4 in the next cycle
  input wire [3:0] direct_way;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PASS_W-1:0] pass_p4;  // each stage reads only a few fields
  input wire [PASS_W-1:0] pass_p5;
  input wire [PASS_W-1:0] pass_p6;
  input wire [PASS_W-1:0] pass_p7;
  input wire [PASS_W-1:0] pass_p8;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [255:0] st_data_p6;
  input wire [31:0] st_mask_p6;
  input wire [3:0] dec_way;
  input wire [1:0] dec_rsp_beats;
  input wire dec_rsp_tb;
  input wire dec_rsp_late;
  input wire [2:0] dec_rsp_status;
  input wire dec_rd_line;
  input wire dec_rd_half;
  input wire dec_wr_tb;
  input wire dec_wr_merge;
  input wire dec_io_merge;
  input wire dec_dat_out;
  input wire dec_co_out;
  input wire dec_scrub;
  input wire [41:0] vic_line;
  output wire booked6;
  output wire booked7_p4;
  output wire refund_valid;
  input wire evt_p4;
  input wire [7:0] evt_code_p4;
  input wire [15:0] evt_syndrome_p4;
  output wire rd0_en;
  output wire [3:0] rd0_way;
  output wire rd0_beat;
  output wire rd1_en;
  output wire [3:0] rd1_way;
  output wire wr0_en;
  output wire [3:0] wr0_way;
  output wire wr0_beat;
  output wire [255:0] wr0_data;
  output wire wr0_poison;
  output wire wr1_en;
  output wire [3:0] wr1_way;
  output wire [255:0] wr1_data;
  output wire wr1_poison;
  output wire [31:0] mrg_mask_p6;
  output wire [255:0] mrg_data_p6;
  input wire [255:0] dat_rd0_data;
  input wire dat_rd0_sbe;
  input wire dat_rd0_ue;
  input wire dat_rd0_poison;
  input wire [31:0] dat_rd0_syndrome;
  input wire [255:0] dat_rd1_data;
  input wire dat_rd1_sbe;
  input wire dat_rd1_ue;
  input wire dat_rd1_poison;
  input wire [31:0] dat_rd1_syndrome;
  input wire [255:0] dat_mrg_data;
  input wire dat_mrg_poison;
  input wire [255:0] tb_rd_data;
  input wire tb_rd_poison;
  input wire [31:0] tb_rd_strb;
  output reg pipe_tb_rd_en;
  output reg [2:0] pipe_tb_rd_class;
  output reg [5:0] pipe_tb_rd_trk;
  output reg pipe_tb_rd_beat;
  output reg pipe_rsp_valid;
  output reg [3:0] pipe_rsp_core;
  output reg [5:0] pipe_rsp_tag;
  output reg [2:0] pipe_rsp_status;
  output reg pipe_rsp_beat;
  output reg pipe_rsp_last;
  output reg [255:0] pipe_rsp_data;
  output reg [41:0] pipe_rsp_line;
  output reg pipe_dat_valid;
  output reg [2:0] pipe_dat_class;
  output reg [5:0] pipe_dat_trk;
  output reg pipe_dat_beat;
  output reg [255:0] pipe_dat_data;
  output reg pipe_dat_poison;
  output reg pipe_co_valid;
  output reg pipe_co_beat;
  output reg [41:0] pipe_co_line;
  output reg [255:0] pipe_co_data;
  output reg pipe_co_poison;
  output reg [EVT_SRC-1:0] pipe_evt_valid;
  output reg [EVT_SRC*8-1:0] pipe_evt_code;
  output reg [EVT_SRC*48-1:0] pipe_evt_addr;
  output reg [EVT_SRC*16-1:0] pipe_evt_syndrome;
  output wire rsp6;
  output wire rsp7;
  output wire rsp8;
  output wire tb0;
  output wire tb1;
  output wire dat6;
  output wire dat7;
  output wire co6;
  output wire co7;
  output reg pipe_pwb_valid;
  output reg [41:0] pipe_pwb_line;
  output reg [3:0] pipe_pwb_way;

  // P4 DECISION RECORD
  reg [2:0] dec_used;

  always @* begin
    if (dec_rsp_beats == 2'd2) dec_used = 3'b011;
    else if ((dec_rsp_beats == 2'd1) && dec_rsp_late) dec_used = 3'b100;
    else if (dec_rsp_beats == 2'd1) dec_used = 3'b001;
    else dec_used = 3'b000;
  end

  reg [DEC_W-1:0] dec_next;

  always @* begin
    dec_next = {DEC_W{1'b0}};
    dec_next[DF_WAY+:4] = dec_way;
    dec_next[DF_RD_LINE] = dec_rd_line;
    dec_next[DF_RD_HALF] = dec_rd_half;
    dec_next[DF_WR_TB] = dec_wr_tb;
    dec_next[DF_WR_MERGE] = dec_wr_merge;
    dec_next[DF_DAT] = dec_dat_out;
    dec_next[DF_CO] = dec_co_out;
    dec_next[DF_BEATS+:2] = dec_rsp_beats;
    dec_next[DF_RSP_TB] = dec_rsp_tb;
    dec_next[DF_LATE] = dec_rsp_late;
    dec_next[DF_STATUS+:3] = dec_rsp_status;
    dec_next[DF_USED+:3] = dec_used;
    dec_next[DF_VIC_LINE+:42] = vic_line;
    dec_next[DF_SCRUB] = dec_scrub;
    dec_next[DF_IO_MERGE] = dec_io_merge;
  end

  reg [DEC_W-1:0] direct_dec;

  always @* begin
    direct_dec = {DEC_W{1'b0}};
    direct_dec[DF_WAY+:4] = direct_way;
    direct_dec[DF_RD_LINE] = 1'b1;
    direct_dec[DF_DAT] = 1'b1;
  end

  reg [DEC_W-1:0] dec_p4;
  reg [DEC_W-1:0] dec_p5;
  reg [DEC_W-1:0] dec_p6;
  reg [DEC_W-1:0] dec_p7;
  reg [DEC_W-1:0] dec_p8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_p4 <= {DEC_W{1'b0}};
    else if (stage_valid[3]) dec_p4 <= dec_next;
    else if (direct_valid) dec_p4 <= direct_dec;
  end

  // RESPONSE PORT BOOKING
  // A first pass that hits needs the response port at offsets 6 and 7. Older passes that
  // decided at P3 may already hold them.
  assign booked6 = (stage_valid[5] && dec_p5[DF_USED+2]) || (stage_valid[4] && dec_p4[DF_USED+1]);
  assign booked7_p4 = stage_valid[4] && dec_p4[DF_USED+2];
  assign refund_valid = stage_valid[4] && pass_p4[PF_SPENT] && (dec_p4[DF_BEATS+:2] == 2'd0);

  // P5 TO P8 DATA SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_p5 <= {DEC_W{1'b0}};
      dec_p6 <= {DEC_W{1'b0}};
      dec_p7 <= {DEC_W{1'b0}};
      dec_p8 <= {DEC_W{1'b0}};
    end else begin
      dec_p5 <= dec_p4;
      dec_p6 <= dec_p5;
      dec_p7 <= dec_p6;
      dec_p8 <= dec_p7;
    end
  end

  wire [41:0] line_p4 = pass_p4[PF_LINE+:42];
  wire [41:0] line_p6 = pass_p6[PF_LINE+:42];
  wire [41:0] line_p7 = pass_p7[PF_LINE+:42];
  wire [41:0] line_p8 = pass_p8[PF_LINE+:42];
  // Bank commands are given one stage ahead of the macro access.
  assign rd0_en = stage_valid[4] && (dec_p4[DF_RD_LINE] || dec_p4[DF_RD_HALF]);
  assign rd1_en = stage_valid[5] && dec_p5[DF_RD_LINE];
  wire rd0_done = stage_valid[6] && (dec_p6[DF_RD_LINE] || dec_p6[DF_RD_HALF]);
  wire rd1_done = stage_valid[7] && dec_p7[DF_RD_LINE];
  assign wr0_en = stage_valid[6] && (dec_p6[DF_WR_TB] || dec_p6[DF_WR_MERGE] || dec_p6[DF_SCRUB]);
  assign wr1_en = stage_valid[7] && (dec_p7[DF_WR_TB] || dec_p7[DF_SCRUB]);
  wire from_read_p7 = dec_p7[DF_WR_MERGE] || dec_p7[DF_SCRUB] || dec_p7[DF_IO_MERGE];
  reg [255:0] merge_p7;
  reg merge_poison_p7;
  reg [255:0] fill0_p7;
  reg fill0_poison_p7;
  reg [255:0] fill1_p8;
  reg fill1_poison_p8;
  reg beat0_poison_p7;

  // An I/O write merges its buffer beats over the array beats read in the same pass, with the
  // strobes that come with the buffer data.
  wire io_merge_p6 = dec_p6[DF_IO_MERGE];
  assign mrg_mask_p6 = io_merge_p6 ? tb_rd_strb :
                       ((pass_p6[PF_CLASS+:3] == PC_STORE) ? st_mask_p6 : 32'd0);
  assign mrg_data_p6 = io_merge_p6 ? tb_rd_data : st_data_p6;
  reg [255:0] io_merge1;
  integer lane;

  always @* begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      io_merge1[lane*8+:8] = tb_rd_strb[lane] ? tb_rd_data[lane*8+:8] : dat_rd1_data[lane*8+:8];
    end
  end

  // BANK COMMANDS
  assign rd0_way = dec_p4[DF_WAY+:4];
  assign rd0_beat = dec_p4[DF_RD_HALF] && pass_p4[PF_HALF];
  assign rd1_way = dec_p5[DF_WAY+:4];
  assign wr0_way = dec_p6[DF_WAY+:4];
  assign wr0_beat = dec_p6[DF_WR_MERGE] && pass_p6[PF_HALF];
  assign wr0_data = from_read_p7 ? merge_p7 : fill0_p7;
  assign wr0_poison = from_read_p7 ? merge_poison_p7 : (fill0_poison_p7 || pass_p7[PF_POISON]);
  assign wr1_way = dec_p7[DF_WAY+:4];
  assign wr1_data = fill1_p8;
  assign wr1_poison = fill1_poison_p8 || (pass_p8[PF_POISON] && !dec_p8[DF_SCRUB]);

  // TRACKER BUFFER READS
  assign tb0 = stage_valid[5] && (dec_p5[DF_WR_TB] || dec_p5[DF_RSP_TB]);
  assign tb1 = stage_valid[6] && (dec_p6[DF_WR_TB] || (dec_p6[DF_RSP_TB] && (dec_p6[DF_BEATS+:2] == 2'd2)));

  always @* begin
    pipe_tb_rd_en = tb0 || tb1;
    pipe_tb_rd_class = tb0 ? pass_p5[PF_CLASS+:3] : pass_p6[PF_CLASS+:3];
    pipe_tb_rd_trk = tb0 ? pass_p5[PF_TRK+:6] : pass_p6[PF_TRK+:6];
    pipe_tb_rd_beat = !tb0;
  end

  // P6 AND P7 CAPTURE
  wire beat0_poison = dec_p6[DF_RSP_TB] ? (tb_rd_poison || (dec_p6[DF_STATUS+:3] == ST_POISON)) :
                                          (dat_rd0_ue || dat_rd0_poison);
  wire beat1_poison = dec_p7[DF_RSP_TB] ? tb_rd_poison : (dat_rd1_ue || dat_rd1_poison);

  always @(posedge clk) begin
    if (stage_valid[6]) begin
      merge_p7 <= dat_mrg_data;
      merge_poison_p7 <= dat_mrg_poison;
      fill0_p7 <= tb_rd_data;
      fill0_poison_p7 <= tb_rd_poison;
      beat0_poison_p7 <= beat0_poison;
    end
    if (stage_valid[7]) begin
      if (dec_p7[DF_SCRUB]) begin
        fill1_p8 <= dat_rd1_data;
        fill1_poison_p8 <= dat_rd1_ue || dat_rd1_poison;
      end else if (dec_p7[DF_IO_MERGE]) begin
        fill1_p8 <= io_merge1;
        fill1_poison_p8 <= dat_rd1_ue || dat_rd1_poison || tb_rd_poison;
      end else begin
        fill1_p8 <= tb_rd_data;
        fill1_poison_p8 <= tb_rd_poison;
      end
    end
  end

  // CORE RESPONSE
  // At most one of P6 (first beat or one-beat answer), P7 (second beat) and P8 (store-class
  // answer) drives the port, because P0 and P3 booked each slot once.
  assign rsp6 = stage_valid[6] &&
                ((dec_p6[DF_BEATS+:2] == 2'd2) || ((dec_p6[DF_BEATS+:2] == 2'd1) && !dec_p6[DF_LATE]));
  assign rsp7 = stage_valid[7] && (dec_p7[DF_BEATS+:2] == 2'd2);
  assign rsp8 = stage_valid[8] && (dec_p8[DF_BEATS+:2] == 2'd1) && dec_p8[DF_LATE];

  always @* begin
    pipe_rsp_valid = rsp6 || rsp7 || rsp8;
    pipe_rsp_core = pass_p8[PF_CORE+:4];
    pipe_rsp_tag = pass_p8[PF_TAG+:6];
    pipe_rsp_status = dec_p8[DF_STATUS+:3];
    pipe_rsp_beat = 1'b0;
    pipe_rsp_last = 1'b1;
    pipe_rsp_data = 256'd0;
    pipe_rsp_line = line_p8;
    if (rsp6) begin
      pipe_rsp_core = pass_p6[PF_CORE+:4];
      pipe_rsp_tag = pass_p6[PF_TAG+:6];
      pipe_rsp_line = line_p6;
      pipe_rsp_status = dec_p6[DF_STATUS+:3];
      if (dec_p6[DF_BEATS+:2] == 2'd2) begin
        pipe_rsp_last = 1'b0;
        pipe_rsp_data = dec_p6[DF_RSP_TB] ? tb_rd_data : dat_rd0_data;
        if (beat0_poison) pipe_rsp_status = ST_POISON;
      end
    end else if (rsp7) begin
      pipe_rsp_core = pass_p7[PF_CORE+:4];
      pipe_rsp_tag = pass_p7[PF_TAG+:6];
      pipe_rsp_line = line_p7;
      pipe_rsp_status = dec_p7[DF_STATUS+:3];
      pipe_rsp_beat = 1'b1;
      pipe_rsp_data = dec_p7[DF_RSP_TB] ? tb_rd_data : dat_rd1_data;
      if (beat0_poison_p7 || beat1_poison) pipe_rsp_status = ST_POISON;
    end
  end

  // TRACKER DATA AND CAST-OUT DATA
  assign dat6 = stage_valid[6] && dec_p6[DF_DAT];
  assign dat7 = stage_valid[7] && dec_p7[DF_DAT];
  assign co6 = stage_valid[6] && dec_p6[DF_CO];
  assign co7 = stage_valid[7] && dec_p7[DF_CO];

  always @* begin
    pipe_dat_valid = dat6 || dat7;
    pipe_dat_class = dat6 ? pass_p6[PF_CLASS+:3] : pass_p7[PF_CLASS+:3];
    pipe_dat_trk = dat6 ? pass_p6[PF_TRK+:6] : pass_p7[PF_TRK+:6];
    pipe_dat_beat = !dat6;
    pipe_dat_data = dat6 ? dat_rd0_data : dat_rd1_data;
    pipe_dat_poison = dat6 ? (dat_rd0_ue || dat_rd0_poison) : (dat_rd1_ue || dat_rd1_poison);
    pipe_co_valid = co6 || co7;
    pipe_co_beat = !co6;
    pipe_co_line = co6 ? dec_p6[DF_VIC_LINE+:42] : dec_p7[DF_VIC_LINE+:42];
    pipe_co_data = co6 ? dat_rd0_data : dat_rd1_data;
    pipe_co_poison = co6 ? (dat_rd0_ue || dat_rd0_poison) : (dat_rd1_ue || dat_rd1_poison);
  end

  // POISON WRITE-BACK
  // A read that finds a new uncorrectable beat asks for its entry to be written back poisoned,
  // unless the pass writes the entry itself or the line is leaving. Beat 1 belongs to the older
  // pass, so it goes first when both lanes fail in one cycle.
  wire keeps0 = !(dec_p6[DF_SCRUB] || dec_p6[DF_WR_MERGE] || dec_p6[DF_IO_MERGE] || dec_p6[DF_CO]);
  wire keeps1 = !(dec_p7[DF_SCRUB] || dec_p7[DF_IO_MERGE] || dec_p7[DF_CO]);
  wire pwb0 = rd0_done && dat_rd0_ue && keeps0;
  wire pwb1 = rd1_done && dat_rd1_ue && keeps1;

  always @* begin
    pipe_pwb_valid = pwb0 || pwb1;
    pipe_pwb_line = pwb1 ? line_p7 : line_p6;
    pipe_pwb_way = pwb1 ? dec_p7[DF_WAY+:4] : dec_p6[DF_WAY+:4];
  end

  // EVENTS
  // Source 0 is the pass at P4, sources 1 and 2 the two data read lanes. A poisoned beat
  // was logged when it was poisoned, so only new errors are reported here.
  function [15:0] data_syndrome;
    input [31:0] syndrome;
    reg [3:0] failing;
    reg [7:0] first;
    integer word;
    begin
      failing = 4'd0;
      first   = 8'd0;
      for (word = 3; word >= 0; word = word - 1) begin
        if (syndrome[word*8+:8] != 8'd0) begin
          failing[word] = 1'b1;
          first = syndrome[word*8+:8];
        end
      end
      data_syndrome = {4'd0, failing, first};
    end
  endfunction

  // A poison write-back reads a beat that its first read already logged.
  wire quiet6 = dec_p6[DF_SCRUB] && pass_p6[PF_POISON];
  wire quiet7 = dec_p7[DF_SCRUB] && pass_p7[PF_POISON];

  always @* begin
    pipe_evt_valid = {
      (rd1_done && (dat_rd1_ue ? !quiet7 : dat_rd1_sbe)),
      (rd0_done && (dat_rd0_ue ? !quiet6 : dat_rd0_sbe)),
      (stage_valid[4] && evt_p4)
    };
    pipe_evt_code = {
      (dat_rd1_ue ? EV_DATA_UE : EV_DATA_CE), (dat_rd0_ue ? EV_DATA_UE : EV_DATA_CE), evt_code_p4
    };
    pipe_evt_addr = {
      {((dec_p7[DF_CO] || dec_p7[DF_SCRUB]) ? dec_p7[DF_VIC_LINE+:42] : line_p7), 1'b1, 5'd0},
      {
        ((dec_p6[DF_CO] || dec_p6[DF_SCRUB]) ? dec_p6[DF_VIC_LINE+:42] : line_p6),
        dec_p6[DF_RD_HALF] && pass_p6[PF_HALF],
        5'd0
      },
      {line_p4, 6'd0}
    };
    pipe_evt_syndrome = {
      data_syndrome(dat_rd1_syndrome), data_syndrome(dat_rd0_syndrome), evt_syndrome_p4
    };
  end

endmodule
