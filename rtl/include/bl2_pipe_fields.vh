// Benson-L2 slice pipeline pass record, carried from P0 to P8 (needs parameter CORES)

// PASS RECORD FIELDS
localparam integer PF_CLASS  = 0;                    // 3, PC_*
localparam integer PF_TRK    = 3;                    // 6
localparam integer PF_TYPE   = 9;                    // 4, PT_*
localparam integer PF_CMD    = 13;                   // 4, CMD_*
localparam integer PF_CORE   = 17;                   // 4
localparam integer PF_TAG    = 21;                   // 6, core request tag
localparam integer PF_LINE   = 27;                   // 42
localparam integer PF_WAY    = 69;                   // 4, fill or delete way
localparam integer PF_XI_KIND = 73;
localparam integer PF_POISON = 74;                   // fill data poisoned
localparam integer PF_STATUS = 75;                   // 3, PT_RESPOND status
localparam integer PF_HALF   = 78;                   // store half line
localparam integer PF_BANK_MASK = 79;                // 4, data bank at P0 offsets 5 to 8
localparam integer PF_CLAIM  = 83;                   // 3, response port at offsets 6 to 8
localparam integer PF_NEW_POT = 86;                  // first pass, may take offsets 6 and 7 at P3
localparam integer PF_TB     = 87;                   // tracker buffer read at offsets 5 and 6
localparam integer PF_DAT    = 88;                   // tracker data port at offsets 6 and 7
localparam integer PF_SPENT  = 89;                   // egress slot spent at P0
localparam integer PF_ENTRY  = 90;                   // fill writes the entry only, a bank write follows
localparam integer PF_XI_VEC = 91;                   // CORES
localparam integer PASS_W    = PF_XI_VEC + CORES;
