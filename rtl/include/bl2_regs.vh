// Benson-L2 register map, field positions, reset values and event codes, kept in step with bl2_regs.h

// REGISTER OFFSETS (APB byte address)
localparam [11:0] BL2_REG_ID          = 12'h000;
localparam [11:0] BL2_REG_VERSION     = 12'h004;
localparam [11:0] BL2_REG_STATUS      = 12'h008;
localparam [11:0] BL2_REG_CTRL        = 12'h00C;
localparam [11:0] BL2_REG_HOME        = 12'h010;
localparam [11:0] BL2_REG_ADDR_LO_L   = 12'h014;
localparam [11:0] BL2_REG_ADDR_LO_H   = 12'h018;
localparam [11:0] BL2_REG_ADDR_HI_L   = 12'h01C;
localparam [11:0] BL2_REG_ADDR_HI_H   = 12'h020;
localparam [11:0] BL2_REG_RSV_BASE_L  = 12'h024;
localparam [11:0] BL2_REG_RSV_BASE_H  = 12'h028;
localparam [11:0] BL2_REG_RSV_SIZE_L  = 12'h02C;
localparam [11:0] BL2_REG_RSV_SIZE_H  = 12'h030;
localparam [11:0] BL2_REG_RSV_WAYS    = 12'h034;
localparam [11:0] BL2_REG_TO_XI       = 12'h040;
localparam [11:0] BL2_REG_TO_MEM      = 12'h044;
localparam [11:0] BL2_REG_TO_PRESP    = 12'h048;
localparam [11:0] BL2_REG_TO_CRESP    = 12'h04C;
localparam [11:0] BL2_REG_TO_FRESP    = 12'h050;
localparam [11:0] BL2_REG_TO_SNP      = 12'h054;
localparam [11:0] BL2_REG_TO_LINK     = 12'h058;
localparam [11:0] BL2_REG_TO_FV       = 12'h05C;
localparam [11:0] BL2_REG_LIMITS      = 12'h060;
localparam [11:0] BL2_REG_SNP_CRD     = 12'h064;
localparam [11:0] BL2_REG_CORE_CAP    = 12'h068;
localparam [11:0] BL2_REG_PF_THRESH   = 12'h06C;
localparam [11:0] BL2_REG_LINK_CTRL   = 12'h070;
localparam [11:0] BL2_REG_FENCE       = 12'h074;
localparam [11:0] BL2_REG_SCRUB       = 12'h078;
localparam [11:0] BL2_REG_DEL_CTRL    = 12'h07C;
localparam [11:0] BL2_REG_LOG_STATUS  = 12'h080;
localparam [11:0] BL2_REG_LOG_ADDR_L  = 12'h084;
localparam [11:0] BL2_REG_LOG_ADDR_H  = 12'h088;
localparam [11:0] BL2_REG_LOG_SYND    = 12'h08C;
localparam [11:0] BL2_REG_INT_STATUS  = 12'h090;
localparam [11:0] BL2_REG_INT_ENABLE  = 12'h094;
localparam [11:0] BL2_REG_INT_CLEAR   = 12'h098;
localparam [11:0] BL2_REG_ERR_CNT     = 12'h0A0;
localparam [11:0] BL2_REG_FATAL_CNT   = 12'h0A4;
localparam [11:0] BL2_REG_LOG_OVF_CNT = 12'h0A8;
localparam [11:0] BL2_REG_CE_CNT      = 12'h0AC;
localparam [11:0] BL2_REG_UNIT_CNT    = 12'h100;  // 16 counters, one per event unit, 4 bytes apart
localparam integer BL2_UNIT_CNT_NUM   = 16;

// IDENTITY
localparam [31:0] BL2_ID_VALUE        = 32'h424C3200;
localparam [31:0] BL2_VERSION_VALUE   = 32'h00010000;

// STATUS FIELDS
localparam integer BL2_STATUS_INIT_DONE_BIT = 0;
localparam integer BL2_STATUS_ENABLE_BIT    = 1;
localparam integer BL2_STATUS_PARTITION_BIT = 2;
localparam integer BL2_STATUS_DEL_BUSY_BIT  = 3;
localparam integer BL2_STATUS_LINK_UP_LSB   = 4;  // one bit per link
localparam integer BL2_STATUS_DIE_LSB       = 8;  // 2 bits
localparam integer BL2_STATUS_DEL_DONE_BIT  = 10;
localparam integer BL2_STATUS_RSV_BUSY_BIT  = 11;

