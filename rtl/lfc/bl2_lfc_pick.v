// Round-robin pick of one tracker's request into an output register held until taken
module bl2_lfc_pick #(
    parameter integer N = 48,
    parameter integer W = 8
) (
    clk,
    rst_n,
    req,
    fields,
    alt_valid,
    alt_fields,
    ready,
    out_valid,
    out_fields,
    pick,
    alt_pick
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire [N*W-1:0] fields;
  input wire alt_valid;  // taken only when no tracker requests
  input wire [W-1:0] alt_fields;
  input wire ready;
  output wire out_valid;
  output wire [W-1:0] out_fields;
  output wire [N-1:0] pick;
  output wire alt_pick;

  reg valid_q;
  reg [W-1:0] fields_q;

  wire load = !valid_q || ready;
  wire any_req = (req != {N{1'b0}});
  wire adv = load && any_req;
  wire [N-1:0] grant;

  bl2_rr_arb #(
      .N(N)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .adv  (adv),
      .grant(grant)
  );

  // FIELD SELECT
  reg [W-1:0] sel;
  integer index;

  always @(*) begin
    sel = {W{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      if (grant[index]) sel = sel | fields[index*W+:W];
    end
  end

  // OUTPUT REGISTER
  assign alt_pick = alt_valid && load && !any_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else if (load) valid_q <= adv || alt_pick;
  end

  always @(posedge clk) begin
    if (adv) fields_q <= sel;
    else if (alt_pick) fields_q <= alt_fields;
  end

  assign out_valid = valid_q;
  assign out_fields = fields_q;
  assign pick = adv ? grant : {N{1'b0}};

endmodule
