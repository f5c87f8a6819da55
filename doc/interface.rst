=================================
Benson-L2 interface specification
=================================

Benson-L2 is the shared L2 and system-coherence controller of one compute die. It holds
16 MB in four slices of 16 ways, serves 16 cores, keeps up to four dies coherent over three
fabric links, owns the die's memory through an AXI4 master and takes coherent DMA through an
AXI4 slave. This document specifies what is seen at the ports and registers. It is written so
that a reference model and tests can be built from it without reading the RTL. Where the RTL
and this document disagree, this document decides which one is fixed.

We ship two builds:

* The MP build (``bl2_mp_top``) has three fabric links and one AXI slave.
* The UP build (``bl2_up_top``) has no links and two AXI slaves, and serves all misses from its
  own memory. Everything below about the fabric applies to the MP build only.

Everything runs on one clock (``clk``, 360 MHz) with one active-low asynchronous reset
(``rst_n``). All cycle counts in this document are cycles of ``clk``.

Addresses and parameters
========================

A line is 64 bytes and a physical address (PA) is 48 bits. The line address is ``PA[47:6]``
(42 bits). A line belongs to slice ``PA[7:6]``, and the same slice on every die handles it.
The set index is ``PA[19:8]`` and the tag ``PA[47:20]`` at full size. The home die of a line,
whose memory holds it, is ``home_map[PA[s+1:s]]``, where the shift ``s`` and the four-entry map
are fields of the ``HOME`` register. In the UP build all lines are homed locally.

The top levels take these parameters. Tests run at the defaults unless a test says otherwise.
Reduced builds (formal, layout) change only these.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - parameter
     - default
     - meaning
   * - ``CORES``
     - 16
     - core ports; also the width of the core vector
   * - ``SLICES``
     - 4
     - slices, interleaved by ``PA[7:6]``; with 2 slices only ``PA[6]`` selects
   * - ``SETS``
     - 4096
     - sets per slice
   * - ``WAYS``
     - 16
     - ways per set
   * - ``LINKS``
     - 3 (MP), 0 (UP)
     - fabric links
   * - ``AXIS_PORTS``
     - 1 (MP), 2 (UP)
     - AXI slave ports
   * - ``LFC_TRK``
     - 48
     - core-request trackers per slice
   * - ``SNP_TRK``
     - 16
     - snoop trackers per slice, at least 2
   * - ``CO_TRK``
     - 16
     - cast-out trackers per slice, at least 3
   * - ``IO_TRK``
     - 8
     - I/O trackers per slice, at least 1
   * - ``PWB_LINES``
     - 48
     - lines of the posted write buffer in front of the AXI master, at least 2

Each slice has ``LFC_TRK`` core-request trackers, ``SNP_TRK`` snoop trackers, ``CO_TRK``
cast-out trackers, ``IO_TRK`` I/O trackers and a snoop queue of 24 entries per link.

Vector ports carry one field per core, link or AXI slave port. Field ``i`` of a port of width
``W`` per instance is bits ``[i*W +: W]``. The credit returns are indexed by core and slice,
bit ``c*SLICES+s``.

Port list
=========

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - port
     - dir
     - width
     - use
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``die_id``
     - in
     - 2
     - this die's number, held stable while ``rst_n`` is high
   * - ``core_req_*``
     - 
     - per core
     - request channel, see `Core ports`_
   * - ``core_crd_fetch``, ``core_crd_store``
     - out
     - ``CORES*SLICES``
     - credit returns
   * - ``core_rsp_*``
     - 
     - per core
     - response channel
   * - ``core_xi_*``, ``core_xia_*``
     - 
     - per core
     - cross-interrogate (XI) channel and its acknowledgment
   * - ``lnk_tx_r1_*``, ``lnk_tx_r2_*``
     - out
     - per link
     - fabric transmit, regions 1 and 2 (MP only), see `Fabric links`_
   * - ``lnk_rx_r1_*``, ``lnk_rx_r2_*``
     - in
     - per link
     - fabric receive
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master to memory, see `AXI master`_
   * - ``s_axi_*``
     - 
     - per AXI slave port
     - AXI4 slave for DMA, see `AXI slave`_
   * - ``apb_*``
     - 
     - 
     - APB4 register port, see `Registers`_
   * - ``irq_error``, ``irq_fatal``
     - out
     - 1
     - level interrupts, see `Interrupts`_

Core ports
==========

Each core port has a request channel, a response channel and an XI channel. All three use
valid and ready. Once valid is asserted the payload holds until the transfer. Beats are
32 bytes with byte ``i`` in bits ``[8i+7:8i]``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - signal
     - dir
     - bits
     - meaning
   * - ``core_req_valid``
     - in
     - 1
     - request present
   * - ``core_req_ready``
     - out
     - 1
     - low during reset and the init sweep, then high except as given under `Credits`_
   * - ``core_req_cmd``
     - in
     - 4
     - command, table below
   * - ``core_req_tag``
     - in
     - 6
     - returned with the response, not interpreted
   * - ``core_req_addr``
     - in
     - 48
     - physical address, fetch-class and line commands use ``PA[47:6]``
   * - ``core_req_mask``
     - in
     - 32
     - STORE only: byte ``i`` of the half line ``PA[5]`` is written when bit ``i`` is set
   * - ``core_req_data``
     - in
     - 256
     - STORE only: byte ``i`` in bits ``[8i+7:8i]``
   * - ``core_crd_fetch``
     - out
     - 1 per slice
     - one-cycle pulse returns one fetch-class credit of that slice
   * - ``core_crd_store``
     - out
     - 1 per slice
     - one-cycle pulse returns one store-class credit of that slice
   * - ``core_rsp_valid``
     - out
     - 1
     - response beat present
   * - ``core_rsp_ready``
     - in
     - 1
     - core takes the beat
   * - ``core_rsp_tag``
     - out
     - 6
     - tag of the request
   * - ``core_rsp_status``
     - out
     - 3
     - status, table below
   * - ``core_rsp_beat``
     - out
     - 1
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - ``core_rsp_data``
     - out
     - 256
     - line data for ``GRANT_RO`` and ``GRANT_EX``, unspecified otherwise
   * - ``core_xi_valid``
     - out
     - 1
     - XI present
   * - ``core_xi_ready``
     - in
     - 1
     - core takes the XI
   * - ``core_xi_id``
     - out
     - 6
     - ``{slice, slot}``, quoted in the acknowledgment
   * - ``core_xi_kind``
     - out
     - 1
     - 0 invalidate, 1 demote to read-only
   * - ``core_xi_line``
     - out
     - 42
     - line address ``PA[47:6]``
   * - ``core_xia_valid``
     - in
     - 1
     - acknowledgment of one XI, always accepted (no ready)
   * - ``core_xia_id``
     - in
     - 6
     - id of the acknowledged XI

Commands and responses
----------------------

Requests travel in two classes. Fetch-class requests take a tracker and may wait for XIs and
the fabric. Store-class requests execute in one pipeline pass each, in order per core and
slice, and never wait behind fetches.

.. list-table::
   :header-rows: 1
   :widths: 16 6 8 70

   * - command
     - code
     - class
     - response
   * - ``FETCH_RO``
     - 0
     - fetch
     - ``GRANT_RO`` with the line
   * - ``FETCH_EX``
     - 1
     - fetch
     - ``GRANT_EX`` with the line
   * - ``FETCH_CEX``
     - 2
     - fetch
     - ``GRANT_EX`` when the line's exclusive owner (local or on another die) holds it locally
       changed (LC), the old owner being invalidated; ``GRANT_RO`` otherwise
   * - ``PREFETCH``
     - 3
     - fetch
     - ``DONE`` once the line is in the L2 with no core ownership, or ``DROPPED``
   * - ``STORE``
     - 4
     - store
     - ``DONE`` once the bytes are merged; ``ERROR`` if the core is not the exclusive owner
   * - ``DEMOTE``
     - 5
     - store
     - ``DONE``; the exclusive owner keeps a read-only copy, no change for any other core
   * - ``UNTOUCH``
     - 6
     - store
     - ``DONE``; the core's vector bit is cleared (the core drops its copy when it sends this)

Codes 7 to 15 are undefined. Every request gets exactly one response.

.. list-table::
   :header-rows: 1
   :widths: 16 6 8 70

   * - status
     - code
     - beats
     - meaning
   * - ``GRANT_RO``
     - 0
     - 2
     - read-only copy granted
   * - ``GRANT_EX``
     - 1
     - 2
     - exclusive copy granted; the core may store to the line
   * - ``DONE``
     - 2
     - 1
     - store-class request performed, or prefetch complete
   * - ``DROPPED``
     - 3
     - 1
     - prefetch not performed
   * - ``POISON``
     - 4
     - 2
     - the line is poisoned; data is unusable and the core does not install the line
   * - ``ERROR``
     - 5
     - 1
     - illegal or failed request, no state changed

A two-beat response sends beat 0 (bytes 0 to 31) and then beat 1 (bytes 32 to 63). No other
response to that core is placed between them. Beat 1 follows in the next cycle when
``core_rsp_ready`` stays high. One-beat responses have ``core_rsp_beat`` low.

The status of the last beat is the final one. Data is checked beat by beat, so a grant whose
beat 1 turns out uncorrectable carries ``GRANT_RO`` or ``GRANT_EX`` on beat 0 and ``POISON`` on
beat 1. The core must then treat the whole line as poisoned. Because the directory is written
before the data is checked, it may still show the core's bit after a ``POISON`` response. The
core acknowledges any XI that follows as usual, and the reference model must accept the bit
either way.

Responses carry no ordering between requests except these:

* Store-class requests of one core to one slice are answered in request order, except the
  ingress's own ``ERROR`` answers.
* A fetch is answered after every older store-class request of the same core to the same line
  (see `Where requests meet`_). A ``PREFETCH`` answered ``DROPPED`` may be answered ahead of them.

A request is outstanding from its transfer until the core takes the last beat of its response.
Slices find a request's tracker by core and tag, so the tags of a core's outstanding requests
must differ. A request that carries the tag of an outstanding request of the same core is
illegal (see `Legality checks`_). It is answered ``ERROR`` with that tag and changes no state,
and the outstanding request completes normally. A request transferred in the cycle in which the
core takes the last beat of the earlier response still finds the tag outstanding.

Credits
-------

After reset each core holds, per slice, 2 fetch-class credits and 2 store-class credits. These
counts are fixed. A transferred request uses one credit of its slice (``PA[7:6]``) and class.
The credit comes back as a one-cycle pulse on ``core_crd_fetch[c*SLICES+s]`` or
``core_crd_store[c*SLICES+s]``:

* when a fetch-class request is admitted to a tracker,
* when a store-class request makes its pipeline pass,
* when the core takes the one-beat answer to a request that the ingress answers itself (``ERROR``,
  or ``DROPPED`` for a prefetch refused at admission).

A request with an undefined command uses no credit, because its class is unknown, and none comes
back for it.

A credit can therefore return long before the response. Several credits of one core can return
in one cycle on different slices, and at most one per slice and class.

The ingress of each core has room for two ``ERROR`` answers to requests that used no credit (an
undefined command, or a request without a credit). ``core_req_ready`` of a core is high from the
cycle after the init sweep ends, except while both places are taken. It is low from the cycle
after the transfer of the second such request until the cycle after the core takes one of the two
answers. A core that sends only defined commands, each with a credit, never sees it low.

Admission to the trackers is round-robin over cores. A core is not admitted while it holds
``CORE_CAP`` trackers in that slice. A prefetch is answered ``DROPPED`` at admission when fewer
than ``PF_THRESH`` trackers of its slice are free, and on its first fabric reject.

Local results
-------------

The directory keeps a 4-bit state and an exact core vector per line. Every valid line is
intervention master (IM), multicopy (MC) or both. CH means changed against memory. LC means the
exclusive owner stored during its tenure, and implies CH.

.. list-table::
   :header-rows: 1
   :widths: 18 6 8 68

   * - state
     - code
     - vector
     - meaning
   * - ``INV``
     - 0
     - 0
     - invalid
   * - ``DEL``
     - 1
     - 0
     - way deleted, never allocated
   * - ``RSV``
     - 2
     - 0
     - way reserved for the DMA buffer window
   * - ``MC_RO``
     - 3
     - any
     - read-only copy, another die or memory holds the newest data
   * - ``IM_RO``, ``IM_RO_CH``
     - 4, 5
     - any
     - master and the only die with a copy, cores read-only
   * - ``IM_MC_RO``, ``IM_MC_RO_CH``
     - 6, 7
     - any
     - master, other dies may hold ``MC_RO``
   * - ``IM_EX``, ``IM_EX_CH``
     - 8, 9
     - 0
     - die-exclusive, no core copy
   * - ``IM_CX``, ``IM_CX_CH``, ``IM_CX_LC``
     - 10 to 12
     - one-hot
     - one core owns the line exclusive
   * - ``IOLOCK``
     - 13
     - 0
     - exclusive, locked by a DMA write in progress

A request from core ``c`` that finds the line valid locally, and needs no fabric, ends as in
the table below. A star stands for a state and its CH and LC variants (``IM_CX*`` is ``IM_CX``,
``IM_CX_CH`` and ``IM_CX_LC``). "CH kept" means the result has CH when the old state had CH or
LC. A row with
XIs waits for them (see `Cross-interrogates and the core contract`_ for a grant that may go
before the acknowledgments).

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 30

   * - command
     - state found
     - XIs
     - result
   * - ``FETCH_RO``
     - ``MC_RO``, ``IM_RO*``, ``IM_MC_RO*``
     - none
     - state kept, bit ``c`` set
   * - ``FETCH_RO``
     - ``IM_EX*``
     - none
     - ``IM_RO``, CH kept, vector ``c``
   * - ``FETCH_RO``
     - ``IM_CX*`` owned by ``o``
     - demote to ``o`` (none when ``o`` is ``c``)
     - ``IM_RO``, CH kept, vector ``o|c``
   * - ``FETCH_EX``
     - ``IM_RO*``, ``IM_EX*``
     - invalidate every other core in the vector
     - ``IM_CX``, CH kept, vector ``c``
   * - ``FETCH_EX``
     - ``IM_CX*`` owned by ``o``
     - invalidate ``o`` (none when ``o`` is ``c``)
     - ``IM_CX``, CH kept, vector ``c``; unchanged when ``o`` is ``c``
   * - ``FETCH_EX``
     - ``MC_RO``, ``IM_MC_RO*``
     - 
     - fabric request, see `Resulting states`_
   * - ``FETCH_CEX``
     - ``IM_CX_LC`` owned by ``o`` other than ``c``
     - invalidate ``o``
     - ``IM_CX_CH``, vector ``c``, ``GRANT_EX``
   * - ``FETCH_CEX``
     - ``IM_CX*`` owned by ``c``
     - none
     - unchanged, ``GRANT_EX``
   * - ``FETCH_CEX``
     - any other valid state
     - 
     - as ``FETCH_RO``
   * - ``PREFETCH``
     - any valid state
     - none
     - unchanged, ``DONE``
   * - ``STORE``
     - ``IM_CX*`` owned by ``c``
     - none
     - ``IM_CX_LC``, ``DONE``
   * - ``STORE``
     - anything else
     - none
     - unchanged, ``ERROR``
   * - ``DEMOTE``
     - ``IM_CX*`` owned by ``c``
     - none
     - ``IM_RO``, CH kept, vector ``c``
   * - ``UNTOUCH``
     - ``IM_CX*`` owned by ``c``
     - none
     - ``IM_EX``, CH kept, vector 0
   * - ``UNTOUCH``
     - other valid state with bit ``c``
     - none
     - bit ``c`` cleared

