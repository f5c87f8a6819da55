===================
Benson-L2 test plan
===================

The testbench is module-based SystemVerilog with tasks and bus-functional models. Around one die
(or four dies for the multi-die tests) it places:

* 16 core BFMs, each with an inclusive private cache that keeps the core contract of the
  interface specification and answers XIs,
* remote-die BFMs that speak the fabric protocol, each link with an error injector (bit flips,
  dropped, duplicated, delayed and reordered messages, and protocol-level faults such as two IM
  Hits or a missing final response),
* an AXI memory model with a configurable latency (120 cycles for the measurements) and error
  injection, and an AXI DMA master BFM,
* an APB BFM.

A transaction-level reference model, written from the Benson-L2 interface specification, predicts
every response, data value and directory state, and checks them on every completion. It also
checks the system invariants after every completion: one intervention master per line, no valid
copy beside an exclusive one, inclusion of every core copy, and a serial order of each line's
stores. Expected values come only from the reference model. Every test runs with the bound
assertions on and ends with a cycle watchdog, so a hang fails the test.

Tests run under ``make test`` on fixed seeds and are listed in ``dv/tests/tests.txt``. The longer
runs of ``make test-long`` are listed in ``dv/tests/tests_long.txt`` and are not in CI. Test inputs
written by the project are in ``dv/tests/cases/``. The status column names the landed test that
covers a row. "Passes" means the test passed in its last run on the present RTL. "Fails, in the
known-issues list" means it fails for the reason given in ``dv/known_issues.txt``, where it stays
until it passes. The containment tests compare ``LOG_SYND`` [15:0], the sequence numbers
included. "Not yet written" means that nothing exists for the row. The core-port, AXI, register,
reset and random rows carry the names of the tests that landed for them.

Directed tests
==============

Review findings
---------------

One row per finding of the Benson-L2 design review from DR-01 to DR-40. The design review names
the tests of the later findings.

