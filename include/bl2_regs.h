#ifndef BL2_REGS_H
#define BL2_REGS_H

/* REGISTER OFFSETS (APB byte address) */
#define BL2_REG_ID                   0x000u
#define BL2_REG_VERSION              0x004u
#define BL2_REG_STATUS               0x008u
#define BL2_REG_CTRL                 0x00Cu
#define BL2_REG_HOME                 0x010u
#define BL2_REG_ADDR_LO_L            0x014u
#define BL2_REG_ADDR_LO_H            0x018u
#define BL2_REG_ADDR_HI_L            0x01Cu
#define BL2_REG_ADDR_HI_H            0x020u
#define BL2_REG_RSV_BASE_L           0x024u
#define BL2_REG_RSV_BASE_H           0x028u
#define BL2_REG_RSV_SIZE_L           0x02Cu
#define BL2_REG_RSV_SIZE_H           0x030u
#define BL2_REG_RSV_WAYS             0x034u
#define BL2_REG_TO_XI                0x040u
#define BL2_REG_TO_MEM               0x044u
#define BL2_REG_TO_PRESP             0x048u
#define BL2_REG_TO_CRESP             0x04Cu
#define BL2_REG_TO_FRESP             0x050u
#define BL2_REG_TO_SNP               0x054u
#define BL2_REG_TO_LINK              0x058u
#define BL2_REG_TO_FV                0x05Cu
#define BL2_REG_LIMITS               0x060u
#define BL2_REG_SNP_CRD              0x064u
#define BL2_REG_CORE_CAP             0x068u
#define BL2_REG_PF_THRESH            0x06Cu
#define BL2_REG_LINK_CTRL            0x070u
#define BL2_REG_FENCE                0x074u
#define BL2_REG_SCRUB                0x078u
#define BL2_REG_DEL_CTRL             0x07Cu
#define BL2_REG_LOG_STATUS           0x080u
#define BL2_REG_LOG_ADDR_L           0x084u
#define BL2_REG_LOG_ADDR_H           0x088u
#define BL2_REG_LOG_SYND             0x08Cu
#define BL2_REG_INT_STATUS           0x090u
#define BL2_REG_INT_ENABLE           0x094u
#define BL2_REG_INT_CLEAR            0x098u
#define BL2_REG_ERR_CNT              0x0A0u
#define BL2_REG_FATAL_CNT            0x0A4u
#define BL2_REG_LOG_OVF_CNT          0x0A8u
#define BL2_REG_CE_CNT               0x0ACu
#define BL2_REG_UNIT_CNT             0x100u /* 16 counters, one per event unit, 4 bytes apart */
#define BL2_UNIT_CNT_NUM             16

/* IDENTITY */
#define BL2_ID_VALUE                 0x424C3200u
#define BL2_VERSION_VALUE            0x00010000u

/* STATUS FIELDS */
#define BL2_STATUS_INIT_DONE_BIT     0
#define BL2_STATUS_ENABLE_BIT        1
#define BL2_STATUS_PARTITION_BIT     2
#define BL2_STATUS_DEL_BUSY_BIT      3
#define BL2_STATUS_LINK_UP_LSB       4 /* one bit per link */
#define BL2_STATUS_DIE_LSB           8 /* 2 bits */
#define BL2_STATUS_DEL_DONE_BIT      10
#define BL2_STATUS_RSV_BUSY_BIT      11

/* CTRL FIELDS */
#define BL2_CTRL_ENABLE_BIT          0
#define BL2_CTRL_PART_CLR_BIT        1 /* write 1 to leave the fabric partition state, reads 0 */

/* HOME FIELDS */
#define BL2_HOME_SHIFT_LSB           0
#define BL2_HOME_SHIFT_W             6
#define BL2_HOME_MAP_LSB             8 /* four 2-bit die numbers, entry i at bit 8+2i */
#define BL2_HOME_MAP_W               8

/* LINE ADDRESS REGISTERS (line = PA[47:6]) */
#define BL2_LINE_L_W                 32
#define BL2_LINE_H_W                 10
#define BL2_LIMIT_H_W                11 /* exclusive limits and sizes reach 2^42 */

/* TIMEOUT AND LIMIT FIELDS */
#define BL2_TO_W                     16
#define BL2_TO_LINK_STALL_LSB        16 /* TO_LINK[31:16], delivery stall limit */
#define BL2_LIMITS_REJECT_LSB        0
#define BL2_LIMITS_BACKOFF_LSB       8
#define BL2_LIMITS_REPLAY_LSB        16
#define BL2_LIMITS_QUERY_LSB         24
#define BL2_LIMITS_FIELD_W           8
#define BL2_SNP_CRD_W                6
#define BL2_CORE_CAP_W               6
#define BL2_PF_THRESH_W              6

