module bl2_core_bfm #(
    parameter int CORE_ID = 0,
    parameter int SLICES = 4,
    parameter int FETCH_CREDITS = 2,
    parameter int STORE_CREDITS = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         req_valid,
    input  logic         req_ready,
    output logic [3:0]   req_cmd,
    output logic [5:0]   req_tag,
    output logic [47:0]  req_addr,
    output logic [31:0]  req_mask,
    output logic [255:0] req_data,
    input  logic [SLICES-1:0] crd_fetch,
    input  logic [SLICES-1:0] crd_store,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  logic [5:0]   rsp_tag,
    input  logic [2:0]   rsp_status,
    input  logic         rsp_beat,
    input  logic [255:0] rsp_data,
    input  logic         xi_valid,
    output logic         xi_ready,
    input  logic [5:0]   xi_id,
    input  logic         xi_kind,
    input  logic [41:0]  xi_line,
    output logic         xia_valid,
    output logic [5:0]   xia_id,
    output logic         progress
);

  import bl2_tb_pkg::*;

  localparam int TAGS = 64;
  localparam int SLICE_W = SLICES > 1 ? $clog2(SLICES) : 1;

  // KNOBS
  int          rsp_ready_pct = 100;
  int          xi_ready_pct = 100;
  int          req_valid_pct = 100;
  int          xi_ack_delay = 1;
  int          xi_ack_jitter = 0;
  bit          hold_rsp = 0;
  bit          hold_xi = 0;
  bit          hold_ack = 0;
  int          max_outstanding = TAGS;
  logic [47:0] illegal_addr = 48'hffff_ffff_ffc0;
  logic [47:0] reserved_addr = 48'h0;

  // RANDOM TRAFFIC
  line_t       pool[$];
  int          rand_left = 0;
  int          rand_issue_pct = 50;
  int          rand_illegal_pct = 0;
  int          rand_spurious_ack_pct = 0;   // per mille of cycles
  int          rand_max_queued = 4;
  int unsigned rng = 1;
  int          stray_ack = -1;
  bit          verbose = 0;

  // STATE
  longint      cycle;
  core_op_t    sendq[$];
  core_op_t    outst[TAGS];
  bit          tag_busy[TAGS];
  core_op_t    done_ops[int];
  int          next_id = 1;
  int          fetch_credit[SLICES];
  int          store_credit[SLICES];
  int          hold[line_t];
  ldata_t      copy[line_t];
  ldata_t      sent_copy[line_t];       // copy with only the stores already sent
  int          stores_open[line_t];     // stores performed and not yet answered
  int          fetch_open[line_t];      // fetch-class requests queued or outstanding
  int          illegal_open[line_t];    // illegal stores queued or outstanding

  // fetch sent with the tag of an outstanding fetch, answered apart from it
  bit          reuse_busy;
  core_op_t    reuse_op;

  // current request on the port
  bit          cur_valid;
  core_op_t    cur;

  // response in progress
  bit          beat1_due;
  int          beat1_tag;
  beat_t       beat0_data;

  // XIs accepted and not yet acknowledged
  typedef struct {
    int     id;
    line_t  line;
    logic   kind;
    longint t_ready;
    longint t_accept;
    int     held;
    ldata_t held_data;
  } xi_rec_t;
  xi_rec_t     ackq[$];
  bit          xi_busy[64];

  // STATISTICS
  int unsigned n_sent;
  int unsigned n_done;
  int unsigned n_xi;
  int unsigned n_acks;
  int unsigned n_errors_seen;
  int          xi_seen[line_t];

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = seed_mix(seed, 100 + CORE_ID);
    verbose = $test$plusargs("verbose");
  end

  function automatic int unsigned rnd(int unsigned range);
    return range == 0 ? 0 : xorshift(rng) % range;
  endfunction

  // The slice, and so the credit, follows the address actually sent, which differs from
  // the line for requests with an illegal address.
  function automatic int slice_of(logic [47:0] addr);
    return SLICES > 1 ? int'(addr[6 +: SLICE_W]) : 0;
  endfunction

  function automatic string who();
    return $sformatf("core %0d", CORE_ID);
  endfunction

  // TASK INTERFACE
  // post() performs the request in the private cache at once, as a store-through core
  // does, and queues it for the port. The returned id is used to wait for its answer.
  function automatic int post(logic [3:0] cmd, line_t line, logic half = 1'b0, bmask_t mask = '0,
                              beat_t data = '0, int ill = ILL_NONE);
    core_op_t op;
    op = '{default: '0};
    op.id = next_id++;
    op.cmd = cmd;
    op.line = line;
    op.half = half;
    op.mask = mask;
    op.data = data;
    op.ill = ill;
    op.addr = {line, half, 5'b0};
    op.t_queued = cycle;
    op.legal = 1'b1;
    case (ill)
      ILL_RANGE: op.addr = {illegal_addr[47:6], half, 5'b0};
      ILL_RSV:   op.addr = {reserved_addr[47:6], half, 5'b0};
      default:   ;
    endcase
    if (cmd == CMD_STORE && ill == ILL_NONE) begin
      op.legal = bl2_ref_model::store_legal(CORE_ID, line);
      if (op.legal) begin
        stores_open[line] = stores_open.exists(line) ? stores_open[line] + 1 : 1;
        if (copy.exists(line)) copy[line] = merge_half(copy[line], half, mask, data);
      end else begin
        op.ill = ILL_OWNER;
      end
    end
    if (op.ill == ILL_OWNER)
      illegal_open[line] = illegal_open.exists(line) ? illegal_open[line] + 1 : 1;
    if (ill == ILL_NONE && cmd == CMD_UNTOUCH) begin
      bl2_ref_model::untouch_sent(CORE_ID, line);
      hold.delete(line);
      copy.delete(line);
      sent_copy.delete(line);
    end
    if (ill == ILL_NONE && cmd == CMD_DEMOTE) begin
      bl2_ref_model::demote_sent(CORE_ID, line);
      if (hold.exists(line) && hold[line] == HOLD_EX) hold[line] = HOLD_RO;
    end
    if (ill == ILL_NONE && is_fetch_class(cmd))
      fetch_open[line] = fetch_open.exists(line) ? fetch_open[line] + 1 : 1;
    sendq.push_back(op);
    return op.id;
  endfunction

  task automatic wait_op(int id, output core_op_t result);
    while (!done_ops.exists(id)) @(posedge clk);
    result = done_ops[id];
    done_ops.delete(id);
  endtask

  task automatic do_op(logic [3:0] cmd, line_t line, output logic [2:0] status, output ldata_t data,
                       input logic half = 1'b0, input bmask_t mask = '0, input beat_t wdata = '0,
                       input int ill = ILL_NONE);
    core_op_t result;
    wait_op(post(cmd, line, half, mask, wdata, ill), result);
    status = result.status;
    data = result.rdata;
  endtask

  task automatic fetch_ro(line_t line, output logic [2:0] status, output ldata_t data);
    do_op(CMD_FETCH_RO, line, status, data);
  endtask

  task automatic fetch_ex(line_t line, output logic [2:0] status, output ldata_t data);
    do_op(CMD_FETCH_EX, line, status, data);
  endtask

  task automatic fetch_cex(line_t line, output logic [2:0] status, output ldata_t data);
    do_op(CMD_FETCH_CEX, line, status, data);
  endtask

  task automatic prefetch(line_t line, output logic [2:0] status);
    ldata_t unused;
    do_op(CMD_PREFETCH, line, status, unused);
  endtask

  task automatic store(line_t line, logic half, bmask_t mask, beat_t data, output logic [2:0] status);
    ldata_t unused;
    do_op(CMD_STORE, line, status, unused, half, mask, data);
  endtask

  task automatic demote(line_t line, output logic [2:0] status);
    ldata_t unused;
    do_op(CMD_DEMOTE, line, status, unused);
  endtask

  task automatic untouch(line_t line, output logic [2:0] status);
    ldata_t unused;
    do_op(CMD_UNTOUCH, line, status, unused);
  endtask

  function automatic bit idle();
    int busy = 0;
    foreach (tag_busy[t]) busy += tag_busy[t];
    return sendq.size() == 0 && !cur_valid && busy == 0 && !reuse_busy && ackq.size() == 0 && rand_left == 0;
  endfunction

  function automatic int outstanding();
    int busy = 0;
    foreach (tag_busy[t]) busy += tag_busy[t];
    return busy + reuse_busy + sendq.size() + cur_valid;
  endfunction

  // The oldest outstanding fetch lends its tag to an ILL_TAG request.
  function automatic int reuse_target_tag();
    int tag = -1;
    for (int t = 0; t < TAGS; t++)
      if (tag_busy[t] && is_fetch_class(outst[t].cmd) && (tag < 0 || outst[t].t_sent < outst[tag].t_sent)) tag = t;
    return tag;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  function automatic int hold_state(line_t line);
    return hold.exists(line) ? hold[line] : HOLD_NONE;
  endfunction

  function automatic ldata_t copy_of(line_t line);
    return copy.exists(line) ? copy[line] : '0;
  endfunction

  function automatic void set_pool(line_t lines[$]);
    pool = lines;
  endfunction

  // Every copy still held at the end must match the L2 value, and every credit must
  // have come back.
  function automatic void check_copies();
    foreach (hold[line])
      if (hold[line] != HOLD_NONE) bl2_ref_model::check_copy(CORE_ID, line, copy[line]);
    for (int s = 0; s < SLICES; s++)
      if (fetch_credit[s] != FETCH_CREDITS || store_credit[s] != STORE_CREDITS)
        tb_fail(who(), $sformatf("slice %0d holds %0d fetch and %0d store credits at the end, expected %0d and %0d",
                                 s, fetch_credit[s], store_credit[s], FETCH_CREDITS, STORE_CREDITS));
  endfunction

  // CALLS FROM THE TEST DISPATCH
  function automatic void post_id(logic [3:0] cmd, line_t line, logic half, bmask_t mask, beat_t data,
                                  int ill, output int id);
    id = post(cmd, line, half, mask, data, ill);
  endfunction

  function automatic void take_done(int id, output bit done, output core_op_t result);
    done = done_ops.exists(id);
    if (done) begin
      result = done_ops[id];
      done_ops.delete(id);
    end
  endfunction

  function automatic void dump_state();
    for (int t = 0; t < TAGS; t++)
      if (tag_busy[t])
        $display("  core %0d tag %0d %s %s sent at %0d, first beat %0d", CORE_ID, t, cmd_name(outst[t].cmd),
                 bl2_ref_model::lname(outst[t].line), outst[t].t_sent, outst[t].t_first);
    foreach (sendq[i])
      $display("  core %0d queued %s %s", CORE_ID, cmd_name(sendq[i].cmd), bl2_ref_model::lname(sendq[i].line));
    if (reuse_busy)
      $display("  core %0d %s %s reusing tag %0d", CORE_ID, cmd_name(reuse_op.cmd), bl2_ref_model::lname(reuse_op.line), reuse_op.tag);
    if (cur_valid) $display("  core %0d presenting %s %s", CORE_ID, cmd_name(cur.cmd), bl2_ref_model::lname(cur.line));
    foreach (ackq[i])
      $display("  core %0d XI id %0d %s waiting for its acknowledgment", CORE_ID, ackq[i].id, bl2_ref_model::lname(ackq[i].line));
    for (int s = 0; s < SLICES; s++)
      if (fetch_credit[s] != FETCH_CREDITS || store_credit[s] != STORE_CREDITS)
        $display("  core %0d slice %0d credits fetch %0d store %0d", CORE_ID, s, fetch_credit[s], store_credit[s]);
  endfunction

  function automatic void xi_count(line_t line, output int count);
    count = xi_seen.exists(line) ? xi_seen[line] : 0;
  endfunction

  function automatic void is_idle(output bit value);
    value = idle();
  endfunction

  function automatic void set_knobs(int rsp_pct, int xi_pct, int ack_delay, int ack_jitter, int req_pct);
    rsp_ready_pct = rsp_pct;
    xi_ready_pct = xi_pct;
    xi_ack_delay = ack_delay;
    xi_ack_jitter = ack_jitter;
    req_valid_pct = req_pct;
  endfunction

  function automatic void set_holds(bit rsp, bit xi, bit ack);
    hold_rsp = rsp;
    hold_xi = xi;
    hold_ack = ack;
  endfunction

  function automatic void start_random(line_t lines[$], int count, int illegal_pct, int issue_pct);
    pool = lines;
    rand_left = count;
    rand_illegal_pct = illegal_pct;
    rand_issue_pct = issue_pct;
  endfunction

  function automatic void send_stray_ack(logic [5:0] id);
    stray_ack = id;
  endfunction

  function automatic void set_stray_rate(int per_mille);
    rand_spurious_ack_pct = per_mille;
  endfunction

  function automatic void set_illegal_addr(logic [47:0] addr);
    illegal_addr = addr;
  endfunction

  // RANDOM REQUEST CHOICE
  function automatic void random_step();
    line_t line;
    int h;
    int pick;
    if (pool.size() == 0) begin
      rand_left = 0;
      return;
    end
    line = pool[rnd(pool.size())];
    h = hold_state(line);
    pick = rnd(100);
    if (rnd(100) < rand_illegal_pct) begin
      random_illegal(line);
      rand_left--;
      return;
    end
    if (illegal_open.exists(line) && illegal_open[line] > 0) return;
    if (fetch_open.exists(line) && fetch_open[line] > 0) begin
      if (h == HOLD_EX && pick < 70) void'(post(CMD_STORE, line, 1'(rnd(2)), random_mask(), random_beat()));
      else return;
    end else if (h == HOLD_NONE) begin
      if (pick < 35) void'(post(CMD_FETCH_RO, line));
      else if (pick < 70) void'(post(CMD_FETCH_EX, line));
      else if (pick < 85) void'(post(CMD_FETCH_CEX, line));
      else void'(post(CMD_PREFETCH, line));
    end else if (h == HOLD_RO) begin
      if (pick < 35) void'(post(CMD_FETCH_EX, line));
      else if (pick < 70) void'(post(CMD_UNTOUCH, line));
      else if (pick < 80) void'(post(CMD_PREFETCH, line));
      else return;
    end else begin
      if (pick < 65) void'(post(CMD_STORE, line, 1'(rnd(2)), random_mask(), random_beat()));
      else if (pick < 80) void'(post(CMD_DEMOTE, line));
      else if (pick < 95) void'(post(CMD_UNTOUCH, line));
      else return;
    end
    rand_left--;
  endfunction

  // Illegal requests are chosen so that their answer does not depend on timing. A store
  // from a non-owner goes only to a line that another core holds exclusive and this core
  // is not fetching, so no race can make this core the owner before the store is seen.
  function automatic void random_illegal(line_t line);
    int kind = rnd(4);
    int owner;
    case (kind)
      0: void'(post(4'(7 + rnd(9)), line, 1'b0, '0, '0, ILL_CMD));
      1: void'(post(CMD_FETCH_RO, line, 1'b0, '0, '0, ILL_RANGE));
      2: begin
        if (hold_state(line) == HOLD_EX) void'(post(CMD_STORE, line, 1'(rnd(2)), '0, random_beat(), ILL_MASK));
        else void'(post(4'(7 + rnd(9)), line, 1'b0, '0, '0, ILL_CMD));
      end
      default: begin
        owner = bl2_ref_model::ex_owner(line);
        if (owner >= 0 && owner != CORE_ID && hold_state(line) == HOLD_NONE &&
            !(fetch_open.exists(line) && fetch_open[line] > 0))
          void'(post(CMD_STORE, line, 1'(rnd(2)), random_mask(), random_beat()));
        else
          void'(post(CMD_FETCH_EX, line, 1'b0, '0, '0, ILL_RANGE));
      end
    endcase
  endfunction

  function automatic bmask_t random_mask();
    bmask_t mask;
    case (rnd(4))
      0: mask = '1;
      1: mask = bmask_t'(1) << rnd(32);
      default: mask = {xorshift(rng)};
    endcase
    return mask == '0 ? bmask_t'(1) : mask;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int i = 0; i < 8; i++) value[i*32 +: 32] = xorshift(rng);
    return value;
  endfunction

  // STORES HELD AT AN XI
  // A core sends no new store to a line once it has accepted an invalidate or demote for it.
  // Legal stores to the line still queued are withdrawn and returned as aborted, and the copy
  // goes back to the stores already sent. A store already presented on the port stays, because
  // a request cannot be withdrawn once valid.
  function automatic void drop_stores(line_t line);
    bit dropped = 0;
    for (int i = sendq.size() - 1; i >= 0; i--) begin
      core_op_t op = sendq[i];
      if (op.cmd == CMD_STORE && op.ill == ILL_NONE && op.legal && op.line == line) begin
        sendq.delete(i);
        stores_open[line]--;
        op.aborted = 1;
        done_ops[op.id] = op;
        dropped = 1;
        if (verbose)
          $display("%0d: core %0d withdraws a queued store to %s at an XI", cycle, CORE_ID,
                   bl2_ref_model::lname(line));
      end
    end
    if (dropped && sent_copy.exists(line)) begin
      copy[line] = sent_copy[line];
      if (cur_valid && cur.cmd == CMD_STORE && cur.ill == ILL_NONE && cur.legal && cur.line == line)
        copy[line] = merge_half(copy[line], cur.half, cur.mask, cur.data);
    end
  endfunction

  // CHOICE OF THE NEXT REQUEST
  // Requests leave oldest first. A younger request may pass an older one that waits for
  // a credit of another slice or class, but never one to the same line.
  function automatic int pick_next();
    line_t blocked[$];
    int free_tag = -1;
    for (int t = 0; t < TAGS; t++)
      if (!tag_busy[t]) begin
        free_tag = t;
        break;
      end
    if (free_tag < 0 || outstanding() - sendq.size() - cur_valid >= max_outstanding) return -1;
    for (int i = 0; i < sendq.size(); i++) begin
      core_op_t op = sendq[i];
      int s = slice_of(op.addr);
      bit fetch = is_fetch_class(op.cmd);
      int credit = fetch ? fetch_credit[s] : store_credit[s];
      bit same_line = 0;
      foreach (blocked[j]) if (blocked[j] == op.line) same_line = 1;
      if (same_line) continue;
      if (op.ill == ILL_TAG && (reuse_busy || reuse_target_tag() < 0)) begin
        blocked.push_back(op.line);
        continue;
      end
      // an undefined command uses no credit, and a request sent without one waits until
      // its class has none left
      if (op.ill == ILL_CMD || (op.ill == ILL_CREDIT ? credit == 0 : credit > 0)) return i;
      blocked.push_back(op.line);
    end
    return -1;
  endfunction

  function automatic int first_free_tag();
    for (int t = 0; t < TAGS; t++) if (!tag_busy[t]) return t;
    return -1;
  endfunction

  // COMPLETION
  function automatic void finish_op(core_op_t op);
    op.t_done = cycle;
    n_done++;
    if (!bl2_ref_model::status_ok(op.cmd, op.ill, op.legal, op.line, op.status))
      tb_fail(who(), $sformatf("%s %s tag %0d answered %s, not allowed by the specification (illegal kind %0d)",
                               cmd_name(op.cmd), bl2_ref_model::lname(op.line), op.tag,
                               status_name(op.status), op.ill));
    if (op.status == ST_ERROR) n_errors_seen++;
    if (verbose)
      $display("%0d: core %0d tag %0d %s %s -> %s", cycle, CORE_ID, op.tag, cmd_name(op.cmd),
               bl2_ref_model::lname(op.line), status_name(op.status));

    if (op.ill == ILL_NONE && (op.status == ST_GRANT_RO || op.status == ST_GRANT_EX)) begin
      bl2_ref_model::check_read($sformatf("%s %s", who(), cmd_name(op.cmd)), op.line, op.rdata,
                                bl2_ref_model::commits_of(op.line));
      bl2_ref_model::grant_installed(CORE_ID, op.line, op.status == ST_GRANT_EX);
      hold[op.line] = op.status == ST_GRANT_EX ? HOLD_EX : HOLD_RO;
      copy[op.line] = op.rdata;
      sent_copy[op.line] = op.rdata;
    end

    if (op.cmd == CMD_STORE && op.ill == ILL_NONE && op.legal) begin
      if (op.status == ST_DONE) bl2_ref_model::store_answered(CORE_ID, op.tag, op.line);
      stores_open[op.line]--;
    end
    if (op.ill == ILL_OWNER) illegal_open[op.line]--;
    if (op.ill == ILL_NONE && is_fetch_class(op.cmd)) fetch_open[op.line]--;
    done_ops[op.id] = op;
  endfunction

  // BLOCK RESET
  // Everything in flight is dropped. Waiting tasks get their request back as aborted.
  function automatic void drop_all();
    while (sendq.size() > 0) begin
      core_op_t op = sendq.pop_front();
      op.aborted = 1;
      done_ops[op.id] = op;
    end
    if (cur_valid) begin
      cur.aborted = 1;
      done_ops[cur.id] = cur;
    end
    for (int t = 0; t < TAGS; t++)
      if (tag_busy[t]) begin
        outst[t].aborted = 1;
        done_ops[outst[t].id] = outst[t];
        tag_busy[t] = 0;
      end
    if (reuse_busy) begin
      reuse_op.aborted = 1;
      done_ops[reuse_op.id] = reuse_op;
    end
    reuse_busy = 0;
    cur_valid = 0;
    beat1_due = 0;
    ackq.delete();
    foreach (xi_busy[i]) xi_busy[i] = 0;
    hold.delete();
    copy.delete();
    sent_copy.delete();
    stores_open.delete();
    fetch_open.delete();
    illegal_open.delete();
    rand_left = 0;
    for (int s = 0; s < SLICES; s++) begin
      fetch_credit[s] = FETCH_CREDITS;
      store_credit[s] = STORE_CREDITS;
    end
  endfunction

  // PORT PROCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      req_valid <= 1'b0;
      rsp_ready <= 1'b0;
      xi_ready <= 1'b0;
      xia_valid <= 1'b0;
      xia_id <= '0;
      progress <= 1'b0;
    end else begin
      automatic bit moved = 0;
      cycle++;

      // credit returns
      for (int s = 0; s < SLICES; s++) begin
        if (crd_fetch[s]) fetch_credit[s]++;
        if (crd_store[s]) store_credit[s]++;
        if (fetch_credit[s] > FETCH_CREDITS)
          tb_fail(who(), $sformatf("fetch credit of slice %0d returned beyond %0d", s, FETCH_CREDITS));
        if (store_credit[s] > STORE_CREDITS)
          tb_fail(who(), $sformatf("store credit of slice %0d returned beyond %0d", s, STORE_CREDITS));
      end

      // request handshake
      if (cur_valid && req_ready) begin
        moved = 1;
        cur.t_sent = cycle;
        n_sent++;
        if (cur.cmd == CMD_STORE && cur.ill == ILL_NONE && cur.legal) begin
          bl2_ref_model::store_sent(CORE_ID, cur.tag, cur.line, cur.half, cur.mask, cur.data);
          if (sent_copy.exists(cur.line))
            sent_copy[cur.line] = merge_half(sent_copy[cur.line], cur.half, cur.mask, cur.data);
        end
        if (cur.ill == ILL_TAG) begin
          reuse_op = cur;
          reuse_busy = 1;
        end else begin
          outst[cur.tag] = cur;
          tag_busy[cur.tag] = 1;
        end
        if (verbose)
          $display("%0d: core %0d tag %0d sends %s %s", cycle, CORE_ID, cur.tag, cmd_name(cur.cmd),
                   bl2_ref_model::lname(cur.line));
        cur_valid = 0;
      end

      // response beat
      if (rsp_valid && tag_busy[rsp_tag] && outst[rsp_tag].t_first == 0) outst[rsp_tag].t_first = cycle;
      if (rsp_valid && rsp_ready && reuse_busy && !beat1_due && rsp_tag == 6'(reuse_op.tag) &&
          rsp_status == ST_ERROR) begin
        // Only the reused request may be answered ERROR, because the fetch that owns the tag
        // is legal.
        moved = 1;
        reuse_op.status = rsp_status;
        reuse_busy = 0;
        finish_op(reuse_op);
      end else if (rsp_valid && rsp_ready) begin
        moved = 1;
        if (!tag_busy[rsp_tag]) begin
          tb_fail(who(), $sformatf("response with tag %0d that is not outstanding (%s, beat %0d)", rsp_tag,
                                   status_name(rsp_status), rsp_beat));
        end else if (beat1_due) begin
          // A grant whose second beat is uncorrectable ends as POISON on that beat.
          if (rsp_tag != beat1_tag || rsp_beat != 1'b1 ||
              (rsp_status != outst[beat1_tag].status && rsp_status != ST_POISON))
            tb_fail(who(), $sformatf("expected beat 1 of tag %0d, got tag %0d beat %0d %s",
                                     beat1_tag, rsp_tag, rsp_beat, status_name(rsp_status)));
          outst[beat1_tag].status = rsp_status;
          outst[beat1_tag].rdata = {rsp_data, beat0_data};
          tag_busy[beat1_tag] = 0;
          beat1_due = 0;
          finish_op(outst[beat1_tag]);
        end else begin
          if (rsp_beat != 1'b0)
            tb_fail(who(), $sformatf("tag %0d response starts with beat 1", rsp_tag));
          outst[rsp_tag].status = rsp_status;
          if (two_beats(rsp_status)) begin
            beat0_data = rsp_data;
            beat1_due = 1;
            beat1_tag = rsp_tag;
          end else begin
            tag_busy[rsp_tag] = 0;
            finish_op(outst[rsp_tag]);
          end
        end
      end

      // XI offered
      if (xi_valid && rsp_valid && tag_busy[rsp_tag] && is_fetch_class(outst[rsp_tag].cmd) &&
          outst[rsp_tag].line == xi_line && two_beats(rsp_status) && rsp_status != ST_POISON)
        tb_fail(who(), $sformatf("XI for %s offered while its grant waits on the response port",
                                 bl2_ref_model::lname(xi_line)));
      if (xi_valid && xi_ready) begin
        automatic xi_rec_t rec;
        moved = 1;
        if (verbose)
          $display("%0d: core %0d XI id %0d %s %s", cycle, CORE_ID, xi_id, xi_kind ? "demote" : "invalidate",
                   bl2_ref_model::lname(xi_line));
        n_xi++;
        xi_seen[xi_line] = xi_seen.exists(xi_line) ? xi_seen[xi_line] + 1 : 1;
        if (xi_busy[xi_id])
          tb_fail(who(), $sformatf("XI id %0d reused before its acknowledgment", xi_id));
        xi_busy[xi_id] = 1;
        drop_stores(xi_line);
        rec.id = xi_id;
        rec.line = xi_line;
        rec.kind = xi_kind;
        rec.t_ready = cycle + xi_ack_delay + rnd(xi_ack_jitter + 1);
        rec.t_accept = cycle;
        rec.held = hold_state(xi_line);
        rec.held_data = copy_of(xi_line);

        // A read-only copy is compared now. Once every XI of an invalidate of read-only
        // copies is accepted, the requester may be granted before this acknowledgment and
        // store, so the line can have moved on by the time the acknowledgment leaves. A copy
        // made read-only by this core's own DEMOTE, with its stores still unanswered, is
        // exclusive in the L2 and is compared at the acknowledgment instead.
        if (rec.held == HOLD_RO && !(stores_open.exists(xi_line) && stores_open[xi_line] > 0)) begin
          bl2_ref_model::check_copy(CORE_ID, xi_line, rec.held_data);
          rec.held = HOLD_NONE;
        end
        ackq.push_back(rec);
        bl2_ref_model::xi_applied(CORE_ID, xi_line, xi_kind);
        if (xi_kind == XI_INV) begin
          hold.delete(xi_line);
          copy.delete(xi_line);
          sent_copy.delete(xi_line);
        end else if (hold.exists(xi_line) && hold[xi_line] == HOLD_EX) begin
          hold[xi_line] = HOLD_RO;
        end
      end

      // XI acknowledgment, only after every store to the line has been answered
      xia_valid <= 1'b0;
      if (ackq.size() > 0 && !hold_ack && ackq[0].t_ready <= cycle &&
          !(stores_open.exists(ackq[0].line) && stores_open[ackq[0].line] > 0)) begin
        automatic xi_rec_t rec = ackq.pop_front();
        xia_valid <= 1'b1;
        xia_id <= 6'(rec.id);
        xi_busy[rec.id] = 0;
        n_acks++;
        moved = 1;
        if (verbose)
          $display("%0d: core %0d acknowledges XI id %0d %s taken at %0d", cycle, CORE_ID, rec.id,
                   bl2_ref_model::lname(rec.line), rec.t_accept);
        if (rec.held != HOLD_NONE) bl2_ref_model::check_copy(CORE_ID, rec.line, rec.held_data);
      end else if (stray_ack >= 0) begin
        if (xi_busy[stray_ack]) tb_fail(who(), $sformatf("stray acknowledgment id %0d is outstanding", stray_ack));
        xia_valid <= 1'b1;
        xia_id <= 6'(stray_ack);
        stray_ack = -1;
      end else if (rand_spurious_ack_pct > 0 && rnd(1000) < rand_spurious_ack_pct) begin
        automatic int id = rnd(64);
        if (!xi_busy[id] && !(xi_valid && xi_id == 6'(id))) begin
          xia_valid <= 1'b1;
          xia_id <= 6'(id);
        end
      end

      // random traffic
      if (rand_left > 0 && sendq.size() < rand_max_queued && rnd(100) < rand_issue_pct) random_step();

      // next request on the port
      if (!cur_valid && rnd(100) < req_valid_pct) begin
        automatic int index = pick_next();
        if (index >= 0) begin
          int s;
          bit fetch;
          cur = sendq[index];
          sendq.delete(index);
          s = slice_of(cur.addr);
          fetch = is_fetch_class(cur.cmd);
          if (cur.ill != ILL_CREDIT && cur.ill != ILL_CMD) begin
            if (fetch) fetch_credit[s]--;
            else store_credit[s]--;
          end
          cur.tag = cur.ill == ILL_TAG ? reuse_target_tag() : first_free_tag();
          cur.t_valid = cycle + 1;
          cur_valid = 1;
        end
      end
      bl2_tb_pkg::core_req_on_purpose[CORE_ID] <= cur_valid && (cur.ill != ILL_NONE || !cur.legal);
      req_valid <= cur_valid;
      req_cmd <= cur.cmd;
      req_tag <= 6'(cur.tag);
      req_addr <= cur.addr;
      req_mask <= cur.cmd == CMD_STORE ? cur.mask : '0;
      req_data <= cur.cmd == CMD_STORE ? cur.data : '0;

      rsp_ready <= !hold_rsp && rnd(100) < rsp_ready_pct;
      xi_ready <= !hold_xi && rnd(100) < xi_ready_pct;
      progress <= moved;
    end
  end

endmodule