.. list-table::
   :header-rows: 1
   :widths: 8 28 48 16

   * - row
     - test
     - case
     - status
   * - DR-01
     - ``test_upgrade_changed_im_mc``
     - exclusive upgrade of an ``IM_MC_RO_CH`` line with ``MC_RO`` copies on two other dies; data
       is the requester's changed data
     - ``fab_upgrade`` upgrades an ``IM_MC_RO_CH`` line with one ``MC_RO`` copy on die 1, and a
       clean line with copies on two other dies, and passes. ``sys_upgrade`` passes.
       ``unit.fabric`` upgrades with one copy on the home die and passes. The changed line with
       copies on two other dies is not yet written
   * - DR-02
     - ``test_read_migration_race``
     - three dies, a read that moves the master overlapped by an exclusive request from a third die
     - ``sys_migrate`` runs the read and the exclusive fetch one after the other, not overlapped,
       and passes. The overlapped race is not yet written
   * - DR-03
     - ``test_untouch_then_fetch``
     - ``UNTOUCH`` then ``FETCH_RO`` and ``DEMOTE`` then ``FETCH_EX`` back to back on one line, then
       another core's ``FETCH_EX``
     - passes as ``untouch_then_fetch`` and ``demote_then_fetch``
   * - DR-04
     - ``test_hit_on_chosen_victim``
     - a local hit and a snoop of a line just chosen as a victim, before its fill
     - local half passes as ``victim_hit``; the snoop half passes as ``fab_model_victim_swap``
   * - DR-05
     - ``test_skewed_link_exclusive_race``
     - two dies request one line exclusive with link delays skewed per pair
     - not yet written as a directed test. ``unit.fabric`` has both dies request one line in the
       same cycle over equal wires and passes. The ``sys_random`` runs with skewed wires, ``s21``,
       ``s22`` and ``s41``, pass
   * - DR-06
     - ``test_lost_cresp_after_intervention``
     - the combined response after an intervention is dropped, and separately delayed past
       ``TO_SNP``; the snooper invalidates and writes a poisoned copy
     - ``fab_cresp_missing`` drops the combined response after IM data (query, give-up that
       invalidates the cores still holding the line, poisoned write) and passes.
       ``unit.fabric.csnp`` hides it on a line homed on the snooper's die, and on a line homed on
       the requester, which drops the write-back because it is master, and passes.
       ``fab_giveup_remote_home`` drops it for a line homed on a third die, which takes the
       write-back into memory poisoned, and passes. ``snoop_link_down`` and
       ``unit.fabric.snoop_link_down`` take the link down while the snooper waits, and pass. The
       delay past ``TO_SNP`` by replays is not yet written
   * - DR-07
     - ``test_late_fresp_tracker_reuse``
     - a final response delayed past its time-out while the tracker is reused on another line
     - not yet written
   * - DR-08
     - ``test_victim_pinned_by_snoop``
     - a local miss to a full set while a snoop of one of its lines is in flight
     - local half passes as ``pinned_set``; the snoop half is not yet written
   * - DR-09
     - ``test_link_down_changed_lines``
     - a link taken down under traffic with changed lines on that die; no stale data is delivered
       unpoisoned
     - not yet written with changed lines on the lost die. ``fab_link_reset``, ``sys_link_reset``
       and ``sys_die_reset_busy`` take a link or a die down under traffic and pass, and fills
       from memory in the partition state are answered ``POISON`` (``fab_link_reset``)
   * - DR-10, DR-39
     - ``stream_fabric``
     - streaming measurement in the MP build with three remote dies answering Miss, with clean
       victims and with changed ones (``stream_fabric.changed``)
     - target missed (see `Measurements`_); both fail, in the known-issues list
   * - DR-11
     - ``test_perf_stream_changed``
     - streaming measurement with changed, locally homed victims
     - ``stream.changed`` (``make test-long``), target missed (see `Measurements`_); fails, in the
       known-issues list
   * - DR-12
     - ``test_perf_replay``
     - replay latency under full link load with the error injector
     - ``unit.link`` passes (see `Measurements`_)
   * - DR-13
     - ``test_perf_intervention``
     - intervention latency for an IM line with no core owner and for a core-owned line, with
       ``FETCH_RO`` and ``FETCH_EX``
     - ``fab_intervention`` and ``sys_latency`` fail on the figure with a core owner (see
       `Measurements`_), in the known-issues list
   * - DR-14
     - ``test_reissue_seq_wrap``
     - one request reissued more than eight times while late responses of old attempts arrive
     - not yet written
   * - DR-15
     - ``test_xi_behind_grant``
     - response backpressure on one core while another core requests the same line exclusive
     - passes as ``xi_behind_grant``
   * - DR-16
     - ``test_fv_yield``
     - an IM die with a lower-priority pending request meets an FV request from another die
     - not yet written
   * - DR-17
     - ``fab_model_combine_rank``
     - the model's counterexample (case ``model_combine_rank``) as IM Hit beside IM Reject, and a
       partial set with IM Hit and the home's MM Reject; the IM die keeps its state and early data
       is discarded. The three-die race of the case is not run, because BFM dies do not race
     - passes
   * - DR-18
     - ``fab_model_castout_install``, ``fab_castout_race``
     - the model's counterexample (case ``model_castout_install``): a cast-out reaches a home with
       its own broadcast out (``fab_model_castout_install``), and one meant to meet an uncombined
       snoop answer (``fab_castout_race``, where a run with prints saw no such hold, so that case is
       not shown); the home holds it and MM-rejects. A home with no free snoop tracker
       (``FR_CO_REJECT`` and retry) is not yet written
     - pass
   * - DR-19
     - ``fab_model_snoop_timeout``
     - the model's counterexample (case ``model_snoop_timeout``): a snooper that answered RO Hit,
       and one that answered RO Hit and XI Sent, to an exclusive request time out; their copies
       are invalid afterwards
     - passes
   * - DR-20
     - ``fab_snoop_trackers``
     - every snoop tracker that a plain request may use held by one remote die's uncombined reads,
       a further read IM-rejected and an FV read given a reserved tracker; trackers busy on two
       dies at once are not run, because the BFM has no tracker limit
     - passes
   * - DR-21
     - ``fab_model_victim_swap``
     - a miss here whose answer a remote die holds back, while that die reads the victim, learnt
       from the owner's victim XI, and holds that read's combined response past the miss's fill
       (case ``model_victim_swap``, derived by reasoning; the remote half is played by the BFM's
       delayed answer). The read must not be IM-rejected, the miss must choose another victim,
       and the line must stay here
     - passes
   * - DR-22
     - ``fab_home_read``
     - a locally homed miss whose read starts before the earliest combined response, and one that
       meets a cast-out of the line (``fab_home_read``); a miss swept across the hand-off of a
       remote cast-out to memory in a full home set, with its broadcast replayed after the home's
       answer (``fab_home_read_castout``); the meeting with a DMA write is not yet written
     - ``fab_home_read`` and ``fab_home_read_castout`` pass
   * - DR-23
     - ``test_perf_intervention``, ``test_perf_stream_up``
     - the direct fill path, through the latency and streaming measurements
     - the intervention half as ``fab_intervention``, which fails, in the known-issues list. The
       streaming half as ``stream`` and ``stream.up``, which fail, in the known-issues list
   * - DR-24
     - ``test_perf_stream_two_dies``
     - one slice streaming on two dies at once; the figure is recorded, the case is open
     - not yet written
   * - DR-25
     - ``test_slow_xi_ack_remote``
     - a core that acknowledges just inside ``TO_XI`` while a remote requester waits for the data;
       no poison
     - not yet written
   * - DR-26
     - ``test_link_error_soak``
     - a long run with errors on every flit kind, idle flits included; the window never shrinks
     - not yet written
   * - DR-27
     - ``model_list_tail``
     - the model's counterexample (case ``model_list_tail``): a second fetch of a filling line at
       every offset around the fill, each within the hit latency of the later of its request and
       the first fetch's data
     - passes
   * - DR-28
     - ``model_data_bank``
     - the model's counterexample (case ``model_data_bank``): a fill and hits to two other sets of
       the same data bank at every offset around the fill, data checked
     - passes
   * - DR-29, DR-30
     - ``test_perf_stream_up``
     - the one-slice streaming figure; open until it reaches the target
     - ``stream``, target missed on one slice (see `Measurements`_); fails, in the known-issues
       list
   * - DR-31
     - ``test_perf_contention_64``
     - the reject bound with ``LIMITS.BACKOFF`` at 200, and a run at the reset value that records
       the worst count
     - ``sys_contend64`` (``make test-long``) runs 64 requesters with ``LIMITS.BACKOFF`` at 200
       and passes, and ``sys_contend`` (``make test``) runs 16 and passes (see `Measurements`_).
       The run at the reset value is not yet written
   * - DR-32
     - ``test_core_store_after_xi``
     - a core BFM that keeps storing after an accepted XI; the XI time-out fences it and the
       waiting request completes
     - not yet written. ``xi_blame`` (passes) fences cores that never acknowledge, not a core that
       keeps storing
   * - DR-33
     - ``test_reject_credit_return``
     - repeated rejects with snoop trackers taken at other dies; credits stay at ``SNP_CRD``
       when idle
     - not yet written
   * - DR-34
     - ``test_link_init``
     - both ends starting apart and one end coming up while the other still sends ``INIT``
     - ``unit.link`` starts the two ends apart, so one end is up while the other still sends
       ``INIT``, and passes
   * - DR-35
     - ``fill_victim_stores``
     - every way of a set changed and owned by cores that acknowledge XIs slowly; misses into the
       set while each owner sends more stores to its lines, every line read back. A store still
       queued at its core when the XI for its line arrives is withdrawn by the core, as the core
       contract allows, and each round prints how many stores were performed and withdrawn and
       fails if none was performed
     - passes
   * - DR-36
     - ``fill_owner_store``
     - a new owner stores as soon as its exclusive grant arrives, while the changed victim's
       acknowledgment is held for 100 cycles, and again with changed victims that no core holds,
       whose data reaches the new owner ahead of its bank write; the new line, the victims and
       memory read back. Holds of 160 to 280 cycles and a second round with victims that no core
       holds run in ``fill_owner_store.long`` (``make test-long``)
     - passes
   * - DR-37
     - ``fill_home_reuse``
     - an intervention of a line homed here whose own memory read is held back 300 to 600 cycles,
       followed by four local misses of the same slice at once and four more 100 cycles later,
       when only the held read keeps the tracker; which tracker they take is not visible at the
       ports, so the LFC's bound checker asserts that no tracker is admitted while a memory read
       under its ID is outstanding. With the hold removed from the LFC's admission in a copy (a
       deliberate test bug), the run fails on that assertion, on the memory master's ID checker
       and on the reference model's data check
     - passes
   * - DR-38
     - ``fill_interventions``
     - forty interventions toward die 1 back to back on one slice, twice, more than its 24 credits;
       between the runs a combined response to die 1 dropped by the wire (the link resends it) and
       a final response of die 1 withheld, so the requester resends its combined response.
       ``sys_interventions`` fetches forty changed lines at once from one real die to another,
       half of them owned by a core there, in both directions
     - passes
   * - DR-40
     - ``fill_scrub_stream``
     - ``SCRUB`` at 1 while every core stores to lines and then streams misses that push them out;
       nothing logged, every line read back
     - passes

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``fab_castout_race``
     - a cast-out racing a remote snoop of the same line, at the sender and at the home
     - passes
   * - ``fab_reject_after_xi``
     - a reject combined response after the requester's own cores were cross-interrogated
     - passes
   * - ``fab_castout_full_home``
     - a remote cast-out into a home set with no ``INV`` way here; ``FR_CO_MEMORY``
     - passes. ``fab_castout`` (this die casting out to a BFM home with a full set) and
       ``sys_castout`` (between two real dies) pass
   * - ``dma_remote_partial``
     - a DMA partial write to a line held ``IM_EX_CH`` on another die, homed here and on a third
       die: the holder ends ``INV``, a local fetch then sends no snoop, and another die's read
       combines as IM Hit with the merged line. The ``IM_CX_LC`` holder is
       ``dma_fab_partial_owned``
     - passes
   * - ``dma_remote_home``, ``dma_remote_held``
     - DMA reads and whole-line writes of lines homed on each remote die, and of lines held
       ``IM_EX_CH`` or ``IM_CX_LC`` on another die, with the snoops and local memory use checked
     - pass
   * - ``dma_fab_read_home``, ``dma_fab_partial_read``
     - a DMA read homed here that no die holds (every die answers Miss, one memory read after the
       combine, nothing allocated), and a partial write homed on die 1 that no die holds, then
       read by die 2 from this die
     - pass
   * - ``dma_fab_partial_mc``, ``dma_fab_whole_held``, ``dma_fab_partial_owned``
     - DMA writes of a line held ``IM_MC_RO_CH`` on die 1 and ``MC_RO`` on die 3, of a line held
       ``IM_EX_CH`` on die 2, and of a line held ``IM_CX_LC`` on die 1 with its core owner
       cross-interrogated; the line ends ``IM_EX_CH`` here with the merged bytes
     - pass
   * - ``dma_fab_read_race``
     - a DMA read of a line held ``IM_CX_LC`` on die 1 while its core stores; one version of the
       store order, the owner left in place
     - passes
   * - ``dma_owned_no_way``
     - DMA writes that take their line over the fabric into a set whose 16 ways are deleted;
       whole lines homed on die 2, with ``LIMITS.REJECT`` at 4 and 12: ``SLVERR`` within the bound, I/O
       code 5 with the burst address, a write-back cast-out poisoned at die 2, a later DMA read
       answered ``SLVERR``, and eight more lookups taking 128 to 448 more cycles; lines homed here,
       whole, partial, and partial over a copy that die 1 held changed: ``OKAY``, no event, local
       memory unpoisoned, and a later DMA read returning the merged line; a partial write of a line
       homed on die 2 that die 1 held changed: ``SLVERR`` and a poisoned write-back at die 2
     - passes
   * - ``dma_owned_no_way_held``
     - as ``dma_owned_no_way`` with die 1 holding the line changed when the whole-line write
       broadcasts, for a line homed on die 2: ``SLVERR`` within 3,000 cycles, I/O code 5 with the
       address, die 1 ``INV``, the poisoned write-back at die 2, a later DMA read answered ``SLVERR``
     - passes
   * - ``dma_owned_no_way_partial``
     - the same with a half-line write (strobe holes)
     - passes
   * - ``dma_home_snoop``
     - die 2's read of a line homed here and held nowhere, with its combined response held back,
       leaves a home snoop tracker here until ``TO_SNP``; a DMA read of the line is served from
       memory without waiting for it, die 1's read is MM-rejected while the tracker is active and
       completes after it, and the tracker's give-up is the only event
     - passes
   * - ``dma_snoop_claim``
     - a line held ``MC_RO`` here and on die 2, with a copy at core 0 that holds its XI channel; a
       ``DEL_CTRL`` delete of the line's way waits for core 0, a DMA read of the line waits for the
       delete, and die 1's read of the line must be answered IM Reject, not RO Hit; once core 0
       takes the XI the DMA read and die 1's read complete
     - passes
   * - ``dma_remote_multicopy``
     - a DMA partial write of a line held ``MC_RO`` here with a core copy while die 1 holds it
       ``IM_MC_RO``; ``FC_IO_WRITE``, other copies ``INV``, the line ``IM_EX_CH`` here
     - passes
   * - ``sys_dma``
     - a DMA master on die 0 of the system harness reads a line owned changed by a core of die 1,
       then writes part of it while the cores of die 1 take it back and store to the other bytes
     - passes. DMA bursts, whole-line writes, DMA on two dies and DMA against a remote home are
       not yet written for real dies
   * - ``fab_two_masters_fresp``
     - two IM Hits in one partial set (``ABORT``, reissue), then a missing final response
     - passes
   * - ``test_line_delete_during_miss``
     - an uncorrectable tag deletes the victim way while a miss to the set is outstanding
     - not yet written (no port makes an uncorrectable tag)
   * - ``line_delete``
     - ``DEL_CTRL`` deletes of a clean line, a changed line and a line held exclusive by a core:
       silent, cast out, invalidated and cast out
     - passes
   * - ``line_delete_miss``
     - every way of a set deleted from ``DEL_CTRL`` while a miss into it waits for memory; the
       miss completes with its data and its line is flushed after
     - passes
   * - ``delete_hot``
     - three ways of a set deleted while six cores keep one line of it busy; each delete takes
       the start hold of the line and ends within 3,000 cycles
     - passes


