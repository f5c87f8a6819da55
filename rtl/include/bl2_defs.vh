// Benson-L2 widths, fixed sizes and default parameters, included inside module bodies

// ADDRESSES
localparam integer BL2_PA_W          = 48;
localparam integer BL2_LINE_OFF_W    = 6;               // 64-byte line
localparam integer BL2_LINE_W        = BL2_PA_W - BL2_LINE_OFF_W;  // PA[47:6]
localparam integer BL2_SLICE_LSB     = 6;               // slice is PA[7:6]
localparam integer BL2_SLICE_IDX_W   = 2;
localparam integer BL2_SET_LSB       = 8;               // set index starts at PA[8]

// DATA
localparam integer BL2_BEAT_W        = 256;             // 32-byte beat
localparam integer BL2_BEAT_BYTES    = 32;
localparam integer BL2_BEATS         = 2;               // beats per line
localparam integer BL2_WORD_W        = 64;              // SECDED word
localparam integer BL2_WORD_ECC_W    = 8;               // SECDED check bits per word
localparam integer BL2_WORDS         = 4;               // words per beat
localparam integer BL2_BEAT_ECC_W    = BL2_BEAT_W + BL2_WORDS * BL2_WORD_ECC_W;  // 288

// CORE PORT
localparam integer BL2_CMD_W         = 4;
localparam integer BL2_TAG_W         = 6;               // core request tag
localparam integer BL2_STAT_W        = 3;
localparam integer BL2_XI_ID_W       = 6;               // {slice, xi slot}
localparam integer BL2_XI_SLOT_W     = 4;
localparam integer BL2_XI_SLOTS      = 16;              // xi jobs per slice
localparam integer BL2_CLASS_W       = 1;               // fetch or store class

// DIRECTORY ENTRY
localparam integer BL2_STATE_W       = 4;
localparam integer BL2_VEC_W         = 16;              // exact core vector, full size
localparam integer BL2_DIR_ECC_W     = 8;               // per way

// TRACKERS PER SLICE
localparam integer BL2_LFC_TRK       = 48;
localparam integer BL2_SNP_TRK       = 16;
localparam integer BL2_CO_TRK        = 16;
localparam integer BL2_IO_TRK        = 8;
localparam integer BL2_SNPQ_DEPTH    = 24;              // snoop-queue entries per link, one per credit at the SNP_CRD maximum
localparam integer BL2_TRK_ID_W      = 6;               // LFC 0..47, I/O 48..55 in fabric tags
localparam integer BL2_IO_TRK_BASE   = 48;

// DIE LEVEL
localparam integer BL2_DIE_W         = 2;
localparam integer BL2_DIES          = 4;
localparam integer BL2_PWB_LINES     = 48;              // posted write buffer

// AXI
localparam integer BL2_AXI_ADDR_W    = 48;
localparam integer BL2_AXI_DATA_W    = 256;
localparam integer BL2_AXI_STRB_W    = 32;
localparam integer BL2_AXIM_ID_W     = 8;               // master: {slice, source, index}
localparam integer BL2_AXIS_ID_W     = 8;               // DMA slave
localparam integer BL2_AXI_USER_W    = 1;               // poison
localparam integer BL2_AXIS_RD_OUT   = 8;
localparam integer BL2_AXIS_WR_OUT   = 8;

// APB
localparam integer BL2_APB_ADDR_W    = 12;
localparam integer BL2_APB_DATA_W    = 32;

// DEFAULT CONFIGURATION VALUES
localparam integer BL2_DEF_SNP_CREDITS   = 24;
localparam integer BL2_DEF_REJECT_LIMIT  = 64;
localparam integer BL2_DEF_FETCH_CREDITS = 2;           // per core, slice
localparam integer BL2_DEF_STORE_CREDITS = 2;           // per core, slice
