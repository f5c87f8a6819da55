// Unit test of the tracker port pick against a model of the output register and a wait bound

module pick_case #(
    parameter integer N = 48,
    parameter integer W = 12,
    parameter integer SLOTS = 1,
    parameter integer CYCLES = 20000
) (
    input wire clk
);

  // The pick must pass over a waiting request fewer than N times when N is a multiple of
  // eight, and fewer than eight times the number of groups of eight otherwise.
  localparam integer BOUND = (N <= 8) ? N : 8 * ((N + 7) / 8);

  reg rst_n = 1'b0;
  reg [N-1:0] req = '0;
  reg [N*W-1:0] fields = '0;
  reg alt_valid = 1'b0;
  reg [W-1:0] alt_fields = '0;
  reg ready = 1'b0;
  wire out_valid;
  wire [W-1:0] out_fields;
  wire [N-1:0] pick;
  wire alt_pick;
  wire spare_valid;
  wire [W-1:0] spare_fields;

  integer errors = 0;
  integer picks = 0;
  integer alt_picks = 0;
  integer taken = 0;
  integer spare_picks = 0;
  integer full_cycles = 0;
  integer full_picks = 0;
  integer longest_wait = 0;
  bit done = 0;

  bl2_lfc_pick #(
      .N(N),
      .W(W),
      .SLOTS(SLOTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .fields(fields),
      .alt_valid(alt_valid),
      .alt_fields(alt_fields),
      .ready(ready),
      .out_valid(out_valid),
      .out_fields(out_fields),
      .pick(pick),
      .alt_pick(alt_pick),
      .spare_valid(spare_valid),
      .spare_fields(spare_fields)
  );

  // MODEL
  // The output register holds one request until ready. While it is free, a requesting
  // tracker is picked, and the alternate only when no tracker requests. With two slots a pick
  // is made while the spare slot is free, and the spare slot moves up when the output register
  // is taken.
  bit m_valid;
  logic [W-1:0] m_fields;
  bit s_valid;
  logic [W-1:0] s_fields;
  int waited[N];
  int dropping;  // tracker picked at the last edge, which drops its request now

  task automatic fail(input string what);
    errors++;
    $error("lfc_pick N=%0d SLOTS=%0d: %s", N, SLOTS, what);
  endtask

  task automatic clear_model();
    m_valid  = 0;
    s_valid  = 0;
    dropping = -1;
    for (int i = 0; i < N; i++) waited[i] = 0;
  endtask

  // One cycle of stimulus and checks, taken at the falling edge. Mode 0 offers about 0.4
  // requests a cycle, mode 1 keeps every tracker requesting with ready held high, and mode 2
  // has an idle tracker request with a chance of 30%.
  task automatic step(input int mode);
    bit load;
    bit take;
    bit incoming;
    logic [W-1:0] in_fields;
    int picked;
    int count;

    // output register as the model has it
    if (out_valid !== m_valid) fail($sformatf("output valid %b, expected %b", out_valid, m_valid));
    else if (m_valid && out_fields !== m_fields)
      fail($sformatf("output fields %h, expected %h", out_fields, m_fields));
    if (spare_valid !== s_valid)
      fail($sformatf("spare valid %b, expected %b", spare_valid, s_valid));
    else if (s_valid && spare_fields !== s_fields)
      fail($sformatf("spare fields %h, expected %h", spare_fields, s_fields));

    // new inputs
    if (dropping >= 0) req[dropping] = 1'b0;
    dropping = -1;
    for (int i = 0; i < N; i++) begin
      if (!req[i] && (mode == 1 || (mode == 2 && $urandom_range(
              99
          ) < 30) || (mode == 0 && $urandom_range(
              100 * N - 1
          ) < 40))) begin
        req[i] = 1'b1;
        fields[i*W+:W] = W'($urandom());
      end
    end
    alt_valid = (mode != 1) && ($urandom_range(99) < 25);
    alt_fields = W'($urandom());
    ready = (mode == 1) || ($urandom_range(99) < 60);
    #1;

    // pick against the model
    load   = (SLOTS > 1) ? !s_valid : (!m_valid || ready);
    picked = -1;
    count  = 0;
    for (int i = 0; i < N; i++) begin
      if (pick[i] === 1'b1) begin
        picked = i;
        count++;
        if (!req[i]) fail($sformatf("tracker %0d picked without a request", i));
      end else if (pick[i] !== 1'b0) begin
        fail($sformatf("pick %0d unknown", i));
      end
    end
    if (alt_pick !== 1'b0 && alt_pick !== 1'b1) fail("alternate pick unknown");
    if (count > 1) fail($sformatf("%0d trackers picked at once", count));
    if (!load && (count != 0 || alt_pick)) fail("pick while the output register is held");
    if (load && req != '0 && count != 1) fail("free output register and requests but no pick");
    if (load && req == '0 && alt_valid && !alt_pick) fail("alternate offered alone but not taken");
    if (alt_pick && (req != '0 || !alt_valid)) fail("alternate taken while a tracker requests");

    // wait bound
    if (count == 1) begin
      for (int i = 0; i < N; i++) begin
        if (i != picked && req[i]) begin
          waited[i]++;
          if (waited[i] >= BOUND)
            fail($sformatf("tracker %0d passed over %0d times", i, waited[i]));
          if (waited[i] > longest_wait) longest_wait = waited[i];
        end
      end
    end

    // model update at the coming edge
    take = m_valid && ready;
    if (take) taken++;
    incoming = load && (count == 1 || alt_pick);
    if (count == 1) begin
      in_fields = fields[picked*W+:W];
      picks++;
      waited[picked] = 0;
      dropping = picked;
    end else if (alt_pick) begin
      in_fields = alt_fields;
      alt_picks++;
    end
    if (!m_valid || take) begin
      if (s_valid) begin
        m_fields = s_fields;
        s_valid  = 0;
      end else begin
        m_valid = incoming;
        if (incoming) m_fields = in_fields;
      end
    end else if (incoming) begin
      s_valid  = 1;
      s_fields = in_fields;
      spare_picks++;
    end
    if (mode == 1 && load) begin
      full_cycles++;
      if (count == 1) full_picks++;
    end
  endtask

  initial begin
    clear_model();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // reset in mid-traffic
      if ($urandom_range(999) == 0) begin
        rst_n = 1'b0;
        req   = '0;
        clear_model();
        #1 rst_n = 1'b1;
      end

      case ((cycle / 1000) % 4)
        1: step(2);
        3: step(1);
        default: step(0);
      endcase
    end
    done = 1;
  end

endmodule

module tb_lfc_pick;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  pick_case #(
      .N(48),
      .W(12)
  ) u_n48 (
      .clk(clk)
  );
  pick_case #(
      .N(4),
      .W(5)
  ) u_n4 (
      .clk(clk)
  );
  pick_case #(
      .N(13),
      .W(7)
  ) u_n13 (
      .clk(clk)
  );
  pick_case #(
      .N(48),
      .W(12),
      .SLOTS(2)
  ) u_two (
      .clk(clk)
  );

  initial begin
    int errors;
    wait (u_n48.done && u_n4.done && u_n13.done && u_two.done);
    errors = u_n48.errors + u_n4.errors + u_n13.errors + u_two.errors;
    $display(
        "tb_lfc_pick: N=48 %0d picks, %0d alternates, longest wait %0d, %0d of %0d saturated cycles picked",
        u_n48.picks, u_n48.alt_picks, u_n48.longest_wait, u_n48.full_picks, u_n48.full_cycles);
    $display("tb_lfc_pick: N=4 %0d picks, longest wait %0d; N=13 %0d picks, longest wait %0d",
             u_n4.picks, u_n4.longest_wait, u_n13.picks, u_n13.longest_wait);
    $display(
        "tb_lfc_pick: N=48 with two slots %0d picks, %0d alternates, %0d taken, longest wait %0d",
        u_two.picks, u_two.alt_picks, u_two.taken, u_two.longest_wait);
    if (u_n48.full_picks != u_n48.full_cycles || u_n4.full_picks != u_n4.full_cycles ||
        u_n13.full_picks != u_n13.full_cycles || u_two.full_picks != u_two.full_cycles) begin
      errors++;
      $error("tb_lfc_pick: a saturated cycle without a pick");
    end
    if (u_n48.picks == 0 || u_n48.alt_picks == 0 || u_n48.taken == 0 || u_n48.longest_wait < 40 ||
        u_two.picks == 0 || u_two.alt_picks == 0 || u_two.taken == 0 || u_two.longest_wait < 40 ||
        u_two.spare_picks == 0)
    begin
      errors++;
      $error("tb_lfc_pick: the stimulus did not reach picks, alternates or long waits");
    end
    if (errors == 0) begin
      $display("tb_lfc_pick: PASS");
    end else begin
      $display("tb_lfc_pick: FAIL, %0d errors", errors);
      $fatal(1, "tb_lfc_pick failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #2000000;
    $fatal(1, "tb_lfc_pick: watchdog expired");
  end

endmodule
