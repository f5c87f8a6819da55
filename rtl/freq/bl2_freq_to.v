// Partial-response and data time-outs of the fabric requester's trackers
module bl2_freq_to #(
    parameter integer NTRK = 56,
    parameter integer TRK_W = 6
) (
    clk,
    rst_n,
    ras_to_presp,
    ras_to_fresp,
    presp_wait,
    presp_take,
    presp_due,
    presp_pick,
    data_wait,
    data_take,
    data_due,
    data_pick
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TO_W-1:0] ras_to_presp;  // counted in quarters, so bits [1:0] are not used
  input wire [BL2_TO_W-1:0] ras_to_fresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NTRK-1:0] presp_wait;
  input wire presp_take;  // the expiry of presp_pick is acted on
  output reg presp_due;
  output reg [TRK_W-1:0] presp_pick;
  input wire [NTRK-1:0] data_wait;
  input wire data_take;
  output reg data_due;
  output reg [TRK_W-1:0] data_pick;

  integer t;

  // QUARTER TICKS
  // Each wait counts ticks of its timer's prescaler and expires on the fourth, so it lasts
  // between three quarters of the value and the value.
  reg [BL2_TO_W-3:0] presp_tick_q;
  reg [BL2_TO_W-3:0] data_tick_q;
  wire presp_tick = (presp_tick_q >= ras_to_presp[BL2_TO_W-1:2]);
  wire data_tick = (data_tick_q >= ras_to_fresp[BL2_TO_W-1:2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presp_tick_q <= {(BL2_TO_W - 2) {1'b0}};
      data_tick_q <= {(BL2_TO_W - 2) {1'b0}};
    end else begin
      presp_tick_q <= presp_tick ? {(BL2_TO_W - 2) {1'b0}} : presp_tick_q + 1'b1;
      data_tick_q <= data_tick ? {(BL2_TO_W - 2) {1'b0}} : data_tick_q + 1'b1;
    end
  end

  // PER-TRACKER QUARTERS
  reg [2:0] presp_quarter_q[0:NTRK-1];
  reg [2:0] data_quarter_q[0:NTRK-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < NTRK; t = t + 1) begin
        presp_quarter_q[t] <= 3'd0;
        data_quarter_q[t] <= 3'd0;
      end
    end else begin
      for (t = 0; t < NTRK; t = t + 1) begin
        if (!presp_wait[t] || (presp_take && (presp_pick == t[TRK_W-1:0])))
          presp_quarter_q[t] <= 3'd0;
        else if (presp_tick && (presp_quarter_q[t] != 3'd4))
          presp_quarter_q[t] <= presp_quarter_q[t] + 3'd1;

        if (!data_wait[t] || (data_take && (data_pick == t[TRK_W-1:0])))
          data_quarter_q[t] <= 3'd0;
        else if (data_tick && (data_quarter_q[t] != 3'd4))
          data_quarter_q[t] <= data_quarter_q[t] + 3'd1;
      end
    end
  end

  // LOWEST EXPIRED TRACKER
  always @* begin
    presp_due = 1'b0;
    presp_pick = {TRK_W{1'b0}};
    data_due = 1'b0;
    data_pick = {TRK_W{1'b0}};
    for (t = NTRK - 1; t >= 0; t = t - 1) begin
      if (presp_wait[t] && (presp_quarter_q[t] == 3'd4)) begin
        presp_due = 1'b1;
        presp_pick = t[TRK_W-1:0];
      end
      if (data_wait[t] && (data_quarter_q[t] == 3'd4)) begin
        data_due = 1'b1;
        data_pick = t[TRK_W-1:0];
      end
    end
  end

endmodule