Core ports
----------

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``smoke``, ``miss_memory``, ``demote``, ``untouch``, ``cex``
     - the local results table for ``DEMOTE``, ``UNTOUCH`` and ``FETCH_CEX``, plain misses and hits
       for the fetches; the other rows of the table from each starting state are not yet written
     - passes
   * - ``test_credits``
     - initial counts, return timing per class and slice, refill from zero
     - not yet written (every test checks at its end that every credit came back)
   * - ``illegal``, ``illegal_burst``, ``store_before_grant``, ``tag_reuse``
     - the legality table including the request sent without a credit, undefined commands back
       to back under response backpressure, a store ahead of its grant, a fetch reusing the tag
       of the same core's outstanding miss
     - passes
   * - ``store_merge``
     - byte-masked stores in both halves, demote and upgrade; masks at the ``PA[4:0]`` limit are
       not checked on their own
     - passes
   * - ``xi``, ``store_merge``
     - invalidate and demote, six read-only copies, delayed acknowledgments, stores in flight
       during an XI
     - passes
   * - ``xi_blame``
     - fence by ``TO_XI``: exactly the silent cores are fenced, a slow core inside the time-out is
       not, the request completes, late acknowledgments are logged, software clears the fence;
       a fence set by software is not yet written
     - passes
   * - ``test_poison_beat1``
     - an uncorrectable beat 1 after a good beat 0; ``POISON`` on beat 1
     - not yet written
   * - ``prefetch``
     - a prefetch kept and one dropped by ``PF_THRESH``; the drop on the first fabric reject is
       not yet written
     - passes
   * - ``test_core_cap``
     - one core at ``CORE_CAP`` trackers while others are admitted
     - not yet written
   * - ``untouch_then_fetch``, ``demote_then_fetch``
     - a fetch after the same core's store-class request; two cores on one line and two fetches
       of one core are not yet written as directed tests
     - passes
   * - ``untouch_own_fetch``
     - an ``UNTOUCH`` sent against the core contract while the same core's ``FETCH_RO`` of the
       line waits, held in the response path, then another core's ``FETCH_EX`` and ``STORE`` and
       a read-back, data checked by the reference model
     - passes
   * - ``layout_local``
     - on the four cores and two slices of the layout build: ``POISON`` for a memory read answered
       ``SLVERR``, ``DECERR`` or with poison and a DMA read of it, ``FETCH_CEX`` of a locally
       changed line, of a clean owned line, of a miss and from the owner, ``DEMOTE`` from the owner
       and from other cores, ``STORE`` without ownership, and a line delete of every way while a
       miss to the set waits
     - passes
   * - ``store_offer_fair``
     - all 16 cores store ten times each to a line of their own in slice 0, with fetches of other
       slice-0 lines and runs of three undefined commands between the stores, while every response
       port takes three beats in ten, so that ``core_req_ready`` falls; every store is answered
       ``DONE`` in its core's request order, a ``FETCH_EX`` of the stored line is answered after
       the last store, every transfer gets exactly one answer, and every credit comes back. Seen
       at the credit returns, no store waits behind more than 30 store passes of other cores and
       no fetch behind more than 30 admissions, which is what a round robin over the 16 ingress
       queues gives with two credits per class. The bound is the test's own: the specification
       gives round robin for tracker admission and no bound for the store offer
     - passes (worst waits of 30 stores and 21 fetches)

Fabric
------

