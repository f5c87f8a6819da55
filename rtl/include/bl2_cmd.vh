// Benson-L2 core commands, response status and cross-interrogate kinds

// CORE COMMANDS (4 bits, 7 to 15 undefined)
localparam [3:0] CMD_FETCH_RO  = 4'd0;
localparam [3:0] CMD_FETCH_EX  = 4'd1;
localparam [3:0] CMD_FETCH_CEX = 4'd2;
localparam [3:0] CMD_PREFETCH  = 4'd3;
localparam [3:0] CMD_STORE     = 4'd4;
localparam [3:0] CMD_DEMOTE    = 4'd5;
localparam [3:0] CMD_UNTOUCH   = 4'd6;
localparam [3:0] CMD_LAST      = 4'd6;               // highest defined code

// REQUEST CLASSES
localparam CLASS_FETCH = 1'b0;                       // fetches, prefetch
localparam CLASS_STORE = 1'b1;                       // store, demote, untouch

// RESPONSE STATUS
localparam [2:0] ST_GRANT_RO = 3'd0;                 // two data beats
localparam [2:0] ST_GRANT_EX = 3'd1;                 // two data beats
localparam [2:0] ST_DONE     = 3'd2;                 // one beat, no data
localparam [2:0] ST_DROPPED  = 3'd3;                 // prefetch dropped
localparam [2:0] ST_POISON   = 3'd4;                 // two beats, data unusable
localparam [2:0] ST_ERROR    = 3'd5;                 // illegal or failed request

// CROSS-INTERROGATE KINDS
localparam XI_INV    = 1'b0;
localparam XI_DEMOTE = 1'b1;
