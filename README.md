# Benson-L2

Benson-L2 is the shared L2 and system-coherence controller of one compute die of a four-die
server part. It holds 16 MB in four address-interleaved slices of 4096 sets and 16 ways, serves
16 cores with inclusive store-through private caches, keeps the dies coherent over three fabric
links, owns the die's memory through an AXI4 master and takes coherent DMA through an AXI4 slave.
The RTL is Verilog-2005 for ASAP7 on one 360 MHz clock.

```
          16 core ports (request, response, XI, XI ack)            APB4   irq
                 |                                                   |     ^
          +------v-------------------------------------------+  +----v-----+--+
          | bl2_cif  ingress queues, credits, legality,      |  | bl2_ras      |
          |          response and XI egress                  |  | registers,   |
          +--+-----------+-----------+-----------+-----------+  | log, counters|
             |           |           |           |              +--------------+
       +-----v----+ +----v-----+ +---v------+ +--v-------+
       | slice 0  | | slice 1  | | slice 2  | | slice 3  |   each slice:
       |          | |          | |          | |          |   bl2_pipe P0..P6 with bl2_dir
       |          | |          | |          | |          |   and bl2_data, bl2_lfc (48),
       |          | |          | |          | |          |   bl2_xi, bl2_home (16 cast-out),
       |          | |          | |          | |          |   bl2_io (8 DMA trackers),
       |          | |          | |          | |          |   bl2_freq, bl2_fsnp (16 snoop trackers)
       +--+----+--+ +--+----+--+ +--+----+--+ +--+----+--+
          |    |       |    |       |    |       |    |
   +------v----v-------v----v-------v----v-------v----v------+
   | bl2_home_axi: AXI4 master, 48-line posted write buffer  |----> memory (AXI4, 256 bit)
   +---------------------------------------------------------+
   | bl2_io_front: AXI4 slave, bursts split into lines       |<---- coherent DMA (AXI4, 256 bit)
   +---------------------------------------------------------+
   | bl2_link x3: two regions, SECDED, CRC, selective repeat |<---> three fabric links
   +---------------------------------------------------------+
```

Two builds are shipped. `bl2_mp_top` has three fabric links and one DMA slave. `bl2_up_top`
has no links and two DMA slaves. Both wrap the same die core, `bl2_die`. The reduced builds for
the layout (two slices of 128 KB, four cores, one link) and for proofs (one slice of one set and
two ways, two cores, the smallest tracker pools) are `bl2_mp_top` with smaller parameters. The
layout's are `PARAMS_pnr` in the Makefile, and the proof harness in `dv/formal` has the values
of `PARAMS_formal` as its defaults. The testbench builds the layout configuration as well (build
`layout`), and test `layout_e2e` runs it end to end.

## Documents

- `doc/interface.rst` specifies everything seen at the ports and registers.
- `doc/architecture.rst` describes the units, pipeline, trackers and budgets.
- `doc/design_review.rst` holds the design review table and the test that covers each row.
- `doc/test_plan.rst` lists the directed, random and measurement tests.
- `dv/README.rst` describes the testbench, the coverage and proof runs and the time of each CI target.
- `model/README.rst` describes the protocol models.
- `include/bl2_regs.h` is the register header for software.
- `tools/README.rst` names the tools behind each make target and their versions.

## Building and testing

