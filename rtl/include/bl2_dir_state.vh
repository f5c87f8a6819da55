// Benson-L2 directory state codes and entry layout

// STATE CODES
localparam [3:0] DS_INV         = 4'd0;
localparam [3:0] DS_DEL         = 4'd1;
localparam [3:0] DS_RSV         = 4'd2;
localparam [3:0] DS_MC_RO       = 4'd3;
localparam [3:0] DS_IM_RO       = 4'd4;
localparam [3:0] DS_IM_RO_CH    = 4'd5;
localparam [3:0] DS_IM_MC_RO    = 4'd6;
localparam [3:0] DS_IM_MC_RO_CH = 4'd7;
localparam [3:0] DS_IM_EX       = 4'd8;
localparam [3:0] DS_IM_EX_CH    = 4'd9;
localparam [3:0] DS_IM_CX       = 4'd10;
localparam [3:0] DS_IM_CX_CH    = 4'd11;
localparam [3:0] DS_IM_CX_LC    = 4'd12;             // LC implies CH
localparam [3:0] DS_IOLOCK      = 4'd13;
// 14 and 15 are never written; a read of either is a tag error

// ENTRY FIELDS, LOW BIT FIRST: vector, state, tag, then SECDED over the 48 bits
localparam integer DIR_VEC_LSB   = 0;
localparam integer DIR_STATE_LSB = 16;
localparam integer DIR_TAG_LSB   = 20;
localparam integer DIR_TAG_W     = 28;               // full size, PA[47:20]
localparam integer DIR_INFO_W    = 48;               // vector + state + tag
localparam integer DIR_ENTRY_W   = 56;               // with 8 check bits
