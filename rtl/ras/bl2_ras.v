// Configuration registers, error log, event counters and interrupts behind the APB4 slave
module bl2_ras #(
    parameter integer CORES = 16,
    parameter integer SLICES = 4,
    parameter integer LINKS = 3,
    parameter integer EVT_PORTS = 32,
    parameter integer LOST_PORTS = 1,
    parameter integer LOST_W = 4
) (
    clk,
    rst_n,
    die_id,
    init_done,
    lnk_up,
    lnk_reinit,
    fab_partition,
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
    evt_valid,
    evt_unit,
    evt_code,
    evt_addr,
    evt_syndrome,
    evt_fatal,
    evt_lost_unit,
    evt_lost_n,
    xi_timeout_valid,
    xi_timeout_core,
    slc_del_done,
    slc_rsv_done,
    ras_enable,
    ras_home_shift,
    ras_home_map,
    ras_addr_lo,
    ras_addr_hi,
    ras_rsv_base,
    ras_rsv_size,
    ras_rsv_end,
    ras_rsv_ways,
    ras_to_xi,
    ras_to_mem,
    ras_to_presp,
    ras_to_cresp,
    ras_to_fresp,
    ras_to_snp,
    ras_to_link,
    ras_link_stall,
    ras_to_fv,
    ras_reject_limit,
    ras_backoff,
    ras_replay_limit,
    ras_query_limit,
    ras_snp_credits,
    ras_core_cap,
    ras_pf_thresh,
    ras_link_en,
    ras_link_rst,
    ras_core_fence,
    ras_partition_clr,
    ras_partition,
    ras_scrub_gap,
    ras_del_start,
    ras_del_slice,
    ras_del_set,
    ras_del_way,
    ras_rsv_start,
    ras_rsv_old,
    irq_error,
    irq_fatal
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  localparam integer UNITS = BL2_UNIT_CNT_NUM;
  localparam integer WAYS_W = 16;
  localparam [9:0] UNIT_CNT_WORD = BL2_REG_UNIT_CNT[11:2];
  localparam [31:0] UNITS_WORD = UNITS;
  localparam [9:0] UNIT_CNT_END = UNIT_CNT_WORD + UNITS_WORD[9:0];

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  input wire init_done;
  input wire [LINKS-1:0] lnk_up;
  input wire [LINKS-1:0] lnk_reinit;  // down for a re-init after lost snoop credits
  input wire fab_partition;

  // APB
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [BL2_APB_ADDR_W-1:0] apb_paddr;
  input wire [BL2_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  // Protection attributes are accepted and not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [BL2_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  // EVENTS
  input wire [EVT_PORTS-1:0] evt_valid;
  input wire [EVT_PORTS*4-1:0] evt_unit;
  input wire [EVT_PORTS*8-1:0] evt_code;
  input wire [EVT_PORTS*BL2_PA_W-1:0] evt_addr;
  input wire [EVT_PORTS*16-1:0] evt_syndrome;
  input wire [EVT_PORTS-1:0] evt_fatal;
  input wire [LOST_PORTS*4-1:0] evt_lost_unit;
  input wire [LOST_PORTS*LOST_W-1:0] evt_lost_n;  // events counted but not offered to the log
  input wire [SLICES-1:0] xi_timeout_valid;
  input wire [SLICES*4-1:0] xi_timeout_core;
  input wire [SLICES-1:0] slc_del_done;  // one cycle, the slice's delete has ended
  input wire [SLICES-1:0] slc_rsv_done;  // one cycle, the slice's reserved-way walk has ended

  // CONFIGURATION OUT
  output wire ras_enable;
  output wire [BL2_HOME_SHIFT_W-1:0] ras_home_shift;
  output wire [BL2_HOME_MAP_W-1:0] ras_home_map;
  output wire [BL2_LINE_W-1:0] ras_addr_lo;
  output wire [BL2_LINE_W:0] ras_addr_hi;
  output wire [BL2_LINE_W-1:0] ras_rsv_base;
  output wire [BL2_LINE_W:0] ras_rsv_size;
  output reg [BL2_LINE_W:0] ras_rsv_end;
  output wire [WAYS_W-1:0] ras_rsv_ways;
  output wire [BL2_TO_W-1:0] ras_to_xi;
  output wire [BL2_TO_W-1:0] ras_to_mem;
  output wire [BL2_TO_W-1:0] ras_to_presp;
  output wire [BL2_TO_W-1:0] ras_to_cresp;
  output wire [BL2_TO_W-1:0] ras_to_fresp;
  output wire [BL2_TO_W-1:0] ras_to_snp;
  output wire [BL2_TO_W-1:0] ras_to_link;
  output wire [BL2_TO_W-1:0] ras_link_stall;
  output wire [BL2_TO_W-1:0] ras_to_fv;
  output wire [BL2_LIMITS_FIELD_W-1:0] ras_reject_limit;
  output wire [BL2_LIMITS_FIELD_W-1:0] ras_backoff;
  output wire [BL2_LIMITS_FIELD_W-1:0] ras_replay_limit;
  output wire [BL2_LIMITS_FIELD_W-1:0] ras_query_limit;
  output wire [BL2_SNP_CRD_W-1:0] ras_snp_credits;
  output wire [BL2_CORE_CAP_W-1:0] ras_core_cap;
  output wire [BL2_PF_THRESH_W-1:0] ras_pf_thresh;
  output wire [LINKS-1:0] ras_link_en;
  output wire [LINKS-1:0] ras_link_rst;
  output wire [CORES-1:0] ras_core_fence;
  output reg ras_partition_clr;
  output reg ras_partition;
  output wire [BL2_SCRUB_W-1:0] ras_scrub_gap;
  output reg ras_del_start;
  output reg [1:0] ras_del_slice;
  output reg [BL2_DEL_SET_W-1:0] ras_del_set;
  output reg [3:0] ras_del_way;
  output reg ras_rsv_start;
  output reg [WAYS_W-1:0] ras_rsv_old;  // mask before the write that started the walk
  output reg irq_error;
  output reg irq_fatal;

  // WRITE MASKS
  localparam [31:0] M_CTRL = 32'h00000001;
  localparam [31:0] M_HOME = 32'h0000FF3F;
  localparam [31:0] M_LINE_L = 32'hFFFFFFFF;
  localparam [31:0] M_LINE_H = 32'h000003FF;
  localparam [31:0] M_LIMIT_H = 32'h000007FF;
  localparam [31:0] M_WAYS = 32'h0000FFFF;
  localparam [31:0] M_TO = 32'h0000FFFF;
  localparam [31:0] M_TO_LINK = 32'hFFFFFFFF;  // ack time-out and stall limit
  localparam [31:0] M_LIMITS = 32'hFFFFFFFF;
  localparam [31:0] M_SIX = 32'h0000003F;
  localparam [31:0] LINK_BITS = (32'h1 << LINKS) - 32'h1;
  localparam [31:0] M_LINK = LINK_BITS | (LINK_BITS << BL2_LINK_CTRL_RST_LSB);
  localparam [31:0] M_FENCE = (CORES >= 32) ? 32'hFFFFFFFF : ((32'h1 << CORES) - 32'h1);
  localparam [31:0] M_INT = 32'h00000003;
  localparam [31:0] M_SCRUB = 32'h0000FFFF;
  localparam [31:0] M_DEL = 32'h0003FFFF;
  localparam [31:0] M_ALL = 32'hFFFFFFFF;

  // APB PHASES
  // The read data and the error answer are decoded in the setup phase and registered, so
  // every access completes in its first access cycle with no wait state. An access that
  // waits for PREADY after reset is decoded again in each waiting cycle, because its setup
  // phase may have fallen inside the synchronized reset.
  reg ready_q;
  reg [31:0] rdata_q;
  reg slverr_q;
  wire access = apb_psel & apb_penable & ready_q;
  wire pending = apb_psel & ~access;  // setup, or an access phase still waiting
  wire [9:0] word = apb_paddr[11:2];
  wire in_word = (apb_paddr[1:0] != 2'b00);
  wire [31:0] byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign apb_pready  = ready_q;
  assign apb_prdata  = rdata_q;
  assign apb_pslverr = access & slverr_q;

  // REGISTERS
  reg [31:0] r_ctrl;
  reg [31:0] r_home;
  reg [31:0] r_addr_lo_l;
  reg [31:0] r_addr_lo_h;
  reg [31:0] r_addr_hi_l;
  reg [31:0] r_addr_hi_h;
  reg [31:0] r_rsv_base_l;
  reg [31:0] r_rsv_base_h;
  reg [31:0] r_rsv_size_l;
  reg [31:0] r_rsv_size_h;
  reg [31:0] r_rsv_ways;
  reg [31:0] r_to_xi;
  reg [31:0] r_to_mem;
  reg [31:0] r_to_presp;
  reg [31:0] r_to_cresp;
  reg [31:0] r_to_fresp;
  reg [31:0] r_to_snp;
  reg [31:0] r_to_link;
  reg [31:0] r_to_fv;
  reg [31:0] r_limits;
  reg [31:0] r_snp_crd;
  reg [31:0] r_core_cap;
  reg [31:0] r_pf_thresh;
  reg [31:0] r_link_ctrl;
  reg [31:0] r_fence;
  reg [31:0] r_int_enable;
  reg [31:0] r_scrub;
  reg [31:0] r_del_ctrl;
  reg del_busy;
  reg del_done;
  reg [SLICES-1:0] rsv_walking;
  wire [31:0] log_ovf_cnt;
  wire [31:0] ce_cnt;
  wire [1:0] int_status;
  wire log_valid;
  wire log_fatal;
  wire log_overflow;
  wire [3:0] log_unit;
  wire [7:0] log_code;
  wire [BL2_PA_W-1:0] log_addr;
  wire [15:0] log_synd;
  wire [31:0] err_cnt;
  wire [31:0] fatal_cnt;
  wire [UNITS*32-1:0] unit_cnt;

  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] lanes;
    begin
      merge = (old_value & ~lanes) | (new_value & lanes);
    end
  endfunction

  // INIT DONE
  // STATUS.INIT_DONE is delayed by one cycle to rise together with the port readies, which
  // open in the cycle after the sweep reports its end.
  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= init_done;
  end

  // DECODE
  reg mapped;
  reg locked;
  reg busy;
  reg [31:0] read_value;
  always @(*) begin
    mapped = 1'b1;
    locked = 1'b0;
    busy = 1'b0;
    read_value = 32'd0;
    case (word)
      BL2_REG_ID[11:2]: read_value = BL2_ID_VALUE;
      BL2_REG_VERSION[11:2]: read_value = BL2_VERSION_VALUE;
      BL2_REG_STATUS[11:2]: begin
        read_value[BL2_STATUS_INIT_DONE_BIT] = init_done_q;
        read_value[BL2_STATUS_ENABLE_BIT] = r_ctrl[BL2_CTRL_ENABLE_BIT];
        read_value[BL2_STATUS_PARTITION_BIT] = ras_partition;
        read_value[BL2_STATUS_LINK_UP_LSB+:LINKS] = lnk_up;
        read_value[BL2_STATUS_DIE_LSB+:BL2_DIE_W] = die_id;
        read_value[BL2_STATUS_DEL_BUSY_BIT] = del_busy;
        read_value[BL2_STATUS_DEL_DONE_BIT] = del_done;
        read_value[BL2_STATUS_RSV_BUSY_BIT] = |rsv_walking;
      end
      BL2_REG_CTRL[11:2]: read_value = r_ctrl;
      BL2_REG_HOME[11:2]: begin
        read_value = r_home;
        locked = 1'b1;
      end
      BL2_REG_ADDR_LO_L[11:2]: begin
        read_value = r_addr_lo_l;
        locked = 1'b1;
      end
      BL2_REG_ADDR_LO_H[11:2]: begin
        read_value = r_addr_lo_h;
        locked = 1'b1;
      end
      BL2_REG_ADDR_HI_L[11:2]: begin
        read_value = r_addr_hi_l;
        locked = 1'b1;
      end
      BL2_REG_ADDR_HI_H[11:2]: begin
        read_value = r_addr_hi_h;
        locked = 1'b1;
      end
      BL2_REG_RSV_BASE_L[11:2]: begin
        read_value = r_rsv_base_l;
        locked = 1'b1;
      end
      BL2_REG_RSV_BASE_H[11:2]: begin
        read_value = r_rsv_base_h;
        locked = 1'b1;
      end
      BL2_REG_RSV_SIZE_L[11:2]: begin
        read_value = r_rsv_size_l;
        locked = 1'b1;
      end
      BL2_REG_RSV_SIZE_H[11:2]: begin
        read_value = r_rsv_size_h;
        locked = 1'b1;
      end
      BL2_REG_RSV_WAYS[11:2]: begin
        read_value = r_rsv_ways;
        busy = |rsv_walking;
      end
      BL2_REG_TO_XI[11:2]: read_value = r_to_xi;
      BL2_REG_TO_MEM[11:2]: read_value = r_to_mem;
      BL2_REG_TO_PRESP[11:2]: read_value = r_to_presp;
      BL2_REG_TO_CRESP[11:2]: read_value = r_to_cresp;
      BL2_REG_TO_FRESP[11:2]: read_value = r_to_fresp;
      BL2_REG_TO_SNP[11:2]: read_value = r_to_snp;
      BL2_REG_TO_LINK[11:2]: read_value = r_to_link;
      BL2_REG_TO_FV[11:2]: read_value = r_to_fv;
      BL2_REG_LIMITS[11:2]: read_value = r_limits;
      BL2_REG_SNP_CRD[11:2]: read_value = r_snp_crd;
      BL2_REG_CORE_CAP[11:2]: read_value = r_core_cap;
      BL2_REG_PF_THRESH[11:2]: read_value = r_pf_thresh;
      BL2_REG_LINK_CTRL[11:2]: read_value = r_link_ctrl;
      BL2_REG_FENCE[11:2]: read_value = r_fence;
      BL2_REG_SCRUB[11:2]: read_value = r_scrub;
      BL2_REG_DEL_CTRL[11:2]: begin
        read_value = r_del_ctrl;
        busy = del_busy & apb_pstrb[3] & apb_pwdata[BL2_DEL_START_BIT];
      end
      BL2_REG_LOG_STATUS[11:2]: begin
        read_value[BL2_LOG_VALID_BIT] = log_valid;
        read_value[BL2_LOG_FATAL_BIT] = log_fatal;
        read_value[BL2_LOG_OVERFLOW_BIT] = log_overflow;
        read_value[BL2_LOG_UNIT_LSB+:4] = log_unit;
        read_value[BL2_LOG_CODE_LSB+:8] = log_code;
      end
      BL2_REG_LOG_ADDR_L[11:2]: read_value = log_addr[31:0];
      BL2_REG_LOG_ADDR_H[11:2]: read_value[BL2_PA_W-33:0] = log_addr[BL2_PA_W-1:32];
      BL2_REG_LOG_SYND[11:2]: read_value[15:0] = log_synd;
      BL2_REG_INT_STATUS[11:2]: read_value[1:0] = int_status;
      BL2_REG_INT_ENABLE[11:2]: read_value = r_int_enable;
      BL2_REG_INT_CLEAR[11:2]: read_value = 32'd0;
      BL2_REG_ERR_CNT[11:2]: read_value = err_cnt;
      BL2_REG_FATAL_CNT[11:2]: read_value = fatal_cnt;
      BL2_REG_LOG_OVF_CNT[11:2]: read_value = log_ovf_cnt;
      BL2_REG_CE_CNT[11:2]: read_value = ce_cnt;
      default: begin
        if ((word >= UNIT_CNT_WORD) && (word < UNIT_CNT_END)) begin
          read_value = unit_cnt[{word[3:0], 5'd0}+:32];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase

    // Only word offsets are registers
    if (in_word) begin
      mapped = 1'b0;
      read_value = 32'd0;
    end
  end

  // Writes to the home map, the address range and the reserved window are refused while
  // the block is enabled, because units read them as static.
  // A delete START or a reserved-way change is refused while the previous one still runs.
  wire refuse = ~mapped | (apb_pwrite & locked & r_ctrl[BL2_CTRL_ENABLE_BIT]) | (apb_pwrite & busy);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q  <= 32'd0;
      slverr_q <= 1'b0;
    end else if (pending) begin
      rdata_q  <= apb_pwrite ? 32'd0 : read_value;
      slverr_q <= refuse;
    end
  end

  // The write word, data and byte lanes are taken in every cycle of a transfer that does not
  // complete, where APB already holds them stable, and applied at the end of the access phase
  // as before. This keeps the late address and data inputs off the counter adders. Capturing
  // past the setup phase also picks up an access held through a reset, which completes once
  // the reset ends.
  reg [9:0] word_q;
  reg [31:0] wd;
  reg [31:0] byte_mask_q;
  reg write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= 10'd0;
      wd <= 32'd0;
      byte_mask_q <= 32'd0;
      write_q <= 1'b0;
    end else if (pending) begin
      word_q <= word;
      wd <= apb_pwdata;
      byte_mask_q <= byte_mask;
      write_q <= apb_pwrite & ~refuse;
    end
  end

  wire wr = access & write_q;

  // WRITE STROBES
  wire wr_ctrl = wr & (word_q == BL2_REG_CTRL[11:2]);
  wire wr_home = wr & (word_q == BL2_REG_HOME[11:2]);
  wire wr_addr_lo_l = wr & (word_q == BL2_REG_ADDR_LO_L[11:2]);
  wire wr_addr_lo_h = wr & (word_q == BL2_REG_ADDR_LO_H[11:2]);
  wire wr_addr_hi_l = wr & (word_q == BL2_REG_ADDR_HI_L[11:2]);
  wire wr_addr_hi_h = wr & (word_q == BL2_REG_ADDR_HI_H[11:2]);
  wire wr_rsv_base_l = wr & (word_q == BL2_REG_RSV_BASE_L[11:2]);
  wire wr_rsv_base_h = wr & (word_q == BL2_REG_RSV_BASE_H[11:2]);
  wire wr_rsv_size_l = wr & (word_q == BL2_REG_RSV_SIZE_L[11:2]);
  wire wr_rsv_size_h = wr & (word_q == BL2_REG_RSV_SIZE_H[11:2]);
  wire wr_rsv_ways = wr & (word_q == BL2_REG_RSV_WAYS[11:2]);
  wire wr_to_xi = wr & (word_q == BL2_REG_TO_XI[11:2]);
  wire wr_to_mem = wr & (word_q == BL2_REG_TO_MEM[11:2]);
  wire wr_to_presp = wr & (word_q == BL2_REG_TO_PRESP[11:2]);
  wire wr_to_cresp = wr & (word_q == BL2_REG_TO_CRESP[11:2]);
  wire wr_to_fresp = wr & (word_q == BL2_REG_TO_FRESP[11:2]);
  wire wr_to_snp = wr & (word_q == BL2_REG_TO_SNP[11:2]);
  wire wr_to_link = wr & (word_q == BL2_REG_TO_LINK[11:2]);
  wire wr_to_fv = wr & (word_q == BL2_REG_TO_FV[11:2]);
  wire wr_limits = wr & (word_q == BL2_REG_LIMITS[11:2]);
  wire wr_snp_crd = wr & (word_q == BL2_REG_SNP_CRD[11:2]);
  wire wr_core_cap = wr & (word_q == BL2_REG_CORE_CAP[11:2]);
  wire wr_pf_thresh = wr & (word_q == BL2_REG_PF_THRESH[11:2]);
  wire wr_link_ctrl = wr & (word_q == BL2_REG_LINK_CTRL[11:2]);
  wire wr_int_enable = wr & (word_q == BL2_REG_INT_ENABLE[11:2]);
  wire wr_fence = wr & (word_q == BL2_REG_FENCE[11:2]);
  wire wr_log_status = wr & (word_q == BL2_REG_LOG_STATUS[11:2]);
  wire wr_err_cnt = wr & (word_q == BL2_REG_ERR_CNT[11:2]);
  wire wr_fatal_cnt = wr & (word_q == BL2_REG_FATAL_CNT[11:2]);
  wire wr_int_clear = wr & (word_q == BL2_REG_INT_CLEAR[11:2]);
  wire wr_scrub = wr & (word_q == BL2_REG_SCRUB[11:2]);
  wire wr_del_ctrl = wr & (word_q == BL2_REG_DEL_CTRL[11:2]);
  wire wr_log_ovf_cnt = wr & (word_q == BL2_REG_LOG_OVF_CNT[11:2]);
  wire wr_ce_cnt = wr & (word_q == BL2_REG_CE_CNT[11:2]);

  // CONFIGURATION REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ctrl <= BL2_CTRL_RESET;
      r_home <= BL2_HOME_RESET;
      r_addr_lo_l <= BL2_ADDR_LO_L_RESET;
      r_addr_lo_h <= BL2_ADDR_LO_H_RESET;
      r_addr_hi_l <= BL2_ADDR_HI_L_RESET;
      r_addr_hi_h <= BL2_ADDR_HI_H_RESET;
      r_rsv_base_l <= BL2_RSV_BASE_L_RESET;
      r_rsv_base_h <= BL2_RSV_BASE_H_RESET;
      r_rsv_size_l <= BL2_RSV_SIZE_L_RESET;
      r_rsv_size_h <= BL2_RSV_SIZE_H_RESET;
      r_rsv_ways <= BL2_RSV_WAYS_RESET;
      r_to_xi <= BL2_TO_XI_RESET;
      r_to_mem <= BL2_TO_MEM_RESET;
      r_to_presp <= BL2_TO_PRESP_RESET;
      r_to_cresp <= BL2_TO_CRESP_RESET;
      r_to_fresp <= BL2_TO_FRESP_RESET;
      r_to_snp <= BL2_TO_SNP_RESET;
      r_to_link <= BL2_TO_LINK_RESET;
      r_to_fv <= BL2_TO_FV_RESET;
      r_limits <= BL2_LIMITS_RESET;
      r_snp_crd <= BL2_SNP_CRD_RESET;
      r_core_cap <= BL2_CORE_CAP_RESET;
      r_pf_thresh <= BL2_PF_THRESH_RESET;
      r_link_ctrl <= BL2_LINK_CTRL_RESET;
      r_int_enable <= BL2_INT_ENABLE_RESET;
      r_scrub <= BL2_SCRUB_RESET;
      r_del_ctrl <= BL2_DEL_CTRL_RESET;
      ras_partition_clr <= 1'b0;
    end else begin
      ras_partition_clr <= wr_ctrl & byte_mask_q[0] & wd[BL2_CTRL_PART_CLR_BIT];
      if (wr_ctrl) r_ctrl <= merge(r_ctrl, wd, byte_mask_q & M_CTRL);
      if (wr_home) r_home <= merge(r_home, wd, byte_mask_q & M_HOME);
      if (wr_addr_lo_l) r_addr_lo_l <= merge(r_addr_lo_l, wd, byte_mask_q & M_LINE_L);
      if (wr_addr_lo_h) r_addr_lo_h <= merge(r_addr_lo_h, wd, byte_mask_q & M_LINE_H);
      if (wr_addr_hi_l) r_addr_hi_l <= merge(r_addr_hi_l, wd, byte_mask_q & M_LINE_L);
      if (wr_addr_hi_h) r_addr_hi_h <= merge(r_addr_hi_h, wd, byte_mask_q & M_LIMIT_H);
      if (wr_rsv_base_l) r_rsv_base_l <= merge(r_rsv_base_l, wd, byte_mask_q & M_LINE_L);
      if (wr_rsv_base_h) r_rsv_base_h <= merge(r_rsv_base_h, wd, byte_mask_q & M_LINE_H);
      if (wr_rsv_size_l) r_rsv_size_l <= merge(r_rsv_size_l, wd, byte_mask_q & M_LINE_L);
      if (wr_rsv_size_h) r_rsv_size_h <= merge(r_rsv_size_h, wd, byte_mask_q & M_LIMIT_H);
      if (wr_rsv_ways) r_rsv_ways <= merge(r_rsv_ways, wd, byte_mask_q & M_WAYS);
      if (wr_to_xi) r_to_xi <= merge(r_to_xi, wd, byte_mask_q & M_TO);
      if (wr_to_mem) r_to_mem <= merge(r_to_mem, wd, byte_mask_q & M_TO);
      if (wr_to_presp) r_to_presp <= merge(r_to_presp, wd, byte_mask_q & M_TO);
      if (wr_to_cresp) r_to_cresp <= merge(r_to_cresp, wd, byte_mask_q & M_TO);
      if (wr_to_fresp) r_to_fresp <= merge(r_to_fresp, wd, byte_mask_q & M_TO);
      if (wr_to_snp) r_to_snp <= merge(r_to_snp, wd, byte_mask_q & M_TO);
      if (wr_to_link) r_to_link <= merge(r_to_link, wd, byte_mask_q & M_TO_LINK);
      if (wr_to_fv) r_to_fv <= merge(r_to_fv, wd, byte_mask_q & M_TO);
      if (wr_limits) r_limits <= merge(r_limits, wd, byte_mask_q & M_LIMITS);
      if (wr_snp_crd) r_snp_crd <= merge(r_snp_crd, wd, byte_mask_q & M_SIX);
      if (wr_core_cap) r_core_cap <= merge(r_core_cap, wd, byte_mask_q & M_SIX);
      if (wr_pf_thresh) r_pf_thresh <= merge(r_pf_thresh, wd, byte_mask_q & M_SIX);
      if (wr_link_ctrl) r_link_ctrl <= merge(r_link_ctrl, wd, byte_mask_q & M_LINK);
      if (wr_int_enable) r_int_enable <= merge(r_int_enable, wd, byte_mask_q & M_INT);
      if (wr_scrub) r_scrub <= merge(r_scrub, wd, byte_mask_q & M_SCRUB);
      if (wr_del_ctrl) r_del_ctrl <= merge(r_del_ctrl, wd, byte_mask_q & M_DEL);
    end
  end

  // LINE DELETE
  // The start pulse carries the fields as merged by the same write, so that one write both
  // names the entry and starts the delete.
  wire del_go = wr_del_ctrl & byte_mask_q[BL2_DEL_START_BIT] & wd[BL2_DEL_START_BIT];
  wire [17:0] del_fields = (r_del_ctrl[17:0] & ~byte_mask_q[17:0]) | (wd[17:0] & byte_mask_q[17:0]);
  // A slice the build does not have ends its delete at once.
  localparam [2:0] SLICE_COUNT = SLICES[2:0];
  wire del_absent = ({1'b0, ras_del_slice} >= SLICE_COUNT);
  reg del_answer;
  integer d;
  always @(*) begin
    del_answer = 1'b0;
    for (d = 0; d < SLICES; d = d + 1) begin
      if (slc_del_done[d] && (ras_del_slice == d[1:0])) del_answer = 1'b1;
    end
  end
  wire del_ended = del_absent | del_answer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_del_start <= 1'b0;
      ras_del_slice <= 2'd0;
      ras_del_set <= {BL2_DEL_SET_W{1'b0}};
      ras_del_way <= 4'd0;
      del_busy <= 1'b0;
      del_done <= 1'b0;
    end else begin
      ras_del_start <= del_go;
      if (del_go) begin
        ras_del_slice <= del_fields[BL2_DEL_SLICE_LSB+:2];
        ras_del_set <= del_fields[BL2_DEL_SET_LSB+:BL2_DEL_SET_W];
        ras_del_way <= del_fields[BL2_DEL_WAY_LSB+:4];
        del_busy <= 1'b1;
        del_done <= 1'b0;
      end else if (del_busy && del_ended) begin
        del_busy <= 1'b0;
        del_done <= 1'b1;
      end
    end
  end

  // RESERVED-WAY WALK
  // A write to RSV_WAYS starts a walk in every slice, with the mask it replaced.
  wire rsv_go = wr_rsv_ways & (byte_mask_q[15:0] != 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_rsv_start <= 1'b0;
      ras_rsv_old   <= {WAYS_W{1'b0}};
      rsv_walking   <= {SLICES{1'b0}};
    end else begin
      ras_rsv_start <= rsv_go;
      if (rsv_go) begin
        ras_rsv_old <= r_rsv_ways[WAYS_W-1:0];
        rsv_walking <= {SLICES{1'b1}};
      end else begin
        rsv_walking <= rsv_walking & ~slc_rsv_done;
      end
    end
  end

  // RESERVED WINDOW END
  // The end is added in two halves over two cycles. It trails a write to RSV_* by one
  // cycle more than the registers do, which no request can see, because RSV_* is written only
  // while disabled and CTRL.ENABLE can be set no sooner than two cycles after that write.
  localparam integer RSV_LOW_W = (BL2_LINE_W + 1) / 2;
  localparam integer RSV_HIGH_W = BL2_LINE_W + 1 - RSV_LOW_W;

  wire [BL2_LINE_W:0] rsv_base_wide = {1'b0, ras_rsv_base};
  reg [RSV_LOW_W:0] rsv_low_q;  // low half and its carry
  reg [RSV_HIGH_W-1:0] rsv_base_high_q;
  reg [RSV_HIGH_W-1:0] rsv_size_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_low_q <= {(RSV_LOW_W + 1) {1'b0}};
      rsv_base_high_q <= {RSV_HIGH_W{1'b0}};
      rsv_size_high_q <= {RSV_HIGH_W{1'b0}};
      ras_rsv_end <= {(BL2_LINE_W + 1) {1'b0}};
    end else begin
      rsv_low_q <= {1'b0, rsv_base_wide[RSV_LOW_W-1:0]} + {1'b0, ras_rsv_size[RSV_LOW_W-1:0]};
      rsv_base_high_q <= rsv_base_wide[BL2_LINE_W:RSV_LOW_W];
      rsv_size_high_q <= ras_rsv_size[BL2_LINE_W:RSV_LOW_W];
      ras_rsv_end <= {
        rsv_base_high_q + rsv_size_high_q + {{(RSV_HIGH_W - 1) {1'b0}}, rsv_low_q[RSV_LOW_W]},
        rsv_low_q[RSV_LOW_W-1:0]
      };
    end
  end

  // CORE FENCE
  // An XI ack timeout in any slice fences its core. A software write in the same cycle
  // does not undo the hardware fence.
  reg [CORES-1:0] fence_set;
  integer f;
  integer g;
  always @(*) begin
    fence_set = {CORES{1'b0}};
    for (f = 0; f < SLICES; f = f + 1) begin
      for (g = 0; g < CORES; g = g + 1) begin
        if (xi_timeout_valid[f] && (xi_timeout_core[f*4+:4] == g[3:0])) fence_set[g] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_fence <= BL2_FENCE_RESET;
    end else begin
      r_fence <= (wr_fence ? merge(r_fence, wd, byte_mask_q & M_FENCE) : r_fence) |
          ({{(32 - CORES) {1'b0}}, fence_set} & M_FENCE);
    end
  end

  // ERROR LOG AND COUNTERS
  wire log_clear = wr_log_status & byte_mask_q[0] & wd[BL2_LOG_VALID_BIT];

  bl2_ras_log #(
      .EVT_PORTS(EVT_PORTS),
      .LOST_PORTS(LOST_PORTS),
      .LOST_W(LOST_W)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .evt_valid(evt_valid),
      .evt_unit(evt_unit),
      .evt_code(evt_code),
      .evt_addr(evt_addr),
      .evt_syndrome(evt_syndrome),
      .evt_fatal(evt_fatal),
      .evt_lost_unit(evt_lost_unit),
      .evt_lost_n(evt_lost_n),
      .wr(wr),
      .word_q(word_q),
      .wd(wd),
      .byte_mask_q(byte_mask_q),
      .log_clear(log_clear),
      .wr_err_cnt(wr_err_cnt),
      .wr_fatal_cnt(wr_fatal_cnt),
      .wr_log_ovf_cnt(wr_log_ovf_cnt),
      .wr_ce_cnt(wr_ce_cnt),
      .wr_int_clear(wr_int_clear),
      .log_valid(log_valid),
      .log_fatal(log_fatal),
      .log_overflow(log_overflow),
      .log_unit(log_unit),
      .log_code(log_code),
      .log_addr(log_addr),
      .log_synd(log_synd),
      .err_cnt(err_cnt),
      .fatal_cnt(fatal_cnt),
      .log_ovf_cnt(log_ovf_cnt),
      .ce_cnt(ce_cnt),
      .unit_cnt(unit_cnt),
      .int_status(int_status)
  );

  // INTERRUPTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_error <= 1'b0;
      irq_fatal <= 1'b0;
    end else begin
      irq_error <= int_status[BL2_INT_ERROR_BIT] & r_int_enable[BL2_INT_ERROR_BIT];
      irq_fatal <= int_status[BL2_INT_FATAL_BIT] & r_int_enable[BL2_INT_FATAL_BIT];
    end
  end

  // OUTPUTS
  assign ras_enable = r_ctrl[BL2_CTRL_ENABLE_BIT];
  assign ras_home_shift = r_home[BL2_HOME_SHIFT_LSB+:BL2_HOME_SHIFT_W];
  assign ras_home_map = r_home[BL2_HOME_MAP_LSB+:BL2_HOME_MAP_W];
  assign ras_addr_lo = {r_addr_lo_h[BL2_LINE_H_W-1:0], r_addr_lo_l};
  assign ras_addr_hi = {r_addr_hi_h[BL2_LIMIT_H_W-1:0], r_addr_hi_l};
  assign ras_rsv_base = {r_rsv_base_h[BL2_LINE_H_W-1:0], r_rsv_base_l};
  assign ras_rsv_size = {r_rsv_size_h[BL2_LIMIT_H_W-1:0], r_rsv_size_l};
  assign ras_rsv_ways = r_rsv_ways[WAYS_W-1:0];
  assign ras_to_xi = r_to_xi[BL2_TO_W-1:0];
  assign ras_to_mem = r_to_mem[BL2_TO_W-1:0];
  assign ras_to_presp = r_to_presp[BL2_TO_W-1:0];
  assign ras_to_cresp = r_to_cresp[BL2_TO_W-1:0];
  assign ras_to_fresp = r_to_fresp[BL2_TO_W-1:0];
  assign ras_to_snp = r_to_snp[BL2_TO_W-1:0];
  assign ras_to_link = r_to_link[BL2_TO_W-1:0];
  assign ras_link_stall = r_to_link[BL2_TO_LINK_STALL_LSB+:BL2_TO_W];
  assign ras_to_fv = r_to_fv[BL2_TO_W-1:0];
  assign ras_reject_limit = r_limits[BL2_LIMITS_REJECT_LSB+:BL2_LIMITS_FIELD_W];
  assign ras_backoff = r_limits[BL2_LIMITS_BACKOFF_LSB+:BL2_LIMITS_FIELD_W];
  assign ras_replay_limit = r_limits[BL2_LIMITS_REPLAY_LSB+:BL2_LIMITS_FIELD_W];
  assign ras_query_limit = r_limits[BL2_LIMITS_QUERY_LSB+:BL2_LIMITS_FIELD_W];
  assign ras_snp_credits = r_snp_crd[BL2_SNP_CRD_W-1:0];
  assign ras_core_cap = r_core_cap[BL2_CORE_CAP_W-1:0];
  assign ras_pf_thresh = r_pf_thresh[BL2_PF_THRESH_W-1:0];
  assign ras_link_en = r_link_ctrl[BL2_LINK_CTRL_EN_LSB+:LINKS];

  // FABRIC PARTITION STATE
  // A link lost while its enable bit is still set enters the state, unless it went down for a
  // re-init after lost snoop credits, and so does a report from the link or fabric units. Only a
  // write of CTRL.PART_CLR leaves it, and an entry in the cycle of the clear wins, so that no
  // loss goes unseen.
  reg  [LINKS-1:0] lnk_up_q;
  wire [LINKS-1:0] link_lost = lnk_up_q & ~lnk_up & ras_link_en & ~lnk_reinit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_up_q <= {LINKS{1'b0}};
      ras_partition <= 1'b0;
    end else begin
      lnk_up_q <= lnk_up;
      if ((|link_lost) | fab_partition) ras_partition <= 1'b1;
      else if (ras_partition_clr) ras_partition <= 1'b0;
    end
  end
  assign ras_link_rst   = r_link_ctrl[BL2_LINK_CTRL_RST_LSB+:LINKS];
  assign ras_core_fence = r_fence[CORES-1:0];
  assign ras_scrub_gap  = r_scrub[BL2_SCRUB_W-1:0];

endmodule
