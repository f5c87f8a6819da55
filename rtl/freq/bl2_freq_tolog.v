// Event holding registers of the fabric requester, one per kind, sent to the log one a cycle
module bl2_freq_tolog #(
    parameter integer KINDS = 7,
    parameter integer PA_W = 48
) (
    clk,
    rst_n,
    set_valid,
    set_extra,
    set_code,
    set_addr,
    set_syndrome,
    held,
    evt_valid,
    evt_code,
    evt_addr,
    evt_syndrome,
    evt_lost_n
);

  input wire clk;
  input wire rst_n;
  input wire [KINDS-1:0] set_valid;  // bit 0 goes to the log first
  input wire [KINDS*3-1:0] set_extra;  // further events of the kind in the same cycle
  input wire [KINDS*8-1:0] set_code;
  input wire [KINDS*PA_W-1:0] set_addr;
  input wire [KINDS*16-1:0] set_syndrome;
  output wire [KINDS-1:0] held;  // a kind that is held takes no new event
  output reg evt_valid;
  output reg [7:0] evt_code;
  output reg [PA_W-1:0] evt_addr;
  output reg [15:0] evt_syndrome;
  output reg [3:0] evt_lost_n;  // events counted but not offered to the log

  integer k;

  reg [KINDS-1:0] held_q;
  reg [7:0] code_q[0:KINDS-1];
  reg [PA_W-1:0] addr_q[0:KINDS-1];
  reg [15:0] syndrome_q[0:KINDS-1];

  assign held = held_q;

  // LOWEST KIND FIRST
  reg [KINDS-1:0] send;

  always @* begin
    send = {KINDS{1'b0}};
    for (k = KINDS - 1; k >= 0; k = k - 1) begin
      if (held_q[k]) send = {{(KINDS - 1) {1'b0}}, 1'b1} << k;
    end
  end

  // EVENTS THAT FIND THEIR KIND TAKEN
  // The register keeps the older event, because the log keeps the first one, and the newer
  // events of the kind are counted only. Only kinds that cannot wait for their register (the
  // reject limit, poisoned fills and strays, at most eight events a cycle) reach this count.
  reg [KINDS-1:0] take;
  reg [5:0] lost_sum;

  always @* begin
    lost_sum = 6'd0;
    for (k = 0; k < KINDS; k = k + 1) begin
      take[k] = set_valid[k] && (!held_q[k] || send[k]);
      lost_sum = lost_sum + {3'd0, set_extra[k*3+:3]} + {5'd0, set_valid[k] && !take[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {KINDS{1'b0}};
      for (k = 0; k < KINDS; k = k + 1) begin
        code_q[k] <= 8'd0;
        addr_q[k] <= {PA_W{1'b0}};
        syndrome_q[k] <= 16'd0;
      end
      evt_valid <= 1'b0;
      evt_code <= 8'd0;
      evt_addr <= {PA_W{1'b0}};
      evt_syndrome <= 16'd0;
      evt_lost_n <= 4'd0;
    end else begin
      evt_valid <= (held_q != {KINDS{1'b0}});
      evt_lost_n <= (lost_sum > 6'd15) ? 4'd15 : lost_sum[3:0];
      for (k = 0; k < KINDS; k = k + 1) begin
        if (send[k]) begin
          held_q[k] <= 1'b0;
          evt_code <= code_q[k];
          evt_addr <= addr_q[k];
          evt_syndrome <= syndrome_q[k];
        end
        if (take[k]) begin
          held_q[k] <= 1'b1;
          code_q[k] <= set_code[k*8+:8];
          addr_q[k] <= set_addr[k*PA_W+:PA_W];
          syndrome_q[k] <= set_syndrome[k*16+:16];
        end
      end
    end
  end

endmodule