``DEMOTE`` and ``UNTOUCH`` in any other case leave the line unchanged and answer ``DONE``. A
``DEMOTE`` or ``UNTOUCH`` whose pass finds the same core's own fetch of the line not yet complete
(its core-request tracker active on the line, or its grant waiting in the slice's fill slot for
that core) also leaves the line unchanged and answers ``DONE``, because it cannot refer to the
copy that the fetch is about to grant. The fetch is seen there until the core has taken the last
beat of its grant, so a ``DEMOTE`` or ``UNTOUCH`` that the core sends a few cycles before that
beat, and whose pass comes after that, still demotes the line or clears the bit while the core
holds the line from the grant. The core contract rules this case out, and the slice does not
detect it. A store into a poisoned line is merged and answered ``DONE``, and the line stays
poisoned. A fetch of a poisoned line is answered ``POISON``.

A fetch that misses (no valid way holds the line) chooses a victim way, reads the line
(from the fabric in the MP build, from memory in the UP build) and installs it. A victim that is
CH is cast out to its home, a clean victim leaves silently, and the cores in the victim's vector
are sent an invalidate first. A miss that finds no usable way in the set waits and tries again.
The victim is chosen by a pseudo-LRU that this document does not specify. The reference model
accepts any victim that is not deleted, reserved, locked or in use by a tracker.

A single-bit error in the data or the directory is corrected and logged. An uncorrectable data
error poisons the line, and the poison then goes with the line to cores, DMA, memory and the
fabric. An uncorrectable directory entry deletes its way (``DEL``) and raises a fatal event, and
the line it held is lost.

Cross-interrogates and the core contract
----------------------------------------

An XI asks the core to invalidate its copy of a line, or to demote an exclusive copy to
read-only. Each slice has 16 XI slots, and ``core_xi_id`` is ``{slice, slot}``. A core acknowledges
each XI once with ``core_xia_valid`` and the XI's id, whether or not it still holds the line. The
acknowledgment is always accepted. An XI is outstanding from the cycle the core accepts it
until its acknowledgment. Several XIs can be outstanding at one core, at most one per id. An
acknowledgment for an id that is offered but not yet accepted is a stray.

Private caches are store-through, so the L2 always holds the newest local data and
acknowledgments carry none. A core may drop a read-only line silently. Its bit then stays set and
later XIs for that line are acknowledged like any other.

The block guarantees:

* A grant that needs XIs which only invalidate read-only copies may be sent once every such XI has
  been accepted at its core port, before the acknowledgments arrive. Every other grant waits for
  the acknowledgments.
* An XI for a line is not offered to a core while a grant of that line to the same core is
  still waiting in the core's response path. The core therefore sees the grant first.
* A tracker completes only when its core has taken the last beat of its response.

A core must follow this contract (the core BFMs implement it):

* It acknowledges an XI for a line only after every store it sent to that line has been
  answered.
* It processes XIs in acceptance order, and applies the XIs it accepted before using any
  response it accepts later. It applies a grant only after it has acknowledged every XI it
  accepted before the grant.
* It stores only to a line it holds exclusive, and sends no new store to a line once it has
  accepted an invalidate or demote for it. Otherwise the acknowledgment, which waits for the
  stores, could be held back for good.
* From its own ``FETCH_RO`` or ``DEMOTE`` of a line on, a core holds the line read-only until it
  is granted a ``FETCH_EX`` or ``FETCH_CEX`` sent after that.
* It sends ``UNTOUCH`` only for a line it holds, and sends neither ``UNTOUCH`` nor ``DEMOTE``
  of a line while a fetch of that line is outstanding.

An XI job that is not complete within ``TO_XI`` cycles fences every core that has not yet
acknowledged its XI, and no other (see `Core fence`_). The slice reports these cores one per
cycle, and each is logged with its own XI time-out event.

Legality checks
---------------

Every illegal input is answered as below, logged with the unit and code of
`Error codes`_, and changes no state.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - illegal input
     - answer
   * - undefined command (7 to 15)
     - ``ERROR`` from the ingress, no credit used or returned
   * - address outside ``[ADDR_LO, ADDR_HI)`` or inside the DMA buffer window
     - ``ERROR`` from the ingress, credit returned when the core takes it
   * - ``STORE`` with an empty mask
     - ``ERROR`` from the ingress, credit returned when the core takes it
   * - ``STORE`` whose mask sets a byte below ``PA[4:0]``
     - ``ERROR`` from the ingress, credit returned when the core takes it
   * - request with the tag of an outstanding request of the same core
     - ``ERROR`` from the ingress, credit returned when the core takes it
   * - request with no credit of its slice and class
     - ``ERROR`` from the ingress, no credit returned
   * - ``STORE`` from a core that is not the exclusive owner
     - ``ERROR`` from the slice, credit returned at the pass
   * - acknowledgment with an id that has no outstanding XI at that core, or from a fenced core
     - dropped
   * - any request from a fenced core
     - ``ERROR`` from the ingress, credit returned when the core takes it

A request that breaks several of these rules is logged once, with the code of the first that
applies in this order: undefined command, no credit, fenced core, tag of an outstanding request,
address outside the range, address in the DMA buffer window, empty mask, mask below ``PA[4:0]``.
Answers to requests that used no credit wait for the core in a queue of two, and
``core_req_ready`` is low while that queue is full (see `Credits`_).

Core fence
----------

A core is fenced when its bit in ``FENCE`` is set, by software or by an XI time-out. While
fenced, the requests it sends are answered ``ERROR`` (requests already queued are served), it is
offered no new XIs, and the XIs outstanding
to it count as acknowledged, so the requests waiting on it complete. Responses already on their
way are still delivered. The directory bits of a fenced core no longer describe its cache, and
the reference model must not check inclusion for it. Software clears the fence only after the
core has been reset and holds no lines.

Fabric links
============

Each link connects this die to one other die and carries, per direction, two regions. Region 1
carries broadcasts, cast-out commands and data beats, with a 256-bit payload and SECDED per
8 bytes. Region 2 carries responses and data tags, with a 64-bit payload. Both have a 47-bit
header sideband. A flit is sent in each cycle its valid is high, with no ready. Flow control is
the message window of the link layer.

Link ``l`` of die ``d`` connects to die ``(d + l + 1) mod 4``, at that die's link ``2 - l``. A
system of fewer than four dies leaves the links to absent dies disabled.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - signal (``tx`` out, ``rx`` in)
     - bits
     - region
     - meaning
   * - ``lnk_*_r1_valid``
     - 1
     - 1
     - flit present
   * - ``lnk_*_r1_hdr``
     - 47
     - 1
     - header sideband
   * - ``lnk_*_r1_data``
     - 256
     - 1
     - payload
   * - ``lnk_*_r1_ecc``
     - 32
     - 1
     - check byte ``k`` in bits ``[8k+7:8k]`` covers payload bits ``[64k+63:64k]``
   * - ``lnk_*_r2_valid``
     - 1
     - 2
     - flit present
   * - ``lnk_*_r2_hdr``
     - 47
     - 2
     - header sideband
   * - ``lnk_*_r2_data``
     - 64
     - 2
     - payload

Header sideband
---------------

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - field
     - bits
     - meaning
   * - type
     - [2:0]
     - message type, tables below
   * - mseq
     - [10:3]
     - message number in this region and direction
   * - last
     - [11]
     - last flit of the message
   * - ackv, ack
     - [12], [20:13]
     - cumulative acknowledgment of the other direction of the same region
   * - nakv, nak
     - [21], [29:22]
     - the one message of the other direction to resend
   * - held
     - [30]
     - with ackv, 1 when the message after the acknowledged one is in the receive window and
       waits only for delivery to a slice
   * - dref
     - [30:12]
     - beat 0 of ``R1_DATA`` only: the data tag that the message belongs to, layout below
   * - crc
     - [46:31]
     - CRC of the message, on the last flit; 0 on other flits

The ack, nak and held fields are meaningful on the last flit of a message only. Beat 0 of an
``R1_DATA`` message carries dref in the same bits instead. A receiver acts on any of them only
after the message's CRC has checked.

.. list-table::
   :header-rows: 1
   :widths: 14 8 10 68

   * - region 1 type
     - code
     - flits
     - payload
   * - ``R1_IDLE``
     - 0
     - 1
     - none (zero); carries only the header, has no message number
   * - ``R1_BCAST``
     - 1
     - 1
     - broadcast, layout below
   * - ``R1_CO``
     - 2
     - 1
     - cast-out command, same layout as a broadcast with command ``FC_CASTOUT``
   * - ``R1_DATA``
     - 3
     - 2
     - one line, beat 0 (bytes 0 to 31) then beat 1
   * - ``R1_INIT``
     - 7
     - 1
     - link init, see `Link init and link down`_

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - region 2 type
     - code
     - message
   * - ``R2_IDLE``
     - 0
     - header only, no message number
   * - ``R2_PRESP``
     - 1
     - partial response
   * - ``R2_CRESP``
     - 2
     - combined response
   * - ``R2_FRESP``
     - 3
     - final response, or the home's answer to a cast-out
   * - ``R2_DTAG``
     - 4
     - data tag of one line sent as ``R1_DATA``
   * - ``R2_QUERY``
     - 5
     - a snooper asks the requester to resend the combined response
   * - ``R2_INIT``
     - 7
     - link init

Every region-2 message is one flit. The flits of one message are sent in consecutive cycles.
Idle and init flits have last set. Init flits have mseq 0, and an idle flit carries in mseq
the number that the sender's next new message will take. Each ``R1_DATA`` message names its data
tag in dref, and is paired with it as described under `Identity and snoop credits`_.
Types 4 to 6 on region 1 and 6 on region 2 are undefined, and a flit carrying one is treated as a
CRC failure.

Payload layouts
---------------

Fields are listed from bit 0. Unused bits are sent as 0 and ignored.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - region 1 broadcast and cast-out field
     - bits
     - meaning
   * - rtag
     - [9:0]
     - requester tag ``{die[1:0], slice[1:0], tracker[5:0]}``
   * - seq
     - [17:10]
     - the tracker's sequence number
   * - cmd
     - [20:18]
     - fabric command, see `Fabric commands`_
   * - flags
     - [24:21]
     - bit 2 FV (fairness) on a broadcast, bit 0 write-back on a cast-out command (see
       `Cast-out`_); other bits 0
   * - line
     - [66:25]
     - ``PA[47:6]``

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - region 2 field
     - bits
     - meaning
   * - rtag
     - [9:0]
     - requester tag of the broadcast or cast-out answered
   * - seq
     - [17:10]
     - its sequence number
   * - adr
     - [25:18]
     - ``PA[13:6]`` of its line
   * - src
     - [27:26]
     - die that sends this message
   * - code
     - [31:28]
     - partial, combined or final response code (a final response to a request carries
       ``FR_DONE``, 0); for a data tag 0 (data for a request) or 1
       (cast-out data for the home)
   * - flags
     - [35:32]
     - bit 0 LC, bit 1 CH, bit 2 FV, bit 3 FINAL (partial response) or NOTICE (combined
       response)
   * - dsrc
     - [37:36]
     - combined response only: data source kind
   * - ddie
     - [39:38]
     - combined response only: data source die
   * - poison
     - [40]
     - data tag only: the line is poisoned

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 56

   * - dref field
     - bits
     - header bits
     - meaning
   * - rtag
     - [9:0]
     - [21:12]
     - rtag of the data tag
   * - seq
     - [17:10]
     - [29:22]
     - its sequence number
   * - code
     - [18]
     - [30]
     - bit 0 of its code (0 data for a request, 1 cast-out data for the home)

In messages about a cast-out (``R1_CO``, a data tag with code 1, a final response with an
``FR_CO_*`` code) the tracker field of rtag names a cast-out tracker (0 to 15). In all other
messages it names a core-request tracker (0 to 47) or an I/O tracker (48 to 55).

ECC and CRC
-----------

Region 1 payloads carry SECDED per 64-bit word, the same code as the data array. It is an
extended Hamming code. Data bit ``i`` of the word takes the ``i``-th codeword position, counting
from 1, that is not a power of two (bit 0 at position 3, bit 1 at 5, bit 2 at 6, bit 3 at 7,
bit 4 at 9). Check bit ``j`` (0 to 6) is the XOR of the data bits whose position has bit ``j``
set. Check bit 7 is the XOR of all 64 data bits and check bits 0 to 6. The receiver corrects a
single-bit error and counts it. A double-bit error makes the message bad.

Every message has a CRC-16/CCITT (polynomial 0x1021, initial value 0xFFFF, no reflection, no
final XOR). It is computed after ECC correction over, for each flit of the message in order,
header bits 30 down to 0 and then the payload from its top bit down to bit 0. Region 1 check bits
are not included. A sender computes the CRC again whenever it resends, because the ack fields
change. ``R1_IDLE`` and ``R2_IDLE`` flits carry a CRC too.

Link layer
----------

Each region numbers its messages from 0 after link init, modulo 256. Idle flits take no number
of their own, but name the sender's next new number. The receiver takes a message when its CRC
checks and its ECC has no double-bit error. It then acts as follows:

* A message whose number is the next expected one is delivered, and so are the messages held
  behind it in the window.
* A message ahead of the expected number, within 64, is held in the receive window. Each number
  skipped is missing.
* A message already delivered, or already held, is a duplicate. It is discarded and counted.
* A bad message (CRC failure, double-bit error, undefined type) is discarded, and its number, when
  it can be known from the next good message or idle flit, is missing.
* A good idle flit whose mseq is 1 to 64 ahead of the number after the newest message taken, and
  at most 64 ahead of the expected number, makes every number from the one after the newest
  message taken up to mseq - 1 missing. A message lost just before a region goes quiet is
  therefore naked at the next idle flit.

