module bl2_watchdog (
    input logic clk,
    input logic rst_n,
    input logic progress
);

  import bl2_tb_pkg::*;

  longint idle_limit = 20000;
  longint total_limit = 2000000;
  longint cycles;
  longint idle_cycles;
  bit     tripped;

  task automatic set_limits(longint idle, longint total);
    idle_limit = idle;
    total_limit = total;
  endtask

  // A test that waits on purpose longer than the idle limit calls kick().
  function automatic void kick();
    idle_cycles = 0;
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (progress || !rst_n) idle_cycles = 0;
    else idle_cycles++;
    if (!tripped && (idle_cycles > idle_limit || cycles > total_limit)) begin
      tripped = 1;
      tb_fail("watchdog", idle_cycles > idle_limit ?
              $sformatf("no transfer at any port for %0d cycles (cycle %0d)", idle_cycles, cycles) :
              $sformatf("test ran past its bound of %0d cycles", total_limit));
    end else if (tripped) begin
      // one cycle later, so that the testbench can print what was still in flight
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
