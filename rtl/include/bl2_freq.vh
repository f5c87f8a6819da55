// Fabric requester sizes, tracker and cast-out states, and the helpers its parts share

// SIZES
localparam integer NTRK = LFC_TRK + IO_TRK;
localparam integer TRK_W = BL2_TRK_ID_W;
localparam integer LW = (LINKS > 0) ? LINKS : 1;
localparam integer CRD_W = BL2_SNP_CRD_W;
localparam integer LIM_W = BL2_LIMITS_FIELD_W;
localparam [1:0] SLICE_NUM = SLICE_ID[1:0];
localparam integer CO_W = (CO_TRK > 1) ? $clog2(CO_TRK) : 1;
localparam integer IO_W = (IO_TRK > 1) ? $clog2(IO_TRK) : 1;

// TRACKER STATES
localparam [2:0] Q_IDLE = 3'd0;
localparam [2:0] Q_BCAST = 3'd1;  // waiting for credits and the send stage
localparam [2:0] Q_PRESP = 3'd2;  // broadcast out, partial responses arriving
localparam [2:0] Q_OWNED = 3'd3;  // combined non-reject, finals, data and fill outstanding
localparam [2:0] Q_REJECT = 3'd4;  // combined as reject, finals of the attempt outstanding
localparam [2:0] Q_BACKOFF = 3'd5;

// CAST-OUT ENTRY STATES
localparam [1:0] C_IDLE = 2'd0;
localparam [1:0] C_SEND = 2'd1;  // waiting for the send engine and a credit at the home
localparam [1:0] C_WAIT = 2'd2;  // sent, answer outstanding
localparam [1:0] C_BACKOFF = 2'd3;  // home rejected, retry after LIMITS.BACKOFF

// CAST-OUT SEND ENGINE
localparam [2:0] E_IDLE = 3'd0;
localparam [2:0] E_READ = 3'd1;  // both beats read from the cast-out buffer
localparam [2:0] E_CMD = 3'd2;
localparam [2:0] E_TAG = 3'd3;
localparam [2:0] E_DAT0 = 3'd4;
localparam [2:0] E_DAT1 = 3'd5;

// TRACKER NUMBERS IN FABRIC TAGS
// LFC trackers keep their number, and I/O trackers start at the I/O base.
function automatic [TRK_W-1:0] tag_of_index;
  input [TRK_W-1:0] index;
  begin
    if (index < LFC_TRK[TRK_W-1:0]) tag_of_index = index;
    else tag_of_index = BL2_IO_TRK_BASE[TRK_W-1:0] + index - LFC_TRK[TRK_W-1:0];
  end
endfunction

// HOME OF A LINE
function automatic [1:0] home_of;
  input [BL2_LINE_W-1:0] line;
  input [BL2_HOME_SHIFT_W-1:0] shift;
  input [BL2_HOME_MAP_W-1:0] map;
  reg [BL2_PA_W+17:0] wide;
  reg [1:0] index;
  begin
    wide = {18'd0, line, {BL2_LINE_OFF_W{1'b0}}};
    index = wide[{1'b0, shift}+:2];
    home_of = map[index*2+:2];
  end
endfunction

function [1:0] die_of_link;
  input [1:0] link;
  input [1:0] die;
  begin
    die_of_link = die + link + 2'd1;
  end
endfunction

function [1:0] link_of_die;
  input [1:0] other;
  input [1:0] die;
  begin
    link_of_die = other - die - 2'd1;
  end
endfunction

function is_exclusive;
  input [2:0] cmd;
  begin
    is_exclusive = (cmd == FC_READ_EX) || (cmd == FC_IO_WRITE);
  end
endfunction
