// Combined response time-outs of the snoop trackers: query timer, give-up timer and query count
module bl2_fsnp_to #(
    parameter integer SNP_TRK = 16
) (
    clk,
    rst_n,
    ras_to_cresp,
    ras_to_snp,
    ras_query_limit,
    trk_idle,
    trk_waiting,
    query_sent,
    expire_hold,
    query_want,
    expire_valid,
    expire_idx
);

  `include "bl2_regs.vh"

  localparam integer ST_W = $clog2(SNP_TRK);
  localparam integer TICK_W = BL2_TO_W - 2;

  input wire clk;
  input wire rst_n;
  input wire [BL2_TO_W-1:0] ras_to_cresp;
  input wire [BL2_TO_W-1:0] ras_to_snp;
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  input wire [SNP_TRK-1:0] trk_idle;  // tracker free, so its timers are held at zero
  input wire [SNP_TRK-1:0] trk_waiting;  // live, no combined response, not given up
  input wire [SNP_TRK-1:0] query_sent;
  input wire expire_hold;  // the event port is taken this cycle
  output wire [SNP_TRK-1:0] query_want;
  output reg expire_valid;
  output reg [ST_W-1:0] expire_idx;

  integer t;

  // QUARTER PRESCALERS
  // Each timer counts ticks of a quarter of its register value, so a wait expires between three
  // quarters of the value and the value. A value under 4 ticks every cycle, and 0 stops the timer.
  wire cresp_on = (ras_to_cresp != {BL2_TO_W{1'b0}});
  wire snp_on = (ras_to_snp != {BL2_TO_W{1'b0}});
  wire [TICK_W-1:0] cresp_quarter = ras_to_cresp[BL2_TO_W-1:2];
  wire [TICK_W-1:0] snp_quarter = ras_to_snp[BL2_TO_W-1:2];
  reg [TICK_W-1:0] cresp_count_q;
  reg [TICK_W-1:0] snp_count_q;
  wire cresp_tick = cresp_on && ((cresp_count_q + 1'b1) >= cresp_quarter);
  wire snp_tick = snp_on && ((snp_count_q + 1'b1) >= snp_quarter);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cresp_count_q <= {TICK_W{1'b0}};
      snp_count_q <= {TICK_W{1'b0}};
    end else begin
      cresp_count_q <= cresp_tick ? {TICK_W{1'b0}} : cresp_count_q + 1'b1;
      snp_count_q <= snp_tick ? {TICK_W{1'b0}} : snp_count_q + 1'b1;
    end
  end

  // PER-TRACKER TIMERS
  reg [2:0] cresp_age_q[0:SNP_TRK-1];
  reg [2:0] snp_age_q[0:SNP_TRK-1];
  reg [BL2_LIMITS_FIELD_W-1:0] queries_q[0:SNP_TRK-1];
  reg [SNP_TRK-1:0] pending_q;
  reg [SNP_TRK-1:0] cresp_due;
  reg [SNP_TRK-1:0] expire_want;

  always @* begin
    expire_valid = 1'b0;
    expire_idx = {ST_W{1'b0}};
    for (t = SNP_TRK - 1; t >= 0; t = t - 1) begin
      cresp_due[t] = trk_waiting[t] && cresp_on && (cresp_age_q[t] == 3'd4);
      expire_want[t] = trk_waiting[t] && ((snp_on && (snp_age_q[t] == 3'd4)) ||
          (cresp_due[t] && (queries_q[t] >= ras_query_limit)));
      if (expire_want[t] && !expire_hold) begin
        expire_valid = 1'b1;
        expire_idx = t[ST_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < SNP_TRK; t = t + 1) begin
        cresp_age_q[t] <= 3'd0;
        snp_age_q[t] <= 3'd0;
        queries_q[t] <= {BL2_LIMITS_FIELD_W{1'b0}};
      end
      pending_q <= {SNP_TRK{1'b0}};
    end else begin
      for (t = 0; t < SNP_TRK; t = t + 1) begin
        // A tracker is only taken while free, so its timers start from zero at the take.
        if (trk_idle[t]) begin
          cresp_age_q[t] <= 3'd0;
          snp_age_q[t] <= 3'd0;
          queries_q[t] <= {BL2_LIMITS_FIELD_W{1'b0}};
          pending_q[t] <= 1'b0;
        end else if (!trk_waiting[t]) begin
          pending_q[t] <= 1'b0;
        end else begin
          if (snp_tick && (snp_age_q[t] != 3'd4)) snp_age_q[t] <= snp_age_q[t] + 3'd1;

          // one query per elapsed TO_CRESP, up to the limit
          if (cresp_due[t] && (queries_q[t] < ras_query_limit)) begin
            cresp_age_q[t] <= 3'd0;
            queries_q[t] <= queries_q[t] + 1'b1;
            pending_q[t] <= 1'b1;
          end else begin
            if (cresp_tick && (cresp_age_q[t] != 3'd4)) cresp_age_q[t] <= cresp_age_q[t] + 3'd1;
            if (query_sent[t]) pending_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  assign query_want = pending_q & trk_waiting;

endmodule