/* LINK CONTROL FIELDS */
#define BL2_LINK_CTRL_EN_LSB         0 /* one enable bit per link */
#define BL2_LINK_CTRL_RST_LSB        8 /* one reset bit per link, held while set */

/* LOG STATUS FIELDS */
#define BL2_LOG_VALID_BIT            0 /* write 1 to clear, clears overflow too */
#define BL2_LOG_FATAL_BIT            1
#define BL2_LOG_OVERFLOW_BIT         2
#define BL2_LOG_UNIT_LSB             4
#define BL2_LOG_CODE_LSB             8

/* INTERRUPT FIELDS */
#define BL2_INT_ERROR_BIT            0
#define BL2_INT_FATAL_BIT            1

/* RESET VALUES */
#define BL2_CTRL_RESET               0x00000000u
#define BL2_HOME_RESET               0x0000001Eu /* shift 30, every entry die 0 */
#define BL2_ADDR_LO_L_RESET          0x00000000u
#define BL2_ADDR_LO_H_RESET          0x00000000u
#define BL2_ADDR_HI_L_RESET          0x00000000u
#define BL2_ADDR_HI_H_RESET          0x00000400u /* 2^42 lines, the whole space */
#define BL2_RSV_BASE_L_RESET         0x00000000u
#define BL2_RSV_BASE_H_RESET         0x00000000u
#define BL2_RSV_SIZE_L_RESET         0x00000000u /* no reserved window */
#define BL2_RSV_SIZE_H_RESET         0x00000000u
#define BL2_RSV_WAYS_RESET           0x00000000u
#define BL2_TO_XI_RESET              0x00000200u /* 512, below TO_SNP */
#define BL2_TO_MEM_RESET             0x00000800u /* 2048 */
#define BL2_TO_PRESP_RESET           0x00000200u /* 512 */
#define BL2_TO_CRESP_RESET           0x00000100u /* 256, snooper query interval */
#define BL2_TO_FRESP_RESET           0x00001000u /* 4096 */
#define BL2_TO_SNP_RESET             0x00000400u /* 1024, below TO_FRESP so the snooper gives up first */
#define BL2_TO_LINK_RESET            0x40000100u /* ack time-out 256, stall limit 16384 */
#define BL2_TO_FV_RESET              0x00001000u /* 4096 */
#define BL2_LIMITS_RESET             0x04101040u /* query 4, replay 16, backoff 16, reject 64 */
#define BL2_SNP_CRD_RESET            0x00000018u /* 24 */
#define BL2_CORE_CAP_RESET           0x00000008u
#define BL2_PF_THRESH_RESET          0x00000008u
#define BL2_LINK_CTRL_RESET          0x00000000u
#define BL2_FENCE_RESET              0x00000000u
#define BL2_INT_ENABLE_RESET         0x00000000u
#define BL2_SCRUB_RESET              0x00001000u /* 4096 */
#define BL2_DEL_CTRL_RESET           0x00000000u

/* EVENT UNITS (evt_unit and LOG_STATUS unit field) */
#define BL2_UNIT_CIF                 0
#define BL2_UNIT_PIPE                1
#define BL2_UNIT_DIR                 2
#define BL2_UNIT_DATA                3
#define BL2_UNIT_LFC                 4
#define BL2_UNIT_XI                  5
#define BL2_UNIT_FREQ                6
#define BL2_UNIT_FSNP                7
#define BL2_UNIT_HOME                8
#define BL2_UNIT_IO                  9
#define BL2_UNIT_LINK                10
#define BL2_UNIT_RAS                 11

/* CORE INTERFACE EVENT CODES */
#define BL2_CIF_EVT_BAD_CMD          1
#define BL2_CIF_EVT_RANGE            2 /* outside [ADDR_LO, ADDR_HI) */
#define BL2_CIF_EVT_RSV              3 /* inside the reserved window */
#define BL2_CIF_EVT_EMPTY_MASK       4
#define BL2_CIF_EVT_CROSS            5 /* mask bit below PA[4:0] */
#define BL2_CIF_EVT_NO_CREDIT        6
#define BL2_CIF_EVT_FENCED           7 /* request from a fenced core */
#define BL2_CIF_EVT_XIA_STRAY        8 /* ack with no outstanding XI */
#define BL2_CIF_EVT_XIA_FENCED       9 /* ack from a fenced core */
#define BL2_CIF_EVT_TAG_BUSY         10 /* tag of an outstanding request */

