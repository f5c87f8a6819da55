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

Tests run under ``make test`` on fixed seeds. Test inputs written by the project are in
``dv/tests/cases/``. The status column is filled in as tests land. "Not yet written" means that
nothing exists for that row under its planned name. Several core-port, AXI, register, reset and
random rows below are covered by tests that landed under other names (``smoke``, ``miss_memory``,
``store_merge``, ``xi``, ``demote``, ``untouch``, ``prefetch``, ``cex``, ``dma``, ``dma_partial``,
``dma_meets_miss``, ``illegal``, ``illegal_burst``, ``store_before_grant``, ``mem_error``,
``regs_reset``, ``backpressure``, ``reset_mid``, the ``random.*`` runs and ``up_e2e``), listed in
``dv/tests/tests.txt`` and described in ``dv/README.rst``. Their rows will be renamed as the plan
is brought up to date.

Directed tests
==============

Review findings
---------------

One test per row of the Benson-L2 design review.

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
     - not yet written
   * - DR-02
     - ``test_read_migration_race``
     - three dies, a read that moves the master overlapped by an exclusive request from a third die
     - not yet written
   * - DR-03
     - ``test_untouch_then_fetch``
     - ``UNTOUCH`` then ``FETCH_RO`` and ``DEMOTE`` then ``FETCH_EX`` back to back on one line, then
       another core's ``FETCH_EX``
     - passes as ``untouch_then_fetch`` and ``demote_then_fetch``
   * - DR-04
     - ``test_hit_on_chosen_victim``
     - a local hit and a snoop of a line just chosen as a victim, before its fill
     - local half passes as ``victim_hit``; the snoop half is not yet written
   * - DR-05
     - ``test_skewed_link_exclusive_race``
     - two dies request one line exclusive with link delays skewed per pair
     - not yet written
   * - DR-06
     - ``test_lost_cresp_after_intervention``
     - the combined response after an intervention is dropped, and separately delayed past
       ``TO_SNP``; the snooper invalidates and writes a poisoned copy
     - not yet written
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
     - not yet written
   * - DR-10
     - ``test_perf_stream_mp``
     - streaming measurement in the MP build (see `Measurements`_)
     - not yet written
   * - DR-11
     - ``test_perf_stream_changed``
     - streaming measurement with changed, locally homed victims
     - runs in ``stream``: 51%, target missed
   * - DR-12
     - ``test_perf_replay``
     - replay latency under full link load with the error injector
     - runs in ``unit.link``: 59 cycles
   * - DR-13
     - ``test_perf_intervention``
     - intervention latency for an IM line with no core owner and for a core-owned line, with
       ``FETCH_RO`` and ``FETCH_EX``
     - not yet written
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
     - ``test_model_combine_rank``
     - the model's counterexample (case ``model_combine_rank``), and a partial set with IM Hit and
       MM Reject; the IM die keeps its state and early data is discarded
     - not yet written
   * - DR-18
     - ``test_model_castout_install``
     - the model's counterexample (case ``model_castout_install``): a cast-out reaches a home with
       its own broadcast out, and one with an uncombined snoop answer; the home holds it and
       MM-rejects; also a home with no free snoop tracker (``FR_CO_REJECT`` and retry)
     - not yet written
   * - DR-19
     - ``test_model_snoop_timeout``
     - the model's counterexample (case ``model_snoop_timeout``): a snooper that answered RO Hit,
       and one that answered RO Hit and XI Sent, to an exclusive request time out; their copies
       are invalid afterwards
     - not yet written
   * - DR-20
     - ``test_snoop_tracker_exhaustion``
     - every snoop tracker busy on two dies, with FV requests needing the reserved ones
     - not yet written
   * - DR-21
     - ``test_model_victim_swap``
     - two dies whose misses pick each other's requested lines as victims (case
       ``model_victim_swap``, derived by reasoning)
     - not yet written
   * - DR-22
     - ``test_speculative_home_read``
     - a locally homed miss whose speculative read meets a cast-out and a DMA write of the line
     - not yet written
   * - DR-23
     - ``test_perf_intervention``, ``test_perf_stream_up``
     - the direct fill path, through the latency and streaming measurements
     - not yet written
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
     - ``test_model_list_tail``
     - the model's counterexample (case ``model_list_tail``): a list tail completes between a new
       pass's P1 and P4
     - not yet written
   * - DR-28
     - ``test_model_data_bank``
     - the model's counterexample (case ``model_data_bank``): a fill and a pass to another set of
       the same data bank one cycle apart
     - not yet written
   * - DR-29, DR-30
     - ``test_perf_stream_up``
     - the one-slice streaming figure; open until it reaches the target
     - not yet written
   * - DR-31
     - ``test_perf_contention_64``
     - the reject bound with ``LIMITS.BACKOFF`` at 200, and a run at the reset value that records
       the worst count
     - not yet written
   * - DR-32
     - ``test_core_store_after_xi``
     - a core BFM that keeps storing after an accepted XI; the XI time-out fences it and the
       waiting request completes
     - not yet written
   * - DR-33
     - ``test_reject_credit_return``
     - repeated rejects with snoop trackers taken at other dies; credits stay at ``SNP_CRD``
       when idle
     - not yet written
   * - DR-34
     - ``test_link_init``
     - both ends starting apart and one end coming up while the other still sends ``INIT``
     - not yet written

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``test_castout_snoop_race``
     - a cast-out racing a remote snoop of the same line, at the sender and at the home
     - not yet written
   * - ``test_reject_after_local_xi``
     - a reject combined response after the requester's own cores were cross-interrogated
     - not yet written
   * - ``test_castout_full_home_set``
     - a remote cast-out into a home set with no ``INV`` way; ``FR_CO_MEMORY``
     - not yet written
   * - ``test_dma_partial_remote_exclusive``
     - a DMA partial write to a line held ``IM_CX_LC`` on another die
     - not yet written
   * - ``test_two_im_hits_missing_fresp``
     - two IM Hits in one partial set (``ABORT``, reissue), then a missing final response
     - not yet written
   * - ``test_line_delete_during_miss``
     - an uncorrectable tag deletes the victim way while a miss to the set is outstanding
     - not yet written

