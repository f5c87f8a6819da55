// Benson-L2 slice pipeline pass classes, pass types and pass result codes

// PASS CLASSES, one arbiter input each
localparam [2:0] PC_NEW    = 3'd0;                   // first pass of an LFC list head
localparam [2:0] PC_STORE  = 3'd1;                   // store, demote, untouch from ingress
localparam [2:0] PC_REPASS = 3'd2;                   // LFC re-pass, XI follow-up, fill
localparam [2:0] PC_SNOOP  = 3'd3;                   // snoop queue and snoop trackers
localparam [2:0] PC_IO     = 3'd4;                   // I/O trackers
localparam [2:0] PC_CO     = 3'd5;                   // incoming cast-out install
localparam [2:0] PC_MAINT  = 3'd6;                   // scrub and line delete
localparam integer PC_NUM  = 7;

// PASS TYPES
localparam [3:0] PT_FETCH      = 4'd0;               // lookup for FETCH_RO, FETCH_EX, FETCH_CEX, PREFETCH
localparam [3:0] PT_FINISH     = 4'd1;               // after XI acks: write final state, send data
localparam [3:0] PT_FILL       = 4'd2;               // victim read, new line write, response
localparam [3:0] PT_STORE      = 4'd3;
localparam [3:0] PT_DEMOTE     = 4'd4;
localparam [3:0] PT_UNTOUCH    = 4'd5;
localparam [3:0] PT_SNOOP      = 4'd6;
localparam [3:0] PT_SNP_APPLY  = 4'd7;               // combined response applied by a snoop tracker
localparam [3:0] PT_IO_READ    = 4'd8;
localparam [3:0] PT_IO_WRITE   = 4'd9;
localparam [3:0] PT_CO_INSTALL = 4'd10;
localparam [3:0] PT_SCRUB      = 4'd11;
localparam [3:0] PT_DELETE     = 4'd12;
localparam [3:0] PT_DIRECT_RD  = 4'd13;              // bank read by a tracker that holds line and way
localparam [3:0] PT_RESPOND    = 4'd14;              // response from a tracker buffer, no array access
localparam [3:0] PT_CO_MEMORY  = 4'd15;              // write-back cast out by another die: drop or to memory

// PASS RESULTS, reported at P4 to the pass owner
localparam [3:0] RC_GRANT      = 4'd0;               // hit granted, data leaves P6 for the core
localparam [3:0] RC_DONE       = 4'd1;               // finished, one-beat response if a core asked
localparam [3:0] RC_MISS       = 4'd2;               // miss, victim chosen and protected
localparam [3:0] RC_NO_WAY     = 4'd3;               // miss with every way unavailable, choose again later
localparam [3:0] RC_XI         = 4'd4;               // XIs needed first, re-pass after completion
localparam [3:0] RC_CONFLICT   = 4'd5;               // another active tracker holds the line or victim
localparam [3:0] RC_FABRIC     = 4'd6;               // local state cannot satisfy, broadcast needed
localparam [3:0] RC_ILLEGAL    = 4'd7;               // store from a core that is not the owner
localparam [3:0] RC_FILLED     = 4'd8;               // fill written
localparam [3:0] RC_POISON     = 4'd9;               // data uncorrectable, poisoned response
localparam [3:0] RC_TAG_ERROR  = 4'd10;              // uncorrectable directory entry, way deleted
localparam [3:0] RC_HOLD       = 4'd11;              // no egress slot or bank slot, pass again
localparam [3:0] RC_NEW_VICTIM = 4'd12;              // fill victim taken by a snoop, another chosen
localparam [3:0] RC_INSTALLED  = 4'd13;              // miss whose new entry the lookup wrote, data to follow

// PASS DATA DESTINATIONS at P6
localparam [1:0] PD_NONE  = 2'd0;
localparam [1:0] PD_CORE  = 2'd1;                    // core response egress
localparam [1:0] PD_TRK   = 2'd2;                    // owning tracker's buffer
localparam [1:0] PD_CO    = 2'd3;                    // cast-out tracker buffer (victim)

// PIPE, DIRECTORY AND DATA EVENT CODES (pipe_evt_code to the RAS log)
localparam [7:0] EV_DIR_CE       = 8'h10;             // directory entry corrected and written back
localparam [7:0] EV_DIR_UE       = 8'h11;             // directory entry uncorrectable, way deleted
localparam [7:0] EV_STORE_OWNER  = 8'h12;             // store from a core that is not the exclusive owner
localparam [7:0] EV_DATA_CE      = 8'h20;             // data beat corrected on read
localparam [7:0] EV_DATA_UE      = 8'h21;             // data beat uncorrectable, sent poisoned

// FILL KINDS, carried in the status field of a fill pass after a fabric combine
localparam [2:0] FK_ALONE     = 3'd0;                // no other copy: IM_RO, IM_CX or IM_EX
localparam [2:0] FK_SHARED    = 3'd1;                // RO Hit: MC_RO, or IM_CX for an exclusive request
localparam [2:0] FK_MASTER    = 3'd2;                // IM Hit: IM_MC_RO, or IM_CX
localparam [2:0] FK_MASTER_CH = 3'd3;                // IM Hit with CH: IM_MC_RO_CH, or IM_CX_CH
localparam [2:0] FK_CEX_LC    = 3'd4;                // CEX on an LC owner: IM_CX_CH, granted exclusive
localparam [2:0] FK_WRITE     = 3'd7;                // entry already written: bank write only

// SNOOP APPLY KINDS, carried in the status field of a snoop tracker's apply pass
localparam [2:0] AK_KEEP  = 3'd0;                    // reject or no change: only the XI effect is written
localparam [2:0] AK_SHARE = 3'd1;                    // old master keeps a read-only copy: MC_RO
localparam [2:0] AK_INV   = 3'd2;                    // copy given up: INV

// UPGRADE KINDS, in the status field of the lookup that follows an upgrade's combine
localparam [2:0] FK_UPGRADE    = 3'd5;               // line kept, granted IM_CX
localparam [2:0] FK_UPGRADE_CH = 3'd6;               // the same with CH taken from the old master

// DELETE KINDS, carried in the status field of a delete pass
localparam [2:0] DK_DEL   = 3'd0;                    // line delete: flush, then DEL
localparam [2:0] DK_RSV   = 3'd1;                    // way added to RSV_WAYS: flush, then RSV
localparam [2:0] DK_FREE  = 3'd2;                    // way taken out of RSV_WAYS: RSV becomes INV

// MAINTENANCE TRACKER NUMBERS, in the tracker field of a maintenance pass
localparam [5:0] MT_DELETE = 6'd0;                   // line delete or reserved-way walk
localparam [5:0] MT_SCRUB  = 6'd1;                   // patrol scrub
localparam [5:0] MT_PWB    = 6'd2;                   // poison write-back
