-F ../../../rtl/pipe/bl2_pipe.f
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/common/bl2_ram_sp_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
../../../rtl/common/bl2_secded_chk.sv
../../../rtl/pipe/bl2_pipe_chk.sv
../../../rtl/pipe/bl2_pipe_arb_chk.sv
../../../rtl/pipe/bl2_pipe_mnt_chk.sv
../../../rtl/dir/bl2_dir_chk.sv
../../../rtl/data/bl2_data_chk.sv
tb_pipe.sv
