// Round-robin arbiter with a one-hot grant
module bl2_rr_arb #(
    parameter integer N = 4
) (
    clk,
    rst_n,
    req,
    adv,
    grant
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire adv;
  output wire [N-1:0] grant;

  // PRIORITY MASK
  // Bits at and above the index after the last advanced grant are set.
  reg [N-1:0] upper_q;

  wire [N-1:0] req_upper = req & upper_q;
  wire [N-1:0] grant_upper = req_upper & (~req_upper + 1'b1);
  wire [N-1:0] grant_any = req & (~req + 1'b1);

  assign grant = (req_upper != {N{1'b0}}) ? grant_upper : grant_any;

  // ADVANCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= {N{1'b1}};
    end else if (adv && (grant != {N{1'b0}})) begin
      upper_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
