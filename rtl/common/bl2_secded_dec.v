// Extended Hamming SECDED decoder that corrects one bit and detects two
module bl2_secded_dec #(
    parameter integer DATA_W = 64
) (
    data,
    check,
    data_out,
    syndrome,
    sbe,
    dbe
);

  input wire [DATA_W-1:0] data;
  input wire [7:0] check;
  output wire [DATA_W-1:0] data_out;
  output wire [7:0] syndrome;
  output wire sbe;
  output wire dbe;

  // Hamming position of data bit index, skipping the powers of two
  function integer data_pos;
    input integer index;
    integer candidate;
    integer seen;
    begin
      candidate = 0;
      seen = -1;
      while (seen < index) begin
        candidate = candidate + 1;
        if ((candidate & (candidate - 1)) != 0) seen = seen + 1;
      end
      data_pos = candidate;
    end
  endfunction

  localparam [31:0] LAST_POS = data_pos(DATA_W - 1);

  // SYNDROME
  wire [7:0] check_calc;

  bl2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .check(check_calc)
  );

  wire [6:0] position = check_calc[6:0] ^ check[6:0];
  wire parity_error = check_calc[7] ^ check[7] ^ (^position);

  assign syndrome = {parity_error, position};

  // CLASSIFY
  // An odd error count whose syndrome names no code position is three or more flips, so it
  // is reported as uncorrectable rather than miscorrected. Check bits stay valid positions even
  // where a narrow word leaves them above the last data position.
  wire position_check = ((position & (position - 7'd1)) == 7'd0);
  wire position_valid = ({25'd0, position} <= LAST_POS) | position_check;

  assign sbe = parity_error & position_valid;
  assign dbe = (~parity_error & (position != 7'd0)) | (parity_error & ~position_valid);

  // CORRECT
  genvar data_index;
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_fix
      localparam [31:0] POS = data_pos(data_index);
      assign data_out[data_index] = data[data_index] ^ (parity_error & ({25'd0, position} == POS));
    end
  endgenerate

endmodule
