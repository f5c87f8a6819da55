// Core interface of one die: request ingress, per-slice offers, response and XI egress
module bl2_cif #(
    parameter integer CORES = 16,
    parameter integer SLICES = 4,
    parameter integer EGR_SLOTS = 2
) (
    clk,
    rst_n,
    init_done,
    core_req_valid,
    core_req_ready,
    core_req_cmd,
    core_req_tag,
    core_req_addr,
    core_req_mask,
    core_req_data,
    core_crd_fetch,
    core_crd_store,
    core_rsp_valid,
    core_rsp_ready,
    core_rsp_tag,
    core_rsp_status,
    core_rsp_beat,
    core_rsp_data,
    core_xi_valid,
    core_xi_ready,
    core_xi_id,
    core_xi_kind,
    core_xi_line,
    core_xia_valid,
    core_xia_id,
    ras_addr_lo,
    ras_addr_hi,
    ras_rsv_base,
    ras_rsv_end,
    ras_core_fence,
    cif_fch_valid,
    cif_fch_core,
    cif_fch_cmd,
    cif_fch_tag,
    cif_fch_line,
    lfc_fch_pop,
    lfc_fch_block,
    lfc_pf_ok,
    cif_st_valid,
    cif_st_core,
    cif_st_cmd,
    cif_st_tag,
    cif_st_line,
    cif_st_half,
    cif_st_mask,
    cif_st_data,
    pipe_st_pop,
    pipe_rsp_valid,
    pipe_rsp_core,
    pipe_rsp_tag,
    pipe_rsp_status,
    pipe_rsp_beat,
    pipe_rsp_last,
    pipe_rsp_data,
    pipe_rsp_line,
    cif_rsp_free,
    lfc_frsp_first,
    lfc_frsp_second,
    lfc_frsp_tag,
    lfc_frsp_status,
    lfc_frsp_data,
    lfc_frsp_line,
    lfc_frsp_open,
    lfc_fslot_open,
    lfc_fslot_drop,
    cif_frsp_free,
    xi_out_valid,
    xi_out_slot,
    xi_out_kind,
    xi_out_line,
    cif_xi_take,
    cif_xi_dlv,
    cif_xia_valid,
    cif_xia_slot,
    cif_evt_valid,
    cif_evt_unit,
    cif_evt_code,
    cif_evt_addr,
    cif_evt_syndrome,
    cif_evt_fatal
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  localparam integer CORE_W = 4;  // core number on the slice buses
  localparam integer EVTS = 2 * CORES;  // request events, then ack events

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // CORE PORTS
  input wire [CORES-1:0] core_req_valid;
  output wire [CORES-1:0] core_req_ready;
  input wire [CORES*BL2_CMD_W-1:0] core_req_cmd;
  input wire [CORES*BL2_TAG_W-1:0] core_req_tag;
  input wire [CORES*BL2_PA_W-1:0] core_req_addr;
  input wire [CORES*BL2_BEAT_BYTES-1:0] core_req_mask;
  input wire [CORES*BL2_BEAT_W-1:0] core_req_data;
  output wire [CORES*SLICES-1:0] core_crd_fetch;
  output wire [CORES*SLICES-1:0] core_crd_store;
  output wire [CORES-1:0] core_rsp_valid;
  input wire [CORES-1:0] core_rsp_ready;
  output wire [CORES*BL2_TAG_W-1:0] core_rsp_tag;
  output wire [CORES*BL2_STAT_W-1:0] core_rsp_status;
  output wire [CORES-1:0] core_rsp_beat;
  output wire [CORES*BL2_BEAT_W-1:0] core_rsp_data;
  output wire [CORES-1:0] core_xi_valid;
  input wire [CORES-1:0] core_xi_ready;
  output wire [CORES*BL2_XI_ID_W-1:0] core_xi_id;
  output wire [CORES-1:0] core_xi_kind;
  output wire [CORES*BL2_LINE_W-1:0] core_xi_line;
  input wire [CORES-1:0] core_xia_valid;
  input wire [CORES*BL2_XI_ID_W-1:0] core_xia_id;

  // CONFIGURATION
  input wire [BL2_LINE_W-1:0] ras_addr_lo;
  input wire [BL2_LINE_W:0] ras_addr_hi;
  input wire [BL2_LINE_W-1:0] ras_rsv_base;
  input wire [BL2_LINE_W:0] ras_rsv_end;
  input wire [CORES-1:0] ras_core_fence;

  // SLICE FETCH CLASS
  output wire [SLICES-1:0] cif_fch_valid;
  output wire [SLICES*CORE_W-1:0] cif_fch_core;
  output wire [SLICES*BL2_CMD_W-1:0] cif_fch_cmd;
  output wire [SLICES*BL2_TAG_W-1:0] cif_fch_tag;
  output wire [SLICES*BL2_LINE_W-1:0] cif_fch_line;
  input wire [SLICES-1:0] lfc_fch_pop;
  input wire [SLICES*CORES-1:0] lfc_fch_block;
  input wire [SLICES-1:0] lfc_pf_ok;

  // SLICE STORE CLASS
  output wire [SLICES-1:0] cif_st_valid;
  output wire [SLICES*CORE_W-1:0] cif_st_core;
  output wire [SLICES*BL2_CMD_W-1:0] cif_st_cmd;
  output wire [SLICES*BL2_TAG_W-1:0] cif_st_tag;
  output wire [SLICES*BL2_LINE_W-1:0] cif_st_line;
  output wire [SLICES-1:0] cif_st_half;
  output wire [SLICES*BL2_BEAT_BYTES-1:0] cif_st_mask;
  output wire [SLICES*BL2_BEAT_W-1:0] cif_st_data;
  input wire [SLICES-1:0] pipe_st_pop;

  // SLICE RESPONSES
  input wire [SLICES-1:0] pipe_rsp_valid;
  input wire [SLICES*CORE_W-1:0] pipe_rsp_core;
  input wire [SLICES*BL2_TAG_W-1:0] pipe_rsp_tag;
  input wire [SLICES*BL2_STAT_W-1:0] pipe_rsp_status;
  input wire [SLICES-1:0] pipe_rsp_beat;
  input wire [SLICES-1:0] pipe_rsp_last;
  input wire [SLICES*BL2_BEAT_W-1:0] pipe_rsp_data;
  input wire [SLICES*BL2_LINE_W-1:0] pipe_rsp_line;
  output wire [SLICES*CORES-1:0] cif_rsp_free;
  input wire [SLICES*CORES-1:0] lfc_frsp_first;  // fill beats from a slice's receive path, per core
  input wire [SLICES*CORES-1:0] lfc_frsp_second;
  input wire [SLICES*BL2_TAG_W-1:0] lfc_frsp_tag;
  input wire [SLICES*BL2_STAT_W-1:0] lfc_frsp_status;
  input wire [SLICES*BL2_BEAT_W-1:0] lfc_frsp_data;
  input wire [SLICES*BL2_LINE_W-1:0] lfc_frsp_line;
  input wire [SLICES-1:0] lfc_frsp_open;  // the line's entry is written
  input wire [SLICES*CORES-1:0] lfc_fslot_open;  // the held line's entry is written now
  input wire [SLICES*CORES-1:0] lfc_fslot_drop;  // the held line is dropped
  output wire [SLICES*CORES-1:0] cif_frsp_free;

  // SLICE XI
  input wire [SLICES*CORES-1:0] xi_out_valid;
  input wire [SLICES*BL2_XI_SLOT_W-1:0] xi_out_slot;
  input wire [SLICES-1:0] xi_out_kind;
  input wire [SLICES*BL2_LINE_W-1:0] xi_out_line;
  output wire [SLICES*CORES-1:0] cif_xi_take;
  output wire [SLICES*CORES-1:0] cif_xi_dlv;
  output wire [SLICES*CORES-1:0] cif_xia_valid;
  output wire [SLICES*CORES*BL2_XI_SLOT_W-1:0] cif_xia_slot;

  // EVENTS
  output wire [EVTS-1:0] cif_evt_valid;
  output wire [EVTS*4-1:0] cif_evt_unit;
  output wire [EVTS*8-1:0] cif_evt_code;
  output wire [EVTS*BL2_PA_W-1:0] cif_evt_addr;
  output wire [EVTS*16-1:0] cif_evt_syndrome;
  output wire [EVTS-1:0] cif_evt_fatal;

  // READY
  // The request channel opens the cycle after the init sweep ends. After that a core's
  // ready falls only while its ingress has no room for another answer to a request sent
  // without a credit.
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= init_done;
  end

  // FILL DATA COPY
  // The fill slots store a beat's data, tag and line a cycle after the beat, from this copy, so
  // that the slice's late fill choice drives only their flags. The port shows a fill only once
  // its second beat is in, which is after those writes.
  reg [SLICES*BL2_TAG_W-1:0] frsp_tag_q;
  reg [SLICES*BL2_BEAT_W-1:0] frsp_data_q;
  reg [SLICES*BL2_LINE_W-1:0] frsp_line_q;

  always @(posedge clk) begin
    frsp_tag_q <= lfc_frsp_tag;
    frsp_data_q <= lfc_frsp_data;
    frsp_line_q <= lfc_frsp_line;
  end

  // PER-CORE HEADS
  wire [CORES*SLICES-1:0] fch_head_valid;
  wire [CORES*SLICES*BL2_CMD_W-1:0] fch_head_cmd;
  wire [CORES*SLICES*BL2_TAG_W-1:0] fch_head_tag;
  wire [CORES*SLICES*BL2_LINE_W-1:0] fch_head_line;
  wire [CORES*SLICES-1:0] st_head_valid;
  wire [CORES*SLICES*BL2_CMD_W-1:0] st_head_cmd;
  wire [CORES*SLICES*BL2_TAG_W-1:0] st_head_tag;
  wire [CORES*SLICES*BL2_LINE_W-1:0] st_head_line;
  wire [CORES*SLICES-1:0] st_head_half;
  wire [CORES*SLICES*BL2_BEAT_BYTES-1:0] st_head_mask;
  wire [CORES*SLICES*BL2_BEAT_W-1:0] st_head_data;
  wire [CORES*SLICES-1:0] st_next_stay;
  wire [CORES*SLICES-1:0] st_next_take;
  wire [SLICES*CORES-1:0] fch_grant;
  wire [SLICES*CORES-1:0] st_grant;

  genvar c;
  genvar s;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : gen_core
      localparam [CORE_W-1:0] CORE_NUM = c;
      wire [SLICES-1:0] fch_pop;
      wire [SLICES-1:0] st_pop;
      wire [SLICES-1:0] crd_fetch;
      wire [SLICES-1:0] crd_store;
      wire [SLICES-1:0] wr_valid;
      wire [SLICES-1:0] rsp_free;
      wire [SLICES-1:0] fill_first;
      wire [SLICES-1:0] fill_second;
      wire [SLICES-1:0] fill_free;
      wire [SLICES-1:0] fill_release;
      wire [SLICES-1:0] fill_drop;
      wire [SLICES-1:0] xi_valid;
      wire [SLICES-1:0] xi_hold;
      wire [SLICES-1:0] xi_fill_hold;
      wire [BL2_LINE_W-1:0] xi_port_line;
      wire [SLICES-1:0] xi_take;
      wire [SLICES-1:0] xi_dlv;
      wire [SLICES-1:0] xia_valid;
      wire [BL2_XI_SLOT_W-1:0] xia_slot;
      wire err_valid;
      wire [BL2_TAG_W-1:0] err_tag;
      wire [BL2_STAT_W-1:0] err_status;
      wire err_pop;
      wire spare_valid;
      wire [BL2_TAG_W-1:0] spare_tag;
      wire spare_pop;
      wire tag_done_valid;
      wire [BL2_TAG_W-1:0] tag_done_tag;
      wire req_hold;
      wire req_evt_valid;
      wire [7:0] req_evt_code;
      wire [BL2_PA_W-1:0] req_evt_addr;
      wire [15:0] req_evt_syndrome;
      wire ack_evt_valid;
      wire [7:0] ack_evt_code;
      wire [15:0] ack_evt_syndrome;

      for (s = 0; s < SLICES; s = s + 1) begin : gen_slice
        assign fch_pop[s] = lfc_fch_pop[s] & fch_grant[s*CORES+c];
        assign st_pop[s] = pipe_st_pop[s] & st_grant[s*CORES+c];
        assign core_crd_fetch[c*SLICES+s] = crd_fetch[s];
        assign core_crd_store[c*SLICES+s] = crd_store[s];
        assign wr_valid[s] = pipe_rsp_valid[s] & (pipe_rsp_core[s*CORE_W+:CORE_W] == CORE_NUM);
        assign cif_rsp_free[s*CORES+c] = rsp_free[s];
        assign fill_first[s] = lfc_frsp_first[s*CORES+c];
        assign fill_second[s] = lfc_frsp_second[s*CORES+c];
        assign cif_frsp_free[s*CORES+c] = fill_free[s];
        assign fill_release[s] = lfc_fslot_open[s*CORES+c];
        assign fill_drop[s] = lfc_fslot_drop[s*CORES+c];
        assign xi_valid[s] = xi_out_valid[s*CORES+c];
        assign cif_xi_take[s*CORES+c] = xi_take[s];
        assign cif_xi_dlv[s*CORES+c] = xi_dlv[s];
        assign cif_xia_valid[s*CORES+c] = xia_valid[s];
        assign cif_xia_slot[(s*CORES+c)*BL2_XI_SLOT_W+:BL2_XI_SLOT_W] = xia_slot;
      end

      assign core_req_ready[c] = ready_q & ~req_hold;
      assign core_xi_line[c*BL2_LINE_W+:BL2_LINE_W] = xi_port_line;

      bl2_cif_ingress #(
          .SLICES (SLICES),
          .CORE_ID(CORE_NUM)
      ) u_ingress (
          .clk(clk),
          .rst_n(rst_n),
          .req_valid(core_req_valid[c] & core_req_ready[c]),
          .req_cmd(core_req_cmd[c*BL2_CMD_W+:BL2_CMD_W]),
          .req_tag(core_req_tag[c*BL2_TAG_W+:BL2_TAG_W]),
          .req_addr(core_req_addr[c*BL2_PA_W+:BL2_PA_W]),
          .req_mask(core_req_mask[c*BL2_BEAT_BYTES+:BL2_BEAT_BYTES]),
          .req_data(core_req_data[c*BL2_BEAT_W+:BL2_BEAT_W]),
          .fence(ras_core_fence[c]),
          .addr_lo(ras_addr_lo),
          .addr_hi(ras_addr_hi),
          .rsv_base(ras_rsv_base),
          .rsv_end(ras_rsv_end),
          .pf_ok(lfc_pf_ok),
          .fch_valid(fch_head_valid[c*SLICES+:SLICES]),
          .fch_cmd(fch_head_cmd[c*SLICES*BL2_CMD_W+:SLICES*BL2_CMD_W]),
          .fch_tag(fch_head_tag[c*SLICES*BL2_TAG_W+:SLICES*BL2_TAG_W]),
          .fch_line(fch_head_line[c*SLICES*BL2_LINE_W+:SLICES*BL2_LINE_W]),
          .fch_pop(fch_pop),
          .st_valid(st_head_valid[c*SLICES+:SLICES]),
          .st_cmd(st_head_cmd[c*SLICES*BL2_CMD_W+:SLICES*BL2_CMD_W]),
          .st_tag(st_head_tag[c*SLICES*BL2_TAG_W+:SLICES*BL2_TAG_W]),
          .st_line(st_head_line[c*SLICES*BL2_LINE_W+:SLICES*BL2_LINE_W]),
          .st_half(st_head_half[c*SLICES+:SLICES]),
          .st_mask(st_head_mask[c*SLICES*BL2_BEAT_BYTES+:SLICES*BL2_BEAT_BYTES]),
          .st_data(st_head_data[c*SLICES*BL2_BEAT_W+:SLICES*BL2_BEAT_W]),
          .st_next_stay(st_next_stay[c*SLICES+:SLICES]),
          .st_next_take(st_next_take[c*SLICES+:SLICES]),
          .st_pop(st_pop),
          .crd_fetch(crd_fetch),
          .crd_store(crd_store),
          .err_valid(err_valid),
          .err_tag(err_tag),
          .err_status(err_status),
          .err_pop(err_pop),
          .spare_valid(spare_valid),
          .spare_tag(spare_tag),
          .spare_pop(spare_pop),
          .tag_done_valid(tag_done_valid),
          .tag_done_tag(tag_done_tag),
          .req_hold(req_hold),
          .evt_valid(req_evt_valid),
          .evt_code(req_evt_code),
          .evt_addr(req_evt_addr),
          .evt_syndrome(req_evt_syndrome)
      );

      bl2_cif_egress #(
          .SLICES(SLICES),
          .EGR_SLOTS(EGR_SLOTS)
      ) u_egress (
          .clk(clk),
          .rst_n(rst_n),
          .wr_valid(wr_valid),
          .rsp_tag(pipe_rsp_tag),
          .rsp_status(pipe_rsp_status),
          .rsp_beat(pipe_rsp_beat),
          .rsp_last(pipe_rsp_last),
          .rsp_data(pipe_rsp_data),
          .rsp_line(pipe_rsp_line),
          .fill_first(fill_first),
          .fill_second(fill_second),
          .fill_status(lfc_frsp_status),
          .fill_tag_q(frsp_tag_q),
          .fill_data_q(frsp_data_q),
          .fill_line_q(frsp_line_q),
          .fill_open(lfc_frsp_open),
          .fill_release(fill_release),
          .fill_drop(fill_drop),
          .err_valid(err_valid),
          .err_tag(err_tag),
          .err_status(err_status),
          .err_pop(err_pop),
          .spare_valid(spare_valid),
          .spare_tag(spare_tag),
          .spare_pop(spare_pop),
          .tag_done_valid(tag_done_valid),
          .tag_done_tag(tag_done_tag),
          .core_rsp_valid(core_rsp_valid[c]),
          .core_rsp_ready(core_rsp_ready[c]),
          .core_rsp_tag(core_rsp_tag[c*BL2_TAG_W+:BL2_TAG_W]),
          .core_rsp_status(core_rsp_status[c*BL2_STAT_W+:BL2_STAT_W]),
          .core_rsp_beat(core_rsp_beat[c]),
          .core_rsp_data(core_rsp_data[c*BL2_BEAT_W+:BL2_BEAT_W]),
          .rsp_free(rsp_free),
          .fill_free(fill_free),
          .xi_line(xi_out_line),
          .xi_hold(xi_hold),
          .xi_port_line(xi_port_line),
          .xi_fill_hold(xi_fill_hold)
      );

      bl2_cif_xi #(
          .SLICES (SLICES),
          .CORE_ID(CORE_NUM)
      ) u_xi (
          .clk(clk),
          .rst_n(rst_n),
          .fence(ras_core_fence[c]),
          .xi_valid(xi_valid),
          .xi_slot(xi_out_slot),
          .xi_kind(xi_out_kind),
          .xi_line(xi_out_line),
          .xi_hold(xi_hold),
          .xi_fill_hold(xi_fill_hold),
          .xi_take(xi_take),
          .xi_dlv(xi_dlv),
          .xia_valid(xia_valid),
          .xia_slot(xia_slot),
          .core_xi_valid(core_xi_valid[c]),
          .core_xi_ready(core_xi_ready[c]),
          .core_xi_id(core_xi_id[c*BL2_XI_ID_W+:BL2_XI_ID_W]),
          .core_xi_kind(core_xi_kind[c]),
          .core_xi_line(xi_port_line),
          .core_xia_valid(core_xia_valid[c]),
          .core_xia_id(core_xia_id[c*BL2_XI_ID_W+:BL2_XI_ID_W]),
          .evt_valid(ack_evt_valid),
          .evt_code(ack_evt_code),
          .evt_syndrome(ack_evt_syndrome)
      );

      // event ports
      assign cif_evt_valid[c] = req_evt_valid;
      assign cif_evt_code[c*8+:8] = req_evt_code;
      assign cif_evt_addr[c*BL2_PA_W+:BL2_PA_W] = req_evt_addr;
      assign cif_evt_syndrome[c*16+:16] = req_evt_syndrome;
      assign cif_evt_valid[CORES+c] = ack_evt_valid;
      assign cif_evt_code[(CORES+c)*8+:8] = ack_evt_code;
      assign cif_evt_addr[(CORES+c)*BL2_PA_W+:BL2_PA_W] = {BL2_PA_W{1'b0}};
      assign cif_evt_syndrome[(CORES+c)*16+:16] = ack_evt_syndrome;
    end

    for (c = 0; c < EVTS; c = c + 1) begin : gen_evt_const
      assign cif_evt_unit[c*4+:4] = BL2_UNIT_CIF;
      assign cif_evt_fatal[c] = 1'b0;
    end
  endgenerate

  // STORE ROUND ROBIN
  // The same choice as the shared round-robin arbiter makes, written out here because the
  // store offer keeps its pointer and its choice in registers of its own.
  localparam integer RR_LEVELS = (CORES > 1) ? $clog2(CORES) : 1;

  function automatic [CORES-1:0] lowest_core;
    input [CORES-1:0] bits;
    reg [CORES-1:0] below;
    integer level;
    integer i;
    begin
      below = bits;
      for (level = 0; level < RR_LEVELS; level = level + 1) begin
        for (i = CORES - 1; i >= 0; i = i - 1) begin
          if (i >= (1 << level)) below[i] = below[i] | below[i-(1<<level)];
        end
      end
      lowest_core = bits;
      for (i = 1; i < CORES; i = i + 1) lowest_core[i] = bits[i] & !below[i-1];
    end
  endfunction

  function automatic [CORES-1:0] at_or_below_core;
    input [CORES-1:0] bits;
    reg [CORES-1:0] above;
    integer level;
    integer i;
    begin
      above = bits;
      for (level = 0; level < RR_LEVELS; level = level + 1) begin
        for (i = 0; i < CORES; i = i + 1) begin
          if (i + (1 << level) < CORES) above[i] = above[i] | above[i+(1<<level)];
        end
      end
      at_or_below_core = above;
    end
  endfunction

  function automatic [CORES-1:0] next_core;
    input [CORES-1:0] req;
    input [CORES-1:0] upper;
    begin
      next_core = ((req & upper) != {CORES{1'b0}}) ? lowest_core(req & upper) : lowest_core(req);
    end
  endfunction

  // SLICE OFFERS
  // The store choice is registered. It is made a cycle ahead from the head valids the ingress
  // queues will show, once without and once with a take of the chosen head, and the take picks
  // between the two. The register so names the core that a round robin over this cycle's heads
  // would name, and keeps that round robin out of the slice's pass arbiter.
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_offer
      wire [CORES-1:0] fch_req;
      wire [CORES-1:0] st_req;
      wire [CORES-1:0] fch_pick;
      wire [CORES-1:0] st_stay;
      wire [CORES-1:0] st_taken;
      reg [CORES-1:0] st_pick_q;
      reg [CORES-1:0] st_upper_q;

      for (c = 0; c < CORES; c = c + 1) begin : gen_req
        assign fch_req[c] = fch_head_valid[c*SLICES+s] & ~lfc_fch_block[s*CORES+c];
        assign st_req[c]  = st_head_valid[c*SLICES+s];
        assign st_stay[c] = st_next_stay[c*SLICES+s];
        assign st_taken[c] = st_pick_q[c] ? st_next_take[c*SLICES+s] : st_next_stay[c*SLICES+s];
      end

      bl2_rr_arb #(
          .N(CORES)
      ) u_fch_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (fch_req),
          .adv  (lfc_fch_pop[s]),
          .grant(fch_pick)
      );

      // store choice
      wire st_adv = pipe_st_pop[s] && (st_pick_q != {CORES{1'b0}});
      wire [CORES-1:0] st_upper_taken = ~at_or_below_core(st_pick_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_pick_q  <= {CORES{1'b0}};
          st_upper_q <= {CORES{1'b1}};
        end else if (st_adv) begin
          st_pick_q  <= next_core(st_taken, st_upper_taken);
          st_upper_q <= st_upper_taken;
        end else begin
          st_pick_q <= next_core(st_stay, st_upper_q);
        end
      end

      assign fch_grant[s*CORES+:CORES] = fch_pick;
      assign st_grant[s*CORES+:CORES]  = st_pick_q;

      reg [CORE_W-1:0] fch_core;
      reg [BL2_CMD_W-1:0] fch_cmd;
      reg [BL2_TAG_W-1:0] fch_tag;
      reg [BL2_LINE_W-1:0] fch_line;
      reg [CORE_W-1:0] st_core;
      reg [BL2_CMD_W-1:0] st_cmd;
      reg [BL2_TAG_W-1:0] st_tag;
      reg [BL2_LINE_W-1:0] st_line;
      reg st_half;
      reg [BL2_BEAT_BYTES-1:0] st_mask;
      reg [BL2_BEAT_W-1:0] st_data;
      integer n;
      always @(*) begin
        fch_core = {CORE_W{1'b0}};
        fch_cmd  = {BL2_CMD_W{1'b0}};
        fch_tag  = {BL2_TAG_W{1'b0}};
        fch_line = {BL2_LINE_W{1'b0}};
        st_core  = {CORE_W{1'b0}};
        st_cmd   = {BL2_CMD_W{1'b0}};
        st_tag   = {BL2_TAG_W{1'b0}};
        st_line  = {BL2_LINE_W{1'b0}};
        st_half  = 1'b0;
        st_mask  = {BL2_BEAT_BYTES{1'b0}};
        st_data  = {BL2_BEAT_W{1'b0}};
        for (n = 0; n < CORES; n = n + 1) begin
          if (fch_pick[n]) begin
            fch_core = n[CORE_W-1:0];
            fch_cmd  = fch_head_cmd[(n*SLICES+s)*BL2_CMD_W+:BL2_CMD_W];
            fch_tag  = fch_head_tag[(n*SLICES+s)*BL2_TAG_W+:BL2_TAG_W];
            fch_line = fch_head_line[(n*SLICES+s)*BL2_LINE_W+:BL2_LINE_W];
          end
          if (st_pick_q[n]) begin
            st_core = n[CORE_W-1:0];
            st_cmd  = st_head_cmd[(n*SLICES+s)*BL2_CMD_W+:BL2_CMD_W];
            st_tag  = st_head_tag[(n*SLICES+s)*BL2_TAG_W+:BL2_TAG_W];
            st_line = st_head_line[(n*SLICES+s)*BL2_LINE_W+:BL2_LINE_W];
            st_half = st_head_half[n*SLICES+s];
            st_mask = st_head_mask[(n*SLICES+s)*BL2_BEAT_BYTES+:BL2_BEAT_BYTES];
            st_data = st_head_data[(n*SLICES+s)*BL2_BEAT_W+:BL2_BEAT_W];
          end
        end
      end

      assign cif_fch_valid[s] = (fch_req != {CORES{1'b0}});
      assign cif_fch_core[s*CORE_W+:CORE_W] = fch_core;
      assign cif_fch_cmd[s*BL2_CMD_W+:BL2_CMD_W] = fch_cmd;
      assign cif_fch_tag[s*BL2_TAG_W+:BL2_TAG_W] = fch_tag;
      assign cif_fch_line[s*BL2_LINE_W+:BL2_LINE_W] = fch_line;
      assign cif_st_valid[s] = (st_req != {CORES{1'b0}});
      assign cif_st_core[s*CORE_W+:CORE_W] = st_core;
      assign cif_st_cmd[s*BL2_CMD_W+:BL2_CMD_W] = st_cmd;
      assign cif_st_tag[s*BL2_TAG_W+:BL2_TAG_W] = st_tag;
      assign cif_st_line[s*BL2_LINE_W+:BL2_LINE_W] = st_line;
      assign cif_st_half[s] = st_half;
      assign cif_st_mask[s*BL2_BEAT_BYTES+:BL2_BEAT_BYTES] = st_mask;
      assign cif_st_data[s*BL2_BEAT_W+:BL2_BEAT_W] = st_data;
    end
  endgenerate

endmodule
