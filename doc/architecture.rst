============================
Benson-L2 microarchitecture
============================

Benson-L2 is built as four independent slices with a thin layer of die-level units around them.
A line maps to slice ``PA[7:6]``, and the same slice on every die handles it, so no message ever
passes between slices. Each slice is its own coherence domain with its own pipeline, directory,
data array and trackers. The die-level units only multiplex: core ports, links, the memory
master, the DMA slave and the registers.

This note describes how the block is built. What is seen at the ports, including the protocol
rules, is in the Benson-L2 interface specification, and this note does not repeat it.

Units
=====

::

    bl2_mp_top / bl2_up_top
      bl2_die
        bl2_cif            16 core ports, ingress queues, credits, legality, egress, XI mux
        bl2_slice x4
          bl2_pipe         arbiter, P0 to P8, tracker compare, holds, victim choice, scrub
            bl2_dir        directory and PLRU arrays, tag ECC, init sweep
            bl2_data       data banks, SECDED, merge, poison
          bl2_pipe_mnt     line delete, reserved-way walk, poison write-back
          bl2_lfc          48 core-request trackers, linked lists
          bl2_xi           16 XI slots, ack collection
          bl2_home_slice   16 cast-out trackers, memory requests of the slice
          bl2_io_trk       8 I/O trackers
          bl2_freq         fabric requester (MP)
          bl2_fsnp         snoop queue and 16 snoop trackers (MP)
          bl2_fab_mux x3   requester and snooper onto each link (MP)
        bl2_home_axi       AXI master, 48-line posted write buffer
        bl2_io_front       AXI slave, burst split (one per slave port)
        bl2_ras            APB registers, event log, counters, fence, link enables
        bl2_link x3        link layer (MP)

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - unit
     - boundary
   * - ``bl2_cif``
     - Owns everything per core. It holds a two-entry queue per core, slice and class, checks
       legality, and offers each slice one fetch and one store per cycle, chosen round-robin over
       cores. A fetch is not offered while an older store-class request of the same core to the
       same line is queued. On the way out it owns the response egress (two line slots per core and
       slice, and one fill slot per core and slice that the slice fills from its return bus) and
       the XI output register per core, which drives the core's XI port. It will not take a
       slice's XI for a core while a grant of that line to that core sits in the egress or
       arrives from the pipeline. A fill of the line that takes its fill slot in the cycle of
       the take keeps the XI in the register, not yet offered, until the fill has left.
   * - ``bl2_pipe``
     - One pass per cycle. Arbitrates seven pass classes (new request, store, re-pass, snoop, I/O,
       cast-out install, maintenance), compares the pass's line and victim against every active
       tracker, reads and writes the directory and drives the data banks. Each pass owner gets a
       result at P4. The victim choice (``bl2_pipe_plru``) skips ``DEL``, ``RSV``, ``IOLOCK`` and
       pinned ways and the ways named in ``RSV_WAYS``. The arbiter also offers the patrol scrub.
   * - ``bl2_dir``
     - Directory and PLRU arrays, SECDED per way and the init sweep.
   * - ``bl2_data``
     - Eight banks by ``set[2:0]``, SECDED per 64 bits, merge within a pass, poison as a stored
       check pattern.
   * - ``bl2_pipe_mnt``
     - The maintenance sequencer of the slice: line deletes, reserved-way walks and poison
       write-backs, offered to the pipeline's maintenance class.
   * - ``bl2_lfc``
     - Core-request trackers from admission to the core's last beat, per-address linked lists,
       LC promotion, fill and response sequencing. Holds the tracker data buffers.
   * - ``bl2_xi``
     - Takes jobs with a core vector, sends one XI per core, collects acknowledgments, reports
       completion and early-response eligibility, times out and asks for a fence.
   * - ``bl2_freq``
     - Broadcast, partial-response check, combine, retry, fairness token, snoop credits and FV
       table for the LFC and I/O trackers of its slice.
   * - ``bl2_fsnp``
     - Snoop queue (24 per link), snoop trackers (16), conflict rules, data sourcing,
       combined-response apply, IM and home protection, incoming cast-outs.
   * - ``bl2_home_slice``, ``bl2_home_axi``
     - Cast-out trackers per slice, memory requests, the die's AXI master and posted write buffer.
   * - ``bl2_io_trk``, ``bl2_io_front``
     - DMA bursts split into line operations at the front, lines served by eight trackers per slice
       under ``IOLOCK``, AXI ordering restored at the front.
   * - ``bl2_link``
     - Framing, ECC and CRC, message numbers, selective repeat, link init, and the multiplexing of
       four slices onto one link.
   * - ``bl2_fab_mux``
     - One per slice and link. Joins the slice's requester and snooper onto the slice port of the
       link, keeps the order of the data tags they send so that each data message follows from
       the unit that owes it, and routes received messages to the unit they are for.
   * - ``bl2_ras``
     - Registers, event arbiter and first-event log, counters, interrupts, core fence and link
       control. Starts line deletes and reserved-way walks in the slices and collects their end.

Shared encodings live in the include files under ``rtl/include``: commands and status
(``bl2_cmd.vh``), directory states (``bl2_dir_state.vh``), fabric messages and flits
(``bl2_fabric.vh``), pass classes and results (``bl2_pass.vh``), sizes (``bl2_defs.vh``) and
registers (``bl2_regs.vh``).

Arrays and macros
=================

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - array
     - per slice at full size
     - implementation
   * - directory
     - 4096 sets x 16 ways x 56 bits (28 tag, 4 state, 16 vector, 8 SECDED)
     - single-port SRAM macros
   * - PLRU
     - 4096 x 15 bits, apart from the directory so that a hit never writes it
     - 1R1W register-file macros
   * - data
     - 65,536 lines x 2 beats x 288 bits, 8 banks by set
     - single-port SRAM macros
   * - tracker buffers
     - one line per LFC and cast-out tracker
     - 1R1W register-file macros
   * - I/O tracker buffers
     - one line per I/O tracker, one RAM per byte lane and beat
     - flops behind the 1R1W wrapper
   * - snoop read slots
     - one line per slot, eight slots shared by the 16 snoop trackers
     - flops

All RAMs sit behind two wrappers (``bl2_ram_sp``, ``bl2_ram_1r1w``). An array over 4096 bits maps
to the ASAP7 fakeram or fakeregfile macros and a smaller one stays in flops. Read data is valid
only in the cycle after the read, as it is on the macros, so each reader captures it. The macros
have no write mask. The data array therefore merges by reading the beat in the pass and writing
it back, and the directory writes whole sets.

A bank does one beat per cycle, and a line's two beats take two consecutive cycles of one bank.
The data array is never read before it is written, so only the directory is swept after reset.

