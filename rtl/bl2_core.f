+incdir+include

// COMMON
common/bl2_rst_sync.v
common/bl2_fifo.v
common/bl2_rr_arb.v
common/bl2_ram_sp.v
common/bl2_ram_1r1w.v
common/bl2_secded_enc.v
common/bl2_secded_dec.v
common/bl2_crc16.v

// CORE INTERFACE
cif/bl2_cif.v
cif/bl2_cif_ingress.v

// SLICE PIPELINE, DIRECTORY AND DATA
pipe/bl2_pipe.v
dir/bl2_dir.v
data/bl2_data.v

// TRACKERS
lfc/bl2_lfc.v
lfc/bl2_lfc_trk.v
lfc/bl2_lfc_list.v
lfc/bl2_lfc_buf.v
xi/bl2_xi.v
home/bl2_home_slice.v
home/bl2_home_axi.v
io/bl2_io_front.v
io/bl2_io_trk.v

// FABRIC
freq/bl2_freq.v
fsnp/bl2_fsnp.v
link/bl2_link.v

// REGISTERS
ras/bl2_ras.v

// SLICE AND DIE
slice/bl2_slice.v
die/bl2_die.v
