// Unit test of the die memory master against an AXI memory model with out-of-order returns
`timescale 1ns / 1ps
module tb_home_axi;

  localparam int SLICES = 4;
  localparam int LID_W = 6;
  localparam int LINE_W = 42;
  localparam int POOL = 48;
  localparam int RD_IDS = 56;
  localparam int WR_IDS = 16;
  localparam int MEM_LAT = 120;
  localparam int WATCHDOG = 200000;
  localparam int POISON_LIST = 8;
  localparam int LIST_SETTLE = 20;  // cycles from a refused write response to a listed line

  // EVENT CODES, as the specification lists them
  localparam bit [7:0] EV_RD_RESP = 8'd1;
  localparam bit [7:0] EV_RD_TIMEOUT = 8'd2;
  localparam bit [7:0] EV_RD_LOST = 8'd3;
  localparam bit [7:0] EV_RD_LATE = 8'd4;
  localparam bit [7:0] EV_WR_RESP = 8'd5;
  localparam bit [7:0] EV_WR_POISON = 8'd8;
  localparam bit [7:0] EV_WR_LIST_FULL = 8'd9;
  localparam bit [7:0] EV_WR_TIMEOUT = 8'd10;

  reg clk = 1'b0;
  reg rst_n;
  reg [15:0] ras_to_mem = 16'd2048;

  always #1 clk = !clk;

  // DUT PORTS
  reg [SLICES-1:0] home_mrd_valid;
  wire [SLICES-1:0] home_mrd_ready;
  reg [SLICES*LID_W-1:0] home_mrd_id;
  reg [SLICES*LINE_W-1:0] home_mrd_line;
  reg [SLICES-1:0] home_mwr_valid;
  wire [SLICES-1:0] home_mwr_ready;
  reg [SLICES*LID_W-1:0] home_mwr_id;
  reg [SLICES*LINE_W-1:0] home_mwr_line;
  reg [SLICES-1:0] home_mwr_beat;
  reg [SLICES*256-1:0] home_mwr_data;
  reg [SLICES-1:0] home_mwr_poison;
  wire [SLICES-1:0] home_mwr_done_valid;
  wire [SLICES*LID_W-1:0] home_mwr_done_id;
  wire [SLICES-1:0] home_mret_valid;
  wire [SLICES*LID_W-1:0] home_mret_id;
  wire [SLICES-1:0] home_mret_beat;
  wire [SLICES*256-1:0] home_mret_data;
  wire [SLICES-1:0] home_mret_poison;
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [7:0] m_axi_awid;
  wire [47:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  reg m_axi_wready;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [0:0] m_axi_wuser;
  reg m_axi_bvalid;
  wire m_axi_bready;
  reg [7:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  wire m_axi_arvalid;
  reg m_axi_arready;
  wire [7:0] m_axi_arid;
  wire [47:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg [7:0] m_axi_rid;
  reg [255:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg [0:0] m_axi_ruser;
  wire home_evt_valid;
  wire [7:0] home_evt_code;
  wire [47:0] home_evt_addr;
  wire [15:0] home_evt_syndrome;

  bl2_home_axi #(
      .SLICES(SLICES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ras_to_mem(ras_to_mem),
      .home_mrd_valid(home_mrd_valid),
      .home_mrd_ready(home_mrd_ready),
      .home_mrd_id(home_mrd_id),
      .home_mrd_line(home_mrd_line),
      .home_mwr_valid(home_mwr_valid),
      .home_mwr_ready(home_mwr_ready),
      .home_mwr_id(home_mwr_id),
      .home_mwr_line(home_mwr_line),
      .home_mwr_beat(home_mwr_beat),
      .home_mwr_data(home_mwr_data),
      .home_mwr_poison(home_mwr_poison),
      .home_mwr_done_valid(home_mwr_done_valid),
      .home_mwr_done_id(home_mwr_done_id),
      .home_mret_valid(home_mret_valid),
      .home_mret_id(home_mret_id),
      .home_mret_beat(home_mret_beat),
      .home_mret_data(home_mret_data),
      .home_mret_poison(home_mret_poison),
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
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .home_evt_valid(home_evt_valid),
      .home_evt_code(home_evt_code),
      .home_evt_addr(home_evt_addr),
      .home_evt_syndrome(home_evt_syndrome)
  );

  // TEST KNOBS
  int mode_rd_rate;  // percent per cycle and slice
  int mode_wr_rate;
  int mode_err_pct;  // read bursts answered SLVERR or DECERR
  int mode_poison_pct;  // read bursts returned with RUSER poison
  int mode_drop_pct;  // read bursts never answered in time
  int mode_late_pct;  // of dropped bursts, those answered between the two timeouts
  int mode_wr_err_pct;
  int mode_ready_pct;  // AR, AW and W ready
  int mode_lat_min;
  int mode_lat_max;
  int mode_b_lat_max;
  int mode_b_hold_pct;  // write responses held for three times TO_MEM
  bit mode_stream;  // fresh lines, no writes
  bit mode_low_id;  // slices take their lowest free read ID, so that IDs are reused at once
  bit [SLICES-1:0] mode_slices;
  int errors = 0;
  longint cycle = 0;

  function automatic bit [255:0] init_beat(bit [41:0] line, bit beat);
    return {8{line[31:0] ^ 32'h5A00_0000 ^ {31'd0, beat}}} ^ {64'd0, 150'd0, line};
  endfunction

  function automatic bit [41:0] pool_line(int k);
    return 42'h0_1000 + 42'(k * 37);
  endfunction

  // REFERENCE MODEL OF MEMORY AS SEEN BY THE SLICES
  bit [255:0] ref_b0[int];
  bit [255:0] ref_b1[int];
  bit ref_p[int];
  bit ref_unknown[int];  // a refused write of this line found the poison list full
  bit ref_listed[int];  // refused twice, reads return poison until a good write
  longint ref_listed_at[int];
  bit [263:0] ref_refused[bit [41:0]];  // AWID and beat 0 of the last first refusal
  bit [255:0] newest_b0[bit [41:0]];  // beat 0 of the newest write the buffer took
  int refusal_open[bit [41:0]];  // refused responses whose event has not been seen
  int line_reads[POOL];
  bit line_write[POOL];

  // MEMORY MODEL
  bit [255:0] mem_b0[bit [41:0]];
  bit [255:0] mem_b1[bit [41:0]];
  bit mem_p[bit [41:0]];

  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    longint ready_at;
    int beat;
    bit [1:0] resp;
    bit poison;
    bit dropped;
  } rd_burst_t;
  rd_burst_t rd_pend[$];

  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    int beats;
    bit [255:0] b0;
    bit [255:0] b1;
    bit poison;
    longint ready_at;
    longint aw_at;
    bit [1:0] resp;
  } wr_burst_t;
  wr_burst_t aw_pend[$];
  wr_burst_t w_lines[$];  // write data that arrived ahead of its address
  wr_burst_t b_pend[$];
  bit w_half;
  wr_burst_t w_cur;

  // SLICE SIDE STATE
  bit rd_out[SLICES][64];
  int rd_k[SLICES][64];
  bit [255:0] rd_exp0[SLICES][64];
  bit [255:0] rd_exp1[SLICES][64];
  bit rd_exp_p[SLICES][64];
  bit rd_mem_bad[SLICES][64];  // memory was told to fail this read
  bit rd_skip_data[SLICES][64];
  bit rd_poison_ok[SLICES][64];  // the line was listed during the read
  bit rd_poison_need[SLICES][64];  // listed before the read and not written since
  bit rd_got0[SLICES][64];
  bit rd_got1[SLICES][64];
  longint rd_start[SLICES][64];
  int stream_next;

  typedef struct {
    int k;
    bit [5:0] id;
    bit [255:0] b0;
    bit [255:0] b1;
    bit poison;
  } wr_job_t;
  wr_job_t wr_q[SLICES][$];
  int wr_beat[SLICES];
  bit wr_out[SLICES][64];
  wr_job_t wr_done_map[SLICES][64];

  // COUNTERS
  int n_reads = 0;
  int n_writes = 0;
  int n_fwd_hits = 0;
  int n_poison_seen = 0;
  int n_reuse_late = 0;  // requests made on an ID whose late data memory still owes
  int n_listed_reads = 0;
  int n_unlisted = 0;
  int exp_ev_wr_poison = 0;
  int exp_ev_list_full = 0;
  int ev_wr_poison = 0;
  int ev_list_full = 0;
  int exp_ev_rd_resp = 0;
  int exp_ev_timeout = 0;
  int exp_ev_wr_resp = 0;
  int exp_ev_lost = 0;
  int exp_ev_late = 0;
  int ev_rd_resp = 0;
  int ev_timeout = 0;
  int ev_lost = 0;
  int ev_late = 0;
  int ev_wr_resp = 0;
  int ev_other = 0;
  int exp_ev_wr_to_min = 0;  // responses sent after TO_MEM
  int exp_ev_wr_to_max = 0;  // and those sent inside the expiry window
  int ev_wr_to = 0;
  bit wr_held[bit [41:0]];
  longint beats_window[SLICES];
  bit measuring = 0;

  task automatic fail(string msg);
    errors = errors + 1;
    $error("tb_home_axi: %s (cycle %0d)", msg, cycle);
  endtask

  function automatic bit [255:0] ref_beat(int k, bit beat);
    if (beat) return ref_b1.exists(k) ? ref_b1[k] : init_beat(pool_line(k), 1'b1);
    return ref_b0.exists(k) ? ref_b0[k] : init_beat(pool_line(k), 1'b0);
  endfunction

  function automatic bit [255:0] mem_beat(bit [41:0] line, bit beat);
    if (beat) return mem_b1.exists(line) ? mem_b1[line] : init_beat(line, 1'b1);
    return mem_b0.exists(line) ? mem_b0[line] : init_beat(line, 1'b0);
  endfunction

  function automatic int outstanding_reads();
    int n = 0;
    for (int s = 0; s < SLICES; s++) for (int i = 0; i < 64; i++) n += rd_out[s][i];
    return n;
  endfunction

  function automatic int outstanding_writes();
    int n = 0;
    for (int s = 0; s < SLICES; s++) begin
      n += wr_q[s].size();
      for (int i = 0; i < 64; i++) n += wr_out[s][i];
    end
    return n + aw_pend.size() + w_lines.size() + b_pend.size();
  endfunction

  // ONE CYCLE OF THE SLICES, THE MEMORY AND THE CHECKS
  bit in_reset = 0;

  always @(posedge clk) in_reset <= !rst_n;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      // Checked from the second cycle of reset, so that the reset edge itself is not raced.
      if (in_reset && (m_axi_rready || m_axi_bready || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) fail("AXI handshake open in reset");
      home_mrd_valid <= '0;
      home_mwr_valid <= '0;
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
    end else begin
      step_returns();
      step_events();
      step_memory();
      step_slices();
    end
  end

  // READ DATA AND WRITE DONES AT THE SLICES
  task automatic step_returns();
    for (int s = 0; s < SLICES; s++) begin
      if (home_mret_valid[s]) begin
        int id = home_mret_id[s*LID_W+:LID_W];
        bit beat = home_mret_beat[s];
        bit p = home_mret_poison[s];
        bit [255:0] d = home_mret_data[s*256+:256];
        if (!rd_out[s][id]) begin
          fail($sformatf("slice %0d data for idle ID %0d", s, id));
        end else begin
          if (beat ? rd_got1[s][id] : rd_got0[s][id]) fail($sformatf("slice %0d ID %0d beat %0d twice", s, id, beat));
          if (rd_mem_bad[s][id]) begin
            if (!p) fail($sformatf("slice %0d ID %0d: failed memory read returned without poison", s, id));
          end else if (!rd_skip_data[s][id] && !(rd_k[s][id] >= 0 && ref_unknown.exists(rd_k[s][id]))) begin
            if (p && !rd_exp_p[s][id] && !rd_poison_ok[s][id])
              fail($sformatf("slice %0d ID %0d beat %0d poisoned, line %0h not listed", s, id, beat, pool_line(rd_k[s][id])));
            if (!p && (rd_exp_p[s][id] || rd_poison_need[s][id]))
              fail($sformatf("slice %0d ID %0d beat %0d not poisoned, line %0h poisoned or listed", s, id, beat, pool_line(rd_k[s][id])));
            if (p && rd_poison_need[s][id]) n_listed_reads = n_listed_reads + 1;
            if (!p && d !== (beat ? rd_exp1[s][id] : rd_exp0[s][id]))
              fail($sformatf("slice %0d ID %0d beat %0d data mismatch line %0h", s, id, beat, pool_line(rd_k[s][id])));
          end
          if (p) n_poison_seen = n_poison_seen + 1;
          if (measuring) beats_window[s] = beats_window[s] + 1;
          if (beat) rd_got1[s][id] = 1; else rd_got0[s][id] = 1;
          if (rd_got0[s][id] && rd_got1[s][id]) begin
            rd_out[s][id] = 0;
            if (rd_k[s][id] >= 0) line_reads[rd_k[s][id]] = line_reads[rd_k[s][id]] - 1;
          end
        end
      end
      if (home_mwr_done_valid[s]) begin
        int id = home_mwr_done_id[s*LID_W+:LID_W];
        if (!wr_out[s][id]) begin
          fail($sformatf("slice %0d write done for idle ID %0d", s, id));
        end else begin
          wr_job_t j = wr_done_map[s][id];
          wr_out[s][id] = 0;
          ref_b0[j.k] = j.b0;
          ref_b1[j.k] = j.b1;
          ref_p[j.k] = j.poison;
          line_write[j.k] = 0;
        end
      end
    end
  endtask

  task automatic step_events();
    if (home_evt_valid && home_evt_code inside {EV_WR_RESP, EV_WR_POISON, EV_WR_LIST_FULL}) begin
      bit [41:0] line = home_evt_addr[47:6];
      if (refusal_open.exists(line)) begin
        refusal_open[line] = refusal_open[line] - 1;
        if (refusal_open[line] == 0) refusal_open.delete(line);
      end
    end
    if (home_evt_valid) begin
      case (home_evt_code)
        EV_RD_RESP: ev_rd_resp = ev_rd_resp + 1;
        EV_RD_TIMEOUT: ev_timeout = ev_timeout + 1;
        EV_RD_LOST: ev_lost = ev_lost + 1;
        EV_RD_LATE: ev_late = ev_late + 1;
        EV_WR_RESP: ev_wr_resp = ev_wr_resp + 1;
        EV_WR_POISON: ev_wr_poison = ev_wr_poison + 1;
        EV_WR_LIST_FULL: ev_list_full = ev_list_full + 1;
        EV_WR_TIMEOUT: begin
          ev_wr_to = ev_wr_to + 1;
          if (!wr_held.exists(home_evt_addr[47:6]))
            fail($sformatf("write timeout event for line %0h, whose response was not held", home_evt_addr[47:6]));
        end
        default: begin
          ev_other = ev_other + 1;
          fail($sformatf("unexpected event code %0d", home_evt_code));
        end
      endcase
    end
  endtask

  // POISON LIST AS THE SPECIFICATION STATES IT
  // A refused write is sent once more. A second refusal of the same write lists its line, up
  // to eight lines, and a good write of the line takes it off.
  // A copy that a newer write of its line replaced before its refusal is let go.
  task automatic write_refused(wr_burst_t w);
    int k = -1;
    for (int c = 0; c < POOL; c++) if (pool_line(c) == w.line) k = c;
    refusal_open[w.line] = refusal_open.exists(w.line) ? refusal_open[w.line] + 1 : 1;
    if (newest_b0[w.line] != w.b0) begin
      exp_ev_wr_resp = exp_ev_wr_resp + 1;
      return;
    end
    if (!(ref_refused.exists(w.line) && ref_refused[w.line] == {w.id, w.b0})) begin
      ref_refused[w.line] = {w.id, w.b0};
      exp_ev_wr_resp = exp_ev_wr_resp + 1;
      return;
    end
    ref_refused.delete(w.line);
    if (ref_listed.exists(k) || ref_listed.size() < POISON_LIST) begin
      exp_ev_wr_poison = exp_ev_wr_poison + 1;
      ref_listed_at[k] = cycle;
      if (!ref_listed.exists(k)) begin
        ref_listed[k] = 1;
        for (int sl = 0; sl < SLICES; sl++) for (int i = 0; i < 64; i++) if (rd_k[sl][i] == k) rd_poison_ok[sl][i] = 1;
      end
    end else begin
      exp_ev_list_full = exp_ev_list_full + 1;
      ref_unknown[k] = 1;
    end
  endtask

  task automatic unlist(int k);
    ref_listed.delete(k);
    n_unlisted = n_unlisted + 1;
    for (int sl = 0; sl < SLICES; sl++) for (int i = 0; i < 64; i++) if (rd_k[sl][i] == k) rd_poison_need[sl][i] = 0;
  endtask

  function automatic bit line_offered(bit [41:0] line);
    for (int s = 0; s < SLICES; s++) if (home_mwr_valid[s] && home_mwr_line[s*LINE_W+:LINE_W] == line) return 1;
    return 0;
  endfunction

  // AXI MEMORY MODEL
  task automatic step_memory();
    // read address
    if (m_axi_arvalid && m_axi_arready) begin
      rd_burst_t b;
      int s = m_axi_arid[7:6];
      int id = m_axi_arid[5:0];
      int r;
      if (m_axi_arlen != 8'd1 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01 || m_axi_araddr[5:0] != 0)
        fail("read burst shape");
      if (!rd_out[s][id]) fail($sformatf("read address for idle slice %0d ID %0d", s, id));
      foreach (rd_pend[i]) if (rd_pend[i].id == m_axi_arid) fail($sformatf("read ID %0h issued again while memory owes its late data", m_axi_arid));
      b.id = m_axi_arid;
      b.line = m_axi_araddr[47:6];
      b.ready_at = cycle + mode_lat_min + (mode_lat_max > mode_lat_min ? $urandom_range(mode_lat_max - mode_lat_min) : 0);
      b.beat = 0;
      b.resp = 2'b00;
      b.poison = 0;
      b.dropped = 0;
      r = $urandom_range(99);
      if (r < mode_drop_pct) begin
        b.dropped = 1;
        exp_ev_timeout = exp_ev_timeout + 1;
        // A late answer comes between the two timeouts, a very late one after the second, when
        // its ID must still be held back until the data has come.
        if ($urandom_range(99) < mode_late_pct) begin
          b.ready_at = cycle + 6 * ras_to_mem / 5 + $urandom_range(50);
        end else begin
          b.ready_at = cycle + 5 * ras_to_mem / 2 + $urandom_range(50);
          exp_ev_lost = exp_ev_lost + 1;
          exp_ev_late = exp_ev_late + 1;
        end
        rd_mem_bad[s][id] = 1;
      end else if (r < mode_drop_pct + mode_err_pct) begin
        b.resp = $urandom_range(1) ? 2'b10 : 2'b11;
        rd_mem_bad[s][id] = 1;
        exp_ev_rd_resp = exp_ev_rd_resp + 1;
      end else if (r < mode_drop_pct + mode_err_pct + mode_poison_pct) begin
        b.poison = 1;
        rd_mem_bad[s][id] = 1;
      end
      foreach (b_pend[i]) if (b_pend[i].line == b.line) fail($sformatf("read of line %0h while its write is in flight", b.line));
      foreach (aw_pend[i]) if (aw_pend[i].line == b.line) fail($sformatf("read of line %0h while its write is in flight", b.line));
      if (b.ready_at >= 0) rd_pend.push_back(b);
    end

    // read data, interleaved across bursts
    if (!m_axi_rvalid || m_axi_rready) begin
      int cand[$];
      m_axi_rvalid <= 1'b0;
      foreach (rd_pend[i]) if (rd_pend[i].ready_at <= cycle) cand.push_back(i);
      // Mostly the oldest ready burst, so that no burst starves, else any of them.
      if (cand.size() > 0) begin
        int i = ($urandom_range(99) < 60) ? cand[0] : cand[$urandom_range(cand.size() - 1)];
        bit beat = rd_pend[i].beat;
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= rd_pend[i].id;
        m_axi_rdata <= mem_beat(rd_pend[i].line, beat);
        m_axi_rresp <= rd_pend[i].resp;
        m_axi_ruser <= rd_pend[i].poison | (mem_p.exists(rd_pend[i].line) ? mem_p[rd_pend[i].line] : 1'b0);
        m_axi_rlast <= beat;
        if (beat) rd_pend.delete(i);
        else rd_pend[i].beat = 1;
      end
    end

    // write address and data
    if (m_axi_awvalid && m_axi_awready) begin
      wr_burst_t w;
      if (m_axi_awlen != 8'd1 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awaddr[5:0] != 0)
        fail("write burst shape");
      w.id = m_axi_awid;
      w.line = m_axi_awaddr[47:6];
      w.beats = 0;
      w.aw_at = cycle;
      foreach (aw_pend[i]) if (aw_pend[i].line == w.line) fail($sformatf("two writes of line %0h in flight", w.line));
      foreach (b_pend[i]) if (b_pend[i].line == w.line) fail($sformatf("two writes of line %0h in flight", w.line));
      aw_pend.push_back(w);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wstrb != '1) fail("partial write strobe");
      if (!w_half) begin
        w_cur.b0 = m_axi_wdata;
        w_cur.poison = m_axi_wuser[0];
        if (m_axi_wlast) fail("WLAST on beat 0");
        w_half = 1;
      end else begin
        if (!m_axi_wlast) fail("no WLAST on beat 1");
        if (m_axi_wuser[0] != w_cur.poison) fail("poison differs between write beats");
        w_cur.b1 = m_axi_wdata;
        w_lines.push_back(w_cur);
        w_half = 0;
      end
    end
    while (aw_pend.size() > 0 && w_lines.size() > 0) begin
      wr_burst_t w = aw_pend.pop_front();
      wr_burst_t d = w_lines.pop_front();
      w.b0 = d.b0;
      w.b1 = d.b1;
      w.poison = d.poison;
      w.ready_at = cycle + 2 + $urandom_range(mode_b_lat_max);
      if ($urandom_range(99) < mode_b_hold_pct) begin
        w.ready_at = w.ready_at + 3 * ras_to_mem;
        wr_held[w.line] = 1;
      end
      w.resp = ($urandom_range(99) < mode_wr_err_pct) ? 2'b10 : 2'b00;
      b_pend.push_back(w);
    end

    // write response, out of order, memory updated when the response is sent
    if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
    if (!m_axi_bvalid || m_axi_bready) begin
      int cand[$];
      // A refusal is held while a slice offers a write of its line, and a slice offers no write of
      // a line whose refusal the master has not yet logged, so that the model knows whether the
      // refused copy was replaced.
      foreach (b_pend[i]) if (b_pend[i].ready_at <= cycle && !(b_pend[i].resp != 2'b00 && line_offered(b_pend[i].line))) cand.push_back(i);
      if (cand.size() > 0) begin
        int i = cand[$urandom_range(cand.size() - 1)];
        wr_burst_t w = b_pend[i];
        b_pend.delete(i);
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= w.id;
        m_axi_bresp <= w.resp;
        // A write expires between three quarters of TO_MEM and the whole of it after its AW.
        if (cycle - w.aw_at > longint'(ras_to_mem) + 4) begin
          exp_ev_wr_to_min = exp_ev_wr_to_min + 1;
          exp_ev_wr_to_max = exp_ev_wr_to_max + 1;
        end else if (cycle - w.aw_at >= (3 * longint'(ras_to_mem)) / 4 - 4) begin
          exp_ev_wr_to_max = exp_ev_wr_to_max + 1;
        end
        if (w.resp == 2'b00) begin
          mem_b0[w.line] = w.b0;
          mem_b1[w.line] = w.b1;
          mem_p[w.line] = w.poison;
          ref_refused.delete(w.line);
          for (int k = 0; k < POOL; k++) if (pool_line(k) == w.line && ref_listed.exists(k)) unlist(k);
        end else begin
          write_refused(w);
        end
      end
    end

    m_axi_arready <= ($urandom_range(99) < mode_ready_pct);
    m_axi_awready <= ($urandom_range(99) < mode_ready_pct);
    m_axi_wready <= ($urandom_range(99) < mode_ready_pct);
  endtask

  // SLICE REQUESTERS
  task automatic step_slices();
    for (int s = 0; s < SLICES; s++) begin
      // read request
      if (home_mrd_valid[s] && home_mrd_ready[s]) begin
        int id = home_mrd_id[s*LID_W+:LID_W];
        rd_out[s][id] = 1;
        rd_start[s][id] = cycle;
        n_reads = n_reads + 1;
        home_mrd_valid[s] <= 1'b0;
      end else if (!home_mrd_valid[s] && mode_slices[s] && ($urandom_range(99) < mode_rd_rate)) begin
        int id = -1;
        int k = -1;
        int base = mode_low_id ? 0 : $urandom_range(RD_IDS - 1);
        for (int n = 0; n < RD_IDS; n++) begin
          int c = (base + n) % RD_IDS;
          if (!rd_out[s][c] && id < 0) id = c;
        end
        if (mode_stream) begin
          k = -1;
        end else begin
          int kb = $urandom_range(POOL - 1);
          for (int n = 0; n < 4 && k < 0; n++) begin
            int c = (kb + n) % POOL;
            if (!line_write[c]) k = c;
          end
        end
        if (id >= 0 && (k >= 0 || mode_stream)) begin
          bit [41:0] line = mode_stream ? 42'h100_0000 + 42'(stream_next) : pool_line(k);
          if (mode_stream) stream_next = stream_next + 1;
          home_mrd_valid[s] <= 1'b1;
          home_mrd_id[s*LID_W+:LID_W] <= id[5:0];
          foreach (rd_pend[i]) if (rd_pend[i].dropped && rd_pend[i].id == {s[1:0], id[5:0]}) n_reuse_late = n_reuse_late + 1;
          home_mrd_line[s*LINE_W+:LINE_W] <= line;
          rd_k[s][id] = k;
          rd_got0[s][id] = 0;
          rd_got1[s][id] = 0;
          rd_mem_bad[s][id] = 0;
          if (k >= 0) begin
            line_reads[k] = line_reads[k] + 1;
            rd_exp0[s][id] = ref_beat(k, 0);
            rd_exp1[s][id] = ref_beat(k, 1);
            rd_exp_p[s][id] = ref_p.exists(k) ? ref_p[k] : 1'b0;
            rd_skip_data[s][id] = ref_unknown.exists(k);
            rd_poison_ok[s][id] = ref_listed.exists(k);
            rd_poison_need[s][id] = ref_listed.exists(k) && (ref_listed_at[k] >= 0) && (cycle - ref_listed_at[k] >= LIST_SETTLE);
          end else begin
            rd_exp0[s][id] = init_beat(line, 0);
            rd_exp1[s][id] = init_beat(line, 1);
            rd_exp_p[s][id] = 0;
            rd_skip_data[s][id] = 0;
            rd_poison_ok[s][id] = 0;
            rd_poison_need[s][id] = 0;
          end
        end
      end

      // write beats
      if (home_mwr_valid[s] && home_mwr_ready[s]) begin
        if (wr_beat[s] == 0) begin
          wr_beat[s] = 1;
          home_mwr_beat[s] <= 1'b1;
          home_mwr_data[s*256+:256] <= wr_q[s][0].b1;
        end else begin
          wr_job_t j = wr_q[s].pop_front();
          wr_beat[s] = 0;
          wr_out[s][j.id] = 1;
          wr_done_map[s][j.id] = j;
          newest_b0[pool_line(j.k)] = j.b0;
          // Reads of the line take the buffered copy from here on.
          if (ref_listed.exists(j.k)) begin
            ref_listed_at[j.k] = -1;
            for (int sl = 0; sl < SLICES; sl++) for (int i = 0; i < 64; i++) if (rd_k[sl][i] == j.k) rd_poison_need[sl][i] = 0;
          end
          home_mwr_valid[s] <= 1'b0;
          n_writes = n_writes + 1;
        end
      end else if (!home_mwr_valid[s] && wr_q[s].size() > 0 && !refusal_open.exists(pool_line(wr_q[s][0].k))) begin
        home_mwr_valid[s] <= 1'b1;
        home_mwr_beat[s] <= 1'b0;
        home_mwr_id[s*LID_W+:LID_W] <= wr_q[s][0].id;
        home_mwr_line[s*LINE_W+:LINE_W] <= pool_line(wr_q[s][0].k);
        home_mwr_data[s*256+:256] <= wr_q[s][0].b0;
        home_mwr_poison[s] <= wr_q[s][0].poison;
      end

      // new write job
      if (mode_slices[s] && !mode_stream && wr_q[s].size() < 2 && ($urandom_range(99) < mode_wr_rate)) begin
        int k = $urandom_range(POOL - 1);
        int id = -1;
        for (int c = 0; c < WR_IDS; c++) begin
          bit queued = 0;
          for (int q = 0; q < wr_q[s].size(); q++) if (wr_q[s][q].id == c) queued = 1;
          if (!wr_out[s][c] && !queued && id < 0) id = c;
        end
        if (id >= 0 && !line_write[k] && (line_reads[k] == 0)) begin
          wr_job_t j;
          j.k = k;
          j.id = id[5:0];
          j.b0 = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          j.b1 = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          j.poison = ($urandom_range(99) < 5);
          line_write[k] = 1;
          wr_q[s].push_back(j);
        end
      end
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("tb_home_axi: FAIL watchdog at cycle %0d, %0d reads and %0d writes outstanding", cycle,
               outstanding_reads(), outstanding_writes());
      $fatal(1);
    end
    for (int s = 0; s < SLICES; s++) begin
      for (int i = 0; i < 64; i++) begin
        if (rd_out[s][i] && cycle - rd_start[s][i] > 4 * ras_to_mem + 2000) begin
          fail($sformatf("slice %0d read ID %0d never completed", s, i));
          rd_out[s][i] = 0;
        end
      end
    end
  end

  task automatic set_quiet();
    mode_rd_rate = 0;
    mode_wr_rate = 0;
  endtask

  task automatic drain(int limit);
    int n = 0;
    set_quiet();
    while ((outstanding_reads() > 0 || outstanding_writes() > 0 || home_mrd_valid != 0 || home_mwr_valid != 0) && n < limit) begin
      @(posedge clk);
      n = n + 1;
    end
    if (n >= limit) fail($sformatf("drain did not finish, %0d reads and %0d writes left", outstanding_reads(), outstanding_writes()));
    repeat (300) @(posedge clk);
  endtask

  task automatic defaults();
    mode_rd_rate = 30;
    mode_wr_rate = 20;
    mode_err_pct = 0;
    mode_poison_pct = 0;
    mode_drop_pct = 0;
    mode_late_pct = 0;
    mode_wr_err_pct = 0;
    mode_ready_pct = 80;
    mode_lat_min = 10;
    mode_lat_max = 60;
    mode_b_lat_max = 80;
    mode_b_hold_pct = 0;
    mode_stream = 0;
    mode_low_id = 0;
    mode_slices = '1;
  endtask

  task automatic reset_models();
    rd_pend.delete();
    aw_pend.delete();
    w_lines.delete();
    b_pend.delete();
    w_half = 0;
    for (int s = 0; s < SLICES; s++) begin
      wr_q[s].delete();
      wr_beat[s] = 0;
      for (int i = 0; i < 64; i++) begin
        rd_out[s][i] = 0;
        wr_out[s][i] = 0;
      end
    end
    for (int k = 0; k < POOL; k++) begin
      line_reads[k] = 0;
      line_write[k] = 0;
    end
    // The reset drops every posted write and the poison list, so memory is the truth from here on.
    ref_listed.delete();
    ref_refused.delete();
    refusal_open.delete();
    ref_unknown.delete();
    for (int k = 0; k < POOL; k++) begin
      ref_b0[k] = mem_beat(pool_line(k), 1'b0);
      ref_b1[k] = mem_beat(pool_line(k), 1'b1);
      ref_p[k] = mem_p.exists(pool_line(k)) ? mem_p[pool_line(k)] : 1'b0;
    end
  endtask

  task automatic final_memory_check();
    int bad = 0;
    for (int k = 0; k < POOL; k++) begin
      bit [41:0] line = pool_line(k);
      if (ref_unknown.exists(k) || ref_listed.exists(k)) continue;
      if (mem_beat(line, 0) !== ref_beat(k, 0) || mem_beat(line, 1) !== ref_beat(k, 1)) bad = bad + 1;
      if ((mem_p.exists(line) ? mem_p[line] : 1'b0) != (ref_p.exists(k) ? ref_p[k] : 1'b0)) bad = bad + 1;
    end
    if (bad != 0) fail($sformatf("%0d lines differ between memory and the model after the drain", bad));
  endtask

  // STREAMING MEASUREMENT
  task automatic measure_stream(bit [SLICES-1:0] slices, real need_total, string name);
    longint total;
    defaults();
    mode_stream = 1;
    mode_slices = slices;
    mode_rd_rate = 100;
    mode_ready_pct = 100;
    mode_lat_min = MEM_LAT;
    mode_lat_max = MEM_LAT;
    repeat (600) @(posedge clk);
    for (int s = 0; s < SLICES; s++) beats_window[s] = 0;
    measuring = 1;
    repeat (4000) @(posedge clk);
    measuring = 0;
    total = 0;
    for (int s = 0; s < SLICES; s++) begin
      total += beats_window[s];
      if (slices[s]) begin
        $display("tb_home_axi: %s, slice %0d takes %0.3f beats per cycle at %0d-cycle memory", name, s,
                 beats_window[s] / 4000.0, MEM_LAT);
      end
    end
    $display("tb_home_axi: %s, %0.3f beats per cycle in all", name, total / 4000.0);
    if (total / 4000.0 < need_total) fail($sformatf("%s streams %0.3f beats per cycle, needs %0.2f", name, total / 4000.0, need_total));
    drain(20000);
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    home_mrd_valid = '0;
    home_mwr_valid = '0;
    home_mrd_id = '0;
    home_mrd_line = '0;
    home_mwr_id = '0;
    home_mwr_line = '0;
    home_mwr_beat = '0;
    home_mwr_data = '0;
    home_mwr_poison = '0;
    m_axi_rvalid = 0;
    m_axi_bvalid = 0;
    m_axi_arready = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    m_axi_ruser = 0;
    m_axi_bid = 0;
    m_axi_bresp = 0;
    stream_next = 0;
    w_half = 0;
    for (int k = 0; k < POOL; k++) begin
      line_reads[k] = 0;
      line_write[k] = 0;
    end
    defaults();
    set_quiet();
    for (int s = 0; s < SLICES; s++) wr_beat[s] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;

    // buffer forwarding and replacement with slow write responses
    defaults();
    mode_b_lat_max = 600;
    mode_wr_rate = 40;
    repeat (3000) @(posedge clk);
    drain(20000);
    $display("tb_home_axi: forwarding phase %0d reads %0d writes", n_reads, n_writes);

    // random traffic with poison and errors
    defaults();
    mode_err_pct = 5;
    mode_poison_pct = 5;
    mode_ready_pct = 60;
    repeat (6000) @(posedge clk);
    drain(20000);

    // memory timeouts, answered between the two timeouts or after the second
    defaults();
    // The memory is kept below its bandwidth here, so that only the dropped reads time out.
    ras_to_mem = 16'd400;
    mode_rd_rate = 8;
    mode_drop_pct = 4;
    mode_late_pct = 50;
    mode_wr_rate = 10;
    repeat (5000) @(posedge clk);
    drain(40000);
    repeat (3 * 400) @(posedge clk);
    ras_to_mem = 16'd2048;
    final_memory_check();

    // late data of a timed-out read while its ID is asked for again
    defaults();
    ras_to_mem = 16'd400;
    mode_slices = 4'b0011;
    mode_low_id = 1;
    mode_rd_rate = 4;
    mode_wr_rate = 0;
    mode_drop_pct = 40;
    mode_late_pct = 100;
    repeat (8000) @(posedge clk);
    drain(40000);
    repeat (3 * 400) @(posedge clk);
    ras_to_mem = 16'd2048;
    if (n_reuse_late == 0) fail("no read ID was asked for again while its late data was owed");
    $display("tb_home_axi: %0d requests on an ID with late data owed", n_reuse_late);

    // data after the second timeout, while the ID is asked for again
    defaults();
    n_reuse_late = 0;
    ras_to_mem = 16'd400;
    mode_slices = 4'b0011;
    mode_low_id = 1;
    mode_rd_rate = 4;
    mode_wr_rate = 0;
    mode_drop_pct = 40;
    mode_late_pct = 0;
    repeat (8000) @(posedge clk);
    drain(40000);
    repeat (3 * 400) @(posedge clk);
    ras_to_mem = 16'd2048;
    if (n_reuse_late == 0) fail("no read ID was asked for again after its second timeout");
    $display("tb_home_axi: %0d requests on an ID whose data came after its second timeout", n_reuse_late);

    // write responses held past TO_MEM, each logged once and then taken as if in time
    defaults();
    ras_to_mem = 16'd400;
    mode_rd_rate = 10;
    mode_wr_rate = 2;
    mode_b_hold_pct = 20;
    repeat (6000) @(posedge clk);
    drain(40000);
    ras_to_mem = 16'd2048;
    final_memory_check();
    if (exp_ev_wr_to_min == 0) fail("no write response was held past TO_MEM");
    $display("tb_home_axi: %0d write responses held past TO_MEM, %0d write timeout events", exp_ev_wr_to_min, ev_wr_to);

    // write errors
    defaults();
    mode_wr_err_pct = 10;
    repeat (3000) @(posedge clk);
    drain(20000);

    // writes refused twice, with the poison list filled past its size and emptied by good writes
    defaults();
    mode_wr_err_pct = 80;
    mode_wr_rate = 50;
    repeat (4000) @(posedge clk);
    mode_wr_err_pct = 0;
    repeat (6000) @(posedge clk);
    drain(20000);
    final_memory_check();
    if (n_listed_reads == 0) fail("no read of a listed line");
    if (n_unlisted == 0) fail("no listed line written again");
    if (exp_ev_list_full == 0) fail("the poison list never overflowed");
    $display("tb_home_axi: %0d reads of listed lines, %0d lines written off the list, %0d lines listed at the end",
             n_listed_reads, n_unlisted, ref_listed.size());

    // reset under traffic, then an access in the first cycle after reset
    defaults();
    mode_rd_rate = 60;
    repeat (700) @(posedge clk);
    rst_n = 0;
    reset_models();
    repeat (3) @(posedge clk);
    rst_n = 1;
    defaults();
    mode_rd_rate = 100;
    repeat (2000) @(posedge clk);
    drain(20000);

    // streaming, one slice and then all four
    measure_stream(4'b0001, 0.70, "stream on one slice");
    measure_stream(4'b1111, 0.70, "stream over four slices");

    if (exp_ev_rd_resp != ev_rd_resp) fail($sformatf("%0d read error events, expected %0d", ev_rd_resp, exp_ev_rd_resp));
    if (exp_ev_timeout != ev_timeout) fail($sformatf("%0d timeout events, expected %0d", ev_timeout, exp_ev_timeout));
    if (exp_ev_lost != ev_lost) fail($sformatf("%0d lost-read events, expected %0d", ev_lost, exp_ev_lost));
    if (exp_ev_late != ev_late) fail($sformatf("%0d late-data events, expected %0d", ev_late, exp_ev_late));
    if (exp_ev_late == 0) fail("no read was answered after its second timeout");
    if (exp_ev_wr_resp != ev_wr_resp) fail($sformatf("%0d write error events, expected %0d", ev_wr_resp, exp_ev_wr_resp));
    if (exp_ev_wr_poison != ev_wr_poison) fail($sformatf("%0d line-listed events, expected %0d", ev_wr_poison, exp_ev_wr_poison));
    if (ev_wr_to < exp_ev_wr_to_min || ev_wr_to > exp_ev_wr_to_max)
      fail($sformatf("%0d write timeout events, expected %0d to %0d", ev_wr_to, exp_ev_wr_to_min, exp_ev_wr_to_max));
    if (exp_ev_list_full != ev_list_full) fail($sformatf("%0d list-full events, expected %0d", ev_list_full, exp_ev_list_full));
    $display("tb_home_axi: %0d reads, %0d writes, %0d poisoned beats, events: %0d read, %0d timeout, %0d lost, %0d late, %0d write, %0d listed, %0d list full",
             n_reads, n_writes, n_poison_seen, ev_rd_resp, ev_timeout, ev_lost, ev_late, ev_wr_resp, ev_wr_poison, ev_list_full);
    if (errors == 0) $display("tb_home_axi: PASS");
    else $display("tb_home_axi: FAIL with %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