Pipeline
========

A pass granted at P0 in cycle t is in stage Pk in cycle t+k. The directory work ends at P4, and
the data work runs on to P8 for passes that write the array after reading it.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - stage
     - work
   * - P0
     - arbitration over the pass classes, holds, egress slot and cast-out tracker reservation
   * - P1
     - directory and PLRU read, compare against every tracker's line, victim and pinned way
   * - P2
     - SECDED check and correction of every way of the set, tag match and available ways
   * - P3
     - hit way and state, victim choice, decision, response port check
   * - P4
     - directory and PLRU write, result to the pass owner
   * - P5
     - first data beat read, first tracker buffer read
   * - P6
     - second beat read, first beat out (core egress, tracker buffer or cast-out), merge
   * - P7
     - second beat out, merge write or first fill beat written
   * - P8
     - second fill beat written, store-class answer

Each pass books the data bank, the core response port and the tracker buffer read port at fixed
offsets from P0 (a hit reads the bank at 5 and 6 and answers at 6 and 7, a fill reads the victim
at 5 and 6 and writes the new line at 7 and 8, a store reads at 5 and writes at 7). A candidate is
held at P0 while:

* an older pass to the same set is in P1 to P4, so there is no directory bypass (a store's merge
  write at P7 needs no longer hold, because a later pass to the set reaches the bank three cycles
  after it at the earliest),
* the pass in P3 uses the same directory bank, since its P4 write would meet the P1 read,
* an older pass has booked the same data bank, response port or buffer port at an overlapping
  offset,
* the core has no egress slot left, for a pass that can answer a core,
* no cast-out tracker is free, for a fill,
* for a fill or a delete, the pass in P1 is also a fill or a delete, because both may send a
  victim on the cast-out port.

The classes are served round-robin among the candidates that are not held. A class that is not
held but loses the grant is marked as waiting until it is granted or stops requesting, and
waiting classes are served ahead of the round robin, oldest first. Counted from its last grant,
or from a cycle in which it did not request, a class is therefore passed over in at most six
cycles in which it is not held, however its holds come and go. The bound does not cover a class
whose holds never clear while other classes are granted. A first pass does not book the response
port at P0, because most first passes of a stream miss. If it hits and finds the port taken, it
returns ``RC_HOLD`` with no state change and the tracker comes back as a re-pass, which books the
port and is never held at P3.

A local hit sends its first beat out at P6, and the egress register drives it to the core one
cycle later. A tracker that already holds its line protected and knows the way skips the
directory (``PT_DIRECT_RD``). A snoop tracker sourcing data after its XI acknowledgments uses
this. A response from a tracker buffer (``PT_RESPOND``) also touches no array.

The directory keeps all ways of a set in one row of a single-port macro, in four banks by the low
set bits, with eight check bits per way. A corrected way is written back by the pass. A way that
is uncorrectable, or holds an undefined state code, becomes ``DEL``. Victim choice takes the
lowest invalid way that is available, and otherwise walks the 15-bit PLRU tree of the set, turning
away from any half with no available way. Grants and fills touch the tree, other passes leave
it. Poison is stored as a beat whose check bits are all inverted, which decodes as uncorrectable
in every word and is reported as poison rather than as a new error.

Patrol scrub is a maintenance pass offered once ``SCRUB`` cycles have passed since the last one,
while no other maintenance waits. The arbiter counts up from each scrub grant and compares the
count with the register, so a new value applies at once and 0 stops the walk. The passes walk
every way of every set. A scrub of a valid way that no tracker pins reads both beats and writes
them back corrected, or poisoned when a beat was uncorrectable, so that each error is logged once.

Maintenance sequencer
---------------------

Each slice has a maintenance sequencer (``bl2_pipe_mnt``) in front of the maintenance pass class.
It runs one entry at a time, either a line delete from ``DEL_CTRL`` or one step of a reserved-way
walk, and holds one poison write-back request. Its passes carry a kind in the status field (delete
to ``DEL``, reserve to ``RSV``, or free ``RSV`` to ``INV``).

* The delete pass reads the named entry at P3. A pinned way or an ``IOLOCK`` line answers
  ``RC_CONFLICT`` and the sequencer passes again 16 cycles later. A line with cores answers
  ``RC_XI``. The sequencer then holds the line as an active tracker does, posts an invalidate job
  on the XI engine's I/O job port with job number 32, and passes again after the job completes,
  carrying the vector so that the pass clears those bits first. A line with no cores is written
  with the target state in that pass. A changed line is read at offsets 5 and 6 into a cast-out
  tracker reserved at P1, exactly as a changed victim is, so every delete pass is held at P0
  until a cast-out tracker is free.
* While it works on an entry the sequencer pins that way in the P1 compare, so victim choice
  skips it. It never meets its own pin or hold, and neither do the scrub and write-back passes.
* A walk visits every set and, in each, the ways whose ``RSV_WAYS`` bit changed. Victim choice
  also skips every way named in ``RSV_WAYS``, so the walk can run under traffic.
* The data path asks for a write-back when a read lane finds a new uncorrectable beat in a pass
  that neither writes the entry (scrub, store or DMA merge) nor casts it out. The write-back is
  a scrub pass with the poison flag set (tracker number 2). It acts only while the line is still
  in its way, logs no data event, and is told to come back while the way is pinned.

A delete pass that answers ``RC_CONFLICT`` also makes the sequencer claim the way's line in the
P1 compare, as a waiting DMA operation does (``mnt_claim_valid``), until the entry is finished.
The claim holds only passes that would start a new holder, so the trackers already on the line
finish and the delete waits for them alone. Holding the line as an active tracker that early
would refuse the re-passes of the tracker it waits for, so the full hold still starts only at
the XI pass.

DMA buffer window
-----------------

The DMA front end decodes the window (``RSV_BASE``, ``RSV_SIZE``) and sends a window read or
write to the slice of window line ``n`` as an I/O job with ``io_job_win`` set. The job's line
field then carries the window line index ``n`` counted from the base, not an address.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - port
     - width
     - meaning
   * - ``io_job_win``
     - 1
     - the I/O job is a window access; the line field holds the window line index

The slice serves such a job with one I/O pass with ``io_pass_win`` set and ``n`` in its line
field, so the set bits and with them every P0 hold are those of set ``n[13:2]``. The arbiter picks
the ``n[17:14]``-th way named in ``RSV_WAYS`` into the way field. At P3 the pass ignores the
tracker compare and writes no directory entry. A read reads both beats to the tracker, and a write
writes the tracker buffer's beats, merging them over the array beats when it has strobe holes, as
a DMA write does. An entry that is not ``RSV``, or a rank past the reserved ways, gives
``RC_ILLEGAL``, which the tracker answers ``SLVERR``. An I/O tracker that serves a window job must
not export it as an active line, because the index is not an address.