// CTRL FIELDS
localparam integer BL2_CTRL_ENABLE_BIT      = 0;
localparam integer BL2_CTRL_PART_CLR_BIT    = 1;  // write 1 to leave the fabric partition state, reads 0

// HOME FIELDS
localparam integer BL2_HOME_SHIFT_LSB       = 0;
localparam integer BL2_HOME_SHIFT_W         = 6;
localparam integer BL2_HOME_MAP_LSB         = 8;  // four 2-bit die numbers, entry i at bit 8+2i
localparam integer BL2_HOME_MAP_W           = 8;

// LINE ADDRESS REGISTERS (line = PA[47:6])
localparam integer BL2_LINE_L_W             = 32;
localparam integer BL2_LINE_H_W             = 10;
localparam integer BL2_LIMIT_H_W            = 11; // exclusive limits and sizes reach 2^42

// TIMEOUT AND LIMIT FIELDS
localparam integer BL2_TO_W                 = 16;
localparam integer BL2_TO_LINK_STALL_LSB    = 16; // TO_LINK[31:16], delivery stall limit
localparam integer BL2_LIMITS_REJECT_LSB    = 0;
localparam integer BL2_LIMITS_BACKOFF_LSB   = 8;
localparam integer BL2_LIMITS_REPLAY_LSB    = 16;
localparam integer BL2_LIMITS_QUERY_LSB     = 24;
localparam integer BL2_LIMITS_FIELD_W       = 8;
localparam integer BL2_SNP_CRD_W            = 6;
localparam integer BL2_CORE_CAP_W           = 6;
localparam integer BL2_PF_THRESH_W          = 6;

// LINK CONTROL FIELDS
localparam integer BL2_LINK_CTRL_EN_LSB     = 0;  // one enable bit per link
localparam integer BL2_LINK_CTRL_RST_LSB    = 8;  // one reset bit per link, held while set

// LOG STATUS FIELDS
localparam integer BL2_LOG_VALID_BIT        = 0;  // write 1 to clear, clears overflow too
localparam integer BL2_LOG_FATAL_BIT        = 1;
localparam integer BL2_LOG_OVERFLOW_BIT     = 2;
localparam integer BL2_LOG_UNIT_LSB         = 4;
localparam integer BL2_LOG_CODE_LSB         = 8;

// INTERRUPT FIELDS
localparam integer BL2_INT_ERROR_BIT        = 0;
localparam integer BL2_INT_FATAL_BIT        = 1;

// RESET VALUES
localparam [31:0] BL2_CTRL_RESET            = 32'h00000000;
localparam [31:0] BL2_HOME_RESET            = 32'h0000001E; // shift 30, every entry die 0
localparam [31:0] BL2_ADDR_LO_L_RESET       = 32'h00000000;
localparam [31:0] BL2_ADDR_LO_H_RESET       = 32'h00000000;
localparam [31:0] BL2_ADDR_HI_L_RESET       = 32'h00000000;
localparam [31:0] BL2_ADDR_HI_H_RESET       = 32'h00000400; // 2^42 lines, the whole space
localparam [31:0] BL2_RSV_BASE_L_RESET      = 32'h00000000;
localparam [31:0] BL2_RSV_BASE_H_RESET      = 32'h00000000;
localparam [31:0] BL2_RSV_SIZE_L_RESET      = 32'h00000000; // no reserved window
localparam [31:0] BL2_RSV_SIZE_H_RESET      = 32'h00000000;
localparam [31:0] BL2_RSV_WAYS_RESET        = 32'h00000000;
localparam [31:0] BL2_TO_XI_RESET           = 32'h00000200; // 512, below TO_SNP
localparam [31:0] BL2_TO_MEM_RESET          = 32'h00000800; // 2048
localparam [31:0] BL2_TO_PRESP_RESET        = 32'h00000200; // 512
localparam [31:0] BL2_TO_CRESP_RESET        = 32'h00000100; // 256, snooper query interval
localparam [31:0] BL2_TO_FRESP_RESET        = 32'h00001000; // 4096
localparam [31:0] BL2_TO_SNP_RESET          = 32'h00000400; // 1024, below TO_FRESP so the snooper gives up first
localparam [31:0] BL2_TO_LINK_RESET         = 32'h40000100; // ack time-out 256, stall limit 16384
localparam [31:0] BL2_TO_FV_RESET           = 32'h00001000; // 4096
localparam [31:0] BL2_LIMITS_RESET          = 32'h04101040; // query 4, replay 16, backoff 16, reject 64
localparam [31:0] BL2_SNP_CRD_RESET         = 32'h00000018; // 24
localparam [31:0] BL2_CORE_CAP_RESET        = 32'h00000008;
localparam [31:0] BL2_PF_THRESH_RESET       = 32'h00000008;
localparam [31:0] BL2_LINK_CTRL_RESET       = 32'h00000000;
localparam [31:0] BL2_FENCE_RESET           = 32'h00000000;
localparam [31:0] BL2_INT_ENABLE_RESET      = 32'h00000000;
localparam [31:0] BL2_SCRUB_RESET           = 32'h00001000; // 4096
localparam [31:0] BL2_DEL_CTRL_RESET        = 32'h00000000;

