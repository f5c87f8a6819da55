// COMBINED RESPONSE IN THE CYCLE THE XIS COMPLETE
// Run with +crxi in place of the plain sequence. Die 0's cores 0 and 1 read a line, then die 1's
// core 0, so die 0 holds MC_RO with both core copies. Die 1's core 0 then upgrades with FETCH_EX,
// and die 0's snoop tracker answers RO Hit and XI Sent and invalidates its cores. Core 0 of die 0
// acknowledges 2 cycles late, and core 1's delay is moved until its acknowledgment ends the XI
// job in the cycle in which the combined response reaches the tracker. The upgrade must be
// granted and die 0's core 1 must read the line again. Both homes are run.
if ($test$plusargs("crxi")) begin : cresp_xi
  localparam int ATTEMPTS = 24;
  line_t line;
  longint xi_done_at;
  longint cr_at;
  int unsigned landings;
  int unsigned landed_before;
  int unsigned failures_before;
  int gap;
  int delay;

  // DIE 0 SLICE 0 SNOOP TRACKER EVENTS
  fork
    forever begin
      @(negedge clk);
      if (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.xi_done_mine &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.tst_q[
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.xi_done_idx] == 4'd8)
        xi_done_at = cycle;
      if (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.cr_hit &&
          !g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.cr_notice)
        cr_at = cycle;
      if (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.xi_done_mine &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.tst_q[
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.xi_done_idx] == 4'd8 &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.cr_hit &&
          !g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.cr_notice &&
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.cr_idx ==
          g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_fsnp.u_trk.xi_done_idx)
        landings++;
    end
  join_none

  for (int home = 0; home < DIES; home++) begin
    landed_before = landings;
    gap = 0;
    for (int attempt = 0; attempt < ATTEMPTS && landings == landed_before; attempt++) begin
      line = line_at(home, 0, 170 + ATTEMPTS * home + attempt);
      mem_poke(line);
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);

      // the first attempt measures how far the combined response trails the XI job
      xi_ack_delay[0][0] = 2;
      if (attempt == 0) xi_ack_delay[0][1] = 8;
      else xi_ack_delay[0][1] = 8 + gap + (attempt / 2) * ((attempt % 2) ? -1 : 1);
      if (xi_ack_delay[0][1] < 2) xi_ack_delay[0][1] = 2;
      delay = xi_ack_delay[0][1];
      xi_done_at = -1;
      cr_at = -1;
      failures_before = failures;
      fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
      fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      xi_ack_delay[0][0] = 0;
      xi_ack_delay[0][1] = 0;
      if (attempt == 0) gap = int'(cr_at - xi_done_at);
      $display("tb_fabric: home %0d attempt %0d core 1 ack delay %0d, XI job done at %0d, combined response at %0d",
               home, attempt, delay, xi_done_at, cr_at);
      if (failures != failures_before) break;
    end
    checks++;
    if (landings == landed_before) begin
      failures++;
      $display("FAIL home %0d: no combined response reached die 0's tracker in the cycle its XI job completed", home);
    end
  end

  if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
  else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
  $finish;
end