The ``fab_*`` tests run the single-die testbench with its links enabled and the remote-die BFMs
answering. The ``sys_*`` tests join two or four real dies in the system harness.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``fab_link_init``, ``sys_links``, ``sys_links.4``
     - every link comes up with its neighbour and stays up; one per-link reset without traffic
     - passes
   * - ``fab_miss``
     - each fetch command answered Miss by every remote die, homed here and on each remote die
     - passes
   * - ``fab_intervention``, ``fab_snooped``, ``sys_fetch``, ``sys_intervene``
     - interventions in both directions, with and without a core owner, and misses at a local and
       a remote home
     - ``fab_snooped``, ``sys_fetch`` and ``sys_intervene`` pass. ``fab_intervention`` fails on
       its latency figure, in the known-issues list
   * - ``sys_snoop_reads``
     - forty-eight lines of one slice held changed with no core copy on one real die, fetched all
       at once by the other, more than the holder has snoop trackers, so that each IM Hit sources
       the data its own snoop pass read
     - passes
   * - ``sys_snoop_after_abort``
     - a read whose ``ABORT`` after ``TO_PRESP`` reaches the die holding the line changed before
       the broadcast does: that die answers the ``ABORT`` as a snoop it does not track (snooper
       code 3) and drops the snoop when it leaves the queue, with no partial response, no give-up
       and no other event; the reissue and a later exclusive fetch return the holder's stores,
       with the line homed on the requester and on the snooper
     - passes
   * - ``sys_snoop_after_two_aborts``
     - two attempts of one read aborted before the first snoop reaches the holder, so that the
       holder remembers only the newer ``ABORT``: both snoops are dropped and a later attempt
       reads the holder's stores
     - passes
   * - ``abort_in_pass.d0_4``, ``.d5_8``, ``.d9_12``, ``abort_in_pass_clean``,
       ``abort_in_pass_other_slice``, ``sys_abort_in_pass``
     - die 1 fetches exclusive a line held here by a core, changed or clean, on slice 1 or 2, and
       sends its ``ABORT`` 0 to 12 cycles after the broadcast, so that it meets the snoop in the
       queue, in every cycle of its pass and in its tracker; between two real dies the
       requester's broadcasts are held back 0 to 8 cycles so that its ``ABORT`` lands the same
       way: one final response for the aborted attempt and nothing after it on the wire, no
       give-up, no poisoned line, and the retry gets IM Hit with the core's stores
     - pass; ``abort_in_pass.sweep`` (0 to 40 cycles, ``make test-long``) not run
   * - ``unit.fabric``, ``unit.fabric.rounds`` (``make test-long``)
     - two dies on one link: every fetch command and both homes, interventions, upgrades, a
       same-cycle contention, random rounds on a small pool (12 in ``unit.fabric``, 60 in
       ``unit.fabric.rounds``), and a miss homed on an unreachable die answered ``POISON``
     - passes
   * - ``unit.fabric.creq``, ``unit.fabric.creq2``, ``unit.fabric.csnp``
     - the requester's containment on two real dies (lost, late, duplicated and changed partial
       responses, two master hits, lost final responses, lost memory and IM data) and the
       snooper's (a hidden combined response after IM data, a late, stray and duplicate combined
       response, a read-only copy left after an exclusive request)
     - passes
   * - ``unit.fabric.fair``
     - every core of both dies contending for one line, a reject after local XIs, an FV entry
       that clears only by ``TO_FV`` while it holds admission, and the reject limit at
       ``LIMITS.REJECT`` 0
     - passes
   * - ``unit.fabric.castout``, ``unit.fabric.castout_race.part1`` and ``part2``,
       ``unit.fabric.sysdebug``
     - remote cast-outs into an empty and a full home set, cast-outs meeting the home's read at
       three offsets and poisoned cast-outs, and home data returned out of tag order; the whole
       ``unit.fabric.castout_race`` runs the cast-out cases before the races (``make test-long``)
     - passes
   * - ``test_cex_promotion``
     - ``FETCH_CEX`` of a line held ``IM_CX_LC`` on another die
     - passes in ``unit.fabric`` and ``sys_intervene``. ``fab_intervention`` fails on its
       latency figure, in the known-issues list
   * - ``fab_presp_inconsistent``
     - each inconsistent set: two IM Hits, IM Hit and Local IM Hit, MM Reject from a non-home,
       two responses from one die, Local IM Hit from another die
     - passes, with the die that made each set inconsistent named in the syndrome
   * - ``fab_stray_responses``
     - a partial response after ``TO_PRESP``, duplicate partial, combined and final responses,
       and partial, combined and final responses for trackers or snoops that do not exist; wrong
       line bits of a live request are not yet written
     - passes
   * - ``fab_presp_missing``
     - a missing partial response; ``ABORT`` and reissue
     - passes
   * - ``fab_fresp_missing``
     - a missing final response; combined response resent twice, then completion and a log entry
     - passes
   * - ``fab_data_missing``
     - missing data from memory (reissue) and from an IM die (``POISON``)
     - passes
   * - ``fab_cresp_missing``
     - a combined response that never comes after IM data (query, then invalidate and a poisoned
       write to memory) and after a Miss at the home (release); a query answered by a resend and
       a query for an untracked request are not yet written at top level
     - passes
   * - ``fab_giveup_remote_home``
     - a combined response that never comes after IM data of a line homed on die 2, read by die 1;
       one write-back cast-out with a poisoned data tag reaches die 2 and none the other dies, die 2
       writes it to memory, and a later read here is answered ``POISON``
     - passes
   * - ``fab_giveup_clean_line``
     - a combined response that never comes after IM data of a line held here ``IM_RO``, homed on
       die 2 and read by die 1; the core copy and the line are invalidated and snooper code 2
       logged, no write-back reaches die 2, its memory stays unpoisoned, and a later read here is
       granted with that memory's data
     - passes
   * - ``fab_castout_removed_home``
     - a changed line homed on a die whose link enable is cleared, cast out after the removal (die
       2) and while the home's answer is held back (die 1): requester code 12 with the line
       address and the die in the syndrome, one requester event and no ``TO_FRESP`` resend
       afterwards, and a later read of each line answered ``POISON`` instead of waiting
     - passes
   * - ``fab_no_live_die``
     - a line installed here ``IM_MC_RO_CH`` by die 1's cast-out and read by core 0; link 0, the
       only enabled link, reset with its enable set; ``FETCH_EX`` from core 1 granted with the data
       of the reference model, core 0 invalidated, no event of the local fetch unit
     - passes
   * - ``fab_bad_beat``
     - a data message with an uncorrectable beat, from the BFM and from the wire's injector; nak,
       resend and the link's event
     - passes
   * - ``fab_drop_beat``
     - exactly one beat of a data message lost on the wire's injector, beat 1 and then beat 0,
       with a second data message following on the link; both lines reach their cores with the
       reference model's data, one resend, the link's event. The link's checker asserts that
       every data message is delivered with both beats
     - passes
   * - ``fab_reject_limit``
     - a DMA read rejected on every attempt, by IM Reject and by the home's MM Reject; ``SLVERR``
       with ``RUSER``, the requester's event kept and the burst's I/O event counted, every unit
       counter compared. The I/O event's syndrome cannot be read, and the core round needs the
       reference model to allow ``ERROR``
     - passes
   * - ``fab_model_fv_local_clear``
     - an FV request that completes on a local pass; every die's FV entry cleared (case
       ``model_fv_local_clear``)
     - passes
   * - ``fab_fv_limit_notice``
     - a DMA read whose FV retry fails at ``LIMITS.REJECT`` 1; one NOTICE copy at every die, the
       home that got the reject combined response included
     - passes
   * - ``fab_log_same_cycle``
     - two stray partial responses, then two stray queries, from two dies in one cycle; one
       event logged with OVERFLOW, ``ERR_CNT`` and the unit counter at 2, ``LOG_OVF_CNT`` at 1
     - passes
   * - ``fab_upgrade_data_wait``
     - an upgrade of an ``MC_RO`` line whose home sends its memory data 600 cycles late; the grant
       waits for the data. Shown to fail (grant after 89 cycles) on a copy with the wait removed
     - passes
   * - ``fab_rule3_combine_cycle``
     - die 1's FV snoop stepped one cycle at a time across the combine of a read here (81 rounds);
       the reference model checks every grant. Shown to fail on a copy without the about-to-combine
       hold and the combine-cycle lost mark
     - passes
   * - ``test_fv_table``
     - FV entry set, cleared by the combined response, and cleared by ``TO_FV``; admission held
     - not yet written at top level. ``unit.fabric.fair`` clears an entry by ``TO_FV`` with
       admission held and passes
   * - ``unit.fabric.query``
     - the requester's answer to ``R2_QUERY``: the combined response sent again, and a query for a
       request no longer tracked logged with its sequence number
     - passes
   * - ``test_credit_leak``
     - a die that keeps back final responses until every credit is owed; link re-initialised
     - not yet written at top level. ``unit.fabric.credits`` loses two credits and sees one event,
       one re-init and the credits back, and passes. ``unit.fabric.reinit`` reads a line on each
       die while the link is down for that re-init, and checks that both reads wait for the link,
       take memory data, and that neither die enters the partition state or counts a fatal event.
       ``unit.fabric.reinit_fail`` holds die 1's end in reset, so that die 0's re-init fails after
       four ack time-outs, and checks the partition state, one fatal event on each die, and the
       held read answered ``POISON``
   * - ``unit.fabric.owed_data``
     - a link lost while a snoop tracker owes a data message; the data dropped, no tag left from
       before the loss, reads both ways after the partition clear
     - passes
   * - ``unit.fabric.castout_timeout``
     - the home's first answer to a cast-out lost; the cast-out sent again after ``TO_FRESP``, one
       event, the line installed at the home
     - passes
   * - ``unit.fabric.castout_home_down``, ``unit.fabric.castout_sender_down``
     - a link reset at the home while a cast-out's data is owed, and at the sender while the home
       holds the whole line before its install pass; one send before the loss and one after link
       init, one answer, no buffer or data tag left at the home
     - pass
   * - ``unit.fabric.castout_duplicate``
     - a cast-out's first copy written to the memory of a full home set with its answer lost; the
       home fills the line and stores to it while the link is down, and the copy sent after link
       init must not overwrite the store
     - passes
   * - ``unit.fabric.castout_buffers_full``, ``unit.fabric.castout_victim_refusal``
     - a cast-out refused with the home's four buffers taken, and one whose install pass meets a
       home miss that chose the line's way as victim; both sent again and installed
     - pass
   * - ``unit.fabric.castout_send_limit``
     - a cast-out left unanswered with ``LIMITS.REJECT`` at 2: three sends, then one requester
       code 11 event, the link re-initialised, both dies in the partition state, and the home's
       read answered ``POISON``
     - passes
   * - ``unit.fabric.snoop_link_down``
     - a link lost while a snoop tracker waits for its combined response after IM data, and
       again after its first query; no message for it after the loss, the give-up by ``TO_SNP``
       with the poisoned write, the copy invalid
     - passes
   * - ``unit.fabric.abort_in_pass``
     - an exclusive fetch of a line held changed on the other die, aborted at once by the
       requester, with the ``ABORT`` handed to the holder's snooper in each cycle from the one in
       which the snoop enters the queue to ten cycles after it is taken: one final response for
       the aborted attempt, no query, no give-up, no poisoned line, and the retry gets the stored
       bytes
     - passes
   * - ``test_partition_state``
     - unplanned link down; memory fills poisoned until ``CTRL.PART_CLR``
     - ``fab_link_reset`` (see `Reset tests`_), the downed-die case of ``unit.fabric.csnp``,
       ``partition_dma`` and ``dma_partition`` (DMA reads and a partial write from memory in the
       state) pass
   * - ``castout_resend_store``
     - die 1's cast-out of a line homed here sent again after die 1's ``TO_FRESP`` while its
       first copy is held back; a core here stores to the line before the first copy arrives, and
       the final value is read by a core, by DMA and from memory. A last round has the home hold
       the first copy behind its own read of the line until die 1 sends it again
     - passes. The limit on resends is tested by ``unit.fabric.castout_send_limit``
   * - ``castout_link_down``
     - link 0 down in the middle of a cast-out: at the home after the command and data tag, and
       after an install whose answer was lost; at the sender after the data reached the home, and
       with the data lost in the wire. Data is checked after each, and a data message from die 1
       follows the first case
     - passes. ``sys_castout_link_down`` resets the link between two real dies as soon as the
       cast-out command leaves, from the sender's end and from the home's, and passes
   * - ``castout_wait_past_bound``
     - in the build with two ways, a ``FETCH_RO`` of a line that waits behind its cast-out toward
       link 0 held in reset with its enable set, with ``TO_FRESP`` at 1,400 and ``LIMITS`` at
       reset; the read must be answered ``POISON`` after the give-up at the 64th expiry, no
       earlier than 64 x 1,050 cycles after the send and no later than one attempt of the answer
       bound after 64 x 1,400, and must have waited more than 65,536 cycles
     - passes
   * - ``snoop_link_down``
     - link 0 down while a snoop tracker waits for its combined response after IM data, while it
       is querying, and after a Miss as home; a poisoned write-back and one snooper event after IM
       data, the line readable after the Miss
     - passes
   * - ``home_read_castout``
     - a cast-out of a line homed here reaching this die between the home's memory read and the
       combine, six offsets with a core here reading and six with die 2 reading; the cast-out's
       sender answers the read Miss, and the reader must get its data
     - passes
   * - ``home_read_castout_late``
     - the same meeting after the combine: the cast-out reaches this die after the last partial
       response of the core's request and before the core's first beat (four delays), or after
       die 2's combined response and before this die sends die 2 its data tag (four delays)
     - passes
   * - ``snoop_ro_home_read``
     - this die is the home and holds the line ``MC_RO`` for a core; die 1's exclusive request
       combines as RO Hit and XI Sent before the core's XI is taken (two rounds) or acknowledged
       (two rounds), and die 1 must get the line from this die's memory
     - passes
   * - ``castout_removed_home``
     - this die's cast-out to die 1 whose command is lost in the wire as software clears link 0's
       enable, a planned removal whose flush missed the line; by the time-out rules the cast-out
       ends, and a core's read of the line that waits behind it is answered ``POISON`` (home out of
       reach) within (``LIMITS.REJECT`` + 2) x ``TO_FRESP`` + 3,000 cycles
     - passes
   * - ``writeback_removed_home``
     - the same for a snooper's poisoned write-back: die 1 never sends its combined response after
       this die's IM data, and the enable of the link toward the line's home, die 3, is cleared
       while the snoop tracker waits; one snooper event and the core's copy gone after ``TO_SNP``,
       then a core's read answered ``POISON`` within the bound
     - passes
   * - ``giveup_writeback_late``
     - die 1 sends a poisoned write-back of a line homed here after the line's newer value has
       reached this die: after the home's own cast-out (``FR_CO_MEMORY``, memory poisoned, a core's
       read answered ``POISON``), while a core here owns the line (``FR_CO_INSTALL``, the write-back
       dropped, the stored value read back), and after die 2's cast-out into a full home set
       (``FR_CO_MEMORY``, poisoned). The write-back comes from the BFM on request, since a BFM
       does not time out as a snooper
     - passes
   * - ``query_crossing``
     - a snoop tracker's query crossing the combined response it asks for, with ``TO_CRESP`` at 64
       and die 1 holding its combined response back 12 to 48 cycles; die 1 sends the combined
       response again, the snooper applies it once (owner demoted, die 1 ``IM_MC_RO_CH``) and logs
       the second copy as snooper code 3; at least one of the three rounds must cross
     - passes, every round crossed
   * - ``query_crossing_requester``
     - die 1's query for this die's broadcast, sent as its own IM Hit reaches this die (0 or 16
       cycles later), reaching this die after the combine while the combined response is on its way;
       this die sends the combined response again, die 1 answers both, the read is granted, and
       the only event allowed is one stray (requester code 5) for die 1's second final response
     - passes, both rounds crossed with one stray logged each
   * - ``log_same_cycle``
     - two undefined commands crossing two core ports in one cycle, and three stray partial
       responses reaching one requester slice over three links in one cycle; ``ERR_CNT``,
       ``LOG_OVF_CNT`` and the unit counter count every event
     - passes
   * - ``unit.link``, ``unit.link.idle_gap``
     - random single-bit flips on both regions with nak and selective resend, and lone messages
       lost before idle flits; double-bit beats and duplicates are in the bench but in no line of
       the test list, and the bench makes no undefined types
     - passes
   * - ``unit.link.stall``
     - deliveries stalled past ``TO_LINK`` but below ``TO_LINK.STALL``, so the sender resends on
       its ack time-out and the link stays up; a nak lost in every copy is not yet written
     - passes
   * - ``unit.link.stall_limit``
     - deliveries stalled past ``TO_LINK.STALL``; one fatal down event with the stall cause at
       the stalled end and one ``INIT`` down event at the other, the link held down until its
       enable is cleared and set, traffic after that
     - passes
   * - ``fab_link_stall``
     - one slice's requester held from taking region 2 deliveries of link 0 with ``TO_LINK.STALL``
       at 200; the fatal link-down event with cause 5 first in the log and the link's only event,
       the partition state, the waiting miss answered ``POISON``, the link still down 1000 cycles
       later with its enable set, and back up after the enable is cleared and set
     - passes
   * - ``unit.link.crossing``
     - a command, a region 2 message and a data message each sent alone across a quiet link,
       from the sending link's take to the far slice's take
     - 29 cycles for the first beat of a data message, 28 for a one-flit message (``make test``,
       figure ``link_crossing``, budget 29), passes
   * - ``test_link_replay_limit``
     - one message failing more than ``LIMITS.REPLAY`` times; link down
     - not yet written (``unit.link`` has it behind ``+blackout_at``, which no test line sets)
   * - ``unit.link``, ``unit.link.init_id``, ``fab_link_init``
     - both ends starting apart, a neighbour with the wrong die id, a per-link reset; the enable
       cleared and set is in the bench but in no line of the test list
     - passes
   * - ``unit.fab_mux``, ``unit.fab_mux.s2``, ``unit.fab_pair``
     - the per-link multiplexer alone, with its tag order filled and a link down in mid-traffic,
       and two links with multiplexers joined through faulty wires against a scoreboard
     - passes
   * - ``unit.link_tags`` and its variants, ``pair_skip_dup_tag``, ``pair_skip_lost_data``,
       ``pair_skip_castout_tag``, ``dup_data_im_fill``
     - data tag pairing by dref: tags with no data message and second copies of tags dropped by
       the next data message with one requester code 5, early data parked for its tag while the
       messages behind it go on, strays dropped when a later data message pairs, at the pairing
       bound or at the next send of their tracker, copies of a parked message dropped at once, tag
       drops after a late tag below a small stall limit, a full tag queue; at the top level the IM
       fill, read or cast-out behind such a tag or copy completes with its own data
     - passes
   * - ``pair_park_wrap.full``, ``pair_park_wrap_remote``, ``pair_park_wrap_castout``
     - a second copy of die 1's data message parked, then the tracker it names sends until its
       sequence number comes round (255 local reads on one requester tag, or 255 reads homed on
       die 1 whose data crosses the link, or a cast-out tracker of die 1 set back one step), and a
       later send with the copy's reference: the later read or cast-out gets its own data, and
       the copy is logged once as a stray
     - pass
   * - ``layout_fabric``
     - on the layout build with die 1 only: die 1's snoops in each answering state of the snooper
       table (Miss for a read and a prefetch, IM Hit with no core copy, IM Hit and XI Sent after a
       demote, an invalidate and a conditional exclusive read of a locally changed line, and an
       I/O read that leaves the owner its copy), a cast-out into die 1's empty slot and to memory
       past its full set, die 1's cast-out into an empty slot here, and a local miss whose first
       broadcast die 1 answers IM Reject, MM Reject or not at all
     - passes
   * - ``layout_ro_hit_xi``
     - on the layout build, die 1 reads exclusive a line that this die holds read-only beside die
       1's multicopy, which must answer RO Hit and XI Sent
     - passes
   * - ``layout_upgrade``
     - on the layout build with die 1 only: a DMA read that die 1 answers IM Reject, and one it
       answers MM Reject as the home, on every attempt until ``LIMITS.REJECT`` ends it with
       ``SLVERR`` and a logged event, then upgrades of a local read-only copy beside die 1's
       multicopy and of ``IM_MC_RO_CH`` taken from die 1 by an intervention
     - passes
   * - ``layout_dma``
     - on the layout build: byte-strobed DMA writes to a missing line, a line two cores hold
       read-only, a line a core owns changed (one XI, the owner loses it) and a changed line with
       no core copy, two writes to one line, a full write beside a partial one, and eight writes
       in flight to one set, each line read back by a core
     - passes
   * - ``layout_dma_bursts``
     - on the layout build: DMA bursts of two, four and eight lines in one 4 KB page, written
       whole and in part over a line a core owns changed, read back by bursts and by a core, and
       a write and a read across the page edge answered ``SLVERR`` and logged as I/O codes 2 and 1
     - passes
   * - ``layout_illegal``
     - on the layout build: a fetch sent with no credit left while the block is disabled, and a
       fetch with the tag of the core's outstanding fetch, each answered ``ERROR`` and logged
       (cif codes 6 and 10) while the other requests are served
     - passes

