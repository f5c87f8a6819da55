// State of one I/O tracker, from allocation to its last returned beat
module bl2_io_trk_entry #(
    parameter integer CORES = 16,
    parameter integer IO_TRK = 8,
    parameter integer PORT_W = 1,
    parameter integer TAG_W = 5,
    parameter integer STRB_W = 64
) (
    clk,
    rst_n,
    alloc_me,
    alloc_write,
    alloc_strb,
    alloc_line,
    alloc_dep,
    alloc_port,
    alloc_tag,
    trk_busy,
    res_me,
    res_code,
    res_way,
    res_xi_vec,
    res_xi_kind,
    res_vic_valid,
    res_vic_line,
    res_vic_vec,
    dat_me,
    dat_beat,
    dat_poison,
    hq_me,
    hq_beat,
    hq_poison,
    pass_me,
    xi_me,
    xi_done_me,
    mrd_me,
    drain_me,
    drain_mem_done_me,
    ret_last_me,
    wr_done_me,
    state,
    want_pass,
    want_mem_read,
    want_xi,
    want_drain,
    want_mem_write,
    write,
    busy,
    line,
    ptype,
    xi_vec,
    xi_kind,
    port,
    tag,
    strb,
    merge,
    err,
    way,
    vic_xi,
    vic_line,
    act,
    vic,
    pin,
    fab_on,
    fab_busy,
    fab_released,
    fab_me,
    go_me,
    go_data,
    rej_me,
    rej_kind,
    want_fab,
    fab_cmd,
    fab_first,
    fab_done,
    pass_merge,
    alloc_win,
    claim,
    win,
    owned,
    ras_reject_limit,
    want_giveup,
    giveup_me,
    home_local
);