// EVENT UNITS (evt_unit and LOG_STATUS unit field)
localparam [3:0] BL2_UNIT_CIF               = 4'd0;
localparam [3:0] BL2_UNIT_PIPE              = 4'd1;
localparam [3:0] BL2_UNIT_DIR               = 4'd2;
localparam [3:0] BL2_UNIT_DATA              = 4'd3;
localparam [3:0] BL2_UNIT_LFC               = 4'd4;
localparam [3:0] BL2_UNIT_XI                = 4'd5;
localparam [3:0] BL2_UNIT_FREQ              = 4'd6;
localparam [3:0] BL2_UNIT_FSNP              = 4'd7;
localparam [3:0] BL2_UNIT_HOME              = 4'd8;
localparam [3:0] BL2_UNIT_IO                = 4'd9;
localparam [3:0] BL2_UNIT_LINK              = 4'd10;
localparam [3:0] BL2_UNIT_RAS               = 4'd11;

// CORE INTERFACE EVENT CODES
localparam [7:0] BL2_CIF_EVT_BAD_CMD        = 8'd1;
localparam [7:0] BL2_CIF_EVT_RANGE          = 8'd2;  // outside [ADDR_LO, ADDR_HI)
localparam [7:0] BL2_CIF_EVT_RSV            = 8'd3;  // inside the reserved window
localparam [7:0] BL2_CIF_EVT_EMPTY_MASK     = 8'd4;
localparam [7:0] BL2_CIF_EVT_CROSS          = 8'd5;  // mask bit below PA[4:0]
localparam [7:0] BL2_CIF_EVT_NO_CREDIT      = 8'd6;
localparam [7:0] BL2_CIF_EVT_FENCED         = 8'd7;  // request from a fenced core
localparam [7:0] BL2_CIF_EVT_XIA_STRAY      = 8'd8;  // ack with no outstanding XI
localparam [7:0] BL2_CIF_EVT_XIA_FENCED     = 8'd9;  // ack from a fenced core
localparam [7:0] BL2_CIF_EVT_TAG_BUSY       = 8'd10; // tag of an outstanding request

// CORE INTERFACE EVENT SYNDROME
localparam integer BL2_CIF_SYN_CMD_LSB      = 0;   // 4 bits, request events
localparam integer BL2_CIF_SYN_XI_ID_LSB    = 0;   // 6 bits, ack events
localparam integer BL2_CIF_SYN_TAG_LSB      = 4;   // 6 bits, request events
localparam integer BL2_CIF_SYN_CORE_LSB     = 10;  // 4 bits
localparam integer BL2_CIF_SYN_NO_RSP_BIT   = 15;  // no ERROR response was sent

// HOME EVENT CODES
localparam [7:0] BL2_HOME_EVT_RD_RESP       = 8'd1;  // SLVERR or DECERR on a memory read, fill poisoned
localparam [7:0] BL2_HOME_EVT_RD_TIMEOUT    = 8'd2;  // memory read timed out, fill poisoned
localparam [7:0] BL2_HOME_EVT_RD_LOST       = 8'd3;  // timed-out read still unanswered, its ID stays blocked
localparam [7:0] BL2_HOME_EVT_RD_STRAY      = 8'd4;  // read data for an ID with no read outstanding, or the late data of a lost read
localparam [7:0] BL2_HOME_EVT_WR_RESP       = 8'd5;  // SLVERR or DECERR on a memory write
localparam [7:0] BL2_HOME_EVT_WR_STRAY      = 8'd6;  // write response for no buffered write
localparam [7:0] BL2_HOME_EVT_CO_REMOTE     = 8'd7;  // remote-homed cast-out in a build with no fabric, line dropped
localparam [7:0] BL2_HOME_EVT_WR_POISON     = 8'd8;  // memory write refused again after its retry, line listed poisoned
localparam [7:0] BL2_HOME_EVT_WR_LIST_FULL  = 8'd9;  // as code 8 with the poison list full, line left stale (fatal)
localparam [7:0] BL2_HOME_EVT_WR_TIMEOUT    = 8'd10; // memory write response not back within TO_MEM, write kept

