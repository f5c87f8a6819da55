module tb_top;

  import bl2_tb_pkg::*;

`include "bl2_regs.vh"

  // BUILD
  // The default build is reduced to 64 sets per slice so that the init sweep and the
  // set-conflict tests stay short. BL2_TB_FULL runs the full 4096 sets. BL2_TB_COV, the
  // coverage build, has 16 core-request trackers per slice to shorten Verilator's C++ compile.
  // BL2_TB_LAYOUT is the layout build: two slices of 128 KB, four cores and one link.
  // BL2_TB_SMALL_POOLS keeps the MP build but takes the proof build's smallest pools: two ways,
  // three cast-out trackers per slice (the smallest legal pool) and two posted-write-buffer lines.
`ifdef BL2_TB_FULL
  localparam int SETS = 4096;
`elsif BL2_TB_LAYOUT
  localparam int SETS = 128;
`else
  localparam int SETS = 64;
`endif
`ifdef BL2_TB_LAYOUT
  localparam int CORES = 4;
  localparam int SLICES = 2;
`else
  localparam int CORES = 16;
  localparam int SLICES = 4;
`endif
`ifdef BL2_TB_SMALL_POOLS
  localparam int WAYS = 2;
  localparam int CO_TRK = 3;
  localparam int PWB_LINES = 2;
`else
  localparam int WAYS = 16;
  localparam int CO_TRK = 16;
  localparam int PWB_LINES = 48;
`endif
`ifdef BL2_TB_COV
  localparam int LFC_TRK = 16;
`else
  localparam int LFC_TRK = 48;
`endif
`ifdef BL2_TB_UP
  localparam int AXIS_PORTS = 2;
  localparam string BUILD = "UP";
`else
  localparam int AXIS_PORTS = 1;
`ifdef BL2_TB_LAYOUT
  localparam int LINKS = 1;
  localparam string BUILD = "MP layout";
`else
  localparam int LINKS = 3;
  localparam string BUILD = "MP";
