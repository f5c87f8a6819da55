=======================
Benson-L2 design review
=======================

Before design work the plan was reviewed against the requirements by reviewers who had no part in
it. They worked concrete cases through it (operations meeting on one line, full queues, errors and
resets in mid-operation) and recomputed its budgets. Each finding was checked before it was
accepted. Where a row gives a fix, the architecture and the interface specification carry it,
and a row without one stays open.

* DR-01 to DR-16 come from the first review.
* DR-17 to DR-22 come from a second pass over the fabric protocol. Their rules are in the
  interface specification and their cases in the test plan. The fabric carries its main
  path, the requester's and the snooper's containment, the fairness interlock, DMA line
  operations and the lost-credit check.
* DR-23 to DR-26 and DR-33 were found while the budgets were recomputed and the specification was
  written.
* DR-27, DR-28, DR-31 and DR-32 come from the protocol models.
* DR-29, DR-30 and DR-34 were found while the units were built and measured.
* DR-35 to DR-40 come from the review of the fill change (Fill without holding the tracker, in
  the architecture). The built design has that fill path only for misses that need no broadcast
  and whose victim has no core copies, and for misses whose combine names an IM die as the data
  source, and the rows say how the built design meets each case.
* DR-41 to DR-52 were found by the tests and proofs written for the fabric and DMA rules, or by
  reading them.
* DR-53 to DR-65 were found at the ports by a later review of the built block. Each has a test
  that failed before its fix.
* DR-66 to DR-69 come from a review of the data tag pairing (each data message names its tag) by
  a reviewer who had no part in it.
* DR-70 to DR-73 were found when the round-robin arbiters outside the pipeline were traced for the
  fault of DR-59, a requester whose eligibility comes and goes in step with the grants of others.
* DR-74 was found by a test that ran a documented wait longer than the answer checker allowed.
* DR-75 and DR-76 come from a second review of the data tag pairing.
* DR-77 comes from a review of the parked data message.
* DR-78 was found by reading the snoop credit rules against the snooper's queue.
* DR-79 was found by a long random seed of the system harness, and its in-pass part by a test
  that swept the cycle of the ``ABORT``.
* DR-80 was found by a test that sent one tracker round its sequence numbers behind a parked
  copy.

