// Slice directory with per-way SECDED, pseudo-LRU array and the init sweep after reset
module bl2_dir #(
    parameter integer CORES  = 16,
    parameter integer SETS   = 4096,
    parameter integer WAYS   = 16,
    parameter integer SLICES = 4
) (
    clk,
    rst_n,
    dir_rd_en,
    dir_rd_set,
    dir_rd_info,
    dir_rd_sbe,
    dir_rd_dbe,
    dir_rd_syndrome,
    dir_wr_en,
    dir_wr_set,
    dir_wr_info,
    plru_rd_en,
    plru_rd_set,
    plru_rd_bits,
    plru_wr_en,
    plru_wr_set,
    plru_wr_bits,
    dir_init_done
);

  `include "bl2_defs.vh"
  `include "bl2_dir_state.vh"

  // SIZES
  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer TAG_W = BL2_LINE_W - SLICE_BITS - SET_BITS;
  localparam integer INFO_W = TAG_W + BL2_STATE_W + CORES;
  localparam integer ENTRY_W = INFO_W + BL2_DIR_ECC_W;
  localparam integer ROW_INFO_W = WAYS * INFO_W;
  localparam integer ROW_W = WAYS * ENTRY_W;
  localparam integer BANKS = (SETS >= 4) ? 4 : SETS;  // directory banks, by low set bits
  localparam integer BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 0;
  localparam integer BANK_W = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam integer ROWS = SETS / BANKS;
  localparam integer ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer TREE_W = WAYS - 1;
  localparam integer LAST_SET = SETS - 1;
  localparam [SET_W:0] INIT_LAST = LAST_SET[SET_W:0];
  localparam [SET_W:0] INIT_ROWS = ROWS[SET_W:0];

  input wire clk;
  input wire rst_n;
  input wire dir_rd_en;
  input wire [SET_W-1:0] dir_rd_set;
  output wire [ROW_INFO_W-1:0] dir_rd_info;  // corrected, the cycle after dir_rd_en
  output wire [WAYS-1:0] dir_rd_sbe;
  output wire [WAYS-1:0] dir_rd_dbe;
  output wire [WAYS*8-1:0] dir_rd_syndrome;
  input wire dir_wr_en;
  input wire [SET_W-1:0] dir_wr_set;
  input wire [ROW_INFO_W-1:0] dir_wr_info;
  input wire plru_rd_en;
  input wire [SET_W-1:0] plru_rd_set;
  output wire [TREE_W-1:0] plru_rd_bits;
  input wire plru_wr_en;
  input wire [SET_W-1:0] plru_wr_set;
  input wire [TREE_W-1:0] plru_wr_bits;
  output reg dir_init_done;

  // INIT SWEEP
  // Every directory bank is swept in parallel, and the pseudo-LRU array one set per cycle,
  // so the sweep lasts SETS cycles.
  reg [SET_W:0] init_count;
  wire init_active = !dir_init_done;
  wire [SET_W-1:0] init_set = init_count[SET_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {(SET_W + 1) {1'b0}};
      dir_init_done <= 1'b0;
    end else if (init_active) begin
      init_count <= init_count + 1'b1;
      if (init_count == INIT_LAST) dir_init_done <= 1'b1;
    end
  end

  // WRITE ENCODE
  // The sweep row is a constant that is selected after the encoders, off their path.
  wire [INFO_W-1:0] inv_info = {{TAG_W{1'b0}}, DS_INV, {CORES{1'b0}}};
  wire [7:0] inv_check;
  wire [ROW_W-1:0] enc_row;
  wire [ROW_W-1:0] wr_row = init_active ? {WAYS{inv_check, inv_info}} : enc_row;

  bl2_secded_enc #(
      .DATA_W(INFO_W)
  ) u_inv_enc (
      .data (inv_info),
      .check(inv_check)
  );

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_enc
      wire [7:0] check;

      bl2_secded_enc #(
          .DATA_W(INFO_W)
      ) u_enc (
          .data (dir_wr_info[way*INFO_W+:INFO_W]),
          .check(check)
      );

      assign enc_row[way*ENTRY_W+:ENTRY_W] = {check, dir_wr_info[way*INFO_W+:INFO_W]};
    end
  endgenerate

  // BANKS
  wire [BANK_W-1:0] rd_bank = (BANKS > 1) ? dir_rd_set[BANK_W-1:0] : {BANK_W{1'b0}};
  wire [BANK_W-1:0] wr_bank = (BANKS > 1) ? dir_wr_set[BANK_W-1:0] : {BANK_W{1'b0}};
  wire [ROW_ADDR_W-1:0] rd_row = (ROWS > 1) ? dir_rd_set[SET_W-1-:ROW_ADDR_W] : {ROW_ADDR_W{1'b0}};
  wire [ROW_ADDR_W-1:0] wr_set_row = (ROWS > 1) ? dir_wr_set[SET_W-1-:ROW_ADDR_W] : {ROW_ADDR_W{1'b0}};
  wire [ROW_ADDR_W-1:0] wr_row_addr = init_active ? init_set[ROW_ADDR_W-1:0] : wr_set_row;
  wire [BANKS*ROW_W-1:0] bank_rdata;
  reg [BANK_W-1:0] rd_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_bank_q <= {BANK_W{1'b0}};
    else if (dir_rd_en) rd_bank_q <= rd_bank;
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire sweep = init_active && (init_count < INIT_ROWS);
      wire write = sweep || (dir_wr_en && !init_active && (wr_bank == bank));
      wire read = dir_rd_en && !init_active && (rd_bank == bank) && !write;

      bl2_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk(clk),
          .en(write || read),
          .we(write),
          .addr(write ? wr_row_addr : rd_row),
          .wdata(wr_row),
          .rdata(bank_rdata[bank*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // READ DECODE
  wire [ROW_W-1:0] rd_row_data = bank_rdata[rd_bank_q*ROW_W+:ROW_W];

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_dec
      wire [ENTRY_W-1:0] entry = rd_row_data[way*ENTRY_W+:ENTRY_W];
      wire [INFO_W-1:0] fixed;
      wire sbe;
      wire dbe;
      wire [7:0] syndrome;

      bl2_secded_dec #(
          .DATA_W(INFO_W)
      ) u_dec (
          .data(entry[INFO_W-1:0]),
          .check(entry[ENTRY_W-1:INFO_W]),
          .data_out(fixed),
          .syndrome(syndrome),
          .sbe(sbe),
          .dbe(dbe)
      );

      // State codes 14 and 15 are never written, so a read of one counts as uncorrectable.
      wire bad_state = (fixed[CORES+:BL2_STATE_W] > DS_IOLOCK);

      assign dir_rd_info[way*INFO_W+:INFO_W] = fixed;
      assign dir_rd_sbe[way] = sbe && !bad_state;
      assign dir_rd_dbe[way] = dbe || bad_state;
      assign dir_rd_syndrome[way*8+:8] = syndrome;
    end
  endgenerate

  // PSEUDO-LRU ARRAY
  bl2_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(TREE_W)
  ) u_plru (
      .clk(clk),
      .re(plru_rd_en && !init_active),
      .raddr(plru_rd_set),
      .rdata(plru_rd_bits),
      .we(plru_wr_en || init_active),
      .waddr(init_active ? init_set : plru_wr_set),
      .wdata(init_active ? {TREE_W{1'b0}} : plru_wr_bits)
  );

endmodule
