common/bl2_fifo_chk.sv
common/bl2_rr_arb_chk.sv
common/bl2_ram_sp_chk.sv
common/bl2_ram_1r1w_chk.sv
common/bl2_secded_chk.sv