A row's last column names the test or run that shows the fix, and whether it passes or fails.
Tests run under ``make test`` unless the row names ``make test-long``, and a failing test is in
the known-issues list. ``make model`` runs the protocol models, which pass, and a row names the
model file where its run checks the case. A figure
names the make target and the test that measured it. Otherwise the column reads "not yet
covered" until a test exists.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 32 18

   * - id
     - severity
     - failing case
     - fix, or reason for none
     - covered by
   * - DR-01
     - high
     - Die E holds a line ``IM_MC_RO_CH`` and die A holds ``MC_RO``. E's core asks for it
       exclusive. The partial responses are RO Hit and XI Sent from A, Local IM Hit from E and
       Miss from the home, so the highest rank is RO Hit and XI Sent and memory was named as the
       source. E's fill overwrote its changed data with stale memory.
     - The requester is the data source whenever its own entry is Local IM Hit, and keeps CH. The
       combined response names its source explicitly.
     - ``make model`` (``bl2_fabric.m``, one ``MC_RO`` copy); ``unit.fabric`` (one copy, passes);
       ``fab_upgrade`` (a changed line with one ``MC_RO`` copy, and a clean line with two,
       passes); ``sys_upgrade`` (passes); a changed line with two copies not yet covered
   * - DR-02
     - high
     - Die B holds ``IM_RO_CH`` with a core copy. A reads the line, gets B's IM Hit, fills and
       answers IM Hit to C's exclusive request while B still answers IM Reject. IM Hit outranks
       IM Reject, so C proceeds, and B then applies A's combined response as ``MC_RO`` with its
       core holding stale data.
     - After a non-reject combined response the requester keeps rejecting snoops of the line until
       it has the final response of every die that must act, the old master included, and has
       written its directory (conflict rule 2).
     - ``make model`` (``bl2_fabric.m``, three dies); ``sys_migrate`` runs the two requests in
       sequence and passes; the overlapped race not yet covered
   * - DR-03
     - high
     - Core 2 sends ``UNTOUCH`` X and then ``FETCH_RO`` X. The fetch overtakes the untouch, is
       granted, and the late untouch clears bit 2 while core 2 holds X. A later ``FETCH_EX`` from
       core 5 sends core 2 no XI. ``DEMOTE`` followed by ``FETCH_EX`` makes a later store illegal
       in the same way.
     - A fetch is not offered while an older store-class request of the same core to the same line
       is queued.
     - ``untouch_then_fetch`` and ``demote_then_fetch`` (pass)
   * - DR-04
     - high
     - A miss picks victim V (``IM_CX_CH``, owned by core 5). Before the cast-out, core 2's
       ``FETCH_RO`` of V hits because nothing compares on V, and is granted. The fill then replaces
       V while core 2 holds it.
     - The miss protects its victim line from victim choice until the fill. Local requests wait
       and the owner's stores still merge. Snoops are handled by DR-21.
     - ``make model`` (``bl2_pipe.m``, local requests); ``victim_hit`` (local half, passes);
       ``fab_model_victim_swap`` (snoop half, as DR-21, passes)
   * - DR-05
     - high
     - A asks for X exclusive, held IM at home B. C's snoop reaches A before A combines, so A
       answers Miss. C's snoop reaches B after B applied A's combined response, so B answers Miss
       as home, and C takes memory data and becomes a second master.
     - A requester holds the line from its broadcast. A pending requester rejects a lower-priority
       snoop or marks its own attempt lost (conflict rules 2 and 3). Priority is FV first, then the
       lower die id.
     - ``make model`` (``bl2_fabric.m``, channels delivered in any order); the ``sys_random``
       runs with skewed wires, ``s21``, ``s22`` and ``s41``, pass
   * - DR-06
     - high
     - B sources IM data to A and waits for the combined response, which is delayed by replays or
       lost to a link reset. B's timer fires and B returns to ``IM_EX_CH`` while A also took IM.
       Two masters with exclusive cores follow.
     - A snooper that sent IM data never returns to its old state. It queries the requester, and
       past the limit or on link down it invalidates, writes a CH copy to memory marked poisoned,
       and logs.
     - ``unit.fabric.csnp`` (combined response hidden after IM data, on a line homed on the
       snooper's die and on one homed on the requester, passes); ``fab_cresp_missing`` and
       ``fab_giveup_remote_home`` (combined response dropped after IM data, homed here and on a
       third die, pass); ``snoop_link_down`` and ``unit.fabric.snoop_link_down`` (link lost
       while the snooper waits, pass); the delay by replays not yet covered
   * - DR-07
     - high
     - A's final-response timer fires for tracker 5, which completes and is reused for ``FETCH_EX``
       Y with the same tag and attempt number. C's late final response for X is taken as the final
       response for Y, so A grants Y exclusive while C's core still holds it, and C's credit comes
       back twice.
     - Each tracker has an 8-bit sequence number that is never reset on reuse, every response
       quotes the low line-address bits, a missing final response makes the requester resend the
       combined response, and credits come back only with the first final response or at link
       init.
     - not yet covered
   * - DR-08
     - high
     - B's snoop tracker has sourced X and waits for the combined response. A local miss in X's set
       picks X's way as victim, casts it out to home H, and H installs it as IM while A also becomes
       IM.
     - Victim choice skips every way pinned by an active tracker, and each tracker working on a
       resident line exports its set and way.
     - ``pinned_set`` (local pins, passes); the snoop half not yet covered
   * - DR-09
     - high
     - Die D holds X changed. D's link is disabled, goes down, or D is reset. A's next fetch of X
       gets Miss from the remaining dies and takes stale memory.
     - A planned removal needs a software flush of the die first. An unplanned link loss enters the
       fabric partition state, in which fills from memory are poisoned until software clears it,
       with a fatal interrupt.
     - ``fab_link_reset`` (fills from memory answered ``POISON`` in the partition state until
       ``CTRL.PART_CLR``, passes); ``dma_partition`` and ``partition_dma`` (DMA reads from memory
       in the partition state answered poisoned, pass); ``sys_link_off`` (planned removal of the
       links to a die that holds no line, passes); a die lost with changed lines not yet covered
   * - DR-10
     - high
     - Every miss needs a snoop credit at every die and the credit loop is about 62 cycles. Five
       credits give 0.08 lines per cycle (16% of the port), and sixteen give 52%.
     - A snoop queue with 24 credits per die and slice. Only snoops that must act take one of the
       16 snoop trackers, and a final partial response returns the credit.
     - ``stream_fabric``, whose figures DR-39 gives; fails, in the known-issues list
   * - DR-11
     - high
     - A cast-out tracker for a locally homed line held until the write response takes about 132
       cycles, so 16 trackers give 24% of the port. A changed victim also cost a third pass, 1.05
       passes per cycle.
     - A 48-line posted write buffer in front of the AXI master, and the victim read in the fill
       pass, so a miss costs two passes.
     - ``make test-long``, ``stream.changed`` and ``stream.up.changed``, figure
       ``stream_changed_victims`` (68%, below the target); fail, in the known-issues list
   * - DR-12
     - high
     - Go-back-N resends every message after the bad one, so under load the last resent message
       lands up to 118 cycles after detection, and a lost nak falls back to the ack timer.
     - Selective repeat with a 64-entry receive window, the nak repeated in two later headers, and
       the bound measured from detection to the good copy.
     - ``make test``, ``unit.link``, figure ``link_replay`` (58 cycles at full load with the
       error injector); passes. ``make test``, ``sys_random.rate61`` (four real dies on 24-cycle
       links with flips and dropped and duplicated responses), figure ``replay_cycles`` 57 cycles;
       passes. With drops and duplicates of every message on skewed wires, each replay given on
       24-cycle links, ``sys_random.err23`` measured 59 cycles, and the ``make test-long`` seeds
       ``sys_random.f21`` to ``f61``, ``lerr53``, ``e62`` and ``le63`` (``le63`` with faults on
       responses only) up to 60; pass. A resend that is itself lost still falls back to the ack
       timer, 255 cycles after the nak in ``unit.link.resend_lost``, which fails and is in the
       known-issues list (weakness:replay-second-fault)
   * - DR-13
     - high
     - A remote line owned exclusive by a remote core needs an XI before the data: 82 cycles for
       ``FETCH_RO``. ``FETCH_EX`` also waited for the final response of the rank-1 die, 131 cycles.
     - An exclusive grant waits only for dies that answered RO Hit and XI Sent, because a rank-1
       die sends data only after its acknowledgments. The data read after the acknowledgments goes
       straight to the bank.
     - ``make test``, ``fab_intervention`` (80 cycles for ``FETCH_RO`` and ``FETCH_EX``, 86 with
       a core owner) and ``sys_latency`` (78 cycles, 85 with a core owner, between two real
       dies); both fail on the figure with a core owner, in the known-issues list
   * - DR-14
     - medium
     - A 3-bit attempt number wraps inside the reject limit of 64, so a response eight attempts old
       is taken as current.
     - The 8-bit sequence number of DR-07.
     - not yet covered
   * - DR-15
     - medium
     - An XI to a core for line X is accepted ahead of that core's grant of X still waiting in its
       egress. The core acknowledges an XI for a line it does not yet hold, and then installs it.
     - No XI is offered to a core while a grant of the same line to that core is in its egress, and
       a tracker completes only when its core takes the last beat.
     - ``xi_behind_grant`` (passes)
   * - DR-16
     - high
     - Found while the fixes were applied. Die D is IM and a lower-priority requester, and A is a
       higher-priority FV requester. D's active tracker IM-rejects A while D waits for A's FV entry
       to clear, so neither moves.
     - A rejected request gives up its hold on the line while it waits, and is not active until it
       rebroadcasts.
     - ``make model`` (``bl2_fabric.m``, deadlock check); ``make test-long``, ``sys_contend64``
       (64 requesters on one line, every fetch answered, passes), which was not traced for this
       case
   * - DR-17
     - high
     - Shown by the fabric model at three dies. C combines H's IM Hit over A's IM Reject (conflict
       rule 3), and A later reads memory. Two masters follow, and A's read is stale.
     - Any IM Reject, else any MM Reject, makes the combined response a reject even beside an IM
       Hit. The IM die keeps its state and the requester discards early data.
     - ``make model`` (``bl2_fabric.m``); ``fab_model_combine_rank`` (IM Hit beside IM Reject
       and beside the home's MM Reject, passes)
   * - DR-18
     - high
     - Shown by the fabric model at two and three dies. Home H installs A's cast-out of X while its
       own broadcast for X is out, combines its stale Miss, and fills from old memory over the
       installed line. A snoop of X that H answered before the cast-out fails the same way.
     - The home holds the cast-out on its tracker, without installing or writing it, while its own
       broadcast or a snoop of the line it answered is uncombined, and MM-rejects snoops of the
       line meanwhile. The sender keeps IM-rejecting until the home answers. ``FR_CO_REJECT`` is
       left for a home with no free snoop tracker.
     - ``make model`` (``bl2_fabric.m``); ``fab_model_castout_install`` (pass) and
       ``fab_castout_race`` (passes, but no hold on an uncombined snoop answer was seen in it, see
       ``weakness:castout-snoop-hold``); the refusal with no free snoop tracker not yet covered
   * - DR-19
     - high
     - Shown by the fabric model at two and three dies. A snooper answers RO Hit and XI Sent (or RO
       Hit) to an exclusive request and times out before the combined response. It keeps
       ``MC_RO`` and its core copy while the requester grants exclusive.
     - On a time-out after either answer to an exclusive request, it collects its XI
       acknowledgments and invalidates its copy before it releases.
     - ``make model`` (``bl2_fabric.m``); ``fab_model_snoop_timeout`` (passes)
   * - DR-20
     - high
     - Die A's snoop trackers are all held by snoops waiting for combined responses of die B's
       requests. Those requests wait for A's partial responses to snoops queued behind one that
       waits for a free tracker, so no combined response comes, and B is in the same state
       toward A.
     - A snoop that needs a tracker when none is free is answered IM Reject, and one tracker per
       other die is reserved for that die's FV request.
     - ``fab_snoop_trackers`` (this die's trackers only, passes)
   * - DR-21
     - high
     - Die A's miss on X picked victim V, and die B's miss on V picked victim X. Each protects its
       victim and rejects the other's snoop, so neither combines.
     - Until a miss has combined non-reject, a snoop of its victim is answered from the directory
       state, and the miss chooses another victim before its fill if the snoop took the line. The
       case is reasoned. The fabric model holds one line and cannot show it.
     - ``fab_model_victim_swap`` (one side played by a delayed BFM answer; the victim, learnt
       from its owner's XI, is answered from the directory and the miss fills another way);
       passes
   * - DR-22
     - medium
     - The memory read of a locally homed line started after the combine puts about 63 cycles of
       fabric round trip in series with memory, and the streaming budget does not close.
     - The read starts with the broadcast. Its data is held until the combined response names
       memory, and is discarded and read again if a cast-out or write to the line reaches the home
       meanwhile.
     - ``fab_home_read``, ``fab_home_read_castout`` and ``home_read_castout`` (a sender that
       answers Miss during its own cast-out, so the home's read must be discarded) pass; the
       meeting with a DMA write not yet covered
   * - DR-23
     - medium
     - Fill data sent to the core through the fill pass (P0 to P6 and egress) takes 6 cycles more
       than the 2 first budgeted. A core-owned remote intervention then takes 85 cycles against
       80, and a streaming tracker 139 cycles against 137.
     - Fill data goes to the core's egress once the combine allows it, in parallel with the
       directory write. As built, a miss that needs no broadcast and whose victim has no core
       copies, and one whose combine names an IM die, send the data to the core's fill slot from
       the return bus or the receive path, and any other miss sends it from its fill pass
       (``feature:fill-without-tracker``).
     - the intervention and streaming figures of DR-13 and DR-29, which miss their targets;
       ``fab_intervention`` and ``stream`` fail, in the known-issues list
   * - DR-24
     - medium
     - With the same slice streaming on two dies, each slice makes 0.7 passes per cycle for its own
       misses and 0.35 for the other die's snoops, 1.05 in all. Each die then reaches about 67% of
       the port.
     - None yet. The requirement's streaming figure is measured with the other dies idle, which the
       budget meets. The two-die case stays open.
     - not yet covered
   * - DR-25
     - medium
     - With the XI time-out longer than the requester's data time-out, an IM die whose core is slow
       but legal sends data after the requester has already poisoned the fill. With the memory
       time-out equal to it, a slow memory read at a remote home is reissued instead of poisoned.
     - The time-outs are ordered (XI below snooper below final response, memory below final
       response) and the reset values keep that order.
     - ``regs_reset`` checks the reset values that keep the order (passes); the fabric time-outs
       not yet covered
   * - DR-26
     - high
     - A credit returned by a header bit rides a flit whose CRC fails. The flit is discarded, the
       credit is lost for good, and after enough errors the link stops.
     - The header credit bit is not used. The 64-message window is the link's flow control, and a
       message is acknowledged only after it has left the receive buffer.
     - not yet covered
   * - DR-27
     - high
     - Shown by the pipeline model. A new request's tail completes between the new pass's P1
       compare and its P4. The request links behind a tracker that has gone, and nothing wakes
       it.
     - Completions are compared against the new-request passes in P2 to P4, and a pass whose tail
       has gone becomes head and passes again.
     - ``make model`` (``bl2_pipe.m``); ``model_list_tail`` (passes)
   * - DR-28
     - high
     - Shown by the pipeline model. A fill to one set and a pass to another set of the same data
       bank use the single-port bank in one cycle, because the set and directory-bank holds do not
       see it.
     - A pass is held at P0 while one of its data-bank cycles would meet one of an older pass.
     - ``make model`` (``bl2_pipe.m``); the data-bank checker (``a_bank_once``) runs in every
       top-level test; ``model_data_bank`` (passes)
   * - DR-29
     - medium
     - A fill books its data bank for four cycles even when its victim is empty or clean and needs
       no read. In a stream consecutive fills land in one bank, which then takes one fill every
       four cycles, 0.25 lines per cycle or 50% of the port. The one-slice stream test under
       ``make test`` ran at 51%.
     - A fill books the victim read only when the victim is changed or owned by a core, and a fill
       that finds a changed victim without the read yields and passes again.
     - ``make test``, ``stream``, figure ``stream_one_slice`` (68%, below the target); fails, in
       the known-issues list
   * - DR-30
     - medium
     - A streaming miss as built holds its tracker about 31 cycles beyond the memory latency
       (admission and first pass 10, miss to read 4, read data to buffer 3, fill pass 7, response
       and acceptance 5), against 17 in the budget, so one slice cannot reach 70% even with the
       DR-29 change.
     - None that closes it yet. The fill change (Fill without holding the tracker, in the
       architecture) frees the tracker at its bank write and is built for misses that need no
       broadcast and whose victim has no core copies. What is left is on the lookup and memory
       path (``target:stream-one-slice``).
     - ``make test``, ``stream``, figure of DR-29; fails, in the known-issues list
   * - DR-31
     - medium
     - Shown by the fabric model as an unfair schedule. A rejected request comes back before the
       winner has made its fill pass, is rejected again, and passes the bound of 8 rejects.
     - The bound is stated for a ``LIMITS.BACKOFF`` longer than the operation behind a reject,
       and the contention measurement sets it so.
     - ``make model`` (``bl2_fabric.m``, reject bound); ``make test-long``, ``sys_contend64``
       (64 requesters with ``LIMITS.BACKOFF`` at 200, at most 5 rejects on one seed in which
       20 of 256 fetches reached the fabric, passes); ``make test``, ``sys_contend`` (16
       requesters, at most 4 rejects, passes)
   * - DR-32
     - medium
     - A core keeps storing to a line after it has accepted an XI for it. The acknowledgment waits
       for every store sent, so it can be held back for good and the requester waits until the
       XI time-out fences the core.
     - The core contract forbids new stores to a line after an accepted XI for it. The block
       cannot enforce it, and the fence contains a core that breaks it.
     - not yet covered (``xi_blame`` fences cores that never acknowledge, not one that keeps
       storing)
   * - DR-33
     - high
     - A rejected request moves on to its next attempt with a new sequence number. The final
       responses of the dies that took a snoop tracker for the old attempt then match nothing,
       are discarded, and their snoop credits are lost.
     - A rejected request collects the final responses of its attempt before it passes again.
     - not yet covered
   * - DR-34
     - high
     - A link end comes up and then receives the last ``INIT`` flits of the other end's handshake.
       Taking the link down on any ``INIT`` while up would restart the handshake again and again.
     - Only an ``INIT`` with bit 2 clear takes an up link down. One with bit 2 set is ignored.
     - ``unit.link`` (the two ends start apart, so every link init sees the peer's last ``INIT``
       flits while up); passes
   * - DR-35
     - high
     - Core 3 holds V ``IM_CX`` with a store queued. Core 5's miss takes V's way and writes X's
       entry at its lookup. Core 3's store then finds no V, so a store is lost and core 3 holds a
       line the L2 does not.
     - The victim stays in the directory, protected by the miss, until all its acknowledgments
       are in. As built, a lookup writes the new entry only over a victim with no core copies,
       and a miss whose victim has cores writes it by the fill pass or the entry pass after the
       acknowledgments.
     - ``fill_victim_stores``; passes
   * - DR-36
     - high
     - Core 5 gets X exclusive from the receive path while the bank write waits for the victim
       read, then stores to X. The store merges into the way that still holds V and the fill
       overwrites it.
     - A fill entry holds the line until its bank write. As built, the tracker of a line whose
       lookup or entry pass wrote the entry holds it until its bank write is granted, store-class
       passes on the line wait at P0 until then, and a later pass on the line is kept four grants
       behind the write. A lookup reads a changed victim before the data can reach the core. An
       entry pass reads it at offsets 5 and 6, a cycle or two after the core may have the line,
       but the core's stores wait for the bank write, which is granted after that read.
     - ``fill_owner_store`` (round 4, and round 5 in ``fill_owner_store.long`` under ``make
       test-long``, store at once after data sent ahead of the bank write); passes
   * - DR-37
     - high
     - A miss homed here broadcasts and reads memory under its tracker's ID. Another die sources
       the data, the tracker is reused for a local miss, and the first read's late data is taken
       as the second line's.
     - A core-request tracker is not released while a memory read under its ID is outstanding. As
       built, a miss that fills by a fill pass is held until the core takes the last beat, and a
       miss that needs no broadcast or wrote its entry by an entry pass is freed at the grant of
       its bank write. A tracker whose line came over the fabric is kept from admission until its
       own memory read has returned. The LFC's bound checker counts the beats owed to each tracker and
       asserts that no tracker is admitted while any are owed.
     - ``fill_home_reuse`` with the bound checker (which tracker the later misses take is not
       visible at the ports); passes
   * - DR-38
     - high
     - The tracker is gone by the combine's directory pass, so the old master's final response is
       discarded with its credit, and a lost combined response is never resent.
     - A tracker is released only when its broadcast owes no final response, resend or credit. As
       built, a miss that fills by a fill pass is held through it, and a miss that wrote its entry
       by an entry pass may leave at its bank write, but no tracker is admitted again while the
       requester still holds its broadcast.
     - ``fill_interventions`` and ``sys_interventions``; pass
   * - DR-39
     - medium
     - A slice streaming while it serves a streaming neighbour's snoops needs 1.05 passes per
       cycle.
     - The budget note says the target holds for a slice whose neighbours only answer.
     - the one-slice stream with three remote dies that answer Miss, ``make test``,
       ``stream_fabric``, figure ``stream_fabric_one_slice`` (64%), and ``make test-long``,
       ``stream_fabric.changed``, figure ``stream_fabric_changed_victims`` (51%), against 70%,
       because such misses still take the older fill pass; both fail, in the known-issues list
   * - DR-40
     - medium
     - A patrol scrub reads a way that the directory names before the fill has written it, and
       writes poison after the fill lands.
     - Scrub and every direct reader skip a way held by a fill entry. As built, the tracker of a
       line whose lookup wrote the entry pins its way until its bank write is granted, and scrub,
       delete and every class other than core passes keep the set hold against the bank write.
     - ``fill_scrub_stream``; passes
   * - DR-41
     - high
     - Found in testing. A remote cast-out is sent again after ``TO_FRESP`` while its first copy
       is only slow. The home installs the second copy, a core here stores to the line, and the
       late first copy is installed over the store.
     - The home drops a copy whose install pass finds its own entry master, and a later send
       replaces an earlier copy still held in the buffers.
     - ``unit.fabric.castout_duplicate`` and ``castout_resend_store``; pass
   * - DR-42
     - high
     - Found in testing. A link goes down after a cast-out's command and data tag reached the home
       and before its data. The buffer and the tag stay, the tag can pair with a later data
       message, and the resends after link init are never answered.
     - The home frees the buffers, data tags and refusals of a link that goes down.
     - ``unit.fabric.castout_home_down``, ``unit.fabric.castout_sender_down``,
       ``castout_link_down`` and ``sys_castout_link_down``; pass
   * - DR-43
     - medium
     - Found by reading. A refused or unanswered remote cast-out is sent again with no bound.
     - Each send counts toward ``LIMITS.REJECT``. Past it the cast-out is given up, logged as
       requester code 11, and its link goes down as an unplanned loss, so both dies enter the
       partition state.
     - ``unit.fabric.castout_send_limit``, ``unit.fabric.castout_buffers_full`` and
       ``unit.fabric.castout_victim_refusal``; pass
   * - DR-44
     - high
     - Found by reading. A DMA read served from this die's memory in the fabric partition state
       returns a line that the lost die may have held changed, unpoisoned.
     - DMA data from memory is poisoned in the partition state, as core fills are.
     - ``dma_partition`` and ``partition_dma``; pass
   * - DR-45
     - medium
     - Found by reading. A line delete that meets a line in constant use waits without bound.
     - A line delete takes the DMA start hold, so it waits only for the trackers already on the
       line.
     - ``delete_hot``; passes
   * - DR-46
     - high
     - Found in testing. A core miss at the home looks up its line in the cycles in which the home
       hands a remote cast-out to its cast-out tracker. Its memory read starts ahead of the write,
       and with the broadcast replayed after the home's answer, the sender answers Miss and the core
       gets the older data.
     - A core lookup at the home meets every remote cast-out that the snooper holds, from the
       command to the home's answer.
     - ``fab_home_read_castout``; passes
   * - DR-47
     - medium
     - Found in testing. The lost-credit re-init was an unplanned loss, so it put both dies in
       the partition state and poisoned every later fill from memory.
     - Both dies hold their broadcasts through a marked re-init and stay out of the partition
       state. A re-init that does not complete is still an unplanned loss.
     - ``unit.fabric.reinit`` and ``unit.fabric.reinit_fail``; pass
   * - DR-48
     - high
     - Found by the opening proof. Core 1 sends ``UNTOUCH`` of a line while its own ``FETCH_RO``
       of it is outstanding. The grant sets core 1's bit, core 1 takes the data, and the
       ``UNTOUCH`` then clears the bit, so core 1 holds a copy the directory does not name.
     - The core contract forbids an ``UNTOUCH`` of a line with a fetch of it outstanding. Because
       the slice must survive such input, an ``UNTOUCH`` whose P1 compare finds an active
       core-request tracker of the same core on the line leaves the line unchanged and answers
       ``DONE``. A line whose tracker was freed at its bank write while its grant waits in the
       core's fill slot is found there by the same compare. An ``UNTOUCH`` whose pass comes after
       the core has taken the grant still clears the bit; the specification states this window.
     - ``untouch_own_fetch`` and ``unit.pipe``; pass. The ``opening`` task of ``make formal``
       keeps the contract and sends no such ``UNTOUCH``
   * - DR-49
     - high
     - Found by reading. B sources IM data of a line homed on C to A, and A's combined response
       never reaches B. B gives up and invalidates, but its poisoned write went only to a home on
       its own die. When A did not take the line, C's memory keeps the older value unpoisoned and
       the next read gets it. Installing B's copy at C instead would make C a second master when A
       did take the line.
     - B sends the poisoned copy to C as a cast-out marked as a write-back. C drops it when it is
       master of the line and otherwise writes it to memory, and never installs it.
     - ``fab_giveup_remote_home`` (home is a third die, written to memory), ``unit.fabric.csnp``
       (home is the requester, which is master and drops it) and ``unit.pipe`` (the home's install
       pass for each directory state); pass
   * - DR-50
     - medium
     - Found by the cast-out rule bench. A core sends ``FETCH_EX`` of a line held here
       ``IM_MC_RO_CH`` while the die's only link is down with its enable set. The local fetch unit
       treats the upgrade as a request that needs the fabric in a build without it and answers
       ``ERROR`` (LFC code 1), although no other die can hold a copy it must invalidate.
     - With no live die the upgrade combines on its own entry at once: the line and its data stay,
       the other local cores are invalidated and the line is granted exclusive. Code 1 is left to
       a build without the fabric.
     - ``fab_no_live_die``; passes
   * - DR-51
     - medium
     - Found by reading. A DMA write takes its line over the fabric into a set whose every way is
       deleted. Its lookups find no way for ever, and it keeps rejecting every snoop of the line,
       so no other die can use the line again.
     - The write gives the line up at its (``LIMITS.REJECT`` + 1)-th lookup with no way, 16 cycles
       apart, answers SLVERR and sends a poisoned copy to the line's home.
     - ``dma_owned_no_way``; passes
   * - DR-52
     - high
     - Found by the opening proof. Core 0 owns a line ``IM_CX``, sends ``FETCH_EX`` of it and
       then ``DEMOTE`` of it while the fetch is outstanding. The ``DEMOTE`` passes after core 0
       has taken its ``GRANT_EX`` and writes ``IM_RO``, so core 0 holds the line exclusive while
       the directory holds it read-only, and by the specification its next store would be
       answered ``ERROR``.
     - The core contract forbids a ``DEMOTE`` of a line while a fetch of it is outstanding,
       as it does the ``UNTOUCH`` of DR-48, and the proof harness keeps that contract. Because the
       slice must survive such input, a ``DEMOTE`` whose pass finds the same core's fetch tracker
       active on the line leaves the line unchanged and answers ``DONE``. A ``DEMOTE`` whose pass
       comes after that tracker has left still demotes the line, as the specification says.
     - ``demote_own_fetch`` and ``unit.pipe`` (a directed ``DEMOTE`` beside the core's own and
       another core's tracker); ``make formal``, task ``opening``; pass
   * - DR-53
     - high
     - A memory read that is never answered keeps its ID blocked. Its core-request tracker is
       freed after the poisoned fill and takes the next miss, whose read carries the blocked ID,
       and every later read of the slice waits behind it.
     - A tracker that owns a blocked ID takes no new work (core-request, I/O and the snoop
       trackers that share the ID), and no other read of the slice waits behind it.
     - ``mem_read_lost_id`` (MP and UP), ``mem_lost_read_trackers``; pass
   * - DR-54
     - high
     - An IM die sends its data tag and data ahead of its own partial response. The requester
       queued the tag as not taken and dropped the data with no event, so the grant was
       poisoned after ``TO_FRESP`` and the die's stores were lost.
     - The requester decides at the data message's arrival, and early data waits for that die's
       partial response.
     - ``fab_early_im_data``, ``pair_early_im_data``; pass
   * - DR-55
     - high
     - A data message with no data tag ahead of it was paired with the next tag on its link, so
       every later fill over the link took the previous message's data.
     - Each data message names its data tag (``dref``), and the link pairs it by that name
       (DR-66 and DR-67 give the present rules).
     - ``fab_stray_data``, ``pair_stray_data``, ``pair_stray_castout_data``; pass
   * - DR-56
     - high
     - With every link disabled, a miss of a line homed on the removed die read this die's memory
       and was granted as good data, and a DMA access did the same.
     - Such a miss is answered ``POISON`` (requester code 8) with no memory read, and such a DMA
       access fails with ``SLVERR``.
     - ``removed_home_miss``, ``removed_home_dma``; pass
   * - DR-57
     - high
     - A combined response that reaches a snoop tracker in the cycle its XI job completes was
       recorded but never acted on, so no data or final response was sent and the line hung.
     - The completion takes a combined response of the same cycle into account.
     - ``snoop_cresp_at_xi_done`` (both forms), ``unit.fabric.cresp_xi_done``; pass
   * - DR-58
     - high
     - A cast-out toward a link held in per-link reset with its enable set was never sent and
       never given up, so requests of its line hung.
     - Its ``TO_FRESP`` timer keeps running while the link is down, each expiry counts as a send,
       and it is given up at the send limit (code 11).
     - ``castout_link_reset``, ``unit.fabric.castout_link_reset``; pass
   * - DR-59
     - high
     - The pipeline arbiter's pointer moved on every grant, so a class eligible only in cycles
       where another class was eligible too (a DMA fill pass behind core re-passes, with scrub
       grants between) was never granted.
     - A class passed over while not held waits, and waiting classes go oldest first ahead of the
       round robin, so a class is passed over at most six times while not held.
     - ``io_fill_starve_delete.up``, ``unit.pipe`` (class fairness case); pass
   * - DR-60
     - high
     - With one cast-out tracker per slice the home's intake for remote cast-outs and give-up
       write-backs never started.
     - The smallest legal pool is three cast-out trackers, and the proof build uses three.
     - ``castout_small_home`` (both forms), ``sys_castout.small``; pass
   * - DR-61
     - medium
     - An ``UNTOUCH`` or ``DEMOTE`` sent beside the same core's own fetch waited for the fill's
       bank write, passed after the fetch's tracker had left and cleared the core's bit.
     - Only a ``STORE`` waits for the fill's bank write.
     - ``untouch_own_fetch_slow`` and ``demote_own_fetch_slow`` (MP and UP), ``unit.pipe``; pass
   * - DR-62
     - medium
     - A partial response repeated in the cycle its set combines was taken into the finished
       set and not logged.
     - A partial response that arrives in the combine cycle counts as arriving after it (code 5).
     - ``fab_dup_presp_combine``, ``unit.fabric.dup_presp_b2b`` and ``dup_presp_b2b_final``; pass
   * - DR-63
     - medium
     - A memory write whose response never came was not logged.
     - Each write is timed from its AW handshake and its expiry logged once (home code 10).
     - ``mem_write_lost_b`` (UP and MP), ``unit.home_axi``; pass
   * - DR-64
     - low
     - ``irq_error`` and ``irq_fatal`` were the AND of two flops, so a write that clears the
       enable at the edge an event sets the status could pulse the output.
     - Both outputs are flops, one cycle behind the register bits.
     - ``unit.ras``; passes (the pulse itself cannot be shown in a zero-delay simulation)
   * - DR-65
     - low
     - The coherence checker took a ``GRANT_EX`` answering a fetch sent before the same core's
       ``FETCH_RO`` as making the core exclusive, and fired on legal input.
     - The checker follows the core contract: from its own ``FETCH_RO`` or ``DEMOTE`` on, a core
       holds the line read-only until granted a fetch sent after it.
     - ``fetch_ex_then_ro`` (MP and UP); ``make formal``, task ``opening``; pass
   * - DR-66
     - high
     - A misbehaving die sends one data tag twice under new link numbers. The copy stays at the
       head of the receiving link's tag queue, every later data message from that die is a
       stray, its IM fills are poisoned after it gave the lines up, and once the strays fill the
       queue the stall limit takes the link down as a fatal loss.
     - A data message that names a younger tag, or the tag next in line on region 2, makes the
       link drop the older tags (the first one logged) with a notice to each tag's slice, whose
       requester or cast-out intake drops it too, and then pairs with its own tag. A normal pairing
       costs no cycle and each dropped tag two. The link clears its tag queue at once on link
       down, and init waits until the link has been down 16 cycles, so the slices' queues, which
       drain one entry a cycle, are empty by then (``a_down_drained``, ``a_codes_empty_up``). What
       it leaves is in ``weakness:pairing-skip-limits``.
     - ``unit.link_tags``, ``pair_skip_dup_tag``, ``pair_skip_lost_data``,
       ``pair_skip_castout_tag``; pass
   * - DR-67
     - medium
     - One stray data message on a link that then carries no data is held for a tag that never
       comes, blocks region 1 and takes the link down at the stall limit.
     - A data message that names no waiting tag is parked (DR-74) and dropped as a stray at the
       pairing bound (four ack time-outs saturated at 65,535, or half the stall limit rounded up
       when shorter, so at least 1 whenever the stall limit is set), or earlier when a later data
       message pairs.
     - ``unit.link_tags``, ``unit.link_tags.stall``; pass
   * - DR-68
     - medium
     - Early IM data waits for its die's partial response while that die sends 16 more data tags;
       the tag queue fills, region 2 stops with the partial response behind it, and the request
       aborts at ``TO_PRESP``.
     - None yet. Requiring the snooper to send its partial response no later than its data tag
       would remove the wait.
     - not yet covered (``weakness:pairing-tag-queue-full``)
   * - DR-69
     - low
     - The specification let early data wait after its attempt had aborted, and did not require
       ``TO_PRESP`` below the stall limit, under which a late partial response takes the link down.
     - The specification drops such data without an event once its attempt has combined,
       as the design does, and lists ``TO_PRESP`` < ``TO_LINK.STALL`` among the timer orders.
     - ``pair_early_im_data`` (the early data case, passes); the aborted attempt is not run
   * - DR-70
     - medium
     - A core's XI port takes from the slices by round robin, but a slice offers a given core only
       in the cycles its XI engine shows a job for that core. With the engine turning between two
       jobs in step with the takes of two other slices, the slice was never taken, and its XI
       would have ended at ``TO_XI`` with the core fenced.
     - A slice that offers and is not taken waits. The waiting slices form a batch, and only batch
       members are taken until each has been taken once, so a slice is passed over at most
       2 x (SLICES - 1) times. The batch mask is a flop and enters the grant as one more AND
       input, so no cycle is added.
     - ``unit.cif_fair`` (XI port case), ``a_xi_passed_over`` in ``bl2_cif_chk``; pass
   * - DR-71
     - medium
     - A slice's line slots wait while its fill slot holds a line. When that slice refilled the
       fill slot as soon as it emptied, the round robin met another slice's line slots first in
       the one or two cycles the line slots were free, and a DONE answer in them never reached
       the core.
     - The round robin sees each slice's fill slot just ahead of that slice's line slots, so they
       come first once the fill line has gone. A line slot is passed over fewer than
       2 x SLICES + 2 times. The change is in wiring only.
     - ``unit.cif_fair`` (response port case), ``a_line_passed_over`` in ``bl2_cif_chk``; pass
   * - DR-72
     - medium
     - With one XI job slot left, the turn between the LFC and I/O job ports flipped every cycle.
       Slots that freed in step with the I/O turns were always taken by a waiting I/O job, and an
       LFC job waited for as long as the I/O side had jobs.
     - The turn stays with a source that waits and passes once it has loaded or stops asking, so
       a waiting source is passed over at most once. The readies still come from flops only.
     - ``unit.xi_fair``, ``a_intake_passed_over`` in ``bl2_xi_chk``; pass
   * - DR-73
     - medium
     - A link's region-2 round robin over the slices lets a data tag go only while the link's tag
       order queue has room. When one slice sends a tag into every freed entry and another sends
       responses in the cycles the queue is full, a third slice's tag is never sent.
     - A slice whose tag is offered and not taken waits until it is taken or stops offering. The
       waiting slices form a batch, and only batch members send tags until each has been taken
       once, so a tag is passed over by at most 2 x (SLICES - 1) tags of other slices. The batch
       mask is a flop and enters the tag's eligibility as one more AND input.
     - ``unit.link_fair``, ``a_tag_passed_over`` in ``bl2_link_chk``; pass
   * - DR-74
     - medium
     - The answer checker bound into every simulation counted a fixed 65,536 enabled cycles, but a
       read that waits behind a cast-out toward a link held in reset waits up to
       (``LIMITS.REJECT`` + 1) x ``TO_FRESP`` (266,240 cycles at the reset values), so the checker
       stopped a legal run.
     - The specification gives the answer bound as a function of the time-out registers,
       ``LIMITS`` and the tracker counts, and the checker takes its bound from the die's live
       registers.
     - ``castout_wait_past_bound``; pass
   * - DR-75
     - high
     - A second copy of an earlier data message, with no copy of its tag, names no waiting tag and
       was held at the head of region 1 for the pairing bound (1,024 cycles at reset). The IM data
       of a later ``FETCH_EX`` waited behind it past ``TO_FRESP`` and the fill was answered
       ``POISON``, so the stores of the die that gave the line up were lost.
     - Such a data message is parked beside the tag queue, both beats, and region 1 goes on. It is
       delivered when its tag comes, and dropped as a stray as soon as a later data message pairs
       (its tag was sent first and would have arrived), when a copy of it reaches the head, or at
       the pairing bound. The park costs two beat registers, its reference and a 16-bit timer
       (the link alone meets the clock in ``make synth-unit UNIT=link``), and no cycle
       on a normal pairing. A second unpaired data message while the park is taken waits at the
       head, at most the pairing bound (``weakness:pairing-skip-limits``).
     - ``dup_data_im_fill``, ``unit.link_tags.early``, ``unit.link_tags.copies``; pass
   * - DR-76
     - medium
     - After a data message waited for its tag, the two cycles of each tag it dropped were counted
       by the region 1 stall count, so with ``TO_LINK.STALL`` at 48 the link went down with cause
       5 although the pairing bound was below the stall limit.
     - Each dropped tag restarts the stall count of region 1. A wait for a tag is then bounded by
       the pairing bound, and ``a_pair_wait_bound`` allows that bound plus 4 cycles.
     - ``unit.link_tags.drops``; pass
   * - DR-77
     - low
     - A region completed link init only in a cycle in which an INIT flit with the ack bit arrived
       after its 16-cycle down wait, and the other end stops sending INIT flits once it is up. After
       the other end's per-link reset, at the shortest wire of the link bench, the window was 2
       cycles wide and rested on pipeline latency.
     - The handshake keeps the ack it has seen in its second state until the down wait and the
       queue clears are done, so the window does not depend on wire or pipeline timing.
     - ``unit.link.short_reset`` and ``unit.link.peer_reset`` pass, but no test misses the old
       window, so the mend rests on reading the handshake
   * - DR-78
     - high
     - Each slice had one snoop queue of 24 entries for the broadcasts of all three links, while
       each remote die may hold 24 credits toward that slice and gets a credit back only with the
       final response. With the slice's passes held, eight broadcasts from each link filled the
       queue, and the next broadcast held region 1 of its link with the cast-out commands and
       data messages behind it.
     - Each link has a queue of its own with 24 entries, one per credit at the ``SNP_CRD``
       maximum, and a queue of link numbers keeps the arrival order across links. A link waits
       only for the round robin or when its sender broadcasts without a credit.
       ``bl2_fsnp_intake_chk`` checks the size against the credits, that a broadcast is refused
       only for the round robin or a full queue of its own link, and that a link comes up with
       its queue empty.
     - ``unit.fsnp_intake`` failed before the fix and passes
   * - DR-79
     - high
     - Under load (``sys_random.l51``, four dies, no fault injected) a snoop waited 474 cycles at
       die 3, longer than die 1's ``TO_PRESP``. Die 1 combined ``ABORT``, and the ``ABORT``
       reached die 3 before its snoop pass, so die 3 answered it as a snoop it did not track.
       Die 3 then took the snoop and sent IM data of a changed line, which die 1 dropped as late.
       Die 1 already had die 3's final response and dropped its queries, so die 3 gave the line up
       at ``TO_SNP`` with a poisoned write-back, and every later fetch was answered ``POISON``.
     - A snooper that answers an ``ABORT`` for a snoop it does not track now remembers the
       broadcast, one entry per link and requester tag, and drops the snoop without a pass or an
       answer when it leaves the snoop queue. An older snoop of the same tag is dropped as well,
       because a request can be aborted twice before its first snoop leaves the queue. The rule
       is in the specification's time-out section, the snooper keeps the entries beside each
       link's queue and reads the one for the next head a cycle early, and the system model
       counts the snoops dropped and those still answered after such an ``ABORT`` answer. A
       snoop whose pass is under way when its ``ABORT`` is answered (from its take to its pass
       result, both cycles included) is ended at the pass result in the same way, with no
       partial response, no tracker and no lost mark, by a flag kept with each pass in flight.
     - ``sys_snoop_after_abort`` and ``sys_snoop_after_two_aborts`` failed before the fix and
       pass; ``unit.fabric.abort_in_pass`` failed before the in-pass part of the fix (the
       ``ABORT`` in the take cycle and up to four cycles after it) and passes, and so do
       ``abort_in_pass.d0_4``, ``abort_in_pass.d5_8``, ``abort_in_pass_clean``,
       ``abort_in_pass_other_slice`` and ``sys_abort_in_pass``, which failed before it at
       ``ABORT`` delays of 1 to 5 cycles; ``sys_random.l51`` (``make test-long``) passes, but on the present RTL its run has no
       ``ABORT`` answered ahead of a snoop, before the fix or after it
   * - DR-80
     - high
     - A parked copy of a data message was paired with any later tag of its reference. After its
       tracker had sent 256 times with no data message on that link, the tag of the new send
       took the copy, and a read was granted the data of an older line with no event. The same
       held for a copy of cast-out data at the home.
     - A parked message is a stray once its tracker sends again: for a requester tag, a
       broadcast of that tag leaving on the link; for a cast-out tag, an ``R1_CO`` of that tag at
       the head of region 1. The interface specification's identity section states the rule,
       and ``bl2_link_chk`` checks that no parked message is delivered after a later send of its
       tag.
     - ``pair_park_wrap.full`` and ``pair_park_wrap_castout`` failed before the fix and pass;
       ``pair_park_wrap_remote`` and ``unit.link_tags.wrap`` pass
