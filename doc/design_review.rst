Design review
=============

Each row is a failing case found by reviewing the plan against the
requirements, with its fix and the test or run that covers it. A serious
finding whose test does not pass yet is marked open.

First review of the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A core's SnpAck overtakes its own earlier WbData, the snooping tracker
       completes on stale array data, and the WbData is then dropped as from a
       non-owner.
     - serious
     - Each core's SRSP messages take effect in arrival order. A snoop
       response or GrantAck waits for the core's earlier WbData to be written.
     - ``io_core_ingress``, ``top_case_srsp_order``
   * - DR-02
     - Unblock is sent before the fill is installed, a FwdGetX finds no tag
       and answers NackSD, and two clusters end up writing the line.
     - serious
     - Unblock after the fill pass has written tag and state. Granted data
       not yet installed is a local phase.
     - ``rac`` (Unblock after ``EVT_FILL_DONE``), ``top_random_mixed``
   * - DR-03
     - A duplicated SnpAck, or one from a core never snooped, completes an
       invalidation while a sharer still holds the line.
     - serious
     - Pending-snoop vector. A response counts only from a pending core with
       a matching address, and clears its bit.
     - ``tracker``
   * - DR-04
     - A cache reset alone leaves the home waiting for an Unblock forever,
       restarts sequence numbers and generations, and lets old responses
       match new requests.
     - serious
     - Epoch in requester tags and forwards, advanced at every cache reset.
       ClusterReset and ClusterResetAck end the cluster's transactions at the
       home.
     - ``regs``, ``top_reset_cache``, ``top_review_d``
   * - DR-05
     - Eight clusters write one line and an escalated requester is Nacked
       without bound. Uncapped backoff reaches 4,096 cycles.
     - serious
     - The home reserves a busy line for the oldest escalated requester.
       Backoff doubles up to 256 cycles and stays at the base once
       escalated. A forward waits behind local waiters that finish inside the
       cluster.
     - ``rac`` (backoff window and escalation), ``top_nack8``
   * - DR-06
     - A double error found while evicting or forwarding reaches memory or
       another cluster as clean data under a valid CRC.
     - serious
     - Poison bit in DAT messages under the CRC, per beat on the core
       channels, in both buffers and in the home model.
     - ``data_array``, ``top_ecc`` (poison in PutM, ShWb and Data)
   * - DR-07
     - A read that skips the GrantAck wait is overtaken by a later SnpInv,
       and the core installs S after acknowledging the invalidation.
     - serious
     - Every grant holds the line until its GrantAck. Merged readers release
       it at the last GrantAck.
     - ``tracker``, ``top_random_read``
   * - DR-08
     - The requester's Unblock reaches the home before the owner's ShWb, and
       the next GetX is served from stale memory.
     - serious
     - The home stays busy until it has both the Unblock and the owner's
       answer.
     - home model rule 2, ``top_random_mixed``
   * - DR-09
     - A FwdGetX for a victim under eviction acts at once and sends stale
       data, and the dirty data then leaves in a PutM that the home discards.
     - serious
     - The phase is kept per locked line. A victim under eviction is local,
       so the forward waits.
     - ``tracker`` (victim lock is local), ``top_fwd_wb_race``
   * - DR-10
     - Routing misses and fills through a full pipeline pass costs 14 cycles,
       so remote reads reach 0.48 line per cycle.
     - serious
     - Requests issued from P2, fill data straight from the RAC buffer to the
       response buffer with the CRC check in parallel. 8 cycles in all.
     - ``top_remote_bw``: at least 0.5 line per cycle on seeds 1 to 3
   * - DR-11
     - With stores, write-backs take bank passes and response beats, and two
       response lines per core cap read hits at 2.64 per cycle.
     - serious
     - Write-backs count as accesses. Four response lines per core. Both
       figures are reported.
     - ``top_hit_throughput``: 3.99 and 3.61 accesses per cycle
   * - DR-12
     - Each FwdGetS moves two lines on one DAT port, and a 64-number window
       caps forwards per round trip.
     - minor
     - ShWb carries data only for a dirty line, ShAck otherwise. Window of
       128.
     - ``fwd``
   * - DR-13
     - The write-back buffer is over 4,096 bits and carries about 0.13 dirty
       evictions per cycle.
     - minor
     - On a macro through the RAM wrapper. The eviction rate is a limit of
       the specification.
     - ``wbb``
   * - DR-14
     - A double error found in P3 needs the directory write port that P2
       uses in the same cycle.
     - minor
     - The poison update takes a pass of its own.
     - ``bank``
   * - DR-15
     - In the reduced build a 30-bit tag drops PA[15:14], so four lines
       alias.
     - serious
     - The tag is every address bit above the set index.
     - ``top_reduced_smoke``
   * - DR-16
     - A core that stalls its SNP channel fills the forward handler and
       backpressures FWD for every line.
     - minor
     - The specification bounds a core's snoop response time at 1,024
       cycles. Kept at 16 entries.
     - specification rule, no test

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - A PutM from the new owner overtakes its Unblock and is discarded as
       stale, or a crossing PutM from the old owner is discarded while the
       forward then finds the buffer empty.
     - serious
     - The owner changes when the transaction ends. While busy the home also
       accepts a PutM from the transaction's requester, and the line ends with
       no owner. A forward that hits the write-back buffer is served from it.
     - ``top_review_a``
   * - DR-18
     - A replayed PutM overwrites newer memory, and a replayed escalated
       GetX reserves a line for a request that never retries.
     - serious
     - The home accepts requests and PutMs only with a tag newer than the
       last from that cluster and entry, and answers only for the open
       transaction.
     - ``top_review_b``, ``top_faults``
   * - DR-19
     - New requests overtake a delayed ClusterReset, and the home then removes
       a valid owner.
     - serious
     - ClusterResetAck with the epoch. Core REQ ports stay closed until it
       arrives. A repeated ClusterReset is acknowledged and ignored.
     - ``regs``, ``top_review_c``
   * - DR-20
     - The L1s keep lines across a cache reset, so a core writes a line that
       another cluster now owns and waits forever for a WbAck.
     - serious
     - The L1s are reset and emptied with every ``rst_n`` assertion, by
       specification, and the testbench does so.
     - ``top_review_d``
   * - DR-21
     - A register reset clears the epoch, and every reply in flight is then
       dropped as stale.
     - serious
     - The epoch counter has its own power-on reset ``por_n``. Neither
       ``rst_n`` nor ``apb_rst_n`` clears it.
     - ``regs``, ``top_review_e``