For each missing number the receiver sends a nak in the next header of the same region, and
repeats it in two later headers. A new nak goes ahead of the repeats of older ones.

The cumulative ack names the newest message that has been delivered together with all before
it, and has left the receive buffer. A sender keeps each message until
it is acknowledged, and has at most 64 messages unacknowledged per region. It resends a message
once when it is naked, and ignores further naks for that message for ``TO_LINK`` cycles. It
also resends the oldest unacknowledged message when the ack has not advanced for ``TO_LINK``
cycles. Only the named message is resent (selective repeat). A data message is delivered only
after its CRC checks, so a bad beat does not reach a slice.

When an ack or nak is due, or while any of its messages is unacknowledged, and the region has
nothing else to send, the sender sends an idle flit. An idle flit never directly follows the last
flit of another message or idle. Otherwise ``lnk_tx_*_valid`` may stay low.

With every ack the receiver reports in the held bit whether the message after the acknowledged
one is already in its receive window and only waits for a slice to take it. A time-out resend of
a message last reported held is still sent, because the duplicate makes the receiver answer with
a fresh ack, but it is neither counted toward the replay limit nor logged as a time-out. The
receiver discards the copy and logs a duplicate.

A link that resends one message more than ``LIMITS.REPLAY`` times is declared down. Naked resends
count, and so do time-out resends of a message not reported held. Slices that are slow to take
deliveries therefore never bring a link down through the replay limit. Their stall is bounded in
any case, because the units sink every response and snoops are held by snoop-queue credits.

A slice that stops taking deliveries for good is caught by the stall limit ``TO_LINK.STALL``.
When the next delivery of either region has waited untaken for that many cycles in a row, the
link goes down with cause 5 (delivery stall). A data message that waits at the head of region 1
for a parked one to leave (at most the pairing bound of `Identity and snoop credits`_), or for
the partial response of the die that sent it, counts as waiting. A data tag dropped by the
pairing restarts the count of region 1. This is an unplanned loss (see
below), so it logs the fatal down event and puts the die in the fabric partition state. The
other end sees an ``INIT`` with bit 2 clear and goes down with cause 2. The end that stalled
then sends ``INIT`` flits with bit 2 clear but does not complete link init until software clears
its enable bit or sets its per-link reset bit, so a slice that stays stuck is logged once. A
``TO_LINK.STALL`` of 0 turns the check off.

Link init and link down
-----------------------

Link init runs when a link's enable bit in ``LINK_CTRL`` is set after the init sweep, and when its
per-link reset bit is cleared. Each region runs it alone:

1. Both ends send ``INIT`` flits in each cycle with payload bits ``[1:0]`` = own die id and
   bit ``[2]`` = 0. Bit ``[3]`` is set while the end re-initialises the link after lost snoop
   credits (see `Identity and snoop credits`_), and is 0 otherwise.
2. An end that receives a good ``INIT`` flit from its neighbour sends ``INIT`` flits with
   bit ``[2]`` = 1. The neighbour of link ``l`` of die ``d`` is die ``(d + l + 1) mod 4``.
3. An end that has sent bit ``[2]`` = 1 and receives a good ``INIT`` flit with bit ``[2]`` = 1
   from its neighbour is up.

An ``INIT`` flit that carries any other die id is ignored, so the link stays down while the wiring
or the die ids are wrong. The first such flit after the enable is set, or after the link was last
up, logs link event 7 (``INIT`` from the wrong die) with the die id it carried in syndrome bits
``[9:8]``. Link init goes on, and completes once ``INIT`` flits from the neighbour arrive.

The link is up when both regions are up. Message numbers then start at 0, and the snoop credits
toward that die (all slices) are reset to ``SNP_CRD``. The snooper has discarded that die's
queued snoops when the link went down. An ``INIT`` flit with bit 2 clear received while the link
is up takes the link down and starts link init again. One with bit 2 set is the tail of the other
end's handshake and is ignored.

A link goes down on a replay overflow, an ``INIT`` with bit 2 clear while up, a per-link reset,
a cleared enable bit, a requester's lost snoop credits (see `Identity and snoop credits`_), or a
delivery stall.
Every unit drops what it owes on a link that goes down. A data message whose data tag was sent
before the loss is not sent afterwards, and data tags received before the loss are discarded, so
after link init the first data tag on the link pairs with the first data message. The slices'
tag queues of the link (at most 16 entries) drop one entry a cycle while it is down, so link init
does not complete until the link has been down for 16 cycles. While down, its die is not snooped, broadcasts that still wait for its
partial response combine as ``ABORT`` at once and are reissued to the remaining dies, and its
snoop trackers time out under the rules of `Time-outs`_.

A link that goes down while its enable bit is still set (unplanned) puts the die in the fabric
partition state. It logs a fatal event, and fills with memory as their data source are answered
``POISON`` until software writes ``CTRL.PART_CLR``. A planned removal of a die is done by
software, which flushes that die's changed lines to memory first and then clears the link
enable. A re-init after lost snoop credits is not an unplanned loss while it completes under the
rules of `Identity and snoop credits`_.

The fatal event is the link's own down event (link code 6, marked fatal). A per-link reset
with the enable bit still set counts as unplanned. ``STATUS.PARTITION`` reads 1 from the cycle
after the loss until the clear. A link that comes back up does not leave the state, and a loss
in the same cycle as the clear keeps it. A block reset clears it.

The rule covers every fill of this die's own core requests with memory as the data source,
whether the home is this die or another die, and also a local fill made with no link up. Such a fill is answered ``POISON`` and the line is
installed poisoned, so it stays poisoned after the clear until it is written whole or leaves the cache. Memory data
read for a DMA line operation is poisoned in the same way, whether it comes from this die's
memory or another home, so a DMA read is answered as a read of a poisoned line and a partial
write merged into it leaves the line poisoned. The poison is
applied to memory data that arrives while the state is set. These fills are not logged one by
one, because the fatal event stands for them. Memory data that this die sends as the home of
another die's request leaves unchanged, since the requesting die's own state decides. A fill
sourced by an IM die, or kept by the requester (Local IM Hit), is not affected.

Fabric protocol
===============

A core or DMA request needs the fabric when the local state cannot satisfy it: a miss, an
exclusive request on ``MC_RO`` or ``IM_MC_RO*``, or a DMA access that needs the newest data or
exclusive ownership. The sequence follows the reference document (IBM System z10 processor cache
subsystem microarchitecture, section "Fabric topology and multibook coherency"):

1. The requester broadcasts the command and line address to every enabled die.
2. Each snooper compares against its trackers, reads its directory, sends XIs if needed and
   returns a partial response. An IM die sources the data once its XI acknowledgments are in,
   ahead of the combined response.
3. The requester checks the partial responses, combines them and sends the combined response,
   naming the data source, to every die whose partial response was not final. When the request
   carried FV and the result is not a reject, the other enabled dies get a copy with NOTICE set.
   They only clear their FV entry and send no final response. A request that fails at the reject
   limit on an attempt that carried FV sends a NOTICE copy of that reject to every enabled die,
   including those that got the combined response itself.
4. Every die that received a combined response applies it and answers with a final response,
   which also returns its snoop credit.
5. Data moves as a data tag on region 2 followed by a data message on region 1.

Each link keeps order per region and direction. Nothing is ordered between the two regions or
between links, and the protocol relies on no such order except the pairing of data tags with
data messages. A data tag with poison set makes the fill poisoned, and the core is answered
``POISON``.

With no live die (no link that is both enabled and up) a request that needs the fabric is not
broadcast. It combines on its own entry at once, as in the UP build, whether the links were
disabled or lost. A miss of a line homed on this die is then filled from memory, under the
partition rules of `Link init and link down`_ when a link was lost. A miss of a line homed on
another die is answered ``POISON`` (requester code 8). An exclusive request on a line held here ``MC_RO`` or
``IM_MC_RO*`` keeps its line and data, as after a Local IM Hit or a Miss from every die, and is
granted ``IM_CX`` (``IM_CX_CH`` from a CH state) once its own cores are invalidated. It is not
answered ``ERROR`` and logs nothing. The exception is the re-init after lost snoop credits, in
which requests wait for the link (see `Identity and snoop credits`_).

The requester sends data to its core only after it has issued a non-reject combined response.
An exclusive grant also waits for the final response of every die that answered RO Hit and XI
Sent. A die that answered IM Hit and XI Sent sends its data only after its acknowledgments, so
the data shows that its XIs are done. An exclusive upgrade that keeps its own copy is granted
only once the data its combined response names has arrived, or that data's wait has timed out,
because a store of the new owner must never be overtaken by older data still on its way.

Fabric commands
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 6 76

   * - command
     - code
     - issued for
   * - ``FC_READ_RO``
     - 0
     - ``FETCH_RO`` miss
   * - ``FC_READ_EX``
     - 1
     - ``FETCH_EX`` miss, or upgrade from ``MC_RO`` or ``IM_MC_RO*``
   * - ``FC_READ_CEX``
     - 2
     - ``FETCH_CEX`` miss
   * - ``FC_PREFETCH``
     - 3
     - ``PREFETCH`` miss
   * - ``FC_IO_READ``
     - 4
     - DMA read of a line not valid locally
   * - ``FC_IO_WRITE``
     - 5
     - DMA write of a line not held ``IM_RO*``, ``IM_EX*`` or ``IM_CX*`` locally
   * - ``FC_CASTOUT``
     - 6
     - cast-out of a CH line to a remote home (``R1_CO``, sent to the home only)

Identity and snoop credits
--------------------------

Every broadcast carries the requester tag and an 8-bit sequence number. The sequence number
advances on each broadcast of that tracker, including reissues, and is not reset when the
tracker is reused. Every region-2 message quotes the tag, the sequence number and ``PA[13:6]``.
A response that matches no outstanding broadcast, or matches a broadcast but not its line bits,
is discarded and logged.

A die sends its data tags and data messages on each link in the same order, and each data message
names its own tag in dref. The receiving link keeps up to 16 data tags in arrival order and pairs
each data message with the oldest tag not yet paired, before either reaches a slice:

* A data message that names the oldest tag is delivered with it, to the requester for code 0 and
  to the home's cast-out intake for code 1.
* A data message that names a younger waiting tag, or the data tag next in line on region 2,
  shows that the tags ahead of it lost their data. The link drops those tags, oldest first, one
  every second cycle, and then delivers the data message with its own tag. The request or
  cast-out of a dropped tag is left to its time-outs.
* A data message that names no waiting tag, and not the tag next in line, is parked beside the
  tag queue, both beats, and the region 1 messages behind it are delivered meanwhile. Its own tag
  may still be on its way on region 2, after a resend for example. When a tag with its reference
  arrives before the parked message has become a stray (below), the parked message is paired as
  above, and it is delivered ahead of every later data message.
* A parked message is a stray once a later data message names a waiting tag, because its own tag
  was sent before that one and would have arrived. It is also a stray when it has been parked for
  the pairing bound without its tag. A stray is dropped, both beats.
* A data message answers only a send made before it arrived, so a parked message is also a stray
  once the tracker it names sends again. For code 0 that is a broadcast with its rtag sent by
  this die on this link, and for code 1 an ``R1_CO`` with its rtag at the head of region 1. A
  parked message whose delivery to a slice has begun is still delivered.
* A data message that names the same tag as the parked one is a copy and is dropped at once.
* Only one message is parked. A second data message that names no waiting tag while the park is
  taken waits at the head of region 1 until the parked one leaves, and is then parked in turn.
  Every region 1 message behind it waits with it, for at most the pairing bound.

Each data message logs at most one pairing event, as requester code 5 with address 0. A stray
logs sequence number 0. A data message that drops tags logs the sequence number of the first tag
it drops, and the other tags it drops are not logged.

A sequence number comes round only after 256 sends of its tracker, and that tracker's next send
after the park makes the parked message a stray. Every broadcast of a requester tracker goes on
every live link, and the other die can answer it only after it has left, so a parked code-0
message is never paired with the tag of a later broadcast. A cast-out command reaches its home
ahead of its data message on region 1, but its data tag may arrive ahead of the command, because
the regions are not ordered. A parked code-1 message can then be paired with the tag of a later
cast-out of its tracker, after sends to other homes that this link does not see. The home takes
cast-out data only into the buffer of a command it holds, so it drops that message. The data
message of the later cast-out then finds no tag and is a stray, and the cast-out is sent again
at ``TO_FRESP``.

Region 1 is therefore delivered in order except that a parked data message may be passed by the
messages behind it. Tags and data messages stay in their order of pairing, so a slice sees every
data message after its own tag and in the order of the tags.

The pairing bound is four times the ack time-out ``TO_LINK``, saturated at 65,535, or half of
``TO_LINK.STALL`` rounded up when that is shorter. It counts the cycles since the message was
parked. A register at 0 leaves its term out, and with both at 0 a parked message waits for its
tag, a later data message or its tracker's next send without bound. At the reset values (1,024 cycles) it outlasts several
ack time-out resends of a lost tag. For a stall limit of 2 or more the bound is below the stall
limit. A parked message does not hold region 1, and each dropped tag restarts the stall count of
region 1 (see `Link layer`_), so only the wait of a second unpaired data message behind a parked
one counts toward the stall limit. A stall limit of 1 gives a bound of 1.

A tag waits on region 2 while the link holds 16 tags, or while the home's cast-out intake holds 4
code-1 tags of that link for the tag's slice. A data message whose tag waits behind another data
tag on region 2 in that state names no tag that the link can see, and is dropped as a stray at the
pairing bound.

A data tag that the requester discards on arrival, because it matches no outstanding request,
keeps its place in the pairing, so its data message is dropped with it. Such a tag is logged on
arrival. It is logged a second time only if it is the first tag dropped for a later data message.

At the requester, a paired data message that arrives while its attempt (the sequence number in
dref) still collects partial responses, and before the partial response of the die that sent it,
waits for that response and is used if that die answered IM Hit. Once the attempt has combined,
the data is used only while the request waits for its data. Otherwise it is dropped without an
event (a reject, an ``ABORT``, a completion or a newer attempt).

The requester holds snoop credits per target die and slice, ``SNP_CRD`` of each after link
init. It broadcasts only with a credit at every enabled die, so region 1 never blocks. A cast-out
command takes one credit at the home. A credit comes back with the first final response of that
die for that broadcast, either an ``R2_FRESP`` or a partial response with FINAL set. Later copies
return nothing. Credits are never returned by a time-out. A credit owed by a request that
completed without that die's final response stays owed. When a die owes all of a slice's
credits and all of them are owed by completed requests, the event is logged and the link
to that die is taken through link init, which restores the credits.

