// Extended Hamming SECDED encoder with eight check bits
module bl2_secded_enc #(
    parameter integer DATA_W = 64
) (
    data,
    check
);

  input wire [DATA_W-1:0] data;
  output wire [7:0] check;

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

  // HAMMING CHECK BITS
  wire [6:0] hamming;

  genvar bit_index;
  genvar data_index;
  generate
    for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin : g_check
      wire [DATA_W-1:0] covered;
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_cover
        if (((data_pos(data_index) >> bit_index) % 2) == 1) begin : g_in
          assign covered[data_index] = data[data_index];
        end else begin : g_out
          assign covered[data_index] = 1'b0;
        end
      end
      assign hamming[bit_index] = ^covered;
    end
  endgenerate

  // OVERALL PARITY
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