The I/O tracker keeps ``io_job_win`` for the life of the job and drives ``io_pass_win`` with
its passes. It never exports a window job as active, victim or claimed, and a window job orders
only behind older window jobs of the same index.

Trackers and linked lists
=========================

Core requests on one line from local cores are served in arrival order. The P1 compare finds the
tail of the line's list, the new tracker links behind it, and only the head makes passes. A tracker
is active on its line from its first pass as head until it completes, and only active trackers
protect a line.

Two timing cases in the list needed care, and the pipeline model found the first:

* A tail can complete between a new pass's P1 compare and its P4. Completions are therefore
  compared against the new-request passes in P2 to P4, and a pass whose tail has gone becomes
  head and passes again instead of linking. Otherwise nothing would wake it.
* A head woken from its list is not active until its pass, and its pass compares only against
  active trackers. A miss may choose its line as a victim meanwhile, and the head then links
  behind that miss.

Store-class requests take no tracker. A store, demote or untouch makes one pass from the head of
its ingress queue, which keeps one core's stores in order and keeps stores from waiting behind
fetches that wait for an XI. A store from the exclusive owner is performed even while other
requesters wait on the line, because the owner must drain its stores before it can acknowledge
the XI they are waiting for.

A DMA line operation whose lookup meets an active tracker waits 16 cycles and passes again. From
that first meeting its I/O tracker exports a claim on the line (``io_claim_valid``) until it
frees. The P1 compare matches a claim only against passes that would start a new holder: a core
lookup (``PT_FETCH`` from a first pass or a re-pass whose status field is ``FK_ALONE``) and a
snoop queue lookup (``PT_SNOOP``). Such a pass gets ``RC_CONFLICT``, so the LFC head backs off and
gives up its activity, and the snooper answers IM Reject. Finish, fill, respond, apply and direct
read passes, the lookup after a combine (status ``FK_UPGRADE`` or ``FK_UPGRADE_CH``), stores,
cast-out installs and maintenance passes do not see the claim, because they belong to trackers
that already hold the line and would otherwise deadlock against the DMA operation that waits for
them.

A miss chooses its victim in its first pass, skipping every way pinned by an active tracker (each
tracker on a resident line exports its set and way). It protects the victim line from local
requests until the victim has left the directory and the array. Snoops of the victim are answered
from the directory until the miss has combined non-reject, because the P1 compare counts a victim
against a new snoop only once the requester shows that combine (or that the set is about to
combine). A snoop that takes the line pins its way, and a directory pass that finds its way held
by a snoop tracker chooses another victim in that pass (``RC_NEW_VICTIM``). The tracker then
sends the new victim's XIs and makes the directory pass again, keeping its data and its hold on
the fabric. With every other way held it passes again later.

Fill path
---------

A miss must not stretch its memory latency by its fill. The fill is therefore split into a
directory step, a bank step and a response step, and the core-request tracker leaves before the
bank step when it can. The list below is the whole design of this path. Only part of it is
built, as the paragraphs after the list say, and the known-issues list names the rest
(``feature:fill-without-tracker``).

* The victim's XI invalidates go out at the lookup pass. The victim stays in the directory,
  protected by the miss, until every acknowledgment is in, so the owner's stores to it still
  merge there.
* The new line's entry (tag, state and the requester's bit) is written by one directory pass once
  the outcome is known and the victim's acknowledgments are in. When no broadcast is needed and
  the victim has no core copies, this is the lookup pass itself. Otherwise it is one further pass
  after the non-reject combine or after the last acknowledgment, whichever comes later. A changed
  victim is handed to a cast-out tracker in that pass, and the cast-out tracker reads it by a
  direct bank read into the posted write buffer. The further pass is built only where an IM die
  is the source, and the cast-out tracker's own read is not built.
* From the directory pass to the bank write, a fill entry holds the line (not built). The fill
  entries are a pool per slice, apart from the core-request trackers and sized from the
  streaming budget (about 43 in the UP build). The P1 compare covers them, so every pass on the
  line waits for the bank write, the new owner's stores included. The bank write waits only for
  the data and for the victim read, never for a core, so no store can close a loop through it.
  Scrub and every direct reader skip a way that a fill entry holds.
* The new line is written by a direct bank write with no directory pass, once its data is in and
  the victim has been read (not built, the bank write is a re-pass).
* The core's data goes from the receive path (memory return or fabric) straight to its response
  egress, in parallel with the bank write. It leaves only after the directory pass, so the
  directory names the line and the core's bit before the first beat is sent and inclusion holds
  in every cycle. Data that arrives before the directory pass waits in the tracker buffer and
  leaves after that pass.
* The core-request tracker is released once its core has taken the last beat, a fill entry holds
  the line, no memory read issued under its ID is outstanding, and its broadcast owes no final
  response, resend or credit. A memory read still in flight would otherwise land in the buffer of
  the tracker's next request, and a broadcast still owing finals would lose their credits. A
  streaming miss owes nothing once its data is in, because Miss answers are final.
* The memory read of a locally homed miss is issued in the cycle after its lookup result in the
  UP build, and with its broadcast in the MP build.

Built in full, a miss would cost its lookup pass, at most one directory pass and its direct bank
accesses, and a streaming miss of the UP build whose victim has no core copies its lookup pass
only. As built, that miss also makes a bank write pass.

As built, the path above serves a miss that needs no broadcast, that is every miss while no
die is up for the fabric and every miss of the UP build, whose victim has no core copies:

* The lookup writes the new entry (``RC_INSTALLED``). A changed victim is read at offsets 5 and 6,
  which a first pass books for a hit anyway, into a cast-out tracker that the lookup takes at P3
  (``pipe_co_take``). The lookup does so only while three trackers are free beyond the
  reservations (``home_co_spare``), because a fill or a delete granted in the two cycles before
  may not yet be counted, and only while the cast-out port is free at P6 and P7: the pass ahead
  of it sends no victim and the pass behind it is no fill or delete. Otherwise the miss fills by
  one fill pass, as described below.
* While no die is up, the arbiter grants lookups at least two cycles apart, so that two
  lookups with changed victims never meet on the cast-out port.
* The core-request tracker stands in for the fill entry. It keeps the line, its way and the
  victim protected until its bank write is granted, and a ``STORE`` to a line whose entry is
  written and whose bank write is not yet granted waits at P0 (``lfc_fill_hold``). A ``DEMOTE``
  or ``UNTOUCH`` touches no bank and passes in its turn, so that one sent beside the core's own
  fetch of the line still finds that fetch's tracker.