Found while integrating
-----------------------

These faults were found by the top-level tests and the unit testbenches after
the units first ran together. Each changed a contract between units, so each
went through the same review.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-22
     - The RAC answers a reader from its buffer while the fill pass is still
       in the bank. The reader's GrantAck reaches the tracker before
       ``EVT_FILL_DONE``, is dropped as unexpected, and the line stays locked
       for ever.
     - serious
     - A GrantAck for a missing or merged entry is held in the core's SRSP
       queue until the entry is granted.
     - ``top_random_read``
   * - DR-23
     - After such an early GrantAck the core reuses the ID, and ingress
       refuses the request as an ID in use.
     - serious
     - An entry whose RAC entry is filling counts as awaiting its GrantAck,
       so the new request is held.
     - ``top_random_read``
   * - DR-24
     - A miss picks as its victim a line that another entry is snooping or
       has granted. The back-invalidation races the grant and a core keeps a
       line the L2 no longer holds.
     - serious
     - The P1 lookup returns the ways the tracker and forward handler hold,
       and victim choice skips them.
     - ``top_random_read``, ``top_random_mixed``
   * - DR-25
     - An RdX to a line the cluster holds in S is sent as Upg. The home
       answers GrantX, and the core, which has no copy, gets no data.
     - serious
     - RdX (and Upg from a core that no longer holds S) goes out as GetX into
       the same way. Only an Upg from a sharer goes out as Upg.
     - ``bank``, ``top_random_mixed``
   * - DR-26
     - A forward waits on a line in a local phase, the owner then sends its
       request to the home, and the home holds that request until the forward
       is answered.
     - serious
     - A waiting forward is woken when its line goes remote or when only
       remote-phase locks remain.
     - ``tracker``
   * - DR-27
     - In the first cycle of a cache reset the registered ready and valid
       signals still allowed transfers.
     - minor
     - Ready and valid of every port are gated with ``rst_n``.
     - ``top_reset_cache``, ``top_review_d``
   * - DR-28
     - After a FwdGetS is served from the write-back buffer the home lists the
       cluster as a sharer and may send Inv while the line is still in the
       buffer. The Inv was judged illegal and left unanswered, and the home's
       transaction never ended.
     - serious
     - Inv for a line in the write-back buffer is legal and answered with
       InvAck. The entry stays until its WbAck.
     - ``top_wb_inv_buffer``, ``top_wb_write_heavy``
   * - DR-29
     - The owner sends FwdAck and then takes a cache reset before its Data to
       the requester leaves. The home has its answer and waits for an Unblock
       that never comes.
     - serious
     - The Data to the requester leaves before the answer to the home.
     - ``top_reset_cache``
   * - DR-30
     - The requester's PutM reaches the home while its transaction is open,
       and the old owner's delayed PutM then overwrites it.
     - serious
     - The old owner's PutM is stale once the requester's PutM has arrived
       (home rule 4).
     - Murphi ``msg_level``, ``top_review_putm_race``
   * - DR-31
     - A request sent before a cache reset reaches the home after it, and a
       forward moves another cluster's dirty line to the reset cluster, which
       drops it as stale. A cluster that was never reset loses a store.
     - serious
     - The home poisons every line whose data may have been lost to a cache
       reset, so readers see poison and never a stale value (home rule 9).
     - Murphi ``msg_level_reset``, ``top_reset_cache``
   * - DR-32
     - A forward that hit the write-back buffer reads its entry later, after
       the home's WbAck freed it and another line claimed it, and sends that
       line's data to the requester.
     - serious
     - The buffer read carries the line address and answers a hit only for a
       live entry holding that line. A miss re-offers the forward, which then
       finds the line gone and answers NackSD.
     - ``wbb``, ``fwd``

