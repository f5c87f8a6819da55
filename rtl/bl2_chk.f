common/bl2_fifo_chk.sv
common/bl2_ram_1r1w_chk.sv
common/bl2_ram_sp_chk.sv
common/bl2_rr_arb_chk.sv
common/bl2_secded_chk.sv
cif/bl2_cif_chk.sv
pipe/bl2_pipe_arb_chk.sv
pipe/bl2_pipe_chk.sv
pipe/bl2_pipe_mnt_chk.sv
dir/bl2_dir_chk.sv
data/bl2_data_chk.sv
lfc/bl2_lfc_chk.sv
lfc/bl2_lfc_pick_chk.sv
xi/bl2_xi_chk.sv
home/bl2_home_axi_chk.sv
home/bl2_home_pwb_chk.sv
home/bl2_home_slice_chk.sv
io/bl2_io_front_chk.sv
io/bl2_io_trk_chk.sv
io/bl2_io_fab_chk.sv
freq/bl2_freq_chk.sv
fsnp/bl2_fsnp_chk.sv
fsnp/bl2_fsnp_intake_chk.sv
fsnp/bl2_fsnp_sq_chk.sv
fsnp/bl2_fsnp_co_chk.sv
link/bl2_link_chk.sv
link/bl2_fab_mux_chk.sv
ras/bl2_ras_chk.sv
../dv/formal/bl2_coh_chk.sv
../dv/formal/bl2_coh_mon.sv
../dv/formal/bl2_rsp_chk.sv
../dv/formal/bl2_rsp_die_chk.sv