* The bank write is a re-pass (``PT_FILL`` with status ``FK_WRITE``) that reads the tracker buffer
  at offsets 5 and 6 and writes the way at 7 and 8. It answers no core and takes no egress slot.
  Against core passes it drops the set hold and keeps only a line hold, so a pass on its line
  is granted at least four cycles after it and reads the bank after the write. Scrub, delete,
  snoop, I/O and cast-out passes keep the set hold against it.
* Each core has one fill slot per slice in its egress. The first beat of an installed line takes
  the slot from the return bus when it is free, and the second beat follows. The core sees the
  line once both beats are in, so that the two leave back to back, and the slice's line slots
  wait behind it. A line whose first beat finds the slot taken is answered from the tracker
  buffer by a response pass after its bank write is granted.
* The slot stores a beat's tag, line and data in the cycle after the beat, from a copy of the
  slice's fill bus that the core interface keeps for all cores. The enables are the slot's own
  flags of the cycle before, so the slice's late fill choice drives only the flags. The port
  reads these fields from the cycle after the second beat on, when both beats are stored, and
  in the cycle after the first beat the XI compares take the line from the copy.
* The bank write needs both beats, so once it is granted the whole line is in the fill slot.
  The tracker is freed at that grant, and its successor in the list starts then. The egress
  holds XIs to the line while the fill slot holds it, so no XI reaches the core ahead of its
  data, and the P1 compare treats a line in a core's fill slot (``lfc_fslot_valid``) as that
  core's own fetch, so an ``UNTOUCH`` from the core keeps its bit. The unit drops the result of
  the bank write, which arrives after the tracker may have been reused. A tracker whose line
  went by a response pass is freed once its core takes the last beat.

A miss whose combine names an IM die as the source (fill kinds ``FK_MASTER``, ``FK_MASTER_CH``
and ``FK_CEX_LC``) writes its entry by a directory pass of its own, the entry pass. Such data is
never reissued after the combine, only poisoned on a time-out, so the entry can be written before
it arrives:

* The entry pass is a ``PT_FILL`` re-pass with the record bit ``PF_ENTRY`` set. It starts in the
  cycle the tracker hears go, or later once the victim's acknowledgments are in, and only when
  no fabric beat of the attempt arrived before the go. It writes the entry and reads a changed
  victim into a cast-out tracker as a fill pass does, but books neither the tracker buffer nor
  an egress slot, and answers ``RC_INSTALLED``. The requester's hold of the line ends at that
  result, as it ends at a fill pass.
* Fabric beats that arrive from the go on take the core's fill slot while it is free. The slot
  holds the line until the entry pass reports. The port's arbiter sees only registered heads,
  but while no other response of that core waits it chooses a held line ahead of its report,
  and the egress then shows it in the cycle of that P4 result, so the core's first beat and the
  directory write share a cycle. Only the port's valid follows the report in that cycle. If the pass fails
  (no way, a new victim, a victim read not booked, a conflict), the slot drops the line, which
  the core never saw, and the attempt fills by one fill pass with its data as below. A held
  line does not hold the slice's line slots for that core back, because the entry pass may wait
  in the re-pass port behind a response pass that needs one of them. A build that held them
  hung in ``sys_random.err23``.
* From the entry pass on, the tracker behaves as one whose lookup wrote the entry: the bank
  write follows once both beats are in, store-class passes on the line wait for its grant, and
  the tracker is freed at that grant when its line is in the fill slot. A tracker freed there
  is not admitted again while the requester still holds its broadcast (final responses, resend
  or credit) or its own memory read is outstanding.

Not built yet: the directory pass after a combine with memory as the source or after the
victim's acknowledgments of a miss that needs no broadcast, the separate pool of fill entries, a
direct bank write outside the pass slots, and the cast-out tracker's own bank read. Every other
miss that broadcasts, or whose victim has core copies, fills by one fill pass once the data, the
combine and the acknowledgments are all in. That pass writes the entry, reads a changed victim
into a cast-out tracker reserved at P0, writes the new line and sends the core's data from the
tracker buffer at P6 and P7, and its tracker holds the line until the core takes the last beat.

A line homed here that comes over the fabric (an IM die sources it) fills without waiting for the
memory read issued with the broadcast. That read's beats are dropped at the tracker buffer, and
the tracker is not admitted again, nor makes a new lookup, until both have returned. This is the
release rule for memory reads above, applied to the core-request tracker as built.

XI engine
=========

The XI engine has 16 slots per slice. A job names a core vector and a kind (invalidate or
demote). It sends one XI per core in the vector through the ingress unit's XI mux, collects the
acknowledgments and reports completion to the tracker. It flags a job eligible for early response
when the job only invalidates read-only copies and every XI has been accepted at its core port.
The tracker then makes its next pass at once and writes the final state. A core's directory bit
is cleared only by that pass. A job that is not complete within ``TO_XI`` reports the cores still
missing to the RAS unit, which fences them, and the job completes.

A job that arrives while no other job is offered or waiting goes to the offer register in its
intake cycle, a snoop or I/O job ahead of an LFC job that arrives with it. A job completes on the
state its slot takes at the next edge, so the last acknowledgment is reported to the tracker in
the cycle after it reaches the engine. The completion and early-response choices read only the
slots and the acknowledgment notices. A take moves a core of the offered job from pending to
outstanding and so never completes a job, and the takes, which arrive late through the core
interface, only trim the offer.

Fabric requester and snooper
============================

The requester (``bl2_freq``) serves the LFC and I/O trackers of its slice. It keeps per tracker
the broadcast state, the 8-bit sequence number, the partial responses seen per die, and the
credits owed. It checks the partial set for consistency, combines it, picks the data source and
sends the combined response. It keeps the slice's fairness token, a queue of rejected requests in
reject order and the FV table of the other dies. Snoop credits are counted per target die.

The snooper (``bl2_fsnp``) takes broadcasts from the links into its snoop queue, one broadcast a
cycle. Each link has 24 entries of its own, one per credit that its die can hold toward the slice
at the ``SNP_CRD`` maximum. A credit comes back only with the final response, so every broadcast
that the credits of all dies allow must fit at once. The entries are served in arrival order, which a
queue of link numbers keeps (24 entries per link, 2 bits each). Split by link, each flop array
of 24 entries of 67 bits stays under the 4096 bits above which an array goes to the macros. A
snoop makes one pipeline pass. If its answer needs no further action it leaves with a
final partial response. Otherwise it takes a snoop tracker, which sends XIs through the XI
engine, sources data by a direct bank read after the acknowledgments, waits for the combined
response and applies it in a second pass. Three of the 16 trackers are reserved, one per other
die, for that die's FV request. Incoming cast-outs go to a separate intake at the home
(``bl2_fsnp_co``) with four line buffers per slice.