| command | what it does |
|---|---|
| `make test` | unit and top-level simulation tests, with measured figures; the test command |
| `make test-long` | the longer random seeds and long halves of CI tests in `dv/tests/tests_long.txt` (outside CI) |
| `make mutants` | the mutant table of deliberate test bugs, each run on a copy (outside CI) |
| `make mutants-ci` | every row of the mutant table, one job per processor (in CI) |
| `make coverage` | line and branch coverage per unit in Verilator, over the unit benches and the top-level tests that run on the layout build, with constant functions excluded, and the test plan's cover points (outside CI, see `dv/README.rst`) |
| `make lint` | Verilator `-Wall` and slang on both shipped builds, each read as simulated with its checkers and as synthesized, waivers in `rtl/bl2_lint.vlt` and `rtl/bl2_lint_chk.vlt` |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make model` | the protocol models (outside CI) |
| `make formal` | bounded proofs of in-order, exactly-once delivery over a faulty link pair, and of single master and inclusion on the smallest die from an opening state, each task with a time limit (in CI; 11 min 35 s on 8 processors, run alone on a clean clone of commit fa181d6, see `dv/README.rst`) |
| `make formal-long` | the link PDR proof, the cover of two transactions on a line, and the tasks with a model of a second die at the fabric multiplexer's ports (outside CI) |
| `make synth` | full-size synthesis and timing of `bl2_mp_top`, then of `bl2_up_top`; fails if either misses the clock |
| `make synth-unit UNIT=link` | one unit synthesized alone at the full-size clock, its ports timed like the block's |
| `make pnr` | the reduced build through synthesis, the equivalence proof of its netlist, the netlist test, place and route, the report check and the equivalence proof of the routed netlist; fails if any of them fails |
| `make pnr-equiv-synth` | proves the reduced build's synthesized netlist, which the layout takes, equal to its RTL; anything but a proof fails |
| `make pnr-equiv` | proves the routed netlist of the reduced build equal to the netlist that `make pnr-equiv-synth` proved, and so to its RTL; anything but a proof fails, a netlist changed since that proof included |
| `make pnr-synth` | synthesis and timing of the reduced build, whose netlist the layout takes |
| `make pnr-flow` | place and route of the last reduced netlist |
| `make pnr-route` | detailed routing and the final report again, on the saved global route (outside CI) |
| `make pnr-report` | the layout figures from the sign-off report; fails on a missing section, an unparsed line, a router DRC violation, an unrouted net or a negative slack |
| `make pnr-netlist-test` | `layout_e2e` on the reduced build's synthesized netlist, started from unknown values (outside CI) |

`.ci/run` installs make, Python, Verilator and Yosys from the distribution when they are missing,
stops when another tool it needs is missing, runs `make lint`, `make test`, `make mutants-ci`,
`make elab` and `make formal`, and prints the wall time of each. The test and mutant runners
start one job per processor (`nproc`). On clean clones with an empty HOME and 8 processors, the
targets of the present RTL took about 32 minutes together (lint, test, mutants-ci and elab in
one run of commit 4742d23, formal alone on commit fa181d6), and a run of the older commit d93d8ea
pinned to two processors took 53 minutes (weakness:ci-two-processor-run). The times of each
target are in `dv/README.rst`.

## Features

Built and tested at the top level, except where a unit bench is named:

- core ports with credits per slice and class, legality checks (a reused tag of an outstanding
  request included), exactly one answer to every request, response and XI egress
- local hits, misses from memory with victim choice and cast-out of changed victims
- for a miss that needs no broadcast over a victim with no core copies, the new entry written
  by the lookup, a changed victim read into a cast-out tracker by the lookup, the core's data sent
  from the memory return straight to a fill slot of its egress, and the tracker freed at the
  grant of its bank write, when both beats are in the fill slot
- for a miss whose combine names an IM die as the source, the new entry written by an entry pass
  once the go and the victim's acknowledgments are in, and the fabric data sent from the receive
  path to the core's fill slot, which holds it until that pass has written the entry
- FETCH_RO, FETCH_EX, FETCH_CEX, PREFETCH, STORE with byte-mask merge, DEMOTE, UNTOUCH
- XI invalidate and demote with acknowledgment collection, the early-response flag, and a
  time-out that fences every core that has not acknowledged
- directory and data SECDED (array errors are made only in `unit.pipe`, since no port can make
  one), poison from memory errors, memory writes refused twice kept on a poison list that reads
  compare against
- DMA reads and writes through the AXI slave, partial writes merged under I/O lock, 4 KB and
  WLAST checks (a burst is AWLEN+1 beats, held whole, and a wrong WLAST changes no line), range
  checks answered DECERR, same-AWID write order across slices, and the start hold: a DMA line
  operation that meets another tracker holds the line's start and waits only for the trackers
  that held the line at the meeting
- the DMA buffer window in reserved ways, served by the I/O trackers with no memory access
- DMA line operations over the fabric (FC_IO_READ and FC_IO_WRITE): a read answered from IM data
  or from memory, a write that takes the line over and installs the merged line IM_EX_CH here,
  retry after a reject and SLVERR at the reject limit, and a write that has taken its line but
  finds no way for it given up after `LIMITS.REJECT` lookups, answered SLVERR, with a poisoned
  copy sent to the line's home
- a memory read that times out twice keeps its AXI ID blocked until its late data has been dropped,
  and the trackers that own that ID take no new work meanwhile; a memory write whose response is
  late is logged once
- the fabric requester and snooper: misses broadcast to every enabled die with snoop credits and
  per-tracker sequence numbers, partial responses combined by rank with an explicit data source,
  remote intervention with XIs at the snooper, exclusive upgrade (combined on its own entry and
  granted when no die is live), memory data from a local or
  remote home, the five conflict rules with FV priority, reject with backoff and a fresh pass,
  the fairness interlock (FV token, FV table, admission and start holds, NOTICE copies, reserved
  FV snoop trackers, NOTICE copies of an FV request failed at the reject limit, and the FV
  entry's time-out in `unit.fabric.fair`), the reject limit, and remote cast-outs at both ends
- a snoop of a line that a local miss chose as its victim answered from the directory until the
  miss has combined, and a fill that finds its victim taken by a snoop choosing another victim
- remote cast-outs that survive link loss and resends: the home frees the buffers and data tags
  of a downed link, drops a second copy of a cast-out it already holds as master, and lets a later
  send replace a copy it still holds; the sender gives a cast-out up past `LIMITS.REJECT` sends
  (logged, with an unplanned loss of its link), and a core lookup at the home waits while the
  snooper holds a remote cast-out of its line
- the home's memory read discarded and issued again when a remote cast-out of the line reaches
  the home after the read, for a core request at the home and for a snoop tracker reading for
  another die, even when the cast-out's sender answered the read Miss; the second read waits
  until the posted write buffer has the line
- fabric error containment: partial-response and data time-outs with abort and reissue,
  inconsistent sets with the die that made them named, the final-response time-out, late,
  duplicate and stray responses, downed dies, the requester's answer to a query, the lost-credit
  check that takes the link through a marked re-init with broadcasts held on both dies and no
  partition state (`unit.fabric.credits` and `unit.fabric.reinit`), a cast-out sent again when
  its home does not answer within TO_FRESP, and at the snooper the query, the give-up (which
  invalidates the cores still holding the line and writes a poisoned copy of sent IM data to the
  line's home, over the fabric as a write-back cast-out that the home never installs when the
  home is another die), the flush of a downed die's queued snoops (`unit.fabric.csnp`), and the
  end of a snoop whose `ABORT` was answered before its pass result, in the queue or in its pass
  (`sys_snoop_after_abort`, `sys_snoop_after_two_aborts`, `abort_in_pass`, `sys_abort_in_pass`,
  `unit.fabric.abort_in_pass`)
- the fabric link layer with SECDED, CRC, selective repeat, gap detection at idle flits, a
  neighbour check at link init (`unit.link.init_id`), a check that every delivered data message
  is whole, data messages that name their data tag, with a stray one dropped and logged (a parked
  one also at its tracker's next send, `pair_park_wrap.full`, `pair_park_wrap_castout`), a
  delivery stall limit (`TO_LINK.STALL`) that takes a link with a stuck slice down once, and the
  fabric partition state, in which fills and DMA reads from memory are answered POISON until
  software clears it
- line delete from the registers, which takes the DMA start hold on a busy line, poison
  write-back of an uncorrectable read and the patrol scrub (the errors they act on made only in
  `unit.pipe`), and reserved ways skipped by victim choice and walked when the mask changes
- APB register block with error log, counters (fatal events counted in ERR_CNT, and events a
  unit could not offer to the log counted in ERR_CNT, UNIT_CNT and LOG_OVF_CNT) and interrupts

Not built yet, each a `feature:` entry of the known-issues list:

- the rest of the fill path of the architecture (Fill without holding the tracker). A miss whose
  combine names memory as the source, a miss that needs no broadcast but whose victim has core
  copies, a PREFETCH whose data an IM die sources, and a line whose IM data arrives before its
  combine still have their entry written by a fill pass that carries the data and answers the
  core. There is no separate pool of fill entries, the bank write takes a pass slot, and a
  changed victim is read by the lookup or the entry pass rather than by its cast-out tracker.
- formal proofs beyond the CI tasks: the cover of two transactions on a line and the remote-die
  tasks run only in `make formal-long`, no remote transaction is shown inside a bound, and no
  property is proved without a bound
- cover points for seven groups of the test plan (local commands, fabric responses, conflict
  rules, fairness, resources full, link and cast-out)

## Measured results

Figures from `make test` and `make test-long` print beside their targets at the end of the run.
The stream figures are for read misses to locally homed lines with a 120-cycle memory, measured
over the middle half of the stream. The intervention figures use 24-cycle links.

| figure | target | measured | measured by |
|---|---|---|---|
| local hit, first data beat after request valid | within 14 cycles | 10 cycles | `make test`, tests `hit_latency` (64 sets per slice) and `hit_latency.full` (full size) |
| streaming misses, one slice, clean victims that no core holds | 70% of 32 B per cycle | 68%, missed | `make test`, test `stream` |
| streaming misses, one slice, changed victims | 70% of 32 B per cycle | 68%, missed | `make test-long`, test `stream.changed` |
| streaming misses, four slices, clean victims that no core holds | 70% of 32 B per cycle | 100% of one 32-byte port for the four slices together, which is 25% of each slice's port (the die's memory port returns one 32-byte beat per cycle) | `make test`, test `stream` |
| streaming misses, UP build, one slice, clean victims that no core holds and changed victims | 70% of 32 B per cycle | 68% and 68%, missed | `make test`, test `stream.up` (clean); `make test-long`, test `stream.up.changed` (changed) |
| streaming misses, one slice, 512 lines, three remote dies on 24-cycle links answering Miss, clean victims that no core holds and changed victims | 70% of 32 B per cycle | 64% and 51%, missed | `make test`, test `stream_fabric` (clean); `make test-long`, test `stream_fabric.changed` (changed) |
| link replay, detection to the good copy, full load with errors | within 64 cycles | 58 cycles | `make test`, unit test `unit.link` |
| link replay of a lone message whose first resend is lost too, each loss repaired in turn | within 64 cycles per loss | missed: delivered 285 cycles after the link took it, against 192, because the ack time-out repairs the lost resend 255 cycles after the nak | `make test`, unit test `unit.link.resend_lost` (in the known-issues list) |
| link crossing, first data beat from the sending link to the far slice, quiet link | none in the requirements (29 cycles in the architecture's budget) | 29 cycles | `make test`, unit test `unit.link.crossing` |
| remote intervention, first beat, remote L2 holds the line | within 80 cycles | 80 cycles with remote-die BFMs, 78 between two real dies; the same 80 and 78 for a line homed on the requesting die | `make test`, tests `fab_intervention` and `sys_latency` |
| remote intervention, first beat, remote core owns the line | within 80 cycles | missed: 86 cycles with remote-die BFMs, 85 between two real dies | `make test`, tests `fab_intervention` and `sys_latency` |
| link replay under one flipped bit in 10,000 fabric flits and dropped and duplicated responses, four dies on 24-cycle links | within 64 cycles, every transaction completes | 57 cycles, the longer of two replays; every transaction completed | `make test`, test `sys_random.rate61` |
| link replay with flips and with drops and duplicates of every message, not only responses, each replay given on 24-cycle links | within 64 cycles | 59 cycles (the one replay of the run, two dies, 72 as run on wires of 30 and 31 cycles); 58 and 59 cycles on four dies (`f21` 58 of 3 replays, `f23` 59 of 9, `f41` 58 of 8, `f61` 58 of 6 on 24-cycle wires; up to 72 as run); every transaction completed | `make test`, test `sys_random.err23`; `make test-long`, tests `sys_random.f21`, `f23`, `f41` and `f61` |
| rejects per request, 16 requesters (four cores on each of four dies) on one line | at most 8 | 4 | `make test`, test `sys_contend` |
| rejects per request, 64 requesters (sixteen cores on each of four dies) on one line | at most 8 | 5, from one seed at four rounds per core, in which 20 of 256 fetches reached the fabric | `make test-long`, test `sys_contend64` |
| line and branch coverage of the RTL | 90% each | met on commit 696903f (the RTL of 23acd92, before the snooper's per-link queues and aborted-snoop drop): 95.8% of lines and 92.9% of branches over 37 unit bench runs and 46 top-level runs of the layout build, without the fabric bench and `unit.pipe`; the target itself fails on the test plan's cover points, 41 of 79 bins hit (feature:coverage) | `make coverage` |
| full-size synthesis at 2.78 ns, MP build | no negative slack | missed: -219.5 ps worst setup slack, total -123,575 ps, 2,587,510 cells on the RTL of commit fe5a7c3; the worst paths run from the link's region-2 receive pass register and the snooper's tracker state through the pipeline arbiter's grant into the snooper's tracker state, the LFC trackers and the core ingress heads (target:full-size-clock) | `make synth` |
| full-size synthesis at 2.78 ns, UP build | no negative slack | missed: -129.4 ps worst setup slack, total -669.8 ps, 1,524,474 cells on the RTL of commit fe5a7c3; every failing path is in the DMA front end, from its registers and from `s_axi_awaddr` into its event and window registers (target:full-size-clock) | `make synth` |
| the link unit alone (`bl2_link`) at 2.78 ns, ports timed like the block's | no negative slack | met: +54.5 ps worst setup slack, 46,480 cells on commit b813db7, on paths from the region-2 transmit stage's sequence base register to its type register | `make synth-unit UNIT=link` |
| synthesized netlist of the reduced build, started from unknown values | passes one top-level test, every control output known from reset on | `layout_e2e` passes in 1,509 cycles (45 s) on the netlist synthesized from commit 9f1b86e, whose RTL is that of 89ec7e5 (846,222 cells, worst setup slack -345.7 ps, `make pnr-synth`), and the known-output checker found no control output unknown from the third clock edge of reset on; the netlist of the RTL after the snooper, arbiter, LFC and ingress repairs has not been run | `make pnr-netlist-test` |
| reduced layout at 2.78 ns | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | missed, on the netlist of `make pnr-synth` at commit 9f1b86e (the RTL of 89ec7e5 synthesized with the slew limit and buffer trees, 846,222 cells, worst setup slack -345.7 ps in synthesis) with the present settings, run by `make pnr-flow` and `make pnr-report`: 1,154,656 cells and 152 macros, every net routed, 0 router DRC violations. Worst slack -624.6 ps setup (output port `core_rsp_valid` from the pipeline's P4 result; -298.8 ps register to register) and -298.3 ps hold (inputs, whose clock tree arrives at up to 1,225 ps against the port clock's 850 ps) at WC, +257.6 ps setup and -62.0 ps hold at BC. The proof of the input netlist against the RTL (`make pnr-equiv-synth`) has not finished (target:layout, target:layout-equivalence). The layout was not run again after the snooper, arbiter, LFC and ingress repairs | `make pnr-flow`, `make pnr-report` |

`make pnr` lays out the reduced build described above: one layout of the whole reduced top,
in which every unit is placed and routed, from `syn/pnr/config.mk` and `syn/bl2.sdc`. The
route is complete with no router DRC violation, but timing does not close: the port paths miss
setup and hold, and some register-to-register paths miss setup at WC (see the results table). When a step of the layout fails, `make pnr` still runs the report check and the
equivalence checks, and fails at the end. `tools/README.rst` gives the flow, the tool versions
and the notes from the layout runs.

The mutant table of deliberate test bugs (`dv/mutants`) and its outcome are described in
`dv/mutants/README.rst`. CI runs every row of the table (`make mutants-ci`), with row 15 waived
by reasoning. The coverage runs, their exclusions, the per-unit figures and the cover points are
described in `dv/README.rst`.

## Known issues

The one known-issues list is `dv/known_issues.txt`. `make test` reads it, so a listed failing
test is reported without failing the run. Missed targets, features not yet built and known
weaknesses stand in the same list, one line and a reason each, and the end of every `make test`
run prints them.

The largest gaps are the missed targets of the results table (one slice's streaming rate, the
remote intervention from a remote core owner, a replay whose resend is lost as well) and the
features not built yet. The
full-size synthesis misses the clock (see the results table), and the reduced layout is routed
but does not close. A remote cast-out that reaches the home after the
reader has used the older line is not discarded, and its data is lost. Only a sender that breaks
conflict rule 1 can cause this.
