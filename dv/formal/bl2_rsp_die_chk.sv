// Core requests of a die are answered within the answer bound of its own register values
module bl2_rsp_die_chk #(
    parameter integer CORES   = 16,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [CORES-1:0] core_req_valid,
    input wire [CORES-1:0] core_req_ready,
    input wire [CORES*6-1:0] core_req_tag,
    input wire [CORES-1:0] core_rsp_valid,
    input wire [CORES-1:0] core_rsp_ready,
    input wire [CORES*6-1:0] core_rsp_tag,
    input wire [CORES*3-1:0] core_rsp_status,
    input wire [CORES-1:0] core_rsp_beat,
    input wire enable,
    input wire [15:0] to_xi,
    input wire [15:0] to_mem,
    input wire [15:0] to_presp,
    input wire [15:0] to_fresp,
    input wire [15:0] to_link,
    input wire [15:0] to_fv,
    input wire [7:0] reject_limit,
    input wire [7:0] backoff
);

  localparam integer AGE_W = 48;
  localparam [AGE_W-1:0] TRACKERS = AGE_W'(LFC_TRK + IO_TRK);

  // ANSWER BOUND
  // The formula of the answer bound in the time-out rules, on the live registers.
  wire [AGE_W-1:0] xi = {{(AGE_W - 16) {1'b0}}, to_xi};
  wire [AGE_W-1:0] presp = {{(AGE_W - 16) {1'b0}}, to_presp};
  wire [AGE_W-1:0] fresp = {{(AGE_W - 16) {1'b0}}, to_fresp};
  wire [AGE_W-1:0] ack = {{(AGE_W - 16) {1'b0}}, to_link};
  wire [AGE_W-1:0] fv = {{(AGE_W - 16) {1'b0}}, to_fv};
  wire [AGE_W-1:0] wait_reject = {{(AGE_W - 8) {1'b0}}, backoff};
  wire [AGE_W-1:0] attempts = {{(AGE_W - 8) {1'b0}}, reject_limit} + 1'b1;

  wire [AGE_W-1:0] attempt = fv + xi + presp + (fresp << 2) + (ack << 2) + wait_reject;
  wire [AGE_W-1:0] request = attempts * (attempt + fresp + wait_reject);
  wire timer_off = (to_xi == 16'd0) || (to_mem == 16'd0) || (to_presp == 16'd0) || (to_fresp == 16'd0) ||
                   (to_link == 16'd0) || (to_fv == 16'd0);

  // A timer at 0 leaves its wait without a bound.
  wire [AGE_W-1:0] bound = timer_off ? {AGE_W{1'b1}} : TRACKERS * request;

  bl2_rsp_chk #(
      .CORES(CORES),
      .AGE_W(AGE_W)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_tag(core_req_tag),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(core_rsp_ready),
      .core_rsp_tag(core_rsp_tag),
      .core_rsp_status(core_rsp_status),
      .core_rsp_beat(core_rsp_beat),
      .bound(bound),
      .pause(!enable)
  );

endmodule

// Cycles in which the block is disabled do not count, because requests then wait in the ingress.
bind bl2_die bl2_rsp_die_chk #(
    .CORES  (CORES),
    .LFC_TRK(LFC_TRK),
    .IO_TRK (IO_TRK)
) u_bl2_rsp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .core_req_valid(core_req_valid),
    .core_req_ready(core_req_ready),
    .core_req_tag(core_req_tag),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_tag(core_rsp_tag),
    .core_rsp_status(core_rsp_status),
    .core_rsp_beat(core_rsp_beat),
    .enable(ras_enable),
    .to_xi(ras_to_xi),
    .to_mem(ras_to_mem),
    .to_presp(ras_to_presp),
    .to_fresp(ras_to_fresp),
    .to_link(ras_to_link),
    .to_fv(ras_to_fv),
    .reject_limit(ras_reject_limit),
    .backoff(ras_backoff)
);