Each requester slice makes this check per link. The credits toward a die are lost when the
slice holds none of them and neither an open request (broadcast and not complete) nor a cast-out
waiting for the home's answer still owes one. The slice then logs requester code 9 once, with
address 0, and restarts link init on that link with bit 3 of its ``INIT`` flits set. The other
end takes such an ``INIT`` while up as a restart and also sets bit 3 until its link is up again.
The re-init drops whatever is in flight on the link, as any loss does, and every unit recovers
from that by its own rules.

Neither die is cut off from the other's lines during the re-init, because both hold their
broadcasts instead of leaving that die out:

* From the cycle after the link goes down until it is up again, no requester slice of either die
  broadcasts, and a request that needs the fabric waits for its broadcast (also when no other link
  is up). Requests still waiting for that die's partial response combine as ``ABORT`` and are
  reissued once the link is up.
* Memory data owed by that die as home and lost with the link is waited for until ``TO_MEM`` and
  the request is reissued, as for a reachable home. It is not replaced by a poisoned line.
* Both ends log the link-down event (link code 6) as an error, not as a fatal event, with cause 4
  at the die whose slice lost its credits and cause 6 at the other die. Neither enters the fabric
  partition state.

The re-init becomes an unplanned loss, with its own fatal link-down event (cause 7) and the
partition state at that end, when the link is not up again within four times the ack time-out
of ``TO_LINK`` from going down, when the link is reset with its enable bit set, or when an
``INIT`` from the neighbour arrives with bit 3 clear before it is up (the other die was reset
meanwhile). The broadcasts held at that end then go to the remaining dies. A cleared enable bit
ends the hold as a planned removal.

Snoopers and partial responses
------------------------------

A snoop that only has to answer (for example Miss, or RO Hit on a read request) is answered in
its pipeline pass. Its partial response has FINAL set and it takes no snoop tracker. A snoop that
must act (XI, data, a memory read at the home, an IM or MM protection) takes
one of the 16 snoop trackers and answers with FINAL clear. Every reject answer (IM Reject,
MM Reject) has FINAL set.

One snoop tracker per other die is reserved for that die's FV request. A snoop that needs a
tracker when none that it may use is free is answered IM Reject. Trackers on two dies therefore
cannot wait on each other.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - rank
     - partial response
     - sent when
   * - 1
     - IM Hit and XI Sent
     - this die is IM and had to XI its cores first
   * - 2
     - IM Hit
     - this die is IM, no XI needed
   * - 3
     - IM Reject
     - conflict rules 1 to 3, or no snoop tracker
   * - 4
     - MM Reject
     - conflict rule 4 (home only)
   * - 5
     - RO Hit and XI Sent
     - this die holds ``MC_RO`` and had to invalidate its cores for an exclusive request
   * - 6
     - RO Hit
     - this die holds ``MC_RO``
   * - 7
     - Local IM Hit
     - the requester's own entry, when it holds ``IM_MC_RO*`` (upgrade)
   * - 8
     - Miss
     - no valid copy

The code field carries rank minus one. Flags carry CH when the answering state has CH or LC,
and LC when it is ``IM_CX_LC`` and the request is ``FC_READ_CEX``, the one command whose result
LC changes. An answer from ``IM_CX`` carries CH as well, because its owner
may still store until it acknowledges the XI, and the line is read for the requester only after
that acknowledgment. The store would otherwise reach the requester in a line marked clean, and be
lost when that copy leaves silently. A snooper with no conflict answers from its state:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - snooper state
     - read requests (RO, CEX, PREFETCH, IO_READ)
     - exclusive requests (EX, IO_WRITE)
   * - not valid
     - Miss
     - Miss
   * - ``MC_RO``
     - RO Hit
     - RO Hit and XI Sent if the vector is not 0 (invalidate), else RO Hit
   * - ``IM_RO*``, ``IM_MC_RO*``, ``IM_EX*``
     - IM Hit
     - IM Hit and XI Sent if the vector is not 0 (invalidate), else IM Hit
   * - ``IM_CX*``
     - IM Hit and XI Sent (demote the owner); for CEX on ``IM_CX_LC`` invalidate the owner and
       set LC; ``IO_READ`` needs no XI and answers IM Hit
     - IM Hit and XI Sent (invalidate the owner)

A Miss or RO Hit answer is final unless the snooper is the line's home (it may owe memory data)
or must invalidate (RO Hit on an exclusive request).

Combining
---------

The requester's own entry counts as one response (Local IM Hit or Miss). It is read in the
requester's broadcast pass, and conflict rule 2 keeps it from going stale before the combine.
The requester combines as follows, first rule first:

1. The set is inconsistent, and combines as ``ABORT``, when it holds two IM Hits (rank 1 or 2),
   an IM Hit beside Local IM Hit, Local IM Hit from another die, an MM Reject from a die that is
   not the home, or two responses from one die.
2. Any IM Reject makes the result IM Reject, else any MM Reject makes it MM Reject. This holds
   even when an IM Hit is present. The IM die then keeps its state, and the requester discards
   any data it already received.
3. A requester whose attempt was marked lost (conflict rule 3) combines as IM Reject.
4. Otherwise the result is the highest rank present.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - combined response
     - code
     - data source (dsrc, ddie)
   * - IM Hit and XI Sent, IM Hit
     - 0, 1
     - ``DSRC_IM_DIE`` (1), the IM die
   * - IM Reject, MM Reject
     - 2, 3
     - ``DSRC_NONE`` (0), reject
   * - RO Hit and XI Sent, RO Hit, Miss
     - 4, 5, 7
     - ``DSRC_MEMORY`` (3), the home die, unless the requester's own entry is Local IM Hit
   * - Local IM Hit
     - 6
     - ``DSRC_REQUESTER`` (2), the requester keeps its data and its CH
   * - ``ABORT``
     - 8
     - ``DSRC_NONE``, every die treats it as a reject

Whenever the requester's own entry is Local IM Hit, the data source is the requester
(``DSRC_REQUESTER``), whatever the code of the combined response. An exclusive upgrade of an
``IM_MC_RO_CH`` line that other dies answer with RO Hit and XI Sent therefore combines as RO Hit
and XI Sent with the requester as the source, and the requester keeps its changed data.

The combined response carries in its flags the FV of the request and the CH and LC flags of the
IM partial response.

Resulting states
----------------

After a non-reject combined response the dies end as in this table (requester core ``c``).
"IM Hit (XI)" stands for IM Hit and for IM Hit and XI Sent. "CH from IM" means CH when the IM
partial response had CH set.

.. list-table::
   :header-rows: 1
   :widths: 16 20 32 32

   * - command
     - combined
     - requester
     - other dies
   * - ``FC_READ_RO``
     - IM Hit (XI)
     - ``IM_MC_RO``, CH from IM, vector ``c``
     - IM die ``MC_RO`` (owner demoted), others unchanged
   * - ``FC_READ_RO``
     - RO Hit
     - ``MC_RO``, vector ``c``
     - unchanged
   * - ``FC_READ_RO``
     - Miss
     - ``IM_RO``, vector ``c``
     - unchanged
   * - ``FC_READ_CEX``
     - IM Hit (XI) with LC
     - ``IM_CX_CH``, vector ``c``, ``GRANT_EX``
     - IM die ``INV``
   * - ``FC_READ_CEX``
     - other
     - as ``FC_READ_RO``, ``GRANT_RO``
     - as ``FC_READ_RO``
   * - ``FC_PREFETCH``
     - any
     - as ``FC_READ_RO`` with vector 0, except that Miss gives ``IM_EX``; ``DONE``
     - as ``FC_READ_RO``
   * - ``FC_READ_EX``
     - any
     - ``IM_CX``, vector ``c``; CH from IM, or kept on Local IM Hit
     - other copies ``INV``
   * - ``FC_IO_READ``
     - any
     - not allocated
     - unchanged
   * - ``FC_IO_WRITE``
     - any
     - ``IOLOCK`` during the merge, then ``IM_EX_CH``
     - other copies ``INV``

A rejected or aborted request leaves the directories as they were, except that cores already
cross-interrogated stay invalidated or demoted. The requester gives up its hold on the line and
waits for the final responses of the rejected attempt, so that their credits come back to it. It
then waits ``LIMITS.BACKOFF`` cycles, makes a fresh directory pass and broadcasts again with the
next sequence number. A request rejected more than ``LIMITS.REJECT`` times completes with
``ERROR`` (core) or ``SLVERR`` (DMA) and is logged.

Home memory
-----------

When the combined response names memory, the home die reads the line and sends it with a data
tag. The home reads memory for another die's request once it receives the combined response.
When a core request's requester is itself the home, it starts the memory read with its
broadcast. It holds the data until the combined response names memory, and discards it when the
result is a reject or names another source. A DMA request whose requester is the home reads
memory only after its combined response names memory. When the home is not reachable (link
down) the fill is answered ``POISON`` and logged, except in the partition state, where the fatal
event stands for it.

The data that the home sends or fills must be newer than every cast-out of the line that reached
the home before it. A remote cast-out whose command reaches the home changes the home's reads of
the line as follows:

* The speculative read of a core request at the home, and the read of a snoop tracker for
  another die's request, are discarded when they were issued before the command arrived. The
  home reads the line again once the discarded data is back and the combined response has named
  memory.
* From the command on, no memory read of the line is issued until the line is in the posted
  write buffer (see `AXI master`_), so the second read returns the cast-out's data. This also
  holds for the read of a DMA request, which starts after its combine.
* A request of the home, or a snoop tracker, whose combined response names this die's memory
  makes the home write the cast-out to memory at once instead of holding it (see `Cast-out`_).
  An exclusive upgrade that keeps its own copy reads no memory and does not count.

The rule holds whatever the cast-out's sender answered to the request, including a Miss that
conflict rule 1 forbids it. It covers a command that reaches the home before a core request's
fill is ready (its combined response, both memory beats and its XI acknowledgments are in), or
before the last beat of a snoop tracker's memory read returns. A command that arrives later, or
after a DMA request's read was issued, meets a reader that has already used the older line, and
the outcome is then undefined. A sender that keeps conflict rule 1 never makes that case, because
the request that reads the line is then rejected. A DMA write cannot meet such a read, because a
DMA line operation waits for the trackers that hold its line.

Conflict rules
--------------

A snooper answers a snoop of line X from request R by the first rule that applies:

1. An active local tracker holds X as IM (a local operation, a victim after its miss has combined
   non-reject, a cast-out in flight, a DMA lock): IM Reject.
2. A local requester on X has issued a non-reject combined response and has not completed:
   IM Reject.
3. A local requester on X has broadcast but not yet combined. If its priority is above R's it
   answers IM Reject. Otherwise it answers from the directory state and marks its own attempt
   lost, so it will combine as a reject and retry.
4. This die is X's home and owes memory data for X after a combined response, or holds an
   incoming cast-out of X: MM Reject. A home snoop tracker counts as owing from its answer until
   it ends, because only the combined response tells it whether it does.
5. Otherwise it answers from the directory state.

Priority is the FV flag first, then the lower die id. Under rule 3 the local requester ranks by
the FV flag of its open broadcast. A requester holds X from its broadcast. A requester that has
every partial response it waits for (or whose ``TO_PRESP`` has expired) is about to combine, and
a snooper answers IM Reject for it, as under rule 2. The lost mark of rule 3 is therefore only
made while the combine still waits for an answer, and it always reaches that combine.
After a non-reject combined response it keeps rejecting until it has the final response of every
die that must act, the old master included, and has written its directory. A snooper that sourced
IM data keeps rejecting (rule 1) until it applies the combined response.

A miss protects its victim line against local requests from victim choice until its fill. Until
the miss has combined non-reject, a snoop of the victim line is answered from the directory
state, and the miss chooses another victim before its fill if the snoop took the line. From the
non-reject combine on, rule 1 applies to the victim.

Fairness
--------

A slice lets one of its rejected requests at a time rebroadcast with FV set. A request joins the
slice's order of rejected requests at its first reject, and the oldest one holds the FV token. It
broadcasts with FV from then on, and keeps the token, through further rejects, until its request
completes or fails at the reject limit. The other rejected requests wait past their backoff until
they take the token in turn. A first attempt carries no FV.

Each slice keeps one FV entry per other die, holding the line and the requester tag. An entry is
set, or replaced, when an FV broadcast from that die is snooped, and its timer starts again with
each such broadcast. It is cleared by a non-reject combined response of that requester tag, by a
NOTICE copy of that tag whatever its code, or after ``TO_FV`` cycles. The
expiry is logged as requester code 7 with the line address, and the syndrome names the link and
the die of the entry. A reject combined response leaves the entry valid, since the request will
rebroadcast with FV. A request whose FV attempt was rejected and that a later pass completes on
its own entry sends no NOTICE, so the other dies' entries expire under ``TO_FV`` (requester code 7).

While any entry is valid, or a request of the slice holds the FV token, the slice admits no new
core request to its trackers. Admitted requests continue. A tracker whose line matches a valid
entry does not broadcast, neither its first attempt nor a retry, until the entry clears, unless it
holds the token and its die id is lower than the entry's. An attempt held this way after its
directory pass gives up its hold on the line and makes a fresh directory pass once it may go, as
after a reject, but it is not counted as a reject.

The reject limit event (requester code 6) carries the line address, and its syndrome names the
lowest link that answered IM Reject or MM Reject and the die on it. An attempt that combined as a
reject for another reason (lost under conflict rule 3 at this die) names link 3 and this die.

No request on a line contended by 64 requesters is rejected more than 8 times. The bound relies
on ``LIMITS.BACKOFF`` being longer than the operation behind a reject, from the winner's combined
response to its fill. Without that, a loser can come back before the winner has filled, and the
protocol model finds an unfair schedule that passes the bound. The contention measurement sets
``LIMITS.BACKOFF`` to 200, which covers a winner served from a remote home's memory (two link
crossings, 120 cycles of memory and the fill). An FV entry that
expires while its request is still out only weakens fairness, so the bound is counted with
``TO_FV`` longer than the FV request takes.

Cast-out
--------

A CH line that leaves the cache goes to its home. A clean line leaves silently. A locally homed
line goes to the posted write buffer in front of the AXI master. A line homed on another die is
sent to the home as ``R1_CO`` followed by a data tag (code 1) and the data message. The cast-out
command takes one snoop credit at the home, and the home's answer returns it. The sender keeps
the line protected (rule 1) until the home answers with a final response, and keeps rejecting
snoops of the line until it gets an install or memory answer.

A cast-out with no answer from the home within ``TO_FRESP`` of its send is sent again with the
next sequence number, as command, data tag and line, and takes a new credit. The expiry is logged
as requester code 10 with the line address, and the line stays protected. An answer to the
earlier send is then a stray, and its credit stays owed until the lost-credit check or link init
restores it.

