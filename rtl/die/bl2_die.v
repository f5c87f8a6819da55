// Benson-L2 die core shared by the multi-die and single-die builds
module bl2_die #(
    parameter integer CORES = 16,
    parameter integer SLICES = 4,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer LINKS = 3,
    parameter integer AXIS_PORTS = 1,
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
    lnk_tx_r1_valid,
    lnk_tx_r1_hdr,
    lnk_tx_r1_data,
    lnk_tx_r1_ecc,
    lnk_tx_r2_valid,
    lnk_tx_r2_hdr,
    lnk_tx_r2_data,
    lnk_rx_r1_valid,
    lnk_rx_r1_hdr,
    lnk_rx_r1_data,
    lnk_rx_r1_ecc,
    lnk_rx_r2_valid,
    lnk_rx_r2_hdr,
    lnk_rx_r2_data,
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
`include "bl2_cmd.vh"
`include "bl2_fabric.vh"
`include "bl2_pass.vh"
`include "bl2_regs.vh"

  localparam integer LINK_PORTS = (LINKS > 0) ? LINKS : 1;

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
  output wire [LINK_PORTS-1:0] lnk_tx_r1_valid;
  output wire [LINK_PORTS*FH_W-1:0] lnk_tx_r1_hdr;
  output wire [LINK_PORTS*BL2_BEAT_W-1:0] lnk_tx_r1_data;
  output wire [LINK_PORTS*FB_R1_ECC_W-1:0] lnk_tx_r1_ecc;
  output wire [LINK_PORTS-1:0] lnk_tx_r2_valid;
  output wire [LINK_PORTS*FH_W-1:0] lnk_tx_r2_hdr;
  output wire [LINK_PORTS*R2_PAY_W-1:0] lnk_tx_r2_data;
  input wire [LINK_PORTS-1:0] lnk_rx_r1_valid;
  input wire [LINK_PORTS*FH_W-1:0] lnk_rx_r1_hdr;
  input wire [LINK_PORTS*BL2_BEAT_W-1:0] lnk_rx_r1_data;
  input wire [LINK_PORTS*FB_R1_ECC_W-1:0] lnk_rx_r1_ecc;
  input wire [LINK_PORTS-1:0] lnk_rx_r2_valid;
  input wire [LINK_PORTS*FH_W-1:0] lnk_rx_r2_hdr;
  input wire [LINK_PORTS*R2_PAY_W-1:0] lnk_rx_r2_data;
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

  localparam integer FABRIC = (LINKS > 0) ? 1 : 0;
  localparam integer CORE_W = 4;
  localparam integer LID_W = BL2_AXIM_ID_W - BL2_SLICE_IDX_W;
  localparam integer IO_TAG_W = 5;
  localparam integer SLICE_EVTS = 8;
  localparam integer CIF_EVTS = 2 * CORES;
  localparam integer EVT_SLICE_BASE = CIF_EVTS;
  localparam integer EVT_HOME = EVT_SLICE_BASE + SLICES * SLICE_EVTS;
  localparam integer EVT_IO_BASE = EVT_HOME + 1;
  localparam integer LINK_EVTS = 5;
  localparam integer EVT_LINK_BASE = EVT_IO_BASE + AXIS_PORTS;
  localparam integer EVT_PORTS = EVT_LINK_BASE + LINKS * LINK_EVTS;
  localparam integer LOST_PORTS = 2 * SLICES;  // per slice: requester, then snooper

  // RESET
  wire rst_n_sync;

  bl2_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  // CONFIGURATION FROM RAS
  wire                          ras_enable;
  wire [BL2_HOME_SHIFT_W-1:0]   ras_home_shift;
  wire [BL2_HOME_MAP_W-1:0]     ras_home_map;
  wire [BL2_LINE_W-1:0]         ras_addr_lo;
  wire [BL2_LINE_W:0]           ras_addr_hi;
  wire [BL2_LINE_W-1:0]         ras_rsv_base;
  wire [BL2_LINE_W:0]           ras_rsv_size;
  wire [BL2_LINE_W:0]           ras_rsv_end;
  wire [15:0]                   ras_rsv_ways;                 // one bit per way at full size
  wire [BL2_TO_W-1:0]           ras_to_xi;
  wire [BL2_TO_W-1:0]           ras_to_mem;
  wire [BL2_TO_W-1:0]           ras_to_presp;
  wire [BL2_TO_W-1:0]           ras_to_cresp;
  wire [BL2_TO_W-1:0]           ras_to_fresp;
  wire [BL2_TO_W-1:0]           ras_to_snp;
  wire [BL2_TO_W-1:0]           ras_to_link;
  wire [BL2_TO_W-1:0]           ras_link_stall;
  wire [BL2_TO_W-1:0]           ras_to_fv;
  wire [BL2_LIMITS_FIELD_W-1:0] ras_reject_limit;
  wire [BL2_LIMITS_FIELD_W-1:0] ras_backoff;
  wire [BL2_LIMITS_FIELD_W-1:0] ras_replay_limit;
  wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  wire [BL2_SNP_CRD_W-1:0]      ras_snp_credits;
  wire [BL2_CORE_CAP_W-1:0]     ras_core_cap;
  wire [BL2_PF_THRESH_W-1:0]    ras_pf_thresh;
  wire [LINK_PORTS-1:0]         ras_link_en;
  wire [LINK_PORTS-1:0]         ras_link_rst;
  wire [CORES-1:0]              ras_core_fence;
  wire                          ras_partition;
  wire [15:0]                   ras_scrub_gap;
  wire                          ras_del_start;
  wire [1:0]                    ras_del_slice;
  wire [11:0]                   ras_del_set;
  wire [3:0]                    ras_del_way;
  wire                          ras_rsv_start;
  wire [15:0]                   ras_rsv_old;
  wire [SLICES-1:0]             slc_del_done;
  wire [SLICES-1:0]             slc_rsv_done;

  wire [LINK_PORTS-1:0] lnk_up;
  wire [LINK_PORTS-1:0] lnk_up_next;  // lnk_up of the next cycle, for the snoopers' copies
  wire [LINK_PORTS-1:0] lnk_credit_hold;  // re-init after lost credits, broadcasts held
  wire [LINK_PORTS-1:0] lnk_credit_fail;

  // LOST CREDIT RE-INIT
  wire [SLICES*LINK_PORTS-1:0] slice_reinit;  // [slice*LINK_PORTS + link]
  wire [SLICES*LINK_PORTS-1:0] slice_co_loss;  // [slice*LINK_PORTS + link]
  reg [LINK_PORTS-1:0] lnk_reinit;
  reg [LINK_PORTS-1:0] lnk_co_loss;
  integer reinit_slice;

  always @* begin
    lnk_reinit = {LINK_PORTS{1'b0}};
    lnk_co_loss = {LINK_PORTS{1'b0}};
    for (reinit_slice = 0; reinit_slice < SLICES; reinit_slice = reinit_slice + 1) begin
      lnk_reinit = lnk_reinit | slice_reinit[reinit_slice*LINK_PORTS+:LINK_PORTS];
      lnk_co_loss = lnk_co_loss | slice_co_loss[reinit_slice*LINK_PORTS+:LINK_PORTS];
    end
  end

  // SLICE PORTS OF THE LINKS
  // Slice side fields are indexed [slice*LINK_PORTS + link], link side fields
  // [link*SLICES + slice]. Delivered type, beat and data are shared by the slices of a link.
  wire [SLICES*LINK_PORTS-1:0]            sl_r1_valid;
  wire [SLICES*LINK_PORTS*3-1:0]          sl_r1_type;
  wire [SLICES*LINK_PORTS*BL2_BEAT_W-1:0] sl_r1_data;
  wire [SLICES*LINK_PORTS-1:0]            sl_r1_ready;
  wire [SLICES*LINK_PORTS-1:0]            sl_r2_valid;
  wire [SLICES*LINK_PORTS*3-1:0]          sl_r2_type;
  wire [SLICES*LINK_PORTS*R2_PAY_W-1:0]   sl_r2_data;
  wire [SLICES*LINK_PORTS-1:0]            sl_r2_ready;
  wire [SLICES*LINK_PORTS-1:0]            sl_r1_dlv_valid;
  wire [SLICES*LINK_PORTS-1:0]            sl_r1_dlv_ready;
  wire [SLICES*LINK_PORTS-1:0]            sl_r2_dlv_valid;
  wire [SLICES*LINK_PORTS-1:0]            sl_r2_dlv_ready;
  wire [SLICES*LINK_PORTS-1:0]            sl_tag_drop;
  wire [LINK_PORTS*SLICES-1:0]            lk_r1_valid;
  wire [LINK_PORTS*SLICES*3-1:0]          lk_r1_type;
  wire [LINK_PORTS*SLICES*BL2_BEAT_W-1:0] lk_r1_data;
  wire [LINK_PORTS*SLICES-1:0]            lk_r1_ready;
  wire [LINK_PORTS*SLICES-1:0]            lk_r2_valid;
  wire [LINK_PORTS*SLICES*3-1:0]          lk_r2_type;
  wire [LINK_PORTS*SLICES*R2_PAY_W-1:0]   lk_r2_data;
  wire [LINK_PORTS*SLICES-1:0]            lk_r2_ready;
  wire [LINK_PORTS*SLICES-1:0]            lk_r1_dlv_valid;
  wire [LINK_PORTS*SLICES-1:0]            lk_r1_dlv_ready;
  wire [LINK_PORTS*SLICES-1:0]            lk_r2_dlv_valid;
  wire [LINK_PORTS*SLICES-1:0]            lk_r2_dlv_ready;
  wire [LINK_PORTS*SLICES-1:0]            lk_tag_drop;
  wire [LINK_PORTS*3-1:0]                 lk_r1_dlv_type;
  wire [LINK_PORTS-1:0]                   lk_r1_dlv_beat;
  wire [LINK_PORTS*BL2_BEAT_W-1:0]        lk_r1_dlv_data;
  wire [LINK_PORTS*3-1:0]                 lk_r2_dlv_type;
  wire [LINK_PORTS*R2_PAY_W-1:0]          lk_r2_dlv_data;
  wire [LINK_PORTS*3-1:0]                 sl_r1_dlv_type;
  wire [LINK_PORTS*3-1:0]                 sl_r2_dlv_type;

  genvar tl;
  genvar ts;
  generate
    for (tl = 0; tl < LINK_PORTS; tl = tl + 1) begin : g_link_map
      // The link leaves its delivered type undefined while no slice is offered a message, and the
      // slice multiplexers steer their ready by the type, so the type is forced to idle then.
      assign sl_r1_dlv_type[tl*3+:3] = (|lk_r1_dlv_valid[tl*SLICES+:SLICES]) ? lk_r1_dlv_type[tl*3+:3] : R1_IDLE;
      assign sl_r2_dlv_type[tl*3+:3] = (|lk_r2_dlv_valid[tl*SLICES+:SLICES]) ? lk_r2_dlv_type[tl*3+:3] : R2_IDLE;
      for (ts = 0; ts < SLICES; ts = ts + 1) begin : g_slice_map
        localparam integer SI = ts * LINK_PORTS + tl;
        localparam integer LI = tl * SLICES + ts;
        assign lk_r1_valid[LI] = sl_r1_valid[SI];
        assign lk_r1_type[LI*3+:3] = sl_r1_type[SI*3+:3];
        assign lk_r1_data[LI*BL2_BEAT_W+:BL2_BEAT_W] = sl_r1_data[SI*BL2_BEAT_W+:BL2_BEAT_W];
        assign sl_r1_ready[SI] = lk_r1_ready[LI];
        assign lk_r2_valid[LI] = sl_r2_valid[SI];
        assign lk_r2_type[LI*3+:3] = sl_r2_type[SI*3+:3];
        assign lk_r2_data[LI*R2_PAY_W+:R2_PAY_W] = sl_r2_data[SI*R2_PAY_W+:R2_PAY_W];
        assign sl_r2_ready[SI] = lk_r2_ready[LI];
        assign sl_r1_dlv_valid[SI] = lk_r1_dlv_valid[LI];
        assign lk_r1_dlv_ready[LI] = sl_r1_dlv_ready[SI];
        assign sl_r2_dlv_valid[SI] = lk_r2_dlv_valid[LI];
        assign lk_r2_dlv_ready[LI] = sl_r2_dlv_ready[SI];
        assign sl_tag_drop[SI] = lk_tag_drop[LI];
      end
    end
  endgenerate

  // INIT
  // Every port stays closed until all slices have finished their directory sweep.
  wire [SLICES-1:0] slice_init_done;
  reg               init_done;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      init_done <= 1'b0;
    end else begin
      init_done <= &slice_init_done;
    end
  end

  // EVENTS
  wire [EVT_PORTS-1:0]           evt_valid;
  wire [EVT_PORTS*4-1:0]         evt_unit;
  wire [EVT_PORTS*8-1:0]         evt_code;
  wire [EVT_PORTS*BL2_PA_W-1:0]  evt_addr;
  wire [EVT_PORTS*16-1:0]        evt_syndrome;
  wire [EVT_PORTS-1:0]           evt_fatal;
  wire [LOST_PORTS*4-1:0]        evt_lost_unit;
  wire [LOST_PORTS*4-1:0]        evt_lost_n;

  genvar lost_slice;
  generate
    for (lost_slice = 0; lost_slice < SLICES; lost_slice = lost_slice + 1) begin : g_lost_unit
      assign evt_lost_unit[lost_slice*8+:8] = {BL2_UNIT_FSNP, BL2_UNIT_FREQ};
    end
  endgenerate

  // CIF TO SLICES
  wire [SLICES-1:0]                cif_fch_valid;
  wire [SLICES*CORE_W-1:0]         cif_fch_core;
  wire [SLICES*BL2_CMD_W-1:0]      cif_fch_cmd;
  wire [SLICES*BL2_TAG_W-1:0]      cif_fch_tag;
  wire [SLICES*BL2_LINE_W-1:0]     cif_fch_line;
  wire [SLICES-1:0]                lfc_fch_pop;
  wire [SLICES*CORES-1:0]          lfc_fch_block;
  wire [SLICES-1:0]                lfc_pf_ok;
  wire [SLICES-1:0]                cif_st_valid;
  wire [SLICES*CORE_W-1:0]         cif_st_core;
  wire [SLICES*BL2_CMD_W-1:0]      cif_st_cmd;
  wire [SLICES*BL2_TAG_W-1:0]      cif_st_tag;
  wire [SLICES*BL2_LINE_W-1:0]     cif_st_line;
  wire [SLICES-1:0]                cif_st_half;
  wire [SLICES*BL2_BEAT_BYTES-1:0] cif_st_mask;
  wire [SLICES*BL2_BEAT_W-1:0]     cif_st_data;
  wire [SLICES-1:0]                pipe_st_pop;
  wire [SLICES-1:0]                pipe_rsp_valid;
  wire [SLICES*CORE_W-1:0]         pipe_rsp_core;
  wire [SLICES*BL2_TAG_W-1:0]      pipe_rsp_tag;
  wire [SLICES*BL2_STAT_W-1:0]     pipe_rsp_status;
  wire [SLICES-1:0]                pipe_rsp_beat;
  wire [SLICES-1:0]                pipe_rsp_last;
  wire [SLICES*BL2_BEAT_W-1:0]     pipe_rsp_data;
  wire [SLICES*BL2_LINE_W-1:0]     pipe_rsp_line;
  wire [SLICES*CORES-1:0]          cif_rsp_free;
  wire [SLICES*CORES-1:0]          lfc_frsp_first;
  wire [SLICES*CORES-1:0]          lfc_frsp_second;
  wire [SLICES*BL2_TAG_W-1:0]      lfc_frsp_tag;
  wire [SLICES*BL2_STAT_W-1:0]     lfc_frsp_status;
  wire [SLICES*BL2_BEAT_W-1:0]     lfc_frsp_data;
  wire [SLICES*BL2_LINE_W-1:0]     lfc_frsp_line;
  wire [SLICES-1:0]                lfc_frsp_open;
  wire [SLICES*CORES-1:0]          lfc_fslot_open;
  wire [SLICES*CORES-1:0]          lfc_fslot_drop;
  wire [SLICES*CORES-1:0]          cif_frsp_free;
  wire [SLICES*CORES-1:0]          xi_out_valid;
  wire [SLICES*BL2_XI_SLOT_W-1:0]  xi_out_slot;
  wire [SLICES-1:0]                xi_out_kind;
  wire [SLICES*BL2_LINE_W-1:0]     xi_out_line;
  wire [SLICES*CORES-1:0]          cif_xi_take;
  wire [SLICES*CORES-1:0]          cif_xi_dlv;
  wire [SLICES*CORES-1:0]          cif_xia_valid;
  wire [SLICES*CORES*BL2_XI_SLOT_W-1:0] cif_xia_slot;
  wire [SLICES-1:0]                xi_timeout_valid;
  wire [SLICES*CORE_W-1:0]         xi_timeout_core;

  // No new core request reaches a slice while the block is disabled.
  wire [SLICES-1:0] fch_valid_enabled = cif_fch_valid & {SLICES{ras_enable}};
  wire [SLICES-1:0] st_valid_enabled = cif_st_valid & {SLICES{ras_enable}};

  // SLICES TO THE MEMORY MASTER
  wire [SLICES-1:0]             home_mrd_valid;
  wire [SLICES-1:0]             home_mrd_ready;
  wire [SLICES*LID_W-1:0]       home_mrd_id;
  wire [SLICES*BL2_LINE_W-1:0]  home_mrd_line;
  wire [SLICES*(1<<LID_W)-1:0]  home_mrd_blocked;
  wire [SLICES-1:0]             home_mwr_valid;
  wire [SLICES-1:0]             home_mwr_ready;
  wire [SLICES*LID_W-1:0]       home_mwr_id;
  wire [SLICES*BL2_LINE_W-1:0]  home_mwr_line;
  wire [SLICES-1:0]             home_mwr_beat;
  wire [SLICES*BL2_BEAT_W-1:0]  home_mwr_data;
  wire [SLICES-1:0]             home_mwr_poison;
  wire [SLICES-1:0]             home_mwr_done_valid;
  wire [SLICES*LID_W-1:0]       home_mwr_done_id;
  wire [SLICES-1:0]             home_mret_valid;
  wire [SLICES*LID_W-1:0]       home_mret_id;
  wire [SLICES-1:0]             home_mret_beat;
  wire [SLICES*BL2_BEAT_W-1:0]  home_mret_data;
  wire [SLICES-1:0]             home_mret_poison;

  // DMA FRONT ENDS TO SLICES, indexed [port*SLICES + slice]
  wire [AXIS_PORTS*SLICES-1:0]              iof_req_valid;
  wire [AXIS_PORTS*SLICES-1:0]              iot_req_ready;
  wire [AXIS_PORTS-1:0]                     iof_req_write;
  wire [AXIS_PORTS*IO_TAG_W-1:0]            iof_req_tag;
  wire [AXIS_PORTS*BL2_LINE_W-1:0]          iof_req_line;
  wire [AXIS_PORTS-1:0]                     iof_req_win;
  wire [AXIS_PORTS*2*BL2_BEAT_W-1:0]        iof_req_data;
  wire [AXIS_PORTS*2*BL2_AXI_STRB_W-1:0]    iof_req_strb;
  wire [AXIS_PORTS*SLICES-1:0]              iof_ret_ready;
  wire [SLICES*AXIS_PORTS-1:0]              iot_ret_valid;
  wire [SLICES-1:0]                         iot_ret_write;
  wire [SLICES*IO_TAG_W-1:0]                iot_ret_tag;
  wire [SLICES-1:0]                         iot_ret_beat;
  wire [SLICES*BL2_BEAT_W-1:0]              iot_ret_data;
  wire [SLICES-1:0]                         iot_ret_poison;

  // RAS
  bl2_ras #(
      .CORES(CORES),
      .SLICES(SLICES),
      .LINKS(LINK_PORTS),
      .EVT_PORTS(EVT_PORTS),
      .LOST_PORTS(LOST_PORTS),
      .LOST_W(4)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n_sync),
      .die_id(die_id),
      .init_done(init_done),
      .lnk_up(lnk_up),
      .lnk_reinit(lnk_credit_hold),
      .fab_partition(|lnk_credit_fail),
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
      .evt_valid(evt_valid),
      .evt_unit(evt_unit),
      .evt_code(evt_code),
      .evt_addr(evt_addr),
      .evt_syndrome(evt_syndrome),
      .evt_fatal(evt_fatal),
      .evt_lost_unit(evt_lost_unit),
      .evt_lost_n(evt_lost_n),
      .xi_timeout_valid(xi_timeout_valid),
      .xi_timeout_core(xi_timeout_core),
      .slc_del_done(slc_del_done),
      .slc_rsv_done(slc_rsv_done),
      .ras_enable(ras_enable),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .ras_addr_lo(ras_addr_lo),
      .ras_addr_hi(ras_addr_hi),
      .ras_rsv_base(ras_rsv_base),
      .ras_rsv_size(ras_rsv_size),
      .ras_rsv_end(ras_rsv_end),
      .ras_rsv_ways(ras_rsv_ways),
      .ras_to_xi(ras_to_xi),
      .ras_to_mem(ras_to_mem),
      .ras_to_presp(ras_to_presp),
      .ras_to_cresp(ras_to_cresp),
      .ras_to_fresp(ras_to_fresp),
      .ras_to_snp(ras_to_snp),
      .ras_to_link(ras_to_link),
      .ras_link_stall(ras_link_stall),
      .ras_to_fv(ras_to_fv),
      .ras_reject_limit(ras_reject_limit),
      .ras_backoff(ras_backoff),
      .ras_replay_limit(ras_replay_limit),
      .ras_query_limit(ras_query_limit),
      .ras_snp_credits(ras_snp_credits),
      .ras_core_cap(ras_core_cap),
      .ras_pf_thresh(ras_pf_thresh),
      .ras_link_en(ras_link_en),
      .ras_link_rst(ras_link_rst),
      .ras_core_fence(ras_core_fence),
      .ras_partition_clr(),
      .ras_scrub_gap(ras_scrub_gap),
      .ras_del_start(ras_del_start),
      .ras_del_slice(ras_del_slice),
      .ras_del_set(ras_del_set),
      .ras_del_way(ras_del_way),
      .ras_rsv_start(ras_rsv_start),
      .ras_rsv_old(ras_rsv_old),
      .ras_partition(ras_partition),
      .irq_error(irq_error),
      .irq_fatal(irq_fatal)
  );

  // CORE INTERFACE
  bl2_cif #(
      .CORES(CORES),
      .SLICES(SLICES)
  ) u_cif (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .ras_addr_lo(ras_addr_lo),
      .ras_addr_hi(ras_addr_hi),
      .ras_rsv_base(ras_rsv_base),
      .ras_rsv_end(ras_rsv_end),
      .ras_core_fence(ras_core_fence),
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
      .cif_evt_valid(evt_valid[0+:CIF_EVTS]),
      .cif_evt_unit(evt_unit[0+:CIF_EVTS*4]),
      .cif_evt_code(evt_code[0+:CIF_EVTS*8]),
      .cif_evt_addr(evt_addr[0+:CIF_EVTS*BL2_PA_W]),
      .cif_evt_syndrome(evt_syndrome[0+:CIF_EVTS*16]),
      .cif_evt_fatal(evt_fatal[0+:CIF_EVTS])
  );

  // SLICES
  genvar s;
  genvar p;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      wire [AXIS_PORTS-1:0] slice_iof_req_valid;
      wire [AXIS_PORTS-1:0] slice_iot_req_ready;
      wire [AXIS_PORTS-1:0] slice_iof_ret_ready;

      for (p = 0; p < AXIS_PORTS; p = p + 1) begin : g_port
        assign slice_iof_req_valid[p] = iof_req_valid[p*SLICES+s] & ras_enable;
        assign iot_req_ready[p*SLICES+s] = slice_iot_req_ready[p] & ras_enable;
        assign slice_iof_ret_ready[p] = iof_ret_ready[p*SLICES+s];
      end

      bl2_slice #(
          .CORES(CORES),
          .SETS(SETS),
          .WAYS(WAYS),
          .LFC_TRK(LFC_TRK),
          .IO_TRK(IO_TRK),
          .CO_TRK(CO_TRK),
          .SNP_TRK(SNP_TRK),
          .SLICES(SLICES),
          .SLICE_ID(s),
          .FABRIC(FABRIC),
          .AXIS_PORTS(AXIS_PORTS),
          .LINKS(LINKS)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n_sync),
          .die_id(die_id),
          .ras_home_shift(ras_home_shift),
          .ras_home_map(ras_home_map),
          .ras_scrub_gap(ras_scrub_gap),
          .ras_rsv_ways(ras_rsv_ways),
          .ras_del_start(ras_del_start && (ras_del_slice == s)),
          .ras_del_set(ras_del_set),
          .ras_del_way(ras_del_way),
          .ras_rsv_start(ras_rsv_start),
          .ras_rsv_old(ras_rsv_old),
          .slc_del_done(slc_del_done[s]),
          .slc_rsv_done(slc_rsv_done[s]),
          .ras_core_cap(ras_core_cap),
          .ras_pf_thresh(ras_pf_thresh),
          .ras_core_fence(ras_core_fence),
          .ras_to_xi(ras_to_xi),
          .ras_enable(ras_enable),
          .ras_to_presp(ras_to_presp),
          .ras_to_cresp(ras_to_cresp),
          .ras_to_fresp(ras_to_fresp),
          .ras_to_snp(ras_to_snp),
          .ras_to_fv(ras_to_fv),
          .ras_reject_limit(ras_reject_limit),
          .ras_backoff(ras_backoff),
          .ras_query_limit(ras_query_limit),
          .ras_snp_credits(ras_snp_credits),
          .ras_link_en(ras_link_en),
          .ras_partition(ras_partition),
          .dir_init_done(slice_init_done[s]),
          .cif_fch_valid(fch_valid_enabled[s]),
          .cif_fch_core(cif_fch_core[s*CORE_W+:CORE_W]),
          .cif_fch_cmd(cif_fch_cmd[s*BL2_CMD_W+:BL2_CMD_W]),
          .cif_fch_tag(cif_fch_tag[s*BL2_TAG_W+:BL2_TAG_W]),
          .cif_fch_line(cif_fch_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .lfc_fch_pop(lfc_fch_pop[s]),
          .lfc_fch_block(lfc_fch_block[s*CORES+:CORES]),
          .lfc_pf_ok(lfc_pf_ok[s]),
          .cif_st_valid(st_valid_enabled[s]),
          .cif_st_core(cif_st_core[s*CORE_W+:CORE_W]),
          .cif_st_cmd(cif_st_cmd[s*BL2_CMD_W+:BL2_CMD_W]),
          .cif_st_tag(cif_st_tag[s*BL2_TAG_W+:BL2_TAG_W]),
          .cif_st_line(cif_st_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .cif_st_half(cif_st_half[s]),
          .cif_st_mask(cif_st_mask[s*BL2_BEAT_BYTES+:BL2_BEAT_BYTES]),
          .cif_st_data(cif_st_data[s*BL2_BEAT_W+:BL2_BEAT_W]),
          .pipe_st_pop(pipe_st_pop[s]),
          .pipe_rsp_valid(pipe_rsp_valid[s]),
          .pipe_rsp_core(pipe_rsp_core[s*CORE_W+:CORE_W]),
          .pipe_rsp_tag(pipe_rsp_tag[s*BL2_TAG_W+:BL2_TAG_W]),
          .pipe_rsp_status(pipe_rsp_status[s*BL2_STAT_W+:BL2_STAT_W]),
          .pipe_rsp_beat(pipe_rsp_beat[s]),
          .pipe_rsp_last(pipe_rsp_last[s]),
          .pipe_rsp_data(pipe_rsp_data[s*BL2_BEAT_W+:BL2_BEAT_W]),
          .pipe_rsp_line(pipe_rsp_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .cif_rsp_free(cif_rsp_free[s*CORES+:CORES]),
          .lfc_frsp_first(lfc_frsp_first[s*CORES+:CORES]),
          .lfc_frsp_second(lfc_frsp_second[s*CORES+:CORES]),
          .lfc_frsp_tag(lfc_frsp_tag[s*BL2_TAG_W+:BL2_TAG_W]),
          .lfc_frsp_status(lfc_frsp_status[s*BL2_STAT_W+:BL2_STAT_W]),
          .lfc_frsp_data(lfc_frsp_data[s*BL2_BEAT_W+:BL2_BEAT_W]),
          .lfc_frsp_line(lfc_frsp_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .lfc_frsp_open(lfc_frsp_open[s]),
          .lfc_fslot_open(lfc_fslot_open[s*CORES+:CORES]),
          .lfc_fslot_drop(lfc_fslot_drop[s*CORES+:CORES]),
          .cif_frsp_free(cif_frsp_free[s*CORES+:CORES]),
          .xi_out_valid(xi_out_valid[s*CORES+:CORES]),
          .xi_out_slot(xi_out_slot[s*BL2_XI_SLOT_W+:BL2_XI_SLOT_W]),
          .xi_out_kind(xi_out_kind[s]),
          .xi_out_line(xi_out_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .cif_xi_take(cif_xi_take[s*CORES+:CORES]),
          .cif_xi_dlv(cif_xi_dlv[s*CORES+:CORES]),
          .cif_xia_valid(cif_xia_valid[s*CORES+:CORES]),
          .cif_xia_slot(cif_xia_slot[s*CORES*BL2_XI_SLOT_W+:CORES*BL2_XI_SLOT_W]),
          .xi_timeout_valid(xi_timeout_valid[s]),
          .xi_timeout_core(xi_timeout_core[s*CORE_W+:CORE_W]),
          .home_mrd_valid(home_mrd_valid[s]),
          .home_mrd_ready(home_mrd_ready[s]),
          .home_mrd_id(home_mrd_id[s*LID_W+:LID_W]),
          .home_mrd_line(home_mrd_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .home_mrd_blocked(home_mrd_blocked[s*(1<<LID_W)+:(1<<LID_W)]),
          .home_mwr_valid(home_mwr_valid[s]),
          .home_mwr_ready(home_mwr_ready[s]),
          .home_mwr_id(home_mwr_id[s*LID_W+:LID_W]),
          .home_mwr_line(home_mwr_line[s*BL2_LINE_W+:BL2_LINE_W]),
          .home_mwr_beat(home_mwr_beat[s]),
          .home_mwr_data(home_mwr_data[s*BL2_BEAT_W+:BL2_BEAT_W]),
          .home_mwr_poison(home_mwr_poison[s]),
          .home_mwr_done_valid(home_mwr_done_valid[s]),
          .home_mwr_done_id(home_mwr_done_id[s*LID_W+:LID_W]),
          .home_mret_valid(home_mret_valid[s]),
          .home_mret_id(home_mret_id[s*LID_W+:LID_W]),
          .home_mret_beat(home_mret_beat[s]),
          .home_mret_data(home_mret_data[s*BL2_BEAT_W+:BL2_BEAT_W]),
          .home_mret_poison(home_mret_poison[s]),
          .iof_req_valid(slice_iof_req_valid),
          .iot_req_ready(slice_iot_req_ready),
          .iof_req_write(iof_req_write),
          .iof_req_tag(iof_req_tag),
          .iof_req_line(iof_req_line),
          .iof_req_data(iof_req_data),
          .iof_req_strb(iof_req_strb),
          .iot_ret_valid(iot_ret_valid[s*AXIS_PORTS+:AXIS_PORTS]),
          .iof_ret_ready(slice_iof_ret_ready),
          .iot_ret_write(iot_ret_write[s]),
          .iot_ret_tag(iot_ret_tag[s*IO_TAG_W+:IO_TAG_W]),
          .iot_ret_beat(iot_ret_beat[s]),
          .iot_ret_data(iot_ret_data[s*BL2_BEAT_W+:BL2_BEAT_W]),
          .iot_ret_poison(iot_ret_poison[s]),
          .fab_r1_valid(sl_r1_valid[s*LINK_PORTS+:LINK_PORTS]),
          .fab_r1_type(sl_r1_type[s*LINK_PORTS*3+:LINK_PORTS*3]),
          .fab_r1_data(sl_r1_data[s*LINK_PORTS*BL2_BEAT_W+:LINK_PORTS*BL2_BEAT_W]),
          .lnk_r1_ready(sl_r1_ready[s*LINK_PORTS+:LINK_PORTS]),
          .fab_r2_valid(sl_r2_valid[s*LINK_PORTS+:LINK_PORTS]),
          .fab_r2_type(sl_r2_type[s*LINK_PORTS*3+:LINK_PORTS*3]),
          .fab_r2_data(sl_r2_data[s*LINK_PORTS*R2_PAY_W+:LINK_PORTS*R2_PAY_W]),
          .lnk_r2_ready(sl_r2_ready[s*LINK_PORTS+:LINK_PORTS]),
          .lnk_r1_dlv_valid(sl_r1_dlv_valid[s*LINK_PORTS+:LINK_PORTS]),
          .lnk_r1_dlv_type(sl_r1_dlv_type),
          .lnk_r1_dlv_beat(lk_r1_dlv_beat),
          .lnk_r1_dlv_data(lk_r1_dlv_data),
          .fab_r1_dlv_ready(sl_r1_dlv_ready[s*LINK_PORTS+:LINK_PORTS]),
          .lnk_r2_dlv_valid(sl_r2_dlv_valid[s*LINK_PORTS+:LINK_PORTS]),
          .lnk_r2_dlv_type(sl_r2_dlv_type),
          .lnk_r2_dlv_data(lk_r2_dlv_data),
          .fab_r2_dlv_ready(sl_r2_dlv_ready[s*LINK_PORTS+:LINK_PORTS]),
          .lnk_tag_drop(sl_tag_drop[s*LINK_PORTS+:LINK_PORTS]),
          .lnk_up(lnk_up),
          .lnk_up_next(lnk_up_next),
          .lnk_credit_hold(lnk_credit_hold),
          .slice_evt_valid(evt_valid[(EVT_SLICE_BASE+s*SLICE_EVTS)+:SLICE_EVTS]),
          .slice_evt_unit(evt_unit[(EVT_SLICE_BASE+s*SLICE_EVTS)*4+:SLICE_EVTS*4]),
          .slice_evt_code(evt_code[(EVT_SLICE_BASE+s*SLICE_EVTS)*8+:SLICE_EVTS*8]),
          .slice_evt_addr(evt_addr[(EVT_SLICE_BASE+s*SLICE_EVTS)*BL2_PA_W+:SLICE_EVTS*BL2_PA_W]),
          .slice_evt_syndrome(evt_syndrome[(EVT_SLICE_BASE+s*SLICE_EVTS)*16+:SLICE_EVTS*16]),
          .slice_evt_fatal(evt_fatal[(EVT_SLICE_BASE+s*SLICE_EVTS)+:SLICE_EVTS]),
          .slice_evt_lost_n(evt_lost_n[s*8+:8]),
          .iof_req_win(iof_req_win),
          .freq_reinit(slice_reinit[s*LINK_PORTS+:LINK_PORTS]),
          .freq_co_loss(slice_co_loss[s*LINK_PORTS+:LINK_PORTS])
      );
    end
  endgenerate

  // MEMORY MASTER
  bl2_home_axi #(
      .SLICES(SLICES),
      .PWB_LINES(PWB_LINES)
  ) u_home_axi (
      .clk(clk),
      .rst_n(rst_n_sync),
      .ras_to_mem(ras_to_mem),
      .home_mrd_valid(home_mrd_valid),
      .home_mrd_ready(home_mrd_ready),
      .home_mrd_id(home_mrd_id),
      .home_mrd_line(home_mrd_line),
      .home_mrd_blocked(home_mrd_blocked),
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
      .home_evt_valid(evt_valid[EVT_HOME]),
      .home_evt_code(evt_code[EVT_HOME*8+:8]),
      .home_evt_addr(evt_addr[EVT_HOME*BL2_PA_W+:BL2_PA_W]),
      .home_evt_syndrome(evt_syndrome[EVT_HOME*16+:16])
  );

  assign evt_unit[EVT_HOME*4+:4] = BL2_UNIT_HOME;
  assign evt_fatal[EVT_HOME] = (evt_code[EVT_HOME*8+:8] == BL2_HOME_EVT_WR_LIST_FULL);

  // DMA FRONT ENDS
  generate
    for (p = 0; p < AXIS_PORTS; p = p + 1) begin : g_axis
      wire [SLICES-1:0] port_iot_ret_valid;

      for (s = 0; s < SLICES; s = s + 1) begin : g_ret
        assign port_iot_ret_valid[s] = iot_ret_valid[s*AXIS_PORTS+p];
      end

      bl2_io_front #(
          .SLICES(SLICES)
      ) u_io_front (
          .clk(clk),
          .rst_n(rst_n_sync),
          .init_done(init_done),
          .ras_addr_lo(ras_addr_lo),
          .ras_addr_hi(ras_addr_hi),
          .ras_rsv_base(ras_rsv_base),
          .ras_rsv_size(ras_rsv_size),
          .s_axi_awvalid(s_axi_awvalid[p]),
          .s_axi_awready(s_axi_awready[p]),
          .s_axi_awid(s_axi_awid[p*BL2_AXIS_ID_W+:BL2_AXIS_ID_W]),
          .s_axi_awaddr(s_axi_awaddr[p*BL2_AXI_ADDR_W+:BL2_AXI_ADDR_W]),
          .s_axi_awlen(s_axi_awlen[p*8+:8]),
          .s_axi_awsize(s_axi_awsize[p*3+:3]),
          .s_axi_awburst(s_axi_awburst[p*2+:2]),
          .s_axi_wvalid(s_axi_wvalid[p]),
          .s_axi_wready(s_axi_wready[p]),
          .s_axi_wdata(s_axi_wdata[p*BL2_AXI_DATA_W+:BL2_AXI_DATA_W]),
          .s_axi_wstrb(s_axi_wstrb[p*BL2_AXI_STRB_W+:BL2_AXI_STRB_W]),
          .s_axi_wlast(s_axi_wlast[p]),
          .s_axi_bvalid(s_axi_bvalid[p]),
          .s_axi_bready(s_axi_bready[p]),
          .s_axi_bid(s_axi_bid[p*BL2_AXIS_ID_W+:BL2_AXIS_ID_W]),
          .s_axi_bresp(s_axi_bresp[p*2+:2]),
          .s_axi_arvalid(s_axi_arvalid[p]),
          .s_axi_arready(s_axi_arready[p]),
          .s_axi_arid(s_axi_arid[p*BL2_AXIS_ID_W+:BL2_AXIS_ID_W]),
          .s_axi_araddr(s_axi_araddr[p*BL2_AXI_ADDR_W+:BL2_AXI_ADDR_W]),
          .s_axi_arlen(s_axi_arlen[p*8+:8]),
          .s_axi_arsize(s_axi_arsize[p*3+:3]),
          .s_axi_arburst(s_axi_arburst[p*2+:2]),
          .s_axi_rvalid(s_axi_rvalid[p]),
          .s_axi_rready(s_axi_rready[p]),
          .s_axi_rid(s_axi_rid[p*BL2_AXIS_ID_W+:BL2_AXIS_ID_W]),
          .s_axi_rdata(s_axi_rdata[p*BL2_AXI_DATA_W+:BL2_AXI_DATA_W]),
          .s_axi_rresp(s_axi_rresp[p*2+:2]),
          .s_axi_rlast(s_axi_rlast[p]),
          .s_axi_ruser(s_axi_ruser[p*BL2_AXI_USER_W+:BL2_AXI_USER_W]),
          .iof_req_valid(iof_req_valid[p*SLICES+:SLICES]),
          .iot_req_ready(iot_req_ready[p*SLICES+:SLICES]),
          .iof_req_write(iof_req_write[p]),
          .iof_req_tag(iof_req_tag[p*IO_TAG_W+:IO_TAG_W]),
          .iof_req_line(iof_req_line[p*BL2_LINE_W+:BL2_LINE_W]),
          .iof_req_win(iof_req_win[p]),
          .iof_req_data(iof_req_data[p*2*BL2_BEAT_W+:2*BL2_BEAT_W]),
          .iof_req_strb(iof_req_strb[p*2*BL2_AXI_STRB_W+:2*BL2_AXI_STRB_W]),
          .iot_ret_valid(port_iot_ret_valid),
          .iof_ret_ready(iof_ret_ready[p*SLICES+:SLICES]),
          .iot_ret_write(iot_ret_write),
          .iot_ret_tag(iot_ret_tag),
          .iot_ret_beat(iot_ret_beat),
          .iot_ret_data(iot_ret_data),
          .iot_ret_poison(iot_ret_poison),
          .io_evt_valid(evt_valid[EVT_IO_BASE+p]),
          .io_evt_code(evt_code[(EVT_IO_BASE+p)*8+:8]),
          .io_evt_addr(evt_addr[(EVT_IO_BASE+p)*BL2_PA_W+:BL2_PA_W]),
          .io_evt_syndrome(evt_syndrome[(EVT_IO_BASE+p)*16+:16])
      );

      assign evt_unit[(EVT_IO_BASE+p)*4+:4] = BL2_UNIT_IO;
      assign evt_fatal[EVT_IO_BASE+p] = 1'b0;
    end
  endgenerate

  // FABRIC LINKS
  generate
    if (LINKS > 0) begin : g_fabric
      genvar l;
      for (l = 0; l < LINKS; l = l + 1) begin : g_link
        bl2_link #(
            .SLICES(SLICES),
            .LINK_ID(l)
        ) u_link (
            .clk(clk),
            .rst_n(rst_n_sync),
            .die_id(die_id),
            .init_done(init_done),
            .ras_link_en(ras_link_en[l]),
            .ras_link_rst(ras_link_rst[l]),
            .ras_to_link(ras_to_link),
            .ras_replay_limit(ras_replay_limit),
            .ras_stall_limit(ras_link_stall),
            .lnk_up(lnk_up[l]),
            .lnk_up_next(lnk_up_next[l]),
            .lnk_tx_r1_valid(lnk_tx_r1_valid[l]),
            .lnk_tx_r1_hdr(lnk_tx_r1_hdr[l*FH_W+:FH_W]),
            .lnk_tx_r1_data(lnk_tx_r1_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .lnk_tx_r1_ecc(lnk_tx_r1_ecc[l*FB_R1_ECC_W+:FB_R1_ECC_W]),
            .lnk_tx_r2_valid(lnk_tx_r2_valid[l]),
            .lnk_tx_r2_hdr(lnk_tx_r2_hdr[l*FH_W+:FH_W]),
            .lnk_tx_r2_data(lnk_tx_r2_data[l*R2_PAY_W+:R2_PAY_W]),
            .lnk_rx_r1_valid(lnk_rx_r1_valid[l]),
            .lnk_rx_r1_hdr(lnk_rx_r1_hdr[l*FH_W+:FH_W]),
            .lnk_rx_r1_data(lnk_rx_r1_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .lnk_rx_r1_ecc(lnk_rx_r1_ecc[l*FB_R1_ECC_W+:FB_R1_ECC_W]),
            .lnk_rx_r2_valid(lnk_rx_r2_valid[l]),
            .lnk_rx_r2_hdr(lnk_rx_r2_hdr[l*FH_W+:FH_W]),
            .lnk_rx_r2_data(lnk_rx_r2_data[l*R2_PAY_W+:R2_PAY_W]),
            .fab_r1_valid(lk_r1_valid[l*SLICES+:SLICES]),
            .fab_r1_type(lk_r1_type[l*SLICES*3+:SLICES*3]),
            .fab_r1_data(lk_r1_data[l*SLICES*BL2_BEAT_W+:SLICES*BL2_BEAT_W]),
            .lnk_r1_ready(lk_r1_ready[l*SLICES+:SLICES]),
            .fab_r2_valid(lk_r2_valid[l*SLICES+:SLICES]),
            .fab_r2_type(lk_r2_type[l*SLICES*3+:SLICES*3]),
            .fab_r2_data(lk_r2_data[l*SLICES*R2_PAY_W+:SLICES*R2_PAY_W]),
            .lnk_r2_ready(lk_r2_ready[l*SLICES+:SLICES]),
            .lnk_r1_dlv_valid(lk_r1_dlv_valid[l*SLICES+:SLICES]),
            .lnk_r1_dlv_type(lk_r1_dlv_type[l*3+:3]),
            .lnk_r1_dlv_beat(lk_r1_dlv_beat[l]),
            .lnk_r1_dlv_data(lk_r1_dlv_data[l*BL2_BEAT_W+:BL2_BEAT_W]),
            .fab_r1_dlv_ready(lk_r1_dlv_ready[l*SLICES+:SLICES]),
            .lnk_r2_dlv_valid(lk_r2_dlv_valid[l*SLICES+:SLICES]),
            .lnk_r2_dlv_type(lk_r2_dlv_type[l*3+:3]),
            .lnk_r2_dlv_data(lk_r2_dlv_data[l*R2_PAY_W+:R2_PAY_W]),
            .fab_r2_dlv_ready(lk_r2_dlv_ready[l*SLICES+:SLICES]),
            .lnk_tag_drop(lk_tag_drop[l*SLICES+:SLICES]),
            .lnk_evt_valid(evt_valid[(EVT_LINK_BASE+l*LINK_EVTS)+:LINK_EVTS]),
            .lnk_evt_unit(evt_unit[(EVT_LINK_BASE+l*LINK_EVTS)*4+:LINK_EVTS*4]),
            .lnk_evt_code(evt_code[(EVT_LINK_BASE+l*LINK_EVTS)*8+:LINK_EVTS*8]),
            .lnk_evt_addr(evt_addr[(EVT_LINK_BASE+l*LINK_EVTS)*BL2_PA_W+:LINK_EVTS*BL2_PA_W]),
            .lnk_evt_syndrome(evt_syndrome[(EVT_LINK_BASE+l*LINK_EVTS)*16+:LINK_EVTS*16]),
            .lnk_evt_fatal(evt_fatal[(EVT_LINK_BASE+l*LINK_EVTS)+:LINK_EVTS]),
            .fab_reinit(lnk_reinit[l]),
            .fab_loss(lnk_co_loss[l]),
            .lnk_credit_hold(lnk_credit_hold[l]),
            .lnk_credit_fail(lnk_credit_fail[l])
        );
      end
    end else begin : g_no_fabric
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_link_side = ^{lk_r1_valid, lk_r1_type, lk_r1_data, lk_r2_valid, lk_r2_type, lk_r2_data,
                               lk_r1_dlv_ready, lk_r2_dlv_ready, lnk_reinit,
                               lnk_co_loss};
      /* verilator lint_on UNUSEDSIGNAL */
      assign lnk_up = 1'b0;
      assign lnk_up_next = 1'b0;
      assign lnk_credit_hold = 1'b0;
      assign lnk_credit_fail = 1'b0;
      assign lk_r1_ready = {SLICES{1'b0}};
      assign lk_r2_ready = {SLICES{1'b0}};
      assign lk_r1_dlv_valid = {SLICES{1'b0}};
      assign lk_r2_dlv_valid = {SLICES{1'b0}};
      assign lk_tag_drop = {SLICES{1'b0}};
      assign lk_r1_dlv_type = 3'd0;
      assign lk_r1_dlv_beat = 1'b0;
      assign lk_r1_dlv_data = {BL2_BEAT_W{1'b0}};
      assign lk_r2_dlv_type = 3'd0;
      assign lk_r2_dlv_data = {R2_PAY_W{1'b0}};
      assign lnk_tx_r1_valid = 1'b0;
      assign lnk_tx_r1_hdr = {FH_W{1'b0}};
      assign lnk_tx_r1_data = {BL2_BEAT_W{1'b0}};
      assign lnk_tx_r1_ecc = {FB_R1_ECC_W{1'b0}};
      assign lnk_tx_r2_valid = 1'b0;
      assign lnk_tx_r2_hdr = {FH_W{1'b0}};
      assign lnk_tx_r2_data = {R2_PAY_W{1'b0}};
    end
  endgenerate

endmodule
