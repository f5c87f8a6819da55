package bl2_sys_model;

  import bl2_tb_pkg::*;

  localparam int MAX_DIES  = 4;
  localparam int MAX_CORES = 64;
  localparam int TAGS      = 64;
  localparam int XI_IDS    = 64;

  // CONFIGURATION
  int         dies = 2;
  int         cores_per_die = 4;
  int         home_shift = 14;
  logic [7:0] home_map = 8'h44;
  bit         verbose;

  function automatic void configure(int n_dies, int n_cores, int shift, logic [7:0] map);
    dies = n_dies;
    cores_per_die = n_cores;
    home_shift = shift;
    home_map = map;
    verbose = $test$plusargs("verbose");
  endfunction

  // The home die of a line is home_map[PA[s+1:s]] on every die alike.
  function automatic int home_of(line_t line);
    logic [47:0] pa = {line, 6'b0};
    int entry = int'(pa[home_shift +: 2]);
    return int'(home_map[2*entry +: 2]);
  endfunction

  function automatic string who(int g);
    return $sformatf("die %0d core %0d", g / cores_per_die, g % cores_per_die);
  endfunction

  // PRIVATE COPIES SEEN AT THE CORE PORTS
  // Copies are set by a grant taken at its last beat, cleared or demoted by an XI taken
  // at the port, and given up by the core's own UNTOUCH or DEMOTE when it is sent.
  typedef struct {
    int    hold[MAX_CORES];
    int    grants;
    int    mem_reads[MAX_DIES];
    int    mem_writes[MAX_DIES];
    int    bcasts[MAX_DIES][3];
  } line_state_t;

  line_state_t lines[line_t];

  typedef struct {
    bit         busy;
    logic [3:0] cmd;
    line_t      line;
  } request_t;

  typedef struct {
    bit    busy;
    line_t line;
    logic  kind;
  } xi_t;

  request_t requests[MAX_CORES][TAGS];
  xi_t      xis[MAX_CORES][XI_IDS];

  int unsigned n_grants;
  int unsigned n_grants_remote;
  int unsigned n_xis;
  int unsigned n_acks;
  int unsigned n_mem_reads;
  int unsigned n_mem_writes;
  int unsigned n_checks;

  function automatic line_state_t state_of(line_t line);
    line_state_t fresh;
    if (!lines.exists(line)) begin
      foreach (fresh.hold[i]) fresh.hold[i] = HOLD_NONE;
      fresh.grants = 0;
      foreach (fresh.mem_reads[i]) fresh.mem_reads[i] = 0;
      foreach (fresh.mem_writes[i]) fresh.mem_writes[i] = 0;
      foreach (fresh.bcasts[i, j]) fresh.bcasts[i][j] = 0;
      lines[line] = fresh;
    end
    return lines[line];
  endfunction

  function automatic int hold_of(int g, line_t line);
    return state_of(line).hold[g];
  endfunction

  function automatic int mem_reads_of(line_t line, int d);
    return state_of(line).mem_reads[d];
  endfunction

  function automatic int mem_writes_of(line_t line, int d);
    return state_of(line).mem_writes[d];
  endfunction

  function automatic int mem_reads_total(line_t line);
    int total = 0;
    line_state_t state = state_of(line);
    for (int d = 0; d < dies; d++) total += state.mem_reads[d];
    return total;
  endfunction

  // Broadcasts seen on each link of a die, resends included. A die's broadcasts of a line
  // are those on its busiest link.
  function automatic void broadcast(int d, int l, line_t line);
    line_state_t state = state_of(line);
    state.bcasts[d][l]++;
    lines[line] = state;
  endfunction

  function automatic int bcasts_of(line_t line, int d);
    int most = 0;
    line_state_t state = state_of(line);
    for (int l = 0; l < 3; l++) if (state.bcasts[d][l] > most) most = state.bcasts[d][l];
    return most;
  endfunction

  // REJECTS PER REQUEST
  // Only the head of a die's list on a line makes passes and broadcasts, and the list is
  // served in order, so the attempts a die broadcasts for a line belong to the next fetch of
  // that line answered on that die. Every attempt after the first follows a reject or abort.
  int          attempts_open[MAX_DIES][line_t];
  int unsigned n_fabric_fetches;
  int unsigned n_rejected_fetches;
  int          reject_worst;
  string       reject_worst_of;
  int unsigned reject_histogram[int];

  function automatic void fabric_attempt(int d, line_t line);
    if (!attempts_open[d].exists(line)) attempts_open[d][line] = 0;
    attempts_open[d][line]++;
    if (verbose) $display("sys: die %0d attempt %0d on %s", d, attempts_open[d][line], bl2_ref_model::lname(line));
  endfunction

  function automatic void close_attempts(int g, int tag, logic [3:0] cmd, line_t line, logic [2:0] status);
    int d = g / cores_per_die;
    int rejects;
    if (!(cmd inside {CMD_FETCH_RO, CMD_FETCH_EX, CMD_FETCH_CEX, CMD_PREFETCH})) return;
    if (!attempts_open[d].exists(line) || attempts_open[d][line] == 0) return;
    rejects = attempts_open[d][line] - 1;
    attempts_open[d][line] = 0;
    n_fabric_fetches++;
    if (rejects > 0) n_rejected_fetches++;
    if (!reject_histogram.exists(rejects)) reject_histogram[rejects] = 0;
    reject_histogram[rejects]++;
    if (rejects > reject_worst) begin
      reject_worst = rejects;
      reject_worst_of = $sformatf("%s tag %0d %s %s answered %s", who(g), tag, cmd_name(cmd),
                                  bl2_ref_model::lname(line), status_name(status));
    end
  endfunction

  function automatic void reject_report();
    string text = "";
    foreach (reject_histogram[n]) text = {text, $sformatf(" %0d:%0d", n, reject_histogram[n])};
    $display("sys: %0d fetches went to the fabric, %0d of them rejected at least once, most rejects %0d%s",
             n_fabric_fetches, n_rejected_fetches, reject_worst,
             reject_worst > 0 ? {" (", reject_worst_of, ")"} : "");
    $display("sys: rejects per fetch (rejects:fetches)%s", text);
  endfunction

  // A request crossing the core port. UNTOUCH and DEMOTE take effect in the core at once.
  function automatic void request(int g, int tag, logic [3:0] cmd, line_t line);
    line_state_t state = state_of(line);
    requests[g][tag] = '{busy: 1'b1, cmd: cmd, line: line};
    if (cmd == CMD_UNTOUCH) state.hold[g] = HOLD_NONE;
    if (cmd == CMD_DEMOTE && state.hold[g] == HOLD_EX) state.hold[g] = HOLD_RO;
    lines[line] = state;
  endfunction

  function automatic void xi_taken(int g, int id, logic kind, line_t line);
    line_state_t state = state_of(line);
    n_xis++;
    xis[g][id] = '{busy: 1'b1, line: line, kind: kind};
    if (kind == XI_INV) state.hold[g] = HOLD_NONE;
    else if (state.hold[g] == HOLD_EX) state.hold[g] = HOLD_RO;
    lines[line] = state;
    if (verbose) $display("sys: %s takes XI %0d %s %s", who(g), id, kind == XI_INV ? "invalidate" : "demote",
                          bl2_ref_model::lname(line));
  endfunction

  // Returns 0 when the acknowledgment names no XI outstanding at that core.
  function automatic bit xi_ack(int g, int id);
    if (!xis[g][id].busy) return 0;
    xis[g][id].busy = 0;
    n_acks++;
    return 1;
  endfunction

  // The last beat of a response was taken. For a grant the function returns the global
  // core that holds the line in conflict with it, or -1: an exclusive grant needs every
  // other core of every die without a copy, a read-only grant needs no exclusive holder.
  function automatic int response(int g, int tag, logic [2:0] status, output bit known);
    line_t       line;
    line_state_t state;
    int          conflict = -1;
    known = requests[g][tag].busy;
    if (!known) return -1;
    requests[g][tag].busy = 0;
    line = requests[g][tag].line;
    close_attempts(g, tag, requests[g][tag].cmd, line, status);
    if (status != ST_GRANT_RO && status != ST_GRANT_EX) return -1;
    state = state_of(line);
    n_checks++;
    n_grants++;
    if (home_of(line) != g / cores_per_die) n_grants_remote++;
    for (int o = 0; o < dies * cores_per_die; o++)
      if (o != g && conflict < 0 &&
          (state.hold[o] == HOLD_EX || (status == ST_GRANT_EX && state.hold[o] != HOLD_NONE)))
        conflict = o;
    state.hold[g] = status == ST_GRANT_EX ? HOLD_EX : HOLD_RO;
    state.grants++;
    lines[line] = state;
    if (verbose) $display("sys: %s granted %s %s", who(g), status_name(status), bl2_ref_model::lname(line));
    return conflict;
  endfunction

  function automatic line_t request_line(int g, int tag);
    return requests[g][tag].line;
  endfunction

  // MEMORY OF EACH DIE
  // Write bursts are matched to their data in address order, as AXI4 sends W beats.
  typedef struct {
    line_t  line;
    int     beats;
    ldata_t data;
    bit     poison;
  } mem_write_t;

  mem_write_t writes_open[MAX_DIES][$];
  ldata_t     mem_image[MAX_DIES][line_t];

  function automatic void mem_read(int d, line_t line);
    line_state_t state = state_of(line);
    n_mem_reads++;
    state.mem_reads[d]++;
    lines[line] = state;
  endfunction

  function automatic void mem_write_addr(int d, line_t line);
    mem_write_t entry;
    entry.line = line;
    entry.beats = 0;
    entry.data = '0;
    entry.poison = 0;
    writes_open[d].push_back(entry);
  endfunction

  // SNOOPS AFTER THEIR ABORT
  // A final response ahead of the partial response answers an ABORT for a snoop the die does
  // not track yet. The ABORT ends that attempt at the die whatever the cycle of the snoop, in
  // the queue or in its pass, so after its final response to an ABORT the die sends no partial
  // response, data tag or query for that broadcast, keeps the line and gives nothing up.
  int unsigned n_aborts_ahead;
  int unsigned n_aborts_dropped;
  int unsigned n_aborts_served;

  function automatic void abort_ahead(int d, line_t line);
    n_aborts_ahead++;
    if (verbose) $display("sys: die %0d answers the ABORT of %s ahead of its snoop", d, bl2_ref_model::lname(line));
  endfunction

  // The broadcast of that tag seen again on the link, or the end of the test, with no partial
  // response in between.
  function automatic void abort_dropped(int d, line_t line);
    n_aborts_dropped++;
    if (verbose) $display("sys: die %0d dropped the snoop of %s after its ABORT", d, bl2_ref_model::lname(line));
  endfunction

  function automatic void snoop_after_abort(int d, int e, line_t line, string what);
    n_aborts_served++;
    tb_fail("sys", $sformatf("die %0d sends a %s for %s to die %0d after its final response to that broadcast's ABORT",
                             d, what, bl2_ref_model::lname(line), e));
  endfunction

  function automatic void abort_report();
    if (n_aborts_ahead != 0)
      $display("sys: ABORTs answered ahead of their snoop %0d, snoops dropped after them %0d, answered after them %0d",
               n_aborts_ahead, n_aborts_dropped, n_aborts_served);
  endfunction

  // A line written to memory leaves a cache as a cast-out, so it must be one of the values
  // in its serial store order. Poisoned lines are written as poisoned and not compared.
  function automatic void mem_write_beat(int d, beat_t data, logic poison);
    mem_write_t  entry;
    line_state_t state;
    if (writes_open[d].size() == 0) begin
      tb_fail("sys", $sformatf("die %0d memory write data with no write address", d));
      return;
    end
    entry = writes_open[d][0];
    if (entry.beats == 0) entry.data[255:0] = data;
    else entry.data[511:256] = data;
    entry.poison |= poison;
    entry.beats++;
    writes_open[d][0] = entry;
    if (entry.beats < 2) return;
    void'(writes_open[d].pop_front());
    n_mem_writes++;
    n_checks++;
    state = state_of(entry.line);
    state.mem_writes[d]++;
    lines[entry.line] = state;
    mem_image[d][entry.line] = entry.data;
    if (!entry.poison && !bl2_ref_model::read_ok(entry.line, entry.data, 0))
      tb_fail("sys", $sformatf("die %0d wrote %s to memory with a value outside its store order\n  written %h\n  current %h",
                               d, bl2_ref_model::lname(entry.line), entry.data,
                               bl2_ref_model::get(entry.line).value));
    if (verbose) $display("sys: die %0d writes %s to memory", d, bl2_ref_model::lname(entry.line));
  endfunction

  function automatic int requests_in_flight(int d);
    int total = 0;
    for (int g = d * cores_per_die; g < (d + 1) * cores_per_die; g++)
      for (int t = 0; t < TAGS; t++) total += requests[g][t].busy;
    return total;
  endfunction

  // A reset of one die drops what its cores had in flight, and their copies.
  function automatic void die_reset(int d);
    for (int g = d * cores_per_die; g < (d + 1) * cores_per_die; g++) begin
      for (int t = 0; t < TAGS; t++) requests[g][t].busy = 0;
      for (int i = 0; i < XI_IDS; i++) xis[g][i].busy = 0;
      foreach (lines[line]) lines[line].hold[g] = HOLD_NONE;
    end
    writes_open[d].delete();
    attempts_open[d].delete();
  endfunction

  // END OF TEST
  function automatic void dump_state();
    for (int g = 0; g < dies * cores_per_die; g++) begin
      for (int t = 0; t < TAGS; t++)
        if (requests[g][t].busy)
          $display("  sys: %s tag %0d %s %s unanswered", who(g), t, cmd_name(requests[g][t].cmd),
                   bl2_ref_model::lname(requests[g][t].line));
      for (int i = 0; i < XI_IDS; i++)
        if (xis[g][i].busy)
          $display("  sys: %s XI %0d %s unacknowledged", who(g), i, bl2_ref_model::lname(xis[g][i].line));
    end
  endfunction

  function automatic void final_report();
    for (int g = 0; g < dies * cores_per_die; g++) begin
      for (int t = 0; t < TAGS; t++)
        if (requests[g][t].busy)
          tb_fail("sys", $sformatf("%s tag %0d %s %s never answered", who(g), t, cmd_name(requests[g][t].cmd),
                                   bl2_ref_model::lname(requests[g][t].line)));
      for (int i = 0; i < XI_IDS; i++)
        if (xis[g][i].busy)
          tb_fail("sys", $sformatf("%s XI %0d for %s never acknowledged", who(g), i,
                                   bl2_ref_model::lname(xis[g][i].line)));
    end
    for (int d = 0; d < dies; d++)
      if (writes_open[d].size() != 0)
        tb_fail("sys", $sformatf("die %0d has %0d memory writes without their data", d, writes_open[d].size()));
    $display("sys: %0d lines, %0d grants (%0d of remote-homed lines), %0d XIs, %0d acknowledgments, %0d memory reads, %0d memory writes, %0d checks",
             lines.size(), n_grants, n_grants_remote, n_xis, n_acks, n_mem_reads, n_mem_writes, n_checks);
  endfunction

endpackage