Core ports
----------

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``test_local_commands``
     - every row of the local results table, from each starting state
     - not yet written
   * - ``test_credits``
     - initial counts, return timing per class and slice, refill from zero
     - not yet written
   * - ``test_illegal_requests``
     - every row of the legality table, including the second request without a credit
     - not yet written
   * - ``test_store_masks``
     - single bytes, full halves, both halves, masks at the ``PA[4:0]`` limit
     - not yet written
   * - ``test_xi_contract``
     - XIs with stores in flight, demote and invalidate, several XIs outstanding at one core
     - not yet written
   * - ``test_core_fence``
     - fence by software and by ``TO_XI``; waiting requests complete, late acknowledgments logged
     - not yet written
   * - ``test_poison_beat1``
     - an uncorrectable beat 1 after a good beat 0; ``POISON`` on beat 1
     - not yet written
   * - ``test_prefetch_drop``
     - ``PF_THRESH`` refusal and the first fabric reject
     - not yet written
   * - ``test_core_cap``
     - one core at ``CORE_CAP`` trackers while others are admitted
     - not yet written
   * - ``test_fetch_ordering``
     - two cores on one line, two fetches of one core, fetch after the same core's store-class
       request
     - not yet written

Fabric
------

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``test_fabric_basic``
     - each fabric command against each snooper state, every partial response and data source
     - not yet written
   * - ``test_cex_promotion``
     - ``FETCH_CEX`` of a line held ``IM_CX_LC`` on another die
     - not yet written
   * - ``test_inconsistent_presp``
     - each inconsistent set: two IM Hits, IM Hit and Local IM Hit, MM Reject from a non-home,
       two responses from one die, Local IM Hit from another die
     - not yet written
   * - ``test_stray_responses``
     - responses with a wrong sequence number, wrong line bits, unknown tag, duplicates
     - not yet written
   * - ``test_presp_timeout``
     - a missing partial response; ``ABORT`` and reissue
     - not yet written
   * - ``test_fresp_timeout``
     - a missing final response; combined response resent twice, then completion and a log entry
     - not yet written
   * - ``test_data_timeout``
     - missing data from memory (reissue) and from an IM die (``POISON``)
     - not yet written
   * - ``test_snoop_query``
     - a delayed combined response answered after an ``R2_QUERY``; a query for an untracked request
     - not yet written
   * - ``test_fv_table``
     - FV entry set, cleared by the combined response, and cleared by ``TO_FV``; admission held
     - not yet written
   * - ``test_credit_leak``
     - a die that keeps back final responses until every credit is owed; link re-initialised
     - not yet written
   * - ``test_partition_state``
     - unplanned link down; memory fills poisoned until ``CTRL.PART_CLR``
     - not yet written
   * - ``test_link_errors``
     - CRC failure, double-bit beat, gap, duplicate, undefined type; nak and selective resend
     - not yet written
   * - ``test_link_ack_timeout``
     - every copy of a nak dropped; the ack time-out resends
     - not yet written
   * - ``test_link_replay_limit``
     - one message failing more than ``LIMITS.REPLAY`` times; link down
     - not yet written
   * - ``test_link_init``
     - both ends starting apart, ``INIT`` while up, enable set and cleared
     - not yet written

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
     - not yet written
   * - ``test_mem_errors``
     - ``SLVERR``, ``DECERR``, ``RUSER``, read and write time-outs, stray responses
     - not yet written
   * - ``test_pwb_read_hit``
     - a read of a line waiting in the posted write buffer; buffer full
     - not yet written
   * - ``test_dma_bursts``
     - lengths 2 to 256 beats, strobe patterns none, partial and full in each line
     - not yet written
   * - ``test_dma_ordering``
     - R order per ARID, B order per AWID, B only after the data is visible to a core
     - not yet written
   * - ``test_dma_illegal``
     - FIXED and WRAP bursts, narrow size, address not line-aligned, odd beat count, out of
       range
     - not yet written
   * - ``test_dma_window``
     - the buffer window: mapping to ways, reads after writes, core access refused
     - not yet written
   * - ``test_dma_poison``
     - DMA read of a poisoned line; full and partial writes into one
     - not yet written
   * - ``test_regs``
     - reset values against the register header, read and write, locked registers while enabled,
       undefined addresses
     - not yet written
   * - ``test_error_log``
     - first event kept, overflow, per-unit counters, interrupt enable and clear
     - not yet written