Beside each link's queue the snooper keeps one entry per requester tag of that link's die
(56 entries of a valid bit, the die and slice fields and the sequence number). An ``ABORT`` that
finds no tracker writes the entry of its tag. The queue keeps its head in a register and reads the
entry for the next head a cycle early, with that cycle's writes passed through, so the pass issue
sees a registered flag that drops the head without a pass. The head itself now comes from a flop
and not through the queue's read multiplexer, so the pass issue gains only that flag. The entry
is read once a cycle, for the head that a pop would bring (or for the broadcast pushed into an
empty queue). A head that stays keeps its flags, which change only with an ``ABORT`` of its own
tag in that cycle or with the link going down, so it needs no read. The pop comes late from the
pipeline arbiter and only picks between the two sets of flags.

A broadcast is taken only into a link queue with room, and the queue of link numbers cannot
fill before the link queues do, so both write a broadcast without waiting for the pop. The
region-2 output queues are kept from filling by the room count. Each writes its free tail entry
in every cycle, so neither the late push nor the pop reaches the entries' write enables.

The sends form their message choice from the registered tracker states alone. The data tag that
the last array beat of a line makes due in the same cycle is formed apart, for the tracker that
the beat names, and it wins when no tracker numbered below it has a message. The beat comes
late from the pipeline's P6 and P7 valid bits and only picks between the two at the end.

A snoop already taken for its pass is checked beside the eight flight slots that carry it from P0
to its P4 result. Each slot keeps an aborted flag, set by an ``ABORT`` that finds no tracker and
matches the slot's link, tag and sequence number. In the grant cycle the ``ABORT`` is compared
with the queue head, and in the result cycle the match of the result's own slot is used at once.
A flagged result sends no partial response, takes no tracker and marks no local request lost.
That result-cycle match puts the combined-response decision (the compare with the 16 trackers
that makes an ``ABORT`` untracked) in front of the tracker take.
Queue results come back in grant order, because every pass reaches P4 four cycles after its
grant, so the entry of the oldest slot is read into a register a cycle ahead of its result.
The slot at the grant pointer takes the queue head and its aborted flag in every cycle, granted
or not, and a grant only moves the pointer on. That slot is never in flight, because at most
five passes are, so the late grant stays off the slots' write enables.

A snoop tracker is taken by a queue result that needs one. The fields it keeps (link, tag,
sequence number, line, way, core vector, role, XI vector and kind, and the CH and LC flags)
depend only on the result and what its pass found, never on the conflict rules, and every free
tracker loads them from every result. The take itself, which waits for the conflict rules and
the aborted check, only writes the state of the tracker it picks, and its read slot when it
keeps the beats of its own pass. That is the lowest free tracker the snoop may use whose read
slot is free, or else the lowest free one, picked one-hot.
A free tracker holds its give-up, dead, flush, memory and stale flags and its combined-response
timers at zero, so it starts from zero when taken.

Both units are wrappers of parts split by function. The tracker and cast-out arrays pass between
the parts as flat buses, and the sizes, states and shared functions of each unit are in
``bl2_freq.vh`` and ``bl2_fsnp.vh``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - part
     - holds
   * - ``bl2_freq_trk``
     - Tracker state and its update, link state and snoop credits, the final-response,
       partial-response and data time-outs, the holds for the snooper and the lost-credit check.
   * - ``bl2_freq_send``
     - Fairness (around ``bl2_freq_fv``), the broadcast send stage, the combined-response send and
       the region-1 and region-2 output multiplexing.
   * - ``bl2_freq_rx``
     - Region-2 decode per link, queries, the data-tag queues, fabric data into the LFC buffer and
       the poisoned fills.
   * - ``bl2_freq_combine``
     - The combine of a partial set and the go and reject answers to the LFC and I/O trackers.
   * - ``bl2_freq_co``
     - Remote cast-out entries, their send engine and the answer time-out.
   * - ``bl2_freq_evt``
     - The requester's events toward the log.
   * - ``bl2_fsnp_intake``
     - The snoop-queue intake and the region-2 output queues per link.
   * - ``bl2_fsnp_sq``
     - One link's snoop queue with its head register and the entries of its aborted broadcasts.
   * - ``bl2_fsnp_pass``
     - Snoop-queue passes, the conflict rules on their results and the partial responses.
   * - ``bl2_fsnp_trk``
     - Snoop tracker state and update, combined responses, memory reads, tracker passes, XI jobs,
       the combined-response time-outs, incoming cast-outs (``bl2_fsnp_co``) and events.
   * - ``bl2_fsnp_send``
     - Tracker messages (data tags, final responses and queries) and the data send.

The requester registers the link state, the hold after lost credits and the link enables as they
arrive from across the die, so it sees a link come up or go down one cycle after the link does.
Its broadcast and combine update the chosen tracker from the arbiter's one-hot grant, and the
data-tag queues keep their head in a register. Every tracker decides its own combined response,
data source and fill kind from its own registers in parallel with the combine arbiter, so the
arbiter's grant only selects which tracker writes its decision. The event log takes the chosen
tracker's decision through a one-hot selection. The data select names the returning LFC tracker
one-hot, from the decode of each data-tag queue head, and the LFC forms every tracker's fill slot
state ahead of the return, so the fill response is one AND-OR of that tracker's fields. Each
core's fill slot is taken by an AND-OR over the trackers of that core, and the re-pass port's
bypass reads the ready tracker's fields by a one-hot select (the return's pick, or the go's decode).
The requester also hands the LFC each source's tracker (every link's data-tag queue head and the
poisoned fill) apart from the select that picks one source. The LFC reads every source's core
number, bypass state and open flag from that head, so the select only chooses among them, and
only those few bits load the head's decode, which also leads to the select. A memory return is
decoded from the home's own number rather than from the return bus that the requester's number
joins. The takes go to the core interface as one bit per core and beat.

Every wait in the requester and snooper has a timer from the RAS registers. The timers are
ordered so that a snooper gives up before the requester does.

As built, the two units carry the main path:

* A miss or an upgrade with an enabled die broadcasts from a one-entry send stage, with snoop
  credits per link that are reloaded at link init and returned by the first final response. A
  locally homed miss starts its memory read with the broadcast and fills only after a non-reject
  combine. A remote home reads memory when the combined response names it.
