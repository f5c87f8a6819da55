// Snooper sizes, snoop tracker states and roles, and the link helpers its parts share

// SIZES
localparam integer NREQ = LFC_TRK + IO_TRK;
localparam integer LW = (LINKS > 0) ? LINKS : 1;
localparam integer ST_W = $clog2(SNP_TRK);
localparam integer READS = 8;  // memory read slots, one AXI ID each
localparam integer RS_W = 3;
localparam integer FLIGHT = 8;  // snoop-queue passes between P0 and their result
localparam integer FL_W = 3;
localparam integer OUT_DEPTH = 8;
localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
localparam integer OUT_W = 3 + R2_PAY_W;
// snoop queue entry: link, rtag, seq, cmd, flags, line, of which a link's own queue keeps all
// but the link
localparam integer SQ_ENTRY_W = FB_RTAG_W + FB_SEQ_W + 3 + 4 + BL2_LINE_W;
localparam integer SQ_W = 2 + SQ_ENTRY_W;
localparam [5:0] QUEUE_TRK_BASE = 6'd32;
localparam [31:0] ROOM_MAX_WORD = OUT_DEPTH - 2;
localparam [7:0] ROOM_MAX = ROOM_MAX_WORD[7:0];

// SNOOP TRACKER STATES
localparam [3:0] T_FREE = 4'd0;
localparam [3:0] T_WAIT = 4'd1;  // combined response outstanding
localparam [3:0] T_READ = 4'd2;  // memory read to issue
localparam [3:0] T_MEM = 4'd3;  // memory or array beats arriving
localparam [3:0] T_DTAG = 4'd4;
localparam [3:0] T_DATA = 4'd5;
localparam [3:0] T_FRESP = 4'd6;
localparam [3:0] T_XI = 4'd7;  // XI job to post
localparam [3:0] T_XI_WAIT = 4'd8;
localparam [3:0] T_DIRECT = 4'd9;  // bank read of the IM line to issue
localparam [3:0] T_APPLY = 4'd10;  // apply pass to issue
localparam [3:0] T_APPLY_WAIT = 4'd11;
localparam [3:0] T_WBACK = 4'd12;  // poisoned write-back to this die's memory after giving up

// SNOOP TRACKER ROLES
localparam [1:0] ROLE_HOME = 2'd0;  // owes memory data
localparam [1:0] ROLE_IM = 2'd1;  // sources its IM line
localparam [1:0] ROLE_RO = 2'd2;  // gives up a read-only copy to an exclusive request
localparam [5:0] XI_TRK_BASE = 6'd16;  // XI jobs share the I/O job port above its trackers
localparam integer CO_SLOTS = 4;  // incoming cast-out lines held at once

// LINKS
function [1:0] link_index;
  input [LW-1:0] onehot;
  integer k;
  begin
    link_index = 2'd0;
    for (k = 0; k < LW; k = k + 1) begin
      if (onehot[k]) link_index = k[1:0];
    end
  end
endfunction

function link_live;
  input [LW-1:0] up;
  input [1:0] link;
  integer k;
  begin
    link_live = 1'b0;
    for (k = 0; k < LW; k = k + 1) begin
      if (link == k[1:0]) link_live = up[k];
    end
  end
endfunction

// TRACKER SELECTS
// Each bit is decided by its own OR over the bits below it, which stays shallow where the
// two's-complement form would build a carry chain.
function [SNP_TRK-1:0] trk_first;
  input [SNP_TRK-1:0] req;
  integer k;
  reg [SNP_TRK-1:0] below;
  begin
    trk_first = {SNP_TRK{1'b0}};
    for (k = 0; k < SNP_TRK; k = k + 1) begin
      below = ~({SNP_TRK{1'b1}} << k);
      trk_first[k] = req[k] && ((req & below) == {SNP_TRK{1'b0}});
    end
  end
endfunction

function [ST_W-1:0] trk_index;
  input [SNP_TRK-1:0] onehot;
  integer k;
  begin
    trk_index = {ST_W{1'b0}};
    for (k = 0; k < SNP_TRK; k = k + 1) begin
      if (onehot[k]) trk_index = trk_index | k[ST_W-1:0];
    end
  end
endfunction