/* CORE INTERFACE EVENT SYNDROME */
#define BL2_CIF_SYN_CMD_LSB          0 /* 4 bits, request events */
#define BL2_CIF_SYN_XI_ID_LSB        0 /* 6 bits, ack events */
#define BL2_CIF_SYN_TAG_LSB          4 /* 6 bits, request events */
#define BL2_CIF_SYN_CORE_LSB         10 /* 4 bits */
#define BL2_CIF_SYN_NO_RSP_BIT       15 /* no ERROR response was sent */

/* HOME EVENT CODES */
#define BL2_HOME_EVT_RD_RESP         1 /* SLVERR or DECERR on a memory read, fill poisoned */
#define BL2_HOME_EVT_RD_TIMEOUT      2 /* memory read timed out, fill poisoned */
#define BL2_HOME_EVT_RD_LOST         3 /* timed-out read still unanswered, its ID stays blocked */
#define BL2_HOME_EVT_RD_STRAY        4 /* read data for an ID with no read outstanding, or the late data of a lost read */
#define BL2_HOME_EVT_WR_RESP         5 /* SLVERR or DECERR on a memory write */
#define BL2_HOME_EVT_WR_STRAY        6 /* write response for no buffered write */
#define BL2_HOME_EVT_CO_REMOTE       7 /* remote-homed cast-out in a build with no fabric, line dropped */
#define BL2_HOME_EVT_WR_POISON       8 /* memory write refused again after its retry, line listed poisoned */
#define BL2_HOME_EVT_WR_LIST_FULL    9 /* as code 8 with the poison list full, line left stale (fatal) */
#define BL2_HOME_EVT_WR_TIMEOUT      10 /* memory write response not back within TO_MEM, write kept outstanding */

/* HOME EVENT SYNDROME */
#define BL2_HOME_SYN_ID_LSB          0 /* 8 bits, AXI ID */
#define BL2_HOME_SYN_RESP_LSB        8 /* 2 bits, AXI response */

/* I/O EVENT CODES */
#define BL2_IO_EVT_RD_SHAPE          1 /* DMA read burst that is not whole aligned lines */
#define BL2_IO_EVT_WR_SHAPE          2 /* DMA write burst that is not whole aligned lines */
#define BL2_IO_EVT_RANGE             4 /* DMA address outside the legal range and the window, DECERR */
#define BL2_IO_EVT_LINE_FAIL         5 /* burst with a failed line: reject limit, memory error, meeting limit or poison */

/* I/O EVENT SYNDROME */
#define BL2_IO_SYN_ID_LSB            0 /* 8 bits, AXI ID */
#define BL2_IO_SYN_LEN_LSB           8 /* 8 bits, AxLEN of a burst shape event */

/* LOCAL FETCH TRACKER EVENT CODES */
#define BL2_LFC_EVT_FABRIC           1 /* request needs the fabric in a build without it, answered ERROR */
#define BL2_LFC_EVT_FREE_STRAY       2 /* response slot returned with no response outstanding */

/* LOCAL FETCH TRACKER EVENT SYNDROME */
#define BL2_LFC_SYN_TRK_LSB          0 /* 6 bits, tracker */
#define BL2_LFC_SYN_TAG_LSB          6 /* 6 bits, core tag */
#define BL2_LFC_SYN_CORE_LSB         12 /* 4 bits */

/* CROSS-INTERROGATE EVENT CODES */
#define BL2_XI_EVT_TIMEOUT           1 /* XI ack timeout, the core is fenced */
#define BL2_XI_EVT_STRAY_ACK         2 /* ack for an XI slot not outstanding at that core */

/* CROSS-INTERROGATE EVENT SYNDROME */
#define BL2_XI_SYN_SLOT_LSB          0 /* 4 bits, XI slot */
#define BL2_XI_SYN_CORE_LSB          12 /* 4 bits */

/* SCRUB AND LINE DELETE FIELDS */
#define BL2_SCRUB_W                  16 /* cycles between scrub passes, 0 stops the scrub */
#define BL2_DEL_WAY_LSB              0 /* 4 bits */
#define BL2_DEL_SET_LSB              4 /* 12 bits at full size */
#define BL2_DEL_SET_W                12
#define BL2_DEL_SLICE_LSB            16 /* 2 bits */
#define BL2_DEL_START_BIT            31 /* write 1 to start, reads 0 */

