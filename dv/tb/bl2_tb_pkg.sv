package bl2_tb_pkg;

`include "bl2_defs.vh"
`include "bl2_cmd.vh"

  typedef logic [BL2_LINE_W-1:0] line_t;
  typedef logic [BL2_BEAT_W-1:0] beat_t;
  typedef logic [2*BL2_BEAT_W-1:0] ldata_t;
  typedef logic [2*BL2_BEAT_BYTES-1:0] lmask_t;
  typedef logic [BL2_BEAT_BYTES-1:0] bmask_t;

  // PRIVATE COPY STATES
  localparam int HOLD_NONE = 0;
  localparam int HOLD_RO   = 1;
  localparam int HOLD_EX   = 2;

  // ILLEGAL REQUEST KINDS
  localparam int ILL_NONE      = 0;
  localparam int ILL_CMD       = 1;   // undefined command code
  localparam int ILL_RANGE     = 2;   // address outside the configured range
  localparam int ILL_MASK      = 3;   // STORE with an empty mask
  localparam int ILL_OWNER     = 4;   // STORE from a core that is not the owner
  localparam int ILL_CREDIT    = 5;   // request sent without a credit
  localparam int ILL_RSV       = 6;   // address inside the reserved window
  localparam int ILL_TAG       = 7;   // fetch reusing the tag of an outstanding fetch
  localparam int ILL_FENCED    = 8;   // request from a fenced core

  // Every line that a test has not written reads back this pattern, in the memory
  // model and in the reference model alike, so untouched memory has known data.
  function automatic ldata_t background(line_t line);
    ldata_t value;
    logic [63:0] word;
    for (int i = 0; i < 8; i++) begin
      word = {line[37:0], 26'(i)} * 64'h9e37_79b9_7f4a_7c15;
      word = word ^ {word[31:0], word[63:32]} ^ 64'(line);
      value[i*64 +: 64] = word;
    end
    return value;
  endfunction

  function automatic ldata_t merge_half(ldata_t value, logic half, bmask_t mask, beat_t data);
    for (int b = 0; b < BL2_BEAT_BYTES; b++)
      if (mask[b]) value[(half ? 256 : 0) + 8*b +: 8] = data[8*b +: 8];
    return value;
  endfunction

  function automatic ldata_t merge_line(ldata_t value, lmask_t mask, ldata_t data);
    for (int b = 0; b < 2*BL2_BEAT_BYTES; b++)
      if (mask[b]) value[8*b +: 8] = data[8*b +: 8];
    return value;
  endfunction

  function automatic string cmd_name(logic [3:0] cmd);
    case (cmd)
      CMD_FETCH_RO:  return "FETCH_RO";
      CMD_FETCH_EX:  return "FETCH_EX";
      CMD_FETCH_CEX: return "FETCH_CEX";
      CMD_PREFETCH:  return "PREFETCH";
      CMD_STORE:     return "STORE";
      CMD_DEMOTE:    return "DEMOTE";
      CMD_UNTOUCH:   return "UNTOUCH";
      default:       return $sformatf("CMD%0d", cmd);
    endcase
  endfunction

  function automatic string status_name(logic [2:0] status);
    case (status)
      ST_GRANT_RO: return "GRANT_RO";
      ST_GRANT_EX: return "GRANT_EX";
      ST_DONE:     return "DONE";
      ST_DROPPED:  return "DROPPED";
      ST_POISON:   return "POISON";
      ST_ERROR:    return "ERROR";
      default:     return $sformatf("STATUS%0d", status);
    endcase
  endfunction

  function automatic bit is_fetch_class(logic [3:0] cmd);
    return cmd == CMD_FETCH_RO || cmd == CMD_FETCH_EX || cmd == CMD_FETCH_CEX || cmd == CMD_PREFETCH;
  endfunction

  function automatic bit two_beats(logic [2:0] status);
    return status == ST_GRANT_RO || status == ST_GRANT_EX || status == ST_POISON;
  endfunction

  // TESTBENCH-WIDE COUNTERS
  // Set by a core BFM while the request it presents is illegal on purpose, read by the port
  // checker.
  bit core_req_on_purpose[64];

  int unsigned tb_errors;
  int unsigned tb_warnings;

  function automatic void tb_fail(string where, string text);
    tb_errors++;
    $error("[%s] %s", where, text);
  endfunction

  // ONE CORE REQUEST AS THE CORE BFM TRACKS IT
  typedef struct {
    int          id;
    logic [3:0]  cmd;
    line_t       line;
    logic        half;
    bmask_t      mask;
    beat_t       data;
    int          ill;            // ILL_* kind
    bit          legal;          // STORE performed while the core held the line exclusive
    logic [47:0] addr;           // address sent on the port
    int          tag;
    longint      t_queued;
    longint      t_valid;        // first cycle with request valid
    longint      t_sent;         // handshake cycle
    longint      t_first;        // first response beat valid
    longint      t_done;         // last response beat accepted
    logic [2:0]  status;
    ldata_t      rdata;
    bit          aborted;        // dropped by a block reset, or a store withdrawn at an XI
  } core_op_t;

  // Small xorshift generator, one per model instance, so that a run repeats
  // whatever simulator or thread order is used.
  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_mix(int unsigned seed, int unsigned salt);
    int unsigned value = seed * 32'h9e37_79b1 + salt * 32'h85eb_ca6b + 32'h1234_5679;
    return value == 0 ? 32'h1 : value;
  endfunction

endpackage
