// Benson-L2 fabric messages, response ranks, combined responses and flit formats

// FABRIC COMMANDS (broadcast on region 1)
localparam [2:0] FC_READ_RO  = 3'd0;                 // FETCH_RO miss
localparam [2:0] FC_READ_EX  = 3'd1;                 // FETCH_EX miss or upgrade
localparam [2:0] FC_READ_CEX = 3'd2;                 // FETCH_CEX
localparam [2:0] FC_PREFETCH = 3'd3;                 // read, no core ownership
localparam [2:0] FC_IO_READ  = 3'd4;                 // DMA read, no allocation
localparam [2:0] FC_IO_WRITE = 3'd5;                 // DMA write, takes the line exclusive
localparam [2:0] FC_CASTOUT  = 3'd6;                 // changed line to its home

// PARTIAL RESPONSES, value is rank minus one (lower value wins)
localparam [2:0] PR_IM_HIT_XI = 3'd0;                // rank 1
localparam [2:0] PR_IM_HIT    = 3'd1;                // rank 2
localparam [2:0] PR_IM_REJ    = 3'd2;                // rank 3
localparam [2:0] PR_MM_REJ    = 3'd3;                // rank 4
localparam [2:0] PR_RO_HIT_XI = 3'd4;                // rank 5
localparam [2:0] PR_RO_HIT    = 3'd5;                // rank 6
localparam [2:0] PR_LOCAL_IM  = 3'd6;                // rank 7, requester's own entry
localparam [2:0] PR_MISS      = 3'd7;                // rank 8

// RESPONSE FLAGS
localparam integer RF_LC = 0;                        // locally changed, for CEX promotion
localparam integer RF_CH = 1;                        // changed
localparam integer RF_FV = 2;                        // fairness flag of the request
localparam integer RF_W  = 3;
localparam integer RF_WRITEBACK = 0;                 // cast-out command only: poisoned write-back of a snooper

// COMBINED RESPONSE CODE: the winning rank, or abort
localparam [3:0] CR_IM_HIT_XI = 4'd0;
localparam [3:0] CR_IM_HIT    = 4'd1;
localparam [3:0] CR_IM_REJ    = 4'd2;                // reject
localparam [3:0] CR_MM_REJ    = 4'd3;                // reject
localparam [3:0] CR_RO_HIT_XI = 4'd4;
localparam [3:0] CR_RO_HIT    = 4'd5;
localparam [3:0] CR_LOCAL_IM  = 4'd6;
localparam [3:0] CR_MISS      = 4'd7;
localparam [3:0] CR_ABORT     = 4'd8;                // inconsistent set, every die treats it as reject

// DATA SOURCE OF A COMBINED RESPONSE: kind and die
localparam [1:0] DSRC_NONE      = 2'd0;              // reject or abort
localparam [1:0] DSRC_IM_DIE    = 2'd1;
localparam [1:0] DSRC_REQUESTER = 2'd2;              // requester keeps its data and CH
localparam [1:0] DSRC_MEMORY    = 2'd3;              // home memory

// FINAL AND CAST-OUT RESPONSES
localparam [1:0] FR_DONE        = 2'd0;
localparam [1:0] FR_CO_INSTALL  = 2'd1;              // cast-out installed in the home cache
localparam [1:0] FR_CO_MEMORY   = 2'd2;              // cast-out written to memory
localparam [1:0] FR_CO_REJECT   = 2'd3;              // home busy on the line, sender retries

// REGION 1 MESSAGE TYPES (command, address and data)
localparam [2:0] R1_IDLE    = 3'd0;
localparam [2:0] R1_BCAST   = 3'd1;                  // broadcast, one flit
localparam [2:0] R1_CO      = 3'd2;                  // cast-out command, one flit, data follows by tag
localparam [2:0] R1_DATA    = 3'd3;                  // data beat
localparam [2:0] R1_INIT    = 3'd7;                  // link-init handshake

// REGION 2 MESSAGE TYPES (responses and data tags)
localparam [2:0] R2_IDLE    = 3'd0;
localparam [2:0] R2_PRESP   = 3'd1;                  // partial response
localparam [2:0] R2_CRESP   = 3'd2;                  // combined response
localparam [2:0] R2_FRESP   = 3'd3;                  // final response, returns the snoop credit
localparam [2:0] R2_DTAG    = 3'd4;                  // data tag, two region-1 beats follow in tag order
localparam [2:0] R2_QUERY   = 3'd5;                  // snooper asks for the combined response
localparam [2:0] R2_INIT    = 3'd7;                  // link-init handshake