Reset tests
===========

Every reset is tested alone, in mid-traffic, and with an access in the first cycle after it ends.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - case
     - status
   * - ``test_reset_first_cycle``
     - a core request, a DMA burst and an APB access presented in the first cycle each port opens
       after ``rst_n``
     - not yet written
   * - ``test_reset_mid_traffic``
     - ``rst_n`` during random traffic; no port transfers during reset and the sweep, and traffic
       after it is correct
     - not yet written
   * - ``test_reset_random_state``
     - the block started from random flop values, then reset and run
     - not yet written
   * - ``test_link_reset_mid_traffic``
     - a per-link reset under traffic; transactions on other links complete, those on the link
       finish by the time-out rules
     - not yet written
   * - ``test_link_reset_first_cycle``
     - a broadcast in the first cycle after link init completes
     - not yet written
   * - ``test_link_disable_planned``
     - planned removal: flush, clear the enable under traffic, no partition state
     - not yet written
   * - ``test_remote_die_reset``
     - another die resets while this die has transactions with it
     - not yet written

Random tests
============

Each random test runs on fixed seeds listed in ``dv/tests/cases/``, with random backpressure on
every ready the testbench drives.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - test
     - mix
     - status
   * - ``test_rand_up``
     - UP build, 16 cores, all commands, DMA on both slave ports
     - not yet written
   * - ``test_rand_mp``
     - four dies, all commands, DMA, no errors
     - not yet written
   * - ``test_rand_mp_errors``
     - four dies with a flipped bit on one beat in 10,000 and random duplicated and dropped
       responses; every transaction completes
     - not yet written
   * - ``test_rand_hot_lines``
     - few lines shared by every core and die, with cast-outs forced by small sets
     - not yet written
   * - ``test_rand_errors_local``
     - random data and tag errors, illegal core commands and memory errors
     - not yet written