/* PIPE, DIRECTORY AND DATA EVENT CODES */
#define BL2_PIPE_EVT_STORE_OWNER     0x12 /* store from a core that is not the exclusive owner */
#define BL2_DIR_EVT_CE               0x10 /* corrected directory entry, written back */
#define BL2_DIR_EVT_UE               0x11 /* uncorrectable directory entry, way deleted (fatal) */
#define BL2_DATA_EVT_CE              0x20 /* corrected data beat */
#define BL2_DATA_EVT_UE              0x21 /* uncorrectable data beat, sent and written back poisoned */

/* DIRECTORY AND DATA EVENT SYNDROME */
#define BL2_DIR_SYN_SECDED_LSB       0 /* 8 bits, SECDED syndrome of the entry */
#define BL2_DIR_SYN_WAY_LSB          12 /* 4 bits */
#define BL2_DATA_SYN_SECDED_LSB      0 /* 8 bits, lowest failing word */
#define BL2_DATA_SYN_WORDS_LSB       8 /* 4 bits, one per failing 8-byte word */

/* FABRIC REQUESTER EVENT CODES */
#define BL2_FREQ_EVT_PRESP_TIMEOUT   1 /* partial response time-out */
#define BL2_FREQ_EVT_INCONSISTENT    2 /* inconsistent partial responses */
#define BL2_FREQ_EVT_FRESP_TIMEOUT   3 /* final response time-out */
#define BL2_FREQ_EVT_DATA_TIMEOUT    4 /* data time-out */
#define BL2_FREQ_EVT_STRAY           5 /* stray response discarded */
#define BL2_FREQ_EVT_REJECT_LIMIT    6 /* reject limit */
#define BL2_FREQ_EVT_FV_TIMEOUT      7 /* FV entry time-out */
#define BL2_FREQ_EVT_POISON_FILL     8 /* poisoned fill from the fabric */
#define BL2_FREQ_EVT_CREDITS_LOST    9 /* snoop credits of a die lost, link re-initialised */
#define BL2_FREQ_EVT_CO_TIMEOUT     10 /* remote cast-out unanswered, sent again */
#define BL2_FREQ_EVT_CO_LIMIT       11 /* remote cast-out given up, link re-initialised */

/* FABRIC SNOOPER EVENT CODES */
#define BL2_FSNP_EVT_CRESP_TIMEOUT   1 /* combined response time-out, released */
#define BL2_FSNP_EVT_CRESP_POISON    2 /* combined response time-out after IM data, poisoned write-back */
#define BL2_FSNP_EVT_CRESP_STRAY     3 /* combined response for a snoop not tracked */
#define BL2_FSNP_EVT_QUERY_STRAY     4 /* query for a request not tracked */

/* FABRIC REQUESTER AND SNOOPER EVENT SYNDROME */
#define BL2_FAB_SYN_LINK_LSB         0 /* 2 bits */
#define BL2_FAB_SYN_DIE_LSB          2 /* 2 bits, remote die */

/* LINK EVENT CODES */
#define BL2_LINK_EVT_CORRECTED       1 /* corrected region-1 beat */
#define BL2_LINK_EVT_BAD             2 /* CRC failure, uncorrectable beat or undefined type */
#define BL2_LINK_EVT_GAP             3 /* message numbers found missing */
#define BL2_LINK_EVT_DUP             4 /* duplicate discarded */
#define BL2_LINK_EVT_TIMEOUT         5 /* ack time-out resend */
#define BL2_LINK_EVT_DOWN            6 /* link down, fatal when unplanned */
#define BL2_LINK_EVT_INIT_ID         7 /* INIT from a die other than the neighbour */

/* LINK EVENT SYNDROME */
#define BL2_LINK_SYN_LINK_LSB        0 /* 2 bits */
#define BL2_LINK_SYN_DIE_LSB         2 /* 2 bits, remote die */
#define BL2_LINK_SYN_REGION_BIT      4 /* 1 for region 2 */
#define BL2_LINK_SYN_INFO_LSB        8 /* 8 bits, message number, down cause or the die id of a wrong INIT */
#define BL2_LINK_DOWN_REPLAY         1 /* down cause: replay limit */
#define BL2_LINK_DOWN_INIT           2 /* down cause: INIT with bit 2 clear while up */
#define BL2_LINK_DOWN_CTRL           3 /* down cause: per-link reset or cleared enable */
#define BL2_LINK_DOWN_CREDIT         4 /* down cause: snoop credits lost, re-initialised */
#define BL2_LINK_DOWN_STALL          5 /* down cause: delivery left untaken past TO_LINK.STALL */

#endif
