// Unit testbench of bl2_cif with core and slice bus-functional models and its own port model
module tb_cif;

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_regs.vh"

  // PARAMETERS
  parameter int CORES = 4;
  parameter int SLICES = 2;
  parameter int EGR_SLOTS = 2;
  parameter int CYCLES = 20000;  // traffic cycles per phase
  parameter int WATCHDOG = 200000;  // cycle limit for the whole run

  localparam int SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int EVTS = 2 * CORES;
  localparam logic [41:0] POOL_BASE = 42'h0000_0001_000;
  localparam int POOL_LINES = 16;
  localparam logic [41:0] RANGE_LO = POOL_BASE;
  localparam logic [42:0] RANGE_HI = {1'b0, POOL_BASE} + 43'h100;
  localparam logic [41:0] RSV_BASE = POOL_BASE + 42'h80;
  localparam logic [42:0] RSV_END = {1'b0, POOL_BASE} + 43'h90;

  // KINDS OF EXPECTED OUTCOME
  localparam int K_FORWARD = 0;
  localparam int K_OWN = 1;  // answered by the interface itself
  localparam int K_PICKED = 2;  // tag picked for a request not yet transferred

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic init_done = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_cif: watchdog expired at cycle %0d", cycle);
  end

  // DUT SIGNALS
  logic [CORES-1:0] core_req_valid;
  wire [CORES-1:0] core_req_ready;
  logic [CORES*4-1:0] core_req_cmd;
  logic [CORES*6-1:0] core_req_tag;
  logic [CORES*48-1:0] core_req_addr;
  logic [CORES*32-1:0] core_req_mask;
  logic [CORES*256-1:0] core_req_data;
  wire [CORES*SLICES-1:0] core_crd_fetch;
  wire [CORES*SLICES-1:0] core_crd_store;
  wire [CORES-1:0] core_rsp_valid;
  logic [CORES-1:0] core_rsp_ready;
  wire [CORES*6-1:0] core_rsp_tag;
  wire [CORES*3-1:0] core_rsp_status;
  wire [CORES-1:0] core_rsp_beat;
  wire [CORES*256-1:0] core_rsp_data;
  wire [CORES-1:0] core_xi_valid;
  logic [CORES-1:0] core_xi_ready;
  wire [CORES*6-1:0] core_xi_id;
  wire [CORES-1:0] core_xi_kind;
  wire [CORES*42-1:0] core_xi_line;
  logic [CORES-1:0] core_xia_valid;
  logic [CORES*6-1:0] core_xia_id;
  logic [CORES-1:0] fence;
  wire [SLICES-1:0] cif_fch_valid;
  wire [SLICES*4-1:0] cif_fch_core;
  wire [SLICES*4-1:0] cif_fch_cmd;
  wire [SLICES*6-1:0] cif_fch_tag;
  wire [SLICES*42-1:0] cif_fch_line;
  logic [SLICES-1:0] lfc_fch_pop;
  logic [SLICES*CORES-1:0] lfc_fch_block;
  logic [SLICES-1:0] lfc_pf_ok;
  wire [SLICES-1:0] cif_st_valid;
  wire [SLICES*4-1:0] cif_st_core;
  wire [SLICES*4-1:0] cif_st_cmd;
  wire [SLICES*6-1:0] cif_st_tag;
  wire [SLICES*42-1:0] cif_st_line;
  wire [SLICES-1:0] cif_st_half;
  wire [SLICES*32-1:0] cif_st_mask;
  wire [SLICES*256-1:0] cif_st_data;
  logic [SLICES-1:0] pipe_st_pop;
  logic [SLICES-1:0] pipe_rsp_valid;
  logic [SLICES*4-1:0] pipe_rsp_core;
  logic [SLICES*6-1:0] pipe_rsp_tag;
  logic [SLICES*3-1:0] pipe_rsp_status;
  logic [SLICES-1:0] pipe_rsp_beat;
  logic [SLICES-1:0] pipe_rsp_last;
  logic [SLICES*256-1:0] pipe_rsp_data;
  logic [SLICES*42-1:0] pipe_rsp_line;
  wire [SLICES*CORES-1:0] cif_rsp_free;
  // Fill slots are driven by the slices' receive paths, which this bench does not model.
  wire [SLICES*CORES-1:0] lfc_frsp_first = '0;
  wire [SLICES*CORES-1:0] lfc_frsp_second = '0;
  wire [SLICES*BL2_TAG_W-1:0] lfc_frsp_tag = '0;
  wire [SLICES*BL2_STAT_W-1:0] lfc_frsp_status = '0;
  wire [SLICES*BL2_BEAT_W-1:0] lfc_frsp_data = '0;
  wire [SLICES*BL2_LINE_W-1:0] lfc_frsp_line = '0;
  wire [SLICES-1:0] lfc_frsp_open = '0;
  wire [SLICES*CORES-1:0] lfc_fslot_open = '0;
  wire [SLICES*CORES-1:0] lfc_fslot_drop = '0;
  wire [SLICES*CORES-1:0] cif_frsp_free;
  logic [SLICES*CORES-1:0] xi_out_valid;
  logic [SLICES*4-1:0] xi_out_slot;
  logic [SLICES-1:0] xi_out_kind;
  logic [SLICES*42-1:0] xi_out_line;
  wire [SLICES*CORES-1:0] cif_xi_take;
  wire [SLICES*CORES-1:0] cif_xi_dlv;
  wire [SLICES*CORES-1:0] cif_xia_valid;
  wire [SLICES*CORES*4-1:0] cif_xia_slot;
  wire [EVTS-1:0] cif_evt_valid;
  wire [EVTS*4-1:0] cif_evt_unit;
  wire [EVTS*8-1:0] cif_evt_code;
  wire [EVTS*48-1:0] cif_evt_addr;
  wire [EVTS*16-1:0] cif_evt_syndrome;
  wire [EVTS-1:0] cif_evt_fatal;

  bl2_cif #(
      .CORES(CORES),
      .SLICES(SLICES),
      .EGR_SLOTS(EGR_SLOTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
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
      .ras_addr_lo(RANGE_LO),
      .ras_addr_hi(RANGE_HI),
      .ras_rsv_base(RSV_BASE),
      .ras_rsv_end(RSV_END),
      .ras_core_fence(fence),
      .cif_fch_valid(cif_fch_valid),
      .cif_fch_core(cif_fch_core),
      .cif_fch_cmd(cif_fch_cmd),
      .cif_fch_tag(cif_fch_tag),
      .cif_fch_line(cif_fch_line),
      .lfc_fch_pop(lfc_fch_pop),
      .lfc_fch_block(lfc_fch_block),
      .lfc_pf_ok(lfc_pf_ok),
      .cif_st_valid(cif_st_valid),
      .cif_st_core(cif_st_core),
      .cif_st_cmd(cif_st_cmd),
      .cif_st_tag(cif_st_tag),
      .cif_st_line(cif_st_line),
      .cif_st_half(cif_st_half),
      .cif_st_mask(cif_st_mask),
      .cif_st_data(cif_st_data),
      .pipe_st_pop(pipe_st_pop),
      .pipe_rsp_valid(pipe_rsp_valid),
      .pipe_rsp_core(pipe_rsp_core),
      .pipe_rsp_tag(pipe_rsp_tag),
      .pipe_rsp_status(pipe_rsp_status),
      .pipe_rsp_beat(pipe_rsp_beat),
      .pipe_rsp_last(pipe_rsp_last),
      .pipe_rsp_data(pipe_rsp_data),
      .pipe_rsp_line(pipe_rsp_line),
      .cif_rsp_free(cif_rsp_free),
      .lfc_frsp_first(lfc_frsp_first),
      .lfc_frsp_second(lfc_frsp_second),
      .lfc_frsp_tag(lfc_frsp_tag),
      .lfc_frsp_status(lfc_frsp_status),
      .lfc_frsp_data(lfc_frsp_data),
      .lfc_frsp_line(lfc_frsp_line),
      .lfc_frsp_open(lfc_frsp_open),
      .lfc_fslot_open(lfc_fslot_open),
      .lfc_fslot_drop(lfc_fslot_drop),
      .cif_frsp_free(cif_frsp_free),
      .xi_out_valid(xi_out_valid),
      .xi_out_slot(xi_out_slot),
      .xi_out_kind(xi_out_kind),
      .xi_out_line(xi_out_line),
      .cif_xi_take(cif_xi_take),
      .cif_xi_dlv(cif_xi_dlv),
      .cif_xia_valid(cif_xia_valid),
      .cif_xia_slot(cif_xia_slot),
      .cif_evt_valid(cif_evt_valid),
      .cif_evt_unit(cif_evt_unit),
      .cif_evt_code(cif_evt_code),
      .cif_evt_addr(cif_evt_addr),
      .cif_evt_syndrome(cif_evt_syndrome),
      .cif_evt_fatal(cif_evt_fatal)
  );

  // MODEL STATE
  typedef struct {
    int kind;
    int status;
    int slice;
    bit store_class;
    bit credit;
    logic [3:0] cmd;
    logic [47:0] addr;
    logic [31:0] mask;
    logic [255:0] data;
    longint seq;
  } req_t;

  typedef struct {
    int tag;
    int status;
    bit pair;
    logic [41:0] line;
    logic [255:0] data0;
    logic [255:0] data1;
    int core;
  } rsp_t;

  typedef struct {
    int code;
    logic [47:0] addr;
    logic [15:0] syndrome;
  } evt_t;

  typedef struct {
    bit busy;
    bit kind;
    logic [41:0] line;
    logic [CORES-1:0] to_offer;
    logic [CORES-1:0] to_ack;
    logic [CORES-1:0] delivered;
  } xi_job_t;

  typedef struct {
    int id;
    longint due;
  } ack_t;

  req_t tag_req[CORES][64];
  bit tag_busy[CORES][64];
  bit tag_out[CORES][64];  // request passed the checks, last beat of its response not taken
  bit store_done[CORES][64];  // store-class request whose slice answer is known to be DONE
  bit extra_credit[CORES][64][$];  // answers to requests that reused an outstanding tag
  bit reuse_drv[CORES];  // the request on the port reuses an outstanding tag
  int fetch_held[CORES][SLICES];
  int store_held[CORES][SLICES];
  int spare_used[CORES];
  longint req_seq;
  req_t fch_queue[CORES][SLICES][$];
  int fch_queue_tag[CORES][SLICES][$];
  req_t st_queue[CORES][SLICES][$];
  int st_queue_tag[CORES][SLICES][$];
  rsp_t slice_pending[SLICES][$];
  rsp_t egress[CORES][SLICES][$];
  int slot_credit[SLICES][CORES];
  bit sending_second[SLICES];
  rsp_t second_beat[SLICES];
  bit core_mid_line[CORES];
  int core_mid_slice[CORES];
  evt_t evt_expect[EVTS][$];
  xi_job_t xi_job[SLICES][16];
  int xi_offer_slot[SLICES];
  bit xi_offering[SLICES];
  ack_t ack_due[CORES][$];
  bit ack_expect_valid[SLICES][CORES];
  int ack_expect_slot[SLICES][CORES];
  bit dlv_expect[SLICES][CORES];
  bit traffic_on;
  bit port_open;  // ready expected in the cycle being observed, spare queue aside
  int phase;

  // coverage counts, each required to be non-zero at the end
  int seen_code[16];
  int seen_dropped;
  int seen_xi_hold;
  int seen_fetch_behind_store;
  int seen_ready_held;
  int seen_reuse_fetch;
  int seen_reuse_store;
  int seen_pair;
  int seen_ack_routed;
  int seen_fenced_reject;

  function automatic void fail(string text);
    errors++;
    $error("tb_cif: cycle %0d: %s", cycle, text);
  endfunction

  function automatic int slice_of_line(logic [41:0] line);
    return (SLICES > 1) ? int'(line[SLICE_W-1:0]) : 0;
  endfunction

  function automatic bit is_store_class(logic [3:0] cmd);
    return (cmd == CMD_STORE) || (cmd == CMD_DEMOTE) || (cmd == CMD_UNTOUCH);
  endfunction

  function automatic bit line_status(int status);
    return (status == ST_GRANT_RO) || (status == ST_GRANT_EX) || (status == ST_POISON);
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] value;
    for (int w = 0; w < 8; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // Expected legality of one transferred request, from the port rules alone.
  function automatic int expected_code(int c, logic [3:0] cmd, logic [47:0] addr,
                                       logic [31:0] mask, int tag);
    logic [41:0] line = addr[47:6];
    int s = slice_of_line(line);
    bit store_class = is_store_class(cmd);
    int held = store_class ? store_held[c][s] : fetch_held[c][s];
    logic [31:0] below = (32'h1 << addr[4:0]) - 32'h1;
    if (cmd > CMD_LAST) return BL2_CIF_EVT_BAD_CMD;
    if (held == 0) return BL2_CIF_EVT_NO_CREDIT;
    if (fence[c]) return BL2_CIF_EVT_FENCED;
    if (tag_out[c][tag]) return BL2_CIF_EVT_TAG_BUSY;
    if (line < RANGE_LO || {1'b0, line} >= RANGE_HI) return BL2_CIF_EVT_RANGE;
    if (line >= RSV_BASE && {1'b0, line} < RSV_END) return BL2_CIF_EVT_RSV;
    if (cmd == CMD_STORE && mask == 32'd0) return BL2_CIF_EVT_EMPTY_MASK;
    if (cmd == CMD_STORE && (mask & below) != 32'd0) return BL2_CIF_EVT_CROSS;
    return 0;
  endfunction

  task automatic model_reset();
    req_seq = 0;
    port_open = 0;
    for (int c = 0; c < CORES; c++) begin
      spare_used[c] = 0;
      core_mid_line[c] = 0;
      ack_due[c].delete();
      reuse_drv[c] = 0;
      for (int t = 0; t < 64; t++) begin
        tag_busy[c][t] = 0;
        tag_out[c][t] = 0;
        store_done[c][t] = 0;
        extra_credit[c][t].delete();
      end
      for (int s = 0; s < SLICES; s++) begin
        fetch_held[c][s] = BL2_DEF_FETCH_CREDITS;
        store_held[c][s] = BL2_DEF_STORE_CREDITS;
        fch_queue[c][s].delete();
        fch_queue_tag[c][s].delete();
        st_queue[c][s].delete();
        st_queue_tag[c][s].delete();
        egress[c][s].delete();
        slot_credit[s][c] = EGR_SLOTS;
        ack_expect_valid[s][c] = 0;
        dlv_expect[s][c] = 0;
      end
    end
    for (int e = 0; e < EVTS; e++) evt_expect[e].delete();
    for (int s = 0; s < SLICES; s++) begin
      slice_pending[s].delete();
      sending_second[s] = 0;
      xi_offering[s] = 0;
      for (int k = 0; k < 16; k++) xi_job[s][k].busy = 0;
    end
  endtask

  task automatic drive_idle();
    core_req_valid <= '0;
    core_req_cmd <= '0;
    core_req_tag <= '0;
    core_req_addr <= '0;
    core_req_mask <= '0;
    core_req_data <= '0;
    core_rsp_ready <= '0;
    core_xi_ready <= '0;
    core_xia_valid <= '0;
    core_xia_id <= '0;
    lfc_fch_pop <= '0;
    lfc_fch_block <= '0;
    lfc_pf_ok <= '1;
    pipe_st_pop <= '0;
    pipe_rsp_valid <= '0;
    pipe_rsp_core <= '0;
    pipe_rsp_tag <= '0;
    pipe_rsp_status <= '0;
    pipe_rsp_beat <= '0;
    pipe_rsp_last <= '0;
    pipe_rsp_data <= '0;
    pipe_rsp_line <= '0;
    xi_out_valid <= '0;
    xi_out_slot <= '0;
    xi_out_kind <= '0;
    xi_out_line <= '0;
  endtask

  // CHECK AND MODEL UPDATE, ONE CALL PER RISING EDGE
  // Values read here are those of the cycle that ends at this edge.
  task automatic observe();
    // request ready, which falls only while two answers to requests without a credit wait
    for (int c = 0; c < CORES; c++) begin
      bit want_ready = port_open && (spare_used[c] < 2);
      if (core_req_ready[c] != want_ready)
        fail($sformatf(
             "core %0d request ready %0d, expected %0d with %0d answers waiting without a credit",
             c,
             core_req_ready[c],
             want_ready,
             spare_used[c]
             ));
      if (port_open && !want_ready && core_req_valid[c]) seen_ready_held++;
    end
    port_open = init_done;

    // credit returns seen in this cycle
    for (int c = 0; c < CORES; c++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (core_crd_fetch[c*SLICES+s]) fetch_held[c][s]++;
        if (core_crd_store[c*SLICES+s]) store_held[c][s]++;
        if (fetch_held[c][s] > BL2_DEF_FETCH_CREDITS)
          fail($sformatf("core %0d slice %0d fetch credits above the limit", c, s));
        if (store_held[c][s] > BL2_DEF_STORE_CREDITS)
          fail($sformatf("core %0d slice %0d store credits above the limit", c, s));
      end
    end

    // events due this cycle
    for (int e = 0; e < EVTS; e++) begin
      if (cif_evt_valid[e]) begin
        if (evt_expect[e].size() == 0) begin
          fail($sformatf("unexpected event on port %0d code %0d", e, cif_evt_code[e*8+:8]));
        end else begin
          evt_t want = evt_expect[e].pop_front();
          if (cif_evt_code[e*8+:8] != want.code || cif_evt_addr[e*48+:48] != want.addr ||
              cif_evt_syndrome[e*16+:16] != want.syndrome || cif_evt_unit[e*4+:4] != BL2_UNIT_CIF ||
              cif_evt_fatal[e])
            fail($sformatf(
                 "event port %0d: code %0d addr %h syn %h, expected %0d %h %h",
                 e,
                 cif_evt_code[e*8+:8],
                 cif_evt_addr[e*48+:48],
                 cif_evt_syndrome[e*16+:16],
                 want.code,
                 want.addr,
                 want.syndrome
                 ));
          else seen_code[want.code]++;
        end
      end else if (evt_expect[e].size() != 0) begin
        fail($sformatf("missing event on port %0d code %0d", e, evt_expect[e][0].code));
        void'(evt_expect[e].pop_front());
      end
    end

    // fetch offers taken by the slices
    // Checked before this cycle's store pops, because a store leaving now still blocks.
    for (int s = 0; s < SLICES; s++) begin
      if (lfc_fch_pop[s]) begin
        int c = cif_fch_core[s*4+:4];
        if (!cif_fch_valid[s]) begin
          fail($sformatf("slice %0d popped with no fetch offered", s));
        end else if (fch_queue[c][s].size() == 0) begin
          fail($sformatf("slice %0d offered a fetch of core %0d that has none queued", s, c));
        end else begin
          req_t want = fch_queue[c][s].pop_front();
          int   want_tag = fch_queue_tag[c][s].pop_front();
          rsp_t rsp;
          if (cif_fch_cmd[s*4+:4] != want.cmd || cif_fch_tag[s*6+:6] != want_tag ||
              cif_fch_line[s*42+:42] != want.addr[47:6])
            fail($sformatf(
                 "slice %0d fetch offer core %0d cmd %0d tag %0d line %h, expected %0d %0d %h",
                 s,
                 c,
                 cif_fch_cmd[s*4+:4],
                 cif_fch_tag[s*6+:6],
                 cif_fch_line[s*42+:42],
                 want.cmd,
                 want_tag,
                 want.addr[47:6]
                 ));
          if (lfc_fch_block[s*CORES+c]) fail($sformatf("slice %0d offered blocked core %0d", s, c));
          for (int i = 0; i < st_queue[c][s].size(); i++) begin
            if (st_queue[c][s][i].seq < want.seq && st_queue[c][s][i].addr[47:6] == want.addr[47:6])
              fail($sformatf(
                   "core %0d fetch tag %0d overtook an older store-class request", c, want_tag));
          end
          rsp.core  = c;
          rsp.tag   = want_tag;
          rsp.line  = want.addr[47:6];
          rsp.data0 = random_beat();
          rsp.data1 = random_beat();
          case (want.cmd)
            CMD_FETCH_RO: rsp.status = ($urandom_range(9) == 0) ? ST_POISON : ST_GRANT_RO;
            CMD_FETCH_EX: rsp.status = ST_GRANT_EX;
            CMD_FETCH_CEX: rsp.status = $urandom_range(1) ? ST_GRANT_EX : ST_GRANT_RO;
            default: rsp.status = $urandom_range(1) ? ST_DONE : ST_DROPPED;
          endcase
          rsp.pair = line_status(rsp.status);
          slice_pending[s].push_back(rsp);
        end
      end else begin
        // the offer must be the oldest entry of the picked core, and some core must be picked
        // whenever an unblocked head is free of older same-line store-class requests
        bit any_ready = 0;
        for (int c = 0; c < CORES; c++) begin
          if (fch_queue[c][s].size() != 0 && !lfc_fch_block[s*CORES+c]) begin
            bit behind = 0;
            for (int i = 0; i < st_queue[c][s].size(); i++) begin
              if (st_queue[c][s][i].seq < fch_queue[c][s][0].seq &&
                  st_queue[c][s][i].addr[47:6] == fch_queue[c][s][0].addr[47:6])
                behind = 1;
            end
            if (behind) seen_fetch_behind_store++;
            else any_ready = 1;
          end
        end
        if (any_ready != cif_fch_valid[s])
          fail($sformatf(
               "slice %0d fetch offer valid %0d, expected %0d", s, cif_fch_valid[s], any_ready));
      end
    end

    // store-class offers taken by the slices
    for (int s = 0; s < SLICES; s++) begin
      if (pipe_st_pop[s]) begin
        int c = cif_st_core[s*4+:4];
        if (!cif_st_valid[s] || st_queue[c][s].size() == 0) begin
          fail($sformatf("slice %0d popped a store that was not offered or not queued", s));
        end else begin
          req_t want = st_queue[c][s].pop_front();
          int   want_tag = st_queue_tag[c][s].pop_front();
          rsp_t rsp;
          if (cif_st_cmd[s*4+:4] != want.cmd || cif_st_tag[s*6+:6] != want_tag ||
              cif_st_line[s*42+:42] != want.addr[47:6] || cif_st_half[s] != want.addr[5] ||
              cif_st_mask[s*32+:32] != want.mask || cif_st_data[s*256+:256] != want.data)
            fail($sformatf(
                 "slice %0d store offer of core %0d differs from the request (tag %0d)",
                 s,
                 c,
                 want_tag
                 ));
          rsp.core = c;
          rsp.tag = want_tag;
          rsp.line = want.addr[47:6];
          rsp.data0 = '0;
          rsp.data1 = '0;
          rsp.status = ($urandom_range(7) == 0) ? ST_ERROR : ST_DONE;
          store_done[c][want_tag] = (rsp.status == ST_DONE);
          rsp.pair = 0;
          slice_pending[s].push_back(rsp);
        end
      end else begin
        bit any = 0;
        for (int c = 0; c < CORES; c++) any |= (st_queue[c][s].size() != 0);
        if (any != cif_st_valid[s])
          fail($sformatf("slice %0d store offer valid %0d, expected %0d", s, cif_st_valid[s], any));
      end
    end

    // request transfers, after the offers because a request taken now is not offered yet
    for (int c = 0; c < CORES; c++) begin
      if (core_req_valid[c] && core_req_ready[c]) begin
        req_t r;
        int   tag = core_req_tag[c*6+:6];
        int   code;
        evt_t ev;
        r.cmd = core_req_cmd[c*4+:4];
        r.addr = core_req_addr[c*48+:48];
        r.mask = core_req_mask[c*32+:32];
        r.data = core_req_data[c*256+:256];
        r.slice = slice_of_line(r.addr[47:6]);
        r.store_class = is_store_class(r.cmd);
        r.seq = req_seq++;
        code = expected_code(c, r.cmd, r.addr, r.mask, tag);
        r.credit = (r.cmd <= CMD_LAST) && (code != BL2_CIF_EVT_NO_CREDIT);
        if (r.credit) begin
          if (r.store_class) store_held[c][r.slice]--;
          else fetch_held[c][r.slice]--;
        end
        // A request that reuses the tag of an outstanding one is answered on the side,
        // and the record of the outstanding request stays as it is.
        if (reuse_drv[c] && tag_busy[c][tag]) begin
          if (code == 0) fail($sformatf("core %0d reuse of tag %0d expected legal", c, tag));
          extra_credit[c][tag].push_back(r.credit);
          if (is_store_class(tag_req[c][tag].cmd)) seen_reuse_store++;
          else seen_reuse_fetch++;
          if (!r.credit) spare_used[c]++;
          ev.code = code;
          ev.addr = r.addr;
          ev.syndrome = '0;
          ev.syndrome[BL2_CIF_SYN_CMD_LSB+:4] = r.cmd;
          ev.syndrome[BL2_CIF_SYN_TAG_LSB+:6] = tag;
          ev.syndrome[BL2_CIF_SYN_CORE_LSB+:4] = c;
          evt_expect[c].push_back(ev);
          reuse_drv[c] = 0;
          continue;
        end
        reuse_drv[c] = 0;
        tag_out[c][tag] = (code == 0);
        if (code != 0) begin
          r.status = ST_ERROR;
          r.kind   = K_OWN;
          if (!r.credit) spare_used[c]++;
          if (code == BL2_CIF_EVT_FENCED) seen_fenced_reject++;
          ev.code = code;
          ev.addr = r.addr;
          ev.syndrome = '0;
          ev.syndrome[BL2_CIF_SYN_CMD_LSB+:4] = r.cmd;
          ev.syndrome[BL2_CIF_SYN_TAG_LSB+:6] = tag;
          ev.syndrome[BL2_CIF_SYN_CORE_LSB+:4] = c;
          evt_expect[c].push_back(ev);
        end else if (r.cmd == CMD_PREFETCH && !lfc_pf_ok[r.slice]) begin
          r.status = ST_DROPPED;
          r.kind   = K_OWN;
          seen_dropped++;
        end else begin
          r.kind = K_FORWARD;
          if (r.store_class) begin
            st_queue[c][r.slice].push_back(r);
            st_queue_tag[c][r.slice].push_back(tag);
          end else begin
            fch_queue[c][r.slice].push_back(r);
            fch_queue_tag[c][r.slice].push_back(tag);
          end
        end
        tag_busy[c][tag] = 1;
        tag_req[c][tag]  = r;
      end
    end

    // XIs taken by the cores' output registers
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CORES; c++) begin
        if (cif_xi_take[s*CORES+c]) begin
          if (!xi_out_valid[s*CORES+c] || fence[c]) begin
            fail($sformatf("core %0d took an XI slice %0d did not offer or while fenced", c, s));
          end else begin
            for (int i = 0; i < egress[c][s].size(); i++) begin
              if (egress[c][s][i].pair && egress[c][s][i].line == xi_out_line[s*42+:42])
                fail($sformatf(
                     "core %0d took XI of line %h with a grant in its egress",
                     c,
                     xi_out_line[s*42+:42]
                     ));
            end
            xi_job[s][xi_offer_slot[s]].to_offer[c] = 0;
          end
        end else if (xi_out_valid[s*CORES+c]) begin
          for (int i = 0; i < egress[c][s].size(); i++) begin
            if (egress[c][s][i].pair && egress[c][s][i].line == xi_out_line[s*42+:42])
              seen_xi_hold++;
          end
        end
      end
      if (xi_offering[s] && xi_job[s][xi_offer_slot[s]].to_offer == '0) xi_offering[s] = 0;
    end

    // acks sent by the cores in this cycle
    for (int c = 0; c < CORES; c++) begin
      if (core_xia_valid[c]) begin
        int id = core_xia_id[c*6+:6];
        int s = id >> 4;
        int slot = id & 15;
        bit known = (s < SLICES) && xi_job[s][slot].busy && xi_job[s][slot].delivered[c] && xi_job[s][slot].to_ack[c];
        if (fence[c] || !known) begin
          evt_t ev;
          ev.code = fence[c] ? BL2_CIF_EVT_XIA_FENCED : BL2_CIF_EVT_XIA_STRAY;
          ev.addr = '0;
          ev.syndrome = '0;
          ev.syndrome[BL2_CIF_SYN_XI_ID_LSB+:6] = id;
          ev.syndrome[BL2_CIF_SYN_CORE_LSB+:4] = c;
          ev.syndrome[BL2_CIF_SYN_NO_RSP_BIT] = 1'b1;
          evt_expect[CORES+c].push_back(ev);
        end else begin
          ack_expect_valid[s][c] = 1;
          ack_expect_slot[s][c] = slot;
          xi_job[s][slot].delivered[c] = 0;
        end
      end
    end

    // XIs accepted at the core ports
    for (int c = 0; c < CORES; c++) begin
      if (core_xi_valid[c] && core_xi_ready[c]) begin
        int id = core_xi_id[c*6+:6];
        int s = id >> 4;
        int slot = id & 15;
        if (s >= SLICES || !xi_job[s][slot].busy || !xi_job[s][slot].to_ack[c] || xi_job[s][slot].delivered[c]) begin
          fail($sformatf("core %0d received XI id %0d that no slice sent it", c, id));
        end else begin
          ack_t a;
          if (core_xi_line[c*42+:42] != xi_job[s][slot].line || core_xi_kind[c] != xi_job[s][slot].kind)
            fail($sformatf("core %0d XI id %0d line or kind differs", c, id));
          xi_job[s][slot].delivered[c] = 1;
          dlv_expect[s][c] = 1;
          a.id = id;
          a.due = cycle + $urandom_range(1, 12);
          ack_due[c].push_back(a);
        end
      end
    end

    // XI delivery notices and routed acks, in the cycle of the delivery and the ack
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CORES; c++) begin
        if (cif_xi_dlv[s*CORES+c] != dlv_expect[s][c])
          fail($sformatf(
               "slice %0d core %0d delivery notice %0d, expected %0d",
               s,
               c,
               cif_xi_dlv[s*CORES+c],
               dlv_expect[s][c]
               ));
        dlv_expect[s][c] = 0;
        if (fence[c]) ack_expect_valid[s][c] = 0;
        if (cif_xia_valid[s*CORES+c] != ack_expect_valid[s][c]) begin
          fail($sformatf(
               "slice %0d core %0d routed ack %0d, expected %0d",
               s,
               c,
               cif_xia_valid[s*CORES+c],
               ack_expect_valid[s][c]
               ));
        end else if (ack_expect_valid[s][c]) begin
          int slot = cif_xia_slot[(s*CORES+c)*4+:4];
          if (slot != ack_expect_slot[s][c])
            fail($sformatf(
                 "core %0d ack routed with slot %0d, expected %0d", c, slot, ack_expect_slot[s][c]
                 ));
          else if (!xi_job[s][slot].to_ack[c])
            fail($sformatf(
                 "slice %0d slot %0d got an ack it did not wait for from core %0d", s, slot, c));
          else begin
            xi_job[s][slot].to_ack[c] = 0;
            seen_ack_routed++;
          end
        end
        ack_expect_valid[s][c] = 0;
      end
    end

    // responses at the core ports
    for (int c = 0; c < CORES; c++) begin
      if (core_rsp_valid[c] && core_rsp_ready[c]) begin
        int tag = core_rsp_tag[c*6+:6];
        int status = core_rsp_status[c*3+:3];
        if (core_mid_line[c]) begin
          rsp_t head = egress[c][core_mid_slice[c]][0];
          if (!core_rsp_beat[c] || tag != head.tag || core_rsp_data[c*256+:256] != head.data1)
            fail($sformatf("core %0d second beat of tag %0d wrong", c, head.tag));
          void'(egress[c][core_mid_slice[c]].pop_front());
          tag_busy[c][head.tag] = 0;
          tag_out[c][head.tag] = 0;
          store_done[c][head.tag] = 0;
          core_mid_line[c] = 0;
        end else if (status == ST_ERROR && extra_credit[c][tag].size() != 0) begin
          // the tests reuse only tags of requests whose own answer is not ERROR
          if (core_rsp_beat[c]) fail($sformatf("core %0d tag %0d reuse answer on beat 1", c, tag));
          if (!extra_credit[c][tag].pop_front()) spare_used[c]--;
        end else if (!tag_busy[c][tag]) begin
          fail($sformatf("core %0d response for idle tag %0d", c, tag));
        end else if (tag_req[c][tag].kind == K_OWN) begin
          if (status != tag_req[c][tag].status || core_rsp_beat[c])
            fail($sformatf(
                 "core %0d tag %0d answer status %0d, expected %0d",
                 c,
                 tag,
                 status,
                 tag_req[c][tag].status
                 ));
          if (!tag_req[c][tag].credit) spare_used[c]--;
          tag_busy[c][tag] = 0;
          tag_out[c][tag] = 0;
          store_done[c][tag] = 0;
        end else begin
          int s = tag_req[c][tag].slice;
          if (egress[c][s].size() == 0 || egress[c][s][0].tag != tag) begin
            fail($sformatf("core %0d tag %0d response out of order for slice %0d", c, tag, s));
          end else begin
            rsp_t head = egress[c][s][0];
            if (status != head.status || core_rsp_beat[c] || core_rsp_data[c*256+:256] != head.data0)
              fail($sformatf("core %0d tag %0d first beat differs", c, tag));
            if (head.pair) begin
              core_mid_line[c]  = 1;
              core_mid_slice[c] = s;
              seen_pair++;
            end else begin
              void'(egress[c][s].pop_front());
              tag_busy[c][tag] = 0;
              tag_out[c][tag] = 0;
              store_done[c][tag] = 0;
            end
          end
        end
      end else if (core_mid_line[c] && !core_rsp_valid[c]) begin
        fail($sformatf("core %0d second beat not presented", c));
      end
    end

    // slot credits coming back
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CORES; c++) begin
        if (cif_rsp_free[s*CORES+c]) begin
          slot_credit[s][c]++;
          if (slot_credit[s][c] > EGR_SLOTS)
            fail($sformatf("slice %0d core %0d slot credit above the limit", s, c));
        end
      end
    end

    // responses written into the egress in this cycle
    for (int s = 0; s < SLICES; s++) begin
      if (pipe_rsp_valid[s] && !pipe_rsp_beat[s]) begin
        int c = pipe_rsp_core[s*4+:4];
        egress[c][s].push_back(slice_pending[s][0]);
        void'(slice_pending[s].pop_front());
      end
    end
  endtask

  // STIMULUS FOR THE NEXT CYCLE
  task automatic stimulate();
    // core requests
    for (int c = 0; c < CORES; c++) begin
      if (core_req_valid[c] && !core_req_ready[c]) continue;  // hold until taken
      core_req_valid[c] <= 1'b0;
      if (traffic_on && $urandom_range(99) < 45) begin
        int free_tags = 0;
        int tag;
        logic [3:0] cmd;
        logic [41:0] line;
        logic [4:0] start;
        logic [31:0] mask;
        int pick = $urandom_range(99);
        int s;
        int reuse_tags[$];
        for (int t = 0; t < 64; t++) begin
          free_tags += !tag_busy[c][t] && (extra_credit[c][t].size() == 0);
          if (tag_out[c][t] && (!is_store_class(tag_req[c][t].cmd) || store_done[c][t]))
            reuse_tags.push_back(t);
        end
        if (free_tags < 8) continue;
        do
          tag = $urandom_range(63);
        while (tag_busy[c][tag] || (extra_credit[c][tag].size() != 0));
        line  = POOL_BASE + $urandom_range(POOL_LINES - 1);
        cmd   = $urandom_range(CMD_LAST);
        start = $urandom_range(31);
        mask  = ({$urandom} << start);
        if (mask == 0) mask = 32'h8000_0000;
        if (pick < 3) cmd = 4'd7 + $urandom_range(8);
        else if (pick < 6) line = $urandom_range(1) ? POOL_BASE - 42'd3 : RANGE_HI[41:0] + 42'd5;
        else if (pick < 9) line = RSV_BASE + $urandom_range(15);
        else if (pick < 11) begin
          cmd  = CMD_STORE;
          mask = 32'd0;
        end else if (pick < 14) begin
          cmd   = CMD_STORE;
          start = 5'd4 + $urandom_range(27);
          mask  = 32'h1 << $urandom_range(start - 1);
        end
        s = slice_of_line(line);
        // A legal request waits for a credit, except for the few that test the missing credit.
        if (pick >= 14 && cmd <= CMD_LAST) begin
          int held = is_store_class(cmd) ? store_held[c][s] : fetch_held[c][s];
          if (held == 0 && $urandom_range(19) != 0) continue;
        end
        core_req_valid[c] <= 1'b1;
        core_req_cmd[c*4+:4] <= cmd;
        core_req_tag[c*6+:6] <= tag;
        core_req_addr[c*48+:48] <= {
          line, (cmd == CMD_STORE) ? {$urandom_range(1) == 1, start} : 6'd0
        };
        core_req_mask[c*32+:32] <= (cmd == CMD_STORE) ? mask : 32'd0;
        core_req_data[c*256+:256] <= random_beat();
        // Some requests take the tag of an outstanding request whose answer is not ERROR
        // (a fetch, or a store already answered DONE by the slice). Any other tag is
        // reserved now so that the next pick cannot reuse it before the transfer.
        reuse_drv[c] = (pick >= 14) && (pick < 18) && (reuse_tags.size() != 0);
        if (reuse_drv[c]) begin
          tag = reuse_tags[$urandom_range(reuse_tags.size() - 1)];
          core_req_tag[c*6+:6] <= tag;
        end else begin
          tag_busy[c][tag] = 1;
          tag_req[c][tag].kind = K_PICKED;
        end
      end
    end

    // core response and XI readiness, and acks
    for (int c = 0; c < CORES; c++) begin
      core_rsp_ready[c] <= (phase == 2) ? ($urandom_range(9) < 2) : ($urandom_range(9) < 7);
      core_xi_ready[c]  <= ($urandom_range(9) < 6);
      core_xia_valid[c] <= 1'b0;
      if (ack_due[c].size() != 0 && ack_due[c][0].due <= cycle) begin
        core_xia_valid[c]   <= 1'b1;
        core_xia_id[c*6+:6] <= ack_due[c][0].id;
        void'(ack_due[c].pop_front());
      end else if (traffic_on && $urandom_range(fence[c] ? 19 : 499) == 0) begin
        core_xia_valid[c]   <= 1'b1;
        core_xia_id[c*6+:6] <= $urandom_range(63);
      end
    end

    // slice pops and blocks
    for (int s = 0; s < SLICES; s++) begin
      lfc_fch_pop[s] <= 1'b0;
      pipe_st_pop[s] <= 1'b0;
      if ($urandom_range(99) == 0) lfc_pf_ok[s] <= ~lfc_pf_ok[s];
      for (int c = 0; c < CORES; c++) begin
        if ($urandom_range(49) == 0) lfc_fch_block[s*CORES+c] <= ~lfc_fch_block[s*CORES+c];
      end
    end
    #1;
    for (int s = 0; s < SLICES; s++) begin
      // pops are decided after the blocks settle, from the offer the DUT shows then
      lfc_fch_pop[s] <= cif_fch_valid[s] && ($urandom_range(9) < 5);
      pipe_st_pop[s] <= cif_st_valid[s] && ($urandom_range(9) < 5);
    end

    // slice response buses
    for (int s = 0; s < SLICES; s++) begin
      pipe_rsp_valid[s] <= 1'b0;
      if (sending_second[s]) begin
        pipe_rsp_valid[s] <= 1'b1;
        pipe_rsp_core[s*4+:4] <= second_beat[s].core;
        pipe_rsp_tag[s*6+:6] <= second_beat[s].tag;
        pipe_rsp_status[s*3+:3] <= second_beat[s].status;
        pipe_rsp_beat[s] <= 1'b1;
        pipe_rsp_last[s] <= 1'b1;
        pipe_rsp_data[s*256+:256] <= second_beat[s].data1;
        pipe_rsp_line[s*42+:42] <= $urandom;  // only beat 0 carries the line
        sending_second[s] = 0;
      end else if ($urandom_range(9) < 6) begin
        for (int i = 0; i < slice_pending[s].size(); i++) begin
          int c = slice_pending[s][i].core;
          if (slot_credit[s][c] > 0) begin
            rsp_t r = slice_pending[s][i];
            slice_pending[s].delete(i);
            slice_pending[s].push_front(r);
            slot_credit[s][c]--;
            pipe_rsp_valid[s] <= 1'b1;
            pipe_rsp_core[s*4+:4] <= c;
            pipe_rsp_tag[s*6+:6] <= r.tag;
            pipe_rsp_status[s*3+:3] <= r.status;
            pipe_rsp_beat[s] <= 1'b0;
            pipe_rsp_last[s] <= !r.pair;
            pipe_rsp_data[s*256+:256] <= r.data0;
            pipe_rsp_line[s*42+:42] <= r.line;
            if (r.pair) begin
              sending_second[s] = 1;
              second_beat[s] = r;
            end
            break;
          end
        end
      end
    end

    // slice XI engines
    for (int s = 0; s < SLICES; s++) begin
      for (int k = 0; k < 16; k++) begin
        if (xi_job[s][k].busy) begin
          // a fenced core is completed by the engine itself
          xi_job[s][k].to_offer &= ~fence;
          xi_job[s][k].to_ack &= ~fence;
          xi_job[s][k].delivered &= ~fence;
          if (xi_job[s][k].to_offer == '0 && xi_job[s][k].to_ack == '0 && !(xi_offering[s] && xi_offer_slot[s] == k))
            xi_job[s][k].busy = 0;
        end
      end
      if (xi_offering[s] && xi_job[s][xi_offer_slot[s]].to_offer == '0) xi_offering[s] = 0;
      if (!xi_offering[s] && traffic_on && $urandom_range(9) == 0) begin
        int k = $urandom_range(15);
        if (!xi_job[s][k].busy) begin
          logic [CORES-1:0] vec = $urandom;
          logic [41:0] line;
          do line = POOL_BASE + $urandom_range(POOL_LINES - 1); while (slice_of_line(line) != s);
          if (vec == '0) vec[0] = 1'b1;
          xi_job[s][k].busy = 1;
          xi_job[s][k].kind = $urandom_range(1);
          xi_job[s][k].line = line;
          xi_job[s][k].to_offer = vec;
          xi_job[s][k].to_ack = vec;
          xi_job[s][k].delivered = '0;
          xi_offering[s] = 1;
          xi_offer_slot[s] = k;
        end
      end
      xi_out_valid[s*CORES+:CORES] <= xi_offering[s] ? xi_job[s][xi_offer_slot[s]].to_offer : '0;
      xi_out_slot[s*4+:4] <= xi_offer_slot[s];
      xi_out_kind[s] <= xi_job[s][xi_offer_slot[s]].kind;
      xi_out_line[s*42+:42] <= xi_job[s][xi_offer_slot[s]].line;
    end
  endtask

  // The stimulus task waits #1, so observe and stimulate run in one process. That process
  // seeds its own random generator, because the seed of the initial block does not reach it.
  int seed = 1;
  bit seeded = 0;
  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(seed * 7919 + 13));
      seeded = 1;
    end
    if (rst_n) begin
      observe();
      stimulate();
    end
  end

  // END-OF-PHASE CHECKS
  task automatic drain_and_check(string name);
    int idle = 0;
    traffic_on = 0;
    while (idle < 200) begin
      bit busy = 0;
      @(posedge clk);
      for (int c = 0; c < CORES; c++) begin
        for (int t = 0; t < 64; t++) busy |= tag_busy[c][t] || (extra_credit[c][t].size() != 0);
        busy |= (ack_due[c].size() != 0);
      end
      for (int s = 0; s < SLICES; s++) begin
        busy |= (slice_pending[s].size() != 0);
        for (int k = 0; k < 16; k++) busy |= xi_job[s][k].busy;
      end
      idle = busy ? 0 : idle + 1;
      if (cycle > WATCHDOG - 10) $fatal(1, "tb_cif: %s did not drain", name);
    end
    for (int c = 0; c < CORES; c++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (fetch_held[c][s] != BL2_DEF_FETCH_CREDITS || store_held[c][s] != BL2_DEF_STORE_CREDITS)
          fail($sformatf(
               "%s: core %0d slice %0d holds %0d/%0d credits after draining",
               name,
               c,
               s,
               fetch_held[c][s],
               store_held[c][s]
               ));
        if (slot_credit[s][c] != EGR_SLOTS)
          fail($sformatf("%s: slice %0d core %0d slot credits %0d", name, s, c, slot_credit[s][c]));
      end
    end
    for (int e = 0; e < EVTS; e++) begin
      if (evt_expect[e].size() != 0)
        fail($sformatf("%s: %0d events never came on port %0d", name, evt_expect[e].size(), e));
    end
    $display("tb_cif: %s drained at cycle %0d", name, cycle);
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
  endtask

  // MAIN SEQUENCE
  initial begin
    // +seed=N overrides; otherwise the seed follows the simulator seed
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($urandom(seed));
    drive_idle();
    fence = '0;
    traffic_on = 0;
    #1 rst_n = 1'b0;
    phase = 0;
    model_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // requests offered during the init sweep must wait
    @(posedge clk);
    core_req_valid <= '1;
    for (int c = 0; c < CORES; c++) begin
      core_req_cmd[c*4+:4] <= CMD_FETCH_RO;
      core_req_tag[c*6+:6] <= 6'd0;
      core_req_addr[c*48+:48] <= {POOL_BASE + c, 6'd0};
      tag_busy[c][0] = 1;
      tag_req[c][0].kind = K_PICKED;
    end
    repeat (20) begin
      @(posedge clk);
      if (core_req_ready != '0) fail("request ready during the init sweep");
    end
    init_done <= 1'b1;
    for (int c = 0; c < CORES; c++) tag_busy[c][0] = 0;

    phase = 1;
    run_traffic(CYCLES);

    // response backpressure to keep grants in the egress
    phase = 2;
    run_traffic(CYCLES / 2);
    phase = 1;

    // fence each core in turn for a while under traffic
    for (int c = 0; c < CORES; c++) begin
      fence[c] <= 1'b1;
      run_traffic(CYCLES / (4 * CORES) + 50);
      fence[c] <= 1'b0;
    end
    run_traffic(CYCLES / 4);
    drain_and_check("traffic");

    // reset in mid-traffic, then a request in the first cycle the port is ready
    phase = 3;
    run_traffic(CYCLES / 4);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    drive_idle();
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    phase = 1;
    run_traffic(CYCLES / 4);
    drain_and_check("after reset");

    // coverage of the rules this test exists for
    for (int code = BL2_CIF_EVT_BAD_CMD; code <= BL2_CIF_EVT_TAG_BUSY; code++) begin
      if (seen_code[code] == 0) fail($sformatf("event code %0d never exercised", code));
    end
    if (seen_dropped == 0) fail("no prefetch was dropped");
    if (seen_xi_hold == 0) fail("no XI was held behind a grant");
    if (seen_fetch_behind_store == 0) fail("no fetch waited behind a store-class request");
    if (seen_ready_held == 0) fail("no request waited for room in the spare answer queue");
    if (seen_reuse_fetch == 0 || seen_reuse_store == 0)
      fail("no request reused the tag of an outstanding fetch-class or store-class request");
    if (seen_pair == 0 || seen_ack_routed == 0) fail("no two-beat response or routed ack");
    $display(
        "tb_cif: codes %p dropped %0d holds %0d behind-store %0d held %0d reused %0d/%0d pairs %0d acks %0d fenced %0d",
        seen_code, seen_dropped, seen_xi_hold, seen_fetch_behind_store, seen_ready_held,
        seen_reuse_fetch, seen_reuse_store,
        seen_pair, seen_ack_routed, seen_fenced_reject);
    if (errors != 0) $fatal(1, "tb_cif: FAIL with %0d errors", errors);
    $display("tb_cif: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