`include "bl2_defs.vh"
`include "bl2_pass.vh"
`include "bl2_cmd.vh"
`include "bl2_fabric.vh"
`include "bl2_regs.vh"

  localparam integer LINE_W = BL2_LINE_W;

  // States, also decoded by the bound checker of bl2_io_trk
  localparam [3:0] T_FREE = 4'd0;
  localparam [3:0] T_ORDER = 4'd1;  // waits for older trackers on the same line
  localparam [3:0] T_PASS = 4'd2;
  localparam [3:0] T_RESULT = 4'd3;
  localparam [3:0] T_DATA = 4'd4;  // hit data from P6 or memory data arriving
  localparam [3:0] T_MEMRD = 4'd5;
  localparam [3:0] T_XI = 4'd6;
  localparam [3:0] T_XIWAIT = 4'd7;
  localparam [3:0] T_MEMWR = 4'd8;
  localparam [3:0] T_DRAIN = 4'd9;  // buffer being read out
  localparam [3:0] T_WRWAIT = 4'd10;
  localparam [3:0] T_RET = 4'd11;  // read data or write done to return to the front
  localparam [3:0] T_WAIT = 4'd12;  // backoff after meeting another tracker's line
  localparam [3:0] T_FAB = 4'd13;  // fabric request, steps in fab_q
  localparam [3:0] T_GIVEUP = 4'd14;  // owned write given up, poisoned write-back to hand off

  // Wait between passes of a lookup that meets another tracker
  localparam [4:0] MEET_BACKOFF = 5'd16;

  input wire clk;
  input wire rst_n;
  input wire alloc_me;
  input wire alloc_write;
  input wire [STRB_W-1:0] alloc_strb;
  input wire [LINE_W-1:0] alloc_line;
  input wire [IO_TRK-1:0] alloc_dep;
  input wire [PORT_W-1:0] alloc_port;
  input wire [TAG_W-1:0] alloc_tag;
  input wire [IO_TRK-1:0] trk_busy;
  input wire res_me;
  input wire [3:0] res_code;
  input wire [3:0] res_way;
  input wire [CORES-1:0] res_xi_vec;
  input wire res_xi_kind;
  input wire res_vic_valid;
  input wire [LINE_W-1:0] res_vic_line;
  input wire [CORES-1:0] res_vic_vec;
  input wire dat_me;
  input wire dat_beat;
  input wire dat_poison;
  input wire hq_me;
  input wire hq_beat;
  input wire hq_poison;
  input wire pass_me;
  input wire xi_me;
  input wire xi_done_me;
  input wire mrd_me;
  input wire drain_me;
  input wire drain_mem_done_me;
  input wire ret_last_me;
  input wire wr_done_me;
  output wire [3:0] state;
  output wire want_pass;
  output wire want_mem_read;
  output wire want_xi;
  output wire want_drain;
  output wire want_mem_write;  // drain as a memory write, else a return to the front
  output wire write;
  output wire busy;
  output wire [LINE_W-1:0] line;
  output wire [3:0] ptype;
  output wire [CORES-1:0] xi_vec;
  output wire xi_kind;
  output wire [PORT_W-1:0] port;
  output wire [TAG_W-1:0] tag;
  output wire [STRB_W-1:0] strb;
  output wire merge;
  output wire err;
  output wire [3:0] way;
  output wire vic_xi;
  output wire [LINE_W-1:0] vic_line;
  output wire act;
  output wire vic;
  output wire pin;
  input wire fab_on;  // a live link: a miss is broadcast
  input wire fab_busy;  // requester entry not yet idle from the last request
  input wire fab_released;  // attempt combined as a reject, the line is not held
  input wire fab_me;
  input wire go_me;
  input wire go_data;  // the combined response names data that comes over the fabric
  input wire rej_me;
  input wire [1:0] rej_kind;
  output wire want_fab;
  output wire [2:0] fab_cmd;
  output wire fab_first;
  output wire fab_done;
  output wire pass_merge;  // books the read slots, so that a miss chooses a victim
  input wire alloc_win;
  output wire claim;  // holds the start of its line for the lookup that met a holder
  output wire win;  // window job, the line field holds the window line index
  output wire owned;  // write whose combine gave it the line
  input wire [BL2_LIMITS_FIELD_W-1:0] ras_reject_limit;
  output wire want_giveup;
  input wire giveup_me;  // the write-back intake took the line
  input wire home_local;  // the line is homed on this die

  reg [3:0] state_q;
  reg write_q;
  reg merge_q;  // write with strobe holes
  reg [STRB_W-1:0] strb_q;
  reg err_q;  // answered SLVERR
  reg [LINE_W-1:0] line_q;
  reg [3:0] ptype_q;
  reg [IO_TRK-1:0] dep_q;
  reg [1:0] beats_q;
  reg [CORES-1:0] xi_vec_q;
  reg xi_kind_q;
  reg vic_xi_q;  // XI job for the victim of a write that missed
  reg vic_q;
  reg [LINE_W-1:0] vic_line_q;
  reg [PORT_W-1:0] port_q;
  reg [TAG_W-1:0] tag_q;
  reg act_q;
  reg pin_q;
  reg [3:0] way_q;
  reg [4:0] wait_q;
  reg [BL2_LIMITS_FIELD_W:0] noway_q;  // lookups of an owned write that found no way
  reg gu_mem_q;  // owned write given up, its merged line on its way to this die's memory

  wire [1:0] beats_next = beats_q | ({1'b0, dat_me && !dat_beat} | {dat_me && dat_beat, 1'b0}) |
      ({1'b0, hq_me && !hq_beat} | {hq_me && hq_beat, 1'b0});
  wire vic_has_copies = res_vic_valid && (res_vic_vec != {CORES{1'b0}});
  wire lookup = (ptype_q == PT_IO_READ) || (ptype_q == PT_IO_WRITE);
  wire poison_in;

  // FABRIC REQUEST
  // A miss with a live link broadcasts, FC_IO_READ or FC_IO_WRITE. A read answers from the
  // fabric data, or from local memory when the combine names this die's memory. A write that
  // owns the line after its combine looks the line up again as a miss that chooses a victim,
  // and installs it by a fill pass with the data already in its buffer. Until its fill the
  // tracker keeps the line and never fails on a meeting, because the other dies have given
  // their copies up.
  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_REQ = 2'd1;  // waiting for the requester entry
  localparam [1:0] F_WAIT = 2'd2;  // broadcast, combine outstanding
  localparam [1:0] F_DATA = 2'd3;  // go received, fabric data outstanding

  reg [1:0] fab_q;
  reg [1:0] fab_beats_q;
  reg tried_q;  // a request of this line operation went to the fabric
  reg owned_q;  // a write whose combine gave it the line
  reg have_data_q;  // buffer holds the line, no memory read before the fill
  reg copy_q;  // write that broadcast from a multicopy hit, the local data is current

  wire hq_fab = hq_me && (fab_q != F_IDLE);
  wire [1:0] fab_beats_next = fab_beats_q | {hq_fab && hq_beat, hq_fab && !hq_beat};
  wire fab_start = (state_q == T_RESULT) && res_me && fab_on && !owned_q &&
      ((res_code == RC_MISS) || ((res_code == RC_FABRIC) && write_q) ||
       ((res_code == RC_NO_WAY) && write_q && (ptype_q != PT_FILL)));
  wire go_local = go_me && !go_data;

  // Fabric data poisons a write only where it fills strobe holes, and never a write that keeps
  // its multicopy, whose fabric data is not used.
  assign poison_in = (dat_me && dat_poison) || (hq_me && hq_poison && merge_q && !copy_q);
  wire data_in = (fab_q == F_DATA) && (fab_beats_next == 2'b11);
  reg fab_exit;
  reg fab_fail;
  reg [3:0] fab_next;
  reg owned_next;

  always @* begin
    fab_exit = 1'b0;
    fab_fail = 1'b0;
    fab_next = T_PASS;
    owned_next = 1'b0;
    if (state_q == T_FAB) begin
      if ((fab_q == F_REQ) && !fab_on) begin
        fab_exit = 1'b1;
      end else if (((fab_q == F_WAIT) || (fab_q == F_DATA)) && rej_me) begin
        // a data time-out at the requester reissues even after go
        fab_exit = 1'b1;
        if (rej_kind != FJ_RETRY) begin
          fab_fail = 1'b1;
          fab_next = T_RET;
        end
      end else if (((fab_q == F_WAIT) && go_local) || data_in) begin
        fab_exit = 1'b1;
        owned_next = write_q;
        if (!write_q) fab_next = go_local ? T_MEMRD : T_RET;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_q <= F_IDLE;
      fab_beats_q <= 2'b00;
      tried_q <= 1'b0;
      owned_q <= 1'b0;
      have_data_q <= 1'b0;
      copy_q <= 1'b0;
    end else begin
      if (alloc_me) begin
        tried_q <= 1'b0;
        owned_q <= 1'b0;
        have_data_q <= 1'b0;
        copy_q <= 1'b0;
      end
      if (fab_start) copy_q <= (res_code == RC_FABRIC);
      else if ((state_q == T_RESULT) && res_me && (res_code == RC_MISS) && owned_q) copy_q <= 1'b0;
      if (fab_me) begin
        fab_beats_q <= 2'b00;
        tried_q <= 1'b1;
      end else begin
        fab_beats_q <= fab_beats_next;
      end

      if (fab_start) fab_q <= F_REQ;
      else if (fab_exit) fab_q <= F_IDLE;
      else if (fab_me) fab_q <= F_WAIT;
      else if ((fab_q == F_WAIT) && go_me) fab_q <= F_DATA;

      // A merge whose combine names this die's memory still reads it before the fill.
      if (fab_exit && owned_next) begin
        owned_q <= 1'b1;
        have_data_q <= data_in || !merge_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= T_FREE;
      write_q <= 1'b0;
      merge_q <= 1'b0;
      strb_q <= {STRB_W{1'b0}};
      err_q <= 1'b0;
      line_q <= {LINE_W{1'b0}};
      ptype_q <= PT_IO_READ;
      dep_q <= {IO_TRK{1'b0}};
      beats_q <= 2'b00;
      xi_vec_q <= {CORES{1'b0}};
      xi_kind_q <= XI_INV;
      vic_xi_q <= 1'b0;
      vic_q <= 1'b0;
      vic_line_q <= {LINE_W{1'b0}};
      port_q <= {PORT_W{1'b0}};
      tag_q <= {TAG_W{1'b0}};
      act_q <= 1'b0;
      pin_q <= 1'b0;
      way_q <= 4'd0;
      wait_q <= 5'd0;
      noway_q <= {(BL2_LIMITS_FIELD_W + 1) {1'b0}};
      gu_mem_q <= 1'b0;
    end else begin
      dep_q <= dep_q & trk_busy;
      beats_q <= beats_next;
      if (write_q && poison_in) err_q <= 1'b1;

      case (state_q)
        T_FREE: begin
          if (alloc_me) begin
            state_q <= T_ORDER;
            write_q <= alloc_write;
            merge_q <= alloc_write && (alloc_strb != {STRB_W{1'b1}});
            strb_q <= alloc_write ? alloc_strb : {STRB_W{1'b0}};
            err_q <= 1'b0;
            line_q <= alloc_line;
            ptype_q <= alloc_write ? PT_IO_WRITE : PT_IO_READ;
            dep_q <= alloc_dep;
            beats_q <= 2'b00;
            xi_vec_q <= {CORES{1'b0}};
            vic_xi_q <= 1'b0;
            vic_q <= 1'b0;
            port_q <= alloc_port;
            tag_q <= alloc_tag;
            act_q <= 1'b0;
            pin_q <= 1'b0;
            noway_q <= {(BL2_LIMITS_FIELD_W + 1) {1'b0}};
            gu_mem_q <= 1'b0;
          end
        end
        T_ORDER: begin
          if ((dep_q & trk_busy) == {IO_TRK{1'b0}}) state_q <= T_PASS;
        end
        T_PASS: begin
          if (pass_me) state_q <= T_RESULT;
        end
        T_RESULT: begin
          if (res_me) begin
            // A lookup that met another tracker is not active on the line, so that a tracker
            // of another class that holds the line is not refused in turn. The set hold at P0
            // makes the activity or start hold taken at the result visible to every later pass.
            act_q <= owned_q || !((res_code == RC_CONFLICT) && lookup);
            case (res_code)
              RC_DONE, RC_GRANT, RC_POISON: begin
                // a merge reports the poison of both array beats on the data port
                state_q <= (!write_q || pass_merge) ? T_DATA : T_RET;
              end
              RC_FILLED: begin
                state_q <= T_RET;
              end
              RC_MISS: begin
                if (fab_on && !owned_q) begin
                  pin_q <= 1'b0;
                  state_q <= T_FAB;
                end else if (owned_q && copy_q) begin
                  // The copy left before the owned pass, which booked no read slots and so
                  // chose no victim. The next pass allocates as a write that missed.
                  state_q <= T_PASS;
                end else if (!owned_q && !home_local) begin
                  // no die live to reach the home
                  err_q <= 1'b1;
                  state_q <= T_RET;
                end else if (!write_q) begin
                  state_q <= T_MEMRD;
                end else if (!merge_q && !owned_q) begin
                  state_q <= T_MEMWR;
                end else begin
                  // allocate as a fetch miss does, with the victim protected until the fill
                  ptype_q <= PT_FILL;
                  pin_q <= 1'b1;
                  way_q <= res_way;
                  vic_q <= res_vic_valid;
                  vic_line_q <= res_vic_line;
                  xi_vec_q <= res_vic_vec;
                  xi_kind_q <= XI_INV;
                  vic_xi_q <= vic_has_copies;
                  state_q <= vic_has_copies ? T_XI : (have_data_q ? T_PASS : T_MEMRD);
                end
              end
              RC_FABRIC: begin
                // A write of a line kept here as a multicopy broadcasts FC_IO_WRITE and then
                // passes again as the owner. With no live link it is refused, because a write
                // to memory would leave the copies here stale.
                if (!write_q) begin
                  state_q <= T_MEMRD;
                end else if (fab_on && !owned_q) begin
                  // Pin the copy until the owned pass, because after a Local IM Hit combine
                  // no other data for the line comes back.
                  pin_q <= 1'b1;
                  way_q <= res_way;
                  state_q <= T_FAB;
                end else begin
                  err_q <= 1'b1;
                  state_q <= T_RET;
                end
              end
              RC_XI: begin
                pin_q <= 1'b1;
                way_q <= res_way;
                xi_vec_q <= res_xi_vec;
                xi_kind_q <= res_xi_kind;
                vic_xi_q <= 1'b0;
                state_q <= T_XI;
              end
              RC_CONFLICT: begin
                // A lookup that meets another tracker backs off instead of passing again at
                // once. Its claim from then on keeps new holders off the line.
                if (owned_q) begin
                  wait_q <= MEET_BACKOFF - 5'd1;
                  state_q <= T_WAIT;
                end else if (lookup) begin
                  wait_q <= MEET_BACKOFF - 5'd1;
                  state_q <= T_WAIT;
                end else begin
                  state_q <= T_PASS;
                end
              end
              RC_ILLEGAL: begin
                // a window entry that is not RSV
                err_q <= 1'b1;
                state_q <= T_RET;
              end
              RC_NO_WAY, RC_TAG_ERROR: begin
                // A victim way lost before the fill is given up, and the lookup is redone. An
                // owned write whose lookup finds no way passes again after the meeting backoff,
                // and past LIMITS.REJECT such lookups it gives the line up, because it keeps
                // the line from every other die while it waits.
                if (ptype_q == PT_FILL) begin
                  ptype_q <= PT_IO_WRITE;
                  pin_q <= 1'b0;
                  vic_q <= 1'b0;
                  state_q <= T_PASS;
                end else if (owned_q && (noway_q >= {1'b0, ras_reject_limit})) begin
                  // A line homed here is merged and written to memory as a write that missed
                  // with no link live, so its data is kept.
                  gu_mem_q <= home_local;
                  state_q  <= !home_local ? T_GIVEUP : (have_data_q ? T_MEMWR : T_MEMRD);
                end else if (owned_q) begin
                  noway_q <= noway_q + 1'b1;
                  wait_q <= MEET_BACKOFF - 5'd1;
                  state_q <= T_WAIT;
                end else if (fab_on && write_q && (res_code == RC_NO_WAY)) begin
                  // A write with strobe holes books a way at its first lookup. Finding none,
                  // it broadcasts as a miss, and its owned lookups then count toward the limit.
                  pin_q <= 1'b0;
                  state_q <= T_FAB;
                end else begin
                  state_q <= T_PASS;
                end
              end
              default: begin
                state_q <= T_PASS;
              end
            endcase
          end
        end
        T_FAB: begin
          if (fab_exit) begin
            state_q <= fab_next;
            if (fab_next == T_PASS) act_q <= owned_next;
            if (fab_fail) err_q <= 1'b1;
          end
        end
        T_WAIT: begin
          if (wait_q == 5'd0) state_q <= T_PASS;
          else wait_q <= wait_q - 5'd1;
        end
        T_XI: begin
          if (xi_me) state_q <= T_XIWAIT;
        end
        T_XIWAIT: begin
          if (xi_done_me) begin
            if (vic_xi_q) begin
              vic_xi_q <= 1'b0;
              state_q  <= have_data_q ? T_PASS : T_MEMRD;
            end else begin
              if (write_q) ptype_q <= PT_FINISH;
              state_q <= T_PASS;
            end
          end
        end
        T_MEMRD: begin
          if (mrd_me) state_q <= T_DATA;
        end
        T_DATA: begin
          if (beats_next == 2'b11)
            state_q <= gu_mem_q ? T_MEMWR : ((write_q && (ptype_q == PT_FILL)) ? T_PASS : T_RET);
        end
        T_MEMWR, T_RET: begin
          if (drain_me) state_q <= T_DRAIN;
        end
        T_DRAIN: begin
          if (ret_last_me) begin
            state_q <= T_FREE;
            act_q <= 1'b0;
            pin_q <= 1'b0;
            vic_q <= 1'b0;
          end else if (drain_mem_done_me) begin
            state_q <= T_WRWAIT;
          end
        end
        T_WRWAIT: begin
          if (wr_done_me) state_q <= T_RET;
        end
        T_GIVEUP: begin
          // A line homed on another die is dropped and the write answered SLVERR. A poisoned
          // copy goes to the home, so the home's memory never keeps its older value unpoisoned.
          if (giveup_me) begin
            err_q <= 1'b1;
            state_q <= T_RET;
          end
        end
        default: begin
          state_q <= T_FREE;
        end
      endcase

      if ((state_q != T_DATA) && (state_q != T_MEMRD) && !(state_q == T_RESULT && res_me)) begin
        beats_q <= 2'b00;
      end
    end
  end

  assign want_fab = (state_q == T_FAB) && (fab_q == F_REQ) && fab_on && !fab_busy;
  assign fab_cmd = write_q ? FC_IO_WRITE : FC_IO_READ;
  assign fab_first = !tried_q;
  assign fab_done = tried_q && (state_q == T_DRAIN) && ret_last_me;
  assign pass_merge = merge_q || (owned_q && !copy_q);

  // START HOLD AND WINDOW
  // The claim lasts until the tracker frees, so that only the holders present at the first
  // meeting stand before the line operation.
  reg claim_q;
  reg win_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
      win_q <= 1'b0;
    end else if ((state_q == T_FREE) && alloc_me) begin
      claim_q <= 1'b0;
      win_q <= alloc_win;
    end else if ((state_q == T_RESULT) && res_me && (res_code == RC_CONFLICT) && lookup && !win_q) begin
      claim_q <= 1'b1;
    end else if ((state_q == T_FAB) || ((state_q == T_DRAIN) && ret_last_me)) begin
      claim_q <= 1'b0;
    end
  end

  assign state = state_q;
  assign want_pass = (state_q == T_PASS);
  assign want_mem_read = (state_q == T_MEMRD);
  assign want_xi = (state_q == T_XI);
  assign want_drain = (state_q == T_MEMWR) || (state_q == T_RET);
  assign want_mem_write = (state_q == T_MEMWR);
  assign want_giveup = (state_q == T_GIVEUP);
  assign write = write_q;
  assign busy = (state_q != T_FREE);
  assign line = line_q;
  assign ptype = ptype_q;
  assign xi_vec = xi_vec_q;
  assign xi_kind = xi_kind_q;
  assign port = port_q;
  assign tag = tag_q;
  assign strb = strb_q;
  assign merge = merge_q;
  assign err = err_q;
  assign way = way_q;
  assign vic_xi = vic_xi_q;
  assign vic_line = vic_line_q;
  // A rejected attempt protects nothing while it waits, as a core request does.
  assign act = act_q && !win_q && !((state_q == T_FAB) && fab_released);
  assign vic = vic_q;
  assign pin = pin_q && !((state_q == T_FAB) && fab_released);
  assign claim = claim_q;
  assign win = win_q;
  assign owned = owned_q;

endmodule
