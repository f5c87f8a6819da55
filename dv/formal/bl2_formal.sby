[tasks]
link_reach link
link_order link
reach coherence
opening coherence

[options]
link_reach: mode cover
link_reach: depth 12
link_reach: timeout 2700
link_order: mode bmc
link_order: depth 12
link_order: timeout 2700
reach: mode cover
reach: depth 16
reach: timeout 2700
opening: mode bmc
opening: depth 16
opening: timeout 2700
multiclock off

[engines]
link_reach: smtbmc yices
link_order: abc bmc3
coherence: smtbmc yices

[script]
link: read_slang -U SYNTHESIS -D FORMAL -F rtl/link/bl2_link.f formal/bl2_link_order_chk.sv formal/bl2_link_formal.sv --top bl2_link_formal -G OPENING=24
coherence: read_slang -U SYNTHESIS -D FORMAL -F rtl/bl2_mp.f formal/bl2_coh_chk.sv formal/bl2_coh_mon.sv formal/bl2_rsp_chk.sv formal/bl2_formal_top.sv --top bl2_formal_top -G OPENING=40
link: prep -top bl2_link_formal
coherence: prep -top bl2_formal_top
coherence: chformal -remove c:*.a_answer_bound
link: chformal -remove c:*a_r1_delivered c:*a_r2_delivered
link: memory_map bl2_link_formal/u_order.r*_queue
link: opt -fast
async2sync
chformal -lower
link: sim -clock clk -n 24 -w
coherence: sim -clock clk -n 40 -w

[files]
rtl ../../rtl
formal/bl2_link_order_chk.sv bl2_link_order_chk.sv
formal/bl2_link_formal.sv bl2_link_formal.sv
formal/bl2_coh_chk.sv bl2_coh_chk.sv
formal/bl2_coh_mon.sv bl2_coh_mon.sv
formal/bl2_rsp_chk.sv bl2_rsp_chk.sv
formal/bl2_formal_top.sv bl2_formal_top.sv
