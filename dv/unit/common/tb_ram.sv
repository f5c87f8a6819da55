// Unit test of the RAM wrappers against an array model, in flops or tiled macros

module ram_case #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32,
    parameter integer CYCLES = 4000
) (
    input wire clk
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg sp_en = 1'b0;
  reg sp_we = 1'b0;
  reg [ADDR_W-1:0] sp_addr = '0;
  reg [WIDTH-1:0] sp_wdata = '0;
  wire [WIDTH-1:0] sp_rdata;

  reg rf_re = 1'b0;
  reg [ADDR_W-1:0] rf_raddr = '0;
  wire [WIDTH-1:0] rf_rdata;
  reg rf_we = 1'b0;
  reg [ADDR_W-1:0] rf_waddr = '0;
  reg [WIDTH-1:0] rf_wdata = '0;

  integer errors = 0;
  integer reads = 0;
  bit done = 0;

  bl2_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk(clk),
      .en(sp_en),
      .we(sp_we),
      .addr(sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  bl2_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_rf (
      .clk(clk),
      .re(rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata),
      .we(rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata)
  );

  // REFERENCE ARRAYS
  // Only written words are compared, because the arrays are not cleared.
  reg [WIDTH-1:0] sp_model[0:DEPTH-1];
  reg [WIDTH-1:0] rf_model[0:DEPTH-1];
  bit sp_known[0:DEPTH-1];
  bit rf_known[0:DEPTH-1];

  function automatic [WIDTH-1:0] random_word();
    reg [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) word = {word, $urandom()};
    return word;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("ram DEPTH=%0d WIDTH=%0d: %s", DEPTH, WIDTH, what);
  endtask

  initial begin
    bit sp_expect;
    bit rf_expect;
    bit sp_expect_next;
    bit rf_expect_next;
    reg [WIDTH-1:0] sp_want;
    reg [WIDTH-1:0] rf_want;
    reg [WIDTH-1:0] sp_want_next;
    reg [WIDTH-1:0] rf_want_next;
    int same_address;
    sp_expect = 0;
    rf_expect = 0;
    same_address = 0;
    for (int index = 0; index < DEPTH; index++) begin
      sp_known[index] = 0;
      rf_known[index] = 0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // SINGLE PORT
      // The first quarter writes, so that later reads mostly find written words.
      sp_en = ($urandom_range(99) < 80);
      sp_we = (cycle < CYCLES / 4) ? 1'b1 : ($urandom_range(99) < 40);
      sp_addr = ADDR_W'($urandom_range(DEPTH - 1));
      sp_wdata = random_word();
      sp_expect_next = sp_en && !sp_we && sp_known[sp_addr];
      sp_want_next = sp_model[sp_addr];
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1;
      end

      // ONE READ ONE WRITE
      rf_we = ($urandom_range(99) < ((cycle < CYCLES / 4) ? 95 : 50));
      rf_waddr = ADDR_W'($urandom_range(DEPTH - 1));
      rf_wdata = random_word();
      rf_re = ($urandom_range(99) < 70);
      rf_raddr = ($urandom_range(9) == 0) ? rf_waddr : ADDR_W'($urandom_range(DEPTH - 1));
      rf_expect_next = rf_re && rf_known[rf_raddr];
      rf_want_next = rf_model[rf_raddr];
      if (rf_expect_next && rf_we && rf_raddr == rf_waddr) same_address++;
      if (rf_we) begin
        rf_model[rf_waddr] = rf_wdata;
        rf_known[rf_waddr] = 1;
      end

      // CHECK LAST CYCLE READS
      // Read data must hold through the cycle after the read, whatever the new address is.
      #1;
      if (sp_expect) begin
        reads++;
        if (sp_rdata !== sp_want) fail($sformatf("single-port read %h, model %h", sp_rdata, sp_want));
      end
      if (rf_expect) begin
        reads++;
        if (rf_rdata !== rf_want) fail($sformatf("1r1w read %h, model %h", rf_rdata, rf_want));
      end
      sp_expect = sp_expect_next;
      rf_expect = rf_expect_next;
      sp_want = sp_want_next;
      rf_want = rf_want_next;
    end

    if (reads < CYCLES / 2) fail($sformatf("only %0d reads compared", reads));
    if (same_address == 0) fail("no read met a write to the same address");
    done = 1;
  end

endmodule

module tb_ram;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  ram_case #(.DEPTH(16), .WIDTH(8)) u_small (.clk(clk));
  ram_case #(.DEPTH(512), .WIDTH(288)) u_bank (.clk(clk));
  ram_case #(.DEPTH(300), .WIDTH(100)) u_odd (.clk(clk));
  ram_case #(.DEPTH(96), .WIDTH(257)) u_buffer (.clk(clk));
  ram_case #(.DEPTH(4096), .WIDTH(15), .CYCLES(12000)) u_plru (.clk(clk));

  initial begin
    int errors;
    int reads;
    wait (u_small.done && u_bank.done && u_odd.done && u_buffer.done && u_plru.done);
    errors = u_small.errors + u_bank.errors + u_odd.errors + u_buffer.errors + u_plru.errors;
    reads = u_small.reads + u_bank.reads + u_odd.reads + u_buffer.reads + u_plru.reads;
`ifdef SYNTHESIS
    $display("tb_ram: macro view");
`else
    $display("tb_ram: behavioural view");
`endif
    if (errors == 0) begin
      $display("tb_ram: PASS, %0d reads checked", reads);
    end else begin
      $display("tb_ram: FAIL, %0d errors in %0d reads", errors, reads);
      $fatal(1, "tb_ram failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #1000000;
    $fatal(1, "tb_ram: watchdog expired");
  end

endmodule