AXI and registers
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``test_axi_master_shape``
     - burst shape, IDs, one write per line, ``WUSER`` on poisoned lines
     - not yet written at top level (the memory master checker refuses an unknown read ID in
       every test)
   * - ``mem_error``
     - ``SLVERR``, ``DECERR`` and ``RUSER`` on reads give ``POISON`` fills and a logged event
     - passes
   * - ``mem_write_error``
     - a cast-out write answered ``SLVERR`` once and ``DECERR`` every time, the lost line then
       read poisoned by a core and by DMA
     - passes
   * - ``mem_late_read``
     - read data arriving after the first and after the second ``TO_MEM`` expiry, then reads that
       reuse the timed-out ID
     - passes
   * - ``mem_read_stall``
     - core misses on every slice and DMA reads meeting at the memory read address channel while
       it is held off four cycles in five
     - passes
   * - ``test_pwb_read_hit``
     - a read of a line waiting in the posted write buffer; buffer full
     - not yet written
   * - ``dma``, ``dma_partial``, ``dma_same_id``
     - full and partial writes, 8 reads and 8 writes in flight, bursts of up to 8 lines; longer
       bursts up to 256 beats are not yet written
     - passes
   * - ``dma``, ``dma_same_id``, ``dma_meets_miss``
     - same-ID order, one AWID across slices with B only after the data is visible, a DMA read
       meeting waiting core fetches
     - passes
   * - ``dma_4k``
     - bursts across a 4 KB page refused and logged, with no line changed
     - passes
   * - ``dma_wlast``
     - early and missing WLAST refused and logged, the port working afterwards
     - passes
   * - ``test_dma_illegal``
     - FIXED and WRAP bursts, narrow size, address not line-aligned, odd beat count
     - not yet written at top level
   * - ``dma_range``
     - ``DECERR`` just outside ``[ADDR_LO, ADDR_HI)`` and the window, with no memory access and
       I/O code 4 logged, and ``OKAY`` just inside each bound
     - passes
   * - ``dma_window``, ``dma_window.up``
     - the buffer window in two reserved ways: whole and partial writes, reads, a four-line
       burst, no memory access, core fetches refused with cif code 3, and a set of sixteen core
       lines that cannot all stay resident beside the reserved ways; a window access meeting an
       entry that is not ``RSV`` is not yet written
     - pass
   * - ``dma_poison``
     - DMA read of a line poisoned by ``RUSER`` (``SLVERR``, ``RUSER``, I/O code 5), a partial
       write merged into it, its cast-out with ``WUSER``, and a whole-line write that clears it.
       Poison write-back after an uncorrectable data beat is not tested, because no port makes one
     - passes
   * - ``dma_hot_read``
     - sixteen DMA reads of a line that eight cores fetch and store; the specification gives no
       bound, so completion and data are checked
     - passes, with the DMA start hold in place of the meeting bound
   * - ``regs_reset``, ``regs_map``, ``regs_offset``, ``unit.check_regs``
     - reset values, patterns through every register, byte strobes, read-only and locked
       registers, undefined and byte offsets, and the register header against the register tables;
       ``RSV_WAYS`` written while enabled, its walk refusing a second write until ``RSV_BUSY``
       falls, and ``DEL_CTRL`` START reading 0. Every read is compared whole, so the bits that a
       register table does not list must read 0 after writes of ones, in ``CTRL`` as well, and
       every ``LOG_STATUS`` read of a test that checks the log must show them 0
     - passes
   * - ``counters``, ``ack_log``
     - first event kept, overflow and ``LOG_OVF_CNT``, per-unit counters, saturation, interrupt
       enable and clear, ``CE_CNT`` left alone by uncorrected events, the pipe event's address and
       syndrome, and the acknowledgment event with no outstanding XI
     - passes
   * - ``xi_blame``, ``log_syndromes``, ``log_syndromes.up``
     - syndrome and address of the XI time-out (slot of the silent core's XI and the core) and of
       the pipe event; in the UP build a HOME map naming another die changes nothing. Local fetch
       codes 1 and 2 and XI code 2 have no port stimulus
     - passes
   * - ``ce_link``
     - single-bit flips in link data beats corrected and counted in ``CE_CNT``, which counts on
       from a written value and saturates; a region 2 flip is not a corrected event
     - passes
   * - ``fatal_link_down``
     - an unplanned link loss logs the fatal link-down event, sets ``FATAL_CNT``,
       ``INT_STATUS.FATAL`` and ``irq_fatal`` under each ``INT_ENABLE`` value, and a planned removal
       logs the same code as an error
     - passes
   * - ``poison_list_fatal``, ``poison_list_fatal.up``
     - nine cast-outs refused twice overflow the poison list of eight: home codes 5, 8 and the
       fatal 9, counters, log overflow and both interrupts under their enables and clears
     - pass
   * - ``scrub``
     - traffic with ``SCRUB`` at 1 and at 0, data checked and nothing logged; no port can make a bad
       beat, so what a scrub pass corrects is not observable
     - passes
   * - ``rsv_walk``
     - fifteen ways reserved and released under traffic: the held lines of a set flushed with
       their data in memory, one usable way left, and two lines resident again after the release
     - passes
   * - ``delete_ctrl``, ``delete_poison``, ``delete_victim``
     - a delete waiting for an XI acknowledgment holds ``DEL_BUSY`` and refuses a second START,
       ``DEL_DONE`` holds until the next START, a deleted entry ends at once, set bits above the
       set count are ignored, deletes log nothing; a poisoned changed line deleted is written to
       memory with ``WUSER`` and its merged bytes; the delete of the way a waiting miss chose as
       its victim ends only after the miss has answered its core, and flushes the line it installed
     - passes

Timing sweeps
-------------

These tests move one request, release or link reset a cycle at a time across the window in
which two events meet at the ports, so that a design change of one cycle in the XI egress, the
snooper's view of the link, tracker admission or the fill path still lands on a case. Each
checks at the ports that its offsets crossed the meeting, and fails if they did not. The quick
forms in ``make test`` run the offsets around the meeting, and the ``.full`` forms of ``make
test-long`` run every mode and offset.

An XI watch in the testbench fails any XI for a line offered to a core whose fetch of that line,
sent while it held no copy, has not yet had its last beat taken, because such an XI can only
come from a later pass and so has overtaken the grant.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``xi_grant_sweep``, ``xi_grant_sweep.full``
     - core A fetches a line and core B fetches it 0 to 23 cycles later: hit ``FETCH_EX`` after
       ``FETCH_EX``, ``FETCH_EX`` after ``FETCH_RO`` (the early class), ``FETCH_RO`` after
       ``FETCH_EX`` and a store (demote), a miss, and a hit and a miss with A's response port
       held until 0 to 23 cycles after B; statuses, the holds that the order of the passes gives,
       no XI ahead of A's grant, B's grant not before A took an invalidate of a read-only copy
       and not before A acknowledged any other XI, copies and credits at each round's end
     - passes (modes 1 and 5, offsets 5 to 9); every mode at every offset ran on an earlier
       version of the test and met no overtaken grant, and the ``.full`` form was not run
   * - ``admit_pair_sweep``, ``admit_pair_sweep.full``
     - two cores transfer fetches of one line up to three cycles apart either way, hit and miss,
       for ``FETCH_EX`` pairs and mixed pairs; one core's ``FETCH_RO`` and ``FETCH_EX`` of one
       line 1 to 3 cycles apart, answered in request order; a fetch reusing the tag of the core's
       outstanding miss 1 to 8 cycles after it, answered ``ERROR`` with one memory read and one
       logged error; the transfer offsets seen at the ports must cover the sweep
     - passes with the two pairs of ``FETCH_EX`` and mixed commands at offsets -2 to 2, the
       fetches of one core and the reused tag; the quick form was cut to offsets -1 to 1 after
       that run and not run again, and the ``.full`` form was not run
   * - ``fill_xi_sweep``, ``fill_xi_sweep.full``
     - with the links up, core A reads a line that die 1 sends as IM data, or whose poisoned
       memory copy die 1 sends as home, while core B's ``FETCH_EX`` of another line sends A an XI
       offered before and after the fill's first beat; then A takes a line exclusive from die 1
       with its response port held and B's ``FETCH_EX`` of that line waits, with the release
       swept over 0 to 11 cycles; data by the reference model, ``POISON`` for the poisoned fill,
       the early class for B's grant, no XI ahead of A's grant, die 1's state afterwards. An XI
       for another line and the fill's first beat never met in one cycle: the design offered the
       XI 2 or more cycles ahead or 8 cycles after, and held the poisoned fill's XI 5 cycles
     - passes with all three modes (offsets 1 to 11 and 0 to 11); the quick form was cut to the
       IM and held modes after that run and not run again, and the ``.full`` form was not run
   * - ``link_cut_sweep``, ``link_cut_sweep.full``
     - die 1 sends four reads (two answered Miss at once, two taking a home snoop tracker) and
       link 0 is reset with its enable set so that the first broadcast arrives 6 cycles before
       to 6 cycles after the register write; after link init die 1 sends two more reads 0 to 3
       cycles after its end is up; no message for a broadcast of the old link-up period reaches
       die 1 after link init, every read ends Miss, and the lines read back from the cores
     - not yet run to its end (see the known-issues list); both forms are in ``make test-long``
   * - ``rsp_arb_sweep``, ``rsp_arb_sweep.full``
     - core A misses on a line of slice 1 while two stores to a line it owns, a hit and a
       ``FETCH_EX`` of the stored line compete for its response port, and core C's ``FETCH_EX`` of
       the missed line sends A an XI. The others are sent so that the first store's ``DONE`` lands
       from 4 cycles before the fill's first beat to 4 after (6 in the ``.full`` form), and then
       with A's port held until around the fill's arrival; the stores end in order, the
       ``FETCH_EX`` is answered after both, each transfer gets one answer, no XI comes ahead of
       A's grant, and every grant carries the reference model's data. The free sweep must put the
       ``DONE`` both before and after the fill's first beat
     - passes (quick and ``.full`` forms)
   * - ``rsv_enable_sweep``
     - each round writes ``RSV_BASE`` and ``RSV_SIZE`` (60 lines, the base moving between two
       places) while disabled, reads them back and enables the block, with DMA posted from 3
       cycles before the enable write to 5 after: a window write, a read of the window line
       written in the round before under the other base, which must return that data because the
       window line is placed by its number, a read and a partial write just outside each edge,
       and a two-line read across the upper edge answered ``DECERR`` and logged as I/O code 4
       with its address, ``AxLEN`` and ``AxID``, the only event of the round. No window line
       reaches memory, the lines outside read back right from a core, and a core fetch in the
       window is answered ``ERROR`` and counted by the core interface
     - passes (window writes accepted from 4 cycles before the enable to 3 after)
   * - ``abort_links``, ``abort_links.full``
     - on each of the three links: the ``ABORT`` of ``abort_in_pass``, 3 to 8 cycles after the
       broadcast (0 to 12 in the ``.full`` form), which must end some cases untracked (one final
       response, snooper code 3) and some tracked (a partial response, then the final one), with
       nothing sent after the final response and the retry served with the core's stores; then
       two reads from the same die of lines held changed by cores here, the second sent so that
       its partial response leaves from 3 cycles before the first's combined response arrives to
       3 after (6 in the ``.full`` form), both served from this die's copy with nothing logged
     - passes (quick and ``.full`` forms)

Reset tests
===========

Every reset is tested alone, in mid-traffic, and with an access in the first cycle after it ends.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``reset_open``, ``reset_mid``
     - requests on every core, the DMA port and the register port presented during the sweep and
       taken in the first cycle each port opens; nothing served while the block is disabled
     - passes
   * - ``reset_mid``, ``reset_open``
     - ``rst_n`` during random traffic; no port transfers during reset and the sweep, and traffic
       after it is correct
     - passes
   * - ``randinit`` runs
     - the block started from random flop values, then reset and run (``backpressure``, the
       ``random`` runs but ``random.dmard12``, ``reset_mid``, ``reset_open``)
     - passes
   * - ``fab_link_reset``
     - link 0 reset with its enable set under misses: partition state, fatal event, ``POISON``
       fills, ``CTRL.PART_CLR``, and a request as soon as ``STATUS`` shows the link up again
     - passes
   * - ``sys_link_reset``
     - four dies: dies 0 and 1 run random traffic, which snoops dies 2 and 3, while die 2 holds
       the reset of its link to die 3; both ends must enter the partition state, which the test
       clears, and each die then reads a line homed on the other in the first cycle after link
       init has ended at both ends (the cycle is foretold from the INIT flits on the wires)
     - passes
   * - ``sys_link_off``
     - planned removal: every die clears its link to die 3 (which holds no line) while dies 0 to
       2 run random traffic; every request completes, no later broadcast goes toward die 3, and
       no die enters the partition state. The flush before the removal is not exercised
     - passes
   * - ``sys_die_reset``, ``sys_die_reset.4``
     - one die reset alone with its links up and no line in flight
     - passes
   * - ``sys_die_reset_busy``
     - four dies: the cores of die 3 run random traffic on lines homed on die 3 when it is reset;
       a request presented during the reset must cross the port in the cycle the port opens, the
       other dies must enter the partition state, and die 0 reads a line homed on die 3 in the
       first cycle after link init. The other dies are idle during the reset, because fills from
       memory in the partition state are answered ``POISON``, which the reference model cannot
       predict, and the lines of die 3 are no longer checked after the reset
     - passes

Random tests
============

Each random test runs on fixed seeds given in ``dv/tests/tests.txt`` or
``dv/tests/tests_long.txt``, with random backpressure on the readies the testbench drives.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - mix
     - status
   * - ``random.up21``, ``up_e2e``
     - UP build, 16 cores, DMA on both slave ports
     - passes
   * - ``random.s11``, ``s13``, ``s16``, ``random.dmard12``, ``backpressure``, and
       ``random.s12``, ``s14``, ``s15`` (``make test-long``)
     - MP build with idle links, sixteen cores with evictions, DMA in most seeds
     - pass
   * - ``sys_random.s21``, ``sys_random.s22``, ``sys_random.s41``
     - two and four dies, every home, skewed wires, no errors (``s41`` at 20 operations per core,
       and at 60 as ``sys_random.s41.long`` in ``make test-long``)
     - pass
   * - ``sys_random.rate61``
     - four dies on 24-cycle wires with a flipped bit in one flit in 10,000 and one response in
       1,000 dropped and one duplicated, after a warm-up on clean wires; every transaction
       completes with data and states checked, every discarded or dropped message arrives good,
       and the longest replay is the error-rate figure
     - passes
   * - ``sys_random.e62``, ``sys_random.le63`` (``make test-long``)
     - four dies from random flop values, warmed up on clean wires, then skewed wires with
       backpressure, flips and dropped and duplicated messages of both regions (responses only in
       ``le63``)
     - pass, with longest replays of 57 cycles (``e62``) and 59 (``le63``) on 24-cycle links
       (``make test-long``, figure ``replay_cycles``)
   * - ``sys_random.l31``, ``l32``, ``l51``, ``l52`` (``make test-long``)
     - longer runs of two and four dies, every home, skewed wires, no errors
     - ``l31``, ``l32`` and ``l52`` pass. ``l51`` fails: a line that no fault touched is
       answered ``POISON`` to every fetch from the first error on. The cause is not traced, and
       the test is not yet in the known-issues list
   * - ``sys_random.err23``, ``sys_random.lerr53`` (``make test-long``)
     - two and four dies with link faults from the first request
     - pass, with longest replays of 59 cycles (``err23``, ``make test``) and 60 (``lerr53``,
       ``make test-long``) on 24-cycle links (figure ``replay_cycles``)
   * - ``random.hot31``, ``random.hot32``, ``random.hot46``
     - a small pool of lines (``+tags=4``) shared by every core of one die
     - pass. ``hot31`` and ``random.hot46.long`` (400 operations per core against 150 in CI) run
       in ``make test-long``
   * - ``random.s13``, ``random.hot32``
     - illegal core commands and stray acknowledgments; random data, tag and memory errors are
       not yet in the mix
     - passes

Measurements
============

Each target is the requirement's figure and is measured by the test named here under
``make test``, or under ``make test-long`` where the row says so. Results go into the README with the target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 24 28 32 16

   * - target
     - test
     - set-up
     - status
   * - local hit, first beat within 14 cycles
     - ``hit_latency``, ``hit_latency.full``
     - unloaded, from request valid to the first beat, on every slice
     - 10 cycles (``make test``, ``hit_latency`` and ``hit_latency.full``), passes
   * - streaming misses, at least 70% of a slice's data port
     - ``stream``, ``stream.up``, ``stream_fabric``
     - 120-cycle memory, locally homed lines; MP build with idle links, UP build, and MP build with
       three remote dies answering Miss; one slice, four slices (``stream`` and ``stream.up``),
       changed victims
     - 68% on one slice and 100% on four (``make test``, ``stream``), 68% on one slice in the UP
       build (``make test``, ``stream.up``) and 64% with remote dies answering Miss (``make
       test``, ``stream_fabric``). With changed victims, 68% (``make test-long``,
       ``stream.changed`` and ``stream.up.changed``) and 51% with remote dies (``make test-long``,
       ``stream_fabric.changed``). All fail, in the known-issues list
   * - remote intervention, first beat within 80 cycles
     - ``fab_intervention``, ``sys_latency``
     - 24-cycle links, line IM on another die, with and without a core owner, and a line homed
       on the requesting die with no core owner
     - 80 cycles for ``FETCH_RO`` and ``FETCH_EX``, 86 with a core owner (``make test``,
       ``fab_intervention``). 78 cycles from the remote L2 and 85 from a remote core owner between
       two real dies (``make test``, ``sys_latency``). A line homed on the requesting die takes
       80 cycles (``fab_intervention``) and 78 (``sys_latency``). Both fail on the figure with a
       core owner, in the known-issues list
   * - each replay within 64 cycles
     - ``unit.link``
     - full link load, from the nak of the missing message to delivery of the good copy
     - 58 cycles (``make test``, ``unit.link``) and 57 (``unit.link.idle_gap`` and
       ``unit.link.init_id``), passes. A resend that is itself lost waits for the ack time-out,
       and the worst of four such messages takes 285 cycles from the link's take to delivery
       against 192 (``make test``, ``unit.link.resend_lost``), which fails, in the known-issues
       list
   * - each replay within 64 cycles, under one flip in 10,000 flits with dropped and duplicated
       responses
     - ``sys_random.rate61``
     - four real dies, 24-cycle wires, from the arrival of a bad copy (or of the flit after a
       dropped message) to the arrival of the good copy, measured in the wire model
     - 57 cycles, the longest replay of the run (``make test``, ``sys_random.rate61``), passes
   * - no request rejected more than 8 times
     - ``sys_contend64``, ``sys_contend``
     - 64 requesters (sixteen cores on each of four dies, build ``sys4c16``) on one line, a third
       of the rounds reads and the rest an exclusive fetch and a store, and 16 requesters (four
       cores on each of four dies) taking the line exclusive and storing, both with
       ``LIMITS.BACKOFF`` at 200; a request's rejects are its die's broadcasts for it less one
     - 5 rejects with 64 requesters (``make test-long``, ``sys_contend64``, one seed at four
       rounds per core, 20 of 256 fetches on the fabric), passes. 4 rejects with 16 requesters
       (``make test``, ``sys_contend``), passes. The fabric bench's contention case measures 2
       (``make test``, ``unit.fabric.fair``)

Protocol model and formal
=========================

``make model`` runs the Murphi models of the fabric protocol (two dies without a request limit,
three dies with a limit) and of the slice pipeline. ``make -C model original`` puts each rule back
as first written and checks that its model then fails, and ``make model`` does not run it. Each
counterexample they found is a directed test above, named after its case file in
``dv/tests/cases/`` (``model_*``, with the prefix ``fab_`` for the fabric cases). ``make formal``
runs bounded searches on the formal build (one set of two ways, two cores, the links idle) and
on a link pair, ``make formal-long`` adds the same build with link 0 joined to a model of a
second die, and the same assertions are bound into every top-level simulation
(``dv/formal/bl2_coh_mon.sv`` and ``dv/formal/bl2_rsp_chk.sv``). The testbench notes describe
the harness, what it leaves out and the depth of each task.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - property or run
     - scope
     - status
   * - single master
     - formal build and every simulation
     - assertions ``a_single_master``, ``a_owner_in_dir``, ``a_dir_one_owner`` and
       ``a_dir_one_way`` bound into every top-level simulation, passing in the tests run; a
       bounded search from one state (``opening`` task of ``make formal``), which passes at
       depth 16; no proof from reset
   * - inclusion
     - formal build and every simulation
     - assertion ``a_inclusion`` bound into every top-level simulation, passing in the tests
       run, and caught a planted fault that dropped the requester's bit on a read-only grant; a
       bounded search from one state as above
   * - bounded retry
     - formal build, with its depth stated
     - assertion ``a_answer_bound``, 256 cycles in the harness, and in simulation the answer
       bound of the time-out rules computed from the die's live registers, passing in the tests
       run; ``castout_wait_past_bound`` waits behind a cast-out past 65,536 enabled cycles
       within it, and a planted never-answering tracker trips it; no task reaches its depth,
       and the model die of ``make formal-long`` never rejects, so nothing is proved
   * - link order, nothing lost or duplicated
     - link pair and every simulation with links
     - ``link_order`` task, bounded at 12 cycles after link init with up to two faults, passes;
       PDR (``link_prove``) did not start within its limit; the delivery bounds are not proved

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the RTL and runs the
test that the row names. The 30 rows are deliberate test bugs, drawn across the units with half
in control logic. ``make mutants-ci`` runs every row but the waived one in CI. In the last CI
run, 27 rows were killed, rows 4 and 20 were proved equivalent, and row 15 is waived by reasoning
without a proof. Rows 5, 19, 25 and 26 are killed by cases added for them, and row 30 by the
directed upgrade test ``upgrade_clean_master_evict``. ``dv/mutants/README.rst`` has the detail.

Cover points
============

Coverage is to count each of these at least once. ``make coverage`` counts the points that have
covergroup bins over the top-level runs of the layout build in Verilator, and fails while a bin
is missed or a point has none. "Partly counted" means that some points of the row have bins.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - group
     - points
     - status
   * - local commands
     - every command against every state of the local results table
     - not collected
   * - fabric responses
     - every partial response rank, every combined code, every data source, NOTICE copies
     - not collected
   * - conflict rules
     - each of the five rules, victim answered from the directory, victim chosen again
     - not collected
   * - fairness
     - FV token passed, FV entry time-out, admission held, reject limit reached
     - partly counted: the FV entry time-out and reject limit log codes
   * - resources full
     - ingress queue, egress slots, XI slots, snoop queue (24 per link), snoop trackers with the
       reserved ones used, cast-out trackers, posted write buffer (48), DMA reads and writes in
       flight (8)
     - partly counted: DMA reads and writes in flight
   * - link
     - each error kind, nak repeat used, ack time-out resend, 64 messages unacknowledged, link
       init from each side
     - partly counted: the error kinds and the ack time-out resend by log code
   * - cast-out
     - installed, written to memory, rejected and retried, speculative read discarded
     - not collected
   * - errors
     - poison on beat 1, fence by time-out, partition state, line delete, every log code
     - counted, partly hit
   * - DMA
     - burst length classes, strobe patterns, window access, same-ID ordering hazards
     - counted, partly hit
