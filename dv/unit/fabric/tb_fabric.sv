// Two dies joined on one link by fixed-delay wires, with directed fetches across the fabric
module tb_fabric;

  import bl2_tb_pkg::*;

`include "bl2_regs.vh"

  localparam int CORES = 2;
  localparam int SLICES = 4;
  localparam int SETS = 16;
  localparam int WAYS = 16;
  localparam int LINKS = 3;
  localparam int DIES = 2;
  localparam int WIRE_DELAY = 24;
  localparam int TIMEOUT = 20000;
  localparam int FH = 47;
  localparam int HOME_SHIFT = 12;  // PA[12] picks the home die, so line bit 6

  // CLOCK AND RESET
  // Reset falls before the first clock edge, so that every flop sees its falling edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle;

  initial begin
    #1 rst_n = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end
  always @(posedge clk) cycle++;

  // DIE PORTS
  logic [CORES-1:0] req_valid[DIES];
  logic [CORES-1:0] req_ready[DIES];
  logic [CORES*BL2_CMD_W-1:0] req_cmd[DIES];
  logic [CORES*BL2_TAG_W-1:0] req_tag[DIES];
  logic [CORES*BL2_PA_W-1:0] req_addr[DIES];
  logic [CORES*BL2_BEAT_BYTES-1:0] req_mask[DIES];
  logic [CORES*BL2_BEAT_W-1:0] req_data[DIES];
  logic [CORES-1:0] rsp_valid[DIES];
  logic [CORES*BL2_TAG_W-1:0] rsp_tag[DIES];
  logic [CORES*BL2_STAT_W-1:0] rsp_status[DIES];
  logic [CORES-1:0] rsp_beat[DIES];
  logic [CORES*BL2_BEAT_W-1:0] rsp_data[DIES];
  logic [CORES-1:0] xi_valid[DIES];
  logic [CORES*BL2_XI_ID_W-1:0] xi_id[DIES];
  logic [CORES-1:0] xia_valid[DIES];
  logic [CORES*BL2_XI_ID_W-1:0] xia_id[DIES];

  logic [LINKS-1:0] tx_r1_valid[DIES];
  logic [LINKS*FH-1:0] tx_r1_hdr[DIES];
  logic [LINKS*256-1:0] tx_r1_data[DIES];
  logic [LINKS*32-1:0] tx_r1_ecc[DIES];
  logic [LINKS-1:0] tx_r2_valid[DIES];
  logic [LINKS*FH-1:0] tx_r2_hdr[DIES];
  logic [LINKS*64-1:0] tx_r2_data[DIES];
  logic [LINKS-1:0] rx_r1_valid[DIES];
  logic [LINKS*FH-1:0] rx_r1_hdr[DIES];
  logic [LINKS*256-1:0] rx_r1_data[DIES];
  logic [LINKS*32-1:0] rx_r1_ecc[DIES];
  logic [LINKS-1:0] rx_r2_valid[DIES];
  logic [LINKS*FH-1:0] rx_r2_hdr[DIES];
  logic [LINKS*64-1:0] rx_r2_data[DIES];

  // WIRES
  // Die 0 link 0 and die 1 link 2 face each other. Each direction is a shift register.
  localparam int R1_W = 1 + FH + 256 + 32;
  localparam int R2_W = 1 + FH + 64;
  logic [R1_W-1:0] r1_pipe[DIES][WIRE_DELAY];
  logic [R2_W-1:0] r2_pipe[DIES][WIRE_DELAY];
  localparam int LINK_OF[DIES] = '{0, 2};

  always @(posedge clk) begin
    for (int d = 0; d < DIES; d++) begin
      if (!rst_n) begin
        for (int k = 0; k < WIRE_DELAY; k++) begin
          r1_pipe[d][k] <= '0;
          r2_pipe[d][k] <= '0;
        end
      end else begin
      r1_pipe[d][0] <= {tx_r1_valid[d][LINK_OF[d]], tx_r1_hdr[d][LINK_OF[d]*FH+:FH],
                        tx_r1_data[d][LINK_OF[d]*256+:256], tx_r1_ecc[d][LINK_OF[d]*32+:32]};
      r2_pipe[d][0] <= {tx_r2_valid[d][LINK_OF[d]], tx_r2_hdr[d][LINK_OF[d]*FH+:FH],
                        tx_r2_data[d][LINK_OF[d]*64+:64]};
      for (int k = 1; k < WIRE_DELAY; k++) begin
        r1_pipe[d][k] <= r1_pipe[d][k-1];
        r2_pipe[d][k] <= r2_pipe[d][k-1];
      end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < DIES; d++) begin
      rx_r1_valid[d] = '0;
      rx_r1_hdr[d] = '0;
      rx_r1_data[d] = '0;
      rx_r1_ecc[d] = '0;
      rx_r2_valid[d] = '0;
      rx_r2_hdr[d] = '0;
      rx_r2_data[d] = '0;
      {rx_r1_valid[d][LINK_OF[d]], rx_r1_hdr[d][LINK_OF[d]*FH+:FH], rx_r1_data[d][LINK_OF[d]*256+:256],
       rx_r1_ecc[d][LINK_OF[d]*32+:32]} = r1_pipe[1-d][WIRE_DELAY-1];
      {rx_r2_valid[d][LINK_OF[d]], rx_r2_hdr[d][LINK_OF[d]*FH+:FH], rx_r2_data[d][LINK_OF[d]*64+:64]} =
          r2_pipe[1-d][WIRE_DELAY-1];
    end
  end

  // XI ACK DELAY
  // Extra cycles before each core of each die acknowledges an XI, 0 unless a case sets it.
  int xi_ack_delay[DIES][CORES];

  initial begin
    for (int d = 0; d < DIES; d++)
      for (int c = 0; c < CORES; c++) xi_ack_delay[d][c] = 0;
  end

  // DIES
  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
    logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
    logic [BL2_AXIM_ID_W-1:0] m_awid, m_bid, m_arid, m_rid;
    logic [47:0] m_awaddr, m_araddr;
    logic [7:0] m_awlen, m_arlen;
    logic [2:0] m_awsize, m_arsize;
    logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
    logic [255:0] m_wdata, m_rdata;
    logic [31:0] m_wstrb;
    logic [0:0] m_wuser, m_ruser;
    logic mem_progress;
    logic psel, penable, pwrite, pready, pslverr;
    logic [11:0] paddr;
    logic [31:0] pwdata, prdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
    logic irq_error, irq_fatal;
    logic [CORES*SLICES-1:0] crd_fetch, crd_store;
    logic [CORES-1:0] xi_kind;
    logic [CORES*BL2_LINE_W-1:0] xi_line;

    bl2_mp_top #(
        .CORES(CORES),
        .SLICES(SLICES),
        .SETS(SETS),
        .WAYS(WAYS),
        .LINKS(LINKS)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .die_id(2'(d)),
        .core_req_valid(req_valid[d]),
        .core_req_ready(req_ready[d]),
        .core_req_cmd(req_cmd[d]),
        .core_req_tag(req_tag[d]),
        .core_req_addr(req_addr[d]),
        .core_req_mask(req_mask[d]),
        .core_req_data(req_data[d]),
        .core_crd_fetch(crd_fetch),
        .core_crd_store(crd_store),
        .core_rsp_valid(rsp_valid[d]),
        .core_rsp_ready({CORES{1'b1}}),
        .core_rsp_tag(rsp_tag[d]),
        .core_rsp_status(rsp_status[d]),
        .core_rsp_beat(rsp_beat[d]),
        .core_rsp_data(rsp_data[d]),
        .core_xi_valid(xi_valid[d]),
        .core_xi_ready({CORES{1'b1}}),
        .core_xi_id(xi_id[d]),
        .core_xi_kind(xi_kind),
        .core_xi_line(xi_line),
        .core_xia_valid(xia_valid[d]),
        .core_xia_id(xia_id[d]),
        .lnk_tx_r1_valid(tx_r1_valid[d]),
        .lnk_tx_r1_hdr(tx_r1_hdr[d]),
        .lnk_tx_r1_data(tx_r1_data[d]),
        .lnk_tx_r1_ecc(tx_r1_ecc[d]),
        .lnk_tx_r2_valid(tx_r2_valid[d]),
        .lnk_tx_r2_hdr(tx_r2_hdr[d]),
        .lnk_tx_r2_data(tx_r2_data[d]),
        .lnk_rx_r1_valid(rx_r1_valid[d]),
        .lnk_rx_r1_hdr(rx_r1_hdr[d]),
        .lnk_rx_r1_data(rx_r1_data[d]),
        .lnk_rx_r1_ecc(rx_r1_ecc[d]),
        .lnk_rx_r2_valid(rx_r2_valid[d]),
        .lnk_rx_r2_hdr(rx_r2_hdr[d]),
        .lnk_rx_r2_data(rx_r2_data[d]),
        .m_axi_awvalid(m_awvalid),
        .m_axi_awready(m_awready),
        .m_axi_awid(m_awid),
        .m_axi_awaddr(m_awaddr),
        .m_axi_awlen(m_awlen),
        .m_axi_awsize(m_awsize),
        .m_axi_awburst(m_awburst),
        .m_axi_wvalid(m_wvalid),
        .m_axi_wready(m_wready),
        .m_axi_wdata(m_wdata),
        .m_axi_wstrb(m_wstrb),
        .m_axi_wlast(m_wlast),
        .m_axi_wuser(m_wuser),
        .m_axi_bvalid(m_bvalid),
        .m_axi_bready(m_bready),
        .m_axi_bid(m_bid),
        .m_axi_bresp(m_bresp),
        .m_axi_arvalid(m_arvalid),
        .m_axi_arready(m_arready),
        .m_axi_arid(m_arid),
        .m_axi_araddr(m_araddr),
        .m_axi_arlen(m_arlen),
        .m_axi_arsize(m_arsize),
        .m_axi_arburst(m_arburst),
        .m_axi_rvalid(m_rvalid),
        .m_axi_rready(m_rready),
        .m_axi_rid(m_rid),
        .m_axi_rdata(m_rdata),
        .m_axi_rresp(m_rresp),
        .m_axi_rlast(m_rlast),
        .m_axi_ruser(m_ruser),
        .s_axi_awvalid(1'b0),
        .s_axi_awready(),
        .s_axi_awid('0),
        .s_axi_awaddr('0),
        .s_axi_awlen('0),
        .s_axi_awsize('0),
        .s_axi_awburst('0),
        .s_axi_wvalid(1'b0),
        .s_axi_wready(),
        .s_axi_wdata('0),
        .s_axi_wstrb('0),
        .s_axi_wlast(1'b0),
        .s_axi_bvalid(),
        .s_axi_bready(1'b1),
        .s_axi_bid(),
        .s_axi_bresp(),
        .s_axi_arvalid(1'b0),
        .s_axi_arready(),
        .s_axi_arid('0),
        .s_axi_araddr('0),
        .s_axi_arlen('0),
        .s_axi_arsize('0),
        .s_axi_arburst('0),
        .s_axi_rvalid(),
        .s_axi_rready(1'b1),
        .s_axi_rid(),
        .s_axi_rdata(),
        .s_axi_rresp(),
        .s_axi_rlast(),
        .s_axi_ruser(),
        .apb_psel(psel),
        .apb_penable(penable),
        .apb_pwrite(pwrite),
        .apb_paddr(paddr),
        .apb_pwdata(pwdata),
        .apb_pstrb(pstrb),
        .apb_pprot(pprot),
        .apb_prdata(prdata),
        .apb_pready(pready),
        .apb_pslverr(pslverr),
        .irq_error(irq_error),
        .irq_fatal(irq_fatal)
    );

    bl2_axi_mem #(
        .ID_W(BL2_AXIM_ID_W)
    ) u_mem (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(m_awvalid),
        .awready(m_awready),
        .awid(m_awid),
        .awaddr(m_awaddr),
        .awlen(m_awlen),
        .awsize(m_awsize),
        .awburst(m_awburst),
        .wvalid(m_wvalid),
        .wready(m_wready),
        .wdata(m_wdata),
        .wstrb(m_wstrb),
        .wlast(m_wlast),
        .wuser(m_wuser),
        .bvalid(m_bvalid),
        .bready(m_bready),
        .bid(m_bid),
        .bresp(m_bresp),
        .arvalid(m_arvalid),
        .arready(m_arready),
        .arid(m_arid),
        .araddr(m_araddr),
        .arlen(m_arlen),
        .arsize(m_arsize),
        .arburst(m_arburst),
        .rvalid(m_rvalid),
        .rready(m_rready),
        .rid(m_rid),
        .rdata(m_rdata),
        .rresp(m_rresp),
        .rlast(m_rlast),
        .ruser(m_ruser),
        .progress(mem_progress)
    );

    bl2_apb_bfm #(
        .ADDR_W(BL2_APB_ADDR_W)
    ) u_apb (
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .pstrb(pstrb),
        .pprot(pprot),
        .prdata(prdata),
        .pready(pready),
        .pslverr(pslverr)
    );

    // XI answered at once, as a core with nothing to drain, or xi_ack_delay cycles later
    longint ack_due[CORES][$];
    logic [BL2_XI_ID_W-1:0] ack_id[CORES][$];
    longint ack_now;

    always @(posedge clk) begin
      ack_now = ack_now + 1;
      for (int c = 0; c < CORES; c++) begin
        xia_valid[d][c] <= 1'b0;
        if (!rst_n) begin
          xia_id[d][c*BL2_XI_ID_W+:BL2_XI_ID_W] <= '0;
          ack_due[c].delete();
          ack_id[c].delete();
        end else begin
          if (xi_valid[d][c]) begin
            ack_due[c].push_back(ack_now + xi_ack_delay[d][c]);
            ack_id[c].push_back(xi_id[d][c*BL2_XI_ID_W+:BL2_XI_ID_W]);
          end
          if (ack_due[c].size() != 0 && ack_due[c][0] <= ack_now) begin
            xia_valid[d][c] <= 1'b1;
            xia_id[d][c*BL2_XI_ID_W+:BL2_XI_ID_W] <= ack_id[c][0];
            void'(ack_due[c].pop_front());
            void'(ack_id[c].pop_front());
          end
        end
      end
    end
  end

  // FABRIC TRAFFIC SEEN ON THE WIRES
  // Broadcasts and data tags sent by each die are counted from the flit headers. With no bit
  // errors on the wires the link resends nothing, so each message is counted once.
  int unsigned n_bcast[DIES];
  int unsigned n_dtag[DIES];
  int unsigned n_bcast_mark[DIES];
  int unsigned n_dtag_mark[DIES];

  always @(posedge clk) begin
    for (int d = 0; d < DIES; d++) begin
      if (tx_r1_valid[d][LINK_OF[d]] && (tx_r1_hdr[d][LINK_OF[d]*FH+:3] == 3'd1)) n_bcast[d]++;
      if (tx_r2_valid[d][LINK_OF[d]] && (tx_r2_hdr[d][LINK_OF[d]*FH+:3] == 3'd4)) n_dtag[d]++;
    end
  end

  // APB ACCESS BY DIE
  task automatic apb_write(int d, logic [11:0] addr, logic [31:0] data);
    case (d)
      0: g_die[0].u_apb.write(addr, data);
      default: g_die[1].u_apb.write(addr, data);
    endcase
  endtask

  task automatic apb_read(int d, logic [11:0] addr, output logic [31:0] data);
    case (d)
      0: g_die[0].u_apb.read(addr, data);
      default: g_die[1].u_apb.read(addr, data);
    endcase
  endtask

  // MEMORY IMAGE
  // Each die's memory holds the lines homed on it. The bench writes a value that names the die
  // and the line into the home's memory, so data from a wrong source shows.
  function automatic int home_of(line_t line);
    return int'(line[HOME_SHIFT-6]);
  endfunction

  // Lines changed by stores keep their expected value here.
  ldata_t stored[line_t];

  function automatic ldata_t image(line_t line);
    if (stored.exists(line)) return stored[line];
    return background(line) ^ {{8{32'hD1E0_0000 | 32'(home_of(line))}}, {8{32'h0}}};
  endfunction

  function automatic void mem_poke(line_t line);
    case (home_of(line))
      0: g_die[0].u_mem.poke(line, image(line));
      default: g_die[1].u_mem.poke(line, image(line));
    endcase
  endfunction

  // ONE CORE REQUEST
  // The bench sends one request at a time per core, so a credit is always held.
  int unsigned checks;
  int unsigned failures;
  int unsigned next_tag;
  longint latency;

  initial begin
    for (int d = 0; d < DIES; d++) begin
      req_valid[d] = '0;
      req_cmd[d] = '0;
      req_tag[d] = '0;
      req_addr[d] = '0;
      req_mask[d] = '0;
      req_data[d] = '0;
    end
  end

  task automatic fetch(int d, int c, logic [3:0] cmd, line_t line, logic [2:0] want_status,
                       bit want_data);
    logic [BL2_TAG_W-1:0] tag;
    ldata_t got;
    logic [2:0] status;
    int beats;
    int waited;
    longint start;
    tag = BL2_TAG_W'(next_tag++);
    @(negedge clk);
    req_valid[d][c] = 1'b1;
    req_cmd[d][c*BL2_CMD_W+:BL2_CMD_W] = cmd;
    req_tag[d][c*BL2_TAG_W+:BL2_TAG_W] = tag;
    req_addr[d][c*BL2_PA_W+:BL2_PA_W] = {line, 6'd0};
    do @(posedge clk); while (!req_ready[d][c]);
    start = cycle;
    @(negedge clk);
    req_valid[d][c] = 1'b0;
    beats = 0;
    waited = 0;
    got = '0;
    status = ST_ERROR;
    while (beats < (want_data ? 2 : 1) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (rsp_valid[d][c] && (rsp_tag[d][c*BL2_TAG_W+:BL2_TAG_W] == tag)) begin
        if (beats == 0) latency = cycle - start;
        status = rsp_status[d][c*BL2_STAT_W+:BL2_STAT_W];
        got[rsp_beat[d][c]*256+:256] = rsp_data[d][c*256+:256];
        beats++;
        if (!two_beats(status)) break;
      end
    end
    checks++;
    if (waited >= TIMEOUT) begin
      failures++;
      $display("FAIL die %0d core %0d cmd %0d line 0x%0h: no response in %0d cycles", d, c, cmd, line,
               TIMEOUT);
    end else if (status != want_status) begin
      failures++;
      $display("FAIL die %0d core %0d cmd %0d line 0x%0h: status %0d, expected %0d, tag %0d, cycle %0d", d, c,
               cmd, line, status, want_status, tag, cycle);
    end else if (want_data && got != image(line)) begin
      failures++;
      $display("FAIL die %0d core %0d cmd %0d line 0x%0h: data from the wrong source at cycle %0d (got %h, expected %h, memory image %h, stored %0d)",
               d, c, cmd, line, cycle, got[63:0], image(line)[63:0],
               64'(background(line) ^ {{8{32'hD1E0_0000 | 32'(home_of(line))}}, {8{32'h0}}}), stored.exists(line));
    end else begin
      $display("tb_fabric: die %0d core %0d cmd %0d line 0x%0h home %0d status %0d after %0d cycles",
               d, c, cmd, line, home_of(line), status, latency);
    end
  endtask

  // A CEX may be granted read-only or exclusive, and either carries the line.
  task automatic fetch_any(int d, int c, logic [3:0] cmd, line_t line);
    logic [BL2_TAG_W-1:0] tag;
    ldata_t got;
    logic [2:0] status;
    int beats;
    int waited;
    tag = BL2_TAG_W'(next_tag++);
    @(negedge clk);
    req_valid[d][c] = 1'b1;
    req_cmd[d][c*BL2_CMD_W+:BL2_CMD_W] = cmd;
    req_tag[d][c*BL2_TAG_W+:BL2_TAG_W] = tag;
    req_addr[d][c*BL2_PA_W+:BL2_PA_W] = {line, 6'd0};
    do @(posedge clk); while (!req_ready[d][c]);
    @(negedge clk);
    req_valid[d][c] = 1'b0;
    beats = 0;
    waited = 0;
    got = '0;
    status = ST_ERROR;
    while (beats < ((cmd == CMD_PREFETCH) ? 1 : 2) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (rsp_valid[d][c] && (rsp_tag[d][c*BL2_TAG_W+:BL2_TAG_W] == tag)) begin
        status = rsp_status[d][c*BL2_STAT_W+:BL2_STAT_W];
        got[rsp_beat[d][c]*256+:256] = rsp_data[d][c*256+:256];
        beats++;
        if (!two_beats(status)) break;
      end
    end
    checks++;
    // A prefetch is answered DONE, or DROPPED on its first fabric reject.
    if (cmd == CMD_PREFETCH) begin
      if (status != ST_DONE && status != ST_DROPPED) begin
        failures++;
        $display("FAIL die %0d core %0d prefetch line 0x%0h: status %0d", d, c, line, status);
      end
    end else if ((status != ST_GRANT_RO && status != ST_GRANT_EX) || got != image(line)) begin
      failures++;
      $display("FAIL die %0d core %0d cmd %0d line 0x%0h: status %0d after %0d cycles, data %s", d, c,
               cmd, line, status, waited, (got == image(line)) ? "right" : "wrong");
    end
  endtask

  // ONE STORE
  // The store is answered DONE once merged, and the expected line takes the same bytes.
  task automatic store(int d, int c, line_t line, logic half, bmask_t mask, beat_t data);
    logic [BL2_TAG_W-1:0] tag;
    int waited;
    logic [2:0] status;
    ldata_t value;
    tag = BL2_TAG_W'(next_tag++);
    value = image(line);
    @(negedge clk);
    req_valid[d][c] = 1'b1;
    req_cmd[d][c*BL2_CMD_W+:BL2_CMD_W] = CMD_STORE;
    req_tag[d][c*BL2_TAG_W+:BL2_TAG_W] = tag;
    req_addr[d][c*BL2_PA_W+:BL2_PA_W] = {line, half, 5'd0};
    req_mask[d][c*BL2_BEAT_BYTES+:BL2_BEAT_BYTES] = mask;
    req_data[d][c*BL2_BEAT_W+:BL2_BEAT_W] = data;
    do @(posedge clk); while (!req_ready[d][c]);
    @(negedge clk);
    req_valid[d][c] = 1'b0;
    waited = 0;
    status = ST_ERROR;
    while (waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (rsp_valid[d][c] && (rsp_tag[d][c*BL2_TAG_W+:BL2_TAG_W] == tag)) begin
        status = rsp_status[d][c*BL2_STAT_W+:BL2_STAT_W];
        break;
      end
    end
    checks++;
    if (status != ST_DONE) begin
      failures++;
      $display("FAIL die %0d core %0d store line 0x%0h: status %0d after %0d cycles", d, c, line, status,
               waited);
    end else begin
      stored[line] = merge_half(value, half, mask, data);
      $display("tb_fabric: store die %0d core %0d line 0x%0h done at cycle %0d, word0 %h", d, c, line, cycle,
               stored[line][63:0]);
    end
  endtask

  // LINE NAMES
  // Line bits [1:0] pick the slice and bit 6 the home die.
  function automatic line_t line_at(int home, int slice, int index);
    line_t line;
    line = 42'h40_0000 + 42'(index) * 42'h80;
    line[1:0] = 2'(slice);
    line[HOME_SHIFT-6] = 1'(home);
    return line;
  endfunction

  // FINAL RESPONSE DROPPER
  // Final responses on die 0's link to die 1 are hidden from slice 0's requester while
  // drop_fresp counts down. The link has delivered them, so they are lost for good.
  int drop_fresp;
  int dropped_fresp;

  always @(negedge clk) begin
    if ((drop_fresp > 0) && g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.mux_frq_r2_dlv_valid[0] &&
        (g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.mux_r2_dlv_type[2:0] == 3'd3)) begin
      force g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.mux_frq_r2_dlv_valid = '0;
      drop_fresp--;
      dropped_fresp++;
      @(negedge clk);
      release g_die[0].u_dut.u_die.g_slice[0].u_slice.g_fabric.u_freq.mux_frq_r2_dlv_valid;
    end
  end

  // SEQUENCE
  int unsigned seed = 1;
  int rounds = 12;
  bit castout_only;
  int race_part;  // 1 or 2 runs half of the cast-out races alone

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("race_part=%d", race_part));
    castout_only = $test$plusargs("castout");
  end

  // REMOTE CAST-OUT
  // A line homed on the other die is stored on the sender and then pushed out of its set by
  // twenty local misses, so it leaves as a changed victim. With an empty home set the home
  // installs it and then reads it with no broadcast. With a home set filled by sixteen local
  // lines it goes to memory, and the home's read misses and takes memory data. Either way both
  // dies then read the stored bytes.
  function automatic line_t line_in_set(int home, int slice, int set, int index);
    line_t line;
    line = line_at(home, slice, index);
    line[5:2] = 4'(set);
    return line;
  endfunction

  task automatic castout_case(int sender, int round);
    int home;
    int slice;
    int set;
    line_t line;
    int unsigned bcast_before;
    home = 1 - sender;
    slice = (2 * sender + round) % SLICES;
    set = 4 + 2 * sender + round;
    line = line_in_set(home, slice, set, 200);
    mem_poke(line);
    fetch(sender, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
    store(sender, 0, line, 1'(round), 32'h0FF0_F00F, {8{32'hCA57_0000 | 32'(4 * sender + round)}});

    // home set full for the memory fallback
    if (round == 1) begin
      for (int i = 0; i < WAYS; i++) begin
        line_t other;
        other = line_in_set(home, slice, set, 300 + i);
        mem_poke(other);
        fetch(home, i % CORES, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
      end
    end

    for (int i = 0; i < WAYS + 4; i++) begin
      line_t other;
      other = line_in_set(sender, slice, set, 400 + i);
      mem_poke(other);
      fetch(sender, 1, CMD_FETCH_RO, other, ST_GRANT_RO, 1'b1);
    end
    repeat (2000) @(posedge clk);

    bcast_before = n_bcast[home];
    fetch(home, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    checks++;
    if ((round == 0) && (n_bcast[home] != bcast_before)) begin
      failures++;
      $display("FAIL die %0d broadcast for line 0x%0h, which its cast-out install should have made resident",
               home, line);
    end
    if ((round == 1) && (n_bcast[home] == bcast_before)) begin
      failures++;
      $display("FAIL die %0d read line 0x%0h with no broadcast, although its set was full", home, line);
    end
    fetch(sender, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
  endtask
  // The intervention cases add these broadcasts and data tags to those of the plain fetches.
  localparam int bcast_more[DIES] = '{5, 6};
  localparam int dtag_more[DIES] = '{6, 4};
  logic [31:0] status_word;

  initial begin
    int waited;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // configure both dies: home map, enable, then the facing link
    for (int d = 0; d < DIES; d++) begin
      apb_write(d, BL2_REG_HOME, (32'h44 << BL2_HOME_MAP_LSB) | HOME_SHIFT);
      // the backoff of the specification's contention measurement
      apb_write(d, BL2_REG_LIMITS, (BL2_LIMITS_RESET & ~32'h0000_FF00) | (32'd200 << BL2_LIMITS_BACKOFF_LSB));
      apb_write(d, BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
    end
    apb_write(0, BL2_REG_LINK_CTRL, 32'h1 << 0);
    apb_write(1, BL2_REG_LINK_CTRL, 32'h1 << 2);
    waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      apb_read(0, BL2_REG_STATUS, status_word);
    end while (!status_word[BL2_STATUS_LINK_UP_LSB] && waited < 20000);
    if (!status_word[BL2_STATUS_LINK_UP_LSB]) begin
      $display("FAIL link between die 0 and die 1 not up after %0d cycles", waited);
      failures++;
    end
    apb_read(1, BL2_REG_STATUS, status_word);
    if (!status_word[BL2_STATUS_LINK_UP_LSB + 2]) begin
      $display("FAIL die 1 link 2 not up");
      failures++;
    end
    repeat (50) @(posedge clk);
`include "cases_creq.svh"
`include "cases_csnp.svh"
`include "cases_fair.svh"
`include "cases_sysdebug.svh"
`include "cases_linkrec.svh"
`include "cases_castout_rules.svh"
`include "cases_fsnp_rules.svh"
`include "cases_abort_pass.svh"
`include "cases_freq_rules.svh"
`include "cases_cresp_xi.svh"
`include "cases_freqco.svh"

    if (castout_only) begin
      if (race_part == 0)
        for (int sender = 0; sender < DIES; sender++) begin
          castout_case(sender, 0);
          castout_case(sender, 1);
        end
