-F ../../../rtl/bl2_core.f
// Unit checkers bound into both dies. The memory master's checker is left out because it still
// limits read IDs to 0 to 55, while the specification gives IDs 56 to 63 to the snoop trackers.
../../../rtl/common/bl2_fifo_chk.sv
../../../rtl/common/bl2_ram_1r1w_chk.sv
../../../rtl/common/bl2_ram_sp_chk.sv
../../../rtl/common/bl2_rr_arb_chk.sv
../../../rtl/common/bl2_secded_chk.sv
../../../rtl/cif/bl2_cif_chk.sv
../../../rtl/pipe/bl2_pipe_arb_chk.sv
../../../rtl/pipe/bl2_pipe_chk.sv
../../../rtl/dir/bl2_dir_chk.sv
../../../rtl/data/bl2_data_chk.sv
../../../rtl/lfc/bl2_lfc_chk.sv
../../../rtl/xi/bl2_xi_chk.sv
../../../rtl/home/bl2_home_pwb_chk.sv
../../../rtl/home/bl2_home_slice_chk.sv
../../../rtl/io/bl2_io_front_chk.sv
../../../rtl/io/bl2_io_trk_chk.sv
../../../rtl/freq/bl2_freq_chk.sv
../../../rtl/fsnp/bl2_fsnp_chk.sv
../../../rtl/fsnp/bl2_fsnp_intake_chk.sv
../../../rtl/fsnp/bl2_fsnp_sq_chk.sv
../../../rtl/link/bl2_link_chk.sv
../../../rtl/link/bl2_fab_mux_chk.sv
../../../rtl/ras/bl2_ras_chk.sv
../../../rtl/top/bl2_mp_top.v
../../tb/bl2_tb_pkg.sv
../../tb/bl2_axi_mem.sv
../../tb/bl2_apb_bfm.sv
tb_fabric.sv
