// Unit test of the round-robin arbiter against a pointer model

module arb_case #(
    parameter integer N = 5,
    parameter integer CYCLES = 5000
) (
    input wire clk
);

  reg rst_n = 1'b0;
  reg [N-1:0] req = '0;
  reg adv = 1'b0;
  wire [N-1:0] grant;

  integer errors = 0;
  integer grants = 0;
  bit done = 0;

  bl2_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .adv(adv),
      .grant(grant)
  );

  // REFERENCE
  // The search starts at the index after the last advanced grant and wraps.
  int next_index;

  function automatic [N-1:0] ref_grant(input [N-1:0] request, input int start);
    for (int k = 0; k < N; k++) begin
      int index;
      index = (start + k) % N;
      if (request[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  initial begin
    reg [N-1:0] want;
    next_index = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(199) == 0) begin
        rst_n = 1'b0;
        next_index = 0;
        #1 rst_n = 1'b1;
      end
      req = N'({$urandom(), $urandom()}) & N'({$urandom(), $urandom()});
      if ($urandom_range(3) == 0)
        req = (N'(1) << $urandom_range(N - 1)) | (N'(1) << $urandom_range(N - 1));
      if ($urandom_range(9) == 0) req = '1;
      adv = ($urandom_range(99) < 70);
      #1;
      want = ref_grant(req, next_index);
      if (grant !== want) begin
        errors++;
        $error("rr_arb N=%0d: grant %b for requests %b, expected %b", N, grant, req, want);
      end
      if (adv && want != '0) begin
        grants++;
        for (int index = 0; index < N; index++) if (want[index]) next_index = (index + 1) % N;
      end
    end
    done = 1;
  end

endmodule

module tb_rr_arb;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  arb_case #(.N(5)) u_n5 (.clk(clk));
  arb_case #(.N(1)) u_n1 (.clk(clk));
  arb_case #(.N(16)) u_n16 (.clk(clk));
  arb_case #(.N(56)) u_n56 (.clk(clk));

  initial begin
    int errors;
    wait (u_n5.done && u_n1.done && u_n16.done && u_n56.done);
    errors = u_n5.errors + u_n1.errors + u_n16.errors + u_n56.errors;
    if (errors == 0 && u_n5.grants > 0 && u_n16.grants > 0 && u_n56.grants > 0) begin
      $display("tb_rr_arb: PASS, %0d grants checked",
               u_n5.grants + u_n1.grants + u_n16.grants + u_n56.grants);
    end else begin
      $display("tb_rr_arb: FAIL, %0d errors", errors);
      $fatal(1, "tb_rr_arb failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #1000000;
    $fatal(1, "tb_rr_arb: watchdog expired");
  end

endmodule