`include "cases_fsnpco.svh"
      if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
      else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
      $finish;
    end

    // plain fetches, every command, both homes, from both dies and on every slice
    for (int req = 0; req < DIES; req++) begin
      for (int home = 0; home < DIES; home++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          line_t line;
          line = line_at(home, slice, req * 8 + 0);
          mem_poke(line);
          fetch(req, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
          line = line_at(home, slice, req * 8 + 1);
          mem_poke(line);
          fetch(req, 1, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
          line = line_at(home, slice, req * 8 + 2);
          mem_poke(line);
          fetch(req, 0, CMD_FETCH_CEX, line, ST_GRANT_RO, 1'b1);
          line = line_at(home, slice, req * 8 + 3);
          mem_poke(line);
          fetch(req, 1, CMD_PREFETCH, line, ST_DONE, 1'b0);
          // the prefetched line is now resident and hits locally
          fetch(req, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
        end
      end
    end

    // a second fetch of a line held by the same die hits with no fabric traffic
    fetch(0, 1, CMD_FETCH_RO, line_at(1, 2, 0), ST_GRANT_RO, 1'b1);

    // REMOTE INTERVENTION
    // A clean line read by the other die is sourced by its master with no XI.
    begin
      line_t line;
      line = line_at(0, 1, 0);  // die 0 holds it IM_RO from the first pass, home die 0
      fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      $display("tb_fabric: remote intervention, clean master, first beat after %0d cycles", latency);
      line = line_at(1, 3, 8);  // die 1 holds it IM_RO, home die 1
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      // both copies now read locally
      fetch(0, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // A changed line owned by a core of the other die: the owner is demoted first, and the new
    // master gets the stored data.
    begin
      line_t line;
      line = line_at(0, 2, 1);  // die 0 holds it IM_CX from the first pass, home die 0
      store(0, 1, line, 1'b1, 32'h0000_FF0F, {8{32'hC0DE_0001}});
      fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      $display("tb_fabric: remote intervention, owned changed line, first beat after %0d cycles",
               latency);
      fetch(1, 1, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // An exclusive fetch takes the line from the master and invalidates its copies.
    begin
      line_t line;
      line = line_at(1, 0, 0);  // die 0 holds it IM_RO, home die 1
      fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
      store(1, 0, line, 1'b0, 32'hFFFF_0000, {8{32'hC0DE_0002}});
      // the old master misses and reads the changed line back from the new owner
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // A CEX on an LC owner of the other die moves the line exclusive with its changes.
    begin
      line_t line;
      line = line_at(0, 3, 1);  // die 0 holds it IM_CX for core 1, home die 0
      store(0, 1, line, 1'b0, 32'h0000_00FF, {8{32'hC0DE_0003}});
      fetch(1, 1, CMD_FETCH_CEX, line, ST_GRANT_EX, 1'b1);
      store(1, 1, line, 1'b1, 32'hF000_0000, {8{32'hC0DE_0004}});
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // EXCLUSIVE UPGRADE
    // A read-only copy upgraded while the other die is master: the master's copies are
    // invalidated, the data it sends is not needed, and the local reader is invalidated too.
    begin
      line_t line;
      line = line_at(0, 1, 0);  // die 1 IM_MC_RO, die 0 MC_RO from the intervention above
      fetch(0, 1, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
      store(0, 1, line, 1'b0, 32'h0F00_0000, {8{32'hC0DE_0005}});
      fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // The master of a multicopy line upgrades on its own entry (Local IM Hit), and the read-only
    // copy on the home die is invalidated with no data moved.
    begin
      line_t line;
      line = line_at(1, 3, 8);  // die 0 IM_MC_RO, die 1 MC_RO, home die 1
      fetch(0, 1, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
      store(0, 1, line, 1'b1, 32'h0000_F000, {8{32'hC0DE_0006}});
      fetch(1, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
    end

    // CONTENTION
    // Both dies ask for one line in the same cycle. The lower die wins under rule 3, the other is
    // rejected and retries, and both end with the line's data. Broadcast and tag counts are checked
    // before this part, since the number of rejected attempts depends on the timing.
    repeat (200) @(posedge clk);
    for (int d = 0; d < DIES; d++) begin
      n_bcast_mark[d] = n_bcast[d];
      n_dtag_mark[d] = n_dtag[d];
    end
    for (int k = 0; k < 4; k++) begin
      line_t line;
      logic [3:0] cmd0;
      logic [3:0] cmd1;
      line = line_at(k % 2, k, 60 + k);
      mem_poke(line);
      cmd0 = (k < 2) ? CMD_FETCH_EX : CMD_FETCH_RO;
      cmd1 = (k == 0 || k == 2) ? CMD_FETCH_EX : CMD_FETCH_RO;
      fork
        fetch(0, 0, cmd0, line, (cmd0 == CMD_FETCH_EX) ? ST_GRANT_EX : ST_GRANT_RO, 1'b1);
        fetch(1, 0, cmd1, line, (cmd1 == CMD_FETCH_EX) ? ST_GRANT_EX : ST_GRANT_RO, 1'b1);
      join
    end

    // RANDOM ROUNDS
    // Every core of both dies fetches lines of a small pool at random, all at once, so that reads,
    // exclusive fetches, upgrades and interventions meet on the same lines. Between rounds one
    // core that was just granted a line exclusive stores to it, so the expected data moves on.
    // Data does not change inside a round, so every grant must carry the model's value.
    begin
      line_t pool[8];
      int unsigned rng;
      rng = 32'h1234_5678 ^ seed;
      for (int i = 0; i < 8; i++) begin
        pool[i] = line_at(i % 2, i % SLICES, 70 + i / SLICES);
        mem_poke(pool[i]);
      end
      for (int round = 0; round < rounds; round++) begin
        begin
          for (int w = 0; w < DIES * CORES; w++) begin
            automatic int d = w / CORES;
            automatic int c = w % CORES;
            automatic int unsigned local_rng = xorshift(rng) ^ (w * 32'h9E37_79B9);
            fork
              for (int op = 0; op < 4; op++) begin
                automatic line_t line = pool[xorshift(local_rng) % 8];
                automatic int pick = xorshift(local_rng) % 4;
                case (pick)
                  0: fetch(d, c, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
                  1: fetch(d, c, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
                  2: fetch_any(d, c, CMD_FETCH_CEX, line);
                  default: fetch_any(d, c, CMD_PREFETCH, line);
                endcase
              end
            join_none
          end
          wait fork;
        end
        begin
          line_t line;
          int d;
          int c;
          line = pool[xorshift(rng) % 8];
          d = xorshift(rng) % DIES;
          c = xorshift(rng) % CORES;
          fetch(d, c, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
          store(d, c, line, 1'(xorshift(rng)), bmask_t'(xorshift(rng)), {8{xorshift(rng)}});
        end
      end
    end

    // MISSING FINAL RESPONSES
    // With TO_FRESP cut to 600 cycles on die 0, the bench hides die 1's final responses from the
    // requester of die 0's slice 0: the first one, and then the first one and both resends. The
    // request must complete all the same, which shows when die 1 then takes the line exclusive,
    // because die 0 rejects it for as long as the request waits.
    repeat (200) @(posedge clk);
    apb_write(0, BL2_REG_TO_FRESP, 32'd600);
    for (int hidden = 1; hidden <= 3; hidden += 2) begin
      line_t line;
      line = line_at(1, 0, 90 + hidden);
      mem_poke(line);
      apb_write(0, BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
      drop_fresp = hidden;
      fetch(0, 0, CMD_FETCH_RO, line, ST_GRANT_RO, 1'b1);
      wait (drop_fresp == 0);
      fetch(1, 0, CMD_FETCH_EX, line, ST_GRANT_EX, 1'b1);
      checks++;
      if (dropped_fresp != hidden) begin
        failures++;
        $display("FAIL %0d final responses hidden from die 0, expected %0d", dropped_fresp, hidden);
      end

      // only the request that gave up is logged
      apb_read(0, BL2_REG_LOG_STATUS, status_word);
      checks++;
      if (status_word[BL2_LOG_VALID_BIT] != (hidden == 3)) begin
        failures++;
        $display("FAIL die 0 error log valid %0b after %0d hidden final responses", status_word[BL2_LOG_VALID_BIT],
                 hidden);
      end else if ((hidden == 3) && ((status_word[BL2_LOG_UNIT_LSB+:4] != BL2_UNIT_FREQ) ||
                                     (status_word[BL2_LOG_CODE_LSB+:8] != 8'd3))) begin
        failures++;
        $display("FAIL die 0 logged unit %0d code %0d, expected a final response time-out (unit 6, code 3)",
                 status_word[BL2_LOG_UNIT_LSB+:4], status_word[BL2_LOG_CODE_LSB+:8]);
      end
      dropped_fresp = 0;
    end
    apb_write(0, BL2_REG_TO_FRESP, BL2_TO_FRESP_RESET);

    // UNREACHABLE HOME
    // With the map changed so that some lines are homed on die 2, which has no link, a miss on
    // such a line combines as Miss with no die able to send memory data, and is answered POISON.
    repeat (200) @(posedge clk);
    for (int d = 0; d < DIES; d++) begin
      apb_write(d, BL2_REG_CTRL, 32'h0);
      apb_write(d, BL2_REG_HOME, (32'h64 << BL2_HOME_MAP_LSB) | HOME_SHIFT);
      apb_write(d, BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
    end
    begin
      line_t line;
      line = 42'h40_0000 + 42'h3000;
      line[7:6] = 2'b10;
      fetch(0, 0, CMD_FETCH_RO, line, ST_POISON, 1'b0);
      line[1:0] = 2'd1;
      fetch(1, 1, CMD_FETCH_EX, line, ST_POISON, 1'b0);
    end

    repeat (200) @(posedge clk);

    // every miss broadcast once, and every remote-homed miss served by its home's data tag
    for (int d = 0; d < DIES; d++) begin
      checks++;
      if (n_bcast_mark[d] != 4 * SLICES * DIES + bcast_more[d]) begin
        failures++;
        $display("FAIL die %0d sent %0d broadcasts, expected %0d", d, n_bcast_mark[d],
                 4 * SLICES * DIES + bcast_more[d]);
      end
      checks++;
      if (n_dtag_mark[d] != 4 * SLICES + dtag_more[d]) begin
        failures++;
        $display("FAIL die %0d sent %0d data tags, expected %0d", d, n_dtag_mark[d],
                 4 * SLICES + dtag_more[d]);
      end
      $display("tb_fabric: die %0d sent %0d broadcasts in the contention part", d,
               n_bcast[d] - n_bcast_mark[d]);
    end

    if (failures == 0 && checks > 0) $display("tb_fabric: PASS (%0d requests checked)", checks);
    else $display("tb_fabric: FAIL (%0d of %0d requests)", failures, checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(2 * 400000);
    $display("tb_fabric: FAIL watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
