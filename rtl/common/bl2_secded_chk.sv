// Assertions on the SECDED decoder outputs, bound to every bl2_secded_dec
module bl2_secded_chk #(
    parameter integer DATA_W = 64
) (
    input wire [7:0] syndrome,
    input wire sbe,
    input wire dbe
);

  // PARAMETERS
  initial begin
    if (DATA_W < 1 || DATA_W > 120) $error("bl2_secded_dec: DATA_W %0d outside 1 to 120", DATA_W);
  end

  // FLAGS
  // The decoder is combinational, so these are checked whenever its inputs settle.
  always @* begin
    if (!$isunknown({sbe, dbe})) begin
      a_one_flag : assert (!(sbe && dbe))
      else $error("bl2_secded_dec: single and double error flagged together");
      a_clean : assert ((syndrome == 8'd0) == (!sbe && !dbe))
      else $error("bl2_secded_dec: syndrome %02h does not match the flags", syndrome);
    end
  end

endmodule

bind bl2_secded_dec bl2_secded_chk #(
    .DATA_W(DATA_W)
) u_bl2_secded_chk (
    .syndrome(syndrome),
    .sbe(sbe),
    .dbe(dbe)
);
