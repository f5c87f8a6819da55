module tb_fab_selftest;

  import bl2_tb_pkg::*;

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

  initial begin
    check_wire();
    if (tb_errors == 0) $display("tb_fab_selftest: PASS");
    else $display("tb_fab_selftest: FAIL (%0d errors)", tb_errors);
    $finish;
  end

endmodule