The home may already have installed the line from an earlier send, after a resend on
``TO_FRESP`` or after link init, and may have changed it since. A cast-out whose install pass
finds the home's own copy in an IM state is therefore such a copy. The home answers
``FR_CO_INSTALL`` and drops it without writing the line. A command from the same sender
tracker for a line whose earlier copy the home still holds in a buffer is a later send of that
cast-out. The home drops the earlier copy without an answer, since the sender would discard that
answer as a stray, and takes the new one. Any other second copy is taken like the first.

Every send after the first, whether after ``TO_FRESP``, after ``FR_CO_REJECT`` or after link
init, counts toward ``LIMITS.REJECT``. A cast-out that would be sent once more past the limit is
given up instead: the sender logs requester code 11 with the line address, drops the line and
takes the link down as an unplanned loss, without the held re-init that follows lost snoop
credits. Both dies therefore enter the fabric partition state, and a fill of the line from the home's memory is
answered ``POISON`` until software clears the state.

A cast-out whose home link is down while its enable bit is set (a per-link reset, or a loss that
link init has not yet mended) is sent again only after link init, and its ``TO_FRESP`` timer
keeps running meanwhile. A re-init after lost snoop credits is not such a loss, and a cast-out waits for it as
requests do. Every expiry in that wait is logged as requester code 10 and counts toward
``LIMITS.REJECT`` as a send would. If the link comes up first, the cast-out is sent again with
the count it has reached. If the link stays down, the cast-out is given up at the expiry that
reaches the limit: the sender logs requester code 11 with the line address, drops the line and
frees its tracker. The link is already down and the die already in the fabric partition state,
so the give-up takes nothing further down. A snooper's poisoned write-back (below) ends the same
way.

A cast-out whose home has its link enable cleared (a planned removal of that die) has no link
init to wait for. It is given up at once, whether it waits to be sent, waits for its backoff or
waits for the home's answer: the sender logs requester code 12 with the line address, drops the
line and frees its tracker, and the link is left as it is. This matches a request whose home is
unreachable, whose fill is answered ``POISON``. Software flushes changed lines before a planned
removal, so only a line changed after the flush, or a snooper's poisoned write-back, is dropped.

The home takes the command into one of four cast-out buffers of the line's slice. The data tag
may arrive before the command, since the regions are not ordered, but the data message always
follows the command on region 1. The link pairs the data message with its tag as for any data
message (see `Identity and snoop credits`_), and the home takes it into the buffer of the command
with the same link, rtag and sequence number. From the command on, the home MM-rejects snoops of
the line (rule 4).
A core request of the home for the line waits from the command until the home's answer. A miss
in that time would start its memory read with its lookup, ahead of a cast-out still on its way
to memory, and the sender, once answered, no longer rejects the miss's broadcast.