`endif
`endif
  localparam int REMOTE_DIES = 3;
  localparam int SET_W = $clog2(SETS);
  localparam int SLICE_W = $clog2(SLICES);
  localparam int ID_W = BL2_AXIS_ID_W;

  // Lines used by the tests start here, well inside the configured legal range.
  localparam line_t BASE_LINE = 42'h000_0010_0000;
  localparam line_t ADDR_HI_LINE = 42'h000_4000_0000;

  // CLOCK AND RESET
  // Reset starts high and falls at time 1, before the first clock edge at time 3, so that
  // every flop sees the falling edge after the start state (X or random) is in place.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle;

  initial begin
    #2;
    forever #1 clk = ~clk;
  end
  always @(posedge clk) cycle++;

  // CORE PORTS
  logic [CORES-1:0] core_req_valid;
  logic [CORES-1:0] core_req_ready;
  logic [CORES*BL2_CMD_W-1:0] core_req_cmd;
  logic [CORES*BL2_TAG_W-1:0] core_req_tag;
  logic [CORES*BL2_PA_W-1:0] core_req_addr;
  logic [CORES*BL2_BEAT_BYTES-1:0] core_req_mask;
  logic [CORES*BL2_BEAT_W-1:0] core_req_data;
  logic [CORES*SLICES-1:0] core_crd_fetch;
  logic [CORES*SLICES-1:0] core_crd_store;
  logic [CORES-1:0] core_rsp_valid;
  logic [CORES-1:0] core_rsp_ready;
  logic [CORES*BL2_TAG_W-1:0] core_rsp_tag;
  logic [CORES*BL2_STAT_W-1:0] core_rsp_status;
  logic [CORES-1:0] core_rsp_beat;
  logic [CORES*BL2_BEAT_W-1:0] core_rsp_data;
  logic [CORES-1:0] core_xi_valid;
  logic [CORES-1:0] core_xi_ready;
  logic [CORES*BL2_XI_ID_W-1:0] core_xi_id;
  logic [CORES-1:0] core_xi_kind;
  logic [CORES*BL2_LINE_W-1:0] core_xi_line;
  logic [CORES-1:0] core_xia_valid;
  logic [CORES*BL2_XI_ID_W-1:0] core_xia_id;
  logic [CORES-1:0] core_progress;

  // AXI MASTER TO MEMORY
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [BL2_AXIM_ID_W-1:0] m_axi_awid;
  logic [BL2_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [BL2_AXI_DATA_W-1:0] m_axi_wdata;
  logic [BL2_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic [BL2_AXI_USER_W-1:0] m_axi_wuser;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [BL2_AXIM_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [BL2_AXIM_ID_W-1:0] m_axi_arid;
  logic [BL2_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [BL2_AXIM_ID_W-1:0] m_axi_rid;
  logic [BL2_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [BL2_AXI_USER_W-1:0] m_axi_ruser;
  logic mem_progress;

  // AXI SLAVES FOR DMA
  logic [AXIS_PORTS-1:0] s_axi_awvalid;
  logic [AXIS_PORTS-1:0] s_axi_awready;
  logic [AXIS_PORTS*ID_W-1:0] s_axi_awid;
  logic [AXIS_PORTS*BL2_AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [AXIS_PORTS*8-1:0] s_axi_awlen;
  logic [AXIS_PORTS*3-1:0] s_axi_awsize;
  logic [AXIS_PORTS*2-1:0] s_axi_awburst;
  logic [AXIS_PORTS-1:0] s_axi_wvalid;
  logic [AXIS_PORTS-1:0] s_axi_wready;
  logic [AXIS_PORTS*BL2_AXI_DATA_W-1:0] s_axi_wdata;
  logic [AXIS_PORTS*BL2_AXI_STRB_W-1:0] s_axi_wstrb;
  logic [AXIS_PORTS-1:0] s_axi_wlast;
  logic [AXIS_PORTS-1:0] s_axi_bvalid;
  logic [AXIS_PORTS-1:0] s_axi_bready;
  logic [AXIS_PORTS*ID_W-1:0] s_axi_bid;
  logic [AXIS_PORTS*2-1:0] s_axi_bresp;
  logic [AXIS_PORTS-1:0] s_axi_arvalid;
  logic [AXIS_PORTS-1:0] s_axi_arready;
  logic [AXIS_PORTS*ID_W-1:0] s_axi_arid;
  logic [AXIS_PORTS*BL2_AXI_ADDR_W-1:0] s_axi_araddr;
  logic [AXIS_PORTS*8-1:0] s_axi_arlen;
  logic [AXIS_PORTS*3-1:0] s_axi_arsize;
  logic [AXIS_PORTS*2-1:0] s_axi_arburst;
  logic [AXIS_PORTS-1:0] s_axi_rvalid;
  logic [AXIS_PORTS-1:0] s_axi_rready;
  logic [AXIS_PORTS*ID_W-1:0] s_axi_rid;
  logic [AXIS_PORTS*BL2_AXI_DATA_W-1:0] s_axi_rdata;
  logic [AXIS_PORTS*2-1:0] s_axi_rresp;
  logic [AXIS_PORTS-1:0] s_axi_rlast;
  logic [AXIS_PORTS*BL2_AXI_USER_W-1:0] s_axi_ruser;
  logic [AXIS_PORTS-1:0] dma_progress;

  // APB AND INTERRUPTS
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [BL2_APB_ADDR_W-1:0] apb_paddr;
  logic [BL2_APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [BL2_APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq_error;
  logic irq_fatal;

  logic [BL2_DIE_W-1:0] die_id = '0;

  // DEVICE UNDER TEST
`ifdef BL2_TB_UP
  bl2_up_top #(
      .CORES(CORES),
      .SLICES(SLICES),
      .SETS(SETS),
      .WAYS(WAYS),
      .AXIS_PORTS(AXIS_PORTS),
      .LFC_TRK(LFC_TRK)
  ) u_dut (
`else
  // Each link goes through a wire model to a remote-die BFM. The BFMs stay silent until a
  // fabric test enables them with the links, so the other tests see idle receive inputs.
  // The layout build keeps all three remote dies, so that the shared test files elaborate, and
  // ties the transmit side of the dies without a link low. A test that reaches such a die fails
  // when its link does not come up.
  logic [REMOTE_DIES-1:0] lnk_tx_r1_valid;
  logic [REMOTE_DIES*47-1:0] lnk_tx_r1_hdr;
  logic [REMOTE_DIES*BL2_BEAT_W-1:0] lnk_tx_r1_data;
  logic [REMOTE_DIES*32-1:0] lnk_tx_r1_ecc;
  logic [REMOTE_DIES-1:0] lnk_tx_r2_valid;
  logic [REMOTE_DIES*47-1:0] lnk_tx_r2_hdr;
  logic [REMOTE_DIES*64-1:0] lnk_tx_r2_data;
  logic [REMOTE_DIES-1:0] lnk_rx_r1_valid;
  logic [REMOTE_DIES*47-1:0] lnk_rx_r1_hdr;
  logic [REMOTE_DIES*BL2_BEAT_W-1:0] lnk_rx_r1_data;
  logic [REMOTE_DIES*32-1:0] lnk_rx_r1_ecc;
  logic [REMOTE_DIES-1:0] lnk_rx_r2_valid;
  logic [REMOTE_DIES*47-1:0] lnk_rx_r2_hdr;
  logic [REMOTE_DIES*64-1:0] lnk_rx_r2_data;
  logic [REMOTE_DIES-1:0] die_progress;

  if (LINKS < REMOTE_DIES) begin : g_no_link
    assign lnk_tx_r1_valid[REMOTE_DIES-1:LINKS] = '0;
    assign lnk_tx_r1_hdr[REMOTE_DIES*47-1:LINKS*47] = '0;
    assign lnk_tx_r1_data[REMOTE_DIES*BL2_BEAT_W-1:LINKS*BL2_BEAT_W] = '0;
    assign lnk_tx_r1_ecc[REMOTE_DIES*32-1:LINKS*32] = '0;
    assign lnk_tx_r2_valid[REMOTE_DIES-1:LINKS] = '0;
    assign lnk_tx_r2_hdr[REMOTE_DIES*47-1:LINKS*47] = '0;
    assign lnk_tx_r2_data[REMOTE_DIES*64-1:LINKS*64] = '0;
  end

  // REMOTE DIES
  // Link l of die 0 reaches die l + 1.
  for (genvar l = 0; l < REMOTE_DIES; l++) begin : g_die
    logic         tx_r1_valid;
    logic [46:0]  tx_r1_hdr;
    logic [255:0] tx_r1_data;
    logic [31:0]  tx_r1_ecc;
    logic         tx_r2_valid;
    logic [46:0]  tx_r2_hdr;
    logic [63:0]  tx_r2_data;
    logic         rx_r1_valid;
    logic [46:0]  rx_r1_hdr;
    logic [255:0] rx_r1_data;
    logic [31:0]  rx_r1_ecc;
    logic         rx_r2_valid;
    logic [46:0]  rx_r2_hdr;
    logic [63:0]  rx_r2_data;

    bl2_fab_wire #(
        .DELAY(24),
        .SALT(l)
    ) u_wire (
        .clk(clk),
        .a_tx_r1_valid(lnk_tx_r1_valid[l]),
        .a_tx_r1_hdr(lnk_tx_r1_hdr[l*47 +: 47]),
        .a_tx_r1_data(lnk_tx_r1_data[l*BL2_BEAT_W +: BL2_BEAT_W]),
        .a_tx_r1_ecc(lnk_tx_r1_ecc[l*32 +: 32]),
        .a_tx_r2_valid(lnk_tx_r2_valid[l]),
        .a_tx_r2_hdr(lnk_tx_r2_hdr[l*47 +: 47]),
        .a_tx_r2_data(lnk_tx_r2_data[l*64 +: 64]),
        .b_tx_r1_valid(tx_r1_valid),
        .b_tx_r1_hdr(tx_r1_hdr),
        .b_tx_r1_data(tx_r1_data),
        .b_tx_r1_ecc(tx_r1_ecc),
        .b_tx_r2_valid(tx_r2_valid),
        .b_tx_r2_hdr(tx_r2_hdr),
        .b_tx_r2_data(tx_r2_data),
        .a_rx_r1_valid(lnk_rx_r1_valid[l]),
        .a_rx_r1_hdr(lnk_rx_r1_hdr[l*47 +: 47]),
        .a_rx_r1_data(lnk_rx_r1_data[l*BL2_BEAT_W +: BL2_BEAT_W]),
        .a_rx_r1_ecc(lnk_rx_r1_ecc[l*32 +: 32]),
        .a_rx_r2_valid(lnk_rx_r2_valid[l]),
        .a_rx_r2_hdr(lnk_rx_r2_hdr[l*47 +: 47]),
        .a_rx_r2_data(lnk_rx_r2_data[l*64 +: 64]),
        .b_rx_r1_valid(rx_r1_valid),
        .b_rx_r1_hdr(rx_r1_hdr),
        .b_rx_r1_data(rx_r1_data),
        .b_rx_r1_ecc(rx_r1_ecc),
        .b_rx_r2_valid(rx_r2_valid),
        .b_rx_r2_hdr(rx_r2_hdr),
        .b_rx_r2_data(rx_r2_data)
    );

    bl2_rdie_bfm #(
        .DIE(l + 1),
        .PEER(0)
    ) u_bfm (
        .clk(clk),
        .rst_n(rst_n),
        .tx_r1_valid(tx_r1_valid),
        .tx_r1_hdr(tx_r1_hdr),
        .tx_r1_data(tx_r1_data),
        .tx_r1_ecc(tx_r1_ecc),
        .tx_r2_valid(tx_r2_valid),
        .tx_r2_hdr(tx_r2_hdr),
        .tx_r2_data(tx_r2_data),
        .rx_r1_valid(rx_r1_valid),
        .rx_r1_hdr(rx_r1_hdr),
        .rx_r1_data(rx_r1_data),
        .rx_r1_ecc(rx_r1_ecc),
        .rx_r2_valid(rx_r2_valid),
        .rx_r2_hdr(rx_r2_hdr),
        .rx_r2_data(rx_r2_data),
        .progress(die_progress[l])
    );
  end

  // The synthesized netlist has its parameters built in, so it is instantiated without them.
  bl2_mp_top
`ifndef BL2_TB_NETLIST
  #(
      .CORES(CORES),
      .SLICES(SLICES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LINKS(LINKS),
      .AXIS_PORTS(AXIS_PORTS),
      .LFC_TRK(LFC_TRK),
      .CO_TRK(CO_TRK),
      .PWB_LINES(PWB_LINES)
  )
`endif
  u_dut (
      .lnk_tx_r1_valid(lnk_tx_r1_valid[LINKS-1:0]),
      .lnk_tx_r1_hdr(lnk_tx_r1_hdr[LINKS*47-1:0]),
      .lnk_tx_r1_data(lnk_tx_r1_data[LINKS*BL2_BEAT_W-1:0]),
      .lnk_tx_r1_ecc(lnk_tx_r1_ecc[LINKS*32-1:0]),
      .lnk_tx_r2_valid(lnk_tx_r2_valid[LINKS-1:0]),
      .lnk_tx_r2_hdr(lnk_tx_r2_hdr[LINKS*47-1:0]),
      .lnk_tx_r2_data(lnk_tx_r2_data[LINKS*64-1:0]),
      .lnk_rx_r1_valid(lnk_rx_r1_valid[LINKS-1:0]),
      .lnk_rx_r1_hdr(lnk_rx_r1_hdr[LINKS*47-1:0]),
      .lnk_rx_r1_data(lnk_rx_r1_data[LINKS*BL2_BEAT_W-1:0]),
      .lnk_rx_r1_ecc(lnk_rx_r1_ecc[LINKS*32-1:0]),
      .lnk_rx_r2_valid(lnk_rx_r2_valid[LINKS-1:0]),
      .lnk_rx_r2_hdr(lnk_rx_r2_hdr[LINKS*47-1:0]),
      .lnk_rx_r2_data(lnk_rx_r2_data[LINKS*64-1:0]),
`endif
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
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
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq_error(irq_error),
      .irq_fatal(irq_fatal)
  );

  // CORE BFMS
  for (genvar c = 0; c < CORES; c++) begin : g_core
    bl2_core_bfm #(
        .CORE_ID(c),
        .SLICES(SLICES),
        .FETCH_CREDITS(BL2_DEF_FETCH_CREDITS),
        .STORE_CREDITS(BL2_DEF_STORE_CREDITS)
    ) u_bfm (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(core_req_valid[c]),
        .req_ready(core_req_ready[c]),
        .req_cmd(core_req_cmd[c*BL2_CMD_W +: BL2_CMD_W]),
        .req_tag(core_req_tag[c*BL2_TAG_W +: BL2_TAG_W]),
        .req_addr(core_req_addr[c*BL2_PA_W +: BL2_PA_W]),
        .req_mask(core_req_mask[c*BL2_BEAT_BYTES +: BL2_BEAT_BYTES]),
        .req_data(core_req_data[c*BL2_BEAT_W +: BL2_BEAT_W]),
        .crd_fetch(core_crd_fetch[c*SLICES +: SLICES]),
        .crd_store(core_crd_store[c*SLICES +: SLICES]),
        .rsp_valid(core_rsp_valid[c]),
        .rsp_ready(core_rsp_ready[c]),
        .rsp_tag(core_rsp_tag[c*BL2_TAG_W +: BL2_TAG_W]),
        .rsp_status(core_rsp_status[c*BL2_STAT_W +: BL2_STAT_W]),
        .rsp_beat(core_rsp_beat[c]),
        .rsp_data(core_rsp_data[c*BL2_BEAT_W +: BL2_BEAT_W]),
        .xi_valid(core_xi_valid[c]),
        .xi_ready(core_xi_ready[c]),
        .xi_id(core_xi_id[c*BL2_XI_ID_W +: BL2_XI_ID_W]),
        .xi_kind(core_xi_kind[c]),
        .xi_line(core_xi_line[c*BL2_LINE_W +: BL2_LINE_W]),
        .xia_valid(core_xia_valid[c]),
        .xia_id(core_xia_id[c*BL2_XI_ID_W +: BL2_XI_ID_W]),
        .progress(core_progress[c])
    );
  end

  // MEMORY
  bl2_axi_mem #(
      .ID_W(BL2_AXIM_ID_W),
      .READ_LATENCY(120)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wuser(m_axi_wuser),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .ruser(m_axi_ruser),
      .progress(mem_progress)
  );

  // DMA MASTERS
  for (genvar p = 0; p < AXIS_PORTS; p++) begin : g_dma
    bl2_dma_bfm #(
        .PORT(p),
        .ID_W(ID_W),
        .MAX_READS(BL2_AXIS_RD_OUT),
        .MAX_WRITES(BL2_AXIS_WR_OUT)
    ) u_bfm (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(s_axi_awvalid[p]),
        .awready(s_axi_awready[p]),
        .awid(s_axi_awid[p*ID_W +: ID_W]),
        .awaddr(s_axi_awaddr[p*BL2_AXI_ADDR_W +: BL2_AXI_ADDR_W]),
        .awlen(s_axi_awlen[p*8 +: 8]),
        .awsize(s_axi_awsize[p*3 +: 3]),
        .awburst(s_axi_awburst[p*2 +: 2]),
        .wvalid(s_axi_wvalid[p]),
        .wready(s_axi_wready[p]),
        .wdata(s_axi_wdata[p*BL2_AXI_DATA_W +: BL2_AXI_DATA_W]),
        .wstrb(s_axi_wstrb[p*BL2_AXI_STRB_W +: BL2_AXI_STRB_W]),
        .wlast(s_axi_wlast[p]),
        .bvalid(s_axi_bvalid[p]),
        .bready(s_axi_bready[p]),
        .bid(s_axi_bid[p*ID_W +: ID_W]),
        .bresp(s_axi_bresp[p*2 +: 2]),
        .arvalid(s_axi_arvalid[p]),
        .arready(s_axi_arready[p]),
        .arid(s_axi_arid[p*ID_W +: ID_W]),
        .araddr(s_axi_araddr[p*BL2_AXI_ADDR_W +: BL2_AXI_ADDR_W]),
        .arlen(s_axi_arlen[p*8 +: 8]),
        .arsize(s_axi_arsize[p*3 +: 3]),
        .arburst(s_axi_arburst[p*2 +: 2]),
        .rvalid(s_axi_rvalid[p]),
        .rready(s_axi_rready[p]),
        .rid(s_axi_rid[p*ID_W +: ID_W]),
        .rdata(s_axi_rdata[p*BL2_AXI_DATA_W +: BL2_AXI_DATA_W]),
        .rresp(s_axi_rresp[p*2 +: 2]),
        .rlast(s_axi_rlast[p]),
        .ruser(s_axi_ruser[p*BL2_AXI_USER_W +: BL2_AXI_USER_W]),
        .progress(dma_progress[p])
    );
  end

  // APB
  bl2_apb_bfm #(
      .ADDR_W(BL2_APB_ADDR_W)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr)
  );

  // WATCHDOG
  logic any_progress;

`ifdef BL2_TB_UP
  assign any_progress = |core_progress || mem_progress || |dma_progress ||
                        (apb_psel && apb_penable && apb_pready);
`else
  assign any_progress = |core_progress || mem_progress || |dma_progress || |die_progress ||
                        (apb_psel && apb_penable && apb_pready);
`endif

  bl2_watchdog u_watchdog (
      .clk(clk),
      .rst_n(rst_n),
      .progress(any_progress)
  );

  // OWNERSHIP CHECK AT THE PORTS
  // Each grant taken by a core is compared, half a cycle later, with the copies that
  // the other cores' BFMs hold at that moment.
  logic [CORES-1:0] grant_conflict;

  function automatic int core_hold(int c, line_t line);
    case (c)
      0: return g_core[0].u_bfm.hold_state(line);
      1: return g_core[1].u_bfm.hold_state(line);
      2: return g_core[2].u_bfm.hold_state(line);
      3: return g_core[3].u_bfm.hold_state(line);
`ifndef BL2_TB_LAYOUT
      4: return g_core[4].u_bfm.hold_state(line);
      5: return g_core[5].u_bfm.hold_state(line);
      6: return g_core[6].u_bfm.hold_state(line);
      7: return g_core[7].u_bfm.hold_state(line);
      8: return g_core[8].u_bfm.hold_state(line);
      9: return g_core[9].u_bfm.hold_state(line);
      10: return g_core[10].u_bfm.hold_state(line);
      11: return g_core[11].u_bfm.hold_state(line);
      12: return g_core[12].u_bfm.hold_state(line);
      13: return g_core[13].u_bfm.hold_state(line);
      14: return g_core[14].u_bfm.hold_state(line);
      15: return g_core[15].u_bfm.hold_state(line);
`endif
      default: return HOLD_NONE;
    endcase
  endfunction

  logic [CORES-1:0] took_grant;
  logic [CORES-1:0] grant_ex;
  line_t            grant_line[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_own
    always @(posedge clk) begin
      took_grant[c] <= rst_n && core_rsp_valid[c] && core_rsp_ready[c] && core_rsp_beat[c] &&
                       (core_rsp_status[c*BL2_STAT_W +: BL2_STAT_W] == ST_GRANT_EX ||
                        core_rsp_status[c*BL2_STAT_W +: BL2_STAT_W] == ST_GRANT_RO);
      grant_line[c] <= g_core[c].u_bfm.outst[core_rsp_tag[c*BL2_TAG_W +: BL2_TAG_W]].line;
      grant_ex[c] <= core_rsp_status[c*BL2_STAT_W +: BL2_STAT_W] == ST_GRANT_EX;
    end

    a_single_owner: assert property (@(posedge clk) disable iff (!rst_n) !grant_conflict[c])
    else tb_fail("sva", $sformatf("core %0d took a grant of a line that another core holds in conflict", c));
  end

  always @(negedge clk) begin
    logic [CORES-1:0] conflict;
    conflict = '0;
    for (int c = 0; c < CORES; c++)
      if (took_grant[c])
        for (int o = 0; o < CORES; o++)
          if (o != c) begin
            int held;
            held = core_hold(o, grant_line[c]);
            if (held == HOLD_EX || (grant_ex[c] && held != HOLD_NONE)) conflict[c] = 1'b1;
          end
    grant_conflict <= conflict;
  end

  // PORT PROTOCOL CHECKS
`ifdef BL2_TB_UP
  bind bl2_up_top bl2_port_checker #(
      .CORES(CORES),
      .SLICES(SLICES),
      .AXIS_PORTS(AXIS_PORTS)
  ) u_port_checker (.*);
`elsif BL2_TB_NETLIST
  // A bind takes its parameter values in the scope of the bound module, and the netlist has no
  // parameters, so the layout build's sizes are given as numbers and checked against the
  // testbench's own.
  bind bl2_mp_top bl2_port_checker #(
      .CORES(4),
      .SLICES(2),
      .AXIS_PORTS(1)
  ) u_port_checker (.*);

  bind bl2_mp_top bl2_known_checker #(
      .CORES(4),
      .LINKS(1),
      .AXIS_PORTS(1)
  ) u_known_checker (.*);

  initial begin
    if (CORES != 4 || SLICES != 2 || LINKS != 1 || AXIS_PORTS != 1)
      tb_fail("tb", "the netlist checkers' sizes differ from the layout build's");
  end
`else
  bind bl2_mp_top bl2_port_checker #(
      .CORES(CORES),
      .SLICES(SLICES),
      .AXIS_PORTS(AXIS_PORTS)
  ) u_port_checker (.*);

  // CONTROL OUTPUTS KNOWN
  bind bl2_mp_top bl2_known_checker #(
      .CORES(CORES),
      .LINKS(LINKS),
      .AXIS_PORTS(AXIS_PORTS)
  ) u_known_checker (.*);
`endif

  // TEST CONTROL
  string test_name;
  int unsigned seed = 1;

`include "bl2_tb_util.svh"
`include "bl2_tests_basic.svh"
`include "bl2_tests_review.svh"
`include "bl2_tests_random.svh"
`ifndef BL2_TB_UP
`include "bl2_tests_fabric.svh"
`endif
`include "bl2_test_list.svh"

  always @(posedge u_watchdog.tripped) begin
    $display("tb: requests in flight when the watchdog tripped:");
    for (int c = 0; c < CORES; c++) `BL2_CORE(c, dump_state())
    for (int p = 0; p < AXIS_PORTS; p++) `BL2_DMA(p, dump_state())
    $display("  memory: %0d reads waiting to return, %0d writes waiting for data, %0d for a response",
             u_mem.reads.size() + u_mem.r_busy, u_mem.aws.size(), u_mem.writes_due.size() + u_mem.b_busy);
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    bl2_ref_model::verbose = $test$plusargs("verbose");
    $display("tb: test %s, %s build, %0d sets, seed %0d", test_name, BUILD, SETS, seed);
    reset_block(test_name != "regs_reset");
    run_test();
    finish_test();
  end

endmodule