Review of the remote path
-------------------------

These rows come from a review of the remote path that turns an ID around
within 128 cycles (``design.rst``, sections Tracker, Remote access cache, Core
ingress and egress, Fabric ports and Budgets). Rows whose fix is in the
tracker, the egress or the banks were built after the RAC's.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RF-01
     - The owner's GrantAck frees entry r while its fill is held in P1. The
       next request of r misses on another line, still reads as filling from
       the old fill, looks local, and a FwdGetX for the new line waits
       forever while the home holds r's GetS.
     - serious
     - ``rac_filling``, ``rac_served`` and ``rac_merge_closed`` refer to the
       current request only, so a new request is remote from its
       ``EVT_MISS``. The old fill's lock is held by the release record.
     - ``rac`` (a copy of the previous Data after the next miss),
       ``formal/bd_rac.sby``, ``top_remote_reuse_forward``, Murphi model
       ``remote_fill`` (case ``model_remote_forward_stale_filling``)
   * - RF-02
     - A reader of the previous request waits for a full response buffer.
       The next request of r is mergeable, a new reader joins the same list
       behind it, and r's GetS waits for a reader that waits for r's Data.
     - serious
     - The readers of the current request and those left from the previous
       one are separate lists. The next GetS of r waits only for the old
       list, which drains as its core takes its lines.
     - ``rac`` (Unblock held back while the entry is reused),
       ``top_remote_merge_full_buffer``
   * - RF-03
     - The Data arrives while a dirty victim waits for a write-back buffer
       entry. The engine fills the victim's way before the victim is out.
     - serious
     - Stage A takes an owner only once its victim is out, as the direct
       path does.
     - ``rac`` (victim after the data), ``bd_rac_chk`` ``a_fill_after_victim``,
       ``top_remote_victim_wbb_full``
   * - RF-04
     - A duplicated older Data, or one that failed its CRC, takes the direct
       path and is written to the core and installed.
     - serious
     - The port checks and the RAC checks are conditions of both paths. A
       failing answer writes nothing and is dropped, logged and counted.
     - ``rac`` (fault phases, a copy of the previous Data), ``top_faults``,
       ``top_remote_stale_data``
   * - RF-05
     - A poisoned Data reaches the core and the array as good data.
     - serious
     - The poison bit goes with the line into the line buffer, the fill pass
       and every response made from it.
     - ``top_ecc``, ``top_remote_poison_merge``
   * - RF-06
     - A Data answer lost on the fabric leaves its request waiting forever.
     - serious
     - None in the block. The specified fabric delivers every message, and
       the testbench's faults are copies added to the traffic. Listed in
       ``known_issues.rst``.
     - ``top_faults``, ``top_remote_corrupt_data``
   * - RF-07
     - A write-back waiting at P0 never gets to ask for a slot while every
       cycle has a P1 pass without one, and the core's later snoop responses
       and GrantAcks wait behind it.
     - serious
     - The write-back asks first in every second cycle it waits.
     - ``top_wb_busy_bank``
   * - RF-08
     - Requests of one core to a higher bank lose every slot to a lower bank
       that keeps the core's buffer full, and retry without bound.
     - serious
     - The banks' asks for one core are served round-robin, with a pointer
       per core.
     - ``top_hit_other_bank``
   * - RF-09
     - With 6 block cycles there is no slack. A fill's tag write in the
       cycle after its P2 closes P0 for the next request of the same ID in
       the same bank, and an answer after another for the same bank takes
       the engine, so the mean turnaround exceeds 128 cycles.
     - serious
     - Beat 0 is presented from the RAC's write in the Data's cycle after
       the fabric in, the fill enters P0 in that cycle from registered
       decisions, a fill writes its tags in its own P2, and each bank has a
       fill register. The block takes 5 cycles. The remaining losses are
       listed under Budgets, with the cost of a second miss in one cycle
       corrected to 2 cycles.
     - ``top_remote_bw``, ``top_remote_latency``
   * - RF-10
     - ``EVT_FILL_DONE`` listed no address or way, which the release record
       needs.
     - minor
     - The Events table lists addr and way for ``EVT_FILL_DONE``.
     - ``tracker``, ``top_remote_bw``

