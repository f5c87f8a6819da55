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
       |          | |          | |          | |          |   bl2_io (8 DMA trackers)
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
the layout (two slices of 128 KB, four cores, one link) and for proofs (one set, two ways, two
cores) are `bl2_mp_top` with smaller parameters, set in the Makefile (`PARAMS_pnr`,
`PARAMS_formal`).

## Documents

- `doc/interface.rst` specifies everything seen at the ports and registers.
- `doc/architecture.rst` describes the units, pipeline, trackers and budgets.
- `doc/design_review.rst` holds the design review table and the test that covers each row.
- `doc/test_plan.rst` lists the directed, random and measurement tests.
- `model/README.rst` describes the protocol models.
- `include/bl2_regs.h` is the register header for software.
- `tools/README.rst` names the tools behind each make target and their versions.

## Building and testing

| command | what it does |
|---|---|
| `make test` | unit and top-level simulation tests, with measured figures; the test command |
| `make test-long` | the longer random seeds of `dv/tests/tests_long.txt` (outside CI) |
| `make mutants` | the mutant table of deliberate test bugs, each run on a copy (outside CI) |
| `make mutants-ci` | the mutant rows of the units whose share is settled (in CI) |
| `make coverage` | line and branch coverage per unit in Verilator (outside CI) |
| `make lint` | Verilator `-Wall` and slang on both shipped builds, waivers in `rtl/bl2_lint.vlt` |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make model` | the protocol models (outside CI) |
| `make formal` | bounded proofs of single master, inclusion and answer bound on the small formal build (outside CI; fails today) |
| `make synth` | full-size synthesis and timing of `bl2_mp_top` |
| `make pnr` | the reduced build through synthesis, place and route |

`.ci/run` installs what it needs and runs `make lint`, `make test`, `make mutants-ci` and `make elab`.

## Features

Built and tested at the top level:

- core ports with credits per slice and class, legality checks (a reused tag of an outstanding
  request included), exactly one answer to every request, response and XI egress
- local hits, misses from memory with victim choice and cast-out of changed victims
- FETCH_RO, FETCH_EX, FETCH_CEX, PREFETCH, STORE with byte-mask merge, DEMOTE, UNTOUCH
- XI invalidate and demote with acknowledgment collection, the early-response flag, and a
  time-out that fences every core that has not acknowledged
- directory and data SECDED, poison from memory errors, memory writes refused twice kept on a
  poison list that reads compare against
- DMA reads and writes through the AXI slave, partial writes merged under I/O lock, 4 KB and
  WLAST checks (a burst is AWLEN+1 beats, held whole, and a wrong WLAST changes no line), range
  checks answered DECERR, same-AWID write order across slices, and the start hold: a DMA line
  operation that meets another tracker holds the line's start and waits only for the trackers
  that held the line at the meeting
- the DMA buffer window in reserved ways, served by the I/O trackers with no memory access
- DMA line operations over the fabric (FC_IO_READ and FC_IO_WRITE): a read answered from IM data
  or from memory, a write that takes the line over and installs the merged line IM_EX_CH here,
  retry after a reject and SLVERR at the reject limit
- a memory read that times out twice keeps its AXI ID blocked until its late data has been dropped
- the fabric requester and snooper: misses broadcast to every enabled die with snoop credits and
  per-tracker sequence numbers, partial responses combined by rank with an explicit data source,
  remote intervention with XIs at the snooper, exclusive upgrade, memory data from a local or
  remote home, the five conflict rules with FV priority, reject with backoff and a fresh pass,
  the fairness interlock (FV token, FV table with its time-out, admission and start holds, NOTICE
  copies, reserved FV snoop trackers), the reject limit, and remote cast-outs at both ends
- fabric error containment: partial-response and data time-outs with abort and reissue,
  inconsistent sets with the die that made them named, the final-response time-out, late,
  duplicate and stray responses, downed dies, the requester's answer to a query, the lost-credit
  check that takes the link through init, a cast-out sent again when its home does not answer
  within TO_FRESP, and at the snooper the query, the give-up (which invalidates the cores still
  holding the line and writes a poisoned copy of sent IM data) and the flush of a downed die's
  snoops
- the fabric link layer with SECDED, CRC, selective repeat, gap detection at idle flits, a
  neighbour check at link init, and the fabric partition state, in which fills from memory are
  answered POISON until software clears it
- line delete from the registers, poison write-back of an uncorrectable read, the patrol scrub,
  and reserved ways skipped by victim choice and walked when the mask changes
- APB register block with error log, counters (fatal events counted in ERR_CNT) and interrupts

Not built yet, among others:

- the snooper does not discard its speculative home read when a cast-out of the line reaches the
  home in the meantime
- broadcasts are not held while a link goes through the lost-credit re-init, so the re-init
  enters the fabric partition state
- a DMA read served from this die's memory in the partition state is not poisoned
- no formal property is proved: `make formal` fails, because its tasks from reset time out in the
  solver; the same coherence assertions run bound into every top-level simulation, and
  `make coverage` does not yet give figures for every unit

The known-issues list names each gap.

## Measured results

Figures from `make test` print beside their targets at the end of the run. The stream figures are
for read misses to locally homed lines with a 120-cycle memory, measured over the middle half of
the stream. The intervention figures use 24-cycle links.

| figure | target | measured | measured by |
|---|---|---|---|
| local hit, first data beat after request valid | within 14 cycles | 10 cycles | `make test`, test `hit_latency` (reduced and full size) |
| streaming misses, one slice, clean victims | 70% of 32 B per cycle | 64%, missed | `make test`, test `stream` |
| streaming misses, one slice, changed victims | 70% of 32 B per cycle | 51%, missed | `make test`, test `stream` |
| streaming misses, four slices | 70% of 32 B per cycle | 100% | `make test`, test `stream` |
| link replay, detection to the good copy, full load with errors | within 64 cycles | 59 cycles | `make test`, unit test `unit.link` |
| remote intervention, first beat, remote L2 holds the line | within 80 cycles | 87 cycles with remote-die BFMs, 97 between two real dies, missed after two attempts | `make test`, tests `fab_intervention` and `sys_latency` |
| remote intervention, first beat, remote core owns the line | within 80 cycles | 93 cycles with remote-die BFMs, 106 between two real dies, missed after two attempts | `make test`, tests `fab_intervention` and `sys_latency` |
| link replay under one flipped bit in 10,000 fabric flits and dropped and duplicated responses, four dies | within 64 cycles, every transaction completes | 57 cycles, all completed | `make test`, test `sys_random.rate61` |
| rejects per request, 16 requesters (four cores on each of four dies) on one line | at most 8 | 3 | `make test`, test `sys_contend` |
| rejects per request, 64 requesters (sixteen cores on each of four dies) on one line | at most 8 | 5, from one seed at four rounds per core, in which 18 of 256 fetches reached the fabric | `make test-long`, test `sys_contend64` |
| line and branch coverage of the RTL | 90% each | 88.4% of lines and 85.1% of branches of the units that sixteen unit benches reach, missed; no figures for the top-level tests, `unit.pipe` or `unit.fabric` | `make coverage` |
| full-size synthesis at 2.78 ns | no negative slack | -505 ps worst setup slack, 2,126,288 cells, missed; the worst paths run from the pipeline into the snoop trackers and from the link receive queues into the snooper, which have had no timing work (-174 ps before the fabric units landed) | `make synth` |

`make pnr` has not been run on the shipped RTL. The mutant table of deliberate test bugs
(`dv/mutants`) and its outcome are described in `dv/mutants/README.rst`. CI runs the rows of the
units whose share is settled (`make mutants-ci`), and `make mutants` runs them all. The coverage
runs and why the figures stop short are described in `dv/README.rst`.

## Known issues

The one known-issues list is `dv/known_issues.txt`. `make test` reads it, so a listed failing
test is reported without failing the run. Missed targets, features not yet built and known
weaknesses stand in the same list, one line and a reason each, and the end of every `make test`
run prints them. The largest gaps:
the remote intervention misses its 80-cycle target, one slice streams at 64% against 70%, the
design as shipped misses the clock by 505 ps in synthesis and has not been through layout, no formal property is
proved, coverage is below 90% with no top-level figures, and a snoop of a line that a local miss
chose as its victim is rejected where the specification answers it from the directory.
