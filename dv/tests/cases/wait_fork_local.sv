// A wait on a task's local that forked processes share must not run before the task is called
module wait_fork_local;

  logic clk = 1'b0;
  bit started = 1'b0;
  string name = "other";

  always #5 clk = ~clk;

  task automatic count_down();
    int running = 3;
    for (int c = 1; c <= 3; c++) begin
      automatic int delay = c;
      fork
        begin
          repeat (delay) @(posedge clk);
          running--;
        end
      join_none
    end
    wait (running == 0);
    $display("wait_fork_local: count_down done");
  endtask

  // the task is called only for +TEST=count_down, and the wait must do nothing otherwise
  initial begin
    wait (started);
    if (name == "count_down") count_down();
  end

  initial begin
    void'($value$plusargs("TEST=%s", name));
    #1 started = 1'b1;
    #100 $display("wait_fork_local: done");
    $finish;
  end

endmodule
