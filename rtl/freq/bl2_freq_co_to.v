// Time-out of the remote cast-outs waiting for their home's answer
module bl2_freq_co_to #(
    parameter integer CO_TRK = 16,
    parameter integer CO_W = 4
) (
    clk,
    rst_n,
    ras_to_fresp,
    co_wait,
    take,
    due,
    pick
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TO_W-1:0] ras_to_fresp;  // counted in quarters, so bits [1:0] are not used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CO_TRK-1:0] co_wait;
  input wire take;  // the expiry of pick is acted on
  output reg due;
  output reg [CO_W-1:0] pick;

  integer t;

  // QUARTER TICKS
  reg [BL2_TO_W-3:0] tick_q;
  wire tick = (tick_q >= ras_to_fresp[BL2_TO_W-1:2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick_q <= {(BL2_TO_W - 2) {1'b0}};
    else tick_q <= tick ? {(BL2_TO_W - 2) {1'b0}} : tick_q + 1'b1;
  end

  // PER-ENTRY QUARTERS
  reg [2:0] quarter_q[0:CO_TRK-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < CO_TRK; t = t + 1) quarter_q[t] <= 3'd0;
    end else begin
      for (t = 0; t < CO_TRK; t = t + 1) begin
        if (!co_wait[t] || (take && (pick == t[CO_W-1:0]))) quarter_q[t] <= 3'd0;
        else if (tick && (quarter_q[t] != 3'd4)) quarter_q[t] <= quarter_q[t] + 3'd1;
      end
    end
  end

  // LOWEST EXPIRED ENTRY
  always @* begin
    due = 1'b0;
    pick = {CO_W{1'b0}};
    for (t = CO_TRK - 1; t >= 0; t = t - 1) begin
      if (co_wait[t] && (quarter_q[t] == 3'd4)) begin
        due = 1'b1;
        pick = t[CO_W-1:0];
      end
    end
  end

endmodule
