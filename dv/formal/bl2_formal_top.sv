// Proof harness for the formal build, with cores that keep the core contract and a simple memory
module bl2_formal_top #(
    parameter integer CORES     = 2,
    parameter integer SLICES    = 1,
    parameter integer SETS      = 1,
    parameter integer WAYS      = 2,
    parameter integer LINKS     = 1,
    parameter integer LFC_TRK   = 2,
    parameter integer IO_TRK    = 1,
    parameter integer CO_TRK    = 3,
    parameter integer SNP_TRK   = 2,
    parameter integer PWB_LINES = 2,
    parameter integer LINES     = 3,   // lines the cores use, one more than the ways
    parameter integer STALL     = 2,   // cycles a core may hold its response or XI ready low
    parameter integer ACK_WAIT  = 4,   // cycles an acknowledgment that is due may wait
    parameter integer MEM_WAIT  = 4,   // cycles the memory may wait before its read data
    parameter integer RSP_BOUND = 256,  // cycles from a request to its last response beat
    parameter integer OPENING   = 0,    // cycles of the fixed opening below, 0 for none
    parameter integer REMOTE    = 0     // 1: link 0 is cut and joined to the die 1 model below
) (
    input wire clk,
    input wire [CORES-1:0] any_req_valid,
    input wire [CORES*4-1:0] any_req_cmd,
    input wire [CORES*2-1:0] any_req_tag,
    input wire [CORES*2-1:0] any_req_line,
    input wire [CORES-1:0] any_req_half,
    input wire [CORES-1:0] any_rsp_ready,
    input wire [CORES-1:0] any_xi_ready,
    input wire [CORES-1:0] any_ack_valid,
    input wire [CORES*4-1:0] any_ack_slot,
    input wire any_mem_go,
    input wire any_mem_bgo,
    input wire any_remote_go,
    input wire any_remote_ready
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_cmd.vh"
  `include "bl2_regs.vh"

  // RESET
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd3);

  always @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
  end

  // OPENING
  // A task may start from the state that a fixed opening leaves: core 0 fetches line 1 exclusive
  // at once, every ready is high, every XI is acknowledged as soon as it may be and memory
  // answers at once. The solver's inputs take over after OPENING cycles.
  reg [7:0] cycle_q = 8'd0;
  wire opening = (cycle_q < OPENING);

  always @(posedge clk) begin
    if (cycle_q != 8'hff) cycle_q <= cycle_q + 1'b1;
  end

  wire [CORES-1:0] in_req_valid;
  wire [CORES*4-1:0] in_req_cmd;
  wire [CORES*2-1:0] in_req_tag = opening ? {(CORES * 2) {1'b0}} : any_req_tag;
  wire [CORES*2-1:0] in_req_line = opening ? {(CORES * 2) {1'b0}} : any_req_line;
  wire [CORES-1:0] in_req_half = opening ? {CORES{1'b0}} : any_req_half;
  wire [CORES-1:0] in_rsp_ready = opening ? {CORES{1'b1}} : any_rsp_ready;
  wire [CORES-1:0] in_xi_ready = opening ? {CORES{1'b1}} : any_xi_ready;
  wire [CORES-1:0] in_ack_valid = opening ? {CORES{1'b1}} : any_ack_valid;
  wire [CORES*4-1:0] in_ack_slot;
  wire in_mem_go = opening || any_mem_go;
  wire in_mem_bgo = opening || any_mem_bgo;

  // CORE PORTS
  wire [CORES-1:0] core_req_valid;
  wire [CORES-1:0] core_req_ready;
  wire [CORES*4-1:0] core_req_cmd;
  wire [CORES*6-1:0] core_req_tag;
  wire [CORES*48-1:0] core_req_addr;
  wire [CORES*32-1:0] core_req_mask = {CORES{32'hffff_ffff}};
  wire [CORES*256-1:0] core_req_data = {(CORES * 256) {1'b0}};
  wire [CORES*SLICES-1:0] core_crd_fetch;
  wire [CORES*SLICES-1:0] core_crd_store;
  wire [CORES-1:0] core_rsp_valid;
  wire [CORES-1:0] core_rsp_ready;
  wire [CORES*6-1:0] core_rsp_tag;
  wire [CORES*3-1:0] core_rsp_status;
  wire [CORES-1:0] core_rsp_beat;
  wire [CORES*256-1:0] core_rsp_data;
  wire [CORES-1:0] core_xi_valid;
  wire [CORES-1:0] core_xi_ready;
  wire [CORES*6-1:0] core_xi_id;
  wire [CORES-1:0] core_xi_kind;
  wire [CORES*42-1:0] core_xi_line;
  wire [CORES-1:0] core_xia_valid;
  wire [CORES*6-1:0] core_xia_id;

  // Line i is line address i + 1 of slice 0, so that every line maps to the one set.
  function automatic [41:0] line_addr;
    input [1:0] index;
    begin
      line_addr = {40'd0, index} + 42'd1;
    end
  endfunction

  wire [CORES-1:0] fresh_done;  // last beat of a counted request of line 1
  wire [CORES-1:0] fresh_grant;
  wire [CORES-1:0] fresh_other;  // grant of a request of line 2 or 3

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      reg [3:0] tag_out_q;  // outstanding requests, by tag
      reg [7:0] tag_line_q;  // their lines
      reg [3:0] tag_store_q;  // STORE, which an XI ack of its line must wait for
      reg [3:0] tag_fetch_q;  // fetch class, which a DEMOTE or UNTOUCH of its line must wait for
      reg [3:0] tag_fresh_q;  // sent after the opening
      reg [1:0] fetch_credit_q;
      reg [1:0] store_credit_q;
      reg [LINES-1:0] granted_ex_q;  // exclusive grant taken and not given up
      reg [15:0] xi_out_q;  // XIs accepted and not acknowledged, by slot
      reg [31:0] xi_line_q;
      reg [3:0] ack_wait_q;
      reg [1:0] rsp_stall_q;
      reg [1:0] xi_stall_q;
      reg held_q;
      reg [3:0] held_cmd_q;
      reg [1:0] held_tag_q;
      reg [1:0] held_line_q;
      reg held_half_q;

      // REQUEST
      // A request holds its payload until taken. Every request is legal: a defined command,
      // a credit of its class, a free tag, a STORE only to a line held exclusive with no XI
      // of that line still to acknowledge, and a DEMOTE or UNTOUCH only with no fetch of its
      // line outstanding.
      wire [3:0] cmd = held_q ? held_cmd_q : in_req_cmd[c*4+:4];
      wire [1:0] tag = held_q ? held_tag_q : in_req_tag[c*2+:2];
      wire [1:0] line = held_q ? held_line_q : in_req_line[c*2+:2];
      wire half = held_q ? held_half_q : in_req_half[c];
      wire store_class = (cmd >= CMD_STORE);
      wire [LINES-1:0] line_xi_busy;
      integer slot;
      reg [LINES-1:0] busy_lines;

      always @* begin
        busy_lines = {LINES{1'b0}};
        for (slot = 0; slot < 16; slot = slot + 1) begin
          if (xi_out_q[slot]) busy_lines[xi_line_q[slot*2+:2]] = 1'b1;
        end
      end
      assign line_xi_busy = busy_lines;

      reg [LINES-1:0] fetch_lines;
      integer open;

      always @* begin
        fetch_lines = {LINES{1'b0}};
        for (open = 0; open < 4; open = open + 1) begin
          if (tag_out_q[open] && tag_fetch_q[open]) fetch_lines[tag_line_q[open*2+:2]] = 1'b1;
        end
      end

      wire legal = (cmd <= CMD_LAST) && (line < LINES) && !tag_out_q[tag] &&
          (store_class ? (store_credit_q != 2'd0) : (fetch_credit_q != 2'd0)) &&
          ((cmd != CMD_STORE) || (granted_ex_q[line] && !line_xi_busy[line])) &&
          (((cmd != CMD_UNTOUCH) && (cmd != CMD_DEMOTE)) || !fetch_lines[line]);
      wire valid = held_q || (in_req_valid[c] && rst_n && legal);
      wire fire = valid && core_req_ready[c];

      assign core_req_valid[c] = valid;
      assign core_req_cmd[c*4+:4] = cmd;
      assign core_req_tag[c*6+:6] = {4'd0, tag};
      assign core_req_addr[c*48+:48] = {line_addr(line), half, 5'd0};

      // RESPONSE
      wire [2:0] status = core_rsp_status[c*3+:3];
      wire [1:0] rsp_tag = core_rsp_tag[c*6+:2];
      wire two_beat = (status == ST_GRANT_RO) || (status == ST_GRANT_EX) || (status == ST_POISON);
      wire rsp_last = core_rsp_valid[c] && core_rsp_ready[c] && (two_beat == core_rsp_beat[c]);
      wire [1:0] rsp_line = tag_line_q[rsp_tag*2+:2];

      assign core_rsp_ready[c] = in_rsp_ready[c] || (rsp_stall_q == STALL[1:0]);
      assign fresh_done[c] = rsp_last && tag_fresh_q[rsp_tag] && (rsp_line == 2'd0) &&
          (status != ST_DROPPED) && (status != ST_ERROR);
      assign fresh_grant[c] = fresh_done[c] && ((status == ST_GRANT_RO) || (status == ST_GRANT_EX));
      assign fresh_other[c] = rsp_last && tag_fresh_q[rsp_tag] && (rsp_line != 2'd0) &&
          ((status == ST_GRANT_RO) || (status == ST_GRANT_EX));

      // XI AND ACKNOWLEDGMENT
      wire xi_take = core_xi_valid[c] && core_xi_ready[c];
      wire [3:0] xi_slot = core_xi_id[c*6+:4];
      reg [1:0] xi_index;
      integer index;

      always @* begin
        xi_index = 2'd0;
        for (index = 0; index < LINES; index = index + 1) begin
          if (core_xi_line[c*42+:42] == line_addr(index)) xi_index = index;
        end
      end

      reg [LINES-1:0] store_lines;
      integer entry;

      always @* begin
        store_lines = {LINES{1'b0}};
        for (entry = 0; entry < 4; entry = entry + 1) begin
          if (tag_out_q[entry] && tag_store_q[entry]) store_lines[tag_line_q[entry*2+:2]] = 1'b1;
        end
      end

      reg [15:0] ackable;
      integer due;

      always @* begin
        for (due = 0; due < 16; due = due + 1) begin
          ackable[due] = xi_out_q[due] && !store_lines[xi_line_q[due*2+:2]];
        end
      end

      reg [3:0] first_ackable;
      integer first;

      always @* begin
        first_ackable = 4'd0;
        for (first = 15; first >= 0; first = first - 1) begin
          if (ackable[first]) first_ackable = first[3:0];
        end
      end

      assign in_req_valid[c] = opening ? ((c == 0) && (cycle_q < 8'd12)) : any_req_valid[c];
      assign in_req_cmd[c*4+:4] = opening ? CMD_FETCH_EX : any_req_cmd[c*4+:4];
      assign in_ack_slot[c*4+:4] = opening ? first_ackable : any_ack_slot[c*4+:4];

      wire [3:0] ack_slot = in_ack_slot[c*4+:4];
      wire ack = in_ack_valid[c] && ackable[ack_slot];

      assign core_xi_ready[c] = in_xi_ready[c] || (xi_stall_q == STALL[1:0]);
      assign core_xia_valid[c] = ack;
      assign core_xia_id[c*6+:6] = {2'd0, ack_slot};

      // A core acknowledges within ACK_WAIT cycles once an XI has no store of its line left.
      always @(posedge clk) begin
        if (rst_n && (ackable != 16'd0) && (ack_wait_q >= ACK_WAIT[3:0])) assume (ack);
      end

      // STATE
      always @(posedge clk) begin
        if (!rst_n) begin
          tag_out_q <= 4'd0;
          tag_line_q <= 8'd0;
          tag_store_q <= 4'd0;
          tag_fetch_q <= 4'd0;
          tag_fresh_q <= 4'd0;
          fetch_credit_q <= 2'd2;
          store_credit_q <= 2'd2;
          granted_ex_q <= {LINES{1'b0}};
          xi_out_q <= 16'd0;
          xi_line_q <= 32'd0;
          ack_wait_q <= 4'd0;
          rsp_stall_q <= 2'd0;
          xi_stall_q <= 2'd0;
          held_q <= 1'b0;
          held_cmd_q <= 4'd0;
          held_tag_q <= 2'd0;
          held_line_q <= 2'd0;
          held_half_q <= 1'b0;
        end else begin
          held_q <= valid && !core_req_ready[c];
          held_cmd_q <= cmd;
          held_tag_q <= tag;
          held_line_q <= line;
          held_half_q <= half;

          if (rsp_last) tag_out_q[rsp_tag] <= 1'b0;
          if (fire) begin
            tag_out_q[tag] <= 1'b1;
            tag_line_q[tag*2+:2] <= line;
            tag_store_q[tag] <= (cmd == CMD_STORE);
            tag_fetch_q[tag] <= !store_class;
            tag_fresh_q[tag] <= !opening;
          end

          fetch_credit_q <= fetch_credit_q - (fire && !store_class) + core_crd_fetch[c*SLICES];
          store_credit_q <= store_credit_q - (fire && store_class) + core_crd_store[c*SLICES];

          if (rsp_last && (status == ST_GRANT_EX)) granted_ex_q[rsp_line] <= 1'b1;
          if (xi_take) granted_ex_q[xi_index] <= 1'b0;
          if (fire && ((cmd == CMD_DEMOTE) || (cmd == CMD_UNTOUCH))) granted_ex_q[line] <= 1'b0;

          if (ack) xi_out_q[ack_slot] <= 1'b0;
          if (xi_take) begin
            xi_out_q[xi_slot] <= 1'b1;
            xi_line_q[xi_slot*2+:2] <= xi_index;
          end
          ack_wait_q <= (ack || (ackable == 16'd0)) ? 4'd0 : ack_wait_q + 1'b1;

          rsp_stall_q <= (core_rsp_valid[c] && !core_rsp_ready[c]) ? rsp_stall_q + 1'b1 : 2'd0;
          xi_stall_q <= (core_xi_valid[c] && !core_xi_ready[c]) ? xi_stall_q + 1'b1 : 2'd0;
        end
      end
    end
  endgenerate

  // MEMORY
  // One read and one write at a time. Read data is zero with good status, so every fill is
  // clean, and comes within MEM_WAIT cycles of the address.
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [7:0] m_axi_awid;
  wire [47:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wuser;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [7:0] m_axi_bid;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [7:0] m_axi_arid;
  wire [47:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_rvalid;
  wire m_axi_rready;
  wire m_axi_rlast;

  reg rd_busy_q;
  reg rd_data_q;
  reg rd_beat_q;
  reg [7:0] rd_id_q;
  reg [3:0] rd_wait_q;
  reg aw_have_q;
  reg w_done_q;
  reg [7:0] wr_id_q;
  reg [3:0] wr_wait_q;
  reg b_valid_q;

  assign m_axi_arready = rst_n && !rd_busy_q;
  assign m_axi_rvalid = rd_data_q;
  assign m_axi_rlast = rd_beat_q;
  assign m_axi_awready = rst_n && !aw_have_q;
  assign m_axi_wready = rst_n && !w_done_q;
  assign m_axi_bvalid = b_valid_q;
  assign m_axi_bid = wr_id_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rd_data_q <= 1'b0;
      rd_beat_q <= 1'b0;
      rd_id_q <= 8'd0;
      rd_wait_q <= 4'd0;
      aw_have_q <= 1'b0;
      w_done_q <= 1'b0;
      wr_id_q <= 8'd0;
      wr_wait_q <= 4'd0;
      b_valid_q <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        rd_busy_q <= 1'b1;
        rd_id_q <= m_axi_arid;
        rd_wait_q <= 4'd0;
      end else if (rd_busy_q && !rd_data_q) begin
        rd_wait_q <= rd_wait_q + 1'b1;
        if (in_mem_go || (rd_wait_q >= MEM_WAIT[3:0])) rd_data_q <= 1'b1;
      end else if (rd_data_q && m_axi_rready) begin
        rd_beat_q <= !rd_beat_q;
        if (rd_beat_q) begin
          rd_data_q <= 1'b0;
          rd_busy_q <= 1'b0;
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        aw_have_q <= 1'b1;
        wr_id_q <= m_axi_awid;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) w_done_q <= 1'b1;
      if (aw_have_q && w_done_q && !b_valid_q) begin
        wr_wait_q <= wr_wait_q + 1'b1;
        if (in_mem_bgo || (wr_wait_q >= MEM_WAIT[3:0])) b_valid_q <= 1'b1;
      end
      if (b_valid_q && m_axi_bready) begin
        b_valid_q <= 1'b0;
        aw_have_q <= 1'b0;
        w_done_q <= 1'b0;
        wr_wait_q <= 4'd0;
      end
    end
  end

  // REGISTERS
  // The block leaves reset disabled, so the harness writes CTRL.ENABLE once, and with REMOTE
  // LINK_CTRL first to enable link 0.
  localparam integer WRITES = (REMOTE != 0) ? 2 : 1;

  reg [2:0] apb_step_q;
  wire apb_pready;
  wire apb_busy = (apb_step_q < 2 * WRITES);
  wire apb_access = apb_step_q[0];
  wire [11:0] apb_addr = ((REMOTE != 0) && (apb_step_q < 3'd2)) ? BL2_REG_LINK_CTRL : BL2_REG_CTRL;

  always @(posedge clk) begin
    if (!rst_n) apb_step_q <= 3'd0;
    else if (apb_busy && (!apb_access || apb_pready)) apb_step_q <= apb_step_q + 1'b1;
  end

  // REMOTE DIE
  // Die 1 holds no line and homes none, as every line is homed on die 0 after reset. It answers
  // each broadcast on link 0 with a final Miss, in order, when the solver lets it, and sends
  // nothing else. The proof script disconnects the outputs of link 0 at the fabric multiplexer
  // and ties them to the wires below, so the link layer itself is not part of this task.
  localparam integer PEND = LFC_TRK + IO_TRK;  // broadcasts that can be open at once

  wire remote_bcast;
  wire [66:0] remote_bcast_fields;
  reg remote_up_q;
  reg [R2_PAY_W-1:0] pend_q[0:PEND-1];
  reg [3:0] pend_count_q;
  reg [3:0] pend_head_q;
  reg [3:0] pend_tail_q;
  wire remote_r2_dlv_valid = (pend_count_q != 4'd0) && (opening || any_remote_go);
  wire remote_r2_take;
  wire remote_r1_ready = remote_up_q && (pend_count_q != PEND[3:0]) && (opening || any_remote_ready);
  wire [R2_PAY_W-1:0] remote_answer;
  wire remote_r2_ready = remote_up_q;
  wire remote_up_next = remote_up_q || ((REMOTE != 0) && !apb_busy);  // for the snoopers' copies
  wire [2:0] remote_r2_dlv_type = R2_PRESP;
  wire [R2_PAY_W-1:0] remote_r2_dlv_data = pend_q[pend_head_q];

  assign remote_answer[B2_RTAG_LSB+:FB_RTAG_W] = remote_bcast_fields[B1_RTAG_LSB+:FB_RTAG_W];
  assign remote_answer[B2_SEQ_LSB+:FB_SEQ_W] = remote_bcast_fields[B1_SEQ_LSB+:FB_SEQ_W];
  assign remote_answer[B2_ADR_LSB+:FB_LOW_ADR_W] = remote_bcast_fields[B1_LINE_LSB+:FB_LOW_ADR_W];
  assign remote_answer[B2_SRC_LSB+:2] = 2'd1;
  assign remote_answer[B2_CODE_LSB+:4] = {1'b0, PR_MISS};
  assign remote_answer[B2_FLAG_LSB+:4] = 4'b1000;  // FINAL
  assign remote_answer[R2_PAY_W-1:B2_DSRC_LSB] = {(R2_PAY_W - B2_DSRC_LSB) {1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      remote_up_q <= 1'b0;
      pend_count_q <= 4'd0;
      pend_head_q <= 4'd0;
      pend_tail_q <= 4'd0;
    end else begin
      if ((REMOTE != 0) && !apb_busy) remote_up_q <= 1'b1;
      if (remote_bcast) begin
        pend_q[pend_tail_q] <= remote_answer;
        pend_tail_q <= (pend_tail_q == PEND - 1) ? 4'd0 : pend_tail_q + 1'b1;
      end
      if (remote_r2_take) pend_head_q <= (pend_head_q == PEND - 1) ? 4'd0 : pend_head_q + 1'b1;
      pend_count_q <= pend_count_q + remote_bcast - remote_r2_take;
    end
  end

  // DESIGN
  // BL2_FORMAL_UP takes the single-die top, which has no fabric units, in place of the
  // multi-die top with its links held idle.
`ifdef BL2_FORMAL_UP
  localparam integer AXIS = 2;

  bl2_up_top #(
      .CORES(CORES),
      .SLICES(SLICES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LINKS(0),
      .AXIS_PORTS(AXIS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SNP_TRK(SNP_TRK),
      .PWB_LINES(PWB_LINES)
  ) u_dut (
`else
  localparam integer AXIS = 1;

  bl2_mp_top #(
      .CORES(CORES),
      .SLICES(SLICES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LINKS(LINKS),
      .AXIS_PORTS(AXIS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SNP_TRK(SNP_TRK),
      .PWB_LINES(PWB_LINES)
  ) u_dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .die_id(2'd0),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_cmd(core_req_cmd),
      .core_req_tag(core_req_tag),
      .core_req_addr(core_req_addr),
      .core_req_mask(core_req_mask),
      .core_req_data(core_req_data),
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
      .core_xi_kind(core_xi_kind),
      .core_xi_line(core_xi_line),
      .core_xia_valid(core_xia_valid),
      .core_xia_id(core_xia_id),
`ifndef BL2_FORMAL_UP
      .lnk_tx_r1_valid(),
      .lnk_tx_r1_hdr(),
      .lnk_tx_r1_data(),
      .lnk_tx_r1_ecc(),
      .lnk_tx_r2_valid(),
      .lnk_tx_r2_hdr(),
      .lnk_tx_r2_data(),
      .lnk_rx_r1_valid({LINKS{1'b0}}),
      .lnk_rx_r1_hdr({(LINKS * FH_W) {1'b0}}),
      .lnk_rx_r1_data({(LINKS * 256) {1'b0}}),
      .lnk_rx_r1_ecc({(LINKS * FB_R1_ECC_W) {1'b0}}),
      .lnk_rx_r2_valid({LINKS{1'b0}}),
      .lnk_rx_r2_hdr({(LINKS * FH_W) {1'b0}}),
      .lnk_rx_r2_data({(LINKS * R2_PAY_W) {1'b0}}),
`endif
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(2'd0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(rd_id_q),
      .m_axi_rdata(256'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(1'b0),
      .s_axi_awvalid({AXIS{1'b0}}),
      .s_axi_awready(),
      .s_axi_awid({(AXIS * 8) {1'b0}}),
      .s_axi_awaddr({(AXIS * 48) {1'b0}}),
      .s_axi_awlen({(AXIS * 8) {1'b0}}),
      .s_axi_awsize({(AXIS * 3) {1'b0}}),
      .s_axi_awburst({(AXIS * 2) {1'b0}}),
      .s_axi_wvalid({AXIS{1'b0}}),
      .s_axi_wready(),
      .s_axi_wdata({(AXIS * 256) {1'b0}}),
      .s_axi_wstrb({(AXIS * 32) {1'b0}}),
      .s_axi_wlast({AXIS{1'b0}}),
      .s_axi_bvalid(),
      .s_axi_bready({AXIS{1'b1}}),
      .s_axi_bid(),
      .s_axi_bresp(),
      .s_axi_arvalid({AXIS{1'b0}}),
      .s_axi_arready(),
      .s_axi_arid({(AXIS * 8) {1'b0}}),
      .s_axi_araddr({(AXIS * 48) {1'b0}}),
      .s_axi_arlen({(AXIS * 8) {1'b0}}),
      .s_axi_arsize({(AXIS * 3) {1'b0}}),
      .s_axi_arburst({(AXIS * 2) {1'b0}}),
      .s_axi_rvalid(),
      .s_axi_rready({AXIS{1'b1}}),
      .s_axi_rid(),
      .s_axi_rdata(),
      .s_axi_rresp(),
      .s_axi_rlast(),
      .s_axi_ruser(),
      .apb_psel(apb_busy),
      .apb_penable(apb_access),
      .apb_pwrite(1'b1),
      .apb_paddr(apb_addr),
      .apb_pwdata(32'd1),
      .apb_pstrb(4'hf),
      .apb_pprot(3'd0),
      .apb_prdata(),
      .apb_pready(apb_pready),
      .apb_pslverr(),
      .irq_error(),
      .irq_fatal()
  );

`ifndef BL2_FORMAL_UP
  // Link 0 as the slices drive it, read across the hierarchy.
  wire link_r1_valid = u_dut.u_die.g_fabric.g_link[0].u_link.fab_r1_valid[0];
  wire [2:0] link_r1_type = u_dut.u_die.g_fabric.g_link[0].u_link.fab_r1_type[2:0];
  wire [255:0] link_r1_data = u_dut.u_die.g_fabric.g_link[0].u_link.fab_r1_data[255:0];
  wire link_r2_dlv_ready = u_dut.u_die.g_fabric.g_link[0].u_link.fab_r2_dlv_ready[0];

  assign remote_bcast = remote_r1_ready && link_r1_valid && (link_r1_type == R1_BCAST);
  assign remote_bcast_fields = link_r1_data[66:0];
  assign remote_r2_take = remote_r2_dlv_valid && link_r2_dlv_ready;

  // Die 0 sends die 1 nothing but broadcasts on region 1, because die 1 homes no line and asks
  // for none.
  a_remote_bcast_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(remote_r1_ready && link_r1_valid) || (link_r1_type == R1_BCAST));
`else
  assign remote_bcast = 1'b0;
  assign remote_bcast_fields = 67'd0;
  assign remote_r2_take = 1'b0;
`endif

  // REACH
  // Requests of line 1 sent after the opening and answered within the depth. A dropped prefetch
  // or a request answered ERROR does not count, because neither need touch the line.
  reg [1:0] fresh_count_q;
  reg fresh_grant_q;
  reg [1:0] fresh_count;
  integer done_core;

  always @* begin
    fresh_count = fresh_count_q;
    for (done_core = 0; done_core < CORES; done_core = done_core + 1) begin
      if (fresh_done[done_core] && (fresh_count != 2'd3)) fresh_count = fresh_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_count_q <= 2'd0;
      fresh_grant_q <= 1'b0;
    end else begin
      if (fresh_count_q != 2'd3) fresh_count_q <= fresh_count;
      if (fresh_grant != {CORES{1'b0}}) fresh_grant_q <= 1'b1;
    end
  end

  wire two_with_grant = (fresh_count >= 2'd2) && (fresh_grant_q || (fresh_grant != {CORES{1'b0}}));

  c_two_with_grant :
  cover property (@(posedge clk) rst_n && two_with_grant);

  // A grant of a line that no core fetched in the opening is a miss, which with link 0 up is
  // broadcast to die 1 and answered by its partial response before memory is read.
  reg answered_q;

  always @(posedge clk) begin
    if (!rst_n) answered_q <= 1'b0;
    else if (!opening && remote_r2_take) answered_q <= 1'b1;
  end

  c_remote_bcast :
  cover property (@(posedge clk) rst_n && !opening && remote_bcast);

  c_remote_grant :
  cover property (@(posedge clk) rst_n && answered_q && (fresh_other != {CORES{1'b0}}));

  // PROGRESS
  localparam integer RSP_AGE_W = $clog2(RSP_BOUND + 1);
  localparam [RSP_AGE_W-1:0] RSP_LIMIT = RSP_BOUND;

  bl2_rsp_chk #(
      .CORES(CORES),
      .TAGS (4),
      .AGE_W(RSP_AGE_W)
  ) u_rsp_chk (
      .clk(clk),
      .rst_n(rst_n),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_tag(core_req_tag),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(core_rsp_ready),
      .core_rsp_tag(core_rsp_tag),
      .core_rsp_status(core_rsp_status),
      .core_rsp_beat(core_rsp_beat),
      .bound(RSP_LIMIT),
      .pause(1'b0)
  );

endmodule
