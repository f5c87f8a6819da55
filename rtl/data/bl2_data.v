// Slice data array of eight single-port banks with SECDED per word, store merge and poison
module bl2_data #(
    parameter integer SETS = 4096,
    parameter integer WAYS = 16
) (
    clk,
    rst_n,
    rd0_en,
    rd0_set,
    rd0_way,
    rd0_beat,
    rd1_en,
    rd1_set,
    rd1_way,
    rd1_beat,
    wr0_en,
    wr0_set,
    wr0_way,
    wr0_beat,
    wr0_data,
    wr0_poison,
    wr1_en,
    wr1_set,
    wr1_way,
    wr1_beat,
    wr1_data,
    wr1_poison,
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
    mrg_mask,
    mrg_data,
    dat_mrg_data,
    dat_mrg_poison
);

  `include "bl2_defs.vh"

  // SIZES
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer WAY_BITS = $clog2(WAYS);
  localparam integer BANKS = (SETS >= 8) ? 8 : SETS;
  localparam integer BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 0;
  localparam integer BANK_W = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam integer DEPTH = (SETS / BANKS) * WAYS * BL2_BEATS;
  localparam integer ROW_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer BEAT_W = BL2_BEAT_ECC_W;

  input wire clk;
  input wire rst_n;
  input wire rd0_en;  // command in P4, read in P5, data in P6
  input wire [SET_W-1:0] rd0_set;
  input wire [3:0] rd0_way;
  input wire rd0_beat;
  input wire rd1_en;  // command in P5, read in P6, data in P7
  input wire [SET_W-1:0] rd1_set;
  input wire [3:0] rd1_way;
  input wire rd1_beat;
  input wire wr0_en;  // command in P6, write in P7
  input wire [SET_W-1:0] wr0_set;
  input wire [3:0] wr0_way;
  input wire wr0_beat;
  input wire [BL2_BEAT_W-1:0] wr0_data;  // in the write cycle
  input wire wr0_poison;
  input wire wr1_en;  // command in P7, write in P8
  input wire [SET_W-1:0] wr1_set;
  input wire [3:0] wr1_way;
  input wire wr1_beat;
  input wire [BL2_BEAT_W-1:0] wr1_data;  // in the write cycle
  input wire wr1_poison;
  output wire [BL2_BEAT_W-1:0] dat_rd0_data;
  output wire dat_rd0_sbe;
  output wire dat_rd0_ue;
  output wire dat_rd0_poison;
  output wire [31:0] dat_rd0_syndrome;
  output wire [BL2_BEAT_W-1:0] dat_rd1_data;
  output wire dat_rd1_sbe;
  output wire dat_rd1_ue;
  output wire dat_rd1_poison;
  output wire [31:0] dat_rd1_syndrome;
  input wire [BL2_BEAT_BYTES-1:0] mrg_mask;  // with the rd0 data
  input wire [BL2_BEAT_W-1:0] mrg_data;
  output wire [BL2_BEAT_W-1:0] dat_mrg_data;
  output wire dat_mrg_poison;

  // LANE ADDRESSES
  // Lane helpers keep only the bank bits of a set and the used bits of the row.
  /* verilator lint_off UNUSEDSIGNAL */
  function [BANK_W-1:0] bank_of;
    input [SET_W-1:0] set;
    begin
      bank_of = (BANKS > 1) ? set[BANK_W-1:0] : {BANK_W{1'b0}};
    end
  endfunction

  function [ROW_W-1:0] row_of;
    input [SET_W-1:0] set;
    input [3:0] way;
    input beat;
    reg [31:0] row;
    begin
      row = (({{(32 - SET_W) {1'b0}}, set} >> BANK_BITS) << (WAY_BITS + 1)) |
            ({28'd0, way} << 1) | {31'd0, beat};
      row_of = row[ROW_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [BANK_W-1:0] rd0_bank = bank_of(rd0_set);
  wire [BANK_W-1:0] rd1_bank = bank_of(rd1_set);
  wire [BANK_W-1:0] wr0_bank = bank_of(wr0_set);
  wire [BANK_W-1:0] wr1_bank = bank_of(wr1_set);

  // WRITE ENCODE
  // A poisoned beat is written with every word's check bits inverted, which decodes as
  // uncorrectable with the fixed syndrome POISON_SYNDROME and is told apart from a real error.
  localparam [7:0] POISON_SYNDROME = 8'h7f;

  wire [BEAT_W-1:0] wr0_beat_ecc;
  wire [BEAT_W-1:0] wr1_beat_ecc;

  genvar word;
  generate
    for (word = 0; word < BL2_WORDS; word = word + 1) begin : g_enc
      wire [7:0] check0;
      wire [7:0] check1;

      bl2_secded_enc #(
          .DATA_W(BL2_WORD_W)
      ) u_enc0 (
          .data (wr0_data[word*BL2_WORD_W+:BL2_WORD_W]),
          .check(check0)
      );

      bl2_secded_enc #(
          .DATA_W(BL2_WORD_W)
      ) u_enc1 (
          .data (wr1_data[word*BL2_WORD_W+:BL2_WORD_W]),
          .check(check1)
      );

      assign wr0_beat_ecc[word*BL2_WORD_W+:BL2_WORD_W] = wr0_data[word*BL2_WORD_W+:BL2_WORD_W];
      assign wr1_beat_ecc[word*BL2_WORD_W+:BL2_WORD_W] = wr1_data[word*BL2_WORD_W+:BL2_WORD_W];
      assign wr0_beat_ecc[BL2_BEAT_W+word*8+:8] = wr0_poison ? ~check0 : check0;
      assign wr1_beat_ecc[BL2_BEAT_W+word*8+:8] = wr1_poison ? ~check1 : check1;
    end
  endgenerate

  // BANK COMMANDS
  // Lane commands arrive one cycle ahead of the access, and each bank registers its enable,
  // address and write lane so that the macro pins are driven from flops. Write data comes in
  // the access cycle itself.
  reg [BANK_W-1:0] rd0_bank_q;
  reg [BANK_W-1:0] rd1_bank_q;
  reg [BANK_W-1:0] rd0_data_bank;
  reg [BANK_W-1:0] rd1_data_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd0_bank_q <= {BANK_W{1'b0}};
      rd1_bank_q <= {BANK_W{1'b0}};
      rd0_data_bank <= {BANK_W{1'b0}};
      rd1_data_bank <= {BANK_W{1'b0}};
    end else begin
      if (rd0_en) rd0_bank_q <= rd0_bank;
      if (rd1_en) rd1_bank_q <= rd1_bank;
      rd0_data_bank <= rd0_bank_q;
      rd1_data_bank <= rd1_bank_q;
    end
  end

  wire [BANKS*BEAT_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire sel_w0 = wr0_en && (wr0_bank == bank);
      wire sel_w1 = wr1_en && (wr1_bank == bank);
      wire sel_r0 = rd0_en && (rd0_bank == bank);
      wire sel_r1 = rd1_en && (rd1_bank == bank);
      reg [ROW_W-1:0] addr;
      reg en_q;
      reg we_q;
      reg wsel_q;  // write from lane wr1
      reg [ROW_W-1:0] addr_q;

      always @* begin
        if (sel_w0) addr = row_of(wr0_set, wr0_way, wr0_beat);
        else if (sel_w1) addr = row_of(wr1_set, wr1_way, wr1_beat);
        else if (sel_r0) addr = row_of(rd0_set, rd0_way, rd0_beat);
        else addr = row_of(rd1_set, rd1_way, rd1_beat);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q   <= 1'b0;
          we_q   <= 1'b0;
          wsel_q <= 1'b0;
          addr_q <= {ROW_W{1'b0}};
        end else begin
          en_q   <= sel_w0 || sel_w1 || sel_r0 || sel_r1;
          we_q   <= sel_w0 || sel_w1;
          wsel_q <= sel_w1;
          addr_q <= addr;
        end
      end

      bl2_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(BEAT_W)
      ) u_ram (
          .clk(clk),
          .en(en_q),
          .we(we_q),
          .addr(addr_q),
          .wdata(wsel_q ? wr1_beat_ecc : wr0_beat_ecc),
          .rdata(bank_rdata[bank*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // READ DECODE
  wire [BEAT_W-1:0] rd0_raw = bank_rdata[rd0_data_bank*BEAT_W+:BEAT_W];
  wire [BEAT_W-1:0] rd1_raw = bank_rdata[rd1_data_bank*BEAT_W+:BEAT_W];
  wire [BL2_WORDS-1:0] rd0_word_sbe;
  wire [BL2_WORDS-1:0] rd0_word_dbe;
  wire [BL2_WORDS-1:0] rd0_word_poison;
  wire [BL2_WORDS-1:0] rd1_word_sbe;
  wire [BL2_WORDS-1:0] rd1_word_dbe;
  wire [BL2_WORDS-1:0] rd1_word_poison;

  generate
    for (word = 0; word < BL2_WORDS; word = word + 1) begin : g_dec
      wire [7:0] syndrome0;
      wire [7:0] syndrome1;

      bl2_secded_dec #(
          .DATA_W(BL2_WORD_W)
      ) u_dec0 (
          .data(rd0_raw[word*BL2_WORD_W+:BL2_WORD_W]),
          .check(rd0_raw[BL2_BEAT_W+word*8+:8]),
          .data_out(dat_rd0_data[word*BL2_WORD_W+:BL2_WORD_W]),
          .syndrome(syndrome0),
          .sbe(rd0_word_sbe[word]),
          .dbe(rd0_word_dbe[word])
      );

      bl2_secded_dec #(
          .DATA_W(BL2_WORD_W)
      ) u_dec1 (
          .data(rd1_raw[word*BL2_WORD_W+:BL2_WORD_W]),
          .check(rd1_raw[BL2_BEAT_W+word*8+:8]),
          .data_out(dat_rd1_data[word*BL2_WORD_W+:BL2_WORD_W]),
          .syndrome(syndrome1),
          .sbe(rd1_word_sbe[word]),
          .dbe(rd1_word_dbe[word])
      );

      assign rd0_word_poison[word] = (syndrome0 == POISON_SYNDROME);
      assign rd1_word_poison[word] = (syndrome1 == POISON_SYNDROME);
      assign dat_rd0_syndrome[word*8+:8] = syndrome0;
      assign dat_rd1_syndrome[word*8+:8] = syndrome1;
    end
  endgenerate

  assign dat_rd0_sbe = |rd0_word_sbe;
  assign dat_rd0_poison = |rd0_word_poison;
  assign dat_rd0_ue = |(rd0_word_dbe & ~rd0_word_poison);
  assign dat_rd1_sbe = |rd1_word_sbe;
  assign dat_rd1_poison = |rd1_word_poison;
  assign dat_rd1_ue = |(rd1_word_dbe & ~rd1_word_poison);

  // STORE MERGE
  // A merge into a beat that is poisoned or uncorrectable stays poisoned.
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < BL2_BEAT_BYTES; byte_index = byte_index + 1) begin : g_merge
      assign dat_mrg_data[byte_index*8+:8] = mrg_mask[byte_index] ? mrg_data[byte_index*8+:8] :
                                             dat_rd0_data[byte_index*8+:8];
    end
  endgenerate

  assign dat_mrg_poison = dat_rd0_poison || dat_rd0_ue;

endmodule
