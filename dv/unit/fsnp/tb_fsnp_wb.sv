// Unit test of the slice's cast-out intake: pairing, tagging and the wait of each write-back

module tb_fsnp_wb;

  localparam int LINE_W = 42;
  localparam int BEAT_W = 256;
  localparam int LINES = 150;  // write-backs per source and phase
  localparam int MAX_PASSED = 3;  // lines that may start while a write-back waits
  localparam int WAIT_LIMIT = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic snp_wb_valid = 1'b0;
  wire snp_wb_ready;
  logic [LINE_W-1:0] snp_wb_line = '0;
  logic io_wb_valid = 1'b0;
  wire io_wb_ready;
  logic [LINE_W-1:0] io_wb_line = '0;
  logic co_wr_valid = 1'b0;
  wire co_wr_ready;
  logic co_wr_beat = 1'b0;
  logic [LINE_W-1:0] co_wr_line = '0;
  logic [BEAT_W-1:0] co_wr_data = '0;
  logic co_wr_poison = 1'b0;
  wire home_cow_valid;
  logic home_cow_ready = 1'b0;
  wire home_cow_beat;
  wire [LINE_W-1:0] home_cow_line;
  wire [BEAT_W-1:0] home_cow_data;
  wire home_cow_poison;
  wire home_cow_remote;

  // PA[31:30] picks the home, and the map names die i for index i, so line bits 25:24 are the
  // home and this die is die 0.
  bl2_fsnp_wb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(2'd0),
      .ras_home_shift(6'd30),
      .ras_home_map(8'b11_10_01_00),
      .snp_wb_valid(snp_wb_valid),
      .snp_wb_ready(snp_wb_ready),
      .snp_wb_line(snp_wb_line),
      .io_wb_valid(io_wb_valid),
      .io_wb_ready(io_wb_ready),
      .io_wb_line(io_wb_line),
      .co_wr_valid(co_wr_valid),
      .co_wr_ready(co_wr_ready),
      .co_wr_beat(co_wr_beat),
      .co_wr_line(co_wr_line),
      .co_wr_data(co_wr_data),
      .co_wr_poison(co_wr_poison),
      .home_cow_valid(home_cow_valid),
      .home_cow_ready(home_cow_ready),
      .home_cow_beat(home_cow_beat),
      .home_cow_line(home_cow_line),
      .home_cow_data(home_cow_data),
      .home_cow_poison(home_cow_poison),
      .home_cow_remote(home_cow_remote)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  task automatic fail(string msg);
    errors++;
    $display("tb_fsnp_wb: ERROR at cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [LINE_W-1:0] random_line();
    return {$urandom(), $urandom()};
  endfunction

  // TRAFFIC SETTINGS
  int co_rate = 50;  // percent of cycles in which a new cast-out line is offered
  int ready_rate = 70;
  int gap_max = 20;  // idle cycles between two write-backs of one source

  // INCOMING CAST-OUT SOURCE
  // Beat 0 and beat 1 of a line are offered back to back and held until taken.
  bit co_run = 1'b0;
  int co_lines = 0;

  always @(posedge clk) begin
    if (rst_n && co_wr_valid && co_wr_ready) begin
      if (!co_wr_beat) begin
        co_wr_beat <= 1'b1;
        co_wr_data <= {8{$urandom()}};
        co_wr_poison <= ($urandom_range(3) == 0);
      end else begin
        co_wr_valid <= 1'b0;
        co_wr_beat <= 1'b0;
        co_lines <= co_lines + 1;
      end
    end
    if (rst_n && co_run && (!co_wr_valid || (co_wr_ready && co_wr_beat)) && ($urandom_range(99) < co_rate)) begin
      co_wr_valid <= 1'b1;
      co_wr_beat <= 1'b0;
      co_wr_line <= random_line();
      co_wr_data <= {8{$urandom()}};
      co_wr_poison <= ($urandom_range(3) == 0);
    end
  end

  always @(posedge clk) home_cow_ready <= ($urandom_range(99) < ready_rate);

  // WRITE-BACK SOURCES
  // Each source offers one line at a time and holds it until it is taken. The lines started on
  // the port meanwhile by other sources are counted.
  int line_starts = 0;
  int snp_taken = 0;
  int io_taken = 0;
  int worst_passed = 0;
  int worst_wait = 0;

  always @(posedge clk) begin
    if (rst_n && home_cow_valid && home_cow_ready && !home_cow_beat) line_starts <= line_starts + 1;
  end

  task automatic run_source(bit io, int count);
    for (int n = 0; n < count; n++) begin
      int started;
      longint offered;
      repeat ($urandom_range(gap_max)) @(posedge clk);
      @(negedge clk);
      if (io) begin
        io_wb_valid = 1'b1;
        io_wb_line = random_line();
      end else begin
        snp_wb_valid = 1'b1;
        snp_wb_line = random_line();
      end
      started = line_starts;
      offered = cycle;
      forever begin
        @(posedge clk);
        if (io ? io_wb_ready : snp_wb_ready) break;
        if (cycle - offered > WAIT_LIMIT) begin
          fail($sformatf("%s write-back waited over %0d cycles, %0d lines started meanwhile",
                         io ? "DMA" : "snooper", WAIT_LIMIT, line_starts - started));
          return;
        end
      end
      checks++;
      if (line_starts - started > MAX_PASSED)
        fail($sformatf("%s write-back waited while %0d lines started, expected at most %0d",
                       io ? "DMA" : "snooper", line_starts - started, MAX_PASSED));
      if (line_starts - started > worst_passed) worst_passed = line_starts - started;
      if (cycle - offered > worst_wait) worst_wait = int'(cycle - offered);
      #1;
      if (io) begin
        io_wb_valid = 1'b0;
        io_taken++;
      end else begin
        snp_wb_valid = 1'b0;
        snp_taken++;
      end
    end
  endtask

  // PORT CHECK
  // Every beat on the port must be the one that a source handed over in the same cycle, or the
  // beat 1 that a write-back owes. A line is never split by another.
  typedef enum {
    IDLE,
    CO_OWED,
    WB_OWED
  } owed_t;
  owed_t owed = IDLE;
  logic [LINE_W-1:0] owed_line;
  logic owed_remote;

  always @(posedge clk) begin
    if (rst_n) begin
      bit co_fire;
      bit wb_fire;
      bit out_fire;
      logic [LINE_W-1:0] wb_line;
      co_fire = co_wr_valid && co_wr_ready;
      wb_fire = snp_wb_ready || io_wb_ready;
      out_fire = home_cow_valid && home_cow_ready;
      wb_line = snp_wb_ready ? snp_wb_line : io_wb_line;
      if (snp_wb_ready && !snp_wb_valid) fail("snooper write-back taken while not offered");
      if (io_wb_ready && !io_wb_valid) fail("DMA write-back taken while not offered");
      if (snp_wb_ready && io_wb_ready) fail("both write-backs taken in one cycle");
      if (co_fire && wb_fire) fail("a cast-out beat and a write-back taken in one cycle");
      if ((co_fire || wb_fire) && !out_fire) fail("a source handed over a beat that the port did not pass on");
      if (out_fire) begin
        checks++;
        case (owed)
          WB_OWED: begin
            if (co_fire || wb_fire) fail("a source handed over a beat while a write-back owed its beat 1");
            if (home_cow_beat !== 1'b1 || home_cow_line !== owed_line || home_cow_data !== '0 ||
                home_cow_poison !== 1'b1 || home_cow_remote !== owed_remote)
              fail($sformatf("write-back beat 1 of %h: beat %b line %h poison %b remote %b", owed_line,
                             home_cow_beat, home_cow_line, home_cow_poison, home_cow_remote));
            owed = IDLE;
          end
          default: begin
            if (co_fire) begin
              if (owed == CO_OWED && !co_wr_beat) fail("a cast-out line started before the last one ended");
              if (owed == IDLE && co_wr_beat) fail("a cast-out beat 1 with no beat 0 before it");
              if (home_cow_beat !== co_wr_beat || home_cow_line !== co_wr_line || home_cow_data !== co_wr_data ||
                  home_cow_poison !== co_wr_poison || home_cow_remote !== 1'b0)
                fail($sformatf("cast-out beat %b of %h passed on changed", co_wr_beat, co_wr_line));
              owed = co_wr_beat ? IDLE : CO_OWED;
            end else if (wb_fire) begin
              if (owed == CO_OWED) fail("a write-back started inside a cast-out line");
              if (home_cow_beat !== 1'b0 || home_cow_line !== wb_line || home_cow_data !== '0 ||
                  home_cow_poison !== 1'b1 || home_cow_remote !== (wb_line[25:24] != 2'd0))
                fail($sformatf("write-back beat 0 of %h: beat %b line %h poison %b remote %b", wb_line,
                               home_cow_beat, home_cow_line, home_cow_poison, home_cow_remote));
              owed = WB_OWED;
              owed_line = wb_line;
              owed_remote = (wb_line[25:24] != 2'd0);
            end else begin
              fail("the port passed on a beat that no source handed over");
            end
          end
        endcase
      end
    end
  end

  // PHASES
  // Random traffic first, then a cast-out stream that offers a new line whenever the last one
  // ends, so that a write-back can only get the port by its turn.
  task automatic phase(string name, int co, int ready);
    int snp_before = snp_taken;
    int io_before = io_taken;
    co_rate = co;
    ready_rate = ready;
    worst_passed = 0;
    worst_wait = 0;
    co_run = 1'b1;
    fork
      run_source(1'b0, LINES);
      run_source(1'b1, LINES);
    join
    co_run = 1'b0;
    wait (!co_wr_valid);
    repeat (4) @(posedge clk);
    checks++;
    if (snp_taken - snp_before != LINES || io_taken - io_before != LINES)
      fail($sformatf("%s: %0d snooper and %0d DMA write-backs taken, expected %0d each", name,
                     snp_taken - snp_before, io_taken - io_before, LINES));
    $display("tb_fsnp_wb: %s: %0d cast-out lines so far, at most %0d lines and %0d cycles waited", name,
             co_lines, worst_passed, worst_wait);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    phase("random traffic", 50, 70);
    gap_max = 4;
    phase("cast-out stream", 100, 100);
    phase("cast-out stream with backpressure", 100, 60);
    if (errors == 0) begin
      $display("tb_fsnp_wb: PASS, %0d checks", checks);
    end else begin
      $display("tb_fsnp_wb: FAIL, %0d errors", errors);
      $fatal(1, "tb_fsnp_wb failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #2000000;
    $fatal(1, "tb_fsnp_wb: watchdog expired");
  end

endmodule