// IDENTITY
localparam integer FB_RTAG_W    = 10;                // requester tag {die, slice, tracker}
localparam integer FB_SEQ_W     = 8;                 // per-tracker broadcast sequence number
localparam integer FB_LOW_ADR_W = 8;                 // PA[13:6] quoted in every response

// REGION 1 BROADCAST PAYLOAD (256 bits, low bits first)
localparam integer B1_RTAG_LSB  = 0;                 // 10
localparam integer B1_SEQ_LSB   = 10;                // 8
localparam integer B1_CMD_LSB   = 18;                // 3
localparam integer B1_FLAG_LSB  = 21;                // 4, RF_*
localparam integer B1_LINE_LSB  = 25;                // 42, PA[47:6]
localparam integer B1_USED_W    = 67;

// REGION 2 PAYLOAD (64 bits, low bits first)
localparam integer R2_PAY_W     = 64;
localparam integer B2_RTAG_LSB  = 0;                 // 10
localparam integer B2_SEQ_LSB   = 10;                // 8
localparam integer B2_ADR_LSB   = 18;                // 8, PA[13:6]
localparam integer B2_SRC_LSB   = 26;                // 2, responding die
localparam integer B2_CODE_LSB  = 28;                // 4, PR_*, CR_* or FR_*
localparam integer B2_FLAG_LSB  = 32;                // 4, RF_*
localparam integer B2_DSRC_LSB  = 36;                // 2, DSRC_*
localparam integer B2_DDIE_LSB  = 38;                // 2, data source die
localparam integer B2_POISON    = 40;                // data tag: line poisoned
localparam integer B2_USED_W    = 41;

// FLIT HEADER SIDEBAND, both regions (low bits first)
localparam integer FH_TYPE_LSB  = 0;                 // 3, R1_* or R2_*
localparam integer FH_MSEQ_LSB  = 3;                 // 8, link message number of this region
localparam integer FH_LAST      = 11;                // last flit of the message
localparam integer FH_ACKV      = 12;
localparam integer FH_ACK_LSB   = 13;                // 8, cumulative ack of the other direction
localparam integer FH_NAKV      = 21;
localparam integer FH_NAK_LSB   = 22;                // 8, the one message to resend
localparam integer FH_CRDV      = 30;                // credit return for one receive buffer entry
localparam integer FH_CRC_LSB   = 31;                // 16, CRC of the message, valid on the last flit
localparam integer FH_W         = 47;

localparam integer FB_MSEQ_W    = 8;
localparam integer FB_CRC_W     = 16;
localparam integer FB_WINDOW    = 64;                // selective-repeat window
localparam integer FB_R1_ECC_W  = 32;                // SECDED per 8 bytes of the region-1 payload

// LINK LAYER
localparam integer LK_SLOT_W       = 6;              // receive and resend slot, low bits of the message number
localparam integer LK_FLIT_CRC_W   = 31;             // header bits [30:0] enter the CRC of every flit
localparam [15:0]  LK_CRC_INIT     = 16'hFFFF;
localparam integer LK_INIT_DIE_LSB = 0;              // INIT payload: own die id
localparam integer LK_INIT_ACK     = 2;              // INIT payload: an INIT has been received
localparam [7:0]   LK_R1_TYPES     = 8'b1000_1111;   // defined region-1 types, one bit per code
localparam [7:0]   LK_R2_TYPES     = 8'b1011_1111;   // defined region-2 types, one bit per code

// LINK EVENT CODES AND SYNDROME
localparam [7:0]   LK_EVT_CORRECTED = 8'd1;          // corrected region-1 beat
localparam [7:0]   LK_EVT_BAD       = 8'd2;          // CRC failure, uncorrectable beat or undefined type
localparam [7:0]   LK_EVT_GAP       = 8'd3;          // message numbers skipped
localparam [7:0]   LK_EVT_DUP       = 8'd4;          // duplicate discarded
localparam [7:0]   LK_EVT_TIMEOUT   = 8'd5;          // ack time-out resend
localparam [7:0]   LK_EVT_DOWN      = 8'd6;          // link down
localparam integer LK_SYN_LINK_LSB  = 0;             // 2 bits
localparam integer LK_SYN_DIE_LSB   = 2;             // 2 bits, remote die
localparam integer LK_SYN_REGION    = 4;             // 0 region 1, 1 region 2
localparam integer LK_SYN_INFO_LSB  = 8;             // 8 bits, message number, or the down cause
localparam [7:0]   LK_DOWN_REPLAY   = 8'd1;
localparam [7:0]   LK_DOWN_INIT     = 8'd2;
localparam [7:0]   LK_DOWN_CTRL     = 8'd3;          // per-link reset or cleared enable

