// Unit test of the FIFO against a queue model, with backpressure and reset under traffic

module fifo_case #(
    parameter integer DEPTH = 5,
    parameter integer WIDTH = 16,
    parameter integer HEAD_REG = 0,
    parameter integer PUSH_ON_POP = 1,
    parameter integer TAIL_WRITE = 0,
    parameter integer CYCLES = 20000
) (
    input wire clk
);

  localparam integer CNT_W = $clog2(DEPTH + 1);

  reg rst_n = 1'b0;
  reg push = 1'b0;
  reg pop = 1'b0;
  reg [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;
  wire full;
  wire empty;
  wire [CNT_W-1:0] count;

  integer errors = 0;
  integer checks = 0;
  integer pushes = 0;
  integer full_pushes = 0;
  integer resets = 0;
  bit done = 0;

  bl2_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HEAD_REG(HEAD_REG),
      .PUSH_ON_POP(PUSH_ON_POP),
      .TAIL_WRITE(TAIL_WRITE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .wdata(wdata),
      .pop(pop),
      .rdata(rdata),
      .full(full),
      .empty(empty),
      .count(count)
  );

  // REFERENCE QUEUE
  logic [WIDTH-1:0] model[$];

  task automatic fail(input string what);
    errors++;
    $error("fifo DEPTH=%0d HEAD_REG=%0d PUSH_ON_POP=%0d TAIL_WRITE=%0d: %s", DEPTH, HEAD_REG,
           PUSH_ON_POP, TAIL_WRITE, what);
  endtask

  // Outputs are compared before the edge, against the queue as it stands.
  task automatic compare();
    checks++;
    if (count !== model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
    if (empty !== (model.size() == 0)) fail("empty flag wrong");
    if (full !== (model.size() == DEPTH)) fail("full flag wrong");
    if (model.size() != 0 && rdata !== model[0])
      fail($sformatf("head %h, model %h", rdata, model[0]));
  endtask

  initial begin
    int push_pct;
    int pop_pct;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Traffic mix changes every 500 cycles: fill, drain, balanced and bursty.
      case ((cycle / 500) % 4)
        0: begin push_pct = 80; pop_pct = 20; end
        1: begin push_pct = 20; pop_pct = 80; end
        2: begin push_pct = 50; pop_pct = 50; end
        default: begin push_pct = 95; pop_pct = 90; end
      endcase

      @(negedge clk);
      compare();

      // RESET UNDER TRAFFIC
      if ($urandom_range(999) == 0) begin
        rst_n = 1'b0;
        push = 1'b0;
        pop = 1'b0;
        model.delete();
        resets++;
        #1;
        compare();
        @(negedge clk);
        rst_n = 1'b1;
        compare();
      end

      // STIMULUS
      // A push while full is legal only with a pop in the same cycle, and only with PUSH_ON_POP.
      pop = (model.size() != 0) && ($urandom_range(99) < pop_pct);
      push = ($urandom_range(99) < push_pct) && (model.size() < DEPTH || (pop && (PUSH_ON_POP != 0)));
      wdata = WIDTH'($urandom());
      if (push && model.size() == DEPTH) full_pushes++;

      @(posedge clk);
      #0;
      if (pop) void'(model.pop_front());
      if (push) begin
        model.push_back(wdata);
        pushes++;
      end
    end

    @(negedge clk);
    push = 1'b0;
    pop = 1'b0;
    compare();
    if ((PUSH_ON_POP != 0) && (full_pushes == 0)) fail("no push met a full FIFO");
    if (pushes < CYCLES / 4) fail($sformatf("only %0d pushes", pushes));
    if (resets == 0) fail("no reset under traffic");
    done = 1;
  end

endmodule

module tb_fifo;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  fifo_case #(.DEPTH(5), .WIDTH(16)) u_d5 (.clk(clk));
  fifo_case #(.DEPTH(1), .WIDTH(8)) u_d1 (.clk(clk));
  fifo_case #(.DEPTH(8), .WIDTH(33)) u_d8 (.clk(clk));

  // head register
  fifo_case #(.DEPTH(5), .WIDTH(16), .HEAD_REG(1)) u_h5 (.clk(clk));
  fifo_case #(.DEPTH(1), .WIDTH(8), .HEAD_REG(1)) u_h1 (.clk(clk));
  fifo_case #(.DEPTH(8), .WIDTH(33), .HEAD_REG(1)) u_h8 (.clk(clk));

  // push without a pop beside it, and the tail written in every cycle with room
  fifo_case #(.DEPTH(5), .WIDTH(16), .PUSH_ON_POP(0), .TAIL_WRITE(1)) u_t5 (.clk(clk));
  fifo_case #(.DEPTH(1), .WIDTH(8), .PUSH_ON_POP(0), .TAIL_WRITE(1)) u_t1 (.clk(clk));
  fifo_case #(.DEPTH(8), .WIDTH(33), .HEAD_REG(1), .PUSH_ON_POP(0)) u_p8 (.clk(clk));
  fifo_case #(.DEPTH(5), .WIDTH(16), .HEAD_REG(1), .PUSH_ON_POP(0), .TAIL_WRITE(1)) u_q5 (.clk(clk));

  initial begin
    int errors;
    int checks;
    wait (u_d5.done && u_d1.done && u_d8.done && u_h5.done && u_h1.done && u_h8.done && u_t5.done &&
          u_t1.done && u_p8.done && u_q5.done);
    errors = u_d5.errors + u_d1.errors + u_d8.errors + u_h5.errors + u_h1.errors + u_h8.errors +
        u_t5.errors + u_t1.errors + u_p8.errors + u_q5.errors;
    checks = u_d5.checks + u_d1.checks + u_d8.checks + u_h5.checks + u_h1.checks + u_h8.checks +
        u_t5.checks + u_t1.checks + u_p8.checks + u_q5.checks;
    if (errors == 0) begin
      $display("tb_fifo: PASS, %0d cycles checked, %0d pushes, %0d resets", checks,
               u_d5.pushes + u_d1.pushes + u_d8.pushes + u_h5.pushes + u_h1.pushes + u_h8.pushes +
               u_t5.pushes + u_t1.pushes + u_p8.pushes + u_q5.pushes,
               u_d5.resets + u_d1.resets + u_d8.resets + u_h5.resets + u_h1.resets + u_h8.resets +
               u_t5.resets + u_t1.resets + u_p8.resets + u_q5.resets);
    end else begin
      $display("tb_fifo: FAIL, %0d errors in %0d cycles", errors, checks);
      $fatal(1, "tb_fifo failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #2000000;
    $fatal(1, "tb_fifo: watchdog expired");
  end

endmodule
