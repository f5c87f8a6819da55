module tb_sys;

  import bl2_tb_pkg::*;

`include "bl2_regs.vh"

  // SYSTEM SIZE
  // Each die has four cores, or sixteen with BL2_SYS_CORES16, and the core BFMs of every die
  // share the one reference model of line values and private copies, which holds 64 cores.
`ifdef BL2_SYS4
  localparam int DIES = 4;
`else
  localparam int DIES = 2;
`endif
`ifdef BL2_SYS_CORES16
  localparam int CORES = 16;
`else
  localparam int CORES = 4;
`endif
  localparam int SYS_CORES = DIES * CORES;
  localparam int SLICES = 4;
  localparam int SETS = 64;
`ifdef BL2_SYS_SMALL
  localparam int WAYS = 2;
  localparam int CO_TRK = 3;
  localparam int PWB_LINES = 2;
`else
  localparam int WAYS = 16;
  localparam int CO_TRK = 16;
  localparam int PWB_LINES = 48;
`endif
  localparam int LINKS = 3;
  localparam int AXIS_PORTS = 1;
  localparam int LFC_TRK = 48;
  localparam int SET_W = $clog2(SETS);
  localparam int SLICE_W = $clog2(SLICES);
  localparam int ID_W = BL2_AXIS_ID_W;
  localparam int HDR_W = 47;
  localparam int R1_ECC_W = 32;
  localparam int R2_W = 64;

  localparam line_t BASE_LINE = 42'h000_0010_0000;
  localparam line_t ADDR_HI_LINE = 42'h000_4000_0000;

  // The home die is picked by the two lowest tag bits, PA[15:14] with 64 sets, and entry i
  // of the map names die i modulo the die count.
  localparam int HOME_SHIFT = 6 + SLICE_W + SET_W;
  localparam logic [7:0] HOME_MAP = DIES == 4 ? 8'he4 : 8'h44;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic [DIES-1:0] rst_n = '1;
  longint cycle;

  initial begin
    #2;
    forever #1 clk = ~clk;
  end
  always @(posedge clk) cycle++;

  // CORE PORTS OF ALL DIES
  // Global core g is core g mod CORES of die g / CORES.
  logic [SYS_CORES-1:0] core_req_valid;
  logic [SYS_CORES-1:0] core_req_ready;
  logic [SYS_CORES*BL2_CMD_W-1:0] core_req_cmd;
  logic [SYS_CORES*BL2_TAG_W-1:0] core_req_tag;
  logic [SYS_CORES*BL2_PA_W-1:0] core_req_addr;
  logic [SYS_CORES*BL2_BEAT_BYTES-1:0] core_req_mask;
  logic [SYS_CORES*BL2_BEAT_W-1:0] core_req_data;
  logic [SYS_CORES*SLICES-1:0] core_crd_fetch;
  logic [SYS_CORES*SLICES-1:0] core_crd_store;
  logic [SYS_CORES-1:0] core_rsp_valid;
  logic [SYS_CORES-1:0] core_rsp_ready;
  logic [SYS_CORES*BL2_TAG_W-1:0] core_rsp_tag;
  logic [SYS_CORES*BL2_STAT_W-1:0] core_rsp_status;
  logic [SYS_CORES-1:0] core_rsp_beat;
  logic [SYS_CORES*BL2_BEAT_W-1:0] core_rsp_data;
  logic [SYS_CORES-1:0] core_xi_valid;
  logic [SYS_CORES-1:0] core_xi_ready;
  logic [SYS_CORES*BL2_XI_ID_W-1:0] core_xi_id;
  logic [SYS_CORES-1:0] core_xi_kind;
  logic [SYS_CORES*BL2_LINE_W-1:0] core_xi_line;
  logic [SYS_CORES-1:0] core_xia_valid;
  logic [SYS_CORES*BL2_XI_ID_W-1:0] core_xia_id;
  logic [SYS_CORES-1:0] core_progress;

  // MEMORY PORTS OF ALL DIES
  logic [DIES-1:0] m_axi_awvalid;
  logic [DIES-1:0] m_axi_awready;
  logic [DIES*BL2_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [DIES-1:0] m_axi_wvalid;
  logic [DIES-1:0] m_axi_wready;
  logic [DIES*BL2_AXI_DATA_W-1:0] m_axi_wdata;
  logic [DIES-1:0] m_axi_wlast;
  logic [DIES*BL2_AXI_USER_W-1:0] m_axi_wuser;
  logic [DIES-1:0] m_axi_arvalid;
  logic [DIES-1:0] m_axi_arready;
  logic [DIES*BL2_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [DIES-1:0] mem_progress;

  // LINK PORTS OF ALL DIES
  // Field d*LINKS+l belongs to link l of die d.
  logic [DIES*LINKS-1:0] lnk_tx_r1_valid;
  logic [DIES*LINKS*HDR_W-1:0] lnk_tx_r1_hdr;
  logic [DIES*LINKS*BL2_BEAT_W-1:0] lnk_tx_r1_data;
  logic [DIES*LINKS*R1_ECC_W-1:0] lnk_tx_r1_ecc;
  logic [DIES*LINKS-1:0] lnk_tx_r2_valid;
  logic [DIES*LINKS*HDR_W-1:0] lnk_tx_r2_hdr;
  logic [DIES*LINKS*R2_W-1:0] lnk_tx_r2_data;
  wire [DIES*LINKS-1:0] lnk_rx_r1_valid;
  wire [DIES*LINKS*HDR_W-1:0] lnk_rx_r1_hdr;
  wire [DIES*LINKS*BL2_BEAT_W-1:0] lnk_rx_r1_data;
  wire [DIES*LINKS*R1_ECC_W-1:0] lnk_rx_r1_ecc;
  wire [DIES*LINKS-1:0] lnk_rx_r2_valid;
  wire [DIES*LINKS*HDR_W-1:0] lnk_rx_r2_hdr;
  wire [DIES*LINKS*R2_W-1:0] lnk_rx_r2_data;

  logic [DIES-1:0] apb_progress;
  logic [DIES-1:0] dma_progress;

  function automatic int peer_die(int d, int l);
    return (d + l + 1) % 4;
  endfunction

  function automatic bit link_present(int d, int l);
    return peer_die(d, l) < DIES;
  endfunction

  // DIES
  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic [AXIS_PORTS-1:0] s_axi_awready;
    logic [AXIS_PORTS-1:0] s_axi_wready;
    logic [AXIS_PORTS-1:0] s_axi_bvalid;
    logic [AXIS_PORTS*ID_W-1:0] s_axi_bid;
    logic [AXIS_PORTS*2-1:0] s_axi_bresp;
    logic [AXIS_PORTS-1:0] s_axi_arready;
    logic [AXIS_PORTS-1:0] s_axi_rvalid;
    logic [AXIS_PORTS*ID_W-1:0] s_axi_rid;
    logic [AXIS_PORTS*BL2_AXI_DATA_W-1:0] s_axi_rdata;
    logic [AXIS_PORTS*2-1:0] s_axi_rresp;
    logic [AXIS_PORTS-1:0] s_axi_rlast;
    logic [AXIS_PORTS*BL2_AXI_USER_W-1:0] s_axi_ruser;
    logic [AXIS_PORTS-1:0] s_axi_awvalid;
    logic [AXIS_PORTS*ID_W-1:0] s_axi_awid;
    logic [AXIS_PORTS*BL2_AXI_ADDR_W-1:0] s_axi_awaddr;
    logic [AXIS_PORTS*8-1:0] s_axi_awlen;
    logic [AXIS_PORTS*3-1:0] s_axi_awsize;
    logic [AXIS_PORTS*2-1:0] s_axi_awburst;
    logic [AXIS_PORTS-1:0] s_axi_wvalid;
    logic [AXIS_PORTS*BL2_AXI_DATA_W-1:0] s_axi_wdata;
    logic [AXIS_PORTS*BL2_AXI_STRB_W-1:0] s_axi_wstrb;
    logic [AXIS_PORTS-1:0] s_axi_wlast;
    logic [AXIS_PORTS-1:0] s_axi_bready;
    logic [AXIS_PORTS-1:0] s_axi_arvalid;
    logic [AXIS_PORTS*ID_W-1:0] s_axi_arid;
    logic [AXIS_PORTS*BL2_AXI_ADDR_W-1:0] s_axi_araddr;
    logic [AXIS_PORTS*8-1:0] s_axi_arlen;
    logic [AXIS_PORTS*3-1:0] s_axi_arsize;
    logic [AXIS_PORTS*2-1:0] s_axi_arburst;
    logic [AXIS_PORTS-1:0] s_axi_rready;

    logic [BL2_AXIM_ID_W-1:0] m_axi_awid;
    logic [7:0] m_axi_awlen;
    logic [2:0] m_axi_awsize;
    logic [1:0] m_axi_awburst;
    logic [BL2_AXI_STRB_W-1:0] m_axi_wstrb;
    logic m_axi_bvalid;
    logic m_axi_bready;
    logic [BL2_AXIM_ID_W-1:0] m_axi_bid;
    logic [1:0] m_axi_bresp;
    logic [BL2_AXIM_ID_W-1:0] m_axi_arid;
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

    bl2_mp_top #(
        .CORES(CORES),
        .SLICES(SLICES),
        .SETS(SETS),
        .WAYS(WAYS),
        .LINKS(LINKS),
        .AXIS_PORTS(AXIS_PORTS),
        .LFC_TRK(LFC_TRK),
        .CO_TRK(CO_TRK),
        .PWB_LINES(PWB_LINES)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n[d]),
        .die_id(BL2_DIE_W'(d)),
        .core_req_valid(core_req_valid[d*CORES +: CORES]),
        .core_req_ready(core_req_ready[d*CORES +: CORES]),
        .core_req_cmd(core_req_cmd[d*CORES*BL2_CMD_W +: CORES*BL2_CMD_W]),
        .core_req_tag(core_req_tag[d*CORES*BL2_TAG_W +: CORES*BL2_TAG_W]),
        .core_req_addr(core_req_addr[d*CORES*BL2_PA_W +: CORES*BL2_PA_W]),
        .core_req_mask(core_req_mask[d*CORES*BL2_BEAT_BYTES +: CORES*BL2_BEAT_BYTES]),
        .core_req_data(core_req_data[d*CORES*BL2_BEAT_W +: CORES*BL2_BEAT_W]),
        .core_crd_fetch(core_crd_fetch[d*CORES*SLICES +: CORES*SLICES]),
        .core_crd_store(core_crd_store[d*CORES*SLICES +: CORES*SLICES]),
        .core_rsp_valid(core_rsp_valid[d*CORES +: CORES]),
        .core_rsp_ready(core_rsp_ready[d*CORES +: CORES]),
        .core_rsp_tag(core_rsp_tag[d*CORES*BL2_TAG_W +: CORES*BL2_TAG_W]),
        .core_rsp_status(core_rsp_status[d*CORES*BL2_STAT_W +: CORES*BL2_STAT_W]),
        .core_rsp_beat(core_rsp_beat[d*CORES +: CORES]),
        .core_rsp_data(core_rsp_data[d*CORES*BL2_BEAT_W +: CORES*BL2_BEAT_W]),
        .core_xi_valid(core_xi_valid[d*CORES +: CORES]),
        .core_xi_ready(core_xi_ready[d*CORES +: CORES]),
        .core_xi_id(core_xi_id[d*CORES*BL2_XI_ID_W +: CORES*BL2_XI_ID_W]),
        .core_xi_kind(core_xi_kind[d*CORES +: CORES]),
        .core_xi_line(core_xi_line[d*CORES*BL2_LINE_W +: CORES*BL2_LINE_W]),
        .core_xia_valid(core_xia_valid[d*CORES +: CORES]),
        .core_xia_id(core_xia_id[d*CORES*BL2_XI_ID_W +: CORES*BL2_XI_ID_W]),
        .lnk_tx_r1_valid(lnk_tx_r1_valid[d*LINKS +: LINKS]),
        .lnk_tx_r1_hdr(lnk_tx_r1_hdr[d*LINKS*HDR_W +: LINKS*HDR_W]),
        .lnk_tx_r1_data(lnk_tx_r1_data[d*LINKS*BL2_BEAT_W +: LINKS*BL2_BEAT_W]),
        .lnk_tx_r1_ecc(lnk_tx_r1_ecc[d*LINKS*R1_ECC_W +: LINKS*R1_ECC_W]),
        .lnk_tx_r2_valid(lnk_tx_r2_valid[d*LINKS +: LINKS]),
        .lnk_tx_r2_hdr(lnk_tx_r2_hdr[d*LINKS*HDR_W +: LINKS*HDR_W]),
        .lnk_tx_r2_data(lnk_tx_r2_data[d*LINKS*R2_W +: LINKS*R2_W]),
        .lnk_rx_r1_valid(lnk_rx_r1_valid[d*LINKS +: LINKS]),
        .lnk_rx_r1_hdr(lnk_rx_r1_hdr[d*LINKS*HDR_W +: LINKS*HDR_W]),
        .lnk_rx_r1_data(lnk_rx_r1_data[d*LINKS*BL2_BEAT_W +: LINKS*BL2_BEAT_W]),
        .lnk_rx_r1_ecc(lnk_rx_r1_ecc[d*LINKS*R1_ECC_W +: LINKS*R1_ECC_W]),
        .lnk_rx_r2_valid(lnk_rx_r2_valid[d*LINKS +: LINKS]),
        .lnk_rx_r2_hdr(lnk_rx_r2_hdr[d*LINKS*HDR_W +: LINKS*HDR_W]),
        .lnk_rx_r2_data(lnk_rx_r2_data[d*LINKS*R2_W +: LINKS*R2_W]),
        .m_axi_awvalid(m_axi_awvalid[d]),
        .m_axi_awready(m_axi_awready[d]),
        .m_axi_awid(m_axi_awid),
        .m_axi_awaddr(m_axi_awaddr[d*BL2_AXI_ADDR_W +: BL2_AXI_ADDR_W]),
        .m_axi_awlen(m_axi_awlen),
        .m_axi_awsize(m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_wvalid(m_axi_wvalid[d]),
        .m_axi_wready(m_axi_wready[d]),
        .m_axi_wdata(m_axi_wdata[d*BL2_AXI_DATA_W +: BL2_AXI_DATA_W]),
        .m_axi_wstrb(m_axi_wstrb),
        .m_axi_wlast(m_axi_wlast[d]),
        .m_axi_wuser(m_axi_wuser[d*BL2_AXI_USER_W +: BL2_AXI_USER_W]),
        .m_axi_bvalid(m_axi_bvalid),
        .m_axi_bready(m_axi_bready),
        .m_axi_bid(m_axi_bid),
        .m_axi_bresp(m_axi_bresp),
        .m_axi_arvalid(m_axi_arvalid[d]),
        .m_axi_arready(m_axi_arready[d]),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr[d*BL2_AXI_ADDR_W +: BL2_AXI_ADDR_W]),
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

    // core BFMs, numbered across the system
    for (genvar c = 0; c < CORES; c++) begin : g_core
      localparam int G = d * CORES + c;
      bl2_core_bfm #(
          .CORE_ID(G),
          .SLICES(SLICES),
          .FETCH_CREDITS(BL2_DEF_FETCH_CREDITS),
          .STORE_CREDITS(BL2_DEF_STORE_CREDITS)
      ) u_bfm (
          .clk(clk),
          .rst_n(rst_n[d]),
          .req_valid(core_req_valid[G]),
          .req_ready(core_req_ready[G]),
          .req_cmd(core_req_cmd[G*BL2_CMD_W +: BL2_CMD_W]),
          .req_tag(core_req_tag[G*BL2_TAG_W +: BL2_TAG_W]),
          .req_addr(core_req_addr[G*BL2_PA_W +: BL2_PA_W]),
          .req_mask(core_req_mask[G*BL2_BEAT_BYTES +: BL2_BEAT_BYTES]),
          .req_data(core_req_data[G*BL2_BEAT_W +: BL2_BEAT_W]),
          .crd_fetch(core_crd_fetch[G*SLICES +: SLICES]),
          .crd_store(core_crd_store[G*SLICES +: SLICES]),
          .rsp_valid(core_rsp_valid[G]),
          .rsp_ready(core_rsp_ready[G]),
          .rsp_tag(core_rsp_tag[G*BL2_TAG_W +: BL2_TAG_W]),
          .rsp_status(core_rsp_status[G*BL2_STAT_W +: BL2_STAT_W]),
          .rsp_beat(core_rsp_beat[G]),
          .rsp_data(core_rsp_data[G*BL2_BEAT_W +: BL2_BEAT_W]),
          .xi_valid(core_xi_valid[G]),
          .xi_ready(core_xi_ready[G]),
          .xi_id(core_xi_id[G*BL2_XI_ID_W +: BL2_XI_ID_W]),
          .xi_kind(core_xi_kind[G]),
          .xi_line(core_xi_line[G*BL2_LINE_W +: BL2_LINE_W]),
          .xia_valid(core_xia_valid[G]),
          .xia_id(core_xia_id[G*BL2_XI_ID_W +: BL2_XI_ID_W]),
          .progress(core_progress[G])
      );
    end

    // memory of the lines homed on this die
    bl2_axi_mem #(
        .ID_W(BL2_AXIM_ID_W),
        .READ_LATENCY(120)
    ) u_mem (
        .clk(clk),
        .rst_n(rst_n[d]),
        .awvalid(m_axi_awvalid[d]),
        .awready(m_axi_awready[d]),
        .awid(m_axi_awid),
        .awaddr(m_axi_awaddr[d*BL2_AXI_ADDR_W +: BL2_AXI_ADDR_W]),
        .awlen(m_axi_awlen),
        .awsize(m_axi_awsize),
        .awburst(m_axi_awburst),
        .wvalid(m_axi_wvalid[d]),
        .wready(m_axi_wready[d]),
        .wdata(m_axi_wdata[d*BL2_AXI_DATA_W +: BL2_AXI_DATA_W]),
        .wstrb(m_axi_wstrb),
        .wlast(m_axi_wlast[d]),
        .wuser(m_axi_wuser[d*BL2_AXI_USER_W +: BL2_AXI_USER_W]),
        .bvalid(m_axi_bvalid),
        .bready(m_axi_bready),
        .bid(m_axi_bid),
        .bresp(m_axi_bresp),
        .arvalid(m_axi_arvalid[d]),
        .arready(m_axi_arready[d]),
        .arid(m_axi_arid),
        .araddr(m_axi_araddr[d*BL2_AXI_ADDR_W +: BL2_AXI_ADDR_W]),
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
        .progress(mem_progress[d])
    );

    bl2_apb_bfm #(
        .ADDR_W(BL2_APB_ADDR_W)
    ) u_apb (
        .clk(clk),
        .rst_n(rst_n[d]),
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

    assign apb_progress[d] = apb_psel && apb_penable && apb_pready;

    // DMA master on die 0, the other dies' slave ports idle
    if (d == 0) begin : g_dma
      bl2_dma_bfm #(
          .PORT(0),
          .ID_W(ID_W),
          .MAX_READS(BL2_AXIS_RD_OUT),
          .MAX_WRITES(BL2_AXIS_WR_OUT)
      ) u_bfm (
          .clk(clk),
          .rst_n(rst_n[d]),
          .awvalid(s_axi_awvalid[0]),
          .awready(s_axi_awready[0]),
          .awid(s_axi_awid),
          .awaddr(s_axi_awaddr),
          .awlen(s_axi_awlen),
          .awsize(s_axi_awsize),
          .awburst(s_axi_awburst),
          .wvalid(s_axi_wvalid[0]),
          .wready(s_axi_wready[0]),
          .wdata(s_axi_wdata),
          .wstrb(s_axi_wstrb),
          .wlast(s_axi_wlast[0]),
          .bvalid(s_axi_bvalid[0]),
          .bready(s_axi_bready[0]),
          .bid(s_axi_bid),
          .bresp(s_axi_bresp),
          .arvalid(s_axi_arvalid[0]),
          .arready(s_axi_arready[0]),
          .arid(s_axi_arid),
          .araddr(s_axi_araddr),
          .arlen(s_axi_arlen),
          .arsize(s_axi_arsize),
          .arburst(s_axi_arburst),
          .rvalid(s_axi_rvalid[0]),
          .rready(s_axi_rready[0]),
          .rid(s_axi_rid),
          .rdata(s_axi_rdata),
          .rresp(s_axi_rresp),
          .rlast(s_axi_rlast[0]),
          .ruser(s_axi_ruser[0:0]),
          .progress(dma_progress[d])
      );
    end else begin : g_no_dma
      assign s_axi_awvalid = '0;
      assign s_axi_awid = '0;
      assign s_axi_awaddr = '0;
      assign s_axi_awlen = '0;
      assign s_axi_awsize = '0;
      assign s_axi_awburst = '0;
      assign s_axi_wvalid = '0;
      assign s_axi_wdata = '0;
      assign s_axi_wstrb = '0;
      assign s_axi_wlast = '0;
      assign s_axi_bready = '1;
      assign s_axi_arvalid = '0;
      assign s_axi_arid = '0;
      assign s_axi_araddr = '0;
      assign s_axi_arlen = '0;
      assign s_axi_arsize = '0;
      assign s_axi_arburst = '0;
      assign s_axi_rready = '1;
      assign dma_progress[d] = 1'b0;
    end
  end

  // WIRES BETWEEN DIES
  // Link l of die d meets link 2-l of die (d+l+1) mod 4. Each pair gets one wire model,
  // placed at its lower die, and links to absent dies receive nothing.
  int   wire_delay_ab[DIES][LINKS];
  int   wire_delay_ba[DIES][LINKS];
  int   wire_flip_one_in = 0;
  int   wire_drop_one_in = 0;
  int   wire_dup_one_in = 0;
  bit   wire_responses_only = 0;         // drops and duplicates on region 2 only
  int   wire_r1_lag_ab[DIES][LINKS];     // cycles by which region 1 lags region 2
  int   wire_r1_lag_ba[DIES][LINKS];
  event wire_delays_set;
  event wire_lags_set;
  event wire_rates_set;
  event wire_stats_take;

  // replay times gathered from every wire, at the end and as they happen
  int unsigned replays_of_wire[DIES*LINKS];
  longint      replay_worst_live;
  string       replay_worst_at_live;
  bit          replay_figure_wanted;
  bit          replay_figure_done;
  int unsigned replay_count;
  longint      replay_worst;                 // on the wires of the budget
  longint      replay_sum;
  string       replay_worst_at;
  longint      replay_worst_raw;             // on the wires as run
  int unsigned replay_refaults;
  int          replay_open_total;

  for (genvar d = 0; d < DIES; d++) begin : g_pair_die
    for (genvar l = 0; l < LINKS; l++) begin : g_pair
      localparam int PEER = (d + l + 1) % 4;
      localparam int PL = 2 - l;
      localparam int A = d * LINKS + l;
      localparam int B = PEER * LINKS + PL;
      if (PEER >= DIES) begin : g_absent
        assign lnk_rx_r1_valid[A] = 1'b0;
        assign lnk_rx_r1_hdr[A*HDR_W +: HDR_W] = '0;
        assign lnk_rx_r1_data[A*BL2_BEAT_W +: BL2_BEAT_W] = '0;
        assign lnk_rx_r1_ecc[A*R1_ECC_W +: R1_ECC_W] = '0;
        assign lnk_rx_r2_valid[A] = 1'b0;
        assign lnk_rx_r2_hdr[A*HDR_W +: HDR_W] = '0;
        assign lnk_rx_r2_data[A*R2_W +: R2_W] = '0;
      end else if (PEER > d) begin : g_wire
        bl2_fab_wire #(
            .SALT(A)
        ) u_wire (
            .clk(clk),
            .a_tx_r1_valid(lnk_tx_r1_valid[A]),
            .a_tx_r1_hdr(lnk_tx_r1_hdr[A*HDR_W +: HDR_W]),
            .a_tx_r1_data(lnk_tx_r1_data[A*BL2_BEAT_W +: BL2_BEAT_W]),
            .a_tx_r1_ecc(lnk_tx_r1_ecc[A*R1_ECC_W +: R1_ECC_W]),
            .a_tx_r2_valid(lnk_tx_r2_valid[A]),
            .a_tx_r2_hdr(lnk_tx_r2_hdr[A*HDR_W +: HDR_W]),
            .a_tx_r2_data(lnk_tx_r2_data[A*R2_W +: R2_W]),
            .b_tx_r1_valid(lnk_tx_r1_valid[B]),
            .b_tx_r1_hdr(lnk_tx_r1_hdr[B*HDR_W +: HDR_W]),
            .b_tx_r1_data(lnk_tx_r1_data[B*BL2_BEAT_W +: BL2_BEAT_W]),
            .b_tx_r1_ecc(lnk_tx_r1_ecc[B*R1_ECC_W +: R1_ECC_W]),
            .b_tx_r2_valid(lnk_tx_r2_valid[B]),
            .b_tx_r2_hdr(lnk_tx_r2_hdr[B*HDR_W +: HDR_W]),
            .b_tx_r2_data(lnk_tx_r2_data[B*R2_W +: R2_W]),
            .a_rx_r1_valid(lnk_rx_r1_valid[A]),
            .a_rx_r1_hdr(lnk_rx_r1_hdr[A*HDR_W +: HDR_W]),
            .a_rx_r1_data(lnk_rx_r1_data[A*BL2_BEAT_W +: BL2_BEAT_W]),
            .a_rx_r1_ecc(lnk_rx_r1_ecc[A*R1_ECC_W +: R1_ECC_W]),
            .a_rx_r2_valid(lnk_rx_r2_valid[A]),
            .a_rx_r2_hdr(lnk_rx_r2_hdr[A*HDR_W +: HDR_W]),
            .a_rx_r2_data(lnk_rx_r2_data[A*R2_W +: R2_W]),
            .b_rx_r1_valid(lnk_rx_r1_valid[B]),
            .b_rx_r1_hdr(lnk_rx_r1_hdr[B*HDR_W +: HDR_W]),
            .b_rx_r1_data(lnk_rx_r1_data[B*BL2_BEAT_W +: BL2_BEAT_W]),
            .b_rx_r1_ecc(lnk_rx_r1_ecc[B*R1_ECC_W +: R1_ECC_W]),
            .b_rx_r2_valid(lnk_rx_r2_valid[B]),
            .b_rx_r2_hdr(lnk_rx_r2_hdr[B*HDR_W +: HDR_W]),
            .b_rx_r2_data(lnk_rx_r2_data[B*R2_W +: R2_W])
        );

        // Link order in both directions of the pair
        for (genvar dir = 0; dir < 2; dir++) begin : g_order
          localparam int TX_DIE = dir ? PEER : d;
          localparam int TX_LINK = dir ? PL : l;
          localparam int RX_DIE = dir ? d : PEER;
          localparam int RX_LINK = dir ? l : PL;

          bl2_link_order_chk #(
              .SLICES(SLICES),
              .DEPTH (256),
              .BOUND (65536)
          ) u_order (
              .clk(clk),
              .rst_n(&rst_n),
              .tx_up(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.lnk_up),
              .rx_up(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_up),
              .fab_r1_valid(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.fab_r1_valid),
              .fab_r1_type(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.fab_r1_type),
              .fab_r1_data(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.fab_r1_data),
              .lnk_r1_ready(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.lnk_r1_ready),
              .fab_r2_valid(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.fab_r2_valid),
              .fab_r2_type(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.fab_r2_type),
              .fab_r2_data(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.fab_r2_data),
              .lnk_r2_ready(g_die[TX_DIE].u_dut.u_die.g_fabric.g_link[TX_LINK].u_link.lnk_r2_ready),
              .lnk_r1_dlv_valid(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r1_dlv_valid),
              .lnk_r1_dlv_type(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r1_dlv_type),
              .lnk_r1_dlv_beat(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r1_dlv_beat),
              .lnk_r1_dlv_data(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r1_dlv_data),
              .fab_r1_dlv_ready(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.fab_r1_dlv_ready),
              .lnk_r2_dlv_valid(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r2_dlv_valid),
              .lnk_r2_dlv_type(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r2_dlv_type),
              .lnk_r2_dlv_data(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.lnk_r2_dlv_data),
              .fab_r2_dlv_ready(g_die[RX_DIE].u_dut.u_die.g_fabric.g_link[RX_LINK].u_link.fab_r2_dlv_ready)
          );
        end

        always @(wire_delays_set) begin
          u_wire.set_delay(1'b0, wire_delay_ab[d][l]);
          u_wire.set_delay(1'b1, wire_delay_ba[d][l]);
          -> wire_rates_set;
        end

        always @(wire_lags_set) begin
          u_wire.set_region_lag(1'b0, 1, wire_r1_lag_ab[d][l]);
          u_wire.set_region_lag(1'b1, 1, wire_r1_lag_ba[d][l]);
        end

        always @(wire_rates_set) begin
          if (wire_responses_only) u_wire.set_response_rates(wire_flip_one_in, wire_drop_one_in, wire_dup_one_in);
          else u_wire.set_all_rates(wire_flip_one_in, wire_drop_one_in, wire_dup_one_in);
        end

        always @(posedge clk) begin
          replays_of_wire[A] = u_wire.n_replays;
          if (u_wire.replay_worst > replay_worst_live) begin
            replay_worst_live = u_wire.replay_worst;
            replay_worst_at_live = u_wire.replay_worst_at;
          end
        end

        always @(wire_stats_take) begin
          replay_count += u_wire.n_replays;
          replay_refaults += u_wire.n_refaults;
          replay_sum += u_wire.replay_sum;
          if (u_wire.replay_worst_raw > replay_worst_raw) replay_worst_raw = u_wire.replay_worst_raw;
          if (u_wire.replay_worst > replay_worst) begin
            replay_worst = u_wire.replay_worst;
            replay_worst_at = u_wire.replay_worst_at;
          end
          replay_open_total += u_wire.open_replays();
          u_wire.report_open_replays();
          u_wire.report();
        end
      end
    end
  end

  // LINK INIT WATCH
  // First INIT flit with bit 2 set that each end sends and receives per region after
  // watch_link_init(), and the last port transfer of each core. One block stamps them all
  // with its own count of rising edges, so that the stamps compare without races.
  longint watch_cycle;
  longint init_sent[DIES*LINKS][2];
  longint init_heard[DIES*LINKS][2];
  longint init_up[DIES*LINKS][2];
  longint port_taken[SYS_CORES];

  function automatic void watch_link_init();
    foreach (init_sent[f, r]) begin
      init_sent[f][r] = -1;
      init_heard[f][r] = -1;
      init_up[f][r] = -1;
    end
  endfunction

  always @(posedge clk) begin
    watch_cycle++;
    for (int g = 0; g < SYS_CORES; g++) if (core_req_valid[g] && core_req_ready[g]) port_taken[g] = watch_cycle;
    for (int f = 0; f < DIES * LINKS; f++) begin
      bit tx[2];
      bit rx[2];
      if (!rst_n[f / LINKS]) continue;
      tx[0] = lnk_tx_r1_valid[f] && lnk_tx_r1_hdr[f*HDR_W +: 3] == 3'd7 && lnk_tx_r1_data[f*BL2_BEAT_W + 2];
      tx[1] = lnk_tx_r2_valid[f] && lnk_tx_r2_hdr[f*HDR_W +: 3] == 3'd7 && lnk_tx_r2_data[f*R2_W + 2];
      rx[0] = lnk_rx_r1_valid[f] && lnk_rx_r1_hdr[f*HDR_W +: 3] == 3'd7 && lnk_rx_r1_data[f*BL2_BEAT_W + 2];
      rx[1] = lnk_rx_r2_valid[f] && lnk_rx_r2_hdr[f*HDR_W +: 3] == 3'd7 && lnk_rx_r2_data[f*R2_W + 2];
      for (int r = 0; r < 2; r++) begin
        if (rx[r] && init_heard[f][r] < 0) init_heard[f][r] = watch_cycle;
        if (rx[r] && init_sent[f][r] >= 0 && init_up[f][r] < 0) init_up[f][r] = watch_cycle;
        if (tx[r] && init_sent[f][r] < 0) init_sent[f][r] = watch_cycle;
      end
    end
  end

  // Cycle in which both regions of end f were up, from what the wires showed, or -1.
  function automatic longint link_end_up(int f);
    if (init_up[f][0] < 0 || init_up[f][1] < 0) return -1;
    return init_up[f][0] > init_up[f][1] ? init_up[f][0] : init_up[f][1];
  endfunction

  // The same cycle foretold from the first INIT flits with bit 2 that both ends sent: an end
  // is up when the far end's first such flit arrives, or in the cycle after its own first one
  // when that comes later. -1 until both ends have sent one in both regions.
  function automatic longint link_end_due(int f);
    int d = f / LINKS;
    int l = f % LINKS;
    int e = peer_die(d, l);
    int far = e * LINKS + (2 - l);
    int delay = d < e ? wire_delay_ba[d][l] : wire_delay_ab[e][2 - l];
    longint due = -1;
    for (int r = 0; r < 2; r++) begin
      longint region_due;
      if (init_sent[f][r] < 0 || init_sent[far][r] < 0) return -1;
      region_due = init_sent[far][r] + delay;
      if (init_sent[f][r] + 1 > region_due) region_due = init_sent[f][r] + 1;
      if (region_due > due) due = region_due;
    end
    return due;
  endfunction

  // WATCHDOG
  // One for the system: a die with nothing to do must not trip it while the others work.
  logic any_progress;

  assign any_progress = |core_progress || |mem_progress || |apb_progress || |dma_progress;

  bl2_watchdog u_watchdog (
      .clk(clk),
      .rst_n(&rst_n),
      .progress(any_progress)
  );

  // CROSS-DIE CHECKS
  bind tb_sys bl2_sys_checker #(
      .DIES(DIES),
      .CORES(CORES),
      .SLICES(SLICES),
      .LINKS(LINKS)
  ) u_sys_checker (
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
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr(m_axi_araddr),
      .lnk_tx_r1_valid(lnk_tx_r1_valid),
      .lnk_tx_r1_hdr(lnk_tx_r1_hdr),
      .lnk_tx_r1_data(lnk_tx_r1_data),
      .lnk_tx_r1_ecc(lnk_tx_r1_ecc),
      .lnk_tx_r2_valid(lnk_tx_r2_valid),
      .lnk_tx_r2_hdr(lnk_tx_r2_hdr),
      .lnk_tx_r2_data(lnk_tx_r2_data)
  );

  // TEST CONTROL
  string test_name;
  int unsigned seed = 1;

  // CORE, MEMORY AND REGISTER DISPATCH
  // Generate-block instances take only constant indices, so a call for global core g goes
  // through a case over the core BFMs of every die.
`define BL2_SYS_DIE_CORES4(D, LHS, CALL) \
    D*CORES+0: LHS g_die[D].g_core[0].u_bfm.CALL; \
    D*CORES+1: LHS g_die[D].g_core[1].u_bfm.CALL; \
    D*CORES+2: LHS g_die[D].g_core[2].u_bfm.CALL; \
    D*CORES+3: LHS g_die[D].g_core[3].u_bfm.CALL;

`ifdef BL2_SYS_CORES16
`define BL2_SYS_DIE_CORES(D, LHS, CALL) \
    `BL2_SYS_DIE_CORES4(D, LHS, CALL) \
    D*CORES+4: LHS g_die[D].g_core[4].u_bfm.CALL; \
    D*CORES+5: LHS g_die[D].g_core[5].u_bfm.CALL; \
    D*CORES+6: LHS g_die[D].g_core[6].u_bfm.CALL; \
    D*CORES+7: LHS g_die[D].g_core[7].u_bfm.CALL; \
    D*CORES+8: LHS g_die[D].g_core[8].u_bfm.CALL; \
    D*CORES+9: LHS g_die[D].g_core[9].u_bfm.CALL; \
    D*CORES+10: LHS g_die[D].g_core[10].u_bfm.CALL; \
    D*CORES+11: LHS g_die[D].g_core[11].u_bfm.CALL; \
    D*CORES+12: LHS g_die[D].g_core[12].u_bfm.CALL; \
    D*CORES+13: LHS g_die[D].g_core[13].u_bfm.CALL; \
    D*CORES+14: LHS g_die[D].g_core[14].u_bfm.CALL; \
    D*CORES+15: LHS g_die[D].g_core[15].u_bfm.CALL;
`else
`define BL2_SYS_DIE_CORES(D, LHS, CALL) `BL2_SYS_DIE_CORES4(D, LHS, CALL)
`endif

`ifdef BL2_SYS4
`define BL2_SYS_CORE_HIGH(G, LHS, CALL) \
    `BL2_SYS_DIE_CORES(2, LHS, CALL) \
    `BL2_SYS_DIE_CORES(3, LHS, CALL)
`define BL2_SYS_DIE_HIGH(D, LHS, UNIT, CALL) \
    2: LHS g_die[2].UNIT.CALL; \
    3: LHS g_die[3].UNIT.CALL;
`else
`define BL2_SYS_CORE_HIGH(G, LHS, CALL)
`define BL2_SYS_DIE_HIGH(D, LHS, UNIT, CALL)
`endif

`define BL2_SYS_CORE_GET(G, LHS, CALL) \
  case (G) \
    `BL2_SYS_DIE_CORES(0, LHS, CALL) \
    `BL2_SYS_DIE_CORES(1, LHS, CALL) \
    `BL2_SYS_CORE_HIGH(G, LHS, CALL) \
    default: tb_fail("tb", $sformatf("no core %0d in this system", G)); \
  endcase

`define BL2_SYS_DIE_GET(D, LHS, UNIT, CALL) \
  case (D) \
    0: LHS g_die[0].UNIT.CALL; \
    1: LHS g_die[1].UNIT.CALL; \
    `BL2_SYS_DIE_HIGH(D, LHS, UNIT, CALL) \
    default: tb_fail("tb", $sformatf("no die %0d in this system", D)); \
  endcase

`define BL2_SYS_CORE(G, CALL) `BL2_SYS_CORE_GET(G, , CALL)
`define BL2_SYS_DIE(D, UNIT, CALL) `BL2_SYS_DIE_GET(D, , UNIT, CALL)

  function automatic int core_of(int die, int core);
    return die * CORES + core;
  endfunction

  // LINES
  // A line of the test area by slice, set, tag and home die. The two lowest tag bits
  // select the home, so tag t of home h is line tag 4t+h.
  function automatic line_t sys_line(int home, int slice, int set, int tag);
    return BASE_LINE + (line_t'(4 * tag + home) << (SLICE_W + SET_W)) + (line_t'(set) << SLICE_W) +
           line_t'(slice);
  endfunction

  // CORE REQUESTS
  // Tests hand requests to one process that passes them to the BFMs and collects their
  // answers, so that a test call site does not expand into a copy of every BFM call.
  typedef struct {
    int         core;
    int         ticket;
    logic [3:0] cmd;
    line_t      line;
    logic       half;
    bmask_t     mask;
    beat_t      data;
  } core_call_t;

  core_call_t call_queue[$];
  int         ticket_core[int];
  int         ticket_op[int];
  core_op_t   ticket_result[int];
  int         next_ticket = 1;

  function automatic int core_post(int g, logic [3:0] cmd, line_t line, logic half = 1'b0,
                                   bmask_t mask = '0, beat_t data = '0);
    core_call_t call;
    call.core = g;
    call.ticket = next_ticket++;
    call.cmd = cmd;
    call.line = line;
    call.half = half;
    call.mask = mask;
    call.data = data;
    call_queue.push_back(call);
    return call.ticket;
  endfunction

  task automatic core_wait(int ticket, output core_op_t result);
    while (!ticket_result.exists(ticket)) @(posedge clk);
    result = ticket_result[ticket];
    ticket_result.delete(ticket);
    if (result.aborted) tb_fail("tb", $sformatf("%s aborted by a reset", cmd_name(result.cmd)));
  endtask

  always @(posedge clk) begin
    int finished[$];
    while (call_queue.size() > 0) begin
      core_call_t call;
      int id;
      call = call_queue.pop_front();
      id = 0;
      `BL2_SYS_CORE(call.core, post_id(call.cmd, call.line, call.half, call.mask, call.data, ILL_NONE, id))
      ticket_core[call.ticket] = call.core;
      ticket_op[call.ticket] = id;
    end
    foreach (ticket_op[ticket]) begin
      bit done;
      core_op_t result;
      done = 0;
      `BL2_SYS_CORE(ticket_core[ticket], take_done(ticket_op[ticket], done, result))
      if (done) begin
        ticket_result[ticket] = result;
        finished.push_back(ticket);
      end
    end
    foreach (finished[i]) begin
      ticket_op.delete(finished[i]);
      ticket_core.delete(finished[i]);
    end
  end

  // Hands a request straight to the BFM, outside the dispatch process, so that a call made
  // between clock edges reaches the port valid at the second rising edge after it.
  function automatic int core_post_now(int g, logic [3:0] cmd, line_t line);
    int ticket = next_ticket++;
    int id = 0;
    `BL2_SYS_CORE(g, post_id(cmd, line, 1'b0, '0, '0, ILL_NONE, id))
    ticket_core[ticket] = g;
    ticket_op[ticket] = id;
    return ticket;
  endfunction

  // Runs one request and compares its status with the one the test expects.
  task automatic core_expect(int g, logic [3:0] cmd, line_t line, logic [2:0] expected,
                             input logic half = 1'b0, input bmask_t mask = '0, input beat_t wdata = '0);
    core_op_t result;
    core_wait(core_post(g, cmd, line, half, mask, wdata), result);
    if (result.status != expected)
      tb_fail("test", $sformatf("die %0d core %0d %s %s answered %s, expected %s", g / CORES, g % CORES,
                                cmd_name(cmd), bl2_ref_model::lname(line), status_name(result.status),
                                status_name(expected)));
  endtask

  // A store of random bytes into one half of a line the core holds exclusive.
  task automatic core_store(int g, line_t line, logic half = 1'b0);
    beat_t data;
    for (int i = 0; i < 8; i++) data[i*32 +: 32] = $urandom;
    core_expect(g, CMD_STORE, line, ST_DONE, half, 32'hffff_ffff, data);
  endtask

  function automatic int core_hold(int g, line_t line);
    int value = HOLD_NONE;
    `BL2_SYS_CORE_GET(g, value =, hold_state(line))
    return value;
  endfunction

  function automatic bit core_idle(int g);
    bit value = 0;
    `BL2_SYS_CORE(g, is_idle(value))
    return value;
  endfunction

  function automatic void all_knobs(int rsp_pct, int xi_pct, int ack_delay, int ack_jitter = 0,
                                    int req_pct = 100);
    for (int g = 0; g < SYS_CORES; g++)
      `BL2_SYS_CORE(g, set_knobs(rsp_pct, xi_pct, ack_delay, ack_jitter, req_pct))
  endfunction

  function automatic bit all_cores_idle();
    if (call_queue.size() != 0 || ticket_op.size() != 0) return 0;
    for (int g = 0; g < SYS_CORES; g++) if (!core_idle(g)) return 0;
    return 1;
  endfunction

  task automatic wait_all_idle();
    while (!all_cores_idle()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Waits until every die's memory model has nothing in flight, so that cast-outs have
  // reached memory.
  task automatic wait_memory_idle(int limit = 4000);
    longint start = cycle;
    forever begin
      bit idle = 1;
      for (int d = 0; d < DIES; d++) begin
        bit value = 1;
        `BL2_SYS_DIE_GET(d, value =, u_mem, idle())
        idle &= value;
      end
      if (idle) break;
      if (cycle - start > limit) begin
        tb_fail("tb", $sformatf("memory still busy %0d cycles later", limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  function automatic ldata_t memory_peek(int d, line_t line);
    ldata_t value = '0;
    `BL2_SYS_DIE_GET(d, value =, u_mem, peek(line))
    return value;
  endfunction

  function automatic void expect_equal(string what, longint seen, longint expected);
    if (seen != expected)
      tb_fail("test", $sformatf("%s is %0d, expected %0d", what, seen, expected));
  endfunction

  // RESET AND CONFIGURATION
  // Every die gets the same HOME value, so a line has one home system-wide, and enables
  // exactly the links whose far die is present.
  function automatic logic [2:0] link_enables(int d);
    logic [2:0] value = '0;
    for (int l = 0; l < LINKS; l++) value[l] = link_present(d, l);
    return value;
  endfunction

  task automatic apb_write(int d, logic [11:0] addr, logic [31:0] data);
    `BL2_SYS_DIE(d, u_apb, write(addr, data))
  endtask

  task automatic apb_read(int d, logic [11:0] addr, output logic [31:0] data);
    logic [31:0] value = '0;
    `BL2_SYS_DIE(d, u_apb, read(addr, value))
    data = value;
  endtask

  task automatic configure_die(int d);
    apb_write(d, BL2_REG_ADDR_LO_L, 32'h0);
    apb_write(d, BL2_REG_ADDR_LO_H, 32'h0);
    apb_write(d, BL2_REG_ADDR_HI_L, ADDR_HI_LINE[31:0]);
    apb_write(d, BL2_REG_ADDR_HI_H, 32'(ADDR_HI_LINE[41:32]));
    apb_write(d, BL2_REG_HOME, {16'b0, HOME_MAP, 8'(HOME_SHIFT)});
    apb_write(d, BL2_REG_LINK_CTRL, 32'(link_enables(d)));
    apb_write(d, BL2_REG_CTRL, 32'h1 << BL2_CTRL_ENABLE_BIT);
  endtask

  // Per-pair wire delays are set while every die is in reset, before any flit.
  task automatic reset_system();
    longint rise;
    if ($time == 0) #1;
    rst_n = '0;
    -> wire_delays_set;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = '1;
    rise = cycle;
    repeat (4) @(posedge clk);
    for (int d = 0; d < DIES; d++)
      fork
        automatic int die = d;
        configure_die(die);
      join_none
    wait fork;
    while (!(&core_req_ready)) begin
      @(posedge clk);
      if (cycle - rise > 2 * SETS + 64) begin
        tb_fail("tb", $sformatf("core ports still not ready %0d cycles after reset", cycle - rise));
        break;
      end
    end
    $display("tb: ports of every die open %0d cycles after reset (cycle %0d)", cycle - rise, cycle);
    wait_links_up(rise);
  endtask

  // Every enabled link must come up through link init. STATUS shows link l up in bit 4+l.
  task automatic wait_links_up(longint since, int limit = 2000);
    forever begin
      bit all_up = 1;
      for (int d = 0; d < DIES; d++) begin
        logic [31:0] status;
        apb_read(d, BL2_REG_STATUS, status);
        if ((status[BL2_STATUS_LINK_UP_LSB +: 3] & link_enables(d)) != link_enables(d)) all_up = 0;
      end
      if (all_up) break;
      if (cycle - since > limit) begin
        tb_fail("tb", $sformatf("enabled links not all up %0d cycles after reset", limit));
        break;
      end
      repeat (8) @(posedge clk);
    end
    $display("tb: every enabled link is up at cycle %0d", cycle);
  endtask

  // Pair delays, in cycles per direction, for the next reset.
  function automatic void set_wire_delays(int base, int skew);
    for (int d = 0; d < DIES; d++)
      for (int l = 0; l < LINKS; l++) begin
        wire_delay_ab[d][l] = base + (skew > 0 ? $urandom_range(skew) : 0);
        wire_delay_ba[d][l] = base + (skew > 0 ? $urandom_range(skew) : 0);
      end
  endfunction

  // END OF TEST
  // A read is granted before the final responses of its snoopers, so their credits come back
  // after the cores are idle; the wait is bounded, and a credit still out fails at the report.
  task automatic finish_sys_test();
    wait_all_idle();
    for (int waited = 0; waited < 2000 && u_sys_checker.credits_in_use() != 0; waited++) @(posedge clk);
    for (int g = 0; g < SYS_CORES; g++) `BL2_SYS_CORE(g, check_copies())
    bl2_ref_model::final_report();
    bl2_sys_model::final_report();
    bl2_sys_model::reject_report();
    u_sys_checker.final_report();
    $display("tb: %0d cycles", cycle);
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", tb_errors);
    $finish;
  endtask

`include "bl2_tests_sys.svh"

  always @(posedge u_watchdog.tripped) begin
    $display("tb: requests in flight when the watchdog tripped:");
    for (int g = 0; g < SYS_CORES; g++) `BL2_SYS_CORE(g, dump_state())
    bl2_sys_model::dump_state();
  end

  // A run stopped by the watchdog or a failure still reports the replays it saw. The run has
  // failed already, so the figure is not checked again here.
  final begin
    if (replay_figure_wanted && !replay_figure_done) begin
      automatic int unsigned total = 0;
      foreach (replays_of_wire[f]) total += replays_of_wire[f];
      $display("tb: the run stopped before its replay check; %0d replays finished by then, the longest %0d cycles (%s)",
               total, replay_worst_live, replay_worst_at_live);
      if (total != 0) $display("figure replay_cycles: measured %0d cycles, target 64", replay_worst_live);
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sys_smoke";
    void'($value$plusargs("seed=%d", seed));
    bl2_ref_model::verbose = $test$plusargs("verbose");
    bl2_sys_model::configure(DIES, CORES, HOME_SHIFT, HOME_MAP);
    $display("tb: test %s, %0d dies of %0d cores, %0d sets, seed %0d", test_name, DIES, CORES, SETS, seed);
    run_sys_test();
    finish_sys_test();
  end

endmodule
