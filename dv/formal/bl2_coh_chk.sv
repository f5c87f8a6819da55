// Single master and inclusion of one watched line, from the core ports and the directory
module bl2_coh_chk #(
    parameter integer CORES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire watch_valid,
    input wire [41:0] watch_line,
    input wire [CORES-1:0] core_req_valid,
    input wire [CORES-1:0] core_req_ready,
    input wire [CORES*4-1:0] core_req_cmd,
    input wire [CORES*6-1:0] core_req_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [CORES*48-1:0] core_req_addr,  // line address bits only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [CORES-1:0] core_rsp_valid,
    input wire [CORES-1:0] core_rsp_ready,
    input wire [CORES*6-1:0] core_rsp_tag,
    input wire [CORES*3-1:0] core_rsp_status,
    input wire [CORES-1:0] core_rsp_beat,
    input wire [CORES-1:0] core_xi_valid,
    input wire [CORES-1:0] core_xi_ready,
    input wire [CORES*6-1:0] core_xi_id,
    input wire [CORES-1:0] core_xi_kind,
    input wire [CORES*42-1:0] core_xi_line,
    input wire [CORES-1:0] core_xia_valid,
    input wire [CORES*6-1:0] core_xia_id,
    input wire [CORES-1:0] core_fence,
    input wire dir_hit,  // a valid way holds the line
    input wire dir_twice,  // more than one valid way holds it
    input wire [3:0] dir_state,
    input wire [CORES-1:0] dir_vec,
    input wire dir_lost  // its slice has read an uncorrectable directory entry
);

  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"

  // CORE COPIES
  // A core holds the line from the last beat of its grant. A read-only copy ends when the core
  // accepts an invalidate, because the early response may hand the line on from then. An
  // exclusive copy ends at the acknowledgment of an invalidate or demote, because the owner's
  // stores drain until then. Only XIs accepted after the grant count: older ones belong to an
  // earlier copy, which the core gives up before it applies the grant.
  // An owner that sends DEMOTE, or FETCH_RO of the line it owns, counts as read-only from the
  // request on, because its pass writes IM_RO before the answer reaches the core. An invalidate
  // accepted before that request still ends the copy at its acknowledgment. A GRANT_EX of a
  // FETCH_EX or FETCH_CEX sent before such a request gives a read-only copy, as the core
  // contract has it, because the later request's pass may already have written IM_RO.
  wire [CORES-1:0] hold_ex;
  wire [CORES-1:0] hold_ro;

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      reg [63:0] out_q;  // request outstanding, by tag
      reg [63:0] watch_q;  // request is for the watched line, by tag
      reg [63:0] xi_q;  // XI for the line accepted during this copy, by id
      reg [63:0] demote_q;  // kind of that XI
      reg [63:0] before_ro_q;  // request sent before a later FETCH_RO or DEMOTE, by tag
      reg ex_q;
      reg ro_q;

      wire [3:0] cmd = core_req_cmd[c*4+:4];
      wire [5:0] tag = core_req_tag[c*6+:6];
      wire [5:0] rsp_tag = core_rsp_tag[c*6+:6];
      wire [2:0] status = core_rsp_status[c*3+:3];
      wire [5:0] xi_id = core_xi_id[c*6+:6];
      wire [5:0] ack_id = core_xia_id[c*6+:6];

      // A request with the tag of an outstanding one is illegal and answered ERROR, so it is
      // not recorded and the outstanding request keeps its entry.
      wire req_fire = core_req_valid[c] && core_req_ready[c] && !out_q[tag];
      wire req_watch = watch_valid && (core_req_addr[c*48+6+:42] == watch_line);
      wire two_beat = (status == ST_GRANT_RO) || (status == ST_GRANT_EX) || (status == ST_POISON);
      wire rsp_last = core_rsp_valid[c] && core_rsp_ready[c] && (two_beat == core_rsp_beat[c]);
      wire rsp_watch = rsp_last && out_q[rsp_tag] && watch_q[rsp_tag];
      wire demote;
      wire ex_superseded = before_ro_q[rsp_tag] || demote;
      wire grant_ex = rsp_watch && (status == ST_GRANT_EX) && !ex_superseded;
      wire grant_ro = rsp_watch && ((status == ST_GRANT_RO) || ((status == ST_GRANT_EX) && ex_superseded));
      wire xi_take = watch_valid && core_xi_valid[c] && core_xi_ready[c] &&
          (core_xi_line[c*42+:42] == watch_line);
      wire ack = core_xia_valid[c] && xi_q[ack_id];
      wire give_up = req_fire && req_watch && (cmd == CMD_UNTOUCH);
      assign demote = req_fire && req_watch && ((cmd == CMD_DEMOTE) || (cmd == CMD_FETCH_RO));
      wire ack_inv = ack && !demote_q[ack_id];

      assign hold_ex[c] = ex_q;
      assign hold_ro[c] = ro_q;

      // REQUESTS
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_q <= 64'd0;
          watch_q <= 64'd0;
          before_ro_q <= 64'd0;
        end else begin
          if (rsp_last) out_q[rsp_tag] <= 1'b0;
          if (demote) before_ro_q <= before_ro_q | out_q;
          if (req_fire) begin
            out_q[tag] <= 1'b1;
            watch_q[tag] <= req_watch;
            before_ro_q[tag] <= 1'b0;
          end
        end
      end

      // COPY
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ex_q <= 1'b0;
          ro_q <= 1'b0;
          xi_q <= 64'd0;
          demote_q <= 64'd0;
        end else if (core_fence[c] || !watch_valid) begin
          ex_q <= 1'b0;
          ro_q <= 1'b0;
          xi_q <= 64'd0;
        end else begin
          if (grant_ex || grant_ro) begin
            ex_q <= grant_ex;
            ro_q <= grant_ro;
            xi_q <= 64'd0;
          end else begin
            if (ack) begin
              xi_q[ack_id] <= 1'b0;
              if (ex_q) begin
                ex_q <= 1'b0;
                ro_q <= demote_q[ack_id];
              end else if (ack_inv) begin
                ro_q <= 1'b0;
              end
            end
            if (xi_take) begin
              xi_q[xi_id] <= 1'b1;
              demote_q[xi_id] <= core_xi_kind[c];
              if (core_xi_kind[c] == XI_INV) ro_q <= 1'b0;
            end
            if (give_up) begin
              ex_q <= 1'b0;
              ro_q <= 1'b0;
            end else if (demote && ex_q) begin
              ex_q <= 1'b0;
              ro_q <= !ack_inv;
            end
          end
        end
      end
    end
  endgenerate

  // SINGLE MASTER
  wire [CORES-1:0] hold_any = hold_ex | hold_ro;
  reg [CORES-1:0] beside;  // an exclusive copy with another copy at some other core
  integer k;

  always @* begin
    for (k = 0; k < CORES; k = k + 1) begin
      beside[k] = hold_ex[k] && ((hold_any & ~(1 << k)) != {CORES{1'b0}});
    end
  end

  wire cx_state = (dir_state == DS_IM_CX) || (dir_state == DS_IM_CX_CH) || (dir_state == DS_IM_CX_LC);
  wire ex_state = (dir_state == DS_IM_EX) || (dir_state == DS_IM_EX_CH);
  wire one_hot = (dir_vec != {CORES{1'b0}}) && ((dir_vec & (dir_vec - 1'b1)) == {CORES{1'b0}});

  // A DMA write locks the line before its invalidates reach the cores. The lock keeps the bit
  // of an exclusive owner only, whose stores still merge, and read-only copies wait for their
  // invalidate outside the vector.
  wire lock_state = (dir_state == DS_IOLOCK);
  wire lock_ok = (dir_vec == {CORES{1'b0}}) || one_hot;

  a_single_master :
  assert property (@(posedge clk) disable iff (!rst_n) beside == {CORES{1'b0}})
  else $error("bl2_coh: exclusive copy beside another copy of line %h", watch_line);

  a_owner_in_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_lost || (hold_ex == {CORES{1'b0}}) || (dir_hit && (cx_state || lock_state) && (dir_vec == hold_ex)))
  else $error("bl2_coh: exclusive copy of line %h not owned in the directory", watch_line);

  a_dir_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dir_hit || (!cx_state || one_hot) && (!ex_state || (dir_vec == {CORES{1'b0}})) && (!lock_state || lock_ok))
  else $error("bl2_coh: line %h exclusive in the directory with a wrong vector", watch_line);

  a_dir_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) dir_lost || !dir_twice)
  else $error("bl2_coh: line %h valid in two ways", watch_line);

  // INCLUSION
  wire [CORES-1:0] waiting_xi = (dir_hit && lock_state) ? hold_ro : {CORES{1'b0}};
  wire [CORES-1:0] not_included = hold_any & ~core_fence & ~waiting_xi & ~(dir_hit ? dir_vec : {CORES{1'b0}});

  a_inclusion :
  assert property (@(posedge clk) disable iff (!rst_n) dir_lost || (not_included == {CORES{1'b0}}))
  else $error("bl2_coh: core copy of line %h missing in the directory", watch_line);

endmodule