// REQUESTER ANSWERS TO THE LFC AFTER A REJECT
localparam [1:0] FJ_RETRY = 2'd0;                    // fresh directory pass, then a new broadcast
localparam [1:0] FJ_ERROR = 2'd1;                    // reject limit passed, core answered ERROR
localparam [1:0] FJ_DROP  = 2'd2;                    // prefetch dropped on its first reject

// REQUESTER EVENT CODES (unit freq)
localparam [7:0] FQ_EVT_PRESP_TIMEOUT = 8'd1;
localparam [7:0] FQ_EVT_INCONSISTENT  = 8'd2;        // partial set combined as ABORT
localparam [7:0] FQ_EVT_FRESP_TIMEOUT = 8'd3;
localparam [7:0] FQ_EVT_DATA_TIMEOUT  = 8'd4;
localparam [7:0] FQ_EVT_STRAY         = 8'd5;        // response matching no outstanding broadcast
localparam [7:0] FQ_EVT_REJECT_LIMIT  = 8'd6;
localparam [7:0] FQ_EVT_FV_TIMEOUT    = 8'd7;
localparam [7:0] FQ_EVT_POISON        = 8'd8;        // poisoned fill from the fabric
localparam [7:0] FQ_EVT_CREDITS_LOST  = 8'd9;

// SNOOPER EVENT CODES (unit fsnp)
localparam [7:0] FS_EVT_CRESP_TIMEOUT = 8'd1;
localparam [7:0] FS_EVT_IM_TIMEOUT    = 8'd2;        // poisoned write-back after IM data
localparam [7:0] FS_EVT_CRESP_STRAY   = 8'd3;        // combined response for a snoop not tracked
localparam [7:0] FS_EVT_QUERY_STRAY   = 8'd4;

// LINK RECOVERY
localparam integer FH_HELD         = 30;             // with ackv: the message after ack is held for delivery (the former crdv bit)
localparam [7:0]   LK_EVT_INIT_ID  = 8'd7;           // INIT from a die other than the configured neighbour

// SNOOPER CONTAINMENT
localparam [7:0] FS_EVT_OWN_TIMEOUT   = 8'd5;        // TO_SNP while the tracker's XIs or bank read were outstanding

// LOST CREDIT RE-INIT
localparam [7:0]   LK_DOWN_CREDIT   = 8'd4;          // a requester's snoop credits toward the die lost
localparam [7:0]   LK_DOWN_STALL    = 8'd5;          // a delivery left untaken for TO_LINK.STALL cycles
localparam [7:0]   LK_DOWN_CREDIT_PEER = 8'd6;       // the other die's snoop credits lost
localparam [7:0]   LK_DOWN_REINIT_FAIL = 8'd7;       // re-init after lost credits not completed
localparam integer LK_INIT_CREDIT  = 3;              // INIT payload: re-init after lost credits

// DATA MESSAGE REFERENCE
// Beat 0 of R1_DATA carries no ack, nak or held field, and names its data tag in those bits.
localparam integer FH_DREF_LSB  = 12;                // 19, on beat 0 of R1_DATA only
localparam integer FB_DREF_W    = 19;
localparam integer DREF_RTAG_LSB = 0;                // 10, rtag of the data tag
localparam integer DREF_SEQ_LSB = 10;                // 8, its sequence number
localparam integer DREF_CODE    = 18;                // bit 0 of its code

// CAST-OUT ANSWER TIME-OUT
localparam [7:0] FQ_EVT_CO_TIMEOUT    = 8'd10;       // no answer from the home to a cast-out, sent again
localparam [7:0] FQ_EVT_CO_LIMIT      = 8'd11;       // cast-out given up past the send limit
localparam [7:0] FQ_EVT_CO_REMOVED    = 8'd12;       // cast-out given up, its home's link enable cleared
