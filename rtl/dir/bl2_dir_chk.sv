// Assertions on directory bank use and the init sweep, bound to every bl2_dir
module bl2_dir_chk #(
    parameter integer BANK_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire dir_init_done,
    input wire dir_rd_en,
    input wire dir_wr_en,
    input wire plru_rd_en,
    input wire plru_wr_en,
    input wire [BANK_W-1:0] rd_bank,
    input wire [BANK_W-1:0] wr_bank
);

  a_read_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dir_rd_en && dir_wr_en) |-> (rd_bank != wr_bank))
  else $error("bl2_dir: read and write meet in one bank");

  a_idle_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dir_init_done |-> !(dir_rd_en || dir_wr_en || plru_rd_en || plru_wr_en))
  else $error("bl2_dir: access during the init sweep");

  a_sweep_ends :
  assert property (@(posedge clk) $rose(rst_n) |-> ##[1:$] dir_init_done)
  else $error("bl2_dir: init sweep never ended");

endmodule

bind bl2_dir bl2_dir_chk #(
    .BANK_W(BANK_W)
) u_dir_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dir_init_done(dir_init_done),
    .dir_rd_en(dir_rd_en),
    .dir_wr_en(dir_wr_en),
    .plru_rd_en(plru_rd_en),
    .plru_wr_en(plru_wr_en),
    .rd_bank(rd_bank),
    .wr_bank(wr_bank)
);
