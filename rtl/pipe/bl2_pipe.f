+incdir+../include
../common/bl2_ram_sp.v
../common/bl2_ram_1r1w.v
../common/bl2_secded_enc.v
../common/bl2_secded_dec.v
../common/bl2_rr_arb.v
../dir/bl2_dir.v
../data/bl2_data.v
bl2_pipe_plru.v
bl2_pipe_decide.v
bl2_pipe_cmp.v
bl2_pipe_arb.v
bl2_pipe_lookup.v
bl2_pipe_datapath.v
bl2_pipe_mnt.v
bl2_pipe_stage.v
bl2_pipe.v