// HOME EVENT SYNDROME
localparam integer BL2_HOME_SYN_ID_LSB      = 0;   // 8 bits, AXI ID
localparam integer BL2_HOME_SYN_RESP_LSB    = 8;   // 2 bits, AXI response

// I/O EVENT CODES
localparam [7:0] BL2_IO_EVT_RD_SHAPE        = 8'd1;  // DMA read burst that is not whole aligned lines
localparam [7:0] BL2_IO_EVT_WR_SHAPE        = 8'd2;  // DMA write burst that is not whole aligned lines
localparam [7:0] BL2_IO_EVT_RANGE           = 8'd4;  // DMA address outside the legal range and the window, DECERR
localparam [7:0] BL2_IO_EVT_LINE_FAIL       = 8'd5;  // burst with a failed line: reject limit, memory error, meeting limit or poison

// I/O EVENT SYNDROME
localparam integer BL2_IO_SYN_ID_LSB        = 0;   // 8 bits, AXI ID
localparam integer BL2_IO_SYN_LEN_LSB       = 8;   // 8 bits, AxLEN of a burst shape event

// LOCAL FETCH TRACKER EVENT CODES
localparam [7:0] BL2_LFC_EVT_FABRIC         = 8'd1;  // request needs the fabric in a build without it, answered ERROR
localparam [7:0] BL2_LFC_EVT_FREE_STRAY     = 8'd2;  // response slot returned with no response outstanding

// LOCAL FETCH TRACKER EVENT SYNDROME
localparam integer BL2_LFC_SYN_TRK_LSB      = 0;   // 6 bits, tracker
localparam integer BL2_LFC_SYN_TAG_LSB      = 6;   // 6 bits, core tag
localparam integer BL2_LFC_SYN_CORE_LSB     = 12;  // 4 bits

// CROSS-INTERROGATE EVENT CODES
localparam [7:0] BL2_XI_EVT_TIMEOUT         = 8'd1;  // XI ack timeout, the core is fenced
localparam [7:0] BL2_XI_EVT_STRAY_ACK       = 8'd2;  // ack for an XI slot not outstanding at that core

// CROSS-INTERROGATE EVENT SYNDROME
localparam integer BL2_XI_SYN_SLOT_LSB      = 0;   // 4 bits, XI slot
localparam integer BL2_XI_SYN_CORE_LSB      = 12;  // 4 bits

// SCRUB AND LINE DELETE FIELDS
localparam integer BL2_SCRUB_W              = 16;  // cycles between scrub passes, 0 stops the scrub
localparam integer BL2_DEL_WAY_LSB          = 0;  // 4 bits
localparam integer BL2_DEL_SET_LSB          = 4;  // 12 bits at full size
localparam integer BL2_DEL_SET_W            = 12;
localparam integer BL2_DEL_SLICE_LSB        = 16;  // 2 bits
localparam integer BL2_DEL_START_BIT        = 31;  // write 1 to start, reads 0

// PIPE, DIRECTORY AND DATA EVENT CODES
localparam [7:0] BL2_PIPE_EVT_STORE_OWNER   = 8'h12;  // store from a core that is not the exclusive owner
localparam [7:0] BL2_DIR_EVT_CE             = 8'h10;  // corrected directory entry, written back
localparam [7:0] BL2_DIR_EVT_UE             = 8'h11;  // uncorrectable directory entry, way deleted (fatal)
localparam [7:0] BL2_DATA_EVT_CE            = 8'h20;  // corrected data beat
localparam [7:0] BL2_DATA_EVT_UE            = 8'h21;  // uncorrectable data beat, sent and written back poisoned

// DIRECTORY AND DATA EVENT SYNDROME
localparam integer BL2_DIR_SYN_SECDED_LSB   = 0;  // 8 bits, SECDED syndrome of the entry
localparam integer BL2_DIR_SYN_WAY_LSB      = 12;  // 4 bits
localparam integer BL2_DATA_SYN_SECDED_LSB  = 0;  // 8 bits, lowest failing word
localparam integer BL2_DATA_SYN_WORDS_LSB   = 8;  // 4 bits, one per failing 8-byte word

