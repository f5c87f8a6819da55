[tasks]
link_reach link
link_order link
link_prove link
opening die local
reach die local
remote_reach die remote
remote_safety die remote

[options]
link_reach: mode cover
link_reach: depth 12
link_reach: timeout 900
link_order: mode bmc
link_order: depth 12
link_order: timeout 900
link_prove: mode prove
link_prove: timeout 3600
opening: mode bmc
opening: depth 16
opening: timeout 1200
reach: mode cover
reach: depth 16
reach: timeout 3600
remote_reach: mode cover
remote_reach: depth 32
remote_reach: timeout 7200
remote_safety: mode bmc
remote_safety: depth 16
remote_safety: timeout 3600
multiclock off

[engines]
link_reach: btor btormc
link_order: abc bmc3
link_prove: abc pdr
die: smtbmc bitwuzla

[script]
link: read_slang -U SYNTHESIS -D FORMAL -F rtl/link/bl2_link.f formal/bl2_link_order_chk.sv formal/bl2_link_formal.sv --top bl2_link_formal -G OPENING=24
local: read_slang -U SYNTHESIS -D FORMAL -F rtl/bl2_mp.f formal/bl2_coh_chk.sv formal/bl2_coh_mon.sv formal/bl2_rsp_chk.sv formal/bl2_formal_top.sv --top bl2_formal_top -G OPENING=40
remote: read_slang -U SYNTHESIS -D FORMAL -F rtl/bl2_mp.f formal/bl2_coh_chk.sv formal/bl2_coh_mon.sv formal/bl2_rsp_chk.sv formal/bl2_formal_top.sv --top bl2_formal_top -G OPENING=40 -G REMOTE=1
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_up
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_up remote_up_q
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_up_next
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_up_next remote_up_next
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r1_ready
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r1_ready remote_r1_ready
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_ready
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_ready remote_r2_ready
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r1_dlv_valid
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r1_dlv_valid 1'b0
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_dlv_valid
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_dlv_valid remote_r2_dlv_valid
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_dlv_type
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_dlv_type remote_r2_dlv_type
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_dlv_data
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_r2_dlv_data remote_r2_dlv_data
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_evt_valid
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_evt_valid 4'b0000
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_credit_hold
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_credit_hold 1'b0
remote: connect -unset u_dut.u_die.g_fabric.g_link[0].u_link.lnk_credit_fail
remote: connect -set u_dut.u_die.g_fabric.g_link[0].u_link.lnk_credit_fail 1'b0
link: prep -top bl2_link_formal
die: prep -top bl2_formal_top
check -assert
die: chformal -remove c:*.a_answer_bound
reach: chformal -remove c:c_remote_bcast c:c_remote_grant
remote_reach: chformal -remove c:c_two_with_grant
link: chformal -remove c:*a_r1_delivered c:*a_r2_delivered
link: memory_map bl2_link_formal/u_order.r*_queue
link: opt -fast
async2sync
chformal -lower
link: sim -clock clk -n 24 -w
die: sim -clock clk -n 40 -w

[files]
rtl ../../rtl
formal/bl2_link_order_chk.sv bl2_link_order_chk.sv
formal/bl2_link_formal.sv bl2_link_formal.sv
formal/bl2_coh_chk.sv bl2_coh_chk.sv
formal/bl2_coh_mon.sv bl2_coh_mon.sv
formal/bl2_rsp_chk.sv bl2_rsp_chk.sv
formal/bl2_formal_top.sv bl2_formal_top.sv
