module bl2_sys_checker #(
    parameter int DIES = 2,
    parameter int CORES = 4,
    parameter int SLICES = 4,
    parameter int LINKS = 3
) (
    input logic                        clk,
    input logic [DIES-1:0]             rst_n,
    input logic [DIES*CORES-1:0]       core_req_valid,
    input logic [DIES*CORES-1:0]       core_req_ready,
    input logic [DIES*CORES*4-1:0]     core_req_cmd,
    input logic [DIES*CORES*6-1:0]     core_req_tag,
    input logic [DIES*CORES*48-1:0]    core_req_addr,
    input logic [DIES*CORES-1:0]       core_rsp_valid,
    input logic [DIES*CORES-1:0]       core_rsp_ready,
    input logic [DIES*CORES*6-1:0]     core_rsp_tag,
    input logic [DIES*CORES*3-1:0]     core_rsp_status,
    input logic [DIES*CORES-1:0]       core_rsp_beat,
    input logic [DIES*CORES-1:0]       core_xi_valid,
    input logic [DIES*CORES-1:0]       core_xi_ready,
    input logic [DIES*CORES*6-1:0]     core_xi_id,
    input logic [DIES*CORES-1:0]       core_xi_kind,
    input logic [DIES*CORES*42-1:0]    core_xi_line,
    input logic [DIES*CORES-1:0]       core_xia_valid,
    input logic [DIES*CORES*6-1:0]     core_xia_id,
    input logic [DIES-1:0]             m_axi_awvalid,
    input logic [DIES-1:0]             m_axi_awready,
    input logic [DIES*48-1:0]          m_axi_awaddr,
    input logic [DIES-1:0]             m_axi_wvalid,
    input logic [DIES-1:0]             m_axi_wready,
    input logic [DIES*256-1:0]         m_axi_wdata,
    input logic [DIES-1:0]             m_axi_wlast,
    input logic [DIES-1:0]             m_axi_wuser,
    input logic [DIES-1:0]             m_axi_arvalid,
    input logic [DIES-1:0]             m_axi_arready,
    input logic [DIES*48-1:0]          m_axi_araddr,
    input logic [DIES*LINKS-1:0]       lnk_tx_r1_valid,
    input logic [DIES*LINKS*47-1:0]    lnk_tx_r1_hdr,
    input logic [DIES*LINKS*256-1:0]   lnk_tx_r1_data,
    input logic [DIES*LINKS*32-1:0]    lnk_tx_r1_ecc,
    input logic [DIES*LINKS-1:0]       lnk_tx_r2_valid,
    input logic [DIES*LINKS*47-1:0]    lnk_tx_r2_hdr,
    input logic [DIES*LINKS*64-1:0]    lnk_tx_r2_data
);

  import bl2_tb_pkg::*;

  localparam int SYS_CORES = DIES * CORES;

  // MESSAGE TYPES
  localparam logic [2:0] R1_IDLE  = 3'd0;
  localparam logic [2:0] R1_BCAST = 3'd1;
  localparam logic [2:0] R1_CO    = 3'd2;
  localparam logic [2:0] R1_DATA  = 3'd3;
  localparam logic [2:0] R1_INIT  = 3'd7;
  localparam logic [2:0] R2_IDLE  = 3'd0;
  localparam logic [2:0] R2_QUERY = 3'd5;
  localparam logic [2:0] R2_INIT  = 3'd7;

  // SECDED AND CRC OF THE LINK
  // Data bit i sits at the i-th codeword position, counted from 1, that is not a power of
  // two. Check bit j covers the positions with bit j set, and check bit 7 covers the word.
  function automatic logic [7:0] secded_of(logic [63:0] word);
    logic [7:0] check = '0;
    int position = 0;
    for (int i = 0; i < 64; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      if (word[i])
        for (int j = 0; j < 7; j++) if (position[j]) check[j] = ~check[j];
    end
    check[7] = ^word ^ ^check[6:0];
    return check;
  endfunction

  function automatic logic [31:0] ecc_of(logic [255:0] payload);
    logic [31:0] value;
    for (int k = 0; k < 4; k++) value[8*k +: 8] = secded_of(payload[64*k +: 64]);
    return value;
  endfunction

  // CRC-16/CCITT, most significant bit first, over header bits 30 to 0 and then the payload
  // from its top bit down.
  function automatic logic [15:0] crc_step(logic [15:0] crc, logic bit_in);
    logic feedback = crc[15] ^ bit_in;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  function automatic logic [15:0] crc_flit(logic [15:0] crc, logic [46:0] hdr, logic [255:0] payload, int width);
    for (int i = 30; i >= 0; i--) crc = crc_step(crc, hdr[i]);
    for (int i = width - 1; i >= 0; i--) crc = crc_step(crc, payload[i]);
    return crc;
  endfunction

  // PORT OPEN
  // core_req_ready is high exactly while a die is out of reset and past its init sweep.
  logic [DIES-1:0] die_open;

  for (genvar d = 0; d < DIES; d++) begin : g_open
    assign die_open[d] = core_req_ready[d*CORES];
  end

  // Outputs are checked from the second rising edge of a reset on, because the first edge
  // samples flops that no edge has reset yet (random in a run from random flop values). The
  // flag moves on the falling edge because disable iff reads it after the rising edge's updates.
  logic [DIES-1:0] reset_seen = '0;

  always @(negedge clk) reset_seen <= ~rst_n;

  // LINK CHECKS
  // Message counts per link, resends included, for the tests.
  int unsigned n_bcast[DIES*LINKS];
  int unsigned n_castout[DIES*LINKS];
  int unsigned n_data[DIES*LINKS];
  int unsigned n_r2[DIES*LINKS];

  function automatic int unsigned castouts_from(int d);
    int unsigned total = 0;
    for (int l = 0; l < LINKS; l++) total += n_castout[d*LINKS+l];
    return total;
  endfunction

  function automatic int unsigned messages_sent();
    int unsigned total = 0;
    for (int f = 0; f < DIES*LINKS; f++) total += n_bcast[f] + n_castout[f] + n_data[f] + n_r2[f];
    return total;
  endfunction

  for (genvar d = 0; d < DIES; d++) begin : g_die
    for (genvar l = 0; l < LINKS; l++) begin : g_link
      localparam int F = d * LINKS + l;
      localparam bit PRESENT = ((d + l + 1) % 4) < DIES;
      localparam int PEER = (d + l + 1) % 4;
      wire         r1_valid = lnk_tx_r1_valid[F];
      wire [46:0]  r1_hdr = lnk_tx_r1_hdr[F*47 +: 47];
      wire [255:0] r1_data = lnk_tx_r1_data[F*256 +: 256];
      wire [31:0]  r1_ecc = lnk_tx_r1_ecc[F*32 +: 32];
      wire         r2_valid = lnk_tx_r2_valid[F];
      wire [46:0]  r2_hdr = lnk_tx_r2_hdr[F*47 +: 47];
      wire [63:0]  r2_data = lnk_tx_r2_data[F*64 +: 64];
      wire [2:0]   r1_type = r1_hdr[2:0];
      wire [2:0]   r2_type = r2_hdr[2:0];
      wire         r1_last = r1_hdr[11];
      wire         r2_last = r2_hdr[11];

      wire         settling = !rst_n[d] && !reset_seen[d];
      logic [15:0] r1_crc_open = 16'hffff;
      logic        r1_mid = 1'b0;
      logic [2:0]  r1_mid_type;
      logic [15:0] r1_crc_seen;
      logic [15:0] r2_crc_seen;
      bit          r1_crc_bad = 1'b0;
      bit          r2_crc_bad = 1'b0;

      always @(posedge clk) begin
        r1_crc_bad <= 1'b0;
        r2_crc_bad <= 1'b0;
        if (r1_valid === 1'b1 && !settling) begin
          logic [15:0] crc;
          crc = crc_flit(r1_mid ? r1_crc_open : 16'hffff, r1_hdr, r1_data, 256);
          if (r1_last) begin
            r1_crc_seen <= crc;
            r1_crc_bad <= crc != r1_hdr[46:31];
            r1_mid <= 1'b0;
          end else begin
            r1_crc_open <= crc;
            r1_mid <= 1'b1;
            r1_mid_type <= r1_type;
          end
          if (r1_last && r1_type == R1_BCAST) begin
            n_bcast[F]++;
            bl2_sys_model::broadcast(d, l, r1_data[66:25]);
          end
          if (r1_last && r1_type == R1_CO) n_castout[F]++;
          if (r1_last && r1_type == R1_DATA) n_data[F]++;
        end
        if (r2_valid === 1'b1 && !settling) begin
          logic [15:0] crc;
          crc = crc_flit(16'hffff, r2_hdr, {192'b0, r2_data}, 64);
          r2_crc_seen <= crc;
          r2_crc_bad <= crc != r2_hdr[46:31];
          if (r2_type != R2_IDLE && r2_type != R2_INIT) n_r2[F]++;
        end
      end

      // nothing leaves a die in reset or in its init sweep, and nothing toward an absent die
      a_quiet_closed: assert property (@(posedge clk) disable iff (settling) !die_open[d] |-> !r1_valid && !r2_valid)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d sends a flit while its ports are closed", d, l));

      if (!PRESENT) begin : g_absent
        a_quiet_absent: assert property (@(posedge clk) disable iff (settling) !r1_valid && !r2_valid)
        else tb_fail("sys_chk", $sformatf("die %0d link %0d sends a flit toward absent die %0d", d, l, PEER));
      end

      // framing
      a_r1_type: assert property (@(posedge clk) disable iff (settling) r1_valid |-> r1_type inside {R1_IDLE, R1_BCAST, R1_CO, R1_DATA, R1_INIT})
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 1 type %0d is undefined", d, l, $sampled(r1_type)));

      a_r2_type: assert property (@(posedge clk) disable iff (settling) r2_valid |-> r2_type <= R2_QUERY || r2_type == R2_INIT)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 2 type %0d is undefined", d, l, $sampled(r2_type)));

      a_r2_one_flit: assert property (@(posedge clk) disable iff (settling) r2_valid |-> r2_last)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 2 flit without last", d, l));

      a_r1_multi_data: assert property (@(posedge clk) disable iff (settling) r1_valid && !r1_last |-> r1_type == R1_DATA)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 1 type %0d spans two flits", d, l, $sampled(r1_type)));

      a_r1_second_beat: assert property (@(posedge clk) disable iff (settling) r1_valid && !r1_last |=> r1_valid && r1_last && r1_type == R1_DATA)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d R1_DATA second flit missing in the next cycle", d, l));

      a_r1_first_flit_fields: assert property (@(posedge clk) disable iff (settling) r1_valid && !r1_last |-> r1_hdr[46:31] == '0)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d first flit of R1_DATA carries a CRC field", d, l));

      // Init flits carry message number 0. The number of an idle flit is checked against the
      // sender's next new number with the message tracking below.
      a_r1_idle_init_seq: assert property (@(posedge clk) disable iff (settling) r1_valid && r1_type inside {R1_IDLE, R1_INIT} |->
          r1_last && (r1_type == R1_IDLE || r1_hdr[10:3] == '0))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 1 init flit with a message number or idle or init flit without last (header %h)", d, l, $sampled(r1_hdr)));

      a_r2_idle_init_seq: assert property (@(posedge clk) disable iff (settling) r2_valid && r2_type == R2_INIT |-> r2_hdr[10:3] == '0)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 2 init flit with a message number (header %h)", d, l, $sampled(r2_hdr)));

      // The held bit is meaningful only beside an ack, and beat 0 of a data message carries dref there.
      a_held_with_ack: assert property (@(posedge clk) disable iff (settling) (r1_valid && r1_last && r1_hdr[30] |-> r1_hdr[12]) and (r2_valid && r2_hdr[30] |-> r2_hdr[12]))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d sends held without ackv (region 1 %0d header %h, region 2 %0d header %h)", d, l,
                                        $sampled(r1_valid), $sampled(r1_hdr), $sampled(r2_valid), $sampled(r2_hdr)));

      // check bits and CRC
      a_r1_ecc: assert property (@(posedge clk) disable iff (settling) r1_valid |-> r1_ecc == ecc_of(r1_data))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 1 check bits %h, expected %h", d, l, $sampled(r1_ecc), ecc_of($sampled(r1_data))));

      a_r1_crc: assert property (@(posedge clk) disable iff (settling) !r1_crc_bad)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 1 message CRC does not match, computed %h", d, l, r1_crc_seen));

      a_r2_crc: assert property (@(posedge clk) disable iff (settling) !r2_crc_bad)
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 2 message CRC does not match, computed %h", d, l, r2_crc_seen));

      // identity: init flits name their own die, messages name their sender
      a_r1_init_die: assert property (@(posedge clk) disable iff (settling) r1_valid && r1_type == R1_INIT |-> r1_data[1:0] == 2'(d))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 1 init flit names die %0d", d, l, $sampled(r1_data[1:0])));

      a_r2_init_die: assert property (@(posedge clk) disable iff (settling) r2_valid && r2_type == R2_INIT |-> r2_data[1:0] == 2'(d))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 2 init flit names die %0d", d, l, $sampled(r2_data[1:0])));

      a_r1_rtag_die: assert property (@(posedge clk) disable iff (settling) r1_valid && r1_type inside {R1_BCAST, R1_CO} |-> r1_data[9:8] == 2'(d))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d broadcast or cast-out with requester die %0d", d, l, $sampled(r1_data[9:8])));

      a_r2_src_die: assert property (@(posedge clk) disable iff (settling) r2_valid && r2_type inside {[3'd1:R2_QUERY]} |-> r2_data[27:26] == 2'(d))
      else tb_fail("sys_chk", $sformatf("die %0d link %0d region 2 message with source die %0d", d, l, $sampled(r2_data[27:26])));

      // a cast-out goes to the home of its line only
      a_castout_home: assert property (@(posedge clk) disable iff (settling) r1_valid && r1_type == R1_CO |->
                                       bl2_sys_model::home_of(r1_data[66:25]) == PEER)
      else tb_fail("sys_chk", $sformatf("die %0d sends a cast-out of %s to die %0d, which is not its home", d,
                                        bl2_ref_model::lname($sampled(r1_data[66:25])), PEER));
    end
  end

  // FABRIC MESSAGES
  // A message is taken once, at its first send: it is new when its number is the next one
  // of its link, region and direction, and a resend otherwise. A link's init flits restart
  // its numbering. Requests are keyed by requester tag and sequence number.
  localparam int SNP_CRD = 24;
  localparam logic [2:0] R2_PRESP = 3'd1;
  localparam logic [2:0] R2_CRESP = 3'd2;
  localparam logic [2:0] R2_FRESP = 3'd3;
  localparam logic [2:0] R2_DTAG  = 3'd4;

  typedef struct {
    logic [3:0]  code;
    logic [17:0] key;
    logic [7:0]  adr;
    logic        poison;
  } data_tag_t;

  int        next_mseq[DIES*LINKS][2];
  logic [255:0] first_beat[DIES*LINKS];
  logic [18:0] first_dref[DIES*LINKS];   // the data tag that beat 0 names
  data_tag_t data_tags[DIES*LINKS][$];
  line_t     request_line[int];        // broadcast key to line
  line_t     castout_line[int];        // cast-out key to line
  bit        request_sent[int];        // (key, target die)
  bit        request_answered[int];
  bit        request_credited[int];
  bit        abort_ahead[int];           // (key, target die) answered by a final response first
  bit        abort_sent[int];            // (key, target die) got a combined response ABORT
  bit        abort_ended[int];           // (key, target die) answered that ABORT with a final response
  bit        castout_sent[int];
  bit        castout_credited[int];
  int        castout_answer[line_t];     // home's last answer to a cast-out of the line
  logic [7:0] last_presp[line_t][DIES];  // code and flags of each die's last partial response
  int        owed[DIES][4][SLICES];     // credits in use, requester die by target die and slice
  int unsigned n_messages;
  int unsigned n_data_checked;
  bit        trace = $test$plusargs("trace_fabric");

  // Link layer: an idle flit names the number that the sender's next new message will take.
  int unsigned n_idle_checked;
  int unsigned n_idle_wrong;

  function automatic void idle_number(int d, int l, int region, int seen, int expected);
    n_idle_checked++;
    if (seen == expected) return;
    n_idle_wrong++;
    if (n_idle_wrong <= 10)
      tb_fail("sys_chk", $sformatf("die %0d link %0d region %0d idle flit carries message number %0d, the next new message is %0d",
                                   d, l, region, seen, expected));
  endfunction

  // FABRIC ATTEMPTS
  // A broadcast reaches every enabled die on its own link, so one attempt is counted at the
  // first link that carries its requester tag and sequence number.
  longint cycle;
  longint attempt_seen[int];

  always @(posedge clk) cycle++;

  function automatic void note_attempt(int d, logic [17:0] key, line_t line);
    if (attempt_seen.exists(int'(key)) && cycle - attempt_seen[int'(key)] < 4096) return;
    attempt_seen[int'(key)] = cycle;
    bl2_sys_model::fabric_attempt(d, line);
  endfunction

  function automatic int keyed(logic [17:0] key, int die);
    return int'(key) * 4 + die;
  endfunction

  function automatic void take_credit(int d, int e, int slice, string what);
    owed[d][e][slice]++;
    if (owed[d][e][slice] > SNP_CRD)
      tb_fail("sys_chk", $sformatf("die %0d sends a %s to die %0d slice %0d with %0d snoop credits in use, more than %0d",
                                   d, what, e, slice, owed[d][e][slice], SNP_CRD));
  endfunction

  // A link taken down by a cleared enable keeps its credits owed until its next link init, so
  // a test that leaves a link disabled stops counting them at the end.
  function automatic void release_credits(int d, int e);
    for (int s = 0; s < SLICES; s++) owed[d][e][s] = 0;
  endfunction

  // Link init restores every credit, so a final response that arrives after it returns none.
  function automatic void return_credit(int d, int e, int slice);
    if (owed[d][e][slice] > 0) owed[d][e][slice]--;
  endfunction

  function automatic void region1_message(int f, int d, int e, logic [2:0] kind, logic [255:0] payload);
    logic [17:0] key = payload[17:0];
    line_t line = payload[66:25];
    int slice = int'(payload[7:6]);
    n_messages++;
    if (trace)
      $display("%0t fabric: die %0d to %0d region 1 type %0d tag %h cmd %0d flags %b %s", $time, d, e, kind, key,
               payload[20:18], payload[24:21], bl2_ref_model::lname(line));
    case (kind)
      R1_BCAST: begin
        // a tracker's sequence number wraps, so a key may come back
        if (abort_ahead.exists(keyed(key, e))) begin
          abort_ahead.delete(keyed(key, e));
          bl2_sys_model::abort_dropped(e, request_line[int'(key)]);
        end
        request_line[int'(key)] = line;
        request_sent[keyed(key, e)] = 1;
        request_answered.delete(keyed(key, e));
        request_credited.delete(keyed(key, e));
        abort_sent.delete(keyed(key, e));
        abort_ended.delete(keyed(key, e));
        take_credit(d, e, slice, "broadcast");
        note_attempt(d, key, line);
      end
      R1_CO: begin
        // inclusion: a line leaves a die only after its cores gave up their copies
        for (int c = 0; c < CORES; c++)
          if (bl2_sys_model::hold_of(d * CORES + c, line) != HOLD_NONE)
            tb_fail("sys_chk", $sformatf("die %0d casts out %s while %s still holds it in state %0d", d,
                                         bl2_ref_model::lname(line), bl2_sys_model::who(d * CORES + c),
                                         bl2_sys_model::hold_of(d * CORES + c, line)));
        castout_line[int'(key)] = line;
        castout_answer.delete(line);
        castout_sent[keyed(key, e)] = 1;
        castout_credited.delete(keyed(key, e));
        take_credit(d, e, slice, "cast-out");
      end
      R1_DATA: begin
        data_tag_t tag;
        ldata_t data = {payload, first_beat[f]};
        bit known;
        if (data_tags[f].size() == 0) begin
          tb_fail("sys_chk", $sformatf("die %0d sends a data message to die %0d with no data tag before it", d, e));
          return;
        end
        tag = data_tags[f].pop_front();
        if (first_dref[f] != {tag.code[0], tag.key})
          tb_fail("sys_chk", $sformatf("die %0d data message to die %0d names tag %h (code %0d), but its tag is %h (code %0d)",
                                       d, e, first_dref[f][17:0], first_dref[f][18], tag.key, tag.code));
        if (tag.code == 4'd0) begin
          known = request_line.exists(int'(tag.key)) && tag.key[9:8] == 2'(e);
          if (known) line = request_line[int'(tag.key)];
        end else begin
          known = castout_line.exists(int'(tag.key)) && tag.key[9:8] == 2'(d);
          if (known) line = castout_line[int'(tag.key)];
        end
        if (!known) begin
          tb_fail("sys_chk", $sformatf("die %0d sends data to die %0d under a data tag (code %0d, tag %h) that names no request or cast-out",
                                       d, e, tag.code, tag.key));
          return;
        end
        if (tag.adr != line[7:0])
          tb_fail("sys_chk", $sformatf("die %0d data tag for %s quotes address bits %h", d, bl2_ref_model::lname(line), tag.adr));
        // Data leaves a die only when no core anywhere can still store to the line, so it
        // must be the newest value of the line's store order.
        if (!tag.poison) begin
          n_data_checked++;
          if (!bl2_ref_model::read_ok(line, data, bl2_ref_model::commits_of(line)))
            tb_fail("sys_chk", $sformatf("die %0d sends %s to die %0d with a value that is not its newest\n  sent     %h\n  expected %h",
                                         d, bl2_ref_model::lname(line), e, data, bl2_ref_model::get(line).value));
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void region2_message(int d, int e, int f, logic [2:0] kind, logic [63:0] payload);
    logic [17:0] key = payload[17:0];
    int owner = int'(payload[9:8]);
    int slice = int'(payload[7:6]);
    logic [7:0] adr = payload[25:18];
    logic [3:0] code = payload[31:28];
    logic [3:0] flags = payload[35:32];
    n_messages++;
    if (trace)
      $display("%0t fabric: die %0d to %0d region 2 type %0d tag %h adr %h src %0d code %0d flags %b dsrc %0d ddie %0d",
               $time, d, e, kind, key, adr, payload[27:26], code, flags, payload[37:36], payload[39:38]);
    case (kind)
      R2_PRESP: begin
        if (owner != e || !request_sent.exists(keyed(key, d))) begin
          tb_fail("sys_chk", $sformatf("die %0d sends a partial response (tag %h) to die %0d for no broadcast it received", d, key, e));
          return;
        end
        if (adr != request_line[int'(key)][7:0])
          tb_fail("sys_chk", $sformatf("die %0d partial response for %s quotes address bits %h", d,
                                       bl2_ref_model::lname(request_line[int'(key)]), adr));
        if (request_answered.exists(keyed(key, d)))
          tb_fail("sys_chk", $sformatf("die %0d answers broadcast %h of die %0d twice", d, key, e));
        // a final response ahead of the partial response answered the ABORT of a snoop not yet
        // tracked, and ended that attempt at this die
        if (request_credited.exists(keyed(key, d)) || abort_ended.exists(keyed(key, d))) begin
          abort_ahead.delete(keyed(key, d));
          bl2_sys_model::snoop_after_abort(d, e, request_line[int'(key)], "partial response");
        end
        request_answered[keyed(key, d)] = 1;
        last_presp[request_line[int'(key)]][d] = {code, flags};
        if (flags[3] && !request_credited.exists(keyed(key, d))) begin
          request_credited[keyed(key, d)] = 1;
          return_credit(e, d, slice);
        end
      end
      R2_CRESP: begin
        if (owner != d || !request_sent.exists(keyed(key, e)))
          tb_fail("sys_chk", $sformatf("die %0d sends a combined response (tag %h) to die %0d for no broadcast of its own to that die", d, key, e));
        else if (code == 4'd8) abort_sent[keyed(key, e)] = 1;
      end
      R2_QUERY: begin
        if (owner == e && abort_ended.exists(keyed(key, d)) && request_line.exists(int'(key)))
          bl2_sys_model::snoop_after_abort(d, e, request_line[int'(key)], "query");
      end
      R2_FRESP: begin
        if (owner != e) begin
          tb_fail("sys_chk", $sformatf("die %0d sends a final response (tag %h) to die %0d that names die %0d", d, key, e, owner));
        end else if (code inside {4'd1, 4'd2, 4'd3}) begin
          if (!castout_sent.exists(keyed(key, d)))
            tb_fail("sys_chk", $sformatf("die %0d answers a cast-out (tag %h) that die %0d never sent it", d, key, e));
          else if (!castout_credited.exists(keyed(key, d))) begin
            castout_credited[keyed(key, d)] = 1;
            return_credit(e, d, slice);
            if (castout_line.exists(int'(key))) castout_answer[castout_line[int'(key)]] = int'(code);
          end
        end else if (!request_sent.exists(keyed(key, d))) begin
          tb_fail("sys_chk", $sformatf("die %0d sends a final response (tag %h) to die %0d for no broadcast it received", d, key, e));
        end else if (!request_credited.exists(keyed(key, d))) begin
          if (abort_sent.exists(keyed(key, d))) abort_ended[keyed(key, d)] = 1;
          request_credited[keyed(key, d)] = 1;
          return_credit(e, d, slice);
          if (!request_answered.exists(keyed(key, d))) begin
            abort_ahead[keyed(key, d)] = 1;
            bl2_sys_model::abort_ahead(d, request_line[int'(key)]);
          end
        end
      end
      R2_DTAG: begin
        data_tag_t tag;
        if (code == 4'd0 && owner == e && abort_ended.exists(keyed(key, d))) begin
          abort_ahead.delete(keyed(key, d));
          bl2_sys_model::snoop_after_abort(d, e, request_line[int'(key)], "data tag");
        end
        tag.code = code;
        tag.key = key;
        tag.adr = adr;
        tag.poison = payload[40];
        data_tags[f].push_back(tag);
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    for (int f = 0; f < DIES * LINKS; f++) begin
      int d;
      int e;
      logic [46:0] hdr;
      d = f / LINKS;
      e = (d + f % LINKS + 1) % 4;
      if (e >= DIES || !rst_n[d]) continue;

      if (lnk_tx_r1_valid[f] === 1'b1) begin
        hdr = lnk_tx_r1_hdr[f*47 +: 47];
        if (hdr[2:0] == R1_INIT) begin
          next_mseq[f][0] = 0;
          for (int s = 0; s < SLICES; s++) owed[d][e][s] = 0;
        end else if (hdr[2:0] == R1_IDLE) begin
          idle_number(d, f % LINKS, 1, int'(hdr[10:3]), next_mseq[f][0]);
        end else begin
          if (!hdr[11]) begin
            first_beat[f] = lnk_tx_r1_data[f*256 +: 256];
            first_dref[f] = hdr[30:12];
          end else if (int'(hdr[10:3]) == next_mseq[f][0]) begin
            next_mseq[f][0] = (next_mseq[f][0] + 1) % 256;
            region1_message(f, d, e, hdr[2:0], lnk_tx_r1_data[f*256 +: 256]);
          end
        end
      end

      if (lnk_tx_r2_valid[f] === 1'b1) begin
        hdr = lnk_tx_r2_hdr[f*47 +: 47];
        if (hdr[2:0] == R2_INIT) begin
          next_mseq[f][1] = 0;
        end else if (hdr[2:0] == R2_IDLE) begin
          idle_number(d, f % LINKS, 2, int'(hdr[10:3]), next_mseq[f][1]);
        end else if (int'(hdr[10:3]) == next_mseq[f][1]) begin
          next_mseq[f][1] = (next_mseq[f][1] + 1) % 256;
          region2_message(d, e, f, hdr[2:0], lnk_tx_r2_data[f*64 +: 64]);
        end
      end
    end
  end

  // At the end of a test every data tag has its data and every snoop credit
  // has come back.
  function automatic int credits_in_use();
    int total = 0;
    for (int d = 0; d < DIES; d++)
      for (int e = 0; e < DIES; e++)
        for (int s = 0; s < SLICES; s++) total += owed[d][e][s];
    return total;
  endfunction

  function automatic void final_report();
    for (int f = 0; f < DIES * LINKS; f++)
      if (data_tags[f].size() != 0)
        tb_fail("sys_chk", $sformatf("die %0d link %0d sent %0d data tags with no data message", f / LINKS, f % LINKS,
                                     data_tags[f].size()));
    for (int d = 0; d < DIES; d++)
      for (int e = 0; e < DIES; e++)
        for (int s = 0; s < SLICES; s++)
          if (owed[d][e][s] != 0)
            tb_fail("sys_chk", $sformatf("die %0d still uses %0d snoop credits of die %0d slice %0d at the end",
                                         d, owed[d][e][s], e, s));
    foreach (abort_ahead[k]) bl2_sys_model::abort_dropped(k % 4, request_line[k / 4]);
    bl2_sys_model::abort_report();
    $display("sys_chk: %0d fabric messages, %0d data messages checked against the store order, %0d idle numbers checked (%0d wrong)",
             n_messages, n_data_checked, n_idle_checked, n_idle_wrong);
  endfunction

  // MEMORY AT THE HOME ONLY
  for (genvar d = 0; d < DIES; d++) begin : g_mem
    wire        settling = !rst_n[d] && !reset_seen[d];
    wire [41:0] read_line = m_axi_araddr[d*48+6 +: 42];
    wire [41:0] write_line = m_axi_awaddr[d*48+6 +: 42];

    a_read_home: assert property (@(posedge clk) disable iff (settling) m_axi_arvalid[d] |-> bl2_sys_model::home_of(read_line) == d)
    else tb_fail("sys_chk", $sformatf("die %0d reads %s from its memory, whose home is die %0d", d,
                                      bl2_ref_model::lname($sampled(read_line)), bl2_sys_model::home_of($sampled(read_line))));

    a_write_home: assert property (@(posedge clk) disable iff (settling) m_axi_awvalid[d] |-> bl2_sys_model::home_of(write_line) == d)
    else tb_fail("sys_chk", $sformatf("die %0d writes %s to its memory, whose home is die %0d", d,
                                      bl2_ref_model::lname($sampled(write_line)), bl2_sys_model::home_of($sampled(write_line))));

    always @(posedge clk) begin
      if (rst_n[d]) begin
        if (m_axi_arvalid[d] && m_axi_arready[d]) bl2_sys_model::mem_read(d, read_line);
        if (m_axi_awvalid[d] && m_axi_awready[d]) bl2_sys_model::mem_write_addr(d, write_line);
        if (m_axi_wvalid[d] && m_axi_wready[d])
          bl2_sys_model::mem_write_beat(d, m_axi_wdata[d*256 +: 256], m_axi_wuser[d]);
      end
    end
  end

  // OWNERSHIP ACROSS DIES
  // Port events of a cycle are applied in this order: requests, XIs taken, acknowledgments,
  // then responses, so that a grant meets the copies as they are after this cycle's XIs.
  logic [SYS_CORES-1:0] grant_conflict = '0;
  logic [SYS_CORES-1:0] stray_response = '0;
  logic [SYS_CORES-1:0] stray_ack = '0;

  always @(posedge clk) begin
    logic [SYS_CORES-1:0] conflict;
    logic [SYS_CORES-1:0] stray;
    logic [SYS_CORES-1:0] bad_ack;
    conflict = '0;
    stray = '0;
    bad_ack = '0;
    for (int g = 0; g < SYS_CORES; g++) begin
      if (!rst_n[g / CORES]) continue;
      if (core_req_valid[g] && core_req_ready[g])
        bl2_sys_model::request(g, int'(core_req_tag[g*6 +: 6]), core_req_cmd[g*4 +: 4], core_req_addr[g*48+6 +: 42]);
    end
    for (int g = 0; g < SYS_CORES; g++) begin
      if (!rst_n[g / CORES]) continue;
      if (core_xi_valid[g] && core_xi_ready[g])
        bl2_sys_model::xi_taken(g, int'(core_xi_id[g*6 +: 6]), core_xi_kind[g], core_xi_line[g*42 +: 42]);
      if (core_xia_valid[g] && !bl2_sys_model::xi_ack(g, int'(core_xia_id[g*6 +: 6]))) bad_ack[g] = 1'b1;
    end
    for (int g = 0; g < SYS_CORES; g++) begin
      logic [2:0] status;
      if (!rst_n[g / CORES]) continue;
      status = core_rsp_status[g*3 +: 3];
      if (core_rsp_valid[g] && core_rsp_ready[g] && core_rsp_beat[g] == two_beats(status)) begin
        bit known;
        int other;
        other = bl2_sys_model::response(g, int'(core_rsp_tag[g*6 +: 6]), status, known);
        if (!known) stray[g] = 1'b1;
        if (other >= 0) begin
          conflict[g] = 1'b1;
          $display("sys_chk: %s granted %s while %s holds it in state %0d", bl2_sys_model::who(g),
                   status_name(status), bl2_sys_model::who(other),
                   bl2_sys_model::hold_of(other, bl2_sys_model::request_line(g, int'(core_rsp_tag[g*6 +: 6]))));
        end
      end
    end
    grant_conflict <= conflict;
    stray_response <= stray;
    stray_ack <= bad_ack;
  end

  for (genvar g = 0; g < SYS_CORES; g++) begin : g_core
    a_single_owner: assert property (@(posedge clk) !grant_conflict[g])
    else tb_fail("sys_chk", $sformatf("%s took a grant that conflicts with a copy on some die", bl2_sys_model::who(g)));

    a_known_response: assert property (@(posedge clk) !stray_response[g])
    else tb_fail("sys_chk", $sformatf("%s got a response for no request", bl2_sys_model::who(g)));

    a_known_ack: assert property (@(posedge clk) !stray_ack[g])
    else tb_fail("sys_chk", $sformatf("%s acknowledged an XI it never took", bl2_sys_model::who(g)));
  end

endmodule
