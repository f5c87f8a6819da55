// Assertions on the core interface ports and queues, bound to every bl2_cif
module bl2_cif_chk #(
    parameter integer CORES = 16,
    parameter integer SLICES = 4,
    parameter integer EGR_SLOTS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire [CORES-1:0] core_req_valid,
    input wire [CORES-1:0] core_req_ready,
    input wire [CORES*4-1:0] core_req_cmd,
    input wire [CORES*48-1:0] core_req_addr,
    input wire [CORES*SLICES-1:0] core_crd_fetch,
    input wire [CORES*SLICES-1:0] core_crd_store,
    input wire [CORES-1:0] core_rsp_valid,
    input wire [CORES-1:0] core_rsp_ready,
    input wire [CORES*6-1:0] core_rsp_tag,
    input wire [CORES*3-1:0] core_rsp_status,
    input wire [CORES-1:0] core_rsp_beat,
    input wire [CORES*256-1:0] core_rsp_data,
    input wire [CORES-1:0] core_xi_valid,
    input wire [CORES-1:0] core_xi_ready,
    input wire [CORES*6-1:0] core_xi_id,
    input wire [CORES*42-1:0] core_xi_line,
    input wire [CORES-1:0] core_xia_valid,
    input wire [CORES*6-1:0] core_xia_id,
    input wire [CORES-1:0] ras_core_fence,
    input wire [SLICES-1:0] pipe_rsp_valid,
    input wire [SLICES*4-1:0] pipe_rsp_core,
    input wire [SLICES*3-1:0] pipe_rsp_status,
    input wire [SLICES-1:0] pipe_rsp_beat,
    input wire [SLICES-1:0] pipe_rsp_last,
    input wire [SLICES*42-1:0] pipe_rsp_line,
    input wire [SLICES*CORES-1:0] cif_rsp_free,
    input wire [SLICES*CORES-1:0] lfc_frsp_first,
    input wire [SLICES*CORES-1:0] lfc_frsp_second,
    input wire [SLICES*6-1:0] lfc_frsp_tag,
    input wire [SLICES*256-1:0] lfc_frsp_data,
    input wire [SLICES*42-1:0] lfc_frsp_line,
    input wire [SLICES*CORES-1:0] cif_frsp_free,
    input wire [SLICES*CORES-1:0] xi_out_valid,
    input wire [SLICES*42-1:0] xi_out_line,
    input wire [SLICES*CORES-1:0] cif_xi_take,
    input wire [SLICES*CORES-1:0] cif_xia_valid,
    input wire [SLICES*CORES*4-1:0] cif_xia_slot,
    input wire [SLICES-1:0] cif_fch_valid,
    input wire [SLICES-1:0] cif_st_valid
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"

  localparam int SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  function automatic bit is_store_class(input logic [3:0] cmd);
    return (cmd == CMD_STORE) || (cmd == CMD_DEMOTE) || (cmd == CMD_UNTOUCH);
  endfunction

  function automatic bit is_line_status(input logic [2:0] status);
    return (status == ST_GRANT_RO) || (status == ST_GRANT_EX) || (status == ST_POISON);
  endfunction

  // INIT
  // A random start state can begin with the synchronized reset already low, so no reset edge
  // reaches the flops before the first clock; the first edge is not checked.
  bit first_edge_seen;                                // two-state, starts at 0

  always @(posedge clk) first_edge_seen <= 1'b1;

  a_ready_in_reset :
  assert property (@(posedge clk) first_edge_seen && !rst_n |-> (core_req_ready == '0))
  else $error("bl2_cif: request ready during reset");

  a_ready_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |=> (core_req_ready == '0))
  else $error("bl2_cif: request ready before the init sweep ended");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        core_req_ready,
        core_crd_fetch,
        core_crd_store,
        core_rsp_valid,
        core_xi_valid,
        cif_xi_take,
        cif_xia_valid,
        cif_rsp_free,
        cif_fch_valid,
        cif_st_valid
      }
  ))
  else $error("bl2_cif: unknown control output");

  // CREDITS HELD BY EACH CORE
  // The count follows the port rules alone: a return pulse gives a credit back in the cycle it
  // is seen, and a defined command spends one of its slice and class when the core holds one.
  int fetch_held[CORES][SLICES];
  int store_held[CORES][SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          fetch_held[c][s] <= BL2_DEF_FETCH_CREDITS;
          store_held[c][s] <= BL2_DEF_STORE_CREDITS;
        end
      end
    end else begin
      for (int c = 0; c < CORES; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          automatic logic [3:0] cmd = core_req_cmd[c*4+:4];
          automatic int slice = (SLICES > 1) ? int'(core_req_addr[c*48+6+:SLICE_W]) : 0;
          automatic
          bit
          xfer = core_req_valid[c] && core_req_ready[c] && (cmd <= CMD_LAST) && (slice == s);
          automatic int fetch_next = fetch_held[c][s];
          automatic int store_next = store_held[c][s];
          if (core_crd_fetch[c*SLICES+s]) fetch_next++;
          if (core_crd_store[c*SLICES+s]) store_next++;
          if (xfer && !is_store_class(cmd) && fetch_next > 0) fetch_next--;
          if (xfer && is_store_class(cmd) && store_next > 0) store_next--;
          fetch_held[c][s] <= fetch_next;
          store_held[c][s] <= store_next;
        end
      end
    end
  end

  // LINES IN EACH FILL SLOT
  // A fill slot holds one line from its first beat until the free pulse after it left or was
  // dropped.
  bit fill_held[CORES][SLICES];
  logic [41:0] fill_line[CORES][SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        for (int s = 0; s < SLICES; s++) fill_held[c][s] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CORES; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          if (cif_frsp_free[s*CORES+c]) fill_held[c][s] <= 1'b0;
          if (lfc_frsp_first[s*CORES+c]) begin
            fill_held[c][s] <= 1'b1;
            fill_line[c][s] <= lfc_frsp_line[s*42+:42];
          end
        end
      end
    end
  end

  // An XI is newly offered when it was not shown and left untaken in the cycle before.
  bit [CORES-1:0] xi_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xi_kept <= '0;
    else xi_kept <= core_xi_valid & ~core_xi_ready;
  end

  // GRANTS WAITING IN EACH EGRESS
  // Lines of two-beat responses written by a slice and not yet freed back to it, per core.
  logic [41:0] grant_line[CORES][SLICES][$];
  bit grant_kept[CORES][SLICES][$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          grant_line[c][s].delete();
          grant_kept[c][s].delete();
        end
      end
    end else begin
      for (int c = 0; c < CORES; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          // A newly offered XI is checked against the grants and fill lines that arrived in
          // earlier cycles and whose free pulse has not come, before this edge updates them.
          if (core_xi_valid[c] && !xi_kept[c] && (int'(core_xi_id[c*6+4+:2]) == s)) begin
            automatic logic [41:0] line = core_xi_line[c*42+:42];
            automatic bit behind = 1'b0;
            for (int k = cif_rsp_free[s*CORES+c] ? 1 : 0; k < grant_line[c][s].size(); k++) begin
              if (grant_kept[c][s][k] && grant_line[c][s][k] == line) behind = 1'b1;
            end
            if (fill_held[c][s] && !cif_frsp_free[s*CORES+c] && fill_line[c][s] == line)
              behind = 1'b1;
            a_xi_offer_behind_grant :
            assert (!behind)
            else
              $error(
                  "bl2_cif: core %0d offered an XI from slice %0d for a line with a grant in its egress",
                  c,
                  s
              );
          end
          if (cif_rsp_free[s*CORES+c] && grant_line[c][s].size() > 0) begin
            void'(grant_line[c][s].pop_front());
            void'(grant_kept[c][s].pop_front());
          end
          if (pipe_rsp_valid[s] && !pipe_rsp_beat[s] && (int'(pipe_rsp_core[s*4+:4]) == c)) begin
            grant_line[c][s].push_back(pipe_rsp_line[s*42+:42]);
            grant_kept[c][s].push_back(is_line_status(pipe_rsp_status[s*3+:3]));
          end
        end
      end
    end
  end

  // The free pulse comes one cycle after the last beat left, so the head it names is no longer
  // in the egress in the cycle of the pulse.
  function automatic bit grant_waiting(int c, int s, logic [41:0] line);
    int first = cif_rsp_free[s*CORES+c] ? 1 : 0;
    for (int k = first; k < grant_line[c][s].size(); k++) begin
      if (grant_kept[c][s][k] && grant_line[c][s][k] == line) return 1;
    end
    return 0;
  endfunction

  genvar gc;
  genvar gs;
  generate
    // The XI hold takes a response's two-beat flag for its grant status.
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : gen_grant_chk
      a_grant_two_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          pipe_rsp_valid[gs] && !pipe_rsp_beat[gs] && is_line_status(pipe_rsp_status[gs*3+:3])
          |-> !pipe_rsp_last[gs])
      else $error("bl2_cif: slice %0d sent a grant as a one-beat response", gs);

      a_fill_one_core :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(lfc_frsp_first[gs*CORES+:CORES] | lfc_frsp_second[gs*CORES+:CORES]))
      else $error("bl2_cif: slice %0d sent one fill beat to several cores", gs);

      // store choice, made a cycle ahead, against a round robin over this cycle's heads
      logic [CORES-1:0] store_pick;

      always_comb begin
        automatic logic found = 1'b0;
        store_pick = '0;
        for (int i = 0; i < CORES; i++) begin
          if (!found && gen_offer[gs].st_req[i] && gen_offer[gs].st_upper_q[i]) begin
            store_pick[i] = 1'b1;
            found = 1'b1;
          end
        end
        for (int i = 0; i < CORES; i++) begin
          if (!found && gen_offer[gs].st_req[i]) begin
            store_pick[i] = 1'b1;
            found = 1'b1;
          end
        end
      end

      a_store_choice :
      assert property (@(posedge clk) disable iff (!rst_n) gen_offer[gs].st_pick_q == store_pick)
      else $error("bl2_cif: slice %0d store choice %h, a round robin gives %h", gs,
                  $sampled(gen_offer[gs].st_pick_q), $sampled(store_pick));
    end

    for (gc = 0; gc < CORES; gc = gc + 1) begin : gen_core_chk
      wire [SLICES-1:0] acks_routed;

      for (gs = 0; gs < SLICES; gs = gs + 1) begin : gen_routed
        assign acks_routed[gs] = cif_xia_valid[gs*CORES+gc];
      end

      // response beats
      a_beats_back_to_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          core_rsp_valid[gc] && core_rsp_ready[gc] && !core_rsp_beat[gc] && is_line_status(
          core_rsp_status[gc*3+:3]
      ) |=> core_rsp_valid[gc] && core_rsp_beat[gc] && $stable(
          core_rsp_tag[gc*6+:6]
      ))
      else $error("bl2_cif: core %0d second beat not back to back", gc);

      a_rsp_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          core_rsp_valid[gc] && !core_rsp_ready[gc]
          |=> core_rsp_valid[gc] && $stable(
          {core_rsp_tag[gc*6+:6], core_rsp_status[gc*3+:3], core_rsp_beat[gc],
                                            core_rsp_data[gc*256+:256]}
      ))
      else $error("bl2_cif: core %0d response changed before it was taken", gc);

      a_one_beat_status :
      assert property (@(posedge clk) disable iff (!rst_n)
          core_rsp_valid[gc] && core_rsp_beat[gc] |-> is_line_status(
          core_rsp_status[gc*3+:3]
      ))
      else $error("bl2_cif: core %0d second beat of a one-beat status", gc);

      // XI port
      a_xi_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          core_xi_valid[gc] && !core_xi_ready[gc]
          |=> ras_core_fence[gc] || core_xi_valid[gc] && $stable(
          {core_xi_id[gc*6+:6], core_xi_line[gc*42+:42]}
      ))
      else $error("bl2_cif: core %0d XI changed before it was taken", gc);

      a_xi_not_fenced :
      assert property (@(posedge clk) disable iff (!rst_n) ras_core_fence[gc] |-> !core_xi_valid[gc])
      else $error("bl2_cif: XI offered to fenced core %0d", gc);

      a_ack_routed_once :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acks_routed))
      else $error("bl2_cif: core %0d ack routed to several slices", gc);

      a_ack_from_core :
      assert property (@(posedge clk) disable iff (!rst_n)
          (acks_routed != '0) |-> core_xia_valid[gc] && !ras_core_fence[gc])
      else $error("bl2_cif: core %0d ack routed without an ack at the port", gc);

      for (gs = 0; gs < SLICES; gs = gs + 1) begin : gen_slice_chk

        // credits
        a_fetch_credit_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
            core_crd_fetch[gc*SLICES+gs] |-> fetch_held[gc][gs] < BL2_DEF_FETCH_CREDITS)
        else $error("bl2_cif: core %0d slice %0d fetch credit returned beyond the limit", gc, gs);

        a_store_credit_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
            core_crd_store[gc*SLICES+gs] |-> store_held[gc][gs] < BL2_DEF_STORE_CREDITS)
        else $error("bl2_cif: core %0d slice %0d store credit returned beyond the limit", gc, gs);

        // ingress queues
        a_fetch_queue_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
            gen_core[gc].u_ingress.gen_slice[gs].fch_push |->
            !gen_core[gc].u_ingress.gen_slice[gs].fch_used[gen_core[gc].u_ingress.gen_slice[gs].fch_wr])
        else $error("bl2_cif: core %0d slice %0d fetch queue overflow", gc, gs);

        a_store_queue_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
            gen_core[gc].u_ingress.gen_slice[gs].st_push |->
            !gen_core[gc].u_ingress.gen_slice[gs].st_used[gen_core[gc].u_ingress.gen_slice[gs].st_wr])
        else $error("bl2_cif: core %0d slice %0d store queue overflow", gc, gs);

        // ingress heads, held in registers of their own
        logic st_head_ok;
        logic fch_head_ok;

        always_comb begin
          automatic logic st_used = gen_core[gc].u_ingress.gen_slice[gs].st_used[
              gen_core[gc].u_ingress.gen_slice[gs].st_rd];
          automatic logic fch_used = gen_core[gc].u_ingress.gen_slice[gs].fch_used[
              gen_core[gc].u_ingress.gen_slice[gs].fch_rd];
          automatic logic fch_free = gen_core[gc].u_ingress.gen_slice[gs].fch_after[
              gen_core[gc].u_ingress.gen_slice[gs].fch_rd] == '0;
          st_head_ok = (gen_core[gc].u_ingress.gen_slice[gs].st_head_valid_q == st_used) &&
              (!st_used || (gen_core[gc].u_ingress.gen_slice[gs].st_head_q == {
            gen_core[gc].u_ingress.gen_slice[gs].st_entry_ctl[
                gen_core[gc].u_ingress.gen_slice[gs].st_rd],
            gen_core[gc].u_ingress.gen_slice[gs].st_entry_line[
                gen_core[gc].u_ingress.gen_slice[gs].st_rd]
          }));
          fch_head_ok = (gen_core[gc].u_ingress.gen_slice[gs].fch_head_valid_q ==
                         (fch_used && fch_free)) && (!fch_used ||
              (gen_core[gc].u_ingress.gen_slice[gs].fch_head_q ==
               gen_core[gc].u_ingress.gen_slice[gs].fch_entry[
                   gen_core[gc].u_ingress.gen_slice[gs].fch_rd]));
        end

        a_store_head :
        assert property (@(posedge clk) disable iff (!rst_n) st_head_ok)
        else $error("bl2_cif: core %0d slice %0d store head register differs from its queue", gc, gs);

        a_fetch_head :
        assert property (@(posedge clk) disable iff (!rst_n) fch_head_ok)
        else $error("bl2_cif: core %0d slice %0d fetch head register differs from its queue", gc, gs);

        // fill slot fields, written a cycle after their beat, against a copy written with it
        logic [5:0] fill_tag_ref;
        logic [255:0] fill_data0_ref;
        logic [255:0] fill_data1_ref;
        wire fill_first = lfc_frsp_first[gs*CORES+gc];
        wire fill_second = lfc_frsp_second[gs*CORES+gc];
        wire fill_shown = gen_core[gc].u_egress.port_valid &&
            gen_core[gc].u_egress.pick[SLICES+2+gs];

        always_ff @(posedge clk) begin
          if (fill_first) begin
            fill_tag_ref <= lfc_frsp_tag[gs*6+:6];
            fill_data0_ref <= lfc_frsp_data[gs*256+:256];
          end
          if (fill_second) fill_data1_ref <= lfc_frsp_data[gs*256+:256];
        end

        a_fill_take_empty :
        assert property (@(posedge clk) disable iff (!rst_n)
            fill_first |-> !gen_core[gc].u_egress.gen_slice[gs].fill_used)
        else $error("bl2_cif: core %0d slice %0d fill slot taken while it holds a line", gc, gs);

        a_fill_second_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            fill_second |-> gen_core[gc].u_egress.gen_slice[gs].fill_used &&
            !gen_core[gc].u_egress.gen_slice[gs].fill_has_second)
        else $error("bl2_cif: core %0d slice %0d fill slot second beat without its first", gc, gs);

        a_fill_line_copy :
        assert property (@(posedge clk) disable iff (!rst_n)
            gen_core[gc].u_egress.gen_slice[gs].fill_used |->
            gen_core[gc].u_egress.gen_slice[gs].fill_held_line == fill_line[gc][gs])
        else $error("bl2_cif: core %0d slice %0d fill slot compares another line", gc, gs);

        a_fill_fields_copy :
        assert property (@(posedge clk) disable iff (!rst_n)
            fill_shown |-> (core_rsp_tag[gc*6+:6] == fill_tag_ref) && (core_rsp_data[gc*256+:256] ==
            (core_rsp_beat[gc] ? fill_data1_ref : fill_data0_ref)))
        else $error("bl2_cif: core %0d slice %0d fill slot shows another tag or data", gc, gs);

        // egress slots
        a_slot_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
            gen_core[gc].u_egress.gen_slice[gs].in_first |->
            !gen_core[gc].u_egress.gen_slice[gs].used[gen_core[gc].u_egress.gen_slice[gs].wr_slot])
        else $error("bl2_cif: core %0d slice %0d response slot overrun by the slice", gc, gs);

        // XI hold behind a grant
        a_xi_behind_grant :
        assert property (@(posedge clk) disable iff (!rst_n)
            cif_xi_take[gs*CORES+gc] |-> !grant_waiting(
            gc, gs, xi_out_line[gs*42+:42]
        ))
        else
          $error(
              "bl2_cif: core %0d took an XI from slice %0d for a line with a grant in its egress",
              gc,
              gs
          );

        a_ack_slot :
        assert property (@(posedge clk) disable iff (!rst_n) cif_xia_valid[gs*CORES+gc] |->
            (core_xia_id[gc*6+:6] == {gs[1:0], cif_xia_slot[(gs*CORES+gc)*4+:4]}))
        else $error("bl2_cif: core %0d ack routed to slice %0d with another id", gc, gs);

        a_xi_take_fenced :
        assert property (@(posedge clk) disable iff (!rst_n)
            ras_core_fence[gc] |-> !cif_xi_take[gs*CORES+gc])
        else $error("bl2_cif: fenced core %0d took an XI from slice %0d", gc, gs);

        a_xi_take_offered :
        assert property (@(posedge clk) disable iff (!rst_n) cif_xi_take[gs*CORES+gc] |-> xi_out_valid[gs*CORES+gc])
        else $error("bl2_cif: core %0d took an XI that slice %0d did not offer", gc, gs);
      end

      a_own_answer_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          gen_core[gc].u_ingress.answer_push |-> !gen_core[gc].u_ingress.answer_full)
      else $error("bl2_cif: core %0d answer queue overflow", gc);

      a_spare_answer_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          gen_core[gc].u_ingress.spare_push |-> !gen_core[gc].u_ingress.spare_full)
      else $error("bl2_cif: core %0d answer to a request without a credit has no room", gc);

      // XI PORT PASS-OVER BOUND
      // An XI once offered stays pending at its slice until this port takes it or the core is
      // fenced, so the count runs from a take or fence to the next take, across cycles in which
      // the slice does not offer. A slice is passed over when it offers and another is taken.
      wire xi_room = gen_core[gc].u_xi.room;
      wire [SLICES-1:0] xi_offer = gen_core[gc].u_xi.offer;
      wire [SLICES-1:0] xi_take = gen_core[gc].u_xi.xi_take;

      // RESPONSE PORT PASS-OVER BOUND
      // A line slot is passed over when the port chooses another source while the slot is not
      // held by its fill slot. The count runs until the slot is chosen, across held cycles.
      wire egr_choose = !gen_core[gc].u_egress.held_q && gen_core[gc].u_egress.port_valid;
      wire [SLICES-1:0] egr_head = gen_core[gc].u_egress.head_valid[SLICES-1:0];
      wire [SLICES-1:0] egr_req = gen_core[gc].u_egress.arb_req[SLICES-1:0];
      wire [SLICES-1:0] egr_grant = gen_core[gc].u_egress.grant[SLICES-1:0];

      for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_pass
        integer xi_passed;
        integer line_passed;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            xi_passed   <= 0;
            line_passed <= 0;
          end else begin
            if (ras_core_fence[gc] || xi_take[gs]) xi_passed <= 0;
            else if (xi_room && xi_offer[gs] && (xi_take != '0)) xi_passed <= xi_passed + 1;
            if (!egr_head[gs] || (egr_choose && egr_grant[gs])) line_passed <= 0;
            else if (egr_choose && egr_req[gs]) line_passed <= line_passed + 1;
          end
        end

        a_xi_passed_over :
        assert property (@(posedge clk) disable iff (!rst_n) xi_passed <= 2 * (SLICES - 1))
        else $error("bl2_cif: core %0d XI port passed slice %0d over %0d times", gc, gs, xi_passed);

        a_line_passed_over :
        assert property (@(posedge clk) disable iff (!rst_n) line_passed < 2 * SLICES + 2)
        else $error("bl2_cif: core %0d response port passed slice %0d's line slot over %0d times", gc, gs,
                    line_passed);
      end
    end
  endgenerate


endmodule

bind bl2_cif bl2_cif_chk #(
    .CORES(CORES),
    .SLICES(SLICES),
    .EGR_SLOTS(EGR_SLOTS)
) u_bl2_cif_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .core_req_valid(core_req_valid),
    .core_req_ready(core_req_ready),
    .core_req_cmd(core_req_cmd),
    .core_req_addr(core_req_addr),
    .core_crd_fetch(core_crd_fetch),
    .core_crd_store(core_crd_store),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_tag(core_rsp_tag),
    .core_rsp_status(core_rsp_status),
    .core_rsp_beat(core_rsp_beat),
    .core_rsp_data(core_rsp_data),
    .core_xi_valid(core_xi_valid),
    .core_xi_ready(core_xi_ready),
    .core_xi_id(core_xi_id),
    .core_xi_line(core_xi_line),
    .core_xia_valid(core_xia_valid),
    .core_xia_id(core_xia_id),
    .ras_core_fence(ras_core_fence),
    .pipe_rsp_valid(pipe_rsp_valid),
    .pipe_rsp_core(pipe_rsp_core),
    .pipe_rsp_status(pipe_rsp_status),
    .pipe_rsp_beat(pipe_rsp_beat),
    .pipe_rsp_last(pipe_rsp_last),
    .pipe_rsp_line(pipe_rsp_line),
    .cif_rsp_free(cif_rsp_free),
    .lfc_frsp_first(lfc_frsp_first),
    .lfc_frsp_second(lfc_frsp_second),
    .lfc_frsp_tag(lfc_frsp_tag),
    .lfc_frsp_data(lfc_frsp_data),
    .lfc_frsp_line(lfc_frsp_line),
    .cif_frsp_free(cif_frsp_free),
    .xi_out_valid(xi_out_valid),
    .xi_out_line(xi_out_line),
    .cif_xi_take(cif_xi_take),
    .cif_xia_valid(cif_xia_valid),
    .cif_xia_slot(cif_xia_slot),
    .cif_fch_valid(cif_fch_valid),
    .cif_st_valid(cif_st_valid)
);