Review of the tracker's control-only ports
------------------------------------------

The change that answers the tracker's lookups from its own registers, takes
SRSP messages into an intake register, adds a stage to the release engines
and moves snoop data into ``bd_snp_data`` was reviewed from the requirements
and the changed sections of ``design.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-01
     - A merged reader's GrantAck is taken in the cycle its fill's
       ``EVT_FILL_DONE`` is seen, after the set hazard delayed the fill. The
       text loaded the release record's way from the entry's way, which a
       merged reader does not know, so a later miss could choose the held
       line's way as its victim.
     - serious
     - The record takes ``evt.way`` when the fill's event is seen in the
       cycle of the GrantAck. The text now says so. The RTL already did.
     - ``tracker`` (case ``fill_with_ack``, GrantAck with the fill event in one
       cycle)
   * - TR-02
     - A snoop response with data has two beats, and the text captured the
       data at the handshake, so the line written could hold beat 0 and an
       old upper half.
     - serious
     - None needed in the design. Ingress assembles both beats into one
       message before the tracker's handshake, and holds a response behind
       an earlier WbData of its core. The text now says so.
     - ``snp_data``, ``io_core_ingress``
   * - TR-03
     - The GrantAck decision read ``rac_served``, an input, and drove the
       SRSP ready, ``busy`` and ``await_ack``, outputs, so a path still ran
       through the tracker.
     - minor
     - The check and ``await_ack`` read a registered copy of
       ``rac_served``. A GrantAck cannot be checked before the copy sets.
     - ``make synth-unit UNIT=bd_tracker`` (no input-to-output path),
       ``tracker``, ``top_remote_bw``
   * - TR-04
     - The intake register is ready in the first cycle of ``rst_n``, so a
       message can be handed over and lost.
     - minor
     - None. Ingress and the tracker are reset together, the message is
       lost with the rest of the cache's state, and the block's SRSP ports
       are closed combinationally from the first cycle of the reset. The
       text now says so.
     - ``top_reset_cache``, ``top_reset_ports``