Measurements
============

Each target is the requirement's figure and is measured by the test named here under
``make test``. Results go into the README with the target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 24 28 32 16

   * - target
     - test
     - set-up
     - status
   * - local hit, first beat within 14 cycles
     - ``test_perf_local_hit``
     - unloaded, from the cycle the request is taken to the first beat
     - runs in ``hit_latency`` (reduced and full size): 10 cycles
   * - streaming misses, at least 70% of a slice's data port
     - ``test_perf_stream_up``, ``test_perf_stream_mp``, ``test_perf_stream_changed``
     - 120-cycle memory, locally homed lines, remote dies answering Miss, enough cores to fill 48
       trackers; on one slice and spread over four; clean and changed victims
     - runs in ``stream`` (MP build, links idle): 64% one slice, 51% changed victims, 100% four slices; one-slice target missed
   * - remote intervention, first beat within 80 cycles
     - ``test_perf_intervention``
     - 24-cycle links, line IM on another die, with and without a core owner
     - not yet written
   * - each replay within 64 cycles
     - ``test_perf_replay``
     - full link load, from detection of the bad message to delivery of the good copy
     - runs in ``unit.link``: 59 cycles
   * - no request rejected more than 8 times
     - ``test_perf_contention_64``
     - 64 requesters on one line across four dies, ``LIMITS.BACKOFF`` at 200
     - not yet written

Protocol model and formal
=========================

``make model`` runs the Murphi models of the fabric protocol (two dies without a request limit,
three dies with a limit) and of the slice pipeline, and checks that each rule put back as first
written is caught. Each counterexample they found is a directed test above, named after its case
file in ``dv/tests/cases/`` (``test_model_*``). The formal properties (one intervention master,
inclusion, bounded retry on a one-set, two-way, two-core build) are also run in simulation as
concurrent assertions.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - property or run
     - scope
     - status
   * - single master
     - formal build and every simulation
     - not yet written
   * - inclusion
     - formal build and every simulation
     - not yet written
   * - bounded retry
     - formal build, with its depth stated
     - not yet written

Cover points
============

Coverage counts each of these at least once over ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - group
     - points
     - status
   * - local commands
     - every command against every state of the local results table
     - not yet written
   * - fabric responses
     - every partial response rank, every combined code, every data source, NOTICE copies
     - not yet written
   * - conflict rules
     - each of the five rules, victim answered from the directory, victim chosen again
     - not yet written
   * - fairness
     - FV token passed, FV entry time-out, admission held, reject limit reached
     - not yet written
   * - resources full
     - ingress queue, egress slots, XI slots, snoop queue (24), snoop trackers with the reserved
       ones used, cast-out trackers, posted write buffer (48), DMA reads and writes in flight (8)
     - not yet written
   * - link
     - each error kind, nak repeat used, ack time-out resend, 64 messages unacknowledged, link
       init from each side
     - not yet written
   * - cast-out
     - installed, written to memory, rejected and retried, speculative read discarded
     - not yet written
   * - errors
     - poison on beat 1, fence by time-out, partition state, line delete, every log code
     - not yet written
   * - DMA
     - burst length classes, strobe patterns, window access, same-ID ordering hazards
     - not yet written
