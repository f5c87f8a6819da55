// Benson-L2 single-die build with no fabric and two DMA slaves
module bl2_up_top #(
    parameter integer CORES = 16,
    parameter integer SLICES = 4,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer LINKS = 0,
    parameter integer AXIS_PORTS = 2,
    parameter integer LFC_TRK = 48,
    parameter integer IO_TRK = 8,
    parameter integer CO_TRK = 16,
    parameter integer SNP_TRK = 16,
    parameter integer PWB_LINES = 48
) (
    clk,
    rst_n,
    die_id,
    core_req_valid,
    core_req_ready,
    core_req_cmd,
    core_req_tag,
    core_req_addr,
    core_req_mask,
    core_req_data,
    core_crd_fetch,
    core_crd_store,
    core_rsp_valid,
    core_rsp_ready,
    core_rsp_tag,
    core_rsp_status,
    core_rsp_beat,
    core_rsp_data,
    core_xi_valid,
    core_xi_ready,
    core_xi_id,
    core_xi_kind,
    core_xi_line,
    core_xia_valid,
    core_xia_id,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_ruser,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_error,
    irq_fatal
);

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire [CORES-1:0] core_req_valid;
  output wire [CORES-1:0] core_req_ready;
  input wire [CORES*BL2_CMD_W-1:0] core_req_cmd;
  input wire [CORES*BL2_TAG_W-1:0] core_req_tag;
  input wire [CORES*BL2_PA_W-1:0] core_req_addr;
  input wire [CORES*BL2_BEAT_BYTES-1:0] core_req_mask;
  input wire [CORES*BL2_BEAT_W-1:0] core_req_data;
  output wire [CORES*SLICES-1:0] core_crd_fetch;
  output wire [CORES*SLICES-1:0] core_crd_store;
  output wire [CORES-1:0] core_rsp_valid;
  input wire [CORES-1:0] core_rsp_ready;
  output wire [CORES*BL2_TAG_W-1:0] core_rsp_tag;
  output wire [CORES*BL2_STAT_W-1:0] core_rsp_status;
  output wire [CORES-1:0] core_rsp_beat;
  output wire [CORES*BL2_BEAT_W-1:0] core_rsp_data;
  output wire [CORES-1:0] core_xi_valid;
  input wire [CORES-1:0] core_xi_ready;
  output wire [CORES*BL2_XI_ID_W-1:0] core_xi_id;
  output wire [CORES-1:0] core_xi_kind;
  output wire [CORES*BL2_LINE_W-1:0] core_xi_line;
  input wire [CORES-1:0] core_xia_valid;
  input wire [CORES*BL2_XI_ID_W-1:0] core_xia_id;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [BL2_AXIM_ID_W-1:0] m_axi_awid;
  output wire [BL2_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [8-1:0] m_axi_awlen;
  output wire [3-1:0] m_axi_awsize;
  output wire [2-1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [BL2_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [BL2_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire [BL2_AXI_USER_W-1:0] m_axi_wuser;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [BL2_AXIM_ID_W-1:0] m_axi_bid;
  input wire [2-1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [BL2_AXIM_ID_W-1:0] m_axi_arid;
  output wire [BL2_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [8-1:0] m_axi_arlen;
  output wire [3-1:0] m_axi_arsize;
  output wire [2-1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [BL2_AXIM_ID_W-1:0] m_axi_rid;
  input wire [BL2_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [2-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire [BL2_AXI_USER_W-1:0] m_axi_ruser;
  input wire [AXIS_PORTS-1:0] s_axi_awvalid;
  output wire [AXIS_PORTS-1:0] s_axi_awready;
  input wire [AXIS_PORTS*BL2_AXIS_ID_W-1:0] s_axi_awid;
  input wire [AXIS_PORTS*BL2_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [AXIS_PORTS*8-1:0] s_axi_awlen;
  input wire [AXIS_PORTS*3-1:0] s_axi_awsize;
  input wire [AXIS_PORTS*2-1:0] s_axi_awburst;
  input wire [AXIS_PORTS-1:0] s_axi_wvalid;
  output wire [AXIS_PORTS-1:0] s_axi_wready;
  input wire [AXIS_PORTS*BL2_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [AXIS_PORTS*BL2_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire [AXIS_PORTS-1:0] s_axi_wlast;
  output wire [AXIS_PORTS-1:0] s_axi_bvalid;
  input wire [AXIS_PORTS-1:0] s_axi_bready;
  output wire [AXIS_PORTS*BL2_AXIS_ID_W-1:0] s_axi_bid;
  output wire [AXIS_PORTS*2-1:0] s_axi_bresp;
  input wire [AXIS_PORTS-1:0] s_axi_arvalid;
  output wire [AXIS_PORTS-1:0] s_axi_arready;
  input wire [AXIS_PORTS*BL2_AXIS_ID_W-1:0] s_axi_arid;
  input wire [AXIS_PORTS*BL2_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [AXIS_PORTS*8-1:0] s_axi_arlen;
  input wire [AXIS_PORTS*3-1:0] s_axi_arsize;
  input wire [AXIS_PORTS*2-1:0] s_axi_arburst;
  output wire [AXIS_PORTS-1:0] s_axi_rvalid;
  input wire [AXIS_PORTS-1:0] s_axi_rready;
  output wire [AXIS_PORTS*BL2_AXIS_ID_W-1:0] s_axi_rid;
  output wire [AXIS_PORTS*BL2_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [AXIS_PORTS*2-1:0] s_axi_rresp;
  output wire [AXIS_PORTS-1:0] s_axi_rlast;
  output wire [AXIS_PORTS*BL2_AXI_USER_W-1:0] s_axi_ruser;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [BL2_APB_ADDR_W-1:0] apb_paddr;
  input wire [BL2_APB_DATA_W-1:0] apb_pwdata;
  input wire [4-1:0] apb_pstrb;
  input wire [3-1:0] apb_pprot;
  output wire [BL2_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq_error;
  output wire irq_fatal;

  bl2_die #(
      .CORES(CORES),
      .SLICES(SLICES),
      .SETS(SETS),
      .WAYS(WAYS),
      .LINKS(LINKS),
      .AXIS_PORTS(AXIS_PORTS),
      .LFC_TRK(LFC_TRK),
      .IO_TRK(IO_TRK),
      .CO_TRK(CO_TRK),
      .SNP_TRK(SNP_TRK),
      .PWB_LINES(PWB_LINES)
  ) u_die (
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
      .irq_fatal(irq_fatal),
      .lnk_tx_r1_valid(),
      .lnk_tx_r1_hdr(),
      .lnk_tx_r1_data(),
      .lnk_tx_r1_ecc(),
      .lnk_tx_r2_valid(),
      .lnk_tx_r2_hdr(),
      .lnk_tx_r2_data(),
      .lnk_rx_r1_valid({1{1'b0}}),
      .lnk_rx_r1_hdr({FH_W{1'b0}}),
      .lnk_rx_r1_data({BL2_BEAT_W{1'b0}}),
      .lnk_rx_r1_ecc({FB_R1_ECC_W{1'b0}}),
      .lnk_rx_r2_valid({1{1'b0}}),
      .lnk_rx_r2_hdr({FH_W{1'b0}}),
      .lnk_rx_r2_data({R2_PAY_W{1'b0}})
  );

endmodule