Review of the port order, ingress slots and RAC request order
-------------------------------------------------------------

The change that keeps the order after a line's Unblock at the fabric out,
counts the ClusterReset as sent at the port, picks the error log's record by
SOURCE, keeps each core's requests in one slot per ID with full cores left
out of the picks, and reorders the RAC's request offers was reviewed from the
requirements and the changed sections of ``design.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OR-01
     - The RAC covers a line until the fabric out takes its Unblock, and the
       queue covers it from the next cycle. Read as ending before the cycle
       of the hand-off, a GetX for the line could leave in that cycle.
     - minor
     - The RAC now covers the line until the Unblock is transferred on the
       RSP port, and the entry's next request waits for that transfer too.
     - ``rac`` (Unblocks held in a stand-in of the port), ``io_fab_out``,
       ``top_unblock_order_random``
   * - OR-02
     - The ports open after a resend has gone, but the home can see a
       core's GetS before that resend, which arrives on another network.
     - minor
     - None needed. The home acknowledges a ClusterReset with an epoch it
       has already processed and otherwise ignores it (``interface.rst``,
       rule 9 of the home).
     - ``top_reset_ack_resend``, ``tlm_selftest``
   * - OR-03
     - Open questions on the log: whether one corrupted Data is reported by
       the port and by the RAC, which of a bank's reports of one cycle is
       kept, and whether a source that reports every cycle hides the others.
     - minor
     - None needed. The RAC checks only messages that passed the port
       checks, so the Data gives one record. A bank reports at most one
       record a cycle. Every report is counted in its class, and a record
       that the log cannot keep counts as overflow. The fault target counts
       by class.
     - ``top_log_same_cycle``, ``top_faults``
   * - OR-04
     - Core A's port takes a beat a cycle and its IDs 1 to 7 keep hitting.
       Its replay of ID 0 is loaded only after a cycle with a free slot,
       but a new request of A takes that slot first, so the replay is given
       back every time and ID 0 waits without bound.
     - serious
     - The tracker shows ingress, per core, that a replay or completion of
       the core was given back (``given_back``), and ingress leaves that
       core's new requests out of the picks until it is taken.
     - ``io_core_ingress`` (``left_out_check``), ``tracker``
       (``case_full_core_replay``)
   * - OR-05
     - Core A's port stays closed and its write-back waits at P0. It asks
       for a slot every other cycle, so the pass in P1 cannot ask, reaches
       P2 without a slot and retries, and a retry eight cycles later can
       meet the same phase every time.
     - serious
     - A write-back of a core whose ``rsp_full`` is set does not ask.
     - ``bank`` (``test_closed_writeback``)
   * - OR-06
     - The two changes to the RAC's request offers were written separately
       and stated different conditions for sending an entry's next request.
     - serious
     - One text, with the order of offers and the condition that the
       previous request's Unblock has been transferred on the port.
     - ``rac``, ``top_remote_bw``, ``top_unblock_order_random``
   * - OR-07
     - A miss offered from P2 is not taken, is held, and the entry is set to
       ``R_SEND`` by its event. If the held offer is taken later and the
       entry stays in ``R_SEND``, the same GetS leaves twice.
     - serious
     - None needed. An entry goes to ``R_WAIT`` in the cycle any offer of it
       is taken, held or not.
     - ``rac``, ``bd_rac_chk``
   * - OR-08
     - "At ``ESC_THRESHOLD`` attempts the flag is set" and "the entry keeps
       the flag decided in P2" read as if a request with a threshold above 0
       never escalates.
     - minor
     - The text now says that attempts numbered ``ESC_THRESHOLD`` and above
       are escalated, and that a request stays escalated once it was.
     - ``rac``, ``top_esc_threshold_write``, ``top_nack8``

