// Unit test of the slice pipeline, driving passes directly against a model of line states and data

module tb_pipe;

  parameter int CORES = 4;
  parameter int SETS = 16;
  parameter int WAYS = 4;
  parameter int LFC_TRK = 8;
  parameter int IO_TRK = 4;
  parameter int CO_TRK = 2;
  parameter int FABRIC = 1;
  parameter int SCRUB_GAP = 64;
  parameter int SEQ_OPS = 1500;
  parameter int CONC_OPS = 300;  // per agent
  parameter int WATCHDOG = 400000;

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_dir_state.vh"
  `include "bl2_pass.vh"

  localparam int EGR_SLOTS = 2;
  localparam int SET_BITS = $clog2(SETS);
  localparam int AGENTS = 6;
  localparam int CO_CAP = 2;

  typedef logic [41:0] line_t;
  typedef logic [511:0] data_t;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n;
  logic [1:0] die_id = 2'd0;
  logic [5:0] ras_home_shift = 6'd20;
  logic [7:0] ras_home_map = 8'h00;
  wire dir_init_done;
  logic lfc_new_valid = 1'b0;
  logic [5:0] lfc_new_trk = '0;
  logic [3:0] lfc_new_cmd = '0;
  logic [3:0] lfc_new_core = '0;
  logic [5:0] lfc_new_tag = '0;
  line_t lfc_new_line = '0;
  wire pipe_new_ready;
  logic lfc_rep_valid = 1'b0;
  logic [5:0] lfc_rep_trk = '0;
  logic [3:0] lfc_rep_type = '0;
  logic [3:0] lfc_rep_cmd = '0;
  logic [3:0] lfc_rep_core = '0;
  logic [5:0] lfc_rep_tag = '0;
  line_t lfc_rep_line = '0;
  logic [3:0] lfc_rep_way = '0;
  logic [CORES-1:0] lfc_rep_xi_vec = '0;
  logic lfc_rep_xi_kind = 1'b0;
  logic lfc_rep_poison = 1'b0;
  logic [2:0] lfc_rep_status = '0;
  logic lfc_rep_vic_rd = 1'b1;
  logic lfc_rep_entry = 1'b0;
  wire pipe_rep_ready;
  logic cif_st_valid = 1'b0;
  logic [3:0] cif_st_core = '0;
  logic [3:0] cif_st_cmd = '0;
  logic [5:0] cif_st_tag = '0;
  line_t cif_st_line = '0;
  logic cif_st_half = 1'b0;
  logic [31:0] cif_st_mask = '0;
  logic [255:0] cif_st_data = '0;
  wire pipe_st_pop;
  logic io_pass_valid = 1'b0;
  logic [2:0] io_pass_trk = '0;
  logic [3:0] io_pass_type = '0;
  line_t io_pass_line = '0;
  logic [CORES-1:0] io_pass_xi_vec = '0;
  logic [3:0] io_pass_way = '0;
  logic io_pass_merge = 1'b0;
  logic io_pass_win = 1'b0;
  logic io_pass_owned = 1'b0;
  wire pipe_io_ready;
  logic fsnp_pass_valid = 1'b0;
  logic [5:0] fsnp_pass_trk = '0;
  logic [3:0] fsnp_pass_type = '0;
  line_t fsnp_pass_line = '0;
  logic [3:0] fsnp_pass_way = '0;
  logic [CORES-1:0] fsnp_pass_xi_vec = '0;
  logic fsnp_pass_xi_kind = 1'b0;
  logic [2:0] fsnp_pass_status = '0;
  wire pipe_snp_ready;
  logic fsnp_cin_valid = 1'b0;
  logic [5:0] fsnp_cin_trk = '0;
  line_t fsnp_cin_line = '0;
  logic fsnp_cin_writeback = 1'b0;
  wire pipe_cin_ready;
  // Raw maintenance passes from the bench and the sequencer's share one port.
  logic tb_mnt_valid = 1'b0;
  logic [3:0] tb_mnt_type = '0;
  line_t tb_mnt_line = '0;
  logic [3:0] tb_mnt_way = '0;
  wire seq_mnt_valid;
  wire [3:0] seq_mnt_type;
  line_t seq_mnt_line;
  wire [3:0] seq_mnt_way;
  wire [2:0] seq_mnt_status;
  wire [CORES-1:0] seq_mnt_xi_vec;
  wire seq_mnt_quiet;
  wire ras_mnt_valid = tb_mnt_valid || seq_mnt_valid;
  wire [3:0] ras_mnt_type = tb_mnt_valid ? tb_mnt_type : seq_mnt_type;
  wire [41:0] ras_mnt_line = tb_mnt_valid ? tb_mnt_line : seq_mnt_line;
  wire [3:0] ras_mnt_way = tb_mnt_valid ? tb_mnt_way : seq_mnt_way;
  wire [2:0] ras_mnt_status = tb_mnt_valid ? 3'd0 : seq_mnt_status;
  wire [CORES-1:0] ras_mnt_xi_vec = tb_mnt_valid ? '0 : seq_mnt_xi_vec;
  wire ras_mnt_quiet = tb_mnt_valid ? 1'b0 : seq_mnt_quiet;
  logic [15:0] ras_scrub_gap = 16'(SCRUB_GAP);
  logic [15:0] ras_rsv_ways = '0;
  wire mnt_act_valid;
  wire [41:0] mnt_act_line;
  wire mnt_claim_valid;
  wire [41:0] mnt_claim_line;
  wire mnt_pin_valid;
  wire [41:0] mnt_pin_line;
  wire [3:0] mnt_pin_way;
  wire pipe_pwb_valid;
  wire [41:0] pipe_pwb_line;
  wire [3:0] pipe_pwb_way;
  wire pipe_mnt_ready;
  logic del_start = 1'b0;
  logic [11:0] del_set = '0;
  logic [3:0] del_way = '0;
  logic rsv_start = 1'b0;
  logic [15:0] rsv_old = '0;
  wire mnt_xi_valid;
  wire [CORES-1:0] mnt_xi_vec;
  wire [41:0] mnt_xi_line;
  logic xi_job_ready = 1'b1;
  logic xi_done_valid = 1'b0;
  logic [2:0] xi_done_class = '0;
  logic [5:0] xi_done_trk = '0;
  wire del_done;
  wire rsv_done;
  wire pipe_res_valid;
  wire [2:0] pipe_res_class;
  wire [5:0] pipe_res_trk;
  wire [3:0] pipe_res_code;
  wire [3:0] pipe_res_way;
  wire [3:0] pipe_res_state;
  wire [CORES-1:0] pipe_res_vec;
  wire [CORES-1:0] pipe_res_xi_vec;
  wire pipe_res_xi_kind;
  wire pipe_res_vic_valid;
  wire [41:0] pipe_res_vic_line;
  wire [3:0] pipe_res_vic_way;
  wire [3:0] pipe_res_vic_state;
  wire [CORES-1:0] pipe_res_vic_vec;
  wire pipe_res_home_local;
  wire pipe_rsp_valid;
  wire [3:0] pipe_rsp_core;
  wire [5:0] pipe_rsp_tag;
  wire [2:0] pipe_rsp_status;
  wire pipe_rsp_beat;
  wire pipe_rsp_last;
  wire [255:0] pipe_rsp_data;
  wire [41:0] pipe_rsp_line;
  logic [CORES-1:0] cif_rsp_free = '0;
  wire pipe_dat_valid;
  wire [2:0] pipe_dat_class;
  wire [5:0] pipe_dat_trk;
  wire pipe_dat_beat;
  wire [255:0] pipe_dat_data;
  wire pipe_dat_poison;
  logic home_co_free = 1'b1;
  logic home_co_spare = 1'b0;
  wire pipe_co_take;
  wire pipe_co_alloc;
  wire pipe_co_release;
  wire pipe_co_valid;
  wire pipe_co_beat;
  wire [41:0] pipe_co_line;
  wire [255:0] pipe_co_data;
  wire pipe_co_poison;
  wire pipe_tb_rd_en;
  wire [2:0] pipe_tb_rd_class;
  wire [5:0] pipe_tb_rd_trk;
  wire pipe_tb_rd_beat;
  logic [255:0] tb_rd_data = '0;
  logic tb_rd_poison = 1'b0;
  logic [31:0] tb_rd_strb = '0;
  logic [LFC_TRK-1:0] lfc_act_valid = '0;
  logic [LFC_TRK*42-1:0] lfc_act_line = '0;
  logic [LFC_TRK*4-1:0] lfc_act_core = '0;
  logic [CORES-1:0] lfc_fslot_valid = '0;
  logic [CORES*42-1:0] lfc_fslot_line = '0;
  logic [LFC_TRK-1:0] lfc_fill_hold = '0;
  logic freq_fab_on = 1'b1;  // misses keep their directory pass, as the cases expect
  logic [LFC_TRK-1:0] lfc_vic_valid = '0;
  // Every victim here belongs to a miss that has combined, so snoops meet it as local passes do.
  logic [LFC_TRK-1:0] lfc_vic_lock = '1;
  logic [LFC_TRK*42-1:0] lfc_vic_line = '0;
  logic [LFC_TRK-1:0] lfc_pin_valid = '0;
  logic [LFC_TRK*4-1:0] lfc_pin_way = '0;
  logic [IO_TRK-1:0] io_act_valid = '0;
  logic [IO_TRK*42-1:0] io_act_line = '0;
  logic [IO_TRK-1:0] io_vic_valid = '0;
  logic [IO_TRK*42-1:0] io_vic_line = '0;
  logic [IO_TRK-1:0] io_pin_valid = '0;
  logic [IO_TRK*4-1:0] io_pin_way = '0;
  logic [IO_TRK-1:0] io_claim_valid = '0;
  logic [CO_TRK-1:0] home_co_act_valid = '0;
  logic [CO_TRK*42-1:0] home_co_act_line = '0;
  logic [CO_TRK-1:0] home_co_pin_valid = '0;
  logic [CO_TRK*4-1:0] home_co_pin_way = '0;
  logic [15:0] fsnp_act_valid = '0;
  logic [16*42-1:0] fsnp_act_line = '0;
  logic [15:0] fsnp_pin_valid = '0;
  logic [16*4-1:0] fsnp_pin_way = '0;
  logic [3:0] fsnp_cin_hold_valid = '0;
  logic [4*42-1:0] fsnp_cin_hold_line = '0;
  wire [2:0] pipe_evt_valid;
  wire [23:0] pipe_evt_code;
  wire [143:0] pipe_evt_addr;
  wire [47:0] pipe_evt_syndrome;

  bl2_pipe #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SLICES(1),
      .SLICE_ID(0),
      .FABRIC(FABRIC),
      .EGR_SLOTS(EGR_SLOTS)
  ) u_dut (
      .*
  );

  bl2_pipe_mnt #(
      .CORES(CORES),
      .SETS(SETS),
      .WAYS(WAYS),
      .SLICES(1),
      .SLICE_ID(0)
  ) u_mnt (
      .clk(clk),
      .rst_n(rst_n),
      .ras_del_start(del_start),
      .ras_del_set(del_set),
      .ras_del_way(del_way),
      .ras_rsv_start(rsv_start),
      .ras_rsv_old(rsv_old),
      .ras_rsv_ways(ras_rsv_ways),
      .pipe_pwb_valid(pipe_pwb_valid),
      .pipe_pwb_line(pipe_pwb_line),
      .pipe_pwb_way(pipe_pwb_way),
      .pipe_mnt_ready(pipe_mnt_ready && !tb_mnt_valid),
      .pipe_res_valid(pipe_res_valid),
      .pipe_res_class(pipe_res_class),
      .pipe_res_trk(pipe_res_trk),
      .pipe_res_code(pipe_res_code),
      .pipe_res_xi_vec(pipe_res_xi_vec),
      .pipe_res_vic_line(pipe_res_vic_line),
      .mnt_valid(seq_mnt_valid),
      .mnt_type(seq_mnt_type),
      .mnt_line(seq_mnt_line),
      .mnt_way(seq_mnt_way),
      .mnt_status(seq_mnt_status),
      .mnt_xi_vec(seq_mnt_xi_vec),
      .mnt_quiet(seq_mnt_quiet),
      .mnt_act_valid(mnt_act_valid),
      .mnt_act_line(mnt_act_line),
      .mnt_claim_valid(mnt_claim_valid),
      .mnt_claim_line(mnt_claim_line),
      .mnt_pin_valid(mnt_pin_valid),
      .mnt_pin_line(mnt_pin_line),
      .mnt_pin_way(mnt_pin_way),
      .mnt_xi_valid(mnt_xi_valid),
      .mnt_xi_vec_out(mnt_xi_vec),
      .mnt_xi_line(mnt_xi_line),
      .xi_job_ready(xi_job_ready),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .mnt_del_done(del_done),
      .mnt_rsv_done(rsv_done)
  );

  // XI ENGINE OF THE SEQUENCER
  // A job is taken at once and answered done some cycles later, as the cores' acks would be.
  typedef struct {
    logic [CORES-1:0] vec;
    line_t line;
  } xi_job_t;
  xi_job_t mnt_xi_jobs[$];
  int xi_done_due;

  always @(posedge clk) begin
    xi_done_valid <= 1'b0;
    if (!rst_n) begin
      xi_done_due <= -1;
    end else begin
      if (mnt_xi_valid && xi_job_ready) begin
        xi_job_t job;
        job.vec = mnt_xi_vec;
        job.line = mnt_xi_line;
        mnt_xi_jobs.push_back(job);
        xi_done_due <= cycle + $urandom_range(3, 12);
      end
      if (xi_done_due == cycle) begin
        xi_done_valid <= 1'b1;
        xi_done_class <= PC_IO;
        xi_done_trk <= 6'd32;
        xi_done_due <= -1;
      end
    end
  end

  int del_done_count;
  int rsv_done_count;
  always @(posedge clk) begin
    if (!rst_n) begin
      del_done_count <= 0;
      rsv_done_count <= 0;
    end else begin
      if (del_done) del_done_count <= del_done_count + 1;
      if (rsv_done) rsv_done_count <= rsv_done_count + 1;
    end
  end

  always #5 clk = ~clk;

  // BOOKKEEPING
  int cycle;
  int errors;
  int checks;
  int stat_code[16];
  int stat_ev[256];
  int stat_hold_retry;
  int stat_victim_ch;
  int stat_conflict;
  bit quiet_events;  // set by tests that plant errors on purpose

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("tb_pipe: ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "tb_pipe: too many errors");
  endtask

  task automatic expect_eq(string what, logic [511:0] got, logic [511:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got %h expected %h", what, got, exp));
  endtask

  initial begin
    wait (cycle > WATCHDOG);
    $display("tb_pipe: watchdog expired at cycle %0d", cycle);
    $fatal(1, "tb_pipe: watchdog");
  end

  // ADDRESSES
  function automatic int set_of(line_t line);
    return int'(line[SET_BITS-1:0]);
  endfunction

  function automatic line_t make_line(int tag, int set);
    return line_t'((longint'(tag) << SET_BITS) | (set % SETS));
  endfunction

  // MODEL OF LINES, WAYS AND MEMORY
  typedef struct {
    logic [3:0] state;
    logic [CORES-1:0] vec;
    int way;
    data_t data;
    logic [1:0] poison;  // per beat
  } entry_t;

  entry_t lines[line_t];
  data_t memory[line_t];
  logic [1:0] mem_poison[line_t];
  logic [WAYS-2:0] plru[SETS];
  line_t way_line[SETS][WAYS];
  bit way_used[SETS][WAYS];
  bit way_deleted[SETS][WAYS];

  function automatic data_t mem_data(line_t line);
    data_t value;
    if (memory.exists(line)) return memory[line];
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
    memory[line] = value;
    return value;
  endfunction

  function automatic void model_reset();
    lines.delete();
    for (int s = 0; s < SETS; s++) plru[s] = '0;
    for (int s = 0; s < SETS; s++)
    for (int w = 0; w < WAYS; w++) begin
      way_used[s][w] = 0;
      way_deleted[s][w] = 0;
    end
  endfunction

  function automatic bit st_cx(logic [3:0] s);
    return s == DS_IM_CX || s == DS_IM_CX_CH || s == DS_IM_CX_LC;
  endfunction

  function automatic bit st_ch(logic [3:0] s);
    return s == DS_IM_RO_CH || s == DS_IM_MC_RO_CH || s == DS_IM_EX_CH || s == DS_IM_CX_CH || s == DS_IM_CX_LC;
  endfunction

  function automatic bit st_mc(logic [3:0] s);
    return s == DS_MC_RO || s == DS_IM_MC_RO || s == DS_IM_MC_RO_CH;
  endfunction

  // Expected outcome of a lookup or of the pass after XIs, from the coherence rules.
  typedef struct {
    logic [3:0] code;
    logic [3:0] state;
    logic [CORES-1:0] vec;
    logic [CORES-1:0] xi_vec;
    logic xi_kind;
    logic [2:0] status;
    int beats;
  } outcome_t;

  function automatic outcome_t model_fetch(logic [3:0] state, logic [CORES-1:0] vec, int core,
                                           int cmd, bit finish, logic [CORES-1:0] xi_vec,
                                           logic xi_kind);
    outcome_t o;
    logic [CORES-1:0] me = CORES'(1) << core;
    bit promote = 0;
    if (finish) begin
      bit owner_hit = st_cx(state) && ((vec & xi_vec) != 0);
      if (xi_kind == XI_INV) begin
        promote = (cmd == CMD_FETCH_CEX) && owner_hit && state == DS_IM_CX_LC;
        vec = vec & ~xi_vec;
        if (owner_hit) state = st_ch(state) ? DS_IM_EX_CH : DS_IM_EX;
      end else if (owner_hit) begin
        state = st_ch(state) ? DS_IM_RO_CH : DS_IM_RO;
      end
    end
    o.state = state;
    o.vec = vec;
    o.xi_vec = '0;
    o.xi_kind = XI_INV;
    o.status = ST_DONE;
    o.beats = 0;
    o.code = RC_DONE;
    if (cmd == CMD_PREFETCH) begin
      o.beats = 1;
    end else if (cmd == CMD_FETCH_EX || promote) begin
      if (FABRIC != 0 && st_mc(state)) o.code = RC_FABRIC;
      else if ((vec & ~me) != 0) begin
        o.code   = RC_XI;
        o.xi_vec = vec & ~me;
      end else begin
        o.code = RC_GRANT;
        if (!(st_cx(state) && (vec & me) != 0)) o.state = st_ch(state) ? DS_IM_CX_CH : DS_IM_CX;
        o.vec = me;
        o.status = ST_GRANT_EX;
        o.beats = 2;
      end
    end else if (cmd == CMD_FETCH_CEX && st_cx(state) && (vec & me) != 0) begin
      // the owner asking again keeps the line as it is
      o.code   = RC_GRANT;
      o.status = ST_GRANT_EX;
      o.beats  = 2;
    end else if (st_cx(state) && (vec & me) == 0) begin
      o.code = RC_XI;
      o.xi_vec = vec;
      o.xi_kind = (cmd == CMD_FETCH_CEX && state == DS_IM_CX_LC) ? XI_INV : XI_DEMOTE;
    end else begin
      o.code   = RC_GRANT;
      o.status = ST_GRANT_RO;
      o.beats  = 2;
      if (st_cx(state) || state == DS_IM_EX || state == DS_IM_EX_CH) begin
        o.state = st_ch(state) ? DS_IM_RO_CH : DS_IM_RO;
        o.vec   = st_cx(state) ? me : (vec | me);
      end else begin
        o.vec = vec | me;
      end
    end
    return o;
  endfunction

  // PSEUDO-LRU MODEL
  // Tree over the ways, node n at bit n-1; a set bit sends the walk to the upper half, and a
  // touch points every node on the path away from the touched way. Grants and fills touch.
  function automatic void plru_touch(int set, int way);
    int node = 1;
    for (int level = $clog2(WAYS) - 1; level >= 0; level--) begin
      bit upper = (way >> level) & 1;
      plru[set][node-1] = !upper;
      node = 2 * node + upper;
    end
  endfunction

  function automatic int plru_victim(int set, bit [WAYS-1:0] avail);
    int node = 1;
    int lo = 0;
    int size = WAYS;
    for (int level = 0; level < $clog2(WAYS); level++) begin
      bit upper = plru[set][node-1];
      bit lower_ok = 0;
      bit upper_ok = 0;
      size = size / 2;
      for (int w = lo; w < lo + size; w++) lower_ok |= avail[w];
      for (int w = lo + size; w < lo + 2 * size; w++) upper_ok |= avail[w];
      if (upper && !upper_ok) upper = 0;
      else if (!upper && !lower_ok) upper = 1;
      if (upper) lo = lo + size;
      node = 2 * node + upper;
    end
    return lo;
  endfunction

  // TRACKER EXPORTS
  // A conflict is also right when the protection ended after the pass made its compare.
  int protect_end  [line_t];
  int protect_owner[line_t];

  task automatic set_act(int trk, bit valid, line_t line, int core = 0);
    if (!valid && lfc_act_valid[trk]) begin
      protect_end[lfc_act_line[trk*42+:42]]   = cycle;
      protect_owner[lfc_act_line[trk*42+:42]] = trk;
    end
    lfc_act_valid[trk] = valid;
    lfc_act_line[trk*42+:42] = line;
    lfc_act_core[trk*4+:4] = 4'(core);
  endtask

  function automatic bit own_fetch_active(int core, line_t line);
    for (int t = 0; t < LFC_TRK; t++)
      if (lfc_act_valid[t] && lfc_act_line[t*42+:42] == line && lfc_act_core[t*4+:4] == 4'(core)) return 1;
    return 0;
  endfunction

  task automatic set_pin(int trk, bit valid, int way);
    lfc_pin_valid[trk] = valid;
    lfc_pin_way[trk*4+:4] = 4'(way);
  endtask

  task automatic set_vic(int trk, bit valid, line_t line);
    if (!valid && lfc_vic_valid[trk]) begin
      protect_end[lfc_vic_line[trk*42+:42]]   = cycle;
      protect_owner[lfc_vic_line[trk*42+:42]] = trk;
    end
    lfc_vic_valid[trk] = valid;
    lfc_vic_line[trk*42+:42] = line;
  endtask

  // TRACKER BUFFERS
  logic [255:0] tbuf_data[8][64][2];
  bit tbuf_poison[8][64];
  logic [31:0] tbuf_strb[8][64][2];

  always @(posedge clk) begin
    if (pipe_tb_rd_en) begin
      tb_rd_data   <= tbuf_data[pipe_tb_rd_class][pipe_tb_rd_trk][pipe_tb_rd_beat];
      tb_rd_poison <= tbuf_poison[pipe_tb_rd_class][pipe_tb_rd_trk];
      tb_rd_strb   <= tbuf_strb[pipe_tb_rd_class][pipe_tb_rd_trk][pipe_tb_rd_beat];
    end else begin
      tb_rd_data   <= 'x;
      tb_rd_poison <= 1'bx;
      tb_rd_strb   <= 'x;
    end
  end

  // RESULTS AND OUTPUT MONITORS
  typedef struct {
    int cycle;
    logic [3:0] code;
    logic [3:0] way;
    logic [3:0] state;
    logic [CORES-1:0] vec;
    logic [CORES-1:0] xi_vec;
    logic xi_kind;
    logic vic_valid;
    line_t vic_line;
    logic [3:0] vic_way;
    logic [3:0] vic_state;
    logic [CORES-1:0] vic_vec;
  } result_t;

  typedef struct {
    int cycle;
    logic [5:0] tag;
    logic [2:0] status;
    logic beat;
    logic last;
    logic [255:0] data;
    line_t line;
  } beat_t;

  typedef struct {
    int cycle;
    logic beat;
    line_t line;
    logic [255:0] data;
    logic poison;
  } xfer_t;

  result_t results[int][$];
  beat_t rsp_beats[CORES][$];
  xfer_t co_beats[$];
  xfer_t dat_beats[8][$];
  int rsp_open[CORES];
  int free_due[$];
  int free_core[$];
  int co_inflight;

  always @(posedge clk) begin
    if (rst_n && pipe_res_valid) begin
      result_t r;
      r.cycle = cycle;
      r.code = pipe_res_code;
      r.way = pipe_res_way;
      r.state = pipe_res_state;
      r.vec = pipe_res_vec;
      r.xi_vec = pipe_res_xi_vec;
      r.xi_kind = pipe_res_xi_kind;
      r.vic_valid = pipe_res_vic_valid;
      r.vic_line = pipe_res_vic_line;
      r.vic_way = pipe_res_vic_way;
      r.vic_state = pipe_res_vic_state;
      r.vic_vec = pipe_res_vic_vec;
      results[pipe_res_class*64+pipe_res_trk].push_back(r);
      stat_code[pipe_res_code]++;
    end
    if (rst_n && pipe_rsp_valid) begin
      beat_t b;
      b.cycle = cycle;
      b.tag = pipe_rsp_tag;
      b.status = pipe_rsp_status;
      b.beat = pipe_rsp_beat;
      b.last = pipe_rsp_last;
      b.data = pipe_rsp_data;
      b.line = pipe_rsp_line;
      rsp_beats[pipe_rsp_core].push_back(b);
      if (!pipe_rsp_beat) begin
        rsp_open[pipe_rsp_core]++;
        if (rsp_open[pipe_rsp_core] > EGR_SLOTS)
          fail($sformatf(
               "core %0d has %0d responses in its egress", pipe_rsp_core, rsp_open[pipe_rsp_core]));
      end
      if (pipe_rsp_last) begin
        free_due.push_back(cycle + 1 + $urandom_range(0, 4));
        free_core.push_back(int'(pipe_rsp_core));
      end
    end
    if (rst_n && pipe_co_valid) begin
      xfer_t x;
      x.cycle  = cycle;
      x.beat   = pipe_co_beat;
      x.line   = pipe_co_line;
      x.data   = pipe_co_data;
      x.poison = pipe_co_poison;
      co_beats.push_back(x);
    end
    if (rst_n && pipe_dat_valid) begin
      xfer_t x;
      x.cycle  = cycle;
      x.beat   = pipe_dat_beat;
      x.line   = '0;
      x.data   = pipe_dat_data;
      x.poison = pipe_dat_poison;
      dat_beats[pipe_dat_trk].push_back(x);
    end
    if (rst_n && $isunknown(
            {pipe_evt_valid, pipe_rsp_valid, pipe_res_valid, pipe_co_valid, pipe_dat_valid, pipe_tb_rd_en}
        ))
      fail("unknown valid on a pipeline output");
    if (rst_n && pipe_rsp_valid && $isunknown({pipe_rsp_status, pipe_rsp_data}))
      fail("unknown status or data on the core response port");
    for (int s = 0; s < 3; s++) begin
      if (rst_n && pipe_evt_valid[s]) begin
        automatic logic [7:0] code = pipe_evt_code[s*8+:8];
        stat_ev[code]++;
        if (!quiet_events && code != EV_STORE_OWNER)
          fail($sformatf("unexpected event %h at %h", code, pipe_evt_addr[s*48+:48]));
      end
    end
  end

  // The cif returns a slot some cycles after the core took the last beat.
  always @(posedge clk) begin
    logic [CORES-1:0] free;
    free = '0;
    if (!rst_n) begin
      free_due.delete();
      free_core.delete();
      for (int c = 0; c < CORES; c++) begin
        rsp_open[c] = 0;
        rsp_beats[c].delete();
      end
      results.delete();
      co_beats.delete();
      for (int t = 0; t < 8; t++) dat_beats[t].delete();
    end
    for (int i = free_due.size() - 1; i >= 0; i--) begin
      if (free_due[i] <= cycle && !free[free_core[i]]) begin
        free[free_core[i]] = 1'b1;
        rsp_open[free_core[i]]--;
        free_due.delete(i);
        free_core.delete(i);
      end
    end
    cif_rsp_free <= rst_n ? free : '0;
  end

  // The home keeps CO_CAP cast-out trackers; one frees with the second beat or a release.
  always @(posedge clk) begin
    int next;
    next = co_inflight + (pipe_co_alloc ? 1 : 0) - (pipe_co_release ? 1 : 0) -
           ((pipe_co_valid && pipe_co_beat) ? 1 : 0);
    if (next < 0 || next > CO_CAP) fail($sformatf("cast-out trackers reserved %0d", next));
    co_inflight  <= rst_n ? next : 0;
    home_co_free <= rst_n && (next < CO_CAP);
  end

  // Nothing is accepted while the directory sweep runs.
  always @(posedge clk) begin
    if (!dir_init_done && (pipe_new_ready || pipe_rep_ready || pipe_st_pop || pipe_io_ready || pipe_mnt_ready))
      fail("a pass was accepted before the directory sweep ended");
  end

  // PORT DRIVERS
  semaphore new_port = new(1);
  semaphore rep_port = new(1);
  semaphore st_port = new(1);
  semaphore io_port = new(1);
  semaphore mnt_port = new(1);

  task automatic wait_result(int key, int grant, output result_t r);
    int limit = cycle + 40;
    while (!results.exists(key) && cycle < limit) @(posedge clk);
    while (results.exists(key) && results[key].size() == 0 && cycle < limit) @(posedge clk);
    #1;
    if (!results.exists(key) || results[key].size() == 0) begin
      fail($sformatf("no result for owner %0d", key));
      r.code = 4'hf;
      return;
    end
    r = results[key].pop_front();
    if (r.cycle != grant + 4)
      fail($sformatf("result for owner %0d at cycle %0d, granted at %0d", key, r.cycle, grant));
  endtask

  task automatic pass_new(int trk, int cmd, int core, line_t line, output int grant);
    new_port.get(1);
    @(negedge clk);
    lfc_new_valid = 1'b1;
    lfc_new_trk   = 6'(trk);
    lfc_new_cmd   = 4'(cmd);
    lfc_new_core  = 4'(core);
    lfc_new_tag   = 6'(trk);
    lfc_new_line  = line;
    #1;
    while (!pipe_new_ready) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 lfc_new_valid = 1'b0;
    new_port.put(1);
  endtask

  task automatic pass_rep(int trk, int kind, int cmd, int core, line_t line, int way,
                          logic [CORES-1:0] xi_vec, logic xi_kind, logic poison, logic [2:0] status,
                          output int grant);
    rep_port.get(1);
    @(negedge clk);
    lfc_rep_valid = 1'b1;
    lfc_rep_trk = 6'(trk);
    lfc_rep_type = 4'(kind);
    lfc_rep_cmd = 4'(cmd);
    lfc_rep_core = 4'(core);
    lfc_rep_tag = 6'(trk);
    lfc_rep_line = line;
    lfc_rep_way = 4'(way);
    lfc_rep_xi_vec = xi_vec;
    lfc_rep_xi_kind = xi_kind;
    lfc_rep_poison = poison;
    lfc_rep_status = status;
    #1;
    while (!pipe_rep_ready) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 lfc_rep_valid = 1'b0;
    rep_port.put(1);
  endtask

  task automatic pass_store(int core, int cmd, int tag, line_t line, logic half, logic [31:0] mask,
                            logic [255:0] data, output int grant);
    st_port.get(1);
    @(negedge clk);
    cif_st_valid = 1'b1;
    cif_st_core  = 4'(core);
    cif_st_cmd   = 4'(cmd);
    cif_st_tag   = 6'(tag);
    cif_st_line  = line;
    cif_st_half  = half;
    cif_st_mask  = mask;
    cif_st_data  = data;
    #1;
    while (!pipe_st_pop) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 cif_st_valid = 1'b0;
    st_port.put(1);
  endtask

  task automatic pass_io(int trk, int kind, line_t line, logic [CORES-1:0] xi_vec,
                         output int grant);
    pass_io_merge(trk, kind, line, xi_vec, 1'b0, 0, grant);
  endtask

  task automatic pass_io_merge(int trk, int kind, line_t line, logic [CORES-1:0] xi_vec,
                               bit merge, int way, output int grant);
    io_port.get(1);
    @(negedge clk);
    io_pass_valid = 1'b1;
    io_pass_trk = 3'(trk);
    io_pass_type = 4'(kind);
    io_pass_line = line;
    io_pass_xi_vec = xi_vec;
    io_pass_merge = merge;
    io_pass_way = 4'(way);
    #1;
    while (!pipe_io_ready) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 io_pass_valid = 1'b0;
    io_port.put(1);
  endtask

  task automatic pass_mnt(int kind, line_t line, int way, output int grant);
    mnt_port.get(1);
    @(negedge clk);
    tb_mnt_valid = 1'b1;
    tb_mnt_type  = 4'(kind);
    tb_mnt_line  = line;
    tb_mnt_way   = 4'(way);
    #1;
    while (!pipe_mnt_ready) begin
      @(negedge clk);
      #1;
    end
    grant = cycle;
    @(posedge clk);
    #1 tb_mnt_valid = 1'b0;
    mnt_port.put(1);
  endtask

  // RESPONSE CHECKS
  task automatic take_rsp(int core, int tag, int due, output beat_t b);
    int limit = cycle + 30;
    int found;
    forever begin
      found = -1;
      for (int i = 0; i < rsp_beats[core].size(); i++)
      if (rsp_beats[core][i].tag == tag && found < 0) found = i;
      if (found >= 0 || cycle > limit) break;
      @(posedge clk);
      #1;
    end
    if (found < 0) begin
      fail($sformatf("no response beat for core %0d tag %0d", core, tag));
      b.cycle = -1;
      return;
    end
    b = rsp_beats[core][found];
    rsp_beats[core].delete(found);
    if (b.cycle != due)
      fail($sformatf("core %0d tag %0d beat at cycle %0d, expected %0d", core, tag, b.cycle, due));
  endtask

  task automatic check_line_rsp(int core, int tag, int grant, logic [2:0] status, data_t data,
                                logic [1:0] poison, line_t line);
    beat_t b0;
    beat_t b1;
    logic [2:0] want = (poison != 0) ? ST_POISON : status;
    logic [2:0] want0 = poison[0] ? ST_POISON : status;
    take_rsp(core, tag, grant + 6, b0);
    take_rsp(core, tag, grant + 7, b1);
    if (b0.cycle < 0 || b1.cycle < 0) return;
    checks++;
    if (b0.beat !== 1'b0 || b0.last !== 1'b0 || b1.beat !== 1'b1 || b1.last !== 1'b1)
      fail($sformatf("core %0d tag %0d beat numbering wrong", core, tag));
    if (b1.status !== want)
      fail($sformatf("core %0d tag %0d final status %0d, expected %0d", core, tag, b1.status, want
           ));
    if (b0.line !== line)
      fail($sformatf("core %0d tag %0d response line %h expected %h", core, tag, b0.line, line));
    if (b0.status !== want0)
      fail($sformatf("core %0d tag %0d first status %0d, expected %0d", core, tag, b0.status, want0
           ));
    if (!poison[0])
      expect_eq($sformatf("core %0d beat 0 of %h", core, line), 512'(b0.data), 512'(data[255:0]));
    if (!poison[1])
      expect_eq($sformatf("core %0d beat 1 of %h", core, line), 512'(b1.data), 512'(data[511:256]));
  endtask

  task automatic check_one_rsp(int core, int tag, int due, logic [2:0] status);
    beat_t b;
    take_rsp(core, tag, due, b);
    if (b.cycle < 0) return;
    checks++;
    if (b.status !== status || b.last !== 1'b1 || b.beat !== 1'b0)
      fail($sformatf(
           "core %0d tag %0d one-beat status %0d last %0b, expected %0d",
           core,
           tag,
           b.status,
           b.last,
           status
           ));
  endtask

  task automatic check_entry(string what, result_t r, line_t line);
    entry_t e = lines[line];
    checks++;
    if (r.state !== e.state || r.vec !== e.vec)
      fail($sformatf(
           "%s %h: state %0d vec %b, model %0d vec %b", what, line, r.state, r.vec, e.state, e.vec
           ));
  endtask

  // OPERATIONS
  // Each operation runs as one tracker would: the passes, the XI acknowledgments, the fill.
  bit strict_victim;

  task automatic op_fetch(int trk, int core, int cmd, line_t line, bit poison_fill);
    result_t r;
    outcome_t o;
    int grant;
    int set = set_of(line);
    bit first = 1;
    bit finish = 0;
    logic [CORES-1:0] xi_vec = '0;
    logic xi_kind = 1'b0;
    bit retry;
    set_act(trk, 1, line, core);
    forever begin
      if (first) pass_new(trk, cmd, core, line, grant);
      else if (finish) pass_rep(trk, PT_FINISH, cmd, core, line, 0, xi_vec, xi_kind, 0, 0, grant);
      else pass_rep(trk, PT_FETCH, cmd, core, line, 0, '0, 0, 0, 0, grant);
      wait_result((first ? PC_NEW : PC_REPASS) * 64 + trk, grant, r);
      if (r.code == 4'hf) break;
      if (r.code == RC_CONFLICT && protected_by_other(line, trk)) begin
        stat_conflict++;
        repeat ($urandom_range(2, 8)) @(posedge clk);
        first = 0;
        continue;
      end
      if (!lines.exists(line)) begin
        if (finish) fail($sformatf("line %h vanished before its finish pass", line));
        op_miss(trk, core, cmd, line, r, poison_fill, retry);
        if (!retry) break;
        repeat ($urandom_range(2, 8)) @(posedge clk);
        first = 0;
        continue;
      end
      o = model_fetch(lines[line].state, lines[line].vec, core, cmd, finish, xi_vec, xi_kind);
      if (r.code == RC_HOLD && first) begin
        stat_hold_retry++;
        if (finish) lines[line].vec = o.vec;
        first = 0;
        continue;
      end
      checks++;
      if (r.code !== o.code) begin
        fail($sformatf(
             "fetch cmd %0d core %0d line %h state %0d vec %b: code %0d, model %0d",
             cmd,
             core,
             line,
             lines[line].state,
             lines[line].vec,
             r.code,
             o.code
             ));
        break;
      end
      if (r.way !== 4'(lines[line].way))
        fail($sformatf("line %h found in way %0d, model way %0d", line, r.way, lines[line].way));
      lines[line].state = o.state;
      lines[line].vec   = o.vec;
      if (o.code == RC_XI) begin
        checks++;
        if (r.xi_vec !== o.xi_vec || r.xi_kind !== o.xi_kind)
          fail($sformatf(
               "line %h XI vec %b kind %0d, model %b kind %0d",
               line,
               r.xi_vec,
               r.xi_kind,
               o.xi_vec,
               o.xi_kind
               ));
        set_pin(trk, 1, lines[line].way);
        xi_vec  = r.xi_vec;
        xi_kind = r.xi_kind;
        repeat ($urandom_range(1, 6)) @(posedge clk);
        first  = 0;
        finish = 1;
        continue;
      end
      if (o.code == RC_GRANT) begin
        plru_touch(set, lines[line].way);
        check_entry("grant", r, line);
        check_line_rsp(core, trk, grant, o.status, lines[line].data, lines[line].poison, line);
      end else if (o.code == RC_DONE) begin
        check_one_rsp(core, trk, grant + 6, ST_DONE);
      end
      break;
    end
    set_pin(trk, 0, 0);
    set_act(trk, 0, 0);
  endtask

  task automatic op_miss(int trk, int core, int cmd, line_t line, result_t r, bit poison_fill,
                         output bit retry);
    int set = set_of(line);
    int way;
    int grant;
    result_t f;
    data_t fill;
    bit vic_ch;
    line_t vic;
    checks++;
    retry = 0;
    if (r.code == RC_NO_WAY) begin
      bit any = 0;
      for (int w = 0; w < WAYS; w++) if (!way_deleted[set][w] && !ras_rsv_ways[w] && !pinned(set, w, trk)) any = 1;
      // pins of other trackers may have gone since the compare
      if (any && strict_victim) fail($sformatf("no way for %h though set %0d has one", line, set));
      retry = !strict_victim;
      return;
    end
    if (r.code !== RC_MISS) begin
      fail($sformatf("line %h absent from the model but code %0d", line, r.code));
      return;
    end
    way = r.vic_way;
    if (way >= WAYS || way_deleted[set][way] || ras_rsv_ways[way] || pinned(set, way, trk))
      fail($sformatf("victim way %0d of set %0d is not available", way, set));
    if (strict_victim) begin
      int inv = -1;
      bit [WAYS-1:0] avail;
      for (int w = WAYS - 1; w >= 0; w--) begin
        avail[w] = !way_deleted[set][w] && !ras_rsv_ways[w] && !pinned(set, w, trk);
        if (!way_used[set][w] && avail[w]) inv = w;
      end
      if (inv >= 0 && inv != way)
        fail($sformatf("victim way %0d of set %0d, lowest invalid way is %0d", way, set, inv));
      if (inv < 0 && plru_victim(set, avail) != way)
        fail($sformatf(
             "victim way %0d of set %0d, pseudo-LRU names %0d", way, set, plru_victim(set, avail)));
    end else if (way_used[set][way]) begin
      bit inv = 0;
      for (int w = 0; w < WAYS; w++)
      if (!way_used[set][w] && !way_deleted[set][w] && !ras_rsv_ways[w] && !pinned(set, w, trk)) inv = 1;
      if (inv)
        fail($sformatf("valid victim in way %0d of set %0d while an invalid way is free", way, set
             ));
    end
    if (r.vic_valid !== way_used[set][way])
      fail($sformatf("victim valid %0b for way %0d of set %0d", r.vic_valid, way, set));
    vic_ch = 0;
    if (way_used[set][way]) begin
      vic = way_line[set][way];
      if (r.vic_line !== vic) fail($sformatf("victim line %h, model %h", r.vic_line, vic));
      if (r.vic_state !== lines[vic].state || r.vic_vec !== lines[vic].vec)
        fail($sformatf(
             "victim %h state %0d vec %b, model %0d %b",
             vic,
             r.vic_state,
             r.vic_vec,
             lines[vic].state,
             lines[vic].vec
             ));
    end
    set_vic(trk, way_used[set][way], way_used[set][way] ? way_line[set][way] : '0);
    set_pin(trk, 1, way);

    // the victim's cores are invalidated at once; the fill then replaces it
    fill = mem_data(line);
    tbuf_data[PC_REPASS][trk][0] = fill[255:0];
    tbuf_data[PC_REPASS][trk][1] = fill[511:256];
    tbuf_poison[PC_REPASS][trk] = 0;
    repeat ($urandom_range(2, 10)) @(posedge clk);
    pass_rep(trk, PT_FILL, cmd, core, line, way, '0, 0, poison_fill, 0, grant);
    wait_result(PC_REPASS * 64 + trk, grant, f);
    // stores of the owner may still have changed the victim up to the fill
    if (way_used[set][way]) begin
      vic = way_line[set][way];
      vic_ch = st_ch(lines[vic].state);
    end
    checks++;
    if (f.code !== RC_FILLED) begin
      fail($sformatf("fill of %h into way %0d: code %0d", line, way, f.code));
      set_pin(trk, 0, 0);
      set_vic(trk, 0, 0);
      return;
    end
    if (way_used[set][way]) begin
      if (vic_ch) begin
        stat_victim_ch++;
        check_castout(grant, vic, lines[vic].data, lines[vic].poison);
        memory[vic] = lines[vic].data;
        mem_poison[vic] = lines[vic].poison;
      end else if (lines[vic].poison == 0) begin
        expect_eq($sformatf("clean victim %h against memory", vic), lines[vic].data, mem_data(vic));
      end
      lines.delete(vic);
    end
    lines[line].way = way;
    lines[line].data = fill;
    lines[line].poison = {2{poison_fill}};
    plru_touch(set, way);
    way_line[set][way] = line;
    way_used[set][way] = 1;
    case (cmd)
      CMD_FETCH_EX: begin
        lines[line].state = DS_IM_CX;
        lines[line].vec   = CORES'(1) << core;
      end
      CMD_PREFETCH: begin
        lines[line].state = DS_IM_EX;
        lines[line].vec   = '0;
      end
      default: begin
        lines[line].state = DS_IM_RO;
        lines[line].vec   = CORES'(1) << core;
      end
    endcase
    check_entry("fill", f, line);
    if (cmd == CMD_PREFETCH) check_one_rsp(core, trk, grant + 6, ST_DONE);
    else
      check_line_rsp(core, trk, grant, cmd == CMD_FETCH_EX ? ST_GRANT_EX : ST_GRANT_RO, fill,
                     {2{poison_fill}}, line);
    set_pin(trk, 0, 0);
    set_vic(trk, 0, 0);
  endtask

  function automatic bit protected_by_other(line_t line, int self);
    if (protect_end.exists(line) && protect_owner[line] != self && protect_end[line] >= cycle - 6)
      return 1;
    for (int t = 0; t < LFC_TRK; t++) begin
      if (t != self && lfc_act_valid[t] && lfc_act_line[t*42+:42] == line) return 1;
      if (t != self && lfc_vic_valid[t] && lfc_vic_line[t*42+:42] == line) return 1;
    end
    for (int t = 0; t < IO_TRK; t++) if (io_vic_valid[t] && io_vic_line[t*42+:42] == line) return 1;
    return 0;
  endfunction

  function automatic bit pinned(int set, int way, int self);
    for (int t = 0; t < LFC_TRK; t++)
    if (t != self && lfc_pin_valid[t] && set_of(
            lfc_act_line[t*42+:42]
        ) == set && lfc_pin_way[t*4+:4] == way)
      return 1;
    for (int t = 0; t < IO_TRK; t++)
    if (io_pin_valid[t] && set_of(io_act_line[t*42+:42]) == set && io_pin_way[t*4+:4] == way) return 1;
    return 0;
  endfunction

  task automatic check_castout(int grant, line_t vic, data_t data, logic [1:0] poison);
    int limit = cycle + 20;
    int found = -1;
    while (cycle < limit) begin
      for (int i = 0; i + 1 < co_beats.size(); i++)
      if (co_beats[i].line == vic && found < 0) found = i;
      if (found >= 0) break;
      @(posedge clk);
      #1;
    end
    if (found < 0) begin
      fail($sformatf("cast-out of %h missing", vic));
      return;
    end
    begin
      xfer_t b0 = co_beats[found];
      xfer_t b1 = co_beats[found+1];
      co_beats.delete(found + 1);
      co_beats.delete(found);
      checks++;
      if (b0.cycle != grant + 6 || b1.cycle != grant + 7 || b0.beat || !b1.beat || b0.line !== vic)
        fail($sformatf("cast-out of %h beats at %0d,%0d line %h", vic, b0.cycle, b1.cycle, b0.line
             ));
      if (b0.poison !== poison[0] || b1.poison !== poison[1])
        fail($sformatf("cast-out of %h poison %b%b, model %b", vic, b1.poison, b0.poison, poison));
      if (!poison[0])
        expect_eq($sformatf("cast-out %h beat 0", vic), 512'(b0.data), 512'(data[255:0]));
      if (!poison[1])
        expect_eq($sformatf("cast-out %h beat 1", vic), 512'(b1.data), 512'(data[511:256]));
    end
  endtask

  task automatic op_store(int core, int kind, line_t line, logic half, logic [31:0] mask,
                          logic [255:0] data);
    int grant;
    result_t r;
    int tag = 32 + core;
    int cmd = kind == PT_STORE ? CMD_STORE : kind == PT_DEMOTE ? CMD_DEMOTE : CMD_UNTOUCH;
    bit hit;
    logic [CORES-1:0] me = CORES'(1) << core;
    bit owner;
    logic [2:0] status = ST_DONE;
    bit own_fetch = own_fetch_active(core, line);
    pass_store(core, cmd, tag, line, half, mask, data, grant);
    wait_result(PC_STORE * 64 + 0, grant, r);
    // the line may have been replaced by another tracker's fill while the store waited
    hit   = lines.exists(line);
    owner = hit && st_cx(lines[line].state) && (lines[line].vec & me) != 0;
    checks++;
    case (kind)
      PT_STORE: begin
        // the owner of a line locked for a DMA write still stores until it takes the XI
        if (owner || (hit && lines[line].state == DS_IOLOCK && (lines[line].vec & me) != 0)) begin
          for (int i = 0; i < 32; i++)
          if (mask[i]) lines[line].data[half*256+i*8+:8] = data[i*8+:8];
          if (owner) lines[line].state = DS_IM_CX_LC;
          if (r.code !== RC_DONE)
            fail($sformatf("store by owner %0d to %h: code %0d", core, line, r.code));
        end else begin
          status = ST_ERROR;
          if (r.code !== RC_ILLEGAL)
            fail($sformatf("store by non-owner %0d to %h: code %0d", core, line, r.code));
        end
      end
      PT_DEMOTE: begin
        // a DEMOTE that meets the core's own fetch of the line leaves the line alone
        if (owner && !own_fetch) lines[line].state = st_ch(lines[line].state) ? DS_IM_RO_CH : DS_IM_RO;
        if (r.code !== RC_DONE) fail($sformatf("demote %h: code %0d", line, r.code));
      end
      default: begin
        // an UNTOUCH that meets the core's own fetch of the line leaves the line alone
        if (hit && !own_fetch && (lines[line].vec & me) != 0) begin
          lines[line].vec = lines[line].vec & ~me;
          if (owner) lines[line].state = st_ch(lines[line].state) ? DS_IM_EX_CH : DS_IM_EX;
        end
        if (r.code !== RC_DONE) fail($sformatf("untouch %h: code %0d", line, r.code));
      end
    endcase
    if (hit) check_entry("store class", r, line);
    check_one_rsp(core, tag, grant + 8, status);
  endtask

  task automatic op_io_read(int trk, line_t line);
    int grant;
    result_t r;
    forever begin
      pass_io(trk, PT_IO_READ, line, '0, grant);
      wait_result(PC_IO * 64 + trk, grant, r);
      if (r.code != RC_CONFLICT || !protected_by_other(line, -1)) break;
      stat_conflict++;
      repeat ($urandom_range(2, 8)) @(posedge clk);
    end
    checks++;
    if (!lines.exists(line)) begin
      if (r.code !== RC_MISS || r.vic_valid)
        fail($sformatf("I/O read miss %h: code %0d", line, r.code));
      return;
    end
    if (r.code !== RC_DONE) begin
      fail($sformatf("I/O read hit %h: code %0d", line, r.code));
      return;
    end
    begin
      int limit = cycle + 10;
      while (dat_beats[trk].size() < 2 && cycle < limit) @(posedge clk);
      #1;
      if (dat_beats[trk].size() < 2) fail($sformatf("I/O read data of %h missing", line));
      else begin
        xfer_t b0 = dat_beats[trk].pop_front();
        xfer_t b1 = dat_beats[trk].pop_front();
        if (b0.cycle != grant + 6 || b1.cycle != grant + 7) fail("I/O read beats late");
        if (b0.poison !== lines[line].poison[0] || b1.poison !== lines[line].poison[1])
          fail(
              $sformatf(
              "I/O read of %h poison %b%b, model %b", line, b1.poison, b0.poison, lines[line].poison
              ));
        if (!lines[line].poison[0])
          expect_eq("I/O read beat 0", 512'(b0.data), 512'(lines[line].data[255:0]));
        if (!lines[line].poison[1])
          expect_eq("I/O read beat 1", 512'(b1.data), 512'(lines[line].data[511:256]));
      end
    end
  endtask

  // A DMA write with the given strobes. A write with holes merges into a hit and allocates on
  // a miss. Copies are invalidated first under IOLOCK.
  int stat_io_merge;
  int stat_io_alloc;

  function automatic data_t merge_line(data_t old, logic [63:0] strb, data_t value);
    for (int y = 0; y < 64; y++) if (strb[y]) old[y*8+:8] = value[y*8+:8];
    return old;
  endfunction

  task automatic op_io_write(int trk, line_t line);
    logic [63:0] strb = '1;
    if ($urandom_range(0, 1)) begin
      strb = {$urandom(), $urandom()};
      strb[$urandom_range(0, 63)] = 1'b0;
    end
    op_io_write_strb(trk, line, strb);
  endtask

  task automatic op_io_write_strb(int trk, line_t line, logic [63:0] strb);
    int grant;
    result_t r;
    data_t value;
    bit finish = 0;
    bit merge = (strb != '1);
    logic [CORES-1:0] xi_vec = '0;
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
    tbuf_data[PC_IO][trk][0] = value[255:0];
    tbuf_data[PC_IO][trk][1] = value[511:256];
    tbuf_strb[PC_IO][trk][0] = strb[31:0];
    tbuf_strb[PC_IO][trk][1] = strb[63:32];
    tbuf_poison[PC_IO][trk] = 0;
    io_act_valid[trk] = 1'b1;
    io_act_line[trk*42+:42] = line;
    forever begin
      pass_io_merge(trk, finish ? PT_FINISH : PT_IO_WRITE, line, xi_vec, merge, 0, grant);
      wait_result(PC_IO * 64 + trk, grant, r);
      if (r.code == RC_CONFLICT && protected_by_other(line, -1)) begin
        stat_conflict++;
        repeat ($urandom_range(2, 8)) @(posedge clk);
        continue;
      end
      checks++;
      if (!lines.exists(line)) begin
        bit retry;
        if (finish) fail($sformatf("line %h vanished under IOLOCK", line));
        if (!merge) begin
          if (r.code !== RC_MISS || r.vic_valid) fail($sformatf("I/O write miss %h: code %0d", line, r.code));
          memory[line] = value;
          mem_poison[line] = 2'b00;
          break;
        end
        op_io_alloc(trk, line, strb, value, r, retry);
        if (!retry) break;
        repeat ($urandom_range(2, 8)) @(posedge clk);
        continue;
      end
      if (finish) lines[line].vec = lines[line].vec & ~xi_vec;
      if (FABRIC != 0 && st_mc(lines[line].state)) begin
        if (r.code !== RC_FABRIC)
          fail($sformatf("I/O write to multicopy %h: code %0d", line, r.code));
        break;
      end
      if (lines[line].vec != 0) begin
        if (r.code !== RC_XI || r.xi_vec !== lines[line].vec)
          fail(
              $sformatf(
              "I/O write %h with copies %b: code %0d xi %b", line, lines[line].vec, r.code, r.xi_vec
              ));
        // only an exclusive owner keeps its bit under the lock
        if (!st_cx(lines[line].state)) lines[line].vec = '0;
        lines[line].state = DS_IOLOCK;
        check_entry("I/O write lock", r, line);
        xi_vec = r.xi_vec;
        finish = 1;
        repeat ($urandom_range(1, 5)) @(posedge clk);
        continue;
      end
      if (r.code !== RC_DONE) fail($sformatf("I/O write %h: code %0d", line, r.code));
      lines[line].state = DS_IM_EX_CH;
      lines[line].vec = '0;
      if (merge) begin
        int limit = cycle + 10;
        stat_io_merge++;
        lines[line].data = merge_line(lines[line].data, strb, value);
        // the array beats report their poison on the tracker data port, and keep it
        while (dat_beats[trk].size() < 2 && cycle < limit) @(posedge clk);
        #1;
        if (dat_beats[trk].size() < 2) begin
          fail($sformatf("poison report of the merge into %h missing", line));
        end else begin
          xfer_t b0 = dat_beats[trk].pop_front();
          xfer_t b1 = dat_beats[trk].pop_front();
          checks++;
          if (b0.cycle != grant + 6 || b1.cycle != grant + 7 || b0.beat || !b1.beat)
            fail($sformatf("merge into %h reported at %0d,%0d", line, b0.cycle, b1.cycle));
          if ({b1.poison, b0.poison} !== lines[line].poison)
            fail($sformatf("merge into %h poison %b%b, model %b", line, b1.poison, b0.poison, lines[line].poison));
        end
      end else begin
        lines[line].data = value;
        lines[line].poison = 2'b00;
      end
      check_entry("I/O write", r, line);
      // the buffer is read at P5 and P6, so it is kept until the write has left
      repeat (3) @(posedge clk);
      break;
    end
    io_act_valid[trk] = 1'b0;
  endtask

  // A write with strobe holes that missed: the victim is chosen as for a fetch, the line is
  // merged over memory in the tracker buffer and installed IM_EX_CH.
  task automatic op_io_alloc(int trk, line_t line, logic [63:0] strb, data_t value, result_t r,
                             output bit retry);
    int set = set_of(line);
    int way;
    int grant;
    result_t f;
    data_t fill;
    bit vic_ch;
    line_t vic;
    retry = 0;
    if (r.code == RC_NO_WAY) begin
      retry = 1;
      return;
    end
    if (r.code !== RC_MISS) begin
      fail($sformatf("I/O write of %h absent from the model but code %0d", line, r.code));
      return;
    end
    way = r.vic_way;
    if (r.way !== r.vic_way) fail($sformatf("I/O miss way %0d victim way %0d", r.way, r.vic_way));
    if (way >= WAYS || way_deleted[set][way] || pinned(set, way, -1))
      fail($sformatf("I/O victim way %0d of set %0d is not available", way, set));
    if (r.vic_valid !== way_used[set][way])
      fail($sformatf("I/O victim valid %0b for way %0d of set %0d", r.vic_valid, way, set));
    if (way_used[set][way]) begin
      vic = way_line[set][way];
      if (r.vic_line !== vic) fail($sformatf("I/O victim line %h, model %h", r.vic_line, vic));
      if (r.vic_state !== lines[vic].state || r.vic_vec !== lines[vic].vec)
        fail($sformatf("I/O victim %h state %0d vec %b, model %0d %b", vic, r.vic_state, r.vic_vec,
                       lines[vic].state, lines[vic].vec));
      io_vic_valid[trk] = 1'b1;
      io_vic_line[trk*42+:42] = vic;
    end
    if (strict_victim) begin
      int inv = -1;
      bit [WAYS-1:0] avail;
      for (int w = WAYS - 1; w >= 0; w--) begin
        avail[w] = !way_deleted[set][w] && !ras_rsv_ways[w] && !pinned(set, w, -1);
        if (!way_used[set][w] && avail[w]) inv = w;
      end
      if (inv >= 0 && inv != way)
        fail($sformatf("I/O victim way %0d of set %0d, lowest invalid way is %0d", way, set, inv));
      if (inv < 0 && plru_victim(set, avail) != way)
        fail($sformatf("I/O victim way %0d of set %0d, pseudo-LRU names %0d", way, set,
                       plru_victim(set, avail)));
    end
    io_pin_valid[trk] = 1'b1;
    io_pin_way[trk*4+:4] = 4'(way);
    stat_io_alloc++;

    fill = merge_line(mem_data(line), strb, value);
    tbuf_data[PC_IO][trk][0] = fill[255:0];
    tbuf_data[PC_IO][trk][1] = fill[511:256];
    tbuf_poison[PC_IO][trk] = mem_poison.exists(line) && mem_poison[line] != 0;
    repeat ($urandom_range(2, 10)) @(posedge clk);
    pass_io_merge(trk, PT_FILL, line, '0, 1'b1, way, grant);
    wait_result(PC_IO * 64 + trk, grant, f);
    checks++;
    vic_ch = way_used[set][way] && st_ch(lines[way_line[set][way]].state);
    if (f.code !== RC_FILLED) begin
      fail($sformatf("I/O fill of %h into way %0d: code %0d", line, way, f.code));
    end else begin
      if (way_used[set][way]) begin
        vic = way_line[set][way];
        if (vic_ch) begin
          stat_victim_ch++;
          check_castout(grant, vic, lines[vic].data, lines[vic].poison);
          memory[vic] = lines[vic].data;
          mem_poison[vic] = lines[vic].poison;
        end
        lines.delete(vic);
      end
      lines[line].way = way;
      lines[line].data = fill;
      lines[line].poison = {2{tbuf_poison[PC_IO][trk]}};
      lines[line].state = DS_IM_EX_CH;
      lines[line].vec = '0;
      plru_touch(set, way);
      way_line[set][way] = line;
      way_used[set][way] = 1;
      check_entry("I/O fill", f, line);
      repeat (3) @(posedge clk);
    end
    io_pin_valid[trk] = 1'b0;
    if (io_vic_valid[trk]) begin
      protect_end[io_vic_line[trk*42+:42]] = cycle;
      protect_owner[io_vic_line[trk*42+:42]] = -2;
    end
    io_vic_valid[trk] = 1'b0;
  endtask

  // An answer from the tracker buffer with no directory change.
  task automatic op_respond(int trk, int core, logic [2:0] status);
    int grant;
    result_t r;
    data_t value;
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
    tbuf_data[PC_REPASS][trk][0] = value[255:0];
    tbuf_data[PC_REPASS][trk][1] = value[511:256];
    tbuf_poison[PC_REPASS][trk]  = 0;
    pass_rep(trk, PT_RESPOND, CMD_FETCH_RO, core, make_line(999, 0), 0, '0, 0, 0, status, grant);
    wait_result(PC_REPASS * 64 + trk, grant, r);
    checks++;
    if (r.code !== RC_DONE) fail($sformatf("respond pass: code %0d", r.code));
    if (status == ST_GRANT_RO || status == ST_GRANT_EX || status == ST_POISON)
      check_line_rsp(core, trk, grant, status, value, 2'b00, make_line(999, 0));
    else check_one_rsp(core, trk, grant + 6, status);
  endtask

  // SEQUENTIAL RANDOM TRAFFIC WITH EVICTIONS
  task automatic random_op(int trk, line_t pool[$], bit allow_poison);
    line_t line = pool[$urandom_range(0, pool.size()-1)];
    int core = $urandom_range(0, CORES - 1);
    int pick = $urandom_range(0, 99);
    logic [255:0] data;
    for (int w = 0; w < 8; w++) data[w*32+:32] = $urandom();
    if (pick < 20)
      op_fetch(trk, core, CMD_FETCH_RO, line, allow_poison && $urandom_range(0, 40) == 0);
    else if (pick < 38) op_fetch(trk, core, CMD_FETCH_EX, line, 0);
    else if (pick < 48) op_fetch(trk, core, CMD_FETCH_CEX, line, 0);
    else if (pick < 53) op_fetch(trk, core, CMD_PREFETCH, line, 0);
    else if (pick < 78) begin
      // stores mostly from the owner
      if (lines.exists(line) && st_cx(lines[line].state) && $urandom_range(0, 5) != 0)
        for (int c = 0; c < CORES; c++) if (lines[line].vec[c]) core = c;
      op_store(core, PT_STORE, line, 1'($urandom()), $urandom(), data);
    end else if (pick < 84) op_store(core, PT_DEMOTE, line, 0, '0, '0);
    else if (pick < 90) op_store(core, PT_UNTOUCH, line, 0, '0, '0);
    else if (pick < 95) op_io_read(0, line);
    else op_io_write(1, line);
  endtask

  // CONCURRENT AGENTS ON DISJOINT LINES
  // Sets 0 and 8, and 1 and 9, share a data bank and a directory bank.
  function automatic int shared_bank_set(int index);
    int sets[4] = '{0, SETS / 2, 1, SETS / 2 + 1};
    return sets[index%4];
  endfunction
  int agents_done;

  task automatic agent(int id, line_t pool[$], int ops);
    for (int n = 0; n < ops; n++) begin
      line_t line = pool[$urandom_range(0, pool.size()-1)];
      int core = $urandom_range(0, CORES - 1);
      int pick = $urandom_range(0, 99);
      logic [255:0] data;
      for (int w = 0; w < 8; w++) data[w*32+:32] = $urandom();
      if (pick < 25) op_fetch(id, core, CMD_FETCH_RO, line, 0);
      else if (pick < 45) op_fetch(id, core, CMD_FETCH_EX, line, 0);
      else if (pick < 55) op_fetch(id, core, CMD_FETCH_CEX, line, 0);
      else if (pick < 85) begin
        if (lines.exists(line) && st_cx(lines[line].state))
          for (int c = 0; c < CORES; c++) if (lines[line].vec[c]) core = c;
        op_store_agent(id, core, PT_STORE, line, 1'($urandom()), $urandom(), data);
      end else if (pick < 88) op_store_agent(id, core, PT_DEMOTE, line, 0, '0, '0);
      else if (pick < 91) op_store_agent(id, core, PT_UNTOUCH, line, 0, '0, '0);
      else if (pick < 93) op_respond(id, core, $urandom_range(0, 1) ? ST_GRANT_EX : ST_DROPPED);
      else if (id < 4 && pick < 97) op_io_read(id, line);
      else if (id < 4) op_io_write(id, line);
      else op_fetch(id, core, CMD_PREFETCH, line, 0);
    end
    agents_done++;
  endtask

  // Store-class results all come back on owner 0 of the class, so agents take them in order.
  semaphore store_result = new(1);

  task automatic op_store_agent(int id, int core, int kind, line_t line, logic half,
                                logic [31:0] mask, logic [255:0] data);
    store_result.get(1);
    op_store(core, kind, line, half, mask, data);
    store_result.put(1);
  endtask

  // ERROR INJECTION THROUGH THE ARRAY MODELS
  localparam int DIR_BANKS = (SETS >= 4) ? 4 : SETS;
  localparam int DATA_BANKS = (SETS >= 8) ? 8 : SETS;
  localparam int INFO_W = 42 - SET_BITS + 4 + CORES;
  localparam int ENTRY_W = INFO_W + 8;

  task automatic flip_dir(line_t line, int bit_a, int bit_b);
    int set = set_of(line);
    int way = lines[line].way;
    int row = set / DIR_BANKS;
    case (set % DIR_BANKS)
      0: begin
        u_dut.u_dir.g_bank[0].u_ram.g_flop.mem[row][way*ENTRY_W+bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_dir.g_bank[0].u_ram.g_flop.mem[row][way*ENTRY_W+bit_b] ^= 1'b1;
      end
      1: begin
        u_dut.u_dir.g_bank[1].u_ram.g_flop.mem[row][way*ENTRY_W+bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_dir.g_bank[1].u_ram.g_flop.mem[row][way*ENTRY_W+bit_b] ^= 1'b1;
      end
      2: begin
        u_dut.u_dir.g_bank[2].u_ram.g_flop.mem[row][way*ENTRY_W+bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_dir.g_bank[2].u_ram.g_flop.mem[row][way*ENTRY_W+bit_b] ^= 1'b1;
      end
      default: begin
        u_dut.u_dir.g_bank[3].u_ram.g_flop.mem[row][way*ENTRY_W+bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_dir.g_bank[3].u_ram.g_flop.mem[row][way*ENTRY_W+bit_b] ^= 1'b1;
      end
    endcase
  endtask

  // Backdoor write of a resident line's directory entry with good check bits.
  logic [INFO_W-1:0] enc_info;
  wire [7:0] enc_check;

  bl2_secded_enc #(
      .DATA_W(INFO_W)
  ) u_enc (
      .data (enc_info),
      .check(enc_check)
  );

  task automatic set_entry(line_t line, logic [3:0] state, logic [CORES-1:0] vec);
    int set = set_of(line);
    int way = lines[line].way;
    int row = set / DIR_BANKS;
    logic [ENTRY_W-1:0] entry;
    enc_info = {line[41:SET_BITS], state, vec};
    #1;
    entry = {enc_check, enc_info};
    case (set % DIR_BANKS)
      0: u_dut.u_dir.g_bank[0].u_ram.g_flop.mem[row][way*ENTRY_W+:ENTRY_W] = entry;
      1: u_dut.u_dir.g_bank[1].u_ram.g_flop.mem[row][way*ENTRY_W+:ENTRY_W] = entry;
      2: u_dut.u_dir.g_bank[2].u_ram.g_flop.mem[row][way*ENTRY_W+:ENTRY_W] = entry;
      default: u_dut.u_dir.g_bank[3].u_ram.g_flop.mem[row][way*ENTRY_W+:ENTRY_W] = entry;
    endcase
    lines[line].state = state;
    lines[line].vec   = vec;
  endtask

  task automatic flip_data(line_t line, int beat, int bit_a, int bit_b);
    int set = set_of(line);
    int row = ((set / DATA_BANKS) * WAYS + lines[line].way) * 2 + beat;
    case (set % DATA_BANKS)
      0: begin
        u_dut.u_data.g_bank[0].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[0].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      1: begin
        u_dut.u_data.g_bank[1].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[1].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      2: begin
        u_dut.u_data.g_bank[2].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[2].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      3: begin
        u_dut.u_data.g_bank[3].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[3].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      4: begin
        u_dut.u_data.g_bank[4].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[4].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      5: begin
        u_dut.u_data.g_bank[5].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[5].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      6: begin
        u_dut.u_data.g_bank[6].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[6].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
      default: begin
        u_dut.u_data.g_bank[7].u_ram.g_flop.mem[row][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_data.g_bank[7].u_ram.g_flop.mem[row][bit_b] ^= 1'b1;
      end
    endcase
  endtask

  // Every driven port goes idle and every semaphore is made anew after a reset in traffic.
  task automatic idle_ports();
    lfc_new_valid = 1'b0;
    lfc_rep_valid = 1'b0;
    cif_st_valid = 1'b0;
    io_pass_valid = 1'b0;
    io_pass_win = 1'b0;
    tb_mnt_valid = 1'b0;
    del_start = 1'b0;
    rsv_start = 1'b0;
    lfc_act_valid = '0;
    lfc_vic_valid = '0;
    lfc_pin_valid = '0;
    io_act_valid = '0;
    io_pin_valid = '0;
    new_port = new(1);
    rep_port = new(1);
    st_port = new(1);
    io_port = new(1);
    mnt_port = new(1);
    store_result = new(1);
  endtask

  // DIRECTED TESTS
  task automatic directed();
    line_t a = make_line(5, 3);
    line_t b = make_line(6, 3);
    int grant;
    result_t r;
    int ev;

    // miss, fill and hit
    op_fetch(0, 0, CMD_FETCH_RO, a, 0);
    op_fetch(0, 1, CMD_FETCH_RO, a, 0);
    // exclusive request meets two read-only copies
    op_fetch(0, 2, CMD_FETCH_EX, a, 0);
    // the owner stores, another core asks with CEX: LC owner loses the line
    op_store(2, PT_STORE, a, 1'b0, 32'h0000_00ff, {8{32'hcafe_f00d}});
    op_fetch(0, 3, CMD_FETCH_CEX, a, 0);
    if (lines[a].state !== DS_IM_CX_CH || lines[a].vec !== 4'b1000)
      fail("CEX promotion did not move the line");
    // CEX on a line owned without LC gives read-only
    op_fetch(0, 1, CMD_FETCH_RO, a, 0);
    op_fetch(0, 1, CMD_FETCH_EX, a, 0);
    op_fetch(0, 0, CMD_FETCH_CEX, a, 0);
    // store from a non-owner is illegal
    op_store(3, PT_STORE, a, 1'b1, 32'hffff_ffff, '1);
    // demote and untouch
    op_fetch(0, 2, CMD_FETCH_EX, a, 0);
    op_store(2, PT_DEMOTE, a, 0, '0, '0);
    op_store(2, PT_UNTOUCH, a, 0, '0, '0);
    op_store(1, PT_UNTOUCH, a, 0, '0, '0);
    // an UNTOUCH beside the core's own fetch of the line, and beside another core's
    op_fetch(0, 1, CMD_FETCH_RO, a, 0);
    set_act(5, 1, a, 1);
    op_store(1, PT_UNTOUCH, a, 0, '0, '0);
    set_act(5, 1, a, 3);
    op_store(1, PT_UNTOUCH, a, 0, '0, '0);
    set_act(5, 0, 0);
    // a DEMOTE by the owner beside its own fetch of the line, and beside another core's
    op_fetch(0, 2, CMD_FETCH_EX, a, 0);
    set_act(5, 1, a, 2);
    op_store(2, PT_DEMOTE, a, 0, '0, '0);
    set_act(5, 1, a, 3);
    op_store(2, PT_DEMOTE, a, 0, '0, '0);
    set_act(5, 0, 0);
    // prefetch miss and hit
    op_fetch(1, 0, CMD_PREFETCH, b, 0);
    op_fetch(1, 0, CMD_PREFETCH, b, 0);
    // I/O
    op_io_read(0, a);
    op_fetch(0, 1, CMD_FETCH_RO, a, 0);
    op_io_write(1, a);
    op_io_write(1, make_line(77, 9));
    op_io_read(0, make_line(77, 9));

    // A DMA write with strobe holes to a line that a core owns. The line is IOLOCK while the
    // owner's invalidate is out, the owner's store still lands, and the merge comes after it.
    begin
      line_t c = make_line(78, 11);
      logic [63:0] strb = 64'h00ff_0000_f0f0_0001;
      data_t value;
      op_fetch(0, 1, CMD_FETCH_EX, c, 0);
      for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
      tbuf_data[PC_IO][2][0] = value[255:0];
      tbuf_data[PC_IO][2][1] = value[511:256];
      tbuf_strb[PC_IO][2][0] = strb[31:0];
      tbuf_strb[PC_IO][2][1] = strb[63:32];
      tbuf_poison[PC_IO][2] = 0;
      io_act_valid[2] = 1'b1;
      io_act_line[2*42+:42] = c;
      pass_io_merge(2, PT_IO_WRITE, c, '0, 1'b1, 0, grant);
      wait_result(PC_IO * 64 + 2, grant, r);
      checks++;
      if (r.code !== RC_XI || r.xi_vec !== 4'b0010 || r.state !== DS_IOLOCK || r.vec !== 4'b0010)
        fail($sformatf("DMA write to an owned line: code %0d xi %b state %0d vec %b", r.code, r.xi_vec,
                       r.state, r.vec));
      lines[c].state = DS_IOLOCK;
      op_store(1, PT_STORE, c, 1'b0, 32'hffff_0000, {8{32'h1234_5678}});
      op_store(2, PT_STORE, c, 1'b1, 32'hffff_ffff, '1);
      // the lock alone turns a fetch away
      io_act_valid[2] = 1'b0;
      op_fetch_expect(0, 3, CMD_FETCH_RO, c, RC_CONFLICT);
      io_act_valid[2] = 1'b1;
      pass_io_merge(2, PT_FINISH, c, 4'b0010, 1'b1, 0, grant);
      wait_result(PC_IO * 64 + 2, grant, r);
      checks++;
      if (r.code !== RC_DONE || r.state !== DS_IM_EX_CH || r.vec !== 4'b0000)
        fail($sformatf("DMA write finish: code %0d state %0d vec %b", r.code, r.state, r.vec));
      lines[c].state = DS_IM_EX_CH;
      lines[c].vec = '0;
      lines[c].data = merge_line(lines[c].data, strb, value);
      repeat (4) @(posedge clk);
      if (dat_beats[2].size() != 2) fail("merge poison report missing");
      dat_beats[2].delete();
      io_act_valid[2] = 1'b0;
      op_fetch(0, 3, CMD_FETCH_RO, c, 0);
    end
    // read-only copies are invalidated under the lock with no bit kept
    op_fetch(0, 0, CMD_FETCH_RO, make_line(81, 11), 0);
    op_fetch(0, 2, CMD_FETCH_RO, make_line(81, 11), 0);
    op_io_write_strb(2, make_line(81, 11), 64'hffff_ffff_0000_0000);
    // a write with strobe holes that misses allocates, and a full one goes to memory
    op_io_write_strb(3, make_line(79, 12), 64'hffff_0000_0000_ffff);
    op_fetch(0, 2, CMD_FETCH_RO, make_line(79, 12), 0);
    op_io_write_strb(3, make_line(82, 12), '1);
    op_fetch(0, 2, CMD_FETCH_RO, make_line(82, 12), 0);
    // the owner asking CEX again is granted exclusive with the line unchanged
    op_fetch(0, 1, CMD_FETCH_EX, make_line(80, 12), 0);
    op_store(1, PT_STORE, make_line(80, 12), 1'b1, 32'h0000_ff00, {8{32'h0bad_cafe}});
    op_fetch(0, 1, CMD_FETCH_CEX, make_line(80, 12), 0);
    if (lines[make_line(80, 12)].state !== DS_IM_CX_LC) fail("CEX from the owner changed the line");

    // misses from two trackers at once, whose fills meet at the tracker buffer port
    fork
      op_fetch(5, 1, CMD_FETCH_RO, make_line(72, 10), 0);
      op_fetch(6, 2, CMD_FETCH_EX, make_line(73, 2), 0);
    join

    // two I/O reads back to back share the tracker data port
    op_fetch(4, 0, CMD_FETCH_RO, make_line(70, 13), 0);
    op_fetch(4, 0, CMD_FETCH_RO, make_line(71, 14), 0);
    fork
      op_io_read(0, make_line(70, 13));
      op_io_read(2, make_line(71, 14));
    join

    // multicopy lines need the fabric for exclusive requests
    if (FABRIC != 0) begin
      line_t m = make_line(60, 7);
      op_fetch(3, 1, CMD_FETCH_RO, m, 0);
      set_entry(m, DS_MC_RO, 4'b0010);
      op_fetch_expect(3, 2, CMD_FETCH_EX, m, RC_FABRIC);
      op_fetch(3, 0, CMD_FETCH_RO, m, 0);
      op_io_write(1, m);
      set_entry(m, DS_IM_MC_RO_CH, 4'b0001);
      op_fetch_expect(3, 0, CMD_FETCH_EX, m, RC_FABRIC);
      op_fetch(3, 2, CMD_FETCH_CEX, m, 0);
      if (lines[m].state !== DS_IM_MC_RO_CH || lines[m].vec !== 4'b0101)
        fail("multicopy read changed the state");
    end

    // conflict with another tracker's victim and active line
    set_vic(7, 1, b);
    op_fetch_expect(0, 0, CMD_FETCH_RO, b, RC_CONFLICT);
    set_vic(7, 0, 0);
    set_act(6, 1, a);
    op_fetch_expect(0, 0, CMD_FETCH_RO, a, RC_CONFLICT);
    set_act(6, 0, 0);

    // a delete of a way that a tracker uses is told to come back, of an empty way done
    set_act(7, 1, a);
    set_pin(7, 1, lines[a].way);
    pass_mnt(PT_DELETE, a, lines[a].way, grant);
    wait_result(PC_MAINT * 64, grant, r);
    if (r.code !== RC_CONFLICT) fail($sformatf("delete of a pinned way: code %0d", r.code));
    set_pin(7, 0, 0);
    set_act(7, 0, 0);
    for (int w = 0; w < WAYS; w++) begin
      if (!way_used[set_of(b)][w]) begin
        pass_mnt(PT_DELETE, b, w, grant);
        wait_result(PC_MAINT * 64, grant, r);
        if (r.code !== RC_DONE || r.state !== DS_DEL)
          fail($sformatf("delete of empty way %0d: code %0d", w, r.code));
        way_deleted[set_of(b)][w] = 1;
        break;
      end
    end

    // every way unavailable gives no way
    for (int w = 0; w < WAYS; w++)
      if (!way_deleted[set_of(b)][w] && !way_used[set_of(b)][w]) begin
        pass_mnt(PT_DELETE, b, w, grant);
        wait_result(PC_MAINT * 64, grant, r);
        way_deleted[set_of(b)][w] = 1;
      end
    for (int w = 0; w < WAYS; w++) if (way_used[set_of(b)][w]) set_pin(2 + w, 1, w);
    for (int w = 0; w < WAYS; w++)
      if (way_used[set_of(b)][w]) set_act(2 + w, 1, way_line[set_of(b)][w]);
    op_fetch_expect(0, 0, CMD_FETCH_RO, make_line(99, set_of(b)), RC_NO_WAY);
    for (int w = 0; w < WAYS; w++) begin
      set_pin(2 + w, 0, 0);
      set_act(2 + w, 0, 0);
    end

    // directory single-bit error is corrected and logged, double-bit deletes the way
    quiet_events = 1;
    ev = stat_ev[EV_DIR_CE];
    flip_dir(a, 3, -1);
    op_io_read(0, a);
    if (stat_ev[EV_DIR_CE] != ev + 1) fail("corrected directory error not logged");
    op_io_read(0, a);
    if (stat_ev[EV_DIR_CE] != ev + 1) fail("corrected directory entry was not written back");
    op_fetch(0, 1, CMD_FETCH_RO, a, 0);

    // data single-bit error corrected, double-bit error poisons the response
    ev = stat_ev[EV_DATA_CE];
    flip_data(a, 1, 17, -1);
    op_fetch(0, 2, CMD_FETCH_RO, a, 0);
    if (stat_ev[EV_DATA_CE] < ev + 1) fail("corrected data error not logged");
    ev = stat_ev[EV_DATA_UE];
    flip_data(a, 0, 100, 101);
    lines[a].poison[0] = 1'b1;
    op_fetch(0, 2, CMD_FETCH_RO, a, 0);
    if (stat_ev[EV_DATA_UE] < ev + 1) fail("uncorrectable data error not logged");

    // a poisoned fill is answered POISON and stays poisoned without new events
    begin
      line_t p = make_line(40, 11);
      op_fetch(2, 1, CMD_FETCH_RO, p, 1);
      ev = stat_ev[EV_DATA_UE];
      op_fetch(2, 2, CMD_FETCH_RO, p, 0);
      if (stat_ev[EV_DATA_UE] != ev) fail("a read of a poisoned line logged a new error");
    end

    begin
      line_t d = make_line(41, 12);
      int dway;
      op_fetch(2, 1, CMD_FETCH_RO, d, 0);
      dway = lines[d].way;
      ev   = stat_ev[EV_DIR_UE];
      flip_dir(d, 1, 2);
      op_fetch_expect(2, 1, CMD_FETCH_RO, make_line(42, 12), RC_MISS);
      if (stat_ev[EV_DIR_UE] != ev + 1) fail("uncorrectable directory entry not logged");
      way_deleted[set_of(d)][dway] = 1;
      way_used[set_of(d)][dway] = 0;
      lines.delete(d);
    end
    // the patrol scrub writes a corrected beat back and turns an uncorrectable one into poison
    if (SCRUB_GAP != 0) begin
      line_t s1 = make_line(80, 6);
      line_t s2 = make_line(81, 7);
      int ev_ce;
      int ev_ue;
      op_fetch(2, 0, CMD_FETCH_RO, s1, 0);
      op_fetch(2, 0, CMD_FETCH_RO, s2, 0);
      // one sweep first, so that the errors planted above are scrubbed before the count starts
      repeat (SETS * WAYS * (SCRUB_GAP + 2) + 50) @(posedge clk);
      ev_ce = stat_ev[EV_DATA_CE];
      ev_ue = stat_ev[EV_DATA_UE];
      flip_data(s1, 0, 9, -1);
      flip_data(s2, 1, 200, 201);
      lines[s2].poison[1] = 1'b1;
      repeat (SETS * WAYS * (SCRUB_GAP + 2) + 50) @(posedge clk);
      if (stat_ev[EV_DATA_CE] != ev_ce + 1) fail("scrub did not log the corrected beat once");
      if (stat_ev[EV_DATA_UE] != ev_ue + 1) fail("scrub did not log the uncorrectable beat once");
      op_fetch(2, 1, CMD_FETCH_RO, s1, 0);
      op_fetch(2, 1, CMD_FETCH_RO, s2, 0);
      if (stat_ev[EV_DATA_CE] != ev_ce + 1) fail("scrub did not write the corrected beat back");
      if (stat_ev[EV_DATA_UE] != ev_ue + 1)
        fail("scrub did not write the uncorrectable beat back as poison");
    end
    // the scrub may still find the planted errors of this part, so events stay expected until reset
  endtask


  // MAINTENANCE
  // Line delete, poison write-back, scrub rate and reserved ways through the sequencer.
  task automatic start_delete(int set, int way);
    @(negedge clk);
    del_start = 1'b1;
    del_set = 12'(set);
    del_way = 4'(way);
    @(negedge clk);
    del_start = 1'b0;
  endtask

  task automatic wait_del_done(int prior, string what);
    int limit = cycle + 2000;
    while (del_done_count == prior && cycle < limit) @(posedge clk);
    checks++;
    if (del_done_count != prior + 1) fail($sformatf("%s: delete did not end", what));
  endtask

  task automatic start_walk(logic [15:0] old_mask, logic [15:0] new_mask);
    @(negedge clk);
    ras_rsv_ways = new_mask;
    rsv_old = old_mask;
    rsv_start = 1'b1;
    @(negedge clk);
    rsv_start = 1'b0;
  endtask

  task automatic wait_rsv_done(int prior);
    int limit = cycle + 40 * SETS * WAYS;
    while (rsv_done_count == prior && cycle < limit) @(posedge clk);
    checks++;
    if (rsv_done_count != prior + 1) fail("reserved-way walk did not end");
  endtask

  // A cast-out from a maintenance pass has no grant known to the bench, so only its data is checked.
  task automatic expect_castout(line_t vic, data_t data, logic [1:0] poison);
    int limit = cycle + 200;
    int found = -1;
    while (cycle < limit && found < 0) begin
      for (int i = 0; i + 1 < co_beats.size(); i++)
      if (co_beats[i].line == vic && !co_beats[i].beat && found < 0) found = i;
      if (found < 0) @(posedge clk);
    end
    checks++;
    if (found < 0) begin
      fail($sformatf("cast-out of %h missing", vic));
      return;
    end
    begin
      xfer_t b0 = co_beats[found];
      xfer_t b1 = co_beats[found+1];
      co_beats.delete(found + 1);
      co_beats.delete(found);
      if (!b1.beat || b1.line !== vic || b1.cycle != b0.cycle + 1)
        fail($sformatf("cast-out of %h beats out of order", vic));
      if (b0.poison !== poison[0] || b1.poison !== poison[1])
        fail($sformatf("cast-out of %h poison %b%b, model %b", vic, b1.poison, b0.poison, poison));
      if (!poison[0]) expect_eq($sformatf("cast-out %h beat 0", vic), 512'(b0.data), 512'(data[255:0]));
      if (!poison[1])
        expect_eq($sformatf("cast-out %h beat 1", vic), 512'(b1.data), 512'(data[511:256]));
    end
    memory[vic] = data;
    mem_poison[vic] = poison;
  endtask

  function automatic bit castout_seen(line_t vic);
    foreach (co_beats[i]) if (co_beats[i].line == vic) return 1;
    return 0;
  endfunction

  // Delete the way of a resident line and check the flush against the model: an XI to every
  // core in its vector, a cast-out when it is changed, and the way never filled again.
  task automatic delete_line(line_t line, string what);
    int set = set_of(line);
    int way = lines[line].way;
    int jobs = mnt_xi_jobs.size();
    int done = del_done_count;
    entry_t e = lines[line];
    start_delete(set, way);
    wait_del_done(done, what);
    checks++;
    if (e.vec != '0) begin
      if (mnt_xi_jobs.size() != jobs + 1)
        fail($sformatf("%s: %0d XI jobs, expected one", what, mnt_xi_jobs.size() - jobs));
      else if (mnt_xi_jobs[jobs].vec !== e.vec || mnt_xi_jobs[jobs].line !== line)
        fail($sformatf("%s: XI job vec %b line %h, model %b %h", what, mnt_xi_jobs[jobs].vec,
                       mnt_xi_jobs[jobs].line, e.vec, line));
    end else if (mnt_xi_jobs.size() != jobs) begin
      fail($sformatf("%s: XI job for a line with no core copy", what));
    end
    if (st_ch(e.state)) begin
      expect_castout(line, e.data, e.poison);
    end else begin
      repeat (10) @(posedge clk);
      if (castout_seen(line)) fail($sformatf("%s: clean line %h was cast out", what, line));
    end
    lines.delete(line);
    way_used[set][way] = 0;
    way_deleted[set][way] = 1;
  endtask

  // A window access: one pass on the reserved entry of window line n, data only.
  data_t window[int];

  task automatic op_window(int trk, int n, bit write, logic [63:0] strb, logic [3:0] code);
    int grant;
    result_t r;
    data_t value;
    bit merge = write && (strb != '1);
    if (write) begin
      for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
      tbuf_data[PC_IO][trk][0] = value[255:0];
      tbuf_data[PC_IO][trk][1] = value[511:256];
      tbuf_strb[PC_IO][trk][0] = strb[31:0];
      tbuf_strb[PC_IO][trk][1] = strb[63:32];
      tbuf_poison[PC_IO][trk] = 0;
    end
    io_pass_win = 1'b1;
    pass_io_merge(trk, write ? PT_IO_WRITE : PT_IO_READ, line_t'(n), '0, merge, 0, grant);
    io_pass_win = 1'b0;
    wait_result(PC_IO * 64 + trk, grant, r);
    checks++;
    if (r.code !== code) begin
      fail($sformatf("window line %h: code %0d, expected %0d", n, r.code, code));
      return;
    end
    if (code != RC_DONE) return;
    if (write) begin
      window[n] = merge ? merge_line(window[n], strb, value) : value;
      if (merge) begin
        repeat (4) @(posedge clk);
        dat_beats[trk].delete();
      end
    end else begin
      int limit = cycle + 10;
      while (dat_beats[trk].size() < 2 && cycle < limit) @(posedge clk);
      #1;
      if (dat_beats[trk].size() < 2) fail($sformatf("window read data of %h missing", n));
      else begin
        xfer_t b0 = dat_beats[trk].pop_front();
        xfer_t b1 = dat_beats[trk].pop_front();
        expect_eq("window read beat 0", 512'(b0.data), 512'(window[n][255:0]));
        expect_eq("window read beat 1", 512'(b1.data), 512'(window[n][511:256]));
      end
    end
  endtask

  task automatic maintenance();
    line_t clean = make_line(500, 2);
    line_t changed = make_line(501, 3);
    line_t owned = make_line(502, 4);
    line_t shared = make_line(503, 5);
    int ev;

    // delete of a clean line, a changed line, a line a core owns and one two cores read
    op_fetch(0, 0, CMD_PREFETCH, clean, 0);
    delete_line(clean, "clean line");
    op_fetch(0, 1, CMD_FETCH_RO, clean, 0);

    op_fetch(0, 1, CMD_FETCH_EX, changed, 0);
    op_store(1, PT_STORE, changed, 1'b1, 32'h00ff_00ff, {8{32'h5a5a_0001}});
    op_store(1, PT_UNTOUCH, changed, 0, '0, '0);
    if (lines[changed].state !== DS_IM_EX_CH) fail("changed line not IM_EX_CH before its delete");
    delete_line(changed, "changed line");
    op_fetch(0, 2, CMD_FETCH_RO, changed, 0);

    op_fetch(0, 2, CMD_FETCH_EX, owned, 0);
    op_store(2, PT_STORE, owned, 1'b0, 32'hffff_0000, {8{32'h0bad_beef}});
    delete_line(owned, "owned line");
    op_fetch(0, 3, CMD_FETCH_RO, owned, 0);

    op_fetch(0, 0, CMD_FETCH_RO, shared, 0);
    op_fetch(0, 3, CMD_FETCH_RO, shared, 0);
    delete_line(shared, "shared line");

    // a deleted way is never chosen again, and a second delete of it ends at once
    for (int k = 0; k < WAYS + 2; k++) op_fetch(k % LFC_TRK, k % CORES, CMD_FETCH_RO, make_line(510 + k, 2), 0);
    begin
      int done = del_done_count;
      int dway = -1;
      for (int w = 0; w < WAYS; w++) if (way_deleted[2][w]) dway = w;
      start_delete(2, dway);
      wait_del_done(done, "second delete");
    end

    // delete of a way that a miss chose as victim: the miss fills and answers its core, a second
    // miss in the set picks another way, and the delete then flushes the new line
    begin
      line_t m = make_line(520, 6);
      line_t m2 = make_line(521, 6);
      result_t r;
      int grant;
      int done = del_done_count;
      int jobs;
      bit retry;
      set_act(3, 1, m);
      pass_new(3, CMD_FETCH_RO, 1, m, grant);
      wait_result(PC_NEW * 64 + 3, grant, r);
      if (r.code !== RC_MISS) fail($sformatf("miss before the delete: code %0d", r.code));
      set_pin(3, 1, r.vic_way);
      start_delete(6, r.vic_way);
      repeat (60) @(posedge clk);
      checks++;
      if (del_done_count != done) fail("delete ended while a miss held its way");
      op_fetch(4, 2, CMD_FETCH_RO, m2, 0);
      checks++;
      if (lines[m2].way == r.vic_way) fail("a miss chose the way being deleted");
      jobs = mnt_xi_jobs.size();
      op_miss(3, 1, CMD_FETCH_RO, m, r, 0, retry);
      set_act(3, 0, 0);
      wait_del_done(done, "delete after a miss");
      checks++;
      if (mnt_xi_jobs.size() != jobs + 1 || mnt_xi_jobs[jobs].vec !== 4'b0010 || mnt_xi_jobs[jobs].line !== m)
        fail("the delete did not invalidate the core that the miss answered");
      lines.delete(m);
      way_used[6][r.vic_way] = 0;
      way_deleted[6][r.vic_way] = 1;
      op_fetch(3, 1, CMD_FETCH_RO, m, 0);
    end

    // an uncorrectable beat is logged once: the write-back leaves poison, which logs nothing
    begin
      line_t p = make_line(530, 7);
      quiet_events = 1;
      op_fetch(0, 1, CMD_FETCH_EX, p, 0);
      op_store(1, PT_STORE, p, 1'b1, 32'hffff_ffff, {8{32'h7777_0003}});
      op_store(1, PT_UNTOUCH, p, 0, '0, '0);
      ev = stat_ev[EV_DATA_UE];
      flip_data(p, 0, 30, 31);
      lines[p].poison[0] = 1'b1;
      op_fetch(0, 2, CMD_FETCH_RO, p, 0);
      checks++;
      if (stat_ev[EV_DATA_UE] != ev + 1) fail("uncorrectable beat not logged on its first read");
      repeat (40) @(posedge clk);
      op_fetch(0, 3, CMD_FETCH_RO, p, 0);
      op_io_read(0, p);
      checks++;
      if (stat_ev[EV_DATA_UE] != ev + 1)
        fail($sformatf("uncorrectable beat logged %0d times", stat_ev[EV_DATA_UE] - ev));
      // the poison goes out with the cast-out
      delete_line(p, "poisoned line");
      quiet_events = 0;
    end

    // the scrub rate register sets the interval, and 0 stops the scrub
    begin
      int key = PC_MAINT * 64 + int'(MT_SCRUB);
      int last;
      int seen;
      int gaps[3] = '{10, 0, 4};
      foreach (gaps[g]) begin
        @(negedge clk);
        ras_scrub_gap = 16'(gaps[g]);
        repeat (gaps[g] + 8) @(posedge clk);
        results[key] = {};
        repeat (400) @(posedge clk);
        seen = results[key].size();
        checks++;
        if (gaps[g] == 0) begin
          if (seen != 0) fail($sformatf("%0d scrub passes with the scrub stopped", seen));
        end else begin
          if (seen < 400 / (gaps[g] + 2)) fail($sformatf("gap %0d: only %0d scrub passes", gaps[g], seen));
          last = -1;
          for (int i = 0; i < results[key].size(); i++) begin
            int step = (last < 0) ? gaps[g] : results[key][i].cycle - last;
            if (step < gaps[g] || (gaps[g] >= 8 && step != gaps[g]))
              fail($sformatf("gap %0d: scrub passes %0d cycles apart", gaps[g], step));
            last = results[key][i].cycle;
          end
        end
      end
      @(negedge clk);
      ras_scrub_gap = 16'(SCRUB_GAP);
    end

    // ways named in the mask are never chosen as victims
    @(negedge clk);
    ras_rsv_ways = 16'b0101;
    for (int k = 0; k < 6; k++) begin
      line_t v = make_line(540 + k, 9);
      op_fetch(k % LFC_TRK, k % CORES, CMD_FETCH_RO, v, 0);
      checks++;
      if (ras_rsv_ways[lines[v].way]) fail($sformatf("line %h filled reserved way %0d", v, lines[v].way));
    end
    @(negedge clk);
    ras_rsv_ways = '0;

    // a mask change flushes the ways it adds and marks them RSV, and taking them out frees them
    begin
      int prior = rsv_done_count;
      int jobs;
      int xi_lines = 0;
      line_t held[$];
      bit was_deleted[SETS][3];
      for (int k = 0; k < WAYS; k++) op_fetch(k, k % CORES, CMD_FETCH_RO, make_line(550 + k, 10), 0);
      op_fetch(0, 2, CMD_FETCH_EX, make_line(551, 10), 0);
      op_store(2, PT_STORE, make_line(551, 10), 1'b0, 32'h0000_ffff, {8{32'h1357_9bdf}});
      jobs = mnt_xi_jobs.size();
      for (int st = 0; st < SETS; st++)
      for (int w = 1; w <= 2; w++)
      if (way_used[st][w]) begin
        held.push_back(way_line[st][w]);
        if (lines[way_line[st][w]].vec != '0) xi_lines++;
      end
      start_walk(16'b0000, 16'b0110);
      wait_rsv_done(prior);
      foreach (held[i]) begin
        entry_t e = lines[held[i]];
        if (st_ch(e.state)) expect_castout(held[i], e.data, e.poison);
        lines.delete(held[i]);
      end
      checks++;
      if (mnt_xi_jobs.size() != jobs + xi_lines)
        fail($sformatf("walk sent %0d XI jobs for %0d lines held by cores", mnt_xi_jobs.size() - jobs,
                       xi_lines));
      for (int st = 0; st < SETS; st++) begin
        for (int w = 1; w <= 2; w++) begin
          was_deleted[st][w] = way_deleted[st][w];
          way_used[st][w] = 0;
          way_deleted[st][w] = 1;  // RSV keeps fills out as DEL does
        end
      end

      // window lines land in the reserved entries, rank 0 in way 1 and rank 1 in way 2
      op_window(1, (1 << SET_BITS) | 5, 1, '1, RC_DONE);
      op_window(2, (0 << SET_BITS) | 5, 1, '1, RC_DONE);
      op_window(1, (1 << SET_BITS) | 5, 0, '0, RC_DONE);
      op_window(2, (0 << SET_BITS) | 5, 0, '0, RC_DONE);
      op_window(1, (1 << SET_BITS) | 5, 1, 64'h0000_ffff_0000_00ff, RC_DONE);
      op_window(1, (1 << SET_BITS) | 5, 0, '0, RC_DONE);
      // a rank past the reserved ways and a deleted entry are refused
      op_window(1, (2 << SET_BITS) | 5, 0, '0, RC_ILLEGAL);
      begin
        int done = del_done_count;
        start_delete(7, 1);
        wait_del_done(done, "delete of a reserved entry");
        was_deleted[7][1] = 1;
        op_window(1, (0 << SET_BITS) | 7, 0, '0, RC_ILLEGAL);
      end
      // with the mask cleared but no walk, the RSV entries still keep fills out
      @(negedge clk);
      ras_rsv_ways = '0;
      for (int k = 0; k < 4; k++) op_fetch(k, 1, CMD_FETCH_RO, make_line(560 + k, 10), 0);
      prior = rsv_done_count;
      start_walk(16'b0110, 16'b0000);
      wait_rsv_done(prior);
      for (int st = 0; st < SETS; st++)
      for (int w = 1; w <= 2; w++) way_deleted[st][w] = was_deleted[st][w];
      for (int k = 0; k < 4; k++) op_fetch(k, 2, CMD_FETCH_RO, make_line(570 + k, 10), 0);
    end
  endtask

  // A single pass whose code is known in advance, with no follow-up.
  task automatic op_fetch_expect(int trk, int core, int cmd, line_t line, logic [3:0] code);
    int grant;
    result_t r;
    pass_new(trk, cmd, core, line, grant);
    wait_result(PC_NEW * 64 + trk, grant, r);
    checks++;
    if (r.code !== code) fail($sformatf("line %h: code %0d, expected %0d", line, r.code, code));
  endtask

`include "cases_mutants.svh"
`include "cases_claim.svh"
`include "cases_dmamc.svh"
`include "cases_comem.svh"
`include "cases_arb.svh"

  // MAIN
  initial begin
    line_t pool[$];
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);
    @(negedge clk);

    // directed rows of the decision table
    strict_victim = 1;
    directed();
    $display("tb_pipe: directed part done at cycle %0d, %0d checks", cycle, checks);
    bank_slot_case();
    poisoned_word_case(0, 2);
    poisoned_word_case(1, 2);
    claim_case();
    multicopy_write_case();
    writeback_case();
    own_fetch_fill_case();

    // line delete, poison write-back, scrub rate and reserved ways
    rst_n = 1'b0;
    quiet_events = 0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);
    strict_victim = 1;
    maintenance();
    $display("tb_pipe: maintenance part done at cycle %0d, %0d checks", cycle, checks);

    // sequential random traffic on three sets, enough lines to evict
    rst_n = 1'b0;
    quiet_events = 0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);
    strict_victim = 1;
    for (int t = 0; t < 3 * (WAYS + 2); t++) pool.push_back(make_line(100 + t, t % 3));
    for (int n = 0; n < SEQ_OPS; n++) random_op(n % LFC_TRK, pool, 1);
    $display("tb_pipe: sequential part done at cycle %0d, %0d checks, %0d changed victims, %0d DMA merges, %0d DMA allocations",
             cycle, checks, stat_victim_ch, stat_io_merge, stat_io_alloc);

    // concurrent agents, at most WAYS lines in a set so that no valid line is evicted
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);
    agents_done   = 0;
    strict_victim = 0;
    for (int id = 0; id < AGENTS; id++) begin
      automatic int agent_id = id;
      automatic line_t mine[$];
      for (int k = 0; k < 3; k++)
      mine.push_back(make_line(200 + agent_id * 3 + k, shared_bank_set(agent_id * 3 + k)));
      fork
        agent(agent_id, mine, CONC_OPS);
      join_none
    end
    wait (agents_done == AGENTS);
    repeat (20) @(posedge clk);
    $display(
        "tb_pipe: concurrent part done at cycle %0d, %0d checks, %0d first passes held, %0d conflicts, %0d changed victims",
        cycle, checks, stat_hold_retry, stat_conflict, stat_victim_ch);

    // reset in the middle of traffic, then a pass in the first cycle the ports are ready
    for (int id = 0; id < AGENTS; id++) begin
      automatic int agent_id = id;
      automatic line_t mine[$];
      for (int k = 0; k < 2; k++)
      mine.push_back(make_line(300 + agent_id * 2 + k, shared_bank_set(agent_id * 2 + k)));
      fork
        agent(agent_id, mine, CONC_OPS);
      join_none
    end
    repeat (700) @(posedge clk);
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    idle_ports();
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    begin
      int grant;
      int ready_at;
      bit retry;
      result_t r;
      fork
        begin
          @(posedge dir_init_done);
          ready_at = cycle;
        end
        pass_new(0, CMD_FETCH_EX, 1, make_line(400, 5), grant);
      join
      checks++;
      if (grant != ready_at)
        fail($sformatf("first pass after reset granted at %0d, ports ready at %0d", grant, ready_at
             ));
      wait_result(PC_NEW * 64, grant, r);
      set_act(0, 1, make_line(400, 5));
      op_miss(0, 1, CMD_FETCH_EX, make_line(400, 5), r, 0, retry);
      set_act(0, 0, 0);
      $display("tb_pipe: reset in traffic done at cycle %0d, sweep ended at %0d", cycle, ready_at);
    end
    op_fetch(0, 1, CMD_FETCH_RO, make_line(400, 5), 0);
    op_store(1, PT_STORE, make_line(400, 5), 1'b0, 32'hffff_ffff, '1);

    // class fairness against a pattern of holds
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);
    class_fairness_case();

    // two fills that may cast out, offered together
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);
    strict_victim = 1;
    fill_pair_case();

    if (errors == 0) begin
      $display("tb_pipe: PASS, %0d checks, %0d cycles", checks, cycle);
      for (int c = 0; c < 12; c++)
      $display("tb_pipe: result code %0d seen %0d times", c, stat_code[c]);
    end else begin
      $display("tb_pipe: FAIL, %0d errors", errors);
      $fatal(1, "tb_pipe failed");
    end
    $finish;
  end

endmodule