* A set combines in the cycle after its last partial response arrives. In that cycle the
  combined response goes into the send register of each link that owes no older one, and a
  non-reject combine that waits for no final response tells the LFC go when no other go is due.
  Otherwise the response waits in the tracker for its link, and go for its turn.
  The combine decides on the set as it stood before that cycle. A partial response for the same
  tracker that arrives in the combine cycle (a second copy) is not recorded, and the tracker
  reports it to the event register as a stray (``rx_pr_cb``), as if it had come after the combine.
* The snooper answers Miss and RO Hit in its pass. A hit that needs XIs or data takes a snoop
  tracker, which posts its XI job on the XI engine's I/O job port (job numbers 16 and up), sends
  the data tag and line, applies the combined response in a second pass and sends the final
  response. A snoop pass books the data bank as a core lookup does, and an IM hit reads both beats
  at P4 to P6. When the answer needs no XI and the new tracker's read slot is free, the tracker
  keeps those beats. Otherwise they are dropped, and the tracker reads the line by a direct read,
  as a tracker does after its acknowledgments, which it offers in the cycle its XI job reports
  completion. The tracker passes (apply passes and direct reads) are offered by the lowest
  tracker that has one, picked one-hot, and its line, way, XIs and apply status reach the
  pipeline arbiter through an AND-OR select. A direct read skips P0 to P3 and enters at P4 in
  the cycle after it is offered, when P3 is empty, its bank is free at P4 and P5 and the tracker
  data port is free at P6 and P7. No pass to its set is granted in that cycle. Otherwise it
  takes its turn at P0 and passes through P1 to P3 unused. The data tag is queued in the cycle
  the last beat arrives from the array, and the line follows it on region 1.
* Conflict rules 1 to 5 are applied in the snoop pass, rule 3 by the FV flag of the local
  request's open broadcast and then by die id. Each requester entry is compared with the
  result's line on its own, and where several open entries match, the highest numbered one is
  picked one-hot for the lost mark. Rule 3 takes the FV flag of that entry from a tree of pairs,
  in which the upper half wins where it has an open match, to keep a chain over all the entries
  out of the partial response. The snooper's lost mark is registered, so the
  requester stops showing a request as open from the cycle it may combine, and a combine also
  takes a lost mark that arrives in its own cycle. A rejected request releases its line while it
  waits, collects the finals of its attempt, backs off and makes a fresh directory pass. Late
  fabric data is dropped by sequence number.
* The fairness interlock sits in ``bl2_freq_fv``. Rejected requests queue in reject order, and
  only the oldest holds the slice's FV token and rebroadcasts with FV. The token is a register
  of the queue head, so the next request in the order takes it one cycle after the head leaves.
  The FV table keeps one
  entry per link, set by a snooped FV broadcast and cleared by its non-reject combined response,
  its NOTICE copy or ``TO_FV``. While an entry is valid or the token is held, the slice's LFC
  takes no new fetch. With no live link every place in the reject order ends, because a retry
  served from local memory never reports back to the requester.
* Requester containment (``bl2_freq_to``, ``bl2_freq_tolog``): ``TO_PRESP`` combines the set as
  ABORT and reissues with the next sequence number, inconsistent sets abort, a data time-out
  reissues a memory source or poisons an IM fill, late and stray responses are discarded and
  logged, and a downed die counts as missing. Each event kind waits in its own register for the
  log. An event that finds its kind's register taken, and every further event of a kind in the
  same cycle (strays on several links), is sent to ``bl2_ras`` as a count instead, which adds to
  ``ERR_CNT``, the unit counter and ``LOG_OVF_CNT``.
* Snooper containment (``bl2_fsnp_to``, ``bl2_fsnp_wb``): a tracker with no combined response
  queries the requester each ``TO_CRESP`` up to ``LIMITS.QUERY``, then gives up, invalidates and,
  when it had sent IM data with CH in its answer (``t_ch_q``), hands a poisoned copy of the line
  to a cast-out tracker of its slice on the intake that incoming cast-outs for memory use. On that intake a write-back waits for at
  most three other lines to start, because a write-back that has waited through the end of a
  cast-out line goes next, and the snoopers' and DMA write-backs take turns. The tracker writes a
  line homed here to the posted write buffer under its own ID, and hands a line homed elsewhere to
  the requester, which sends it as a cast-out marked as a write-back. The home never installs such
  a cast-out: its install pass (``PT_CO_MEMORY``) drops it when the home is master of the line and
  otherwise sends it to memory. Before the invalidating pass it posts one more XI job for the
  cores of the vector that its snoop pass read and its own XIs did not invalidate. Repeated and
  stray combined responses are dropped or answered again, and a downed die's queued snoops are
  flushed.
* A changed victim homed on another die leaves its cast-out tracker through the requester, as
  ``R1_CO`` to the home followed by a code-1 data tag and the line, and the tracker keeps
  rejecting snoops of the line until the home answers. One cast-out is on the wire at a time.
  At the home, ``bl2_fsnp_co`` pairs the command with its data, holds the line (snoops of it are
  MM-rejected) and makes a cast-out pass that installs the line in its own copy or an INV way, or
  hands it to a home cast-out tracker for memory, or refuses it when a local tracker holds the
  line. Every buffer taken also refuses. The buffered lines also go to the P1 compare, where a
  fresh core lookup of such a line meets them until the home's answer. A miss there would start
  its memory read ahead of the hand-off to the home cast-out tracker, which only protects the line
  from its first beat, and the sender, answered meanwhile, would let the older data through.
* Reads at the home that meet a remote cast-out are handled in three places:

  - ``bl2_fsnp_co`` shows each command it takes to the LFC and the snoop trackers one cycle
    later. An LFC tracker whose memory read was already issued marks it stale, and a snoop
    tracker in ``T_MEM`` after a combine that named memory does the same.
  - A stale tracker lets the old read's beats arrive and drops them. The LFC tracker then sets
    its read again once the combine is in (``fill_ready`` is held while the mark is set), and
    the snoop tracker goes back to ``T_READ``.
  - ``bl2_home_slice`` keeps a read in its read register while the line matches a cast-out
    tracker or a held remote cast-out, so a new read always follows the posted write buffer.
    A read already offered to the memory master is not withdrawn, and its owner has marked it
    stale.

  The busy check of ``bl2_fsnp_co`` sends a held line to memory at once when its holder is a
  reader, that is a requester entry in ``Q_OWNED`` (not an upgrade) or a snoop tracker whose
  combine named this die's memory (``freq_hold_reads`` and ``t_mem_q``). Holding it for an install would deadlock against the held read, and the reader's
  final state (the line filled clean from memory, or sent to another die) needs no copy at the
  home.
* A request that misses a final response after a non-reject combine resends the combined
  response twice, one ``TO_FRESP`` apart, and then completes and logs, leaving the credit owed.
