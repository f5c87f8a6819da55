// CRC-16/CCITT update over one data word, most significant bit first
module bl2_crc16 #(
    parameter integer DATA_W = 64
) (
    crc_in,
    data,
    crc_out
);

  input wire [15:0] crc_in;
  input wire [DATA_W-1:0] data;
  output wire [15:0] crc_out;

  // XOR MASKS
  // The serial update is run on symbols at elaboration, so that each output bit becomes one
  // balanced XOR tree instead of a chain through every data bit. Bit k of a term is set when
  // input bit k feeds it, with data in the low DATA_W bits and crc_in in the top 16.
  localparam integer TERM_W = DATA_W + 16;

  function [16*TERM_W-1:0] term_masks;
    input integer width;
    reg [16*TERM_W-1:0] state;
    reg [TERM_W-1:0] feedback;
    integer index;
    integer stage;
    begin
      for (stage = 0; stage < 16; stage = stage + 1) begin
        state[stage*TERM_W+:TERM_W] = {TERM_W{1'b0}};
        state[stage*TERM_W+width+stage] = 1'b1;
      end
      for (index = width - 1; index >= 0; index = index - 1) begin
        feedback = state[15*TERM_W+:TERM_W];
        feedback[index] = ~feedback[index];
        state = {state[15*TERM_W-1:0], feedback};
        state[5*TERM_W+:TERM_W] = state[5*TERM_W+:TERM_W] ^ feedback;
        state[12*TERM_W+:TERM_W] = state[12*TERM_W+:TERM_W] ^ feedback;
      end
      term_masks = state;
    end
  endfunction

  localparam [16*TERM_W-1:0] MASKS = term_masks(DATA_W);

  // OUTPUT BITS
  wire [TERM_W-1:0] terms = {crc_in, data};

  genvar out_index;
  generate
    for (out_index = 0; out_index < 16; out_index = out_index + 1) begin : g_out
      assign crc_out[out_index] = ^(terms & MASKS[out_index*TERM_W+:TERM_W]);
    end
  endgenerate

endmodule
