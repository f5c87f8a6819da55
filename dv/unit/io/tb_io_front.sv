// Unit test of the DMA slave front end against slice models that answer out of order
`timescale 1ns / 1ps
module tb_io_front;

  localparam int SLICES = 4;
  localparam int LINE_W = 42;
  localparam int POOL = 64;
  localparam int MAX_OUT = 8;
  localparam int WATCHDOG = 300000;

  // Legal range and window, in lines. The window lies inside the range and does not start on a
  // page, so that a burst can reach across its edges without leaving its page.
  localparam bit [41:0] ADDR_LO = 42'h0_1000;
  localparam bit [42:0] ADDR_HI = 43'h0_9000;
  localparam bit [41:0] RSV_BASE = 42'h0_8010;
  localparam int RSV_SIZE = 40;
  localparam bit [41:0] WIN_KEY = 42'h3_0000_0000;  // window line n is kept under WIN_KEY + n

`include "bl2_regs.vh"

  reg clk = 1'b0;
  reg rst_n;
  reg init_done;

  always #1 clk = !clk;

  // DUT PORTS
  reg s_axi_awvalid;
  wire s_axi_awready;
  reg [7:0] s_axi_awid;
  reg [47:0] s_axi_awaddr;
  reg [7:0] s_axi_awlen;
  reg [2:0] s_axi_awsize;
  reg [1:0] s_axi_awburst;
  reg s_axi_wvalid;
  wire s_axi_wready;
  reg [255:0] s_axi_wdata;
  reg [31:0] s_axi_wstrb;
  reg s_axi_wlast;
  wire s_axi_bvalid;
  reg s_axi_bready;
  wire [7:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  reg s_axi_arvalid;
  wire s_axi_arready;
  reg [7:0] s_axi_arid;
  reg [47:0] s_axi_araddr;
  reg [7:0] s_axi_arlen;
  reg [2:0] s_axi_arsize;
  reg [1:0] s_axi_arburst;
  wire s_axi_rvalid;
  reg s_axi_rready;
  wire [7:0] s_axi_rid;
  wire [255:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire [0:0] s_axi_ruser;
  wire [SLICES-1:0] iof_req_valid;
  reg [SLICES-1:0] iot_req_ready;
  wire iof_req_write;
  wire [4:0] iof_req_tag;
  wire [LINE_W-1:0] iof_req_line;
  wire iof_req_win;
  wire [511:0] iof_req_data;
  wire [63:0] iof_req_strb;
  reg [SLICES-1:0] iot_ret_valid;
  wire [SLICES-1:0] iof_ret_ready;
  reg [SLICES-1:0] iot_ret_write;
  reg [SLICES*5-1:0] iot_ret_tag;
  reg [SLICES-1:0] iot_ret_beat;
  reg [SLICES*256-1:0] iot_ret_data;
  reg [SLICES-1:0] iot_ret_poison;
  wire io_evt_valid;
  wire [7:0] io_evt_code;
  wire [47:0] io_evt_addr;
  wire [15:0] io_evt_syndrome;

  bl2_io_front #(
      .SLICES(SLICES),
      .WINDOW_JOBS(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .ras_addr_lo(ADDR_LO),
      .ras_addr_hi(ADDR_HI),
      .ras_rsv_base(RSV_BASE),
      .ras_rsv_size(43'(RSV_SIZE)),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .iof_req_valid(iof_req_valid),
      .iot_req_ready(iot_req_ready),
      .iof_req_write(iof_req_write),
      .iof_req_tag(iof_req_tag),
      .iof_req_line(iof_req_line),
      .iof_req_win(iof_req_win),
      .iof_req_data(iof_req_data),
      .iof_req_strb(iof_req_strb),
      .iot_ret_valid(iot_ret_valid),
      .iof_ret_ready(iof_ret_ready),
      .iot_ret_write(iot_ret_write),
      .iot_ret_tag(iot_ret_tag),
      .iot_ret_beat(iot_ret_beat),
      .iot_ret_data(iot_ret_data),
      .iot_ret_poison(iot_ret_poison),
      .io_evt_valid(io_evt_valid),
      .io_evt_code(io_evt_code),
      .io_evt_addr(io_evt_addr),
      .io_evt_syndrome(io_evt_syndrome)
  );

  // KNOBS
  int mode_rd_rate;
  int mode_wr_rate;
  int mode_bad_pct;  // bursts of the wrong shape
  int mode_strb_pct;  // write lines with strobe holes, some with no strobe at all
  int mode_ready_pct;  // slice request ready, R and B ready
  int mode_lat_max;  // slice answer latency
  int mode_min_lines;
  int mode_max_lines;
  int mode_ids;
  int mode_wlast_pct;  // good write bursts whose WLAST comes early or never
  int mode_place_pct;  // bursts in the window, outside the range or across a window edge
  bit mode_traffic;
  int errors = 0;
  longint cycle = 0;

  function automatic bit [41:0] pool_line(int k);
    return 42'h0_2000 + 42'(k);
  endfunction

  function automatic bit [511:0] init_line(bit [41:0] line);
    return {16{line[31:0] ^ 32'hC3C3_0000}};
  endfunction

  task automatic fail(string msg);
    errors = errors + 1;
    $error("tb_io_front: %s (cycle %0d)", msg, cycle);
  endtask

  // MEMORY BEHIND THE SLICES, AND THE TEST'S OWN MODEL OF IT
  bit [511:0] mem[bit [41:0]];
  bit mem_poison[bit [41:0]];
  bit [511:0] ref_data[bit [41:0]];
  bit ref_poison[bit [41:0]];

  function automatic bit [511:0] mem_line(bit [41:0] line);
    return mem.exists(line) ? mem[line] : init_line(line);
  endfunction

  function automatic bit [511:0] ref_line(bit [41:0] line);
    return ref_data.exists(line) ? ref_data[line] : init_line(line);
  endfunction

  // SLICE MODELS
  typedef struct {
    bit write;
    bit [4:0] tag;
    bit [41:0] line;
    bit [511:0] data;
    bit [63:0] strb;
    longint ready_at;
    int beat;  // next read beat to return
    int burst;  // write burst number in the test, for the visibility check
  } op_t;
  op_t ops[SLICES][$];
  bit ret_busy[SLICES];
  int ret_op[SLICES];

  // AXI MASTER STATE
  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    int lines;
    int beats;
    bit bad;
    bit dec;  // answered DECERR
    int uid;
    bit [511:0] exp[$];
    bit exp_p[$];
  } rd_t;
  rd_t rd_all[int];
  bit rd_acc[int];
  int rd_issued[$];  // handles, offered or accepted, in order
  int rd_beat_seen[int];

  typedef struct {
    bit [7:0] id;
    bit [41:0] line;
    int lines;
    int beats;
    bit bad;
    bit dec;
    int uid;
    bit exp_slverr;  // a partial write meets a poisoned line
    bit wlast_bad;
    int wlast_at;  // beat that carries WLAST, -1 for none
    int sent;  // beats the master sends
    int apply_left;  // lines still to be written at the slices
    bit [255:0] beat_data[$];
    bit [31:0] beat_strb[$];
  } wr_t;
  wr_t wr_all[int];
  bit wr_acc[int];
  int wr_issued[$];  // handles waiting for B, in order
  int wr_data_q[$];  // handles with data still to send, in address order
  int h_next = 0;
  int wr_uid_next = 0;
  int w_beat;
  int wr_lines_pending[int];  // lines at the slices not yet visible, by burst
  int line_rd_busy[bit [41:0]];
  int line_wr_busy[bit [41:0]];
  int line_wr_id[bit [41:0]];
  int max_rd_out = 0;
  int max_wr_out = 0;
  int n_rd_bursts = 0;
  int n_wr_bursts = 0;
  int n_bad = 0;
  int n_strb = 0;
  int n_skip = 0;
  int n_merge_poison = 0;
  int n_cross = 0;
  int n_wlast = 0;
  int n_order_checks = 0;
  int wr_by_uid[int];
  int exp_events = 0;
  int events = 0;
  int exp_by_code[8];
  int ev_by_code[8];
  int n_dec = 0;
  int n_win = 0;
  int n_edge = 0;
  int n_fail_bursts = 0;
  int max_wbuf = 0;

  always @(posedge clk) if (int'(dut.wbuf_cnt_q) > max_wbuf) max_wbuf = int'(dut.wbuf_cnt_q);
  int rd_accepted_open = 0;
  int wr_accepted_open = 0;

  // ONE CYCLE
  bit in_reset = 0;

  always @(posedge clk) in_reset <= !rst_n;

  // The port opens in the cycle after init_done rises, together with the core ports.
  bit swept = 0;

  always @(posedge clk) swept <= rst_n && init_done;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      // Checked from the second cycle of reset, so that the reset edge itself is not raced.
      if (in_reset && (s_axi_arready || s_axi_awready || s_axi_wready || s_axi_rvalid || s_axi_bvalid)) fail("AXI handshake open in reset");
      s_axi_arvalid <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid <= 1'b0;
      iot_ret_valid <= '0;
    end else begin
      if (!swept && (s_axi_arready || s_axi_awready || s_axi_wready)) fail("ready during the init sweep or in the cycle it ended");
      if (io_evt_valid) begin
        events = events + 1;
        if (io_evt_code < 8) ev_by_code[io_evt_code] = ev_by_code[io_evt_code] + 1;
        else fail($sformatf("event code %0d", io_evt_code));
      end
      step_slices();
      step_r();
      step_b();
      step_master();
    end
  end

  // SLICE MODELS: ACCEPT, APPLY IN ORDER PER LINE, ANSWER OUT OF ORDER
  task automatic step_slices();
    for (int s = 0; s < SLICES; s++) begin
      if (iof_req_valid[s] && iot_req_ready[s]) begin
        op_t o;
        o.write = iof_req_write;
        o.tag = iof_req_tag;
        o.line = iof_req_win ? WIN_KEY + iof_req_line : iof_req_line;
        o.data = iof_req_data;
        o.strb = iof_req_strb;
        if (iof_req_write && iof_req_strb == '0) fail($sformatf("write line %0h with no strobe sent", iof_req_line));
        o.ready_at = cycle + 2 + $urandom_range(mode_lat_max);
        o.beat = 0;
        o.burst = -1;
        if (iof_req_line[1:0] != s[1:0]) fail($sformatf("line %0h sent to slice %0d", iof_req_line, s));
        if (o.write) begin
          int found = 0;
          foreach (wr_issued[i]) begin
            wr_t w = wr_all[wr_issued[i]];
            if (!found && wr_acc[wr_issued[i]] && iof_req_tag[2:0] == w.uid % MAX_OUT &&
                o.line >= w.line && o.line < w.line + w.lines) begin
              o.burst = w.uid;
              found = 1;
            end
          end
          if (!found) fail($sformatf("write line %0h matches no open burst", o.line));
          else wr_lines_pending[o.burst] = wr_lines_pending[o.burst] + 1;
          if (found && wr_all[wr_by_uid[o.burst]].bad) fail($sformatf("line %0h of a rejected write burst sent", o.line));
          if (found && wr_all[wr_by_uid[o.burst]].wlast_bad) fail($sformatf("line %0h of a write burst with a wrong WLAST sent", o.line));
        end
        if ((o.line < pool_line(0) || o.line >= pool_line(POOL)) && (o.line < WIN_KEY || o.line >= WIN_KEY + RSV_SIZE))
          fail($sformatf("line %0h outside the pool and the window sent, only a rejected burst reaches it", o.line));
        ops[s].push_back(o);
      end
      if (iot_ret_valid[s] && iof_ret_ready[s]) begin
        int i = ret_op[s];
        iot_ret_valid[s] <= 1'b0;
        ret_busy[s] = 0;
        if (ops[s][i].write) begin
          ops[s].delete(i);
        end else if (ops[s][i].beat == 2) begin
          ops[s].delete(i);
        end
      end
      if (!ret_busy[s]) begin
        int cand[$];
        for (int i = 0; i < ops[s].size(); i++) begin
          bit older_same = 0;
          for (int j = 0; j < i; j++) if (ops[s][j].line == ops[s][i].line) older_same = 1;
          if (!older_same && ops[s][i].ready_at <= cycle && ops[s][i].beat < 2) cand.push_back(i);
        end
        if (cand.size() > 0) begin
          int i = cand[$urandom_range(cand.size() - 1)];
          op_t o = ops[s][i];
          ret_busy[s] = 1;
          ret_op[s] = i;
          iot_ret_valid[s] <= 1'b1;
          iot_ret_write[s] <= o.write;
          iot_ret_tag[s*5+:5] <= o.tag;
          if (o.write) begin
            bit [511:0] merged = mem_line(o.line);
            bit full = (o.strb == '1);
            bit was_poison = mem_poison.exists(o.line) ? mem_poison[o.line] : 1'b0;
            for (int b = 0; b < 64; b++) if (o.strb[b]) merged[b*8+:8] = o.data[b*8+:8];
            mem[o.line] = merged;
            mem_poison[o.line] = !full && was_poison;
            wr_lines_pending[o.burst] = wr_lines_pending[o.burst] - 1;
            check_write_order(o.burst, o.line);
            iot_ret_poison[s] <= !full && was_poison;
            iot_ret_beat[s] <= 1'b0;
            ops[s][i].beat = 2;
          end else begin
            bit [511:0] d = mem_line(o.line);
            iot_ret_beat[s] <= o.beat[0];
            iot_ret_data[s*256+:256] <= o.beat ? d[511:256] : d[255:0];
            iot_ret_poison[s] <= mem_poison.exists(o.line) ? mem_poison[o.line] : 1'b0;
            ops[s][i].beat = ops[s][i].beat + 1;
          end
        end
      end
      iot_req_ready[s] <= (ops[s].size() < 6) && ($urandom_range(99) < mode_ready_pct);
    end
  endtask

  // WRITE ORDER PER AWID
  // A line may be written only after every line of the earlier bursts of its ID.
  task automatic check_write_order(int uid, bit [41:0] line);
    int h = wr_by_uid[uid];
    bit earlier_open = 0;
    wr_all[h].apply_left = wr_all[h].apply_left - 1;
    if (wr_all[h].apply_left < 0) fail($sformatf("line %0h written, not expected from its burst (ID %0d)", line, wr_all[h].id));
    foreach (wr_issued[i]) begin
      int e = wr_issued[i];
      if (e == h) break;
      if (wr_acc[e] && wr_all[e].id == wr_all[h].id) begin
        earlier_open = 1;
        if (wr_all[e].apply_left > 0)
          fail($sformatf("line %0h of ID %0d written while an earlier burst of that ID has %0d lines to write",
                         line, wr_all[h].id, wr_all[e].apply_left));
      end
    end
    if (earlier_open) n_order_checks = n_order_checks + 1;
  endtask

  // READ DATA CHECK, IN ORDER PER ID
  task automatic step_r();
    if (s_axi_rvalid && s_axi_rready) begin
      int hit = -1;
      foreach (rd_issued[i]) begin
        if (hit < 0 && rd_acc[rd_issued[i]] && rd_all[rd_issued[i]].id == s_axi_rid) hit = i;
      end
      if (hit < 0) begin
        fail($sformatf("read data for ID %0d with no burst open", s_axi_rid));
      end else begin
        rd_t b = rd_all[rd_issued[hit]];
        int n = rd_beat_seen.exists(b.uid) ? rd_beat_seen[b.uid] : 0;
        bit is_last = (n == b.beats - 1);
        if (s_axi_rlast != is_last) fail($sformatf("RLAST %0d on beat %0d of %0d, ID %0d", s_axi_rlast, n, b.beats, b.id));
        if (b.bad) begin
          if (s_axi_rresp != (b.dec ? 2'b11 : 2'b10)) fail($sformatf("refused read burst answered %0d", s_axi_rresp));
        end else begin
          bit [511:0] e = b.exp[n / 2];
          bit [1:0] exp_resp = b.exp_p[n / 2] ? 2'b10 : 2'b00;
          if (s_axi_rresp != exp_resp)
            fail($sformatf("read burst ID %0d beat %0d answered %0d, expected %0d", b.id, n, s_axi_rresp, exp_resp));
          if (s_axi_ruser[0] != b.exp_p[n / 2]) fail($sformatf("ID %0d beat %0d poison %0d", b.id, n, s_axi_ruser[0]));
          if (s_axi_rdata !== ((n % 2) ? e[511:256] : e[255:0]))
            fail($sformatf("ID %0d beat %0d data, line %0h", b.id, n, b.line + n / 2));
        end
        if (is_last) begin
          if (!b.bad) for (int l = 0; l < b.lines; l++) line_rd_busy[b.line + l] = line_rd_busy[b.line + l] - 1;
          rd_all.delete(rd_issued[hit]);
          rd_issued.delete(hit);
          rd_accepted_open = rd_accepted_open - 1;
        end else begin
          rd_beat_seen[b.uid] = n + 1;
        end
      end
    end
    s_axi_rready <= ($urandom_range(99) < mode_ready_pct);
  endtask

  // WRITE RESPONSE CHECK
  task automatic step_b();
    if (s_axi_bvalid && s_axi_bready) begin
      int hit = -1;
      foreach (wr_issued[i]) begin
        if (hit < 0 && wr_acc[wr_issued[i]] && wr_all[wr_issued[i]].id == s_axi_bid) hit = i;
      end
      if (hit < 0) begin
        fail($sformatf("write response for ID %0d with no burst open", s_axi_bid));
      end else begin
        wr_t b = wr_all[wr_issued[hit]];
        bit exp_err = b.bad || b.exp_slverr || b.wlast_bad;
        bit [1:0] exp_resp = b.dec ? 2'b11 : exp_err ? 2'b10 : 2'b00;
        if (s_axi_bresp != exp_resp) fail($sformatf("ID %0d write answered %0d, expected %0d", b.id, s_axi_bresp, exp_resp));
        foreach (wr_data_q[i]) if (wr_data_q[i] == wr_issued[hit]) fail("write response before all its data");
        if (wr_lines_pending.exists(b.uid) && wr_lines_pending[b.uid] != 0)
          fail($sformatf("write response for ID %0d with %0d lines not visible", b.id, wr_lines_pending[b.uid]));
        if (b.apply_left != 0) fail($sformatf("write response for ID %0d with %0d of its lines never written", b.id, b.apply_left));
        for (int l = 0; l < b.lines; l++) line_wr_busy[b.line + l] = line_wr_busy[b.line + l] - 1;
        wr_issued.delete(hit);
        wr_accepted_open = wr_accepted_open - 1;
      end
    end
    s_axi_bready <= ($urandom_range(99) < mode_ready_pct);
  endtask

  // AXI MASTER
  function automatic bit lines_free_for_read(bit [41:0] line, int lines);
    for (int l = 0; l < lines; l++) if (line_wr_busy.exists(line + l) && line_wr_busy[line + l] > 0) return 0;
    return 1;
  endfunction

  function automatic bit lines_free_for_write(bit [41:0] line, int lines, bit [7:0] id);
    for (int l = 0; l < lines; l++) begin
      if (line_rd_busy.exists(line + l) && line_rd_busy[line + l] > 0) return 0;
      if (line_wr_busy.exists(line + l) && line_wr_busy[line + l] > 0 && line_wr_id[line + l] != id) return 0;
    end
    return 1;
  endfunction

  // BURST PLACEMENT
  // Kind 0 is the pool and 1 the window, both served. Kind 2 lies outside the legal range and
  // kind 3 reaches across an edge of the window, both answered DECERR.
  task automatic place_burst(int lines, int kind, output bit [41:0] key, output bit [41:0] addr);
    case (kind)
      1: begin
        int k = $urandom_range(RSV_SIZE - lines);
        key = WIN_KEY + 42'(k);
        addr = RSV_BASE + 42'(k);
        n_win = n_win + 1;
      end
      2: begin
        addr = ($urandom_range(1) ? 42'h0_9000 : 42'h0_0fc0) + 42'($urandom_range(64 - lines));
        key = addr;
        n_dec = n_dec + 1;
      end
      3: begin
        if (lines > 9 || $urandom_range(1)) addr = RSV_BASE - 42'd1 - 42'($urandom_range(lines - 2));
        else addr = RSV_BASE + 42'(RSV_SIZE) - 42'd1 - 42'($urandom_range(lines - 2));
        key = addr;
        n_edge = n_edge + 1;
      end
      default: begin
        key = pool_line($urandom_range(POOL - lines));
        addr = key;
      end
    endcase
  endtask

  task automatic step_master();
    // read address
    if (s_axi_arvalid && s_axi_arready) begin
      s_axi_arvalid <= 1'b0;
      rd_accepted_open = rd_accepted_open + 1;
      if (rd_accepted_open > max_rd_out) max_rd_out = rd_accepted_open;
      rd_acc[rd_issued[$]] = 1;
    end else if (!s_axi_arvalid && mode_traffic && ($urandom_range(99) < mode_rd_rate)) begin
      rd_t b;
      int lines = mode_min_lines + $urandom_range(mode_max_lines - mode_min_lines);
      int kind = 0;
      bit [41:0] addr;
      b.id = $urandom_range(mode_ids - 1);
      b.lines = lines;
      b.bad = ($urandom_range(99) < mode_bad_pct);
      b.beats = 2 * lines;
      if (!b.bad && ($urandom_range(99) < mode_place_pct)) kind = (lines > 1) ? 1 + $urandom_range(2) : 1 + $urandom_range(1);
      place_burst(lines, kind, b.line, addr);
      b.dec = (kind >= 2);
      if (b.bad || b.dec || lines_free_for_read(b.line, lines)) begin
        bit any_poison = 0;
        s_axi_arvalid <= 1'b1;
        s_axi_arid <= b.id;
        s_axi_araddr <= {addr, 6'd0};
        s_axi_arlen <= 8'(2 * lines - 1);
        s_axi_arsize <= 3'd5;
        s_axi_arburst <= 2'b01;
        if (b.dec) begin
          b.bad = 1;
          exp_events = exp_events + 1;
          exp_by_code[4] = exp_by_code[4] + 1;
        end else if (b.bad) begin
          int shape = $urandom_range(lines > 1 ? 3 : 2);
          n_bad = n_bad + 1;
          exp_events = exp_events + 1;
          exp_by_code[1] = exp_by_code[1] + 1;
          if (shape == 0) begin
            s_axi_arsize <= 3'd4;
          end else if (shape == 1) begin
            s_axi_araddr <= {b.line, 6'd32};
          end else if (shape == 2) begin
            s_axi_arlen <= 8'(2 * lines - 2);
            b.beats = 2 * lines - 1;
          end else begin
            b.line = pool_line(POOL - 1 - $urandom_range(lines - 2));
            s_axi_araddr <= {b.line, 6'd0};
            n_cross = n_cross + 1;
          end
        end else begin
          for (int l = 0; l < lines; l++) begin
            b.exp.push_back(ref_line(b.line + l));
            b.exp_p.push_back(ref_poison.exists(b.line + l) ? ref_poison[b.line + l] : 1'b0);
            if (b.exp_p[l]) any_poison = 1;
            line_rd_busy[b.line + l] = line_rd_busy.exists(b.line + l) ? line_rd_busy[b.line + l] + 1 : 1;
          end
          // one event for a burst with a failed line
          if (any_poison) begin
            exp_events = exp_events + 1;
            exp_by_code[5] = exp_by_code[5] + 1;
            n_fail_bursts = n_fail_bursts + 1;
          end
        end
        b.uid = h_next;
        rd_all[h_next] = b;
        rd_acc[h_next] = 0;
        rd_issued.push_back(h_next);
        h_next = h_next + 1;
        n_rd_bursts = n_rd_bursts + 1;
      end
    end

    // write address
    if (s_axi_awvalid && s_axi_awready) begin
      s_axi_awvalid <= 1'b0;
      wr_accepted_open = wr_accepted_open + 1;
      if (wr_accepted_open > max_wr_out) max_wr_out = wr_accepted_open;
      // The front numbers write bursts by slot, in acceptance order from reset.
      wr_acc[wr_issued[$]] = 1;
      wr_all[wr_issued[$]].uid = wr_uid_next;
      wr_by_uid[wr_uid_next] = wr_issued[$];
      wr_uid_next = wr_uid_next + 1;
    end else if (!s_axi_awvalid && mode_traffic && ($urandom_range(99) < mode_wr_rate)) begin
      wr_t b;
      int lines = mode_min_lines + $urandom_range(mode_max_lines - mode_min_lines);
      int kind = 0;
      bit [41:0] addr;
      int written = lines;
      b.id = $urandom_range(mode_ids - 1);
      b.lines = lines;
      b.bad = ($urandom_range(99) < mode_bad_pct);
      b.beats = 2 * lines;
      b.exp_slverr = 0;
      b.wlast_bad = !b.bad && ($urandom_range(99) < mode_wlast_pct);
      b.wlast_at = b.beats - 1;
      b.sent = b.beats;
      b.apply_left = 0;
      if (!b.bad && ($urandom_range(99) < mode_place_pct)) kind = (lines > 1) ? 1 + $urandom_range(2) : 1 + $urandom_range(1);
      place_burst(lines, kind, b.line, addr);
      b.dec = (kind >= 2);
      if (b.dec) b.wlast_bad = 0;
      if (lines_free_for_write(b.line, lines, b.id)) begin
        s_axi_awvalid <= 1'b1;
        s_axi_awid <= b.id;
        s_axi_awaddr <= {addr, 6'd0};
        s_axi_awlen <= 8'(2 * lines - 1);
        s_axi_awsize <= 3'd5;
        s_axi_awburst <= 2'b01;
        if (b.dec) begin
          b.bad = 1;
          written = 0;
          exp_events = exp_events + 1;
          exp_by_code[4] = exp_by_code[4] + 1;
        end else if (b.bad) begin
          int shape = $urandom_range(lines > 1 ? 3 : 2);
          n_bad = n_bad + 1;
          exp_events = exp_events + 1;
          exp_by_code[2] = exp_by_code[2] + 1;
          if (shape == 0) begin
            s_axi_awburst <= 2'b00;
          end else if (shape == 1) begin
            s_axi_awaddr <= {b.line, 6'd8};
          end else if (shape == 2) begin
            s_axi_awlen <= 8'(2 * lines - 2);
            b.beats = 2 * lines - 1;
          end else begin
            // The page end is one past the pool, and the lines beyond it stay free.
            b.line = pool_line(POOL - 1 - $urandom_range(lines - 2));
            s_axi_awaddr <= {b.line, 6'd0};
            n_cross = n_cross + 1;
          end
          b.sent = b.beats;
          b.wlast_at = b.beats - 1;
        end else if (b.wlast_bad) begin
          // AWLEN bounds the burst, so all its beats are sent, with WLAST early or on none.
          // No line of the burst may be written.
          n_wlast = n_wlast + 1;
          exp_events = exp_events + 1;
          exp_by_code[2] = exp_by_code[2] + 1;
          b.wlast_at = $urandom_range(1) ? $urandom_range(b.beats - 2) : -1;
          written = 0;
        end
        for (int n = 0; n < b.sent; n++) begin
          b.beat_data.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
          b.beat_strb.push_back(32'hFFFF_FFFF);
        end
        if (!b.bad && !b.wlast_bad) begin
          for (int l = 0; l < written; l++) begin
            bit [63:0] strb;
            bit [511:0] merged = ref_line(b.line + l);
            bit [511:0] data = {b.beat_data[2*l+1], b.beat_data[2*l]};
            bit was_poison = ref_poison.exists(b.line + l) ? ref_poison[b.line + l] : 1'b0;
            strb = '1;
            if ($urandom_range(99) < mode_strb_pct) begin
              case ($urandom_range(3))
                0: strb = '0;
                1: strb = {32'hFFFF_FFFF, $urandom};
                2: strb = {$urandom, 32'h0000_0000};
                default: strb = {$urandom, $urandom};
              endcase
              if (strb != '0) strb[$urandom_range(63)] = 1'b0;
              if (strb == '0) n_skip = n_skip + 1;
              else n_strb = n_strb + 1;
            end
            b.beat_strb[2*l] = strb[31:0];
            b.beat_strb[2*l+1] = strb[63:32];
            if (strb != '0) begin
              b.apply_left = b.apply_left + 1;
              for (int y = 0; y < 64; y++) if (strb[y]) merged[y*8+:8] = data[y*8+:8];
              ref_data[b.line + l] = merged;
              ref_poison[b.line + l] = (strb != '1) && was_poison;
              if ((strb != '1) && was_poison) begin
                b.exp_slverr = 1;
                n_merge_poison = n_merge_poison + 1;
              end
            end
          end
          if (b.exp_slverr) begin
            exp_events = exp_events + 1;
            exp_by_code[5] = exp_by_code[5] + 1;
            n_fail_bursts = n_fail_bursts + 1;
          end
        end
        for (int l = 0; l < lines; l++) begin
          line_wr_busy[b.line + l] = line_wr_busy.exists(b.line + l) ? line_wr_busy[b.line + l] + 1 : 1;
          line_wr_id[b.line + l] = b.id;
        end
        b.uid = -1;
        wr_all[h_next] = b;
        wr_acc[h_next] = 0;
        wr_data_q.push_back(h_next);
        wr_issued.push_back(h_next);
        h_next = h_next + 1;
        n_wr_bursts = n_wr_bursts + 1;
      end
    end

    // write data, in address order, possibly ahead of the address
    if (s_axi_wvalid && s_axi_wready) begin
      s_axi_wvalid <= 1'b0;
      w_beat = w_beat + 1;
      if (w_beat == wr_all[wr_data_q[0]].sent) begin
        void'(wr_data_q.pop_front());
        w_beat = 0;
      end
    end else if (!s_axi_wvalid && wr_data_q.size() > 0 && ($urandom_range(99) < mode_ready_pct)) begin
      s_axi_wvalid <= 1'b1;
      s_axi_wdata <= wr_all[wr_data_q[0]].beat_data[w_beat];
      s_axi_wstrb <= wr_all[wr_data_q[0]].beat_strb[w_beat];
      s_axi_wlast <= (w_beat == wr_all[wr_data_q[0]].wlast_at);
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("tb_io_front: FAIL watchdog at cycle %0d, %0d reads and %0d writes open", cycle, rd_issued.size(), wr_issued.size());
      $fatal(1);
    end
  end

  task automatic drain(int limit);
    int n = 0;
    mode_traffic = 0;
    while ((rd_issued.size() > 0 || wr_issued.size() > 0 || s_axi_arvalid || s_axi_awvalid) && n < limit) begin
      @(posedge clk);
      n = n + 1;
    end
    if (n >= limit) fail($sformatf("drain did not finish, %0d reads and %0d writes open", rd_issued.size(), wr_issued.size()));
    repeat (50) @(posedge clk);
  endtask

  task automatic defaults();
    mode_rd_rate = 30;
    mode_wr_rate = 30;
    mode_bad_pct = 0;
    mode_strb_pct = 0;
    mode_ready_pct = 80;
    mode_lat_max = 60;
    mode_min_lines = 1;
    mode_max_lines = 4;
    mode_ids = 4;
    mode_wlast_pct = 0;
    mode_place_pct = 0;
    mode_traffic = 1;
  endtask

  task automatic final_check();
    int bad = 0;
    for (int k = 0; k < POOL; k++) begin
      bit mp = mem_poison.exists(pool_line(k)) ? mem_poison[pool_line(k)] : 1'b0;
      bit rp = ref_poison.exists(pool_line(k)) ? ref_poison[pool_line(k)] : 1'b0;
      if (mem_line(pool_line(k)) !== ref_line(pool_line(k)) || mp != rp) bad = bad + 1;
    end
    for (int n = 0; n < RSV_SIZE; n++) if (mem_line(WIN_KEY + 42'(n)) !== ref_line(WIN_KEY + 42'(n))) bad = bad + 1;
    if (bad != 0) fail($sformatf("%0d lines differ from the model after the drain", bad));
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    s_axi_arvalid = 0;
    s_axi_awvalid = 0;
    s_axi_wvalid = 0;
    s_axi_rready = 0;
    s_axi_bready = 0;
    iot_req_ready = '0;
    iot_ret_valid = '0;
    iot_ret_write = '0;
    iot_ret_tag = '0;
    iot_ret_beat = '0;
    iot_ret_data = '0;
    iot_ret_poison = '0;
    w_beat = 0;
    for (int s = 0; s < SLICES; s++) ret_busy[s] = 0;
    for (int k = 0; k < POOL; k += 7) begin
      mem_poison[pool_line(k)] = 1;
      ref_poison[pool_line(k)] = 1;
    end
    defaults();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // requests wait through the init sweep
    repeat (40) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;

    // ordered traffic, many in flight
    defaults();
    mode_ready_pct = 95;
    mode_rd_rate = 80;
    mode_wr_rate = 80;
    mode_max_lines = 2;
    repeat (3000) @(posedge clk);
    drain(40000);
    if (max_rd_out != MAX_OUT || max_wr_out != MAX_OUT)
      fail($sformatf("in flight reached %0d reads and %0d writes, expected %0d", max_rd_out, max_wr_out, MAX_OUT));

    // longer bursts, backpressure everywhere
    defaults();
    mode_ready_pct = 50;
    mode_max_lines = 12;
    mode_lat_max = 200;
    repeat (8000) @(posedge clk);
    drain(60000);

    // bursts of the wrong shape and strobe holes, with poisoned lines merged into
    defaults();
    mode_bad_pct = 15;
    mode_strb_pct = 30;
    for (int k = 3; k < POOL; k += 5) begin
      mem_poison[pool_line(k)] = 1;
      ref_poison[pool_line(k)] = 1;
    end
    repeat (6000) @(posedge clk);
    drain(60000);
    final_check();

    // one ID over all slices, with wrong WLAST and bursts across a 4 KB page
    defaults();
    mode_ids = 1;
    mode_rd_rate = 10;
    mode_wr_rate = 60;
    mode_wlast_pct = 15;
    mode_bad_pct = 10;
    mode_lat_max = 120;
    mode_max_lines = 6;
    repeat (8000) @(posedge clk);
    drain(60000);
    final_check();

    // bursts in the window, outside the legal range and across a window edge
    defaults();
    mode_place_pct = 40;
    mode_strb_pct = 20;
    mode_wlast_pct = 5;
    mode_bad_pct = 5;
    mode_max_lines = 8;
    repeat (8000) @(posedge clk);
    drain(60000);
    final_check();

    // whole-page bursts, which fill the write buffer
    defaults();
    mode_min_lines = 64;
    mode_max_lines = 64;
    mode_rd_rate = 0;
    mode_wr_rate = 20;
    mode_ids = 2;
    mode_strb_pct = 10;
    mode_wlast_pct = 10;
    repeat (8000) @(posedge clk);
    drain(60000);
    final_check();
    if (max_wbuf < 64) fail($sformatf("the write buffer held at most %0d lines, never full", max_wbuf));

    // reset under traffic, then a burst in the first cycle after the sweep ends
    defaults();
    repeat (500) @(posedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    rd_issued.delete();
    wr_issued.delete();
    wr_data_q.delete();
    wr_uid_next = 0;
    w_beat = 0;
    rd_accepted_open = 0;
    wr_accepted_open = 0;
    for (int s = 0; s < SLICES; s++) begin
      ops[s].delete();
      ret_busy[s] = 0;
    end
    line_rd_busy.delete();
    line_wr_busy.delete();
    foreach (mem[l]) ref_data[l] = mem[l];
    foreach (mem_poison[l]) ref_poison[l] = mem_poison[l];
    exp_events = events;
    exp_by_code = ev_by_code;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    defaults();
    mode_rd_rate = 100;
    mode_wr_rate = 100;
    repeat (20) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;
    repeat (4000) @(posedge clk);
    drain(60000);
    final_check();

    if (events != exp_events) fail($sformatf("%0d events, expected %0d", events, exp_events));
    foreach (exp_by_code[c]) if (ev_by_code[c] != exp_by_code[c]) fail($sformatf("%0d events of code %0d, expected %0d", ev_by_code[c], c, exp_by_code[c]));
    if (n_dec == 0 || n_edge == 0 || n_win == 0 || n_fail_bursts == 0) fail("no burst outside the range, across a window edge, in the window, or with a failed line");
    if (n_merge_poison == 0 || n_skip == 0) fail("no partial write into a poisoned line, or no line without strobes");
    if (n_cross == 0 || n_wlast == 0 || n_order_checks == 0) fail("no page crossing, no wrong WLAST, or no write behind an open burst of its ID");
    $display("tb_io_front: %0d read bursts, %0d write bursts, %0d bad shapes (%0d across a page), %0d wrong WLAST, %0d partial lines (%0d poisoned), %0d skipped, in flight up to %0d reads and %0d writes",
             n_rd_bursts, n_wr_bursts, n_bad, n_cross, n_wlast, n_strb, n_merge_poison, n_skip, max_rd_out, max_wr_out);
    $display("tb_io_front: %0d lines written behind an open burst of their ID", n_order_checks);
    $display("tb_io_front: %0d bursts outside the range, %0d across a window edge, %0d in the window, %0d with a failed line",
             n_dec, n_edge, n_win, n_fail_bursts);
    if (errors == 0) $display("tb_io_front: PASS");
    else $display("tb_io_front: FAIL with %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
