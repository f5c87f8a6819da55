module tb_fab_selftest;

  import bl2_tb_pkg::*;
  import bl2_rdie_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle n ends at the rising edge at time 2n + 1, read without racing a counter.
  function automatic longint cycle();
    return ($time - 1) / 2;
  endfunction

  // WIRE UNDER TEST
  logic         a_tx_r1_valid = 0;
  logic [46:0]  a_tx_r1_hdr = '0;
  logic [255:0] a_tx_r1_data = '0;
  logic [31:0]  a_tx_r1_ecc = '0;
  logic         a_tx_r2_valid = 0;
  logic [46:0]  a_tx_r2_hdr = '0;
  logic [63:0]  a_tx_r2_data = '0;
  logic         a_rx_r1_valid;
  logic [46:0]  a_rx_r1_hdr;
  logic [255:0] a_rx_r1_data;
  logic [31:0]  a_rx_r1_ecc;
  logic         a_rx_r2_valid;
  logic [46:0]  a_rx_r2_hdr;
  logic [63:0]  a_rx_r2_data;
  logic         b_rx_r1_valid;
  logic [46:0]  b_rx_r1_hdr;
  logic [255:0] b_rx_r1_data;
  logic [31:0]  b_rx_r1_ecc;
  logic         b_rx_r2_valid;
  logic [46:0]  b_rx_r2_hdr;
  logic [63:0]  b_rx_r2_data;

  bl2_fab_wire #(
      .DELAY(24)
  ) u_wire (
      .clk(clk),
      .a_tx_r1_valid(a_tx_r1_valid),
      .a_tx_r1_hdr(a_tx_r1_hdr),
      .a_tx_r1_data(a_tx_r1_data),
      .a_tx_r1_ecc(a_tx_r1_ecc),
      .a_tx_r2_valid(a_tx_r2_valid),
      .a_tx_r2_hdr(a_tx_r2_hdr),
      .a_tx_r2_data(a_tx_r2_data),
      .b_tx_r1_valid(1'b0),
      .b_tx_r1_hdr('0),
      .b_tx_r1_data('0),
      .b_tx_r1_ecc('0),
      .b_tx_r2_valid(1'b0),
      .b_tx_r2_hdr('0),
      .b_tx_r2_data('0),
      .a_rx_r1_valid(a_rx_r1_valid),
      .a_rx_r1_hdr(a_rx_r1_hdr),
      .a_rx_r1_data(a_rx_r1_data),
      .a_rx_r1_ecc(a_rx_r1_ecc),
      .a_rx_r2_valid(a_rx_r2_valid),
      .a_rx_r2_hdr(a_rx_r2_hdr),
      .a_rx_r2_data(a_rx_r2_data),
      .b_rx_r1_valid(b_rx_r1_valid),
      .b_rx_r1_hdr(b_rx_r1_hdr),
      .b_rx_r1_data(b_rx_r1_data),
      .b_rx_r1_ecc(b_rx_r1_ecc),
      .b_rx_r2_valid(b_rx_r2_valid),
      .b_rx_r2_hdr(b_rx_r2_hdr),
      .b_rx_r2_data(b_rx_r2_data)
  );

  // RECEIVED FLITS
  typedef struct {
    longint      at;
    logic [46:0] hdr;
    logic [255:0] data;
  } seen_t;

  seen_t seen_r1[$];
  seen_t seen_r2[$];

  always @(posedge clk) begin
    if (b_rx_r1_valid) seen_r1.push_back('{cycle(), b_rx_r1_hdr, b_rx_r1_data});
    if (b_rx_r2_valid) seen_r2.push_back('{cycle(), b_rx_r2_hdr, 256'(b_rx_r2_data)});
    if (a_rx_r1_valid || a_rx_r2_valid) tb_fail("wire", "B sent nothing, yet A received a flit");
  end

  // One message of region 1 or 2: a header with its type, number and last bit.
  function automatic logic [46:0] header(int flit_type, int number, bit last);
    logic [46:0] hdr = '0;
    hdr[2:0] = 3'(flit_type);
    hdr[10:3] = 8'(number);
    hdr[11] = last;
    return hdr;
  endfunction

  task automatic send_r1(int flit_type, int number, bit last, logic [255:0] data);
    a_tx_r1_valid <= 1'b1;
    a_tx_r1_hdr <= header(flit_type, number, last);
    a_tx_r1_data <= data;
    @(posedge clk);
    a_tx_r1_valid <= 1'b0;
  endtask

  task automatic send_r2(int flit_type, int number, logic [63:0] data);
    a_tx_r2_valid <= 1'b1;
    a_tx_r2_hdr <= header(flit_type, number, 1'b1);
    a_tx_r2_data <= data;
    @(posedge clk);
    a_tx_r2_valid <= 1'b0;
  endtask

  function automatic int popcount(logic [334:0] value);
    int count = 0;
    foreach (value[i]) count += value[i];
    return count;
  endfunction

  // WIRE CHECKS
  task automatic check_wire();
    longint sent_at;

    // delay: a flit sent in cycle t arrives in cycle t + 24
    @(posedge clk);
    sent_at = cycle() + 1;
    send_r1(1, 0, 1, 256'h1234);
    repeat (30) @(posedge clk);
    if (seen_r1.size() != 1) tb_fail("wire", $sformatf("%0d flits arrived for one sent", seen_r1.size()));
    else if (seen_r1[0].at != sent_at + 24)
      tb_fail("wire", $sformatf("flit sent in cycle %0d arrived in cycle %0d, delay 24", sent_at, seen_r1[0].at));
    else if (seen_r1[0].data != 256'h1234 || seen_r1[0].hdr != header(1, 0, 1))
      tb_fail("wire", "flit changed on a clean wire");
    seen_r1.delete();

    // changed delay
    u_wire.set_delay(0, 5);
    @(posedge clk);
    sent_at = cycle() + 1;
    send_r2(2, 7, 64'hbeef);
    repeat (10) @(posedge clk);
    if (seen_r2.size() != 1 || seen_r2[0].at != sent_at + 5)
      tb_fail("wire", "region 2 flit not delivered after the delay of 5");
    seen_r2.delete();

    // commanded single flip on the next data flit, skipping a broadcast
    u_wire.inject_flip(0, 1, 47 + 100, 3);
    send_r1(1, 1, 1, '0);
    send_r1(3, 2, 0, '0);
    send_r1(3, 2, 1, '0);
    repeat (10) @(posedge clk);
    if (seen_r1.size() != 3) tb_fail("wire", $sformatf("%0d of 3 flits arrived", seen_r1.size()));
    else if (seen_r1[0].data != 0 || seen_r1[1].data != (256'h1 << 100) || seen_r1[2].data != 0)
      tb_fail("wire", "the commanded flip did not land on bit 100 of the first data flit alone");
    seen_r1.delete();

    // double flip stays within one 64-bit word
    u_wire.inject_double(0, 1);
    send_r1(1, 3, 1, '0);
    repeat (10) @(posedge clk);
    if (seen_r1.size() != 1) tb_fail("wire", "double-flipped flit lost");
    else begin
      int count = 0;
      for (int w = 0; w < 4; w++)
        if (seen_r1[0].data[64*w +: 64] != 0) count = popcount(335'(seen_r1[0].data[64*w +: 64]));
      if (popcount(335'(seen_r1[0].data)) != 2 || count != 2)
        tb_fail("wire", "double flip did not set exactly two bits of one word");
    end
    seen_r1.delete();

    // drop of a whole two-flit message, duplicate of the next one
    u_wire.inject_drop(0, 1, 3);
    u_wire.inject_dup(0, 1, 3);
    send_r1(3, 4, 0, 256'h40);
    send_r1(3, 4, 1, 256'h41);
    send_r1(3, 5, 0, 256'h50);
    send_r1(3, 5, 1, 256'h51);
    send_r1(1, 6, 1, 256'h60);
    repeat (12) @(posedge clk);
    if (seen_r1.size() != 5) tb_fail("wire", $sformatf("%0d flits after a drop and a duplicate, expected 5", seen_r1.size()));
    else begin
      logic [255:0] order[5] = '{256'h50, 256'h51, 256'h50, 256'h51, 256'h60};
      for (int i = 0; i < 5; i++) begin
        if (seen_r1[i].data != order[i]) tb_fail("wire", $sformatf("flit %0d after a drop and a duplicate is %0h", i, seen_r1[i].data));
        if (i > 0 && seen_r1[i].at != seen_r1[i-1].at + 1) tb_fail("wire", "duplicate broke the flit order in time");
      end
    end
    seen_r1.delete();

    // random flips at one in 4 region-2 flits, counted
    u_wire.set_flip_rate(0, 2, 4);
    for (int i = 0; i < 400; i++) send_r2(1, i, 64'h0);
    u_wire.set_flip_rate(0, 2, 0);
    repeat (10) @(posedge clk);
    begin
      int changed = 0;
      foreach (seen_r2[i]) if (seen_r2[i].data != 0 || seen_r2[i].hdr != header(1, i, 1)) changed++;
      if (seen_r2.size() != 400) tb_fail("wire", "flits lost under random flips");
      if (changed != u_wire.n_flips[0][1])
        tb_fail("wire", $sformatf("%0d flits changed, %0d flips counted", changed, u_wire.n_flips[0][1]));
      if (changed < 60 || changed > 140) tb_fail("wire", $sformatf("%0d flips in 400 at one in 4", changed));
    end
    seen_r2.delete();
    u_wire.report();
  endtask

  // TWO REMOTE-DIE BFMS BACK TO BACK
  // Die 1 and die 2 talk over one link. Lines whose line[0] is 0 are homed on die 2,
  // the others on die 1.
  logic         rst_n = 1'b0;
  logic         d1_tx_r1_valid;
  logic [46:0]  d1_tx_r1_hdr;
  logic [255:0] d1_tx_r1_data;
  logic [31:0]  d1_tx_r1_ecc;
  logic         d1_tx_r2_valid;
  logic [46:0]  d1_tx_r2_hdr;
  logic [63:0]  d1_tx_r2_data;
  logic         d1_rx_r1_valid;
  logic [46:0]  d1_rx_r1_hdr;
  logic [255:0] d1_rx_r1_data;
  logic [31:0]  d1_rx_r1_ecc;
  logic         d1_rx_r2_valid;
  logic [46:0]  d1_rx_r2_hdr;
  logic [63:0]  d1_rx_r2_data;
  logic         d2_tx_r1_valid;
  logic [46:0]  d2_tx_r1_hdr;
  logic [255:0] d2_tx_r1_data;
  logic [31:0]  d2_tx_r1_ecc;
  logic         d2_tx_r2_valid;
  logic [46:0]  d2_tx_r2_hdr;
  logic [63:0]  d2_tx_r2_data;
  logic         d2_rx_r1_valid;
  logic [46:0]  d2_rx_r1_hdr;
  logic [255:0] d2_rx_r1_data;
  logic [31:0]  d2_rx_r1_ecc;
  logic         d2_rx_r2_valid;
  logic [46:0]  d2_rx_r2_hdr;
  logic [63:0]  d2_rx_r2_data;
  logic         d1_progress;
  logic         d2_progress;

  bl2_rdie_bfm #(
      .DIE(1),
      .PEER(2)
  ) u_die1 (
      .clk(clk),
      .rst_n(rst_n),
      .tx_r1_valid(d1_tx_r1_valid),
      .tx_r1_hdr(d1_tx_r1_hdr),
      .tx_r1_data(d1_tx_r1_data),
      .tx_r1_ecc(d1_tx_r1_ecc),
      .tx_r2_valid(d1_tx_r2_valid),
      .tx_r2_hdr(d1_tx_r2_hdr),
      .tx_r2_data(d1_tx_r2_data),
      .rx_r1_valid(d1_rx_r1_valid),
      .rx_r1_hdr(d1_rx_r1_hdr),
      .rx_r1_data(d1_rx_r1_data),
      .rx_r1_ecc(d1_rx_r1_ecc),
      .rx_r2_valid(d1_rx_r2_valid),
      .rx_r2_hdr(d1_rx_r2_hdr),
      .rx_r2_data(d1_rx_r2_data),
      .progress(d1_progress)
  );

  bl2_rdie_bfm #(
      .DIE(2),
      .PEER(1)
  ) u_die2 (
      .clk(clk),
      .rst_n(rst_n),
      .tx_r1_valid(d2_tx_r1_valid),
      .tx_r1_hdr(d2_tx_r1_hdr),
      .tx_r1_data(d2_tx_r1_data),
      .tx_r1_ecc(d2_tx_r1_ecc),
      .tx_r2_valid(d2_tx_r2_valid),
      .tx_r2_hdr(d2_tx_r2_hdr),
      .tx_r2_data(d2_tx_r2_data),
      .rx_r1_valid(d2_rx_r1_valid),
      .rx_r1_hdr(d2_rx_r1_hdr),
      .rx_r1_data(d2_rx_r1_data),
      .rx_r1_ecc(d2_rx_r1_ecc),
      .rx_r2_valid(d2_rx_r2_valid),
      .rx_r2_hdr(d2_rx_r2_hdr),
      .rx_r2_data(d2_rx_r2_data),
      .progress(d2_progress)
  );

  bl2_fab_wire #(
      .DELAY(24),
      .SALT(1)
  ) u_link (
      .clk(clk),
      .a_tx_r1_valid(d1_tx_r1_valid),
      .a_tx_r1_hdr(d1_tx_r1_hdr),
      .a_tx_r1_data(d1_tx_r1_data),
      .a_tx_r1_ecc(d1_tx_r1_ecc),
      .a_tx_r2_valid(d1_tx_r2_valid),
      .a_tx_r2_hdr(d1_tx_r2_hdr),
      .a_tx_r2_data(d1_tx_r2_data),
      .b_tx_r1_valid(d2_tx_r1_valid),
      .b_tx_r1_hdr(d2_tx_r1_hdr),
      .b_tx_r1_data(d2_tx_r1_data),
      .b_tx_r1_ecc(d2_tx_r1_ecc),
      .b_tx_r2_valid(d2_tx_r2_valid),
      .b_tx_r2_hdr(d2_tx_r2_hdr),
      .b_tx_r2_data(d2_tx_r2_data),
      .a_rx_r1_valid(d1_rx_r1_valid),
      .a_rx_r1_hdr(d1_rx_r1_hdr),
      .a_rx_r1_data(d1_rx_r1_data),
      .a_rx_r1_ecc(d1_rx_r1_ecc),
      .a_rx_r2_valid(d1_rx_r2_valid),
      .a_rx_r2_hdr(d1_rx_r2_hdr),
      .a_rx_r2_data(d1_rx_r2_data),
      .b_rx_r1_valid(d2_rx_r1_valid),
      .b_rx_r1_hdr(d2_rx_r1_hdr),
      .b_rx_r1_data(d2_rx_r1_data),
      .b_rx_r1_ecc(d2_rx_r1_ecc),
      .b_rx_r2_valid(d2_rx_r2_valid),
      .b_rx_r2_hdr(d2_rx_r2_hdr),
      .b_rx_r2_data(d2_rx_r2_data)
  );

  function automatic line_t test_line(int home_die, int number);
    return line_t'(42'h100_0000 + number * 4 + (home_die == 2 ? 0 : 1));
  endfunction

  task automatic expect_request(int die, int cmd, line_t line, int expected);
    int result;
    if (die == 1) u_die1.request(cmd, line, result);
    else u_die2.request(cmd, line, result);
    if (result != expected)
      tb_fail("selftest", $sformatf("die %0d request %0d of %s combined %s, expected %s", die, cmd,
                                    bl2_ref_model::lname(line), resp_name(result), resp_name(expected)));
  endtask

  function automatic void expect_state(int die, line_t line, int expected);
    int seen = dies[die].get_state(line);
    if (seen != expected)
      tb_fail("selftest", $sformatf("die %0d holds %s in %s, expected %s", die, bl2_ref_model::lname(line),
                                    st_name(seen), st_name(expected)));
  endfunction

  task automatic wait_quiet(int limit);
    int waited = 0;
    while (!(u_die1.quiet() && u_die2.quiet()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) tb_fail("selftest", "link layers still busy");
  endtask

  task automatic check_bfms();
    line_t x = test_line(2, 1);
    line_t y = test_line(1, 2);
    longint started;
    int answer;

    home_shift = 6;
    home_map = '{2, 1, 2, 1};
    rst_n = 1'b1;
    @(posedge clk);
    started = cycle();
    u_die1.set_enable(1);
    u_die2.set_enable(1);
    while (!(u_die1.link_up() && u_die2.link_up()) && cycle() - started < 500) @(posedge clk);
    if (!u_die1.link_up() || !u_die2.link_up()) tb_fail("selftest", "link between the BFMs did not come up");
    else $display("selftest: link up after %0d cycles", cycle() - started);

    // miss at a remote home, then a miss at its own home and a store
    expect_request(1, FC_READ_RO, x, R_MISS);
    expect_state(1, x, S_IM_RO);
    expect_request(1, FC_READ_EX, y, R_MISS);
    expect_state(1, y, S_IM_CX);
    u_die1.store(y, {64{1'b1}} >> 60, {8{64'h5a5a_0001_0000_0001}});

    // remote intervention: die 1 demotes its core owner and sources the changed line
    expect_request(2, FC_READ_RO, y, R_IM_HIT_XI);
    expect_state(1, y, S_MC_RO);
    expect_state(2, y, S_IM_MC_CH);

    // upgrade on the master copy invalidates the other die's copy, whose core held it
    expect_request(2, FC_READ_EX, y, R_RO_HIT_XI);
    expect_state(1, y, S_INV);
    expect_state(2, y, S_IM_CX_CH);
    u_die2.store(y, {64{1'b1}} << 60, {8{64'h0000_7777_0000_0002}});

    // cast-out of the changed line into its home, installed and then written to memory
    u_die2.castout(y, answer);
    if (answer != FR_CO_INSTALL) tb_fail("selftest", $sformatf("cast-out answered %0d, expected install", answer));
    expect_state(1, y, S_IM_MC_CH);
    expect_request(2, FC_READ_RO, y, R_IM_HIT);

    // a duplicated partial response makes the set inconsistent, and the retry completes
    begin
      misbehave_t how = u_die2.plain();
      how.duplicate = 1;
      u_die2.misbehave_next(how);
    end
    expect_request(1, FC_READ_RO, test_line(1, 3), R_MISS);

    // a bad data beat is resent by the link
    begin
      misbehave_t how = u_die1.plain();
      how.bad_ecc = 1;
      u_die1.misbehave_next(how);
    end
    expect_request(2, FC_READ_EX, x, R_IM_HIT_XI);
    if (u_die2.n_bad == 0) tb_fail("selftest", "the bad data beat was not seen as bad");

    // faults on the wire: every request still completes with checked data
    u_link.set_all_rates(20, 40, 40);
    for (int i = 0; i < 24; i++) begin
      line_t line = test_line(i % 2 + 1, 10 + i % 6);
      int die = 1 + (i / 2) % 2;
      int result;
      if (die == 1) u_die1.request(i % 3 == 0 ? FC_READ_EX : FC_READ_RO, line, result);
      else u_die2.request(i % 3 == 0 ? FC_READ_EX : FC_READ_RO, line, result);
      if (is_reject(result)) tb_fail("selftest", $sformatf("request %0d ended %s", i, resp_name(result)));
      if (i % 3 == 0) begin
        if (die == 1) u_die1.store(line, 64'hff << (8 * (i % 8)), {8{64'(i) * 64'h0101_0101_0101_0101}});
        else u_die2.store(line, 64'hff << (8 * (i % 8)), {8{64'(i) * 64'h0101_0101_0101_0101}});
      end
    end
    u_link.set_all_rates(0, 0, 0);
    wait_quiet(5000);
    if (u_link.injected(0, 1) + u_link.injected(1, 1) + u_link.injected(0, 2) + u_link.injected(1, 2) == 0)
      tb_fail("selftest", "the wire injected no fault");
    if (u_die1.n_resends + u_die2.n_resends == 0) tb_fail("selftest", "faults caused no resend");
    u_link.report();
    u_die1.report();
    u_die2.report();
  endtask

  initial begin
    bl2_ref_model::verbose = $test$plusargs("verbose");
    check_wire();
    check_bfms();
    bl2_ref_model::final_report();
    if (tb_errors == 0) $display("tb_fab_selftest: PASS");
    else $display("tb_fab_selftest: FAIL (%0d errors)", tb_errors);
    $finish;
  end

endmodule