Review of the tag write register, registered ingress offers and early RAC requests
----------------------------------------------------------------------------------

The change that moves a fill's tag write into a register written in an idle
P0 cycle, lets a new request pass a fill in the fill's first cycle on offer,
offers each bank's new requests from ingress registers with a ``cancel`` of a
request that fails its check, and lets a RAC entry send its next request
before its previous Unblock was reviewed from the requirements and the
changed sections of ``design.rst`` and ``interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-01
     - Two fills to one set issue a cycle apart. The second reads the set
       from the array before the first has written it, is held in P1 while
       the first loads the tag register, and the register drains into the
       array during the hold. Read as bypassing only P0 reads of the
       register's set, the second fill would write back the set without the
       first fill's tag.
     - serious
     - A pass in P1 takes a fill's new tags into its own copy when the fill
       loads the register, as it does for the directory write, and a P0 read
       in the fill's own P2 cycle takes them too. The text now says so.
     - ``bank`` (fills back to back to one set with reads between, 16
       timings), ``bd_bank_chk`` ``a_tag_view``, ``a_tag_reg_latest``
   * - TR-02
     - An entry's next request leaves before the previous Unblock, which the
       fabric holds back. The new Data arrives with every direct-path
       condition met and overwrites the old Unblock's tag, so that Unblock
       is never sent and the home keeps the line busy.
     - serious
     - The direct path is taken only when nothing of the entry's previous
       request is kept, its Unblock tag included. Otherwise the answer waits
       in the line buffer for the fill engine, which takes it once the old
       Unblock has left. The text now says so.
     - ``rac`` (answers that arrive before the previous Unblock left),
       ``bd_rac_chk`` ``a_fill_after_unblock``, ``a_unblock_order``, the
       ``bd_rac`` proof
   * - TR-03
     - The next miss of an entry is decided while the previous request's
       fill pass still waits for P0. When that fill pass is taken, the RAC
       closes the merges of the new request, so readers of the new line
       cannot merge.
     - minor
     - None in the RTL, which closes the merges only when the owner's
       response is written, in the cycle its fill pass is offered. The text
       named the fill pass taken by P0 as well, and now names only the
       owner's response.
     - ``rac``, ``top_remote_merge_full_buffer``
   * - TR-04
     - At 0.5 line a cycle the remote read loop has about one cycle of
       slack, and one port cycle of contention a read on average takes most
       of it.
     - minor
     - None in the design. ``design.rst`` (Budgets) gives the loop and the
       measured cycles of each step.
     - ``top_remote_random``, ``top_remote_random_reduced``
   * - TR-05
     - "Goes after a new request" can be read as dropping a fill below
       every source, and the order of fills against poison updates is not
       stated.
     - minor
     - The text now says that only new requests pass a fill, only in its
       first cycle on offer, and that poison updates rank above every
       source.
     - ``bank``, ``bd_bank_chk``
   * - TR-06
     - Whether a pass killed by ``cancel`` still takes part in the set hazard
       and how a ``cancel`` meets a pass held in P1 is not stated.
     - minor
     - The text now says that the pass is marked dead whether P1 holds or
       not, and goes on through P4 as a dead pass in the set hazard.
     - ``bank``, ``io_core_ingress``
   * - TR-07
     - When a REQ or DAT message held behind an Unblock is let go, and
       whether a retry of a held line may come later than *d* + 3 cycles,
       is not stated for the ports.
     - minor
     - None. The hold and its release are unchanged by this change and are
       given in ``design.rst`` (Fabric ports).
     - ``top_unblock_order_random``
