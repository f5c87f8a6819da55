// Lost snoop credit check of one requester slice, with the link re-init request
module bl2_freq_credit #(
    parameter integer LINKS = 3
) (
    clk,
    rst_n,
    lnk_up,
    live,
    credit_empty,
    credit_busy,
    evt_free,
    reinit,
    evt_valid,
    evt_link
);

  localparam integer LW = (LINKS > 0) ? LINKS : 1;

  input wire clk;
  input wire rst_n;
  input wire [LW-1:0] lnk_up;
  input wire [LW-1:0] live;
  input wire [LW-1:0] credit_empty;  // every credit toward the die is taken
  input wire [LW-1:0] credit_busy;  // an open request or cast-out can still bring one back
  input wire evt_free;  // the event register of this kind is free
  output reg [LW-1:0] reinit;
  output wire evt_valid;
  output reg [1:0] evt_link;

  integer l;

  // CHECK
  // A link is taken through init once per loss. The request is held off from the re-init until
  // the link has gone down, so that the cycles before the link layer reacts add no second event.
  reg [LW-1:0] wait_q;
  reg [LW-1:0] lost;
  reg lost_any;

  always @* begin
    evt_link = 2'd0;
    lost_any = 1'b0;
    for (l = LW - 1; l >= 0; l = l - 1) begin
      lost[l] = live[l] && credit_empty[l] && !credit_busy[l] && !wait_q[l];
      if (lost[l]) begin
        evt_link = l[1:0];
        lost_any = 1'b1;
      end
    end
  end

  assign evt_valid = lost_any && evt_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {LW{1'b0}};
      reinit <= {LW{1'b0}};
    end else begin
      for (l = 0; l < LW; l = l + 1) begin
        reinit[l] <= evt_valid && (evt_link == l[1:0]);
        if (evt_valid && (evt_link == l[1:0])) wait_q[l] <= 1'b1;
        else if (!lnk_up[l]) wait_q[l] <= 1'b0;
      end
    end
  end

endmodule
