module bl2_axi_mem #(
    parameter int ID_W = 8,
    parameter int READ_LATENCY = 120,
    parameter int WRITE_LATENCY = 16
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            awvalid,
    output logic            awready,
    input  logic [ID_W-1:0] awid,
    input  logic [47:0]     awaddr,
    input  logic [7:0]      awlen,
    input  logic [2:0]      awsize,
    input  logic [1:0]      awburst,
    input  logic            wvalid,
    output logic            wready,
    input  logic [255:0]    wdata,
    input  logic [31:0]     wstrb,
    input  logic            wlast,
    input  logic [0:0]      wuser,
    output logic            bvalid,
    input  logic            bready,
    output logic [ID_W-1:0] bid,
    output logic [1:0]      bresp,
    input  logic            arvalid,
    output logic            arready,
    input  logic [ID_W-1:0] arid,
    input  logic [47:0]     araddr,
    input  logic [7:0]      arlen,
    input  logic [2:0]      arsize,
    input  logic [1:0]      arburst,
    output logic            rvalid,
    input  logic            rready,
    output logic [ID_W-1:0] rid,
    output logic [255:0]    rdata,
    output logic [1:0]      rresp,
    output logic            rlast,
    output logic [0:0]      ruser,
    output logic            progress
);

  import bl2_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // KNOBS
  int          ar_ready_pct = 100;
  int          aw_ready_pct = 100;
  int          w_ready_pct = 100;
  int          r_valid_pct = 100;
  int          b_valid_pct = 100;
  int          read_latency = READ_LATENCY;
  logic [1:0]  error_resp[line_t];       // SLVERR or DECERR injected by line address
  logic [1:0]  write_error_resp[line_t]; // injected on writes only, for the next write_error_left
  int          write_error_left[line_t];
  int          read_delay_once[line_t];  // extra cycles for the next read of a line only
  logic [ID_W-1:0] last_arid[line_t];
  longint      read_done_cycle[line_t];  // cycle of the last beat of the last read of a line
  int unsigned rng = 1;

  // STORAGE
  ldata_t      mem[line_t];
  bit          poisoned[line_t];

  typedef struct {
    logic [ID_W-1:0] id;
    logic [47:0]     addr;
    int              beats;
    int              sent;
    longint          t_due;
    beat_t           data[$];
    logic [1:0]      resp;
    logic            user;
  } burst_t;

  burst_t      reads[$];
  burst_t      aws[$];
  burst_t      writes_due[$];
  bit          r_busy;
  burst_t      r_cur;
  bit          b_busy;
  burst_t      b_cur;

  // STATISTICS
  longint      cycle;
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_read_beats;
  longint      first_ar_cycle;
  longint      last_r_cycle;
  longint      beat_cycles[$];          // cycle of every read beat, cleared by the tests

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = seed_mix(seed, 7);
  end

  function automatic int unsigned rnd(int unsigned range);
    return range == 0 ? 0 : xorshift(rng) % range;
  endfunction

  function automatic ldata_t peek(line_t line);
    return mem.exists(line) ? mem[line] : background(line);
  endfunction

  function automatic void poke(line_t line, ldata_t value);
    mem[line] = value;
  endfunction

  function automatic void set_error(line_t line, logic [1:0] resp);
    error_resp[line] = resp;
  endfunction

  function automatic void set_write_error(line_t line, logic [1:0] resp, int count);
    write_error_resp[line] = resp;
    write_error_left[line] = count;
  endfunction

  function automatic void set_read_delay(line_t line, int cycles);
    read_delay_once[line] = cycles;
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && aws.size() == 0 && writes_due.size() == 0 && !r_busy && !b_busy;
  endfunction

  function automatic void check_burst(string channel, logic [47:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != 8'd1 || size != 3'd5 || burst != 2'b01 || addr[5:0] != 6'd0)
      tb_fail("mem", $sformatf("%s burst at 0x%0h is not one full line (len %0d size %0d burst %0d)",
                               channel, addr, len, size, burst));
  endfunction

  // Pick a due burst whose ID has no older burst waiting, so that bursts of one ID
  // leave in order and bursts of different IDs may pass each other.
  function automatic int pick_due(ref burst_t list[$]);
    int candidates[$];
    for (int i = 0; i < list.size(); i++) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (list[j].id == list[i].id) older_same_id = 1;
      if (!older_same_id && list[i].t_due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rnd(candidates.size())];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aws.delete();
      writes_due.delete();
      r_busy = 0;
      b_busy = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      progress <= 1'b0;
    end else begin
      automatic bit moved = 0;
      cycle++;

      // read address
      if (arvalid && arready) begin
        automatic burst_t rd;
        automatic line_t line = araddr[47:6];
        moved = 1;
        n_reads++;
        if (first_ar_cycle == 0) first_ar_cycle = cycle;
        check_burst("read", araddr, arlen, arsize, arburst);
        rd.id = arid;
        rd.addr = araddr;
        rd.beats = arlen + 1;
        rd.sent = 0;
        rd.t_due = cycle + read_latency - 1;
        last_arid[line] = arid;
        if (read_delay_once.exists(line)) begin
          rd.t_due += read_delay_once[line];
          read_delay_once.delete(line);
        end
        rd.resp = error_resp.exists(line) ? error_resp[line] : RESP_OKAY;
        rd.user = poisoned.exists(line) && poisoned[line];
        for (int k = 0; k < rd.beats; k++) begin
          automatic logic [47:0] a = araddr + 48'(32 * k);
          automatic ldata_t value = peek(a[47:6]);
          rd.data.push_back(a[5] ? value[511:256] : value[255:0]);
        end
        reads.push_back(rd);
      end

      // read data
      if (rvalid && rready) begin
        moved = 1;
        n_read_beats++;
        last_r_cycle = cycle;
        beat_cycles.push_back(cycle);
        r_cur.sent++;
        if (r_cur.sent == r_cur.beats) begin
          r_busy = 0;
          read_done_cycle[r_cur.addr[47:6]] = cycle;
        end
      end
      if (!r_busy) begin
        automatic int index = pick_due(reads);
        if (index >= 0) begin
          r_cur = reads[index];
          reads.delete(index);
          r_busy = 1;
        end
      end
      if (r_busy && (rvalid && !rready)) begin
        rvalid <= 1'b1;
      end else if (r_busy && rnd(100) < r_valid_pct) begin
        rvalid <= 1'b1;
        rid <= r_cur.id;
        rdata <= r_cur.data[r_cur.sent];
        rresp <= r_cur.resp;
        ruser <= r_cur.user;
        rlast <= r_cur.sent == r_cur.beats - 1;
      end else begin
        rvalid <= 1'b0;
      end

      // write address and data; W beats follow AW order
      if (awvalid && awready) begin
        automatic burst_t wr;
        moved = 1;
        check_burst("write", awaddr, awlen, awsize, awburst);
        wr.id = awid;
        wr.addr = awaddr;
        wr.beats = awlen + 1;
        wr.sent = 0;
        wr.resp = error_resp.exists(awaddr[47:6]) ? error_resp[awaddr[47:6]] : RESP_OKAY;
        if (write_error_left.exists(awaddr[47:6]) && write_error_left[awaddr[47:6]] > 0) begin
          wr.resp = write_error_resp[awaddr[47:6]];
          write_error_left[awaddr[47:6]]--;
        end
        aws.push_back(wr);
      end
      if (wvalid && wready) begin
        moved = 1;
        if (aws.size() == 0) begin
          tb_fail("mem", "write data beat with no write address accepted before it");
        end else begin
          automatic logic [47:0] a = aws[0].addr + 48'(32 * aws[0].sent);
          automatic ldata_t value = peek(a[47:6]);
          for (int b = 0; b < 32; b++)
            if (wstrb[b]) value[(a[5] ? 256 : 0) + 8*b +: 8] = wdata[8*b +: 8];
          if (aws[0].resp == RESP_OKAY) begin
            mem[a[47:6]] = value;
            if (aws[0].sent == 0) poisoned[a[47:6]] = wuser[0];
            else if (wuser[0]) poisoned[a[47:6]] = 1'b1;
          end
          aws[0].sent++;
          if (wlast != (aws[0].sent == aws[0].beats))
            tb_fail("mem", $sformatf("WLAST %0d on beat %0d of a %0d-beat burst", wlast, aws[0].sent, aws[0].beats));
          if (aws[0].sent == aws[0].beats) begin
            automatic burst_t wr = aws.pop_front();
            wr.t_due = cycle + WRITE_LATENCY - 1;
            writes_due.push_back(wr);
            n_writes++;
          end
        end
      end

      // write response
      if (bvalid && bready) begin
        moved = 1;
        b_busy = 0;
      end
      if (!b_busy) begin
        automatic int index = pick_due(writes_due);
        if (index >= 0) begin
          b_cur = writes_due[index];
          writes_due.delete(index);
          b_busy = 1;
        end
      end
      if (b_busy && (bvalid && !bready)) begin
        bvalid <= 1'b1;
      end else if (b_busy && rnd(100) < b_valid_pct) begin
        bvalid <= 1'b1;
        bid <= b_cur.id;
        bresp <= b_cur.resp;
      end else begin
        bvalid <= 1'b0;
      end

      arready <= rnd(100) < ar_ready_pct;
      awready <= rnd(100) < aw_ready_pct;
      wready <= aws.size() > 0 && rnd(100) < w_ready_pct;
      progress <= moved;
    end
  end

endmodule
