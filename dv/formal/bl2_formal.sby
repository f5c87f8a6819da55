[tasks]
reach
safety
progress
opening

[options]
reach: mode cover
reach: depth 50
safety: mode bmc
safety: depth 50
progress: mode bmc
progress: depth 270
opening: mode bmc
opening: depth 20
timeout 900
multiclock off

[engines]
smtbmc yices

[script]
~opening: read_slang -U SYNTHESIS -D FORMAL -F rtl/bl2_mp.f formal/bl2_coh_chk.sv formal/bl2_coh_mon.sv formal/bl2_rsp_chk.sv formal/bl2_formal_top.sv --top bl2_formal_top
opening: read_slang -U SYNTHESIS -D FORMAL -F rtl/bl2_mp.f formal/bl2_coh_chk.sv formal/bl2_coh_mon.sv formal/bl2_rsp_chk.sv formal/bl2_formal_top.sv --top bl2_formal_top -G OPENING=40
prep -top bl2_formal_top
safety: chformal -remove c:*.a_answer_bound
opening: chformal -remove c:*.a_answer_bound
progress: chformal -remove c:*.u_chk.a_*
opening: async2sync
opening: chformal -lower
opening: sim -clock clk -n 40 -w

[files]
rtl ../../rtl
formal/bl2_coh_chk.sv bl2_coh_chk.sv
formal/bl2_coh_mon.sv bl2_coh_mon.sv
formal/bl2_rsp_chk.sv bl2_rsp_chk.sv
formal/bl2_formal_top.sv bl2_formal_top.sv
