+incdir+include

// COMMON
common/bl2_crc16.v
common/bl2_fifo.v
common/bl2_ram_1r1w.v
common/bl2_ram_sp.v
common/bl2_rr_arb.v
common/bl2_wait_batch.v
common/bl2_rst_sync.v
common/bl2_secded_dec.v
common/bl2_secded_enc.v

// CORE INTERFACE
cif/bl2_cif.v
cif/bl2_cif_egress.v
cif/bl2_cif_ingress.v
cif/bl2_cif_xi.v

// SLICE PIPELINE, DIRECTORY AND DATA
pipe/bl2_pipe.v
pipe/bl2_pipe_arb.v
pipe/bl2_pipe_cmp.v
pipe/bl2_pipe_datapath.v
pipe/bl2_pipe_mnt.v
pipe/bl2_pipe_decide.v
pipe/bl2_pipe_lookup.v
pipe/bl2_pipe_plru.v
pipe/bl2_pipe_stage.v
dir/bl2_dir.v
data/bl2_data.v

// TRACKERS AND XI
lfc/bl2_lfc.v
lfc/bl2_lfc_buf.v
lfc/bl2_lfc_list.v
lfc/bl2_lfc_pick.v
lfc/bl2_lfc_trk.v
xi/bl2_xi.v

// MEMORY AND I/O
home/bl2_home_axi.v
home/bl2_home_pwb.v
home/bl2_home_slice.v
io/bl2_io_front.v
io/bl2_io_trk.v
io/bl2_io_trk_buf.v
io/bl2_io_trk_drain.v
io/bl2_io_trk_entry.v

// FABRIC REQUESTER AND SNOOPER
freq/bl2_freq.v
freq/bl2_freq_trk.v
freq/bl2_freq_send.v
freq/bl2_freq_rx.v
freq/bl2_freq_combine.v
freq/bl2_freq_co.v
freq/bl2_freq_evt.v
freq/bl2_freq_to.v
freq/bl2_freq_tolog.v
freq/bl2_freq_fv.v
freq/bl2_freq_query.v
freq/bl2_freq_credit.v
freq/bl2_freq_co_to.v
fsnp/bl2_fsnp.v
fsnp/bl2_fsnp_intake.v
fsnp/bl2_fsnp_sq.v
fsnp/bl2_fsnp_pass.v
fsnp/bl2_fsnp_trk.v
fsnp/bl2_fsnp_send.v
fsnp/bl2_fsnp_to.v
fsnp/bl2_fsnp_wb.v
fsnp/bl2_fsnp_co.v

// FABRIC
link/bl2_fab_mux.v
link/bl2_link.v
link/bl2_link_init.v
link/bl2_link_rx.v
link/bl2_link_tx.v

// REGISTERS
ras/bl2_ras.v
ras/bl2_ras_count.v
ras/bl2_ras_log.v

// SLICE AND DIE
slice/bl2_slice.v
die/bl2_die.v