* DMA over the fabric. I/O tracker ``i`` is requester entry ``LFC_TRK + i`` and tag ``48 + i``.
  An I/O lookup that misses while a link is live asks the requester for ``FC_IO_READ`` or
  ``FC_IO_WRITE`` on a port of its own, and the requester answers go and reject on the same
  one-per-cycle slot as for the LFC, so the reject limit is logged once either way. Fabric data
  for an I/O tracker comes on the memory return bus into the tracker's memory data queue, where
  a partial write keeps its strobed bytes. A read returns the fabric data, or reads this die's
  memory when the combine names it. A write that owns the line after its combine makes a fresh
  lookup that chooses a victim, then a fill pass installs the merged line ``IM_EX_CH`` and casts
  a changed victim out as a core miss does. From its combine until that fill the tracker keeps
  the line and does not count meetings. Its lookups that find no way do count, and the one past
  ``LIMITS.REJECT`` gives the line up. A line homed here goes to memory through the tracker's
  own memory write (``T_MEMWR``), after a memory read for its strobe holes when it has no data
  yet, and is answered ``OKAY``. For a line homed elsewhere the tracker hands a poisoned copy to
  the slice's cast-out intake (``bl2_fsnp_wb``) as a snooper that gives up does, and answers
  ``SLVERR``. A write
  whose lookup hits a multicopy (``MC_RO``, ``IM_MC_RO*``) is answered ``RC_FABRIC`` and
  broadcasts in the same way. The tracker keeps whether that result found the line ``IM_MC_RO`` or
  ``IM_MC_RO_CH`` and offers the flag with its request, so the requester's own entry is Local IM
  Hit, the combine names the requester as the data source and the home reads nothing. Every result
  of the tracker rewrites the flag, so an attempt whose fresh lookup misses enters as Miss. After
  its combine it
  passes again with the owned flag (bit 2 of the pass status), which skips the ``RC_FABRIC``
  answer, so the hit goes through the XI, ``IOLOCK`` and merge steps of a local write. Such a
  write books the read slots only when it has strobe holes. The tracker pins the way of the
  copy from its ``RC_FABRIC`` result to its end, so that no miss chooses it as a victim and no
  line delete takes it, because after a Local IM Hit combine no other data for the line comes
  back. If the owned pass still misses, the tracker passes again to allocate as a write that
  missed. A rejected attempt releases its line and its pin while it waits,
  and its next attempt starts with a fresh lookup. The tracker tells the requester when it
  frees, which ends its fill wait and its place in the reject order.

* The requester answers a query (``bl2_freq_query``) by setting the combined response to send
  again on that link, while the set has combined and that die's final response is outstanding. A
  query it cannot place is held in one register and logged through the snooper's log port as
  snooper code 4, after the snooper's own combined-response events of the cycle. Further stray
  queries are counted only, under the snooper's unit.
* The lost-credit check (``bl2_freq_credit``) watches each link for a credit count of zero with
  no open request or waiting cast-out owing one. It logs code 9 through its own event register and
  pulses the link's re-init input. The link restarts link init with the credit mark set in its
  ``INIT`` flits, and the far end restarts and marks its own flits when it sees one while up. A
  second pulse is held off until the link has gone down.
* While a link is in such a re-init, ``bl2_link`` raises its hold output. Every requester slice of
  the die then counts that die as a target that cannot be reached yet: no slice broadcasts, a
  request that needs the fabric waits for its broadcast even with no other link up, and memory
  data owed by that die as home waits for its time-out and reissue instead of a poisoned fill.
  ``bl2_ras`` does not enter the partition state for a loss under the hold. The link reports a
  failed re-init (down past four ack time-outs, reset, or an unmarked ``INIT`` from the neighbour)
  as a fatal down event, and that enters the partition state.
* A remote cast-out that waits for its home's answer counts quarters of ``TO_FRESP``
  (``bl2_freq_co_to``). On expiry the entry goes back to the send state, so the engine sends it
  again with the next sequence number, and the expiry is logged as code 10. Each entry counts its
  sends, and one that would go past ``LIMITS.REJECT`` resends is dropped instead, logged as code
  11, and its link taken down as an unplanned loss through a request of its own (``freq_co_loss``),
  which the link keeps apart from the held re-init after lost credits.
  An entry that waits to be sent on a link that is down with its enable set, outside a re-init
  after lost credits, keeps its timer running (``co_stalled``), and each expiry counts as a send,
  so a link held in reset ends the entry at the send limit. The loss request then finds the link
  down and has no effect.
  An entry whose home link has its enable cleared is given up in any state but on the wire
  (``co_removed``), logged as code 12 through the same event register, and its link is left
  alone.
* The home end of remote cast-outs (``bl2_fsnp_co``) frees the buffers of a link that goes down
  before their install pass, drains that link's data tags and refusals, and sends no answer for a
  buffer whose pass had started. The install pass drops a copy that finds the home's own entry
  in an IM state, which can only be a second send of a cast-out already installed.
* An FV request that fails at the reject limit sets its NOTICE copies toward every live die, and
  a die that also gets the reject combined response gets the NOTICE copy after it. The snooper
  passes a NOTICE copy to the FV table as a clear whatever its code.
* In the fabric partition state the home agent poisons the memory returns of its LFC and I/O
  trackers, and the requester poisons memory data that arrives over the fabric for a combine that
  named memory. Returns for snoop trackers are not changed.

Cast-out path
=============

A CH victim is handed to a cast-out tracker by the pass that writes its miss's entry (the lookup,
the entry pass or the fill pass), and that pass reads the victim into the tracker's buffer at
offsets 5 and 6. The cast-out tracker's own bank read is not built. When the line is homed
locally the tracker hands it to the die-level posted write buffer (48 lines) and frees. Memory
reads compare against that buffer and take its data, so a read never overtakes a buffered write.
A read of a line still in a cast-out tracker waits in the slice's read register until the buffer
has it. When the home is another die the tracker sends a cast-out command and the data, protects
the line until the home answers, and retries after a backoff when the home is busy. A clean
victim leaves silently.

The AXI master arbitrates the slices' reads and the buffer's writes. Each read is one burst of two
beats with an ID naming the slice and tracker, and responses return out of order across IDs.

Link layer
==========

Each link runs two regions per direction. Region 1 carries broadcasts, cast-out commands and data
with SECDED per 64 bits. Region 2 carries responses and data tags. Every message has a CRC-16 and
a number per region. The receiver corrects single-bit errors, discards duplicates, and keeps good
messages that arrive after a bad or missing one in a 64-entry window. It naks only the missing
one, so only that message is resent. Data is forwarded to a slice only after its CRC checks.
The sender keeps each message until it is acknowledged. The link multiplexes the four slices
round-robin on transmit and routes by slice on receive.

