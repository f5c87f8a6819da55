// A reset pulse between two clock edges must cancel an attempt of a disable iff property
module disable_iff_pulse;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic held = 1'b0;

  always #5 clk = ~clk;

  // register set by start, cleared by the asynchronous reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 1'b0;
    else held <= start;
  end

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> held)
  else $error("disable_iff_pulse: attempt not cancelled by the reset pulse");

  initial begin
    #12 rst_n = 1'b1;
    @(negedge clk) start = 1'b1;
    @(negedge clk) start = 1'b0;

    // reset pulse after the edge that sampled start and before the edge that checks held
    #1 rst_n = 1'b0;
    #1 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    $display("disable_iff_pulse: done");
    $finish;
  end

endmodule
