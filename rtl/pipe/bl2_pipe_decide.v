// Coherence action of one pass at P3, from its type, the directory entry it found and the tracker compare
module bl2_pipe_decide #(
    parameter integer CORES  = 16,
    parameter integer FABRIC = 1
) (
    pass_class,
    pass_type,
    pass_cmd,
    pass_core,
    pass_way,
    pass_xi_vec,
    pass_xi_kind,
    pass_status,
    pass_poison,
    pass_rd_booked,
    pass_entry,
    conflict,
    own_fetch,
    hit,
    hit_way,
    hit_state,
    hit_vec,
    way_state,
    way_vec,
    way_bad,
    way_pinned,
    way_snooped,
    vic_found,
    vic_way,
    vic_invalid,
    vic_state,
    vic_vec,
    install_ok,
    co_spare,
    port_busy,
    dec_code,
    dec_we,
    dec_way,
    dec_state,
    dec_vec,
    dec_new_tag,
    dec_xi_vec,
    dec_xi_kind,
    dec_rsp_beats,
    dec_rsp_tb,
    dec_rsp_late,
    dec_rsp_status,
    dec_rd_line,
    dec_rd_half,
    dec_wr_tb,
    dec_wr_merge,
    dec_io_merge,
    dec_dat_out,
    dec_co_out,
    dec_co_release,
    dec_scrub,
    dec_vic_valid,
    dec_vic_from_way,
    dec_plru_touch,
    dec_illegal,
    dec_co_take
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_pass.vh"

  input wire [2:0] pass_class;
  input wire [3:0] pass_type;
  input wire [3:0] pass_cmd;
  input wire [3:0] pass_core;
  input wire [3:0] pass_way;  // fill victim way or delete way
  input wire [CORES-1:0] pass_xi_vec;
  input wire pass_xi_kind;
  input wire [2:0] pass_status;
  input wire pass_poison;
  input wire pass_rd_booked;  // bank booked at P0 for the reads at offsets 5 and 6
  input wire pass_entry;  // fill writes the entry only, its data follows by a bank write
  input wire conflict;
  input wire own_fetch;  // a fetch of the pass's own core is active on the line
  input wire hit;
  input wire [3:0] hit_way;
  input wire [3:0] hit_state;
  input wire [CORES-1:0] hit_vec;
  input wire [3:0] way_state;  // entry at pass_way
  input wire [CORES-1:0] way_vec;
  input wire way_bad;
  input wire way_pinned;
  input wire way_snooped;  // a snoop tracker holds the line in pass_way
  input wire vic_found;
  input wire [3:0] vic_way;
  input wire vic_invalid;  // the victim choice found an empty way
  input wire [3:0] vic_state;  // entry of the chosen victim way
  input wire [CORES-1:0] vic_vec;
  input wire install_ok;  // no broadcast for a miss now, so a lookup may write the new entry
  input wire co_spare;  // a cast-out tracker is free beyond every reservation that may be in flight
  input wire [1:0] port_busy;  // response port at offsets 6 and 7 from P0
  output reg [3:0] dec_code;
  output reg dec_we;
  output reg [3:0] dec_way;
  output reg [3:0] dec_state;
  output reg [CORES-1:0] dec_vec;
  output reg dec_new_tag;
  output reg [CORES-1:0] dec_xi_vec;
  output reg dec_xi_kind;
  output reg [1:0] dec_rsp_beats;
  output reg dec_rsp_tb;
  output reg dec_rsp_late;
  output reg [2:0] dec_rsp_status;
  output reg dec_rd_line;
  output reg dec_rd_half;
  output reg dec_wr_tb;
  output reg dec_wr_merge;
  output reg dec_io_merge;
  output reg dec_dat_out;
  output reg dec_co_out;
  output reg dec_co_release;
  output reg dec_scrub;
  output reg dec_vic_valid;
  output reg dec_vic_from_way;
  output reg dec_plru_touch;
  output reg dec_illegal;
  output reg dec_co_take;  // a lookup takes a cast-out tracker for its changed victim

  // STATE CLASSES
  function is_cx;
    input [3:0] state;
    begin
      is_cx = (state == DS_IM_CX) || (state == DS_IM_CX_CH) || (state == DS_IM_CX_LC);
    end
  endfunction

  function automatic is_changed;
    input [3:0] state;
    begin
      is_changed = (state == DS_IM_RO_CH) || (state == DS_IM_MC_RO_CH) || (state == DS_IM_EX_CH) ||
                   (state == DS_IM_CX_CH) || (state == DS_IM_CX_LC);
    end
  endfunction

  function is_mc;
    input [3:0] state;
    begin
      is_mc = (state == DS_MC_RO) || (state == DS_IM_MC_RO) || (state == DS_IM_MC_RO_CH);
    end
  endfunction

  function is_master;
    input [3:0] state;
    begin
      is_master = (state >= DS_IM_RO) && (state <= DS_IM_CX_LC);
    end
  endfunction

  function is_free;
    input [3:0] state;
    begin
      is_free = (state == DS_INV) || (state == DS_DEL) || (state == DS_RSV);
    end
  endfunction

  // REQUESTER AND XI EFFECT
  wire [CORES-1:0] me = {{(CORES - 1) {1'b0}}, 1'b1} << pass_core;
  wire finish = (pass_type == PT_FINISH);
  wire xi_hit_owner = is_cx(hit_state) && ((hit_vec & pass_xi_vec) != {CORES{1'b0}});

  reg [3:0] eff_state;
  reg [CORES-1:0] eff_vec;
  reg promote;

  // A finish pass writes the effect of the acknowledged XIs before it decides again.
  always @* begin
    eff_state = hit_state;
    eff_vec   = hit_vec;
    promote   = 1'b0;
    if (finish) begin
      if (pass_xi_kind == XI_INV) begin
        eff_vec = hit_vec & ~pass_xi_vec;
        if (xi_hit_owner) eff_state = is_changed(hit_state) ? DS_IM_EX_CH : DS_IM_EX;
        promote = (pass_cmd == CMD_FETCH_CEX) && xi_hit_owner && (hit_state == DS_IM_CX_LC);
      end else if (xi_hit_owner) begin
        eff_state = is_changed(hit_state) ? DS_IM_RO_CH : DS_IM_RO;
      end
    end
  end

  wire e_cx = is_cx(eff_state);
  wire e_owner = e_cx && ((eff_vec & me) != {CORES{1'b0}});
  wire e_ch = is_changed(eff_state);
  wire [CORES-1:0] others = eff_vec & ~me;
  wire owner = is_cx(hit_state) && ((hit_vec & me) != {CORES{1'b0}});
  wire fetch_class = (pass_class == PC_NEW) || (pass_class == PC_REPASS);
  wire window = (pass_class == PC_IO) && pass_status[0];
  wire io_write = (pass_class == PC_IO) && ((pass_type == PT_IO_WRITE) || finish);
  wire io_owned = (pass_class == PC_IO) && pass_status[2];  // FC_IO_WRITE combined, other dies gave up
  wire lock_owner = (hit_state == DS_IOLOCK) && ((hit_vec & me) != {CORES{1'b0}});
  wire port_check = (pass_class == PC_NEW) ||
                    ((pass_class == PC_REPASS) && ((pass_type == PT_FETCH) || finish));

  // FILL KIND
  // A fill after a fabric combine carries the combined result in its status field. Fills from
  // local memory with no fabric use FK_ALONE.
  wire fill_fabric = (pass_class == PC_REPASS);
  wire [2:0] fill_kind = fill_fabric ? pass_status : FK_ALONE;
  wire fill_ch = (fill_kind == FK_MASTER_CH);
  reg [3:0] fill_ro_state;

  always @* begin
    case (fill_kind)
      FK_SHARED: fill_ro_state = DS_MC_RO;
      FK_MASTER: fill_ro_state = DS_IM_MC_RO;
      FK_MASTER_CH: fill_ro_state = DS_IM_MC_RO_CH;
      default: fill_ro_state = DS_IM_RO;
    endcase
  end

  // UPGRADE AFTER A COMBINE
  // The lookup that follows an upgrade's non-reject combine may grant exclusive on a multicopy
  // line, since every other die has given up its copy.
  wire upgrade_ok = (pass_class == PC_REPASS) &&
      ((pass_status == FK_UPGRADE) || (pass_status == FK_UPGRADE_CH));
  wire upgrade_ch = upgrade_ok && (pass_status == FK_UPGRADE_CH);

  // INSTALL AT LOOKUP
  wire lookup_install = install_ok && fetch_class && (pass_type == PT_FETCH) &&
      (pass_cmd != CMD_PREFETCH) && ((pass_class == PC_NEW) || (pass_status == FK_ALONE));

  // SNOOP APPLY
  reg [3:0] apply_state;
  reg [CORES-1:0] apply_vec;

  always @* begin
    apply_state = hit_state;
    apply_vec = hit_vec;
    if (pass_xi_kind == XI_INV) begin
      apply_vec = hit_vec & ~pass_xi_vec;
      if (xi_hit_owner) apply_state = is_changed(hit_state) ? DS_IM_EX_CH : DS_IM_EX;
    end else if (xi_hit_owner) begin
      apply_state = is_changed(hit_state) ? DS_IM_RO_CH : DS_IM_RO;
    end
    case (pass_status)
      AK_SHARE: apply_state = DS_MC_RO;
      AK_INV: begin
        apply_state = DS_INV;
        apply_vec = {CORES{1'b0}};
      end
      default: ;
    endcase
  end

  // DELETE EFFECT
  // The pass after the delete's XIs first takes the acknowledged cores off the entry, as a
  // finish pass does.
  wire del_owner_gone = is_cx(way_state) && ((way_vec & pass_xi_vec) != {CORES{1'b0}});
  wire [CORES-1:0] del_vec = way_vec & ~pass_xi_vec;
  wire [3:0] del_state = del_owner_gone ? (is_changed(way_state) ? DS_IM_EX_CH : DS_IM_EX) : way_state;
  wire [3:0] del_target = (pass_status == DK_RSV) ? DS_RSV : DS_DEL;

  // GRANT HELPERS
  reg [3:0] ro_state;

  always @* begin
    if (e_cx) ro_state = e_ch ? DS_IM_RO_CH : DS_IM_RO;
    else if ((eff_state == DS_IM_EX) || (eff_state == DS_IM_EX_CH))
      ro_state = e_ch ? DS_IM_RO_CH : DS_IM_RO;
    else ro_state = eff_state;
  end

  // DECISION TABLE
  always @* begin
    dec_code = RC_DONE;
    dec_we = 1'b0;
    dec_way = hit_way;
    dec_state = hit_state;
    dec_vec = hit_vec;
    dec_new_tag = 1'b0;
    dec_xi_vec = {CORES{1'b0}};
    dec_xi_kind = XI_INV;
    dec_rsp_beats = 2'd0;
    dec_rsp_tb = 1'b0;
    dec_rsp_late = 1'b0;
    dec_rsp_status = ST_DONE;
    dec_rd_line = 1'b0;
    dec_rd_half = 1'b0;
    dec_wr_tb = 1'b0;
    dec_wr_merge = 1'b0;
    dec_io_merge = 1'b0;
    dec_dat_out = 1'b0;
    dec_co_out = 1'b0;
    dec_co_release = 1'b0;
    dec_scrub = 1'b0;
    dec_vic_valid = 1'b0;
    dec_vic_from_way = 1'b0;
    dec_plru_touch = 1'b0;
    dec_illegal = 1'b0;
    dec_co_take = 1'b0;

    if (window) begin
      // DMA buffer window: data only, in a reserved entry, with no compare and no state change.
      dec_way = pass_way;
      if (way_bad || (way_state != DS_RSV) || pass_status[1]) begin
        dec_code = RC_ILLEGAL;
      end else if (pass_type == PT_IO_READ) begin
        dec_rd_line = 1'b1;
        dec_dat_out = 1'b1;
      end else begin
        dec_wr_tb = 1'b1;
        dec_rd_line = pass_rd_booked;
        dec_io_merge = pass_rd_booked;
        dec_dat_out = pass_rd_booked;
      end
    end else if (io_write) begin
      // DMA write. Copies are invalidated first under IOLOCK, and only an exclusive owner keeps
      // its bit there, so that its stores sent before the XI still merge.
      if (conflict || (!finish && (hit_state == DS_IOLOCK))) begin
        dec_code = RC_CONFLICT;
      end else if (!hit) begin
        dec_code = RC_MISS;
        if (pass_rd_booked) begin
          dec_code = vic_found ? RC_MISS : RC_NO_WAY;
          dec_way = vic_way;
          dec_vic_valid = vic_found;
        end
      end else if ((FABRIC != 0) && is_mc(hit_state) && !io_owned) begin
        // After the combine the multicopy here is current in every such state, so the write
        // goes on to the XI, lock and merge steps below.
        dec_code = RC_FABRIC;
      end else if (eff_vec != {CORES{1'b0}}) begin
        dec_code = RC_XI;
        dec_xi_vec = eff_vec;
        dec_we = 1'b1;
        dec_state = DS_IOLOCK;
        dec_vec = e_cx ? eff_vec : {CORES{1'b0}};
      end else begin
        dec_we = 1'b1;
        dec_state = DS_IM_EX_CH;
        dec_vec = {CORES{1'b0}};
        dec_wr_tb = 1'b1;
        dec_rd_line = pass_rd_booked;
        dec_io_merge = pass_rd_booked;
        dec_dat_out = pass_rd_booked;
      end
    end else begin
      case (pass_type)

        // core lookups and the pass after XIs
        PT_FETCH, PT_FINISH: begin
          if (conflict) begin
            dec_code = RC_CONFLICT;
          end else if (!hit) begin
            dec_code = vic_found ? RC_MISS : RC_NO_WAY;
            dec_way = vic_way;
            dec_vic_valid = vic_found;

            // A miss that needs no broadcast, over a victim that no core holds, writes its new
            // entry now. A changed victim is read into a cast-out tracker in the slots that the
            // lookup booked for a hit. The new line follows by a bank write.
            if (lookup_install && vic_found && (vic_vec == {CORES{1'b0}}) &&
                (!is_changed(vic_state) || (co_spare && pass_rd_booked))) begin
              dec_code = RC_INSTALLED;
              dec_co_out = is_changed(vic_state);
              dec_co_take = is_changed(vic_state);
              dec_rd_line = is_changed(vic_state);
              dec_we = 1'b1;
              dec_new_tag = 1'b1;
              dec_plru_touch = 1'b1;
              dec_state = (pass_cmd == CMD_FETCH_EX) ? DS_IM_CX : DS_IM_RO;
              dec_vec = me;
            end
          end else if (eff_state == DS_IOLOCK) begin
            dec_code = RC_CONFLICT;
          end else begin
            dec_we = finish;
            dec_state = eff_state;
            dec_vec = eff_vec;
            if (pass_cmd == CMD_PREFETCH) begin
              dec_rsp_beats = 2'd1;
            end else if ((pass_cmd == CMD_FETCH_EX) || promote) begin
              if ((FABRIC != 0) && is_mc(eff_state) && !upgrade_ok) begin
                dec_code = RC_FABRIC;
              end else if (others != {CORES{1'b0}}) begin
                dec_code   = RC_XI;
                dec_xi_vec = others;
              end else begin
                dec_code = RC_GRANT;
                dec_we = 1'b1;
                dec_state = e_owner ? eff_state : ((e_ch || upgrade_ch) ? DS_IM_CX_CH : DS_IM_CX);
                dec_vec = me;
                dec_rsp_beats = 2'd2;
                dec_rsp_status = ST_GRANT_EX;
                dec_rd_line = 1'b1;
                dec_plru_touch = 1'b1;
              end
            end else if ((pass_cmd == CMD_FETCH_CEX) && e_owner) begin
              dec_code = RC_GRANT;
              dec_we = finish;
              dec_rsp_beats = 2'd2;
              dec_rsp_status = ST_GRANT_EX;
              dec_rd_line = 1'b1;
              dec_plru_touch = 1'b1;
            end else if (e_cx && !e_owner) begin
              // another core owns the line: demote it, or take it away from an LC owner
              dec_code = RC_XI;
              dec_xi_vec = eff_vec;
              dec_xi_kind = ((pass_cmd == CMD_FETCH_CEX) && (eff_state == DS_IM_CX_LC)) ? XI_INV : XI_DEMOTE;
            end else begin
              dec_code = RC_GRANT;
              dec_we = 1'b1;
              dec_state = ro_state;
              dec_vec = e_cx ? me : (eff_vec | me);
              dec_rsp_beats = 2'd2;
              dec_rsp_status = ST_GRANT_RO;
              dec_rd_line = 1'b1;
              dec_plru_touch = 1'b1;
            end
          end
        end

        // new line into the victim way
        PT_FILL: begin
          dec_way   = pass_way;
          dec_state = way_state;
          dec_vec   = way_vec;
          if ((pass_class == PC_REPASS) && (pass_status == FK_WRITE)) begin
            // bank write of a line whose entry its lookup wrote
            dec_code = RC_FILLED;
            dec_wr_tb = 1'b1;
          end else if (way_bad || (way_state == DS_DEL) || (way_state == DS_RSV) || (way_state == DS_IOLOCK)) begin
            dec_code = RC_NO_WAY;
            dec_co_release = 1'b1;
          end else if (way_snooped && (pass_class == PC_REPASS)) begin
            // A snoop took the victim before the miss combined. The fill chooses another
            // victim, or comes back while every other way is held.
            dec_co_release = 1'b1;
            if (vic_found) begin
              dec_code = RC_NEW_VICTIM;
              dec_way = vic_way;
              dec_vic_valid = 1'b1;
            end else begin
              dec_code = RC_CONFLICT;
            end
          end else begin
            dec_code = RC_FILLED;
            dec_we = 1'b1;
            dec_new_tag = 1'b1;
            dec_vic_valid = (way_state != DS_INV);
            dec_vic_from_way = 1'b1;
            // Only a changed victim is read, since a clean one leaves silently and an empty way
            // may never have been written.
            dec_co_out = is_changed(way_state);
            dec_co_release = !is_changed(way_state);
            dec_rd_line = is_changed(way_state);
            dec_wr_tb = 1'b1;
            dec_plru_touch = 1'b1;
            dec_rsp_tb = 1'b1;
            case (pass_cmd)
              CMD_FETCH_EX: begin
                dec_state = fill_ch ? DS_IM_CX_CH : DS_IM_CX;
                dec_vec = me;
                dec_rsp_beats = 2'd2;
                dec_rsp_status = ST_GRANT_EX;
              end
              CMD_PREFETCH: begin
                dec_state = fill_ro_state;
                if (fill_kind == FK_ALONE) dec_state = DS_IM_EX;
                dec_vec = {CORES{1'b0}};
                dec_rsp_beats = 2'd1;
                dec_rsp_tb = 1'b0;
              end
              default: begin
                dec_state = fill_ro_state;
                dec_vec = me;
                dec_rsp_beats = 2'd2;
                dec_rsp_status = ST_GRANT_RO;
                if ((pass_cmd == CMD_FETCH_CEX) && (fill_kind == FK_CEX_LC)) begin
                  dec_state = DS_IM_CX_CH;
                  dec_rsp_status = ST_GRANT_EX;
                end
              end
            endcase
            // a DMA write that missed installs its merged line with no core answer
            if (pass_class == PC_IO) begin
              dec_state = DS_IM_EX_CH;
              dec_vec = {CORES{1'b0}};
              dec_rsp_beats = 2'd0;
              dec_rsp_tb = 1'b0;
            end
            if (pass_poison && (dec_rsp_beats == 2'd2)) dec_rsp_status = ST_POISON;

            // An entry pass writes the new entry and reads a changed victim. The line's data goes
            // to the core from the receive path, and to the bank by a later bank write.
            if (pass_entry) begin
              dec_code = RC_INSTALLED;
              dec_wr_tb = 1'b0;
              dec_rsp_tb = 1'b0;
              dec_rsp_beats = 2'd0;
            end

            // A changed victim whose read was not booked at P0 makes the fill pass again with
            // the read booked, because the bank may be taken at the read offsets.
            if (is_changed(way_state) && !pass_rd_booked) begin
              dec_code = RC_HOLD;
              dec_we = 1'b0;
              dec_new_tag = 1'b0;
              dec_vic_valid = 1'b0;
              dec_co_out = 1'b0;
              dec_co_release = 1'b1;
              dec_rd_line = 1'b0;
              dec_wr_tb = 1'b0;
              dec_plru_touch = 1'b0;
              dec_rsp_tb = 1'b0;
              dec_rsp_beats = 2'd0;
            end
          end
        end

        // Line cast out by another die, into the home's own copy or an empty way. With neither,
        // the snooper writes it to memory.
        PT_CO_INSTALL: begin
          if (conflict || (hit && (hit_state == DS_IOLOCK))) begin
            dec_code = RC_CONFLICT;
          end else if (hit && is_master(hit_state)) begin
            // The home is already master, so this is a second copy of a cast-out it installed
            // (a resend after TO_FRESP or link init). It is answered as installed and dropped,
            // because the home may have changed the line since.
            dec_code = RC_FILLED;
          end else if (hit || vic_invalid) begin
            dec_code = RC_FILLED;
            dec_we = 1'b1;
            dec_way = hit ? hit_way : vic_way;
            dec_new_tag = !hit;
            dec_state = DS_IM_MC_RO_CH;
            dec_vec = hit ? hit_vec : {CORES{1'b0}};
            dec_wr_tb = 1'b1;
            dec_plru_touch = 1'b1;
          end else begin
            dec_code = RC_NO_WAY;
          end
        end

        // Poisoned write-back of another die's snooper. It never becomes a copy here, because the
        // die that took the line from that snooper may be master. A master copy here is newer and
        // drops it, and otherwise the snooper writes it to memory.
        PT_CO_MEMORY: begin
          if (conflict || (hit && (hit_state == DS_IOLOCK))) begin
            dec_code = RC_CONFLICT;
          end else if (hit && is_master(hit_state)) begin
            dec_code = RC_FILLED;
          end else begin
            dec_code = RC_NO_WAY;
          end
        end

        // answer from a tracker buffer
        PT_RESPOND: begin
          dec_rsp_status = pass_status;
          if ((pass_status == ST_GRANT_RO) || (pass_status == ST_GRANT_EX) || (pass_status == ST_POISON)) begin
            dec_rsp_beats = 2'd2;
            dec_rsp_tb = 1'b1;
          end else begin
            dec_rsp_beats = 2'd1;
          end
        end

        // store class, straight from the ingress queue
        PT_STORE: begin
          dec_rsp_beats = 2'd1;
          dec_rsp_late  = 1'b1;
          if (hit && owner) begin
            dec_we = (hit_state != DS_IM_CX_LC);
            dec_state = DS_IM_CX_LC;
            dec_rd_half = 1'b1;
            dec_wr_merge = 1'b1;
          end else if (hit && lock_owner) begin
            // the owner of a line now locked for a DMA write has not yet taken its XI
            dec_rd_half  = 1'b1;
            dec_wr_merge = 1'b1;
          end else begin
            dec_code = RC_ILLEGAL;
            dec_rsp_status = ST_ERROR;
            dec_illegal = 1'b1;
          end
        end

        PT_DEMOTE: begin
          dec_rsp_beats = 2'd1;
          dec_rsp_late  = 1'b1;
          // A DEMOTE sent while the core's own fetch of the line is outstanding cannot refer to
          // the copy that the fetch grants, so the grant's exclusive state is kept.
          if (hit && owner && !own_fetch) begin
            dec_we = 1'b1;
            dec_state = is_changed(hit_state) ? DS_IM_RO_CH : DS_IM_RO;
          end
        end

        PT_UNTOUCH: begin
          dec_rsp_beats = 2'd1;
          dec_rsp_late  = 1'b1;
          // An UNTOUCH sent while the core's own fetch of the line is outstanding refers to no
          // copy, so the bit that the fetch's grant sets is kept.
          if (hit && !own_fetch && ((hit_vec & me) != {CORES{1'b0}})) begin
            dec_we  = 1'b1;
            dec_vec = hit_vec & ~me;
            if (owner) dec_state = is_changed(hit_state) ? DS_IM_EX_CH : DS_IM_EX;
          end
        end

        // DMA without allocation
        PT_IO_READ: begin
          if (conflict || (hit_state == DS_IOLOCK)) begin
            dec_code = RC_CONFLICT;
          end else if (!hit) begin
            dec_code = RC_MISS;
          end else begin
            dec_rd_line = 1'b1;
            dec_dat_out = 1'b1;
          end
        end

        // Snoop lookup, answered by the snooper from the state it reports. An IM hit reads the
        // line for the snooper, which drops the beats when its answer does not source them.
        PT_SNOOP: begin
          if (conflict) begin
            dec_code = RC_CONFLICT;
          end else if (!hit) begin
            dec_code = RC_MISS;
          end else if (is_master(hit_state)) begin
            dec_rd_line = pass_rd_booked;
            dec_dat_out = pass_rd_booked;
          end
        end

        // IM data sourced by a snoop tracker that holds the line and its way
        PT_DIRECT_RD: begin
          dec_way = pass_way;
          dec_rd_line = pass_rd_booked;
          dec_dat_out = pass_rd_booked;
          if (!pass_rd_booked) dec_code = RC_HOLD;
        end

        // combined response applied by a snoop tracker, after the effect of its XIs
        PT_SNP_APPLY: begin
          if (hit) begin
            dec_we = 1'b1;
            dec_state = apply_state;
            dec_vec = apply_vec;
          end
        end

        // Both beats are read and written back corrected, or as poison when uncorrectable. A
        // poison write-back (the poison flag) acts only while its line is still in the way, and
        // is told to come back while a tracker uses the way.
        PT_SCRUB: begin
          dec_way = pass_way;
          dec_state = way_state;
          dec_vec = way_vec;
          dec_vic_from_way = 1'b1;
          if (way_pinned) begin
            dec_code = RC_CONFLICT;
          end else if (!way_bad && !is_free(way_state) && (way_state != DS_IOLOCK) &&
                       (!pass_poison || (hit && (hit_way == pass_way)))) begin
            dec_rd_line = 1'b1;
            dec_scrub = 1'b1;
          end
        end

        // Delete or reserve a way. A valid line is flushed first: its cores are invalidated,
        // then a changed line is cast out as a victim is, in the pass that writes the entry.
        PT_DELETE: begin
          dec_way = pass_way;
          dec_state = del_state;
          dec_vec = del_vec;
          dec_vic_from_way = 1'b1;
          dec_co_release = 1'b1;
          if (way_bad) begin
            if (pass_status != DK_FREE) begin
              dec_we = 1'b1;
              dec_state = DS_DEL;
              dec_vec = {CORES{1'b0}};
            end
          end else if (way_state == DS_DEL) begin
            dec_code = RC_DONE;
          end else if (pass_status == DK_FREE) begin
            if (way_state == DS_RSV) begin
              dec_we = 1'b1;
              dec_state = DS_INV;
            end
          end else if (way_pinned || (way_state == DS_IOLOCK)) begin
            dec_code = RC_CONFLICT;
          end else if (is_free(way_state)) begin
            dec_we = 1'b1;
            dec_state = del_target;
            dec_vec = {CORES{1'b0}};
          end else if (del_vec != {CORES{1'b0}}) begin
            dec_code = RC_XI;
            dec_we = (pass_xi_vec != {CORES{1'b0}});
            dec_xi_vec = del_vec;
          end else begin
            dec_we = 1'b1;
            dec_state = del_target;
            dec_vec = {CORES{1'b0}};
            dec_vic_valid = 1'b1;
            if (is_changed(del_state)) begin
              dec_co_out = 1'b1;
              dec_co_release = 1'b0;
              dec_rd_line = 1'b1;
            end
          end
        end

        // A store-class command the cif should have refused still gets its one answer.
        default: begin
          dec_code = RC_ILLEGAL;
          if (pass_class == PC_STORE) begin
            dec_rsp_beats = 2'd1;
            dec_rsp_late = 1'b1;
            dec_rsp_status = ST_ERROR;
            dec_illegal = 1'b1;
          end
        end
      endcase
    end

    // A first pass that hit gives way to the response port and comes back as a re-pass.
    if (port_check && fetch_class && (dec_rsp_beats != 2'd0) &&
        (port_busy[0] || ((dec_rsp_beats == 2'd2) && port_busy[1]))) begin
      dec_code = RC_HOLD;
      dec_we = finish;
      dec_state = eff_state;
      dec_vec = eff_vec;
      dec_xi_vec = {CORES{1'b0}};
      dec_rsp_beats = 2'd0;
      dec_rd_line = 1'b0;
      dec_plru_touch = 1'b0;
    end
  end

endmodule