A nak that checks at the sender puts its resend straight into the issue stage in the next
cycle. A new message taken from a slice in that cycle goes first and the resend follows it
from the resend queue, because the slices' ready cannot wait for the nak compare.

The message the receiver expects next does not wait in the window. When nothing older is still
on its way out, it goes to the slices from one of two pass slots in the cycle after its CRC has
checked, so the first beat of a data message reaches the far slice 29 cycles after the sending
link takes it (transmit 2, wire 24, receive and CRC 3), as measured by ``unit.link.crossing``.
Messages that arrive out of order, or behind others, take the window and its output queue.
Each pass slot and output queue entry of region 1 keeps one bit for every entry of the receive
tag queue that holds its data tag reference. The bits are set when either side is written, so
the test that a data message names the oldest tag reads registers only. Region 1's output queue
also keeps its head in a register and selects the tag bits by a one-hot read pointer.

The link is up when both regions' init state machines are up. That state reaches most of the
link, so the ``lnk_up`` port and the delivery valid of each region are each driven from a
register of their own, loaded from the next state (``lnk_up_next``) as the snooper's copies
are. Every copy equals link up in every cycle. The die-wide net of the port is therefore kept
apart from the link's own logic, and the delivery to the slices does not wait for the
buffering of either net.

A slice that stops taking deliveries would otherwise hold the link up and stalled. Each region
counts the cycles its delivery waits, and at ``TO_LINK.STALL`` the link goes down as an unplanned
loss. That end then waits for software to restart it, so the fault is logged once.

RAS
===

Each unit reports events (unit, code, address, syndrome) to an arbiter in ``bl2_ras``. The first
event after a clear is logged, events are counted per unit, by kind, as corrected events and as
events the log did not keep, and the kind of event (error or fatal) sets the interrupt status. The RAS unit also drives the core fence, the link enables and
resets, and the configuration fields, all quasi-static.

Containment follows one pattern: correct and count where a code allows it, retry where the
protocol allows it (link replay, reissued broadcast), and otherwise poison the line and report.
Poison travels with the data to cores (``POISON``), DMA (``RUSER``), memory (``WUSER``) and the
fabric (the data tag's poison bit).

Budgets
=======

The budgets count every register on the path, admission to a tracker included. The targets
are those of the requirements, with a 120-cycle memory model and 24-cycle links.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - target
     - path
     - cycles
   * - local hit, first beat within 14
     - ingress 1, admission 1, P0 to P6 7, egress 1
     - 10, leaving 4
   * - remote intervention, first beat within 80, line IM on another die with no core owner
     - ingress 1, admission 1, P0 to P3 4, broadcast 1, link transmit 2, wire 24, receive 2,
       snoop queue 1, P0 to P6 7, data transmit 2, wire 24, receive and CRC 3, buffer to egress 2
     - 74
   * - the same with a core owning the line on the other die
     - above, plus XI out 1, core 2, acknowledgment in 1, completion 1, with a direct bank read of
       3 in place of P4 to P6
     - 79
   * - streaming misses, 70% of 32 bytes per cycle per slice
     - 0.35 lines per cycle with 48 trackers allows 137 cycles per tracker; admission 1, P0 to P4 5
       (the lookup writes the directory), memory read issued 1, memory 120, second beat 1, egress 1,
       last beat taken and the slot returned 2
     - 131
   * - replay within 64, from detection to the good copy
     - nak 2, wire 24, receive and CRC 3, resend 3, wire 24, receive and CRC 3
     - 59

The streaming budget holds because the memory read of a locally homed line starts with the
broadcast. The partial responses are back after about 63 cycles, well inside the memory latency,
so the combine adds nothing. Snoop credits (24 per die and slice) cover the 62-cycle credit loop
at 0.39 broadcasts per cycle. One core can hold at most ``CORE_CAP`` trackers of a slice, so the stream is
measured with enough cores to fill 48 trackers.

The direct path from the receive path to the egress is what lets both the streaming and the
intervention budgets close. With fill data waiting for a full fill pass (P0 to P6 and egress),
the same count gives about 85 cycles for the core-owned intervention and about 139 for a
streaming tracker.

A slice whose neighbour on another die streams at the same rate must also snoop 0.35 lines per
cycle. In the MP build a streaming miss costs two passes (the lookup and, as built, its fill
pass) and a snoop one, which makes 1.05 passes per cycle. The streaming target therefore
holds for a slice whose neighbours only answer, and two dies streaming on one slice settle near
two thirds of the port each.

As built, a streaming miss with no broadcast holds its tracker about 139 cycles, where 48
trackers at 70% allow 137 (test ``stream.up``, read from temporary prints in the trackers):

* 10 cycles from admission to its memory read request, where the budget has 7. Most lookups
  wait four cycles for their grant, because the sixteen cores of the test walk the 64 sets of
  the test build in two groups of eight, so eight lookups meet on each set and the set hold
  keeps them four cycles apart.
* 127 cycles from the read request to the first beat back, where the budget has 121. The
  request takes 4 cycles to AR (the slice's read register, the die's arbitration and posted
  write buffer compare, and the read address queue), and the return 3 from R to the tracker.
* One cycle to the second beat and one more to the grant of the bank write, where the tracker
  is freed.

One slice reaches 68% of its port with clean victims (``make test``, tests ``stream`` and
``stream.up``) and 68% with changed ones (``make test-long``, tests ``stream.changed`` and
``stream.up.changed``). With the remote dies up, every miss broadcasts, and with remote dies
that answer Miss it fills by one fill pass, so one slice reaches 64% with clean victims
(``make test``, test ``stream_fabric``).

Reset
=====

There is one clock domain and one reset. ``rst_n`` is asserted asynchronously and released through
a two-flop synchroniser, and every control flop is reset. After release the directory sweep
writes one row of every directory bank and one set of the PLRU per cycle, so it takes ``SETS``
cycles, while the ports stay closed. A per-link reset restarts one link layer only. The register
file is not swept and is usable during the sweep.

Builds
======

The MP build has three links and one AXI slave. The UP build has no links, requester or snooper,
has two AXI slaves, and serves all misses from its own memory. Both are wrappers with their own
port lists around ``bl2_die``. The reduced builds are ``bl2_mp_top`` itself with smaller
parameters, which the Makefile holds. The layout build has two slices of 128 KB, four cores and
one link, and is what the reduced synthesis and layout take. The formal build has one slice of
one set with two ways, two cores, one link, two core-request trackers, one I/O tracker, three
cast-out trackers, two snoop trackers and a two-line write buffer, and the formal harness takes
these as its defaults. ``make lint`` and ``make elab`` check the MP and UP builds only.
