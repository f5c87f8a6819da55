package bl2_ref_model;

  import bl2_tb_pkg::*;

  localparam int CORES     = 64;      // every core of a four-die system harness
  localparam int HIST_KEEP = 64;
  localparam int DIES      = 4;

  typedef struct {
    int     core;              // requesting core, or -1 for a DMA write
    int     tag;
    lmask_t mask;
    ldata_t data;
  } store_t;

  // One line as the specification sees it: its value after every answered store, the
  // values it held before, the stores sent but not yet answered, and the private copies.
  class line_rec;
    ldata_t          value;
    int unsigned     commits;
    ldata_t          hist[$];    // hist[i] is the value after commit (commits - hist.size() + 1 + i)
    store_t          pending[$];
    bit              known;
    bit              poison;
    int              lc_core;
    logic [CORES-1:0] ro_vec;
    logic [CORES-1:0] ex_vec;
    int              die_hold[DIES];   // HOLD_* of each remote die, index 0 unused

    function new(line_t line);
      value   = background(line);
      commits = 0;
      hist.push_back(value);
      known   = 1;
      poison  = 0;
      lc_core = -1;
      ro_vec  = '0;
      ex_vec  = '0;
      foreach (die_hold[d]) die_hold[d] = HOLD_NONE;
    endfunction
  endclass

  line_rec lines[line_t];

  bit          verbose;
  int unsigned n_checks;
  int unsigned n_reads_checked;
  int unsigned n_stores_committed;

  function automatic line_rec get(line_t line);
    if (!lines.exists(line)) lines[line] = new(line);
    return lines[line];
  endfunction

  function automatic string lname(line_t line);
    return $sformatf("line 0x%0h (PA 0x%0h)", line, {line, 6'b0});
  endfunction

  // COMMIT AND HISTORY
  function automatic void commit_value(line_rec rec, ldata_t value);
    rec.value = value;
    rec.commits++;
    rec.hist.push_back(value);
    while (rec.hist.size() > HIST_KEEP) void'(rec.hist.pop_front());
    n_stores_committed++;
  endfunction

  function automatic int unsigned commits_of(line_t line);
    return get(line).commits;
  endfunction

  // Lines touched before a block reset have lost their cached data, and which version
  // reached memory is not predictable, so their values are no longer checked.
  function automatic void block_reset();
    foreach (lines[line]) begin
      line_rec rec = lines[line];
      rec.known   = 0;
      rec.pending.delete();
      rec.ro_vec  = '0;
      rec.ex_vec  = '0;
      rec.lc_core = -1;
    end
  endfunction

  function automatic void mark_poison(line_t line);
    line_rec rec = get(line);
    rec.poison = 1;
  endfunction

  // A write of all 64 bytes of a poisoned line clears its poison.
  function automatic void clear_poison(line_t line);
    line_rec rec = get(line);
    rec.poison = 0;
  endfunction

  function automatic bit is_poison(line_t line);
    return get(line).poison;
  endfunction

  function automatic bit is_known(line_t line);
    return get(line).known;
  endfunction

  // PRIVATE COPIES
  function automatic int hold_of(int core, line_t line);
    line_rec rec = get(line);
    if (rec.ex_vec[core]) return HOLD_EX;
    if (rec.ro_vec[core]) return HOLD_RO;
    return HOLD_NONE;
  endfunction

  function automatic int ex_owner(line_t line);
    line_rec rec = get(line);
    for (int c = 0; c < CORES; c++) if (rec.ex_vec[c]) return c;
    return -1;
  endfunction

  function automatic void grant_installed(int core, line_t line, bit exclusive);
    line_rec rec = get(line);
    logic [CORES-1:0] others_valid = (rec.ro_vec | rec.ex_vec) & ~(CORES'(1) << core);
    logic [CORES-1:0] others_ex = rec.ex_vec & ~(CORES'(1) << core);
    n_checks++;
    if (exclusive && others_valid != 0)
      tb_fail("ref", $sformatf("core %0d granted %s exclusive while cores %b still hold a copy",
                               core, lname(line), others_valid));
    if (!exclusive && others_ex != 0)
      tb_fail("ref", $sformatf("core %0d granted %s read-only while core vector %b holds it exclusive",
                               core, lname(line), others_ex));
    for (int d = 1; d < DIES; d++)
      if (rec.die_hold[d] == HOLD_EX || (exclusive && rec.die_hold[d] != HOLD_NONE))
        tb_fail("ref", $sformatf("core %0d granted %s %s while die %0d holds it %s", core, lname(line),
                                 exclusive ? "exclusive" : "read-only", d,
                                 rec.die_hold[d] == HOLD_EX ? "exclusive" : "read-only"));
    if (exclusive) begin
      rec.ex_vec[core] = 1'b1;
      rec.ro_vec[core] = 1'b0;
      rec.lc_core = -1;
    end else begin
      rec.ro_vec[core] = 1'b1;
      rec.ex_vec[core] = 1'b0;
    end
  endfunction

  function automatic void xi_applied(int core, line_t line, logic kind);
    line_rec rec = get(line);
    if (kind == XI_INV) begin
      rec.ro_vec[core] = 1'b0;
      rec.ex_vec[core] = 1'b0;
    end else if (rec.ex_vec[core]) begin
      rec.ex_vec[core] = 1'b0;
      rec.ro_vec[core] = 1'b1;
    end
    if (!rec.ex_vec[core] && rec.lc_core == core) rec.lc_core = -1;
  endfunction

  function automatic void untouch_sent(int core, line_t line);
    line_rec rec = get(line);
    rec.ro_vec[core] = 1'b0;
    rec.ex_vec[core] = 1'b0;
    if (rec.lc_core == core) rec.lc_core = -1;
  endfunction

  function automatic void demote_sent(int core, line_t line);
    line_rec rec = get(line);
    if (rec.ex_vec[core]) begin
      rec.ex_vec[core] = 1'b0;
      rec.ro_vec[core] = 1'b1;
    end
    if (rec.lc_core == core) rec.lc_core = -1;
  endfunction

  // REMOTE DIES
  // A remote die's copy counts from the fill it applies until it gives the line up. A die
  // that has sent IM data, or answered an exclusive request with RO Hit, is committed to
  // giving its copy up, and reports that when it answers.
  function automatic void remote_grant(int die, line_t line, bit exclusive, ldata_t data,
                                       int unsigned lo_commit);
    line_rec rec = get(line);
    check_read($sformatf("die %0d fill", die), line, data, lo_commit);
    n_checks++;
    if (exclusive && (rec.ro_vec | rec.ex_vec) != 0)
      tb_fail("ref", $sformatf("die %0d took %s exclusive while local cores %b hold a copy", die, lname(line),
                               rec.ro_vec | rec.ex_vec));
    if (!exclusive && rec.ex_vec != 0)
      tb_fail("ref", $sformatf("die %0d took %s read-only while local core vector %b holds it exclusive", die,
                               lname(line), rec.ex_vec));
    for (int d = 1; d < DIES; d++)
      if (d != die && (rec.die_hold[d] == HOLD_EX || (exclusive && rec.die_hold[d] != HOLD_NONE)))
        tb_fail("ref", $sformatf("die %0d took %s %s while die %0d still holds it", die, lname(line),
                                 exclusive ? "exclusive" : "read-only", d));
    rec.die_hold[die] = exclusive ? HOLD_EX : HOLD_RO;
  endfunction

  function automatic void remote_hold(int die, line_t line, int hold);
    line_rec rec = get(line);
    rec.die_hold[die] = hold;
  endfunction

  function automatic int remote_hold_of(int die, line_t line);
    return get(line).die_hold[die];
  endfunction

  // A remote die stores only to a line it holds exclusive. The store is one commit of
  // the line's serial order, as a local store is.
  function automatic void remote_store(int die, line_t line, lmask_t mask, ldata_t data);
    line_rec rec = get(line);
    n_checks++;
    if (rec.die_hold[die] != HOLD_EX)
      tb_fail("ref", $sformatf("die %0d stored to %s without holding it exclusive", die, lname(line)));
    if ((rec.ro_vec | rec.ex_vec) != 0)
      tb_fail("ref", $sformatf("die %0d stored to %s while local cores %b hold a copy", die, lname(line),
                               rec.ro_vec | rec.ex_vec));
    commit_value(rec, merge_line(rec.value, mask, data));
    rec.lc_core = -1;
  endfunction

  function automatic ldata_t value_of(line_t line);
    return get(line).value;
  endfunction

  // STORES
  // A store is legal when its core holds the line exclusive at the moment the core
  // performs it. The core contract keeps the L2 owner bit set until every such store
  // is answered, so legality is fixed here and not when the request crosses the port.
  function automatic bit store_legal(int core, line_t line);
    return get(line).ex_vec[core];
  endfunction

  function automatic void store_sent(int core, int tag, line_t line, logic half, bmask_t mask, beat_t data);
    line_rec rec = get(line);
    store_t entry;
    entry.core = core;
    entry.tag  = tag;
    entry.mask = half ? {mask, 32'b0} : {32'b0, mask};
    entry.data = half ? {data, 256'b0} : {256'b0, data};
    rec.pending.push_back(entry);
  endfunction

  // Stores to one line are merged in the order they were sent, so an answer to one of
  // them means every older pending store of the line has been merged as well.
  function automatic void store_answered(int core, int tag, line_t line);
    line_rec rec = get(line);
    int index = -1;
    ldata_t value;
    for (int i = 0; i < rec.pending.size(); i++)
      if (rec.pending[i].core == core && rec.pending[i].tag == tag) begin
        index = i;
        break;
      end
    if (index < 0) begin
      tb_fail("ref", $sformatf("core %0d store tag %0d to %s answered but not pending", core, tag, lname(line)));
      return;
    end
    for (int i = 0; i <= index; i++) begin
      store_t entry = rec.pending.pop_front();
      value = merge_line(rec.value, entry.mask, entry.data);
      commit_value(rec, value);
      if (verbose)
        $display("ref: %s commit %0d, store of core %0d tag %0d, mask %h", lname(line), rec.commits,
                 entry.core, entry.tag, entry.mask);
      if (entry.core >= 0 && rec.ex_vec[entry.core]) rec.lc_core = entry.core;
    end
  endfunction

  function automatic void dma_write_done(line_t line, lmask_t mask, ldata_t data);
    line_rec rec = get(line);
    if (rec.pending.size() != 0)
      tb_fail("ref", $sformatf("DMA write to %s completed while %0d core stores were unanswered",
                               lname(line), rec.pending.size()));
    commit_value(rec, merge_line(rec.value, mask, data));
    rec.lc_core = -1;
  endfunction

  // READ CHECK
  // A read may return the value after any commit from lo_commit on, or the current
  // value with a prefix of the stores still in flight (merged but not yet answered).
  function automatic bit read_ok(line_t line, ldata_t data, int unsigned lo_commit);
    line_rec rec = get(line);
    int unsigned first = rec.commits - rec.hist.size() + 1;
    ldata_t value;
    if (!rec.known) return 1;
    for (int i = 0; i < rec.hist.size(); i++)
      if (first + i >= lo_commit && rec.hist[i] == data) return 1;
    value = rec.value;
    foreach (rec.pending[i]) begin
      value = merge_line(value, rec.pending[i].mask, rec.pending[i].data);
      if (value == data) return 1;
    end
    return 0;
  endfunction

  function automatic void check_read(string who, line_t line, ldata_t data, int unsigned lo_commit);
    line_rec rec = get(line);
    n_checks++;
    n_reads_checked++;
    if (!read_ok(line, data, lo_commit))
      tb_fail("ref", $sformatf("%s read %s: data does not match the serial order of its stores (commit %0d, %0d pending)\n  seen     %h\n  expected %h",
                               who, lname(line), rec.commits, rec.pending.size(), data, rec.value));
  endfunction

  // A private copy being given up must equal the line as the L2 holds it, because a
  // read-only copy sees no stores and an exclusive copy has had all its own answered.
  function automatic void check_copy(int core, line_t line, ldata_t data);
    line_rec rec = get(line);
    n_checks++;
    if (rec.known && rec.pending.size() == 0 && data != rec.value)
      tb_fail("ref", $sformatf("core %0d copy of %s differs from the L2 value at XI\n  copy     %h\n  expected %h",
                               core, lname(line), data, rec.value));
  endfunction

  // EXPECTED RESPONSE STATUS
  function automatic bit status_ok(logic [3:0] cmd, int ill, bit legal, line_t line, logic [2:0] status);
    bit poisoned = get(line).poison;
    if (ill != ILL_NONE) return status == ST_ERROR;
    case (cmd)
      CMD_FETCH_RO:  return poisoned ? status == ST_POISON : status == ST_GRANT_RO;
      CMD_FETCH_EX:  return poisoned ? status == ST_POISON : status == ST_GRANT_EX;
      CMD_FETCH_CEX: return poisoned ? status == ST_POISON : (status == ST_GRANT_RO || status == ST_GRANT_EX);
      CMD_PREFETCH:  return status == ST_DONE || status == ST_DROPPED;
      CMD_STORE:     return status == (legal ? ST_DONE : ST_ERROR);
      CMD_DEMOTE:    return status == ST_DONE;
      CMD_UNTOUCH:   return status == ST_DONE;
      default:       return status == ST_ERROR;
    endcase
  endfunction

  // FETCH_CEX is granted exclusive when another core owns the line and has stored to it
  // during its tenure. Only a directed test with no other traffic on the line can rely on it.
  function automatic logic [2:0] cex_expect(int core, line_t line);
    line_rec rec = get(line);
    if (rec.lc_core >= 0 && rec.lc_core != core) return ST_GRANT_EX;
    return ST_GRANT_RO;
  endfunction

  // END OF TEST
  function automatic void final_report();
    int unsigned unanswered = 0;
    foreach (lines[line]) begin
      line_rec rec = lines[line];
      unanswered += rec.pending.size();
    end
    if (unanswered != 0)
      tb_fail("ref", $sformatf("%0d stores were sent and never answered", unanswered));
    $display("ref: %0d lines, %0d stores committed, %0d reads checked, %0d checks",
             lines.size(), n_stores_committed, n_reads_checked, n_checks);
  endfunction

endpackage
