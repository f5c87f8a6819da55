// Directory copy and watched lines for the coherence properties, bound to every bl2_die
module bl2_coh_mon #(
    parameter integer CORES   = 16,
    parameter integer SLICES  = 4,
    parameter integer SETS    = 4096,
    parameter integer WAYS    = 16,
    parameter integer WATCHES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [CORES-1:0] core_req_valid,
    input wire [CORES-1:0] core_req_ready,
    input wire [CORES*4-1:0] core_req_cmd,
    input wire [CORES*6-1:0] core_req_tag,
    input wire [CORES*48-1:0] core_req_addr,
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
    input wire [CORES-1:0] core_fence
);

  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"

  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SLICE_W = (SLICE_BITS > 0) ? SLICE_BITS : 1;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer TAG_W = 42 - SLICE_BITS - SET_BITS;
  localparam integer INFO_W = TAG_W + 4 + CORES;
  localparam integer ROW_W = WAYS * INFO_W;
  localparam integer ROWS = SLICES * SETS;
  localparam integer ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // DIRECTORY COPY
  // Every row written by a slice's pipeline is copied here. The init sweep leaves every entry
  // INV, whose code and fields are all zero, so the copy is cleared in reset instead.
  reg [ROW_W-1:0] dir_copy[0:ROWS-1];
  wire [SLICES-1:0] wr_en;
  wire [SLICES*SET_W-1:0] wr_set;
  wire [SLICES*ROW_W-1:0] wr_row;
  wire [SLICES-1:0] rd_ue;
  reg [SLICES-1:0] lost_q;
  integer row;
  integer slice;

  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice_tap
      assign wr_en[s] = g_slice[s].u_slice.u_pipe.dir_wr_en && g_slice[s].u_slice.u_pipe.dir_init_done;
      assign wr_set[s*SET_W+:SET_W] = g_slice[s].u_slice.u_pipe.dir_wr_set;
      assign wr_row[s*ROW_W+:ROW_W] = g_slice[s].u_slice.u_pipe.row_p4;
      assign rd_ue[s] = g_slice[s].u_slice.u_pipe.stage_valid[2] &&
          (g_slice[s].u_slice.u_pipe.dir_rd_dbe != {WAYS{1'b0}});
    end
  endgenerate

  function [ROW_ADDR_W-1:0] row_of;
    input [SLICE_W-1:0] slice_index;
    input [SET_W-1:0] set_index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      index = ((SLICES > 1) ? 32'(slice_index) : 0) * SETS + ((SETS > 1) ? 32'(set_index) : 0);
      row_of = index[ROW_ADDR_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (row = 0; row < ROWS; row = row + 1) dir_copy[row] <= {ROW_W{1'b0}};
    end else begin
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        if (wr_en[slice]) begin
          dir_copy[row_of(slice[SLICE_W-1:0], wr_set[slice*SET_W+:SET_W])] <= wr_row[slice*ROW_W+:ROW_W];
        end
      end
    end
  end

  // An uncorrectable directory entry becomes DEL and the line it held is lost, so inclusion is
  // not checked in that slice again until reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_q <= {SLICES{1'b0}};
    else lost_q <= lost_q | rd_ue;
  end

  // WATCHED LINES
  // A proof watches every line that its harness uses. Simulation watches the first WATCHES lines
  // that cores fetch after reset, each from its first request.
  reg [WATCHES-1:0] watch_valid;
  reg [WATCHES*42-1:0] watch_line;
  reg [WATCHES-1:0] check_valid;  // with the line picked this cycle, so that its request counts
  reg [WATCHES*42-1:0] check_line;

`ifdef FORMAL
  // The proof harness uses line addresses 1 to WATCHES.
  integer watch;

  always @* begin
    watch_valid = {WATCHES{1'b1}};
    for (watch = 0; watch < WATCHES; watch = watch + 1) watch_line[watch*42+:42] = watch + 1;
    check_valid = watch_valid;
    check_line = watch_line;
  end
`else
  reg picked;
  reg [41:0] pick_line;
  integer free;
  integer core;
  integer watch;

  always @* begin
    picked = 1'b0;
    pick_line = 42'd0;
    for (core = CORES - 1; core >= 0; core = core - 1) begin
      if (core_req_valid[core] && core_req_ready[core] && (core_req_cmd[core*4+:4] <= CMD_PREFETCH)) begin
        picked = 1'b1;
        pick_line = core_req_addr[core*48+6+:42];
      end
    end
    free = WATCHES;
    for (watch = WATCHES - 1; watch >= 0; watch = watch - 1) begin
      if (watch_valid[watch] && (watch_line[watch*42+:42] == pick_line)) picked = 1'b0;
      if (!watch_valid[watch]) free = watch;
    end
    check_valid = watch_valid;
    check_line = watch_line;
    if (picked && (free < WATCHES)) begin
      check_valid[free] = 1'b1;
      check_line[free*42+:42] = pick_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid <= {WATCHES{1'b0}};
      watch_line <= {(WATCHES * 42) {1'b0}};
    end else if (picked) begin
      if (free < WATCHES) begin
        watch_valid[free] <= 1'b1;
        watch_line[free*42+:42] <= pick_line;
      end
    end
  end
`endif

  // LOOKUP AND CHECKERS
  genvar w;
  genvar way;
  generate
    for (w = 0; w < WATCHES; w = w + 1) begin : g_watch
      wire [41:0] line = check_line[w*42+:42];
      wire [SET_W-1:0] set_index = (SETS > 1) ? line[SLICE_BITS+:SET_W] : {SET_W{1'b0}};
      wire [TAG_W-1:0] tag = line[41-:TAG_W];
      wire [SLICE_W-1:0] slice_index = (SLICES > 1) ? line[SLICE_W-1:0] : {SLICE_W{1'b0}};
      wire [ROW_W-1:0] entries = dir_copy[row_of(slice_index, set_index)];
      wire [WAYS-1:0] hit;
      wire [WAYS*(CORES+4)-1:0] fields;
      reg [CORES+3:0] found;
      integer pick;

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire [INFO_W-1:0] info = entries[way*INFO_W+:INFO_W];
        wire [3:0] state = info[CORES+:4];
        assign hit[way] = (info[CORES+4+:TAG_W] == tag) && (state >= DS_MC_RO) && (state <= DS_IOLOCK);
        assign fields[way*(CORES+4)+:CORES+4] = info[CORES+3:0];
      end

      always @* begin
        found = {(CORES + 4) {1'b0}};
        for (pick = 0; pick < WAYS; pick = pick + 1) begin
          if (hit[pick]) found = fields[pick*(CORES+4)+:CORES+4];
        end
      end

      bl2_coh_chk #(
          .CORES(CORES)
      ) u_chk (
          .clk(clk),
          .rst_n(rst_n),
          .watch_valid(check_valid[w]),
          .watch_line(line),
          .core_req_valid(core_req_valid),
          .core_req_ready(core_req_ready),
          .core_req_cmd(core_req_cmd),
          .core_req_tag(core_req_tag),
          .core_req_addr(core_req_addr),
          .core_rsp_valid(core_rsp_valid),
          .core_rsp_ready(core_rsp_ready),
          .core_rsp_tag(core_rsp_tag),
          .core_rsp_status(core_rsp_status),
          .core_rsp_beat(core_rsp_beat),
          .core_xi_valid(core_xi_valid),
          .core_xi_ready(core_xi_ready),
          .core_xi_id(core_xi_id),
          .core_xi_kind(core_xi_kind),
          .core_xi_line(core_xi_line),
          .core_xia_valid(core_xia_valid),
          .core_xia_id(core_xia_id),
          .core_fence(core_fence),
          .dir_hit(hit != {WAYS{1'b0}}),
          .dir_twice((hit & (hit - 1'b1)) != {WAYS{1'b0}}),
          .dir_state(found[CORES+:4]),
          .dir_vec(found[CORES-1:0]),
          .dir_lost(lost_q[slice_index])
      );
    end
  endgenerate

endmodule

bind bl2_die bl2_coh_mon #(
    .CORES (CORES),
    .SLICES(SLICES),
    .SETS  (SETS),
    .WAYS  (WAYS),
`ifdef FORMAL
    .WATCHES(3)
`else
    .WATCHES(4)
`endif
) u_bl2_coh_mon (
    .clk(clk),
    .rst_n(rst_n),
    .core_req_valid(core_req_valid),
    .core_req_ready(core_req_ready),
    .core_req_cmd(core_req_cmd),
    .core_req_tag(core_req_tag),
    .core_req_addr(core_req_addr),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_tag(core_rsp_tag),
    .core_rsp_status(core_rsp_status),
    .core_rsp_beat(core_rsp_beat),
    .core_xi_valid(core_xi_valid),
    .core_xi_ready(core_xi_ready),
    .core_xi_id(core_xi_id),
    .core_xi_kind(core_xi_kind),
    .core_xi_line(core_xi_line),
    .core_xia_valid(core_xia_valid),
    .core_xia_id(core_xia_id),
    .core_fence(ras_core_fence)
);