// FABRIC REQUESTER EVENT CODES
localparam [7:0] BL2_FREQ_EVT_PRESP_TIMEOUT = 8'd1;  // partial response time-out
localparam [7:0] BL2_FREQ_EVT_INCONSISTENT  = 8'd2;  // inconsistent partial responses
localparam [7:0] BL2_FREQ_EVT_FRESP_TIMEOUT = 8'd3;  // final response time-out
localparam [7:0] BL2_FREQ_EVT_DATA_TIMEOUT  = 8'd4;  // data time-out
localparam [7:0] BL2_FREQ_EVT_STRAY         = 8'd5;  // stray response discarded
localparam [7:0] BL2_FREQ_EVT_REJECT_LIMIT  = 8'd6;  // reject limit
localparam [7:0] BL2_FREQ_EVT_FV_TIMEOUT    = 8'd7;  // FV entry time-out
localparam [7:0] BL2_FREQ_EVT_POISON_FILL   = 8'd8;  // poisoned fill from the fabric
localparam [7:0] BL2_FREQ_EVT_CREDITS_LOST  = 8'd9;  // snoop credits of a die lost, link re-initialised
localparam [7:0] BL2_FREQ_EVT_CO_TIMEOUT    = 8'd10;  // remote cast-out unanswered, sent again
localparam [7:0] BL2_FREQ_EVT_CO_LIMIT      = 8'd11;  // remote cast-out given up, link re-initialised

// FABRIC SNOOPER EVENT CODES
localparam [7:0] BL2_FSNP_EVT_CRESP_TIMEOUT = 8'd1;  // combined response time-out, released
localparam [7:0] BL2_FSNP_EVT_CRESP_POISON  = 8'd2;  // combined response time-out after IM data, poisoned write-back
localparam [7:0] BL2_FSNP_EVT_CRESP_STRAY   = 8'd3;  // combined response for a snoop not tracked
localparam [7:0] BL2_FSNP_EVT_QUERY_STRAY   = 8'd4;  // query for a request not tracked

// FABRIC REQUESTER AND SNOOPER EVENT SYNDROME
localparam integer BL2_FAB_SYN_LINK_LSB     = 0;  // 2 bits
localparam integer BL2_FAB_SYN_DIE_LSB      = 2;  // 2 bits, remote die

// LINK EVENT CODES
localparam [7:0] BL2_LINK_EVT_CORRECTED     = 8'd1;  // corrected region-1 beat
localparam [7:0] BL2_LINK_EVT_BAD           = 8'd2;  // CRC failure, uncorrectable beat or undefined type
localparam [7:0] BL2_LINK_EVT_GAP           = 8'd3;  // message numbers found missing
localparam [7:0] BL2_LINK_EVT_DUP           = 8'd4;  // duplicate discarded
localparam [7:0] BL2_LINK_EVT_TIMEOUT       = 8'd5;  // ack time-out resend
localparam [7:0] BL2_LINK_EVT_DOWN          = 8'd6;  // link down, fatal when unplanned
localparam [7:0] BL2_LINK_EVT_INIT_ID       = 8'd7;  // INIT from a die other than the neighbour

// LINK EVENT SYNDROME
localparam integer BL2_LINK_SYN_LINK_LSB    = 0;   // 2 bits
localparam integer BL2_LINK_SYN_DIE_LSB     = 2;   // 2 bits, remote die
localparam integer BL2_LINK_SYN_REGION_BIT  = 4;   // 1 for region 2
localparam integer BL2_LINK_SYN_INFO_LSB    = 8;   // 8 bits, message number, down cause or the die id of a wrong INIT
localparam [7:0] BL2_LINK_DOWN_REPLAY       = 8'd1;  // down cause: replay limit
localparam [7:0] BL2_LINK_DOWN_INIT         = 8'd2;  // down cause: INIT with bit 2 clear while up
localparam [7:0] BL2_LINK_DOWN_CTRL         = 8'd3;  // down cause: per-link reset or cleared enable
localparam [7:0] BL2_LINK_DOWN_CREDIT       = 8'd4;  // down cause: snoop credits lost, re-initialised
localparam [7:0] BL2_LINK_DOWN_STALL        = 8'd5;  // down cause: delivery left untaken past TO_LINK.STALL