While one of the home's own requests on the line has broadcast and is neither rejected nor completed, or one of its
snoop trackers holds the line (a snoop of the line that it has answered is not yet combined or
not yet finished), the home holds the line without installing or writing it. It then makes one
install pass through the slice pipeline. The pass finds the home's own copy, or else an ``INV``
way that no tracker has chosen as a victim. It writes the directory entry and both beats of the
line, and it never evicts a line, so an install starts no cast-out of its own. The home answers:

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - answer
     - code
     - home action
   * - ``FR_CO_INSTALL``
     - 1
     - installed ``IM_MC_RO_CH`` in its own cache, in the way of a copy it holds (keeping that
       copy's core vector) or in an ``INV`` way
   * - ``FR_CO_MEMORY``
     - 2
     - no copy and no ``INV`` way (a full home set), or a holder that reads the home's memory for
       the line: the line is handed to the home's cast-out path and written to memory, and the
       answer is sent once that path holds the line
   * - ``FR_CO_REJECT``
     - 3
     - every cast-out buffer was taken when the command arrived, or a local tracker of the home
       held the line at the install pass; data discarded, the sender retries after
       ``LIMITS.BACKOFF`` cycles

The home does not wait for a holder that will read its memory for the line. Such a holder is a
request of the home other than an upgrade that keeps its copy, or a snoop tracker, whose combined
response names this die's memory. The home then hands the line to its cast-out path at once,
without an install pass, and answers ``FR_CO_MEMORY``. The holder's read returns the cast-out's
data (see `Home memory`_).

Once handed to the cast-out path, the line is protected and written like a locally homed victim,
and memory reads of it take the buffered data (see `AXI master`_). Poison travels with the line.
A cast-out whose data tag has poison set is installed poisoned, or written with ``WUSER`` = 1.

A snooper that gives up after IM data of a changed line (see `Time-outs`_), or a DMA write that gives up a line it
took over the fabric (see `AXI slave`_), sends its poisoned copy of a line homed on another die
as a write-back cast-out. The command has flag bit 0 set and its data tag has poison set. It is
sent, resent, answered and given up like any other cast-out, and the sender protects the line
until the answer. The die that took the line from that snooper may be master of it, so the home
never installs a write-back. Its install pass answers as follows:

* a local tracker holds the line, or it is ``IOLOCK``: ``FR_CO_REJECT``, as for any cast-out;
* the home holds the line in an IM state: ``FR_CO_INSTALL``, and the write-back is dropped,
  because that copy is newer;
* otherwise: ``FR_CO_MEMORY``, and the line is written to memory with ``WUSER`` = 1, whether or
  not the home holds a read-only copy.

The four buffers hold lines, and a command that finds every buffer taken is refused at once.
Its answer waits in a queue with room for 48 refusals. Each other die can have at most 16
cast-outs outstanding toward one home slice, one per cast-out tracker of that slice, so every
cast-out command is taken when it arrives and region 1 never waits for the home.

When a link goes down, the home frees every buffer of that link whose install pass has not been
issued and discards the data tags and refusals queued for that link. A buffer whose install pass
or memory hand-off has started finishes it and sends no answer. The sender keeps the line
protected and sends it again after link init.

Time-outs
---------

Every wait has a timer, set in cycles by a register. A timer may count in quarters of its value,
so it expires between three quarters of the value and the value. The reset values keep the
order below with each value under three quarters of the next, and software must keep it too.
Then a snooper gives up before the requester does, and a requester does not give up on data that a
slow but legal core or memory is still producing:

* ``TO_XI`` < ``TO_SNP`` < ``TO_FRESP``
* ``TO_PRESP`` < ``TO_SNP``
* ``TO_CRESP`` x ``LIMITS.QUERY`` <= ``TO_SNP``
* ``TO_MEM`` < ``TO_FRESP``
* ``TO_PRESP`` < ``TO_LINK.STALL``

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - timer
     - waits for
     - on expiry
   * - ``TO_XI``
     - all acknowledgments of an XI job, from its start
     - every core that has not acknowledged is fenced and logged, its copy treated as gone
   * - ``TO_PRESP``
     - all partial responses, from the broadcast
     - ``ABORT``, also sent to every die that has not answered; reissue with the next sequence
       number
   * - ``TO_FRESP``
     - data after a non-reject combine
     - memory source: reissue; IM source: the fill is made poisoned, so the core is answered
       ``POISON`` and the line is installed poisoned; an upgrade keeps its own copy and completes
   * - ``TO_FRESP``
     - all final responses
     - combined response resent, at most twice, then complete and log; the credit waits for the
       final response or link init
   * - ``TO_FRESP``
     - the home's answer to a cast-out, from its send; its link, while the link is down with its
       enable set
     - cast-out sent again with the next sequence number, and logged; an expiry while the link is
       down counts as a send (see `Cast-out`_)
   * - ``TO_CRESP``
     - the combined response, at a snooper, from its partial response or its last query
     - ``R2_QUERY`` sent, at most ``LIMITS.QUERY`` times; one more expiry after the last query
       gives up as ``TO_SNP`` does
   * - ``TO_SNP``
     - the combined response, at a snooper, from its partial response; time spent on the
       tracker's own XIs and bank read counts
     - the snooper gives up (below)
   * - ``TO_MEM``
     - an AXI read or write response
     - read: fill poisoned; write: logged (home code 10), the write still outstanding
   * - ``TO_FV``
     - clearing of an FV entry
     - entry cleared, logged
   * - ``TO_LINK``
     - a link ack
     - oldest unacknowledged message resent
   * - ``TO_LINK.STALL``
     - a slice taking a link delivery, from the cycle it is offered
     - link down with cause 5, fatal event, held down until software restarts the link

The requester handles its own waits as follows:

* A set that is still missing answers when ``TO_PRESP`` expires combines as ``ABORT``. The dies
  that did not answer get the ``ABORT`` as well. A snooper that tracks the snoop applies it, and
  one that does not answers with a final response again, so the credit comes back either way.
  A snooper that does not track the snoop also remembers the broadcast, and ends the snoop if it
  is still queued or in its pass (see `Aborted snoops`_).
* A target whose link goes down before it answers counts as missing at once, and the set
  combines as ``ABORT`` without waiting for ``TO_PRESP``. Later broadcasts go only to live dies.
  Combined responses owed to that die are dropped, a final response it owes is given up at the
  next ``TO_FRESP`` expiry without resends, and its credits come back at link init.
* An IM source whose data times out has already given the line up when it applied the
  combined response, so a reissue could read stale memory. The requester therefore installs
  the line poisoned. A memory source still holds the line, so the request is reissued.
* A partial response that arrives after its set has combined is discarded and logged. If it
  has FINAL set and the combined response is still waiting for that die's final response, it
  stands for that final response and returns the credit. One that arrives in the cycle in which
  its set combines counts as arriving after it.
* Every reissue (after ``TO_PRESP``, an inconsistent set or a data time-out) counts toward
  ``LIMITS.REJECT`` like a reject, and past the limit the request completes with ``ERROR``.
* A time-out is logged when it expires. A requester offers at most one event per cycle to the
  log. An event that meets another of its own kind still waiting for the log, or a second event of
  one kind in one cycle (strays on two links, say), is not offered to the log but is counted as
  one the log did not keep (`Error log, interrupts and counters`_).

A snooper that gives up does so in a state that is safe whatever the requester decided:

* If it sent IM data, it invalidates its copy and logs. When its answer carried CH (the line
  was changed, or held ``IM_CX*``, whose owner may have stored), it also writes a CH copy to
  memory marked poisoned. A clean line needs no write-back, because memory holds its data. It
  never returns to its old state. Cores of its die that still hold the line (a read
  request left them their copies, or the owner was only demoted) are sent an invalidating XI
  first, and the copy is invalidated once they have acknowledged, because an invalid line must
  not stay in a core. The poisoned copy goes to a cast-out tracker of the slice, which writes a
  line homed on this die to memory as a changed victim, and sends a line homed on another die to
  its home as a write-back cast-out (see `Cast-out`_).
* If it answered RO Hit, or RO Hit and XI Sent, to an exclusive request, it collects its XI
  acknowledgments and invalidates its copy before it releases. The requester does not wait for
  a plain RO Hit die before an exclusive grant, so this case needs the same care.
* Otherwise (its answer leaves the line readable) it releases with its state unchanged.

A snooper that gives up while its XIs, its bank read or its data message are still under way
finishes them first, and then acts as above. It sends no final response, so the credit stays
owed until a late combined response is answered or the link is initialised. Each give-up is
logged once, when the timer expires, with the line address (offset 0). A discarded or repeated
combined response is logged with address 0.

A query carries the region-2 fields of the snoop it asks about (rtag, seq, adr, src) with code 0.
The requester answers it by sending the combined response to that die again, when the broadcast
it names has combined and still waits for that die's final response. The resend starts the
``TO_FRESP`` wait of the request again and is not one of its two resends. A query for a broadcast
that has not combined yet is dropped without a log, since its combined response is still to come.

A snooper that gets a combined response for a snoop it no longer tracks answers with a final
response again, without changing state. An ``ABORT`` answered this way also ends the snoop if it has
not been answered yet (see `Aborted snoops`_). A combined response that repeats one
a snoop tracker already holds, or whose tag and sequence number match a snoop tracker but whose
line bits do not, is discarded without an answer, because that tracker sends its own final
response. Each of these is logged. Any other query (its tracker has moved on, its sequence number
or line bits do not match, or its die owes no final response) is a query for a request that the
requester no longer tracks. It is discarded and logged as snooper code 4 with address 0. When a
resent combined response crosses a slow first copy, the snooper treats the second as a repeat under
the rules above.

When a link goes down, the snooper drops that die's queued snoops and the region-2 messages
still queued for it. Snoop trackers of that die send nothing more on the link, even after it
comes back up, skip their data messages, and give up by ``TO_SNP``.

Every core request that the ingress has taken is answered within the answer bound below, counted
in cycles in which ``CTRL.ENABLE`` is 1. Software can rely on it while the time-outs keep the
order above and none of ``TO_XI``, ``TO_MEM``, ``TO_PRESP``, ``TO_FRESP``, ``TO_LINK`` and
``TO_FV`` is 0. The bound is built in three steps, with ``TO_LINK`` meaning its ack time-out:

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - term
     - cycles
     - what it covers
   * - attempt
     - ``TO_FV`` + ``TO_XI`` + ``TO_PRESP`` + 4 x ``TO_FRESP`` + 4 x ``TO_LINK`` +
       ``LIMITS.BACKOFF``
     - one broadcast of the request and what it waits for
   * - request
     - (``LIMITS.REJECT`` + 1) x (attempt + ``TO_FRESP`` + ``LIMITS.BACKOFF``)
     - every attempt, and a cast-out of its line ahead of them
   * - answer bound
     - (``LFC_TRK`` + ``IO_TRK``) x request
     - the requests ahead of it in its slice

The terms come from the rules above:

* An attempt waits for an FV entry of its line, its XIs, the partial responses, and its data
  within one ``TO_FRESP``, which by the order covers ``TO_MEM`` and a snooper's ``TO_SNP``. The
  final responses of an exclusive grant or a rejected attempt take up to three ``TO_FRESP``
  waits, one for each send of the combined response. A re-init after lost snoop credits holds
  the broadcast for up to four ack time-outs, and a reject adds its backoff.
* A request makes at most ``LIMITS.REJECT`` + 1 attempts. Before them it may wait for a cast-out
  of its line, which ends at the latest with its send or expiry number ``LIMITS.REJECT`` + 1,
  each within ``TO_FRESP`` or a refusal and its backoff. This is the longest single wait that a
  core sees: a cast-out whose home link is held in reset with its enable set holds its line for
  (``LIMITS.REJECT`` + 1) x ``TO_FRESP`` cycles (266,240 at the reset values).
* A request may wait for a tracker of its slice, and then on its line behind the core and DMA
  requests that hold it, each of which ends within its own request term. The bound allows one
  for every core-request and I/O tracker of the slice.

At the reset values, with 48 core-request and 8 I/O trackers, the answer bound is 97,027,840
cycles. It does not cover waits that these rules leave open: a miss to a set with no usable way,
a core that holds ``core_rsp_ready`` low, and a timer at 0.

Aborted snoops
~~~~~~~~~~~~~~

A snooper that answers an ``ABORT`` for a snoop it does not track has sent the one final response
of that broadcast, whatever the cycle in which it takes the ``ABORT``. The snoop then sends nothing
more for the broadcast and takes no snoop tracker, and the line stays at this die as it was until
the retry, which is answered from the line's state like any snoop. No other combined response can
reach a snooper ahead of its partial response, because a set combines otherwise only once that
response is in it. Where the snoop is in the cycle of the ``ABORT`` decides how:

* A snoop still in the snoop queue is dropped when it reaches the head, by the entry below.
* A snoop taken from the queue in the cycle of the ``ABORT`` or earlier, whose pass result comes
  in the cycle of the ``ABORT`` or later, is ended at its pass result. It is matched by link,
  requester tag and sequence number. It sends no partial response, sends no XI and marks no local
  request lost under conflict rule 3. The pass only reads the directory, so nothing is undone.
* A snoop answered with FINAL set in an earlier cycle needs nothing more.

A snoop whose pass result took a snoop tracker in an earlier cycle is tracked, and its tracker
applies the ``ABORT`` as a reject and sends the one final response. Its XIs may have been sent
already, and the cores' copies then stay invalidated while the line and its data stay in this
die's L2.

For the queue, the snooper remembers the broadcast of such an ``ABORT`` by link, requester tag and
sequence number. It keeps one entry per link and requester tag, and a later ``ABORT`` of that tag
replaces the entry. When a snoop of that link and tag is taken from the snoop queue in a later
cycle, the entry decides:

* If the snoop's sequence number is the remembered one, the snoop is dropped and the entry is
  cleared.
* If it is one of the 127 sequence numbers before the remembered one, the snoop is dropped and
  the entry is kept.
* Otherwise the entry is cleared and the snoop is served as usual.

A dropped snoop makes no pipeline pass and logs nothing. The entries of a link are also cleared
when the link goes down.

Each link's snoops leave its queue in arrival order, and a die sends its broadcasts on region 1 in
order, so the aborted broadcast is either queued already, in its pass, or arrives ahead of every
newer broadcast of its tag. It is therefore never missed, and a newer broadcast is never dropped.
When a request is aborted twice before its first snoop leaves the queue here, the entry holds the
second attempt, and the first is dropped because its sequence number is older, with the entry
kept for the second. A snoop of a tag that this die has not answered and that is older than an
aborted attempt was itself aborted, since its set could not combine without this die. No entry
survives a later broadcast of its tag, so a match after the 8-bit sequence number wraps cannot
occur.

Protocol model results
----------------------

The fabric protocol and the slice pipeline were model-checked (``make model``) before the fabric
RTL was written. The fabric model holds one line on two dies without a request limit, and on
three dies with three fetches, one store and one victim. The pipeline model holds one slice with
two sets in one bank. What the models leave out is listed in the document "Protocol models",
section "Size and what the models leave out". With each rule below put back as first written,
the model reports a violation, except where the table says the case was reasoned.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - case
     - what the model showed with the first rule
     - rule in this document
   * - IM Hit beside IM Reject
     - at three dies, C combined H's IM Hit over A's IM Reject, and A later read memory: two
       masters and a stale read
     - `Combining`_, rule 2
   * - cast-out past an answered snoop
     - the home installed a cast-out during its own broadcast, combined its stale Miss, and
       filled from old memory over the installed line
     - `Cast-out`_
   * - snooper time-out after RO Hit
     - the snooper kept ``MC_RO`` and its core copy while the requester granted exclusive
     - `Time-outs`_
   * - victims chosen crosswise
     - not shown, since the fabric model holds one line (reasoned)
     - `Conflict rules`_, last paragraph
   * - list tail completes
     - a new request linked behind a tracker that completed between its P1 compare and its P4,
       and hung
     - internal to the slice (see the Benson-L2 microarchitecture, section "Trackers and linked
       lists")
   * - data bank conflict
     - a fill to one set and a pass to another set of the same data bank used the bank in one
       cycle
     - internal to the slice (section "Pipeline" of the same document)

The model writer had to decide these points, and this document follows them: a rejected request
collects the final responses of its attempt before it passes again, the reject bound relies on
the backoff, a core sends no new store after accepting an XI for the line and applies no grant
while an earlier XI is unacknowledged, the combined response goes to dies with a snoop tracker
(and with NOTICE to the others for an FV request), the home takes a snoop tracker for every
snoop it answers while not IM, and the requester's own entry is read in its broadcast pass.

AXI master
==========

The AXI master reads and writes whole lines of the memory homed on this die. Every transfer is a
burst of two 256-bit beats: ``AxLEN`` = 1, ``AxSIZE`` = 5, ``AxBURST`` = INCR, line-aligned
address, beat 0 holding bytes 0 to 31. Writes have all ``WSTRB`` bits set. ``WUSER`` is 1 on both
beats of a poisoned line, and ``RUSER`` = 1 on either beat poisons the fill.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ID bits
     - meaning
   * - ``ARID[7:6]``
     - slice of the line
   * - ``ARID[5:0]``
     - reader: core-request tracker 0 to 47, I/O tracker 48 to 55, snoop tracker modulo 8 plus 56
   * - ``AWID[7:6]``
     - 0
   * - ``AWID[5:0]``
     - posted write buffer entry, 0 to 47

The memory may return different IDs in any order, and returns one ID in order. The block keeps
these rules toward memory:

* It issues at most one write per line at a time, and issues no read of a line while a write of
  it is in the posted write buffer or outstanding. Such a read takes the buffered data.
* A read of a line that a cast-out tracker of the slice holds, or that a remote cast-out held at
  the home holds, waits until the posted write buffer has taken the line. This wait holds every
  memory read of the slice behind it.
* A cast-out frees its tracker when the posted write buffer (48 lines) takes the line. The write
  is visible to later reads from then on.
* ``SLVERR`` or ``DECERR`` on a read, or ``TO_MEM`` expiry, poisons the fill and is logged.
  A read that timed out keeps its ID until the late response arrives, which is discarded.
* A read still unanswered after a second ``TO_MEM`` is logged (home code 3), and its ID stays
  blocked, with no further timer, until the late response has arrived. That response is
  discarded and logged with home code 4 when its last beat arrives, and the ID is free from the
  next cycle. Freeing the ID earlier would let the late beats complete a later read with the
  same ID. A memory that never answers keeps the ID, and the tracker that owns it, blocked until
  reset.
* From the first ``TO_MEM`` expiry of a read until its ID is free, the tracker that owns the ID
  is given no new work: a core-request tracker takes no new request, an I/O tracker no new DMA
  line operation, and the snoop trackers that share the ID (numbers n and n + 8) no new snoop. A
  snoop tracker on that ID that already needs a memory read waits for the ID or for its own
  ``TO_SNP``. No other memory read of the slice waits behind a blocked ID.
* A write whose response has not arrived ``TO_MEM`` after its AW handshake is logged once
  (home code 10), as a read is, between three quarters of ``TO_MEM`` and the whole of it. The
  write stays outstanding: its buffer entry keeps the line, reads of the line take the buffered
  data, and no newer write of the line is issued. A response that arrives after the expiry is
  handled as one that came in time (``OKAY`` frees the entry, an error as below) and logs nothing
  more for the expiry. A memory that never answers a write keeps its buffer entry until reset.
* The block may hold ``m_axi_rready`` and ``m_axi_bready`` low.

A write that memory refuses must not leave the old data readable as good. We handle it as
follows:

* A write answered ``SLVERR`` or ``DECERR`` is logged (home code 5) and sent once more, with the
  same ``AWID`` and data, while it is still the newest copy of its line. Reads of the line take
  the buffered data meanwhile. A copy that a newer write of the line has replaced is not sent
  again, because the newer write will overwrite it.
* When the second attempt is refused as well, the buffer entry is freed, the line is entered in
  the poison list and the event is logged with home code 8. The list holds 8 lines. From the
  cycle after the entry is freed, a memory read of a listed line is returned to the slice
  poisoned, as if ``RUSER`` were 1.
* A write of a listed line that memory answers ``OKAY`` takes the line off the list. While such
  a write is in the posted write buffer, reads take its data.
* When the list is full, the line is not entered, its old memory data can be read as good, and
  the event is logged with home code 9, which is fatal.
* Reset empties the poison list together with the posted write buffer.

AXI slave
=========

Each AXI slave port takes coherent DMA. It holds up to 8 read and 8 write bursts in flight,
counted from address acceptance to the last R beat or the B response. ``s_axi_wready`` is
asserted only for a burst whose address has been accepted. Bursts must be INCR with
``AxSIZE`` = 5, start on a line (64-byte aligned), have an even number of beats (2 to 256) and
stay inside one 4 KB page, so that they cover whole lines. Partial writes are made with ``WSTRB``. The slave splits a burst into
line operations, one per line. ``RUSER`` is 1 on the beats of a poisoned line.
The two slave ports of the UP build each keep these limits and orders, with no order between
them.

* A DMA read takes the newest data (the local copy, a remote IM die, or memory), allocates
  nothing and sends no XI. A line operation is atomic, so both beats of one line come from one
  version.
* A DMA write takes the line exclusive, holds it ``IOLOCK`` while it merges the bytes whose
  ``WSTRB`` bit is set, and leaves it ``IM_EX_CH``. Local cores holding the line are invalidated
  first. While no link is live, a write of all 64 bytes of a line that misses is written to
  memory without allocating. A partial write that misses allocates the line and reads the other
  bytes from memory. With a live link every write that misses broadcasts
  ``FC_IO_WRITE`` (also a write with strobe holes whose lookup finds no way in the set), takes the line with the data its combined response names, merges, and
  allocates the line, whatever its home. A write of a line held here as ``MC_RO``,
  ``IM_MC_RO`` or ``IM_MC_RO_CH`` also broadcasts ``FC_IO_WRITE``. After a non-reject combine
  the other dies have invalidated their copies, and the write then takes the local copy as it
  takes an exclusive one (local cores invalidated under ``IOLOCK``, merge, ``IM_EX_CH``), because
  the local data is current in each of these states. In ``IM_MC_RO*`` the requester's own entry
  is Local IM Hit. While no link is live such a write fails its line. A line operation with no
  strobe set is skipped. A write that sets all 64 bytes of a poisoned line clears the poison. A partial write into a poisoned line is merged, the line stays
  poisoned and the burst is answered ``SLVERR``.
* R data of one ARID returns in acceptance order. Bursts of different ARIDs may complete in any
  order, and their beats are not interleaved.
* B responses of one AWID return in acceptance order, each after all lines of its burst are
  visible, so a later read from any agent sees it. Writes of one AWID take effect in acceptance
  order. A line of a write burst is sent to its slice only when every line of the earlier bursts
  of its AWID is visible, whichever slices hold them.
* The write data of a burst is held in the port until its last beat has arrived, and only then
  are its lines sent to the slices, in burst order. The port holds 64 lines of write data, which
  is the largest legal burst.
* A line operation whose pass finds the line held by another tracker (a core request, a snoop, a
  cast-out, a miss that chose the line as its victim, or a line delete) waits 16 cycles and passes
  again, until it finds the line free. From that first meeting on, the operation holds the start
  of the line. A core request's lookup of the line waits, and a new snoop of the line is answered
  IM Reject, as for a line under ``IOLOCK``. Stores of the line's exclusive owner are still
  performed, and trackers that already act on the line carry on to their end (a core request
  that has sent XIs, missed or combined on the fabric, a snoop tracker, a cast-out). The
  operation therefore waits only for those trackers, each within its own bounds (a core request
  within its reject limit and time-outs), and never fails for waiting. A miss in the same set may
  still choose the line as its victim meanwhile, and the operation then also waits for that fill
  and the cast-out. The line has then left the cache, so this happens at most once.
  A snoop holds the line here only when its tracker acts on this die's copy (an IM or RO Hit
  answer with XIs, data or an invalidation to apply). A snoop tracker of the home that answered
  Miss or a plain RO Hit only owes memory data, holds no copy, and is not met by line operations
  or core requests. They go on, and meet the snooping request through the conflict rules on the
  fabric.
* A write that has taken the line over the fabric is not failed by meetings, because the other
  dies have already given up their copies. It passes again every 16 cycles until it has installed
  the line. A lookup of such a write that finds no way for the line (every way of the set
  deleted, reserved, locked or chosen by another miss) also passes again 16 cycles later. These
  lookups count toward ``LIMITS.REJECT`` as rejects do, on a count of their own, so the lookup
  that finds no way for the (``LIMITS.REJECT`` + 1)-th time gives the line up, as a request
  rejected more than ``LIMITS.REJECT`` times fails. A line homed on this die is then written to
  memory with its merged data, reading memory first for the bytes its strobes leave out when its
  combined response named memory, and the write is answered ``OKAY`` once memory has taken it
  (``SLVERR`` if the merged line is poisoned). For a line homed on another die the write's data is
  dropped, the line is answered as failed (below), and a poisoned copy of the line goes to its
  home as after a snooper's give-up (see `Time-outs`_), so the home's memory never keeps its
  older value unpoisoned. The line stays protected until its memory write is answered or the
  copy has left for the home. A line operation that needs the fabric gives up its start hold when it broadcasts, and
  is then rejected and retried as a core request is. At the reject limit its line fails as in the
  error table below.

Every burst is checked against the legal range and the DMA buffer window when it is accepted.
A burst whose lines all lie in the window is a window burst. A burst whose lines all lie in
``[ADDR_LO, ADDR_HI)`` and none in the window goes to the coherent space. Any other burst, one
that leaves the legal range or reaches across an edge of the window, is answered ``DECERR``
and reaches no line. A burst of the wrong shape is answered as such and is not range-checked.
Each line of a window burst is sent to the slice that holds its window line ``n`` (defined
below) as an I/O job with ``io_job_win`` set and ``n`` in its line field.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - DMA error
     - answer
   * - burst not INCR, size not 5, address not line-aligned, odd beat count, or crossing a
       4 KB boundary
     - ``SLVERR`` on each beat (read) or on B (write), no access, logged as I/O code 1 (read) or 2
       (write)
   * - write burst whose ``WLAST`` is not on beat ``AWLEN`` (early or missing)
     - ``SLVERR`` on B once its ``AWLEN`` + 1 beats are in, logged as I/O code 2, no line of the
       burst changed
   * - burst outside the legal range and the window, or across an edge of the window
     - ``DECERR`` on each beat (read) or on B (write), no access, logged as I/O code 4
   * - poisoned line read
     - ``RRESP`` = ``SLVERR`` and ``RUSER`` = 1 on its beats, logged as I/O code 5
   * - line failed by the reject limit, a memory error, a partial write into a poisoned line, a
       window entry that is not ``RSV``, a write of a multicopy line while no link is live, a
       read or write that misses a line homed on another die while no link is live (no access to
       this die's memory), or a write of a line homed on another die given up after its lookups
       found no way for the line
     - ``SLVERR`` on its beats with ``RUSER`` = 1 (read) or on B (write), logged as I/O code 5;
       the reject limit is logged first by the requester (code 6)

``AWLEN`` bounds a write burst, as AXI4 allows the slave to assume. The burst is ``AWLEN`` + 1
beats, whatever ``WLAST`` says, and a ``WLAST`` on any other beat, or none on beat ``AWLEN``,
fails the burst. Because the port sends no line before the last beat is in, no line of a failed
burst changes. The event is logged once per burst, when the first wrong beat is taken. A burst
that was already refused at acceptance logs no second event.

A master that really ends a burst at an early ``WLAST`` is out of step with the port from then
on. The port takes the next burst's beats as the rest of the short one, every later burst sees
its ``WLAST`` on a wrong beat and is answered ``SLVERR`` with no line changed, and the last burst
waits for beats that never come. Extra beats after a missing ``WLAST`` are taken as the next
burst's data in the same way.

I/O events carry the start address of the burst and, in the syndrome, its ``AxID`` and
``AxLEN``. Codes 1, 2 and 4 are logged when the burst is accepted (code 2 for a wrong ``WLAST``
when the beat is taken). Code 5 is logged once per burst with at least one failed or poisoned
line, when its last R beat leaves the reorder buffer or its B is taken. A burst that fails more
than one way logs the first.

The DMA buffer window is a non-coherent buffer in the ways named by ``RSV_WAYS``, reached only by
DMA. It covers ``RSV_SIZE`` lines from line ``RSV_BASE``, and the size must not exceed the
reserved ways (``SLICES`` x ``SETS`` lines per way). Window line ``n``, counted from the base, is
held in slice ``n[1:0]``, set ``n[13:2]`` (at full size) and the ``n[17:14]``-th reserved way,
counted from way 0. Window accesses take no part in coherence. They are served from the array
alone, never reach memory and never meet another tracker. A line of the window that has not
been written since reset reads as undefined data and may be answered ``SLVERR``. ``RSV_BASE``
and ``RSV_SIZE`` may change only while the block is disabled. A burst accepted in the first two
cycles after a write to one of them may still be placed by the earlier values. ``RSV_WAYS`` may change under
traffic, and the slices then flush the ways it adds (see `Reserved ways`_). A window access whose
entry is not ``RSV`` (deleted, or not yet reached by the walk) is not performed and is answered
``SLVERR``.

Registers
=========

The APB4 port is 32 bits wide with a 12-bit byte address, and answers each access with no wait
state. The one exception follows reset: ``PREADY`` rises at the third rising edge of ``clk`` after
``rst_n`` rises, because the reset is released through a two-stage synchronizer, so an access in
those cycles waits. ``PSTRB`` selects the bytes written and ``PPROT`` is ignored. An access to an undefined
address is answered ``PSLVERR``, and a read of one returns 0. Writes to read-only registers and
fields are ignored. Bits not listed read 0, and writes to them are ignored. The register headers (``include/bl2_regs.h`` for
software, ``rtl/include/bl2_regs.vh`` for the RTL) hold the same offsets, fields and reset
values.

Every register is a 32-bit word at one of the offsets listed below. An address whose
``PADDR[1:0]`` is not 0 is undefined, even inside a register word, so software writes single
bytes with ``PSTRB`` at the word offset.

Configuration
-------------

The block leaves reset disabled. Registers marked "disabled" can be written only while
``CTRL.ENABLE`` is 0. A write to one of them while it is 1 is answered ``PSLVERR`` and ignored.
While ``CTRL.ENABLE`` is 0 no new core request or DMA line operation is admitted.
The ingress still answers illegal requests with ``ERROR``.
Requests wait in the ingress queues and their credits are not returned. Snoops from other dies
are still answered. Software may program the block during the init sweep.

Addresses in ``ADDR_*`` and ``RSV_*`` are line addresses (``PA[47:6]``), with bits [31:0] in the
``_L`` register and the bits above in the ``_H`` register. Limits and sizes reach 2^42, so their
``_H`` field is 11 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 14 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x424C3200
     - identity
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] INIT_DONE, [1] ENABLE, [2] PARTITION, [3] DEL_BUSY, [4+l] link ``l`` up, [9:8]
       ``die_id``, [10] DEL_DONE, [11] RSV_BUSY
   * - 0x00C
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE; [1] PART_CLR, write 1 to leave the fabric partition state, reads 0
   * - 0x010
     - ``HOME``
     - RW disabled
     - 0x0000001E
     - [5:0] home shift ``s``; [15:8] home map, die of entry ``i`` in bits ``[9+2i:8+2i]``
   * - 0x014, 0x018
     - ``ADDR_LO_L``, ``ADDR_LO_H``
     - RW disabled
     - 0
     - lowest legal line address
   * - 0x01C, 0x020
     - ``ADDR_HI_L``, ``ADDR_HI_H``
     - RW disabled
     - 2^42
     - first line address above the legal range (the reset value is the whole space)
   * - 0x024, 0x028
     - ``RSV_BASE_L``, ``RSV_BASE_H``
     - RW disabled
     - 0
     - first line of the DMA buffer window
   * - 0x02C, 0x030
     - ``RSV_SIZE_L``, ``RSV_SIZE_H``
     - RW disabled
     - 0
     - lines in the window, 0 for none
   * - 0x034
     - ``RSV_WAYS``
     - RW
     - 0
     - [15:0] ways reserved for the window, see `Reserved ways`_
   * - 0x040
     - ``TO_XI``
     - RW
     - 512
     - [15:0] cycles, see `Time-outs`_
   * - 0x044
     - ``TO_MEM``
     - RW
     - 2048
     - [15:0] cycles
   * - 0x048
     - ``TO_PRESP``
     - RW
     - 512
     - [15:0] cycles
   * - 0x04C
     - ``TO_CRESP``
     - RW
     - 256
     - [15:0] cycles between a snooper's queries
   * - 0x050
     - ``TO_FRESP``
     - RW
     - 4096
     - [15:0] cycles
   * - 0x054
     - ``TO_SNP``
     - RW
     - 1024
     - [15:0] cycles
   * - 0x058
     - ``TO_LINK``
     - RW
     - 0x40000100
     - [15:0] link ack time-out, cycles (256); [31:16] STALL, delivery stall limit, cycles
       (16384)
   * - 0x05C
     - ``TO_FV``
     - RW
     - 4096
     - [15:0] cycles
   * - 0x060
     - ``LIMITS``
     - RW
     - 0x04101040
     - [7:0] REJECT (64), [15:8] BACKOFF cycles (16), [23:16] REPLAY (16), [31:24] QUERY (4)
   * - 0x064
     - ``SNP_CRD``
     - RW
     - 24
     - [5:0] snoop credits per die and slice, 1 to 24, loaded at link init
   * - 0x068
     - ``CORE_CAP``
     - RW
     - 8
     - [5:0] trackers per core and slice
   * - 0x06C
     - ``PF_THRESH``
     - RW
     - 8
     - [5:0] free trackers needed to admit a prefetch
   * - 0x070
     - ``LINK_CTRL``
     - RW
     - 0
     - [2:0] link enable; [10:8] link reset, held while set
   * - 0x074
     - ``FENCE``
     - RW
     - 0
     - [15:0] fenced cores; an XI time-out sets bits
   * - 0x078
     - ``SCRUB``
     - RW
     - 4096
     - [15:0] cycles between patrol scrub passes of a slice, 0 stops the scrub
   * - 0x07C
     - ``DEL_CTRL``
     - RW
     - 0
     - [3:0] way, [15:4] set, [17:16] slice; [31] START, write 1 to delete the named entry,
       reads 0

A time-out value of 0 turns that timer off. This is meant for tests only, because a wait with
no timer can hang on a faulty neighbour. A ``CORE_CAP`` of 0 means no cap.

Patrol scrub
~~~~~~~~~~~~

Each slice walks its directory one entry per scrub pass, way 0 to 15 of set 0, then of set 1, and
so on, wrapping after the last set. A scrub pass is offered when ``SCRUB`` cycles have passed since
the slice's last scrub pass, and it may then wait behind other passes. A new ``SCRUB`` value takes
effect at once, and 0 stops the walk where it is. A scrub pass skips an entry that is ``INV``,
``DEL``, ``RSV`` or ``IOLOCK``, or whose way a tracker is using, a way whose new line has not
yet been written included. Otherwise it reads both beats and
writes them back, corrected, or poisoned where a beat is uncorrectable. The scrub logs data code
0x20 or 0x21 for each failing beat it finds, and logs nothing for a beat that is already
poisoned.

Line delete
~~~~~~~~~~~

Software deletes one directory entry by writing ``DEL_CTRL`` with START set. The entry is named by
slice, set and way, and set bits above the configured set count are ignored. A slice number
that the build does not have ends the delete at once with no change. ``STATUS.DEL_BUSY``
is high from that write until the entry is ``DEL``, and ``STATUS.DEL_DONE`` then rises and stays
high until the next START. A START written while ``DEL_BUSY`` is high is answered ``PSLVERR`` and
ignored. Deletes run while the block is enabled and under traffic.

The slice makes delete passes on the entry until it is deleted:

* An entry that is ``INV`` or ``RSV``, or whose directory word is uncorrectable, is written
  ``DEL``. An entry that is already ``DEL`` is left as it is. Either ends the delete.
* While a tracker is using the way (a miss that chose it as victim, a request working on the line
  it holds, a cast-out of that line) or the line is ``IOLOCK``, the delete waits and passes again.
  A miss that chose the way as victim therefore fills it first, and the delete then flushes the
  line that the miss installed, after the miss has answered its core.
* A valid line with cores in its vector is flushed first: each of those cores is sent an
  invalidate XI, and the delete passes again once every XI is acknowledged.
* A valid line with no core copy is then removed as a victim is. A changed line is read and cast
  out to its home, with its poison if it has any, and a clean line leaves silently. The entry is
  written ``DEL`` in the same pass.

From its first pass the delete holds the way, so a miss in that set chooses another victim. A
pass that finds the way's line used by a tracker takes the start hold of a DMA line operation on
that line (see `AXI slave`_): a core lookup of the line waits, a new snoop of it is answered IM
Reject, and the trackers already on it carry on to their end, so the delete waits only for them.
From the pass that sends its XIs the delete also holds the line as an active tracker does (see
`Conflict rules`_). Local requests to the line then wait and miss once it is deleted, the owner's
stores still merge, and snoops are answered as for an active tracker. Both holds end with the
delete. A deleted entry is never filled again.
The DMA buffer window does not use a deleted entry (see `AXI slave`_). Only ``rst_n`` returns an
entry from ``DEL`` to ``INV``. A delete logs no event.

Reserved ways
~~~~~~~~~~~~~

``RSV_WAYS`` names the ways that hold the DMA buffer window. Victim choice never picks a way whose
``RSV_WAYS`` bit is set, nor an entry in state ``RSV``. A write to ``RSV_WAYS`` raises
``STATUS.RSV_BUSY``, and every slice then walks all its sets. In each set an entry of a way that
the write adds is flushed as a line delete flushes it and written ``RSV`` instead of ``DEL``, and
an ``RSV`` entry of a way that the write removes is written ``INV``, dropping its window data.
A ``DEL`` entry stays ``DEL``. ``RSV_BUSY`` falls when every slice has finished. A write that
changes no bit ends its walk at once. Otherwise a slice makes at least one pass per entry of a
changed way, about five cycles each, so a walk over ``w`` changed ways takes about
5 x ``SETS`` x ``w`` cycles on an idle slice, and longer where lines must be flushed. The mask may be
changed while the block is enabled and under traffic. A write to ``RSV_WAYS`` while ``RSV_BUSY``
is high is answered ``PSLVERR`` and ignored, and software must not send DMA to the window until
``RSV_BUSY`` is low.

Poison write-back
~~~~~~~~~~~~~~~~~

A pass that reads a beat and finds it uncorrectable, and not yet poisoned, sends it on poisoned,
logs data code 0x21 and queues a write-back of its entry. A write-back pass then reads both beats
of the entry and writes them back as the scrub does, logging nothing, so that later reads find
poison and log no further event. A cast-out of a poisoned line sets ``WUSER`` on its beats (see
`AXI master`_). Each slice holds one write-back at a time. An uncorrectable beat found while
one is queued is logged and sent poisoned but not written back, and is logged again by its next
read. A read that entered the pipeline before the write-back pass wrote the entry may log the
same beat again. Passes that write the beat in any case (a store or DMA merge, a scrub, a fill
that casts the line out) queue no write-back.

Error log, interrupts and counters
----------------------------------

Every unit reports events to the log with a unit number, a code, an address and a 16-bit
syndrome. The log keeps the first event after it was last cleared, and counts all events. A unit
may hold an event back and count it instead (the requester does so under `Time-outs`_). Such an
event is counted in ``ERR_CNT``, ``UNIT_CNT`` of its unit and ``LOG_OVF_CNT``, and sets
``INT_STATUS.ERROR``. It sets ``LOG_STATUS.OVERFLOW`` at once when the log holds an event, and
otherwise together with the next event the log keeps. No event is lost without being counted.

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 10 56

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x080
     - ``LOG_STATUS``
     - RO, W1C
     - 0
     - [0] VALID (write 1 to clear, clears OVERFLOW too), [1] FATAL, [2] OVERFLOW (a later event
       arrived), [7:4] unit, [15:8] code
   * - 0x084, 0x088
     - ``LOG_ADDR_L``, ``LOG_ADDR_H``
     - RO
     - 0
     - PA bits [31:0] and [47:32], offset 0 where only the line is known
   * - 0x08C
     - ``LOG_SYND``
     - RO
     - 0
     - [15:0] syndrome, layout per unit below
   * - 0x090
     - ``INT_STATUS``
     - RO
     - 0
     - [0] ERROR, [1] FATAL, set by any event of that kind
   * - 0x094
     - ``INT_ENABLE``
     - RW
     - 0
     - [0] ERROR, [1] FATAL
   * - 0x098
     - ``INT_CLEAR``
     - WO
     - 
     - write 1 to clear the matching ``INT_STATUS`` bit
   * - 0x0A0
     - ``ERR_CNT``
     - RW
     - 0
     - events logged, fatal ones included, saturating; a write sets the value, as for every counter below
   * - 0x0A4
     - ``FATAL_CNT``
     - RW
     - 0
     - fatal events, saturating
   * - 0x0A8
     - ``LOG_OVF_CNT``
     - RW
     - 0
     - events not kept by the log because it held an earlier one, saturating
   * - 0x0AC
     - ``CE_CNT``
     - RW
     - 0
     - corrected single-bit events (directory code 0x10, data code 0x20, link code 1), saturating
   * - 0x100 + 4u
     - ``UNIT_CNT[u]``
     - RW
     - 0
     - events of unit ``u`` (0 to 15), saturating

Interrupts
----------

``irq_error`` is high in each cycle that follows one in which ``INT_STATUS.ERROR`` and
``INT_ENABLE.ERROR`` are both set, and ``irq_fatal`` likewise for FATAL. Both are level outputs
from flops, one cycle behind the register bits.

Error codes
-----------

Codes are numbered per unit. Events marked fatal set ``INT_STATUS.FATAL``, the others set
``INT_STATUS.ERROR``. The register headers and the pass include file hold the codes of the units
built so far. The codes of the requester and snooper below must be added to the register
headers in the same form when those units land. The RAS unit (11) logs no events of its own.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - unit
     - code
     - event
   * - cif (0)
     - 1
     - undefined command
   * - cif
     - 2
     - address outside ``[ADDR_LO, ADDR_HI)``
   * - cif
     - 3
     - address inside the DMA buffer window
   * - cif
     - 4
     - store with an empty mask
   * - cif
     - 5
     - store mask sets a byte below ``PA[4:0]``
   * - cif
     - 6
     - request without a credit
   * - cif
     - 7
     - request from a fenced core
   * - cif
     - 8
     - acknowledgment without an outstanding XI
   * - cif
     - 9
     - acknowledgment from a fenced core, whether or not its XI is outstanding
   * - cif
     - 10
     - request with the tag of an outstanding request
   * - pipe (1)
     - 0x12
     - store from a core that is not the exclusive owner
   * - dir (2)
     - 0x10
     - corrected directory entry, written back
   * - dir
     - 0x11
     - uncorrectable directory entry, way deleted (fatal)
   * - data (3)
     - 0x20
     - corrected data beat
   * - data
     - 0x21
     - uncorrectable data beat, sent poisoned and written back poisoned
   * - lfc (4)
     - 1
     - request needs the fabric in a build without it, answered ``ERROR``
   * - lfc
     - 2
     - response slot returned with no response outstanding
   * - xi (5)
     - 1
     - XI time-out, core fenced
   * - xi
     - 2
     - acknowledgment for an XI slot not outstanding at that core
   * - freq (6)
     - 1
     - partial response time-out, or a target's link down before it answered
   * - freq
     - 2
     - inconsistent partial responses
   * - freq
     - 3
     - final response time-out
   * - freq
     - 4
     - data time-out
   * - freq
     - 5
     - stray response, data tag or data message discarded
   * - freq
     - 6
     - reject limit
   * - freq
     - 7
     - FV entry time-out
   * - freq
     - 8
     - poisoned fill from the fabric, or from an unreachable home
   * - freq
     - 9
     - snoop credits of a die lost, link re-initialised
   * - freq
     - 10
     - no answer from the home to a cast-out, sent again
   * - freq
     - 11
     - cast-out given up past ``LIMITS.REJECT`` sends, line dropped, link down as an unplanned loss
       (a link already down stays down)
   * - freq
     - 12
     - cast-out given up because its home's link enable is cleared, line dropped
   * - fsnp (7)
     - 1
     - combined response time-out, released
   * - fsnp
     - 2
     - combined response time-out after IM data, copy invalidated, poisoned write-back of a
       changed line
   * - fsnp
     - 3
     - combined response for a snoop not tracked
   * - fsnp
     - 4
     - query for a request not tracked
   * - fsnp
     - 5
     - combined response time-out while the snoop tracker's XIs or bank read were outstanding
   * - home (8)
     - 1
     - ``SLVERR`` or ``DECERR`` on a memory read, fill poisoned
   * - home
     - 2
     - memory read timed out, fill poisoned
   * - home
     - 3
     - timed-out read still unanswered after a second ``TO_MEM``, its ID kept blocked
   * - home
     - 4
     - read data for an ID with no read outstanding (one event per beat), or the late data of a
       code 3 read
   * - home
     - 5
     - ``SLVERR`` or ``DECERR`` on a memory write
   * - home
     - 6
     - write response for no buffered write
   * - home
     - 7
     - remote-homed cast-out in a build with no fabric, line dropped
   * - home
     - 8
     - memory write refused again after its retry, line listed poisoned
   * - home
     - 9
     - as 8 with the poison list full, line left stale (fatal)
   * - home
     - 10
     - memory write response not back within ``TO_MEM``, write kept outstanding
   * - io (9)
     - 1
     - illegal DMA read burst
   * - io
     - 2
     - illegal DMA write burst
   * - io
     - 4
     - DMA burst outside the legal range and the window, or across a window edge
   * - io
     - 5
     - DMA burst with a failed line (memory error, poison or a window entry that is not ``RSV``)
   * - link (10)
     - 1
     - corrected beat
   * - link
     - 2
     - CRC failure or uncorrectable beat
   * - link
     - 3
     - message gap
   * - link
     - 4
     - duplicate discarded
   * - link
     - 5
     - ack time-out resend
   * - link
     - 6
     - link down (fatal when unplanned)
   * - link
     - 7
     - ``INIT`` from a die other than the configured neighbour

I/O code 3 is reserved.

The syndrome layout depends on the unit and code. Bits not listed read 0.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - unit
     - codes
     - syndrome
   * - cif
     - 1 to 7, 10
     - [3:0] command, [9:4] tag, [13:10] core, [15] set when no ``ERROR`` response was sent
   * - cif
     - 8, 9
     - [5:0] XI id, [13:10] core, [15] set
   * - pipe
     - 0x12
     - 0
   * - dir
     - 0x10, 0x11
     - [7:0] SECDED syndrome of the entry, [15:12] its way
   * - data
     - 0x20, 0x21
     - [7:0] SECDED syndrome of the lowest failing 8-byte word of the beat, [11:8] failing words
       of the beat (bit ``i`` for beat bytes ``8i`` to ``8i+7``)
   * - lfc
     - 1
     - [5:0] tracker, [11:6] tag, [15:12] core
   * - lfc
     - 2
     - [15:12] core
   * - xi
     - 1, 2
     - [3:0] XI slot, [15:12] core
   * - home
     - 1 to 6, 8 to 10
     - [7:0] AXI ID, [9:8] AXI response (0 for a time-out)
   * - home
     - 7
     - [3:0] cast-out tracker
   * - io
     - all
     - [7:0] AXI ID, [15:8] the burst's ``AxLEN``
   * - freq
     - all
     - [1:0] link, [3:2] remote die, [15:8] sequence number of the broadcast, or of the stray
       message (0 for a data message); for the reject limit, [3:0] names the rejecting link and
       die as given under "Fairness"; for an inconsistent set, [3:0] names the die given below
   * - fsnp
     - all
     - [1:0] link, [3:2] remote die; for code 4 also [15:8] the query's sequence number
   * - link
     - 1 to 6
     - [1:0] link, [3:2] remote die, [4] region (1 for region 2), [15:8] the message number, or
       for a link down its cause (1 replay limit, 2 ``INIT`` while up, 3 reset or disable, 4 snoop
       credits lost, 5 delivery stall, 6 the other die's snoop credits lost, 7 re-init after lost
       credits not completed)
   * - link
     - 7
     - [1:0] link, [3:2] configured neighbour, [9:8] die id carried by the ``INIT`` flit

An inconsistent set (requester code 2) names the die whose answer made it inconsistent, by the
first rule that applies:

1. A die that answered twice. When two dies did, the one whose repeat came first, and of two
   repeats in one cycle the higher link.
2. A die that answered Local IM Hit, the lowest link when there are several.
3. A die that is not the home and answered MM Reject, the lowest link when there are several.
4. Of two IM Hits, the one that arrived later. Two that arrive in the same cycle name the higher
   link.
5. An IM Hit beside the requester's own Local IM Hit names the die that answered IM Hit.

A pipeline pass logs at most one event of the pipe and directory units. An uncorrectable entry
goes first, then a store from a core that is not the owner, then a corrected entry, and a
directory event names the lowest failing way. The pipe, directory, local fetch (code 1) and XI
(code 1) events carry the line address with offset 0. Data events carry the line address with
``PA[5]`` set for beat 1. Data events of a DMA buffer window access carry the window line
number ``n``. Local fetch code 2, XI code 2 and link events carry address 0.
Requester events carry the line address with offset 0, except strays (code 5) and lost
credits (code 9), which carry address 0. Cif events carry the request's address as sent, and
codes 8 and 9 carry address 0.

Reset and init
==============

``rst_n`` resets the whole block, which is one clock domain. It drops everything in flight. The
other dies see this die's links go through link init, and their transactions with this die time
out. While ``rst_n`` is low all output valids and readies are low, and the APB port answers nothing.

After ``rst_n`` rises, the block sweeps its directory, writing each entry ``INV`` with good ECC
and clearing the replacement state. ``STATUS.INIT_DONE`` rises at most
2 x ``SETS`` + 8 cycles after ``rst_n`` rises. Until the sweep ends,
``core_req_ready``, ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` stay low, no XI, AXI
master or link flit is sent, and link receive inputs are ignored. The APB port works during the
sweep. ``STATUS.INIT_DONE`` rises in the cycle the ports open. A request presented in that cycle
is taken in that cycle, and is served as soon as ``CTRL.ENABLE`` is set (software may set it
during the sweep). Link init of each enabled link starts in the same cycle.

A per-link reset (a ``LINK_CTRL`` reset bit, held while set) or a cleared link enable restarts
only that link's layer. Transactions that waited on it finish by the time-out rules. Register
values survive a per-link reset, and ``rst_n`` returns them to their reset values.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - meeting
     - outcome
   * - two cores fetch one line
     - served one after the other in the order their requests are admitted at the slice; the
       order between cores in one cycle is free
   * - two fetches of one core to one line
     - served in request order
   * - fetch after the same core's older store-class request to the same line
     - the fetch waits until the store-class request has made its pass
   * - store-class request after the same core's older fetch
     - free; a store sent before its ``GRANT_EX`` arrived breaks the core contract, and is
       answered ``ERROR`` or performed depending on which pass came first
   * - store from the owner while another core's fetch waits for the owner's XI
     - the store is performed; the core acknowledges the XI only after the store's ``DONE``, so
       the waiting fetch sees the stored bytes
   * - ``UNTOUCH`` after the same core's older fetch to the same line
     - breaks the core contract; while the fetch's tracker is active or its grant waits in a fill
       slot the ``UNTOUCH`` leaves the line unchanged and answers ``DONE``, so the core's bit
       stays set after the grant (see
       `Local results`_ for the window that remains)
   * - ``DEMOTE`` after the same core's older fetch to the same line
     - breaks the core contract; while the fetch's tracker is active or its grant waits in a fill
       slot the ``DEMOTE`` leaves the line unchanged and answers ``DONE``, so an exclusive grant
       stays exclusive in the
       directory (see `Local results`_ for the window that remains)
   * - XI and a grant of the same line to one core
     - the grant reaches the core first; an XI the core accepted earlier applies to its older copy
   * - local fetch and a snoop of the same line
     - free order between their passes; once a local miss has broadcast, conflict rules 2 and 3
       decide
   * - snoop of the victim of a local miss
     - answered from the directory until the miss combines non-reject, then IM Reject; the miss
       chooses another victim if the snoop took the line
   * - local fetch of a line being cast out
     - waits until the cast-out completes, then misses
   * - cast-out and a snoop of the same line
     - the sender answers IM Reject until the home answers, so the snooping request is rejected
       and retries; the home MM-rejects snoops of the line from the cast-out command until its
       answer, and installs or writes the line only after every snoop of the line that it has
       answered and every broadcast of its own for the line have finished; the retried request
       then reads the cast-out value, from the home's cache or from memory
   * - snoops of one line from two dies
     - served in snoop-queue order; the second meets the first's protection by rules 1 and 4,
       otherwise it is answered from the directory
   * - requests of two dies on one line, both broadcast
     - the higher priority (FV, then lower die id) wins; the other combines as a reject and retries
   * - DMA write and a core fetch of the same line
     - free order; the fetch returns the whole line before or after the write, not a mix
   * - DMA read and a core store to the same line
     - free order; the read returns the line before or after each store
   * - DMA write and a snoop of the same line
     - IM Reject while the line is ``IOLOCK``
   * - DMA line operation and a core request, snoop, cast-out or victim holding the line
     - the DMA operation passes every 16 cycles until the trackers that held the line at its first
       meeting have finished, then it is served, as given in `AXI slave`_
   * - DMA line operation waiting for a line, and a new core request or snoop of that line
     - the core request's lookup waits until the DMA operation ends, and the snoop is answered
       IM Reject
   * - DMA reads and writes of one line with different IDs
     - free order; each line operation is atomic
   * - DMA writes with the same AWID
     - take effect in acceptance order
   * - memory read of a line in the posted write buffer
     - takes the buffered data
   * - speculative home read, or a snoop tracker's memory read, and a remote cast-out of the line
     - read data discarded, and the line read again after the cast-out is in the posted write
       buffer (see `Home memory`_)
   * - core request at the home and a remote cast-out of its line that the home holds
     - the request waits until the home has answered the cast-out, then hits the installed line
       or reads the line that the home wrote to memory
   * - line delete (uncorrectable tag) and a miss whose victim is in that way
     - the miss chooses another victim; a deleted way is never filled
   * - line delete from ``DEL_CTRL`` and a miss that chose that way as victim
     - the miss fills the way and answers its core, then the delete flushes the new line
   * - line delete from ``DEL_CTRL`` and a request to the line the entry holds
     - a request whose pass comes before the delete's XIs are sent completes first; a later one
       waits for the delete and then misses
   * - line delete and a store from the line's exclusive owner
     - the store is performed; the owner acknowledges the delete's XI after its ``DONE``, and the
       cast-out carries the stored bytes
   * - poison write-back and a read of the same line
     - the read is answered ``POISON`` either way; it logs data code 0x21 again only when it
       entered the pipeline before the write-back pass
   * - responses from different slices to one core
     - free order
