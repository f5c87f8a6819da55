package bl2_rdie_pkg;

  import bl2_tb_pkg::*;

  // HEADER SIDEBAND
  typedef logic [46:0] hdr_t;

  localparam int FLIT_R1_W = 256;
  localparam int FLIT_R2_W = 64;

  // REGION 1 AND 2 TYPES
  localparam logic [2:0] T1_IDLE  = 3'd0;
  localparam logic [2:0] T1_BCAST = 3'd1;
  localparam logic [2:0] T1_CO    = 3'd2;
  localparam logic [2:0] T1_DATA  = 3'd3;
  localparam logic [2:0] T1_INIT  = 3'd7;
  localparam logic [2:0] T2_IDLE  = 3'd0;
  localparam logic [2:0] T2_PRESP = 3'd1;
  localparam logic [2:0] T2_CRESP = 3'd2;
  localparam logic [2:0] T2_FRESP = 3'd3;
  localparam logic [2:0] T2_DTAG  = 3'd4;
  localparam logic [2:0] T2_QUERY = 3'd5;
  localparam logic [2:0] T2_INIT  = 3'd7;

  // FABRIC COMMANDS
  localparam int FC_READ_RO  = 0;
  localparam int FC_READ_EX  = 1;
  localparam int FC_READ_CEX = 2;
  localparam int FC_PREFETCH = 3;
  localparam int FC_IO_READ  = 4;
  localparam int FC_IO_WRITE = 5;
  localparam int FC_CASTOUT  = 6;

  // RESPONSE CODES (rank minus one)
  localparam int R_IM_HIT_XI = 0;
  localparam int R_IM_HIT    = 1;
  localparam int R_IM_REJECT = 2;
  localparam int R_MM_REJECT = 3;
  localparam int R_RO_HIT_XI = 4;
  localparam int R_RO_HIT    = 5;
  localparam int R_LOCAL_IM  = 6;
  localparam int R_MISS      = 7;
  localparam int R_ABORT     = 8;
  localparam int R_NONE      = 15;     // no answer (missing response)

  localparam int DSRC_NONE      = 0;
  localparam int DSRC_IM_DIE    = 1;
  localparam int DSRC_REQUESTER = 2;
  localparam int DSRC_MEMORY    = 3;

  // The specification gives no code for a final response that is not a cast-out answer.
  // We send 0 and accept any code other than the cast-out answers.
  localparam int FR_DONE       = 0;
  localparam int FR_CO_INSTALL = 1;
  localparam int FR_CO_MEMORY  = 2;
  localparam int FR_CO_REJECT  = 3;

  localparam int FL_LC     = 1;
  localparam int FL_CH     = 2;
  localparam int FL_FV     = 4;
  localparam int FL_FINAL  = 8;        // NOTICE on a combined response
  localparam int FL_WRITEBACK = 1;     // cast-out command: a snooper's poisoned write-back

  // DIRECTORY STATES
  localparam int S_INV       = 0;
  localparam int S_MC_RO     = 3;
  localparam int S_IM_RO     = 4;
  localparam int S_IM_RO_CH  = 5;
  localparam int S_IM_MC     = 6;
  localparam int S_IM_MC_CH  = 7;
  localparam int S_IM_EX     = 8;
  localparam int S_IM_EX_CH  = 9;
  localparam int S_IM_CX     = 10;
  localparam int S_IM_CX_CH  = 11;
  localparam int S_IM_CX_LC  = 12;

  function automatic bit st_valid(int st);
    return st >= S_MC_RO && st <= S_IM_CX_LC;
  endfunction

  function automatic bit st_im(int st);
    return st >= S_IM_RO && st <= S_IM_CX_LC;
  endfunction

  function automatic bit st_ch(int st);
    return st == S_IM_RO_CH || st == S_IM_MC_CH || st == S_IM_EX_CH || st == S_IM_CX_CH || st == S_IM_CX_LC;
  endfunction

  // CH of a snoop answer. IM_CX answers with CH too, because its owning core may still store
  // until it acknowledges the XI.
  function automatic bit answer_ch(int st);
    return st_ch(st) || st == S_IM_CX;
  endfunction

  // die-level hold for the ownership check: exclusive when no other die may hold a copy
  function automatic int st_hold(int st);
    if (!st_valid(st)) return HOLD_NONE;
    if (st == S_MC_RO || st == S_IM_MC || st == S_IM_MC_CH) return HOLD_RO;
    return HOLD_EX;
  endfunction

  function automatic string st_name(int st);
    case (st)
      S_INV: return "INV";
      S_MC_RO: return "MC_RO";
      S_IM_RO: return "IM_RO";
      S_IM_RO_CH: return "IM_RO_CH";
      S_IM_MC: return "IM_MC_RO";
      S_IM_MC_CH: return "IM_MC_RO_CH";
      S_IM_EX: return "IM_EX";
      S_IM_EX_CH: return "IM_EX_CH";
      S_IM_CX: return "IM_CX";
      S_IM_CX_CH: return "IM_CX_CH";
      S_IM_CX_LC: return "IM_CX_LC";
      default: return $sformatf("STATE%0d", st);
    endcase
  endfunction

  function automatic string resp_name(int code);
    case (code)
      R_IM_HIT_XI: return "IM Hit and XI Sent";
      R_IM_HIT: return "IM Hit";
      R_IM_REJECT: return "IM Reject";
      R_MM_REJECT: return "MM Reject";
      R_RO_HIT_XI: return "RO Hit and XI Sent";
      R_RO_HIT: return "RO Hit";
      R_LOCAL_IM: return "Local IM Hit";
      R_MISS: return "Miss";
      R_ABORT: return "ABORT";
      R_NONE: return "no answer";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic bit is_reject(int code);
    return code == R_IM_REJECT || code == R_MM_REJECT || code == R_ABORT;
  endfunction

  function automatic bit is_exclusive_cmd(int cmd);
    return cmd == FC_READ_EX || cmd == FC_IO_WRITE;
  endfunction

  // SECDED PER 64-BIT WORD
  // Data bit i sits at the i-th codeword position from 1 that is not a power of two.
  function automatic int data_position(int i);
    int position = 0;
    int count = -1;
    while (count < i) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  int position_of[64];
  int data_at[128];

  function automatic void init_positions();
    foreach (data_at[p]) data_at[p] = -1;
    for (int i = 0; i < 64; i++) begin
      position_of[i] = data_position(i);
      data_at[position_of[i]] = i;
    end
  endfunction

  function automatic logic [7:0] secded_check(logic [63:0] word);
    logic [7:0] check = '0;
    if (position_of[63] == 0) init_positions();
    for (int i = 0; i < 64; i++)
      if (word[i])
        for (int j = 0; j < 7; j++)
          if (position_of[i][j]) check[j] ^= 1'b1;
    check[7] = ^word ^ ^check[6:0];
    return check;
  endfunction

  function automatic logic [31:0] r1_ecc(logic [255:0] data);
    logic [31:0] ecc;
    for (int k = 0; k < 4; k++) ecc[8*k +: 8] = secded_check(data[64*k +: 64]);
    return ecc;
  endfunction

  // Corrects one word in place. Returns 0 clean, 1 corrected, 2 uncorrectable.
  function automatic int secded_fix(ref logic [63:0] word, input logic [7:0] check);
    logic [7:0] expect_check = secded_check(word);
    logic [6:0] syndrome = expect_check[6:0] ^ check[6:0];
    logic parity = ^word ^ ^check;
    if (syndrome == 0 && !parity) return 0;
    if (!parity) return 2;
    if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) return 1;
    if (syndrome > 71 || data_at[syndrome] < 0) return 2;
    word[data_at[syndrome]] ^= 1'b1;
    return 1;
  endfunction

  // CRC-16/CCITT, one bit at a time
  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic value);
    logic feedback = crc[15] ^ value;
    crc = crc << 1;
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  function automatic logic [15:0] crc_flit(logic [15:0] crc, hdr_t hdr, logic [255:0] payload, int payload_w);
    for (int b = 30; b >= 0; b--) crc = crc_bit(crc, hdr[b]);
    for (int b = payload_w - 1; b >= 0; b--) crc = crc_bit(crc, payload[b]);
    return crc;
  endfunction

  // MESSAGES
  typedef struct {
    logic [2:0]   kind;
    logic [255:0] beat0;
    logic [255:0] beat1;
    bit           bad_ecc;     // send the first copy of beat 1 with a double-bit error
    logic [18:0]  dref;        // data message: the tag it names, in header bits [30:12] of beat 0
  } msg_t;

  // The reference that a data message carries: rtag, sequence number and code bit 0 of its tag.
  function automatic logic [18:0] data_ref(int rtag, int seq, int code);
    return {1'(code), 8'(seq), 10'(rtag)};
  endfunction

  typedef struct {
    int          rtag;
    int          seq;
    int          cmd;
    int          flags;
    line_t       line;
  } bcast_t;

  typedef struct {
    logic [2:0]  kind;
    int          rtag;
    int          seq;
    int          adr;
    int          src;
    int          code;
    int          flags;
    int          dsrc;
    int          ddie;
    bit          poison;
  } r2_t;

  function automatic logic [255:0] pack_bcast(bcast_t b);
    logic [255:0] p = '0;
    p[9:0] = 10'(b.rtag);
    p[17:10] = 8'(b.seq);
    p[20:18] = 3'(b.cmd);
    p[24:21] = 4'(b.flags);
    p[66:25] = b.line;
    return p;
  endfunction

  function automatic bcast_t unpack_bcast(logic [255:0] p);
    bcast_t b;
    b.rtag = p[9:0];
    b.seq = p[17:10];
    b.cmd = p[20:18];
    b.flags = p[24:21];
    b.line = p[66:25];
    return b;
  endfunction

  function automatic logic [63:0] pack_r2(r2_t m);
    logic [63:0] p = '0;
    p[9:0] = 10'(m.rtag);
    p[17:10] = 8'(m.seq);
    p[25:18] = 8'(m.adr);
    p[27:26] = 2'(m.src);
    p[31:28] = 4'(m.code);
    p[35:32] = 4'(m.flags);
    p[37:36] = 2'(m.dsrc);
    p[39:38] = 2'(m.ddie);
    p[40] = m.poison;
    return p;
  endfunction

  function automatic r2_t unpack_r2(logic [2:0] kind, logic [63:0] p);
    r2_t m;
    m.kind = kind;
    m.rtag = p[9:0];
    m.seq = p[17:10];
    m.adr = p[25:18];
    m.src = p[27:26];
    m.code = p[31:28];
    m.flags = p[35:32];
    m.dsrc = p[37:36];
    m.ddie = p[39:38];
    m.poison = p[40];
    return m;
  endfunction

  // A message that a requester took from the far end, with its cycle and region
  typedef struct {
    longint     at;
    int         region;
    logic [2:0] kind;
    int         rtag;
    int         seq;
    int         code;
    int         flags;
    bit         poison;
  } seen_t;

  // MISBEHAVIOUR OF ONE SNOOP ANSWER
  typedef struct {
    int     code;          // forced partial response, R_NONE to send none
    int     delay;         // extra cycles before the partial response
    bit     duplicate;     // partial response sent twice
    bit     no_fresp;      // no final response to the combined response
    int     fresp_delay;   // extra cycles before the final response
    bit     bad_ecc;       // data message sent with a bad beat first
    bit     no_data;       // IM data, or home memory data, never sent
    int     dup_delay;     // cycles from the partial response to its duplicate
    bit     mute;          // no final response to the combined response nor to its resends
    int     fresp_copy;    // cycles to a second copy of the final response, 0 for none
    bit     data_first;    // IM data tag and message sent four cycles ahead of the partial response
    int     tag_delay;     // cycles from the IM data message to its data tag
    bit     tag_only;      // IM data or home memory data sent as a data tag alone, never its data message
  } misbehave_t;

  function automatic misbehave_t misbehave_none();
    misbehave_t m;
    m.code = -1;
    m.delay = 0;
    m.duplicate = 0;
    m.no_fresp = 0;
    m.fresp_delay = 0;
    m.bad_ecc = 0;
    m.no_data = 0;
    m.dup_delay = 1;
    m.mute = 0;
    m.fresp_copy = 0;
    m.data_first = 0;
    m.tag_delay = 0;
    m.tag_only = 0;
    return m;
  endfunction

  // LINES OF ONE REMOTE DIE
  // Each remote-die BFM registers its line model here, so that a BFM's own request can
  // read and update the other BFM dies at transaction level. They share no link.
  class die_model;
    int     die;
    int     state[line_t];
    bit     cores[line_t];       // a core of this die holds the line, so a snoop must XI
    ldata_t data[line_t];
    ldata_t memory[line_t];      // this die's memory, for lines homed here
    bit     memory_poison[line_t];  // memory copy written poisoned
    bit     set_full;            // a cast-out into this die finds no way
    bit     castout_busy[line_t];  // cast-out in flight, so snoops of the line are IM-rejected

    function new(int die_number);
      die = die_number;
    endfunction

    function automatic int get_state(line_t line);
      return state.exists(line) ? state[line] : S_INV;
    endfunction

    function automatic bit get_cores(line_t line);
      return cores.exists(line) ? cores[line] : 1'b0;
    endfunction

    function automatic ldata_t read_memory(line_t line);
      return memory.exists(line) ? memory[line] : background(line);
    endfunction

    function automatic bit memory_poisoned(line_t line);
      return memory_poison.exists(line) && memory_poison[line];
    endfunction
  endclass

  die_model dies[4];

  // HOME MAP, as the HOME register holds it
  int       home_shift = 30;
  int       home_map[4] = '{0, 0, 0, 0};

  function automatic int home_of(line_t line);
    logic [47:0] pa = {line, 6'b0};
    logic [47:0] index = pa >> home_shift;
    return home_map[index[1:0]];
  endfunction

endpackage
