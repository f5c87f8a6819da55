  // FETCH_EX THEN FETCH_RO OF ONE LINE
  // Core 0 sends FETCH_EX of a line and FETCH_RO of the same line in the next cycle, once on a
  // line that misses and once on a line resident with no core holding it. The grants come in
  // request order, and the core then holds the line read-only. Core 1 then takes the line
  // exclusive, which must invalidate core 0's copy.
  task automatic test_fetch_ex_then_ro();
    for (int round = 0; round < 2; round++) begin
      line_t line;
      int tickets[2];
      core_op_t ex_result;
      core_op_t ro_result;
      int xi_before;

      line = make_line(round, 21, 300 + round);
      if (round == 1) begin
        core_expect(2, CMD_FETCH_RO, line, ST_GRANT_RO);
        core_expect(2, CMD_UNTOUCH, line, ST_DONE);
      end
      tickets[0] = core_post(0, CMD_FETCH_EX, line);
      tickets[1] = core_post(0, CMD_FETCH_RO, line);
      core_wait(0, tickets[0], ex_result);
      core_wait(0, tickets[1], ro_result);
      expect_equal($sformatf("round %0d FETCH_EX status", round), ex_result.status, ST_GRANT_EX);
      expect_equal($sformatf("round %0d FETCH_RO status", round), ro_result.status, ST_GRANT_RO);
      expect_equal($sformatf("round %0d cycles from FETCH_EX to FETCH_RO", round),
                   ro_result.t_sent - ex_result.t_sent, 1);
      if (ro_result.t_done < ex_result.t_done)
        tb_fail("test", $sformatf("round %0d: GRANT_RO at %0d before GRANT_EX at %0d", round,
                                  ro_result.t_done, ex_result.t_done));
      expect_hold(0, line, HOLD_RO);

      xi_before = core_xi_count(0, line);
      core_expect(1, CMD_FETCH_EX, line, ST_GRANT_EX);
      expect_equal($sformatf("round %0d XIs to core 0", round), core_xi_count(0, line) - xi_before, 1);
      expect_hold(0, line, HOLD_NONE);
    end
  endtask
