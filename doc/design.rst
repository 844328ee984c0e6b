Bundaberg-L2 microarchitecture
==============================

Bundaberg-L2 is the shared L2 and coherence controller of one eight-core
cluster. It holds 1 MiB in 64-byte lines, 16 ways, inclusive of the eight L1s,
with an exact directory entry for every line. The 256 KiB build (``BD_REDUCED``)
keeps every unit and interface and has 64 sets per bank instead of 256. What
is seen at the ports is specified in ``interface.rst``. This document describes
how the block is built and the contracts between its units.

Block diagram
-------------

::

     core REQ/SRSP x8                                   fabric FWD/RSP/DAT in
          |                                                     |
   +------v-------+   new requests, write-backs          +------v------+
   | core ingress |------------------------+             | fabric in   |
   +------+-------+                        |             | CRC, checks |
          | GrantAck, snoop responses      |             +--+---+---+--+
          v                                v                |   |   |
   +-------------+  lookups, events  +-----------+  x4      |   |   |
   |   tracker   |<----------------->|   bank    |<---------+   |   |
   |  64 entries |  replays, snoops  | P0 .. P4  |  forwards    |   |
   +------+------+ ----------------->| tags, dir |<------+      |   |
          |                          | data ECC  |       |      |   |
          |                          +--+-----+--+  +----+----+ |   |
          |              fills          |     |     | forward | |   |
          |          +------------------+     |     | handler |<+   |
          |          |                        |     |  16     |     |
          |     +----v----+  PutM  +-------+  |     +----+----+     |
          |     |   RAC   |        |  WBB  |<-+          |          |
          |     | 64 + 64 |<-------|  16   |-------------+          |
          |     | buffers |<--------------------------------------- +
          |     +----+----+        +---+---+          |
          |          |                 |              |
   +------v------+   |          +------v--------------v--+
   | core egress |<--+          |       fabric out       |
   | RSP, SNP x8 |<-- banks     |    REQ / RSP / DAT     |
   +-------------+              +------------------------+

   APB3 --> registers, error log, counters, reset controller --> irq

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Role
   * - core ingress
     - ``bd_core_ingress``, ``bd_core_srsp`` (one a core)
     - per-core request slots by transaction ID, request checks, bank hash,
       SRSP queues and beat assembly, in-order retirement of each core's SRSP
   * - core egress
     - ``bd_core_egress``, ``bd_rsp_buffer``
     - per-core response buffers of five lines with reservation, snoop queues
   * - bank (x4)
     - ``bd_bank``, ``bd_bank_front``, ``bd_bank_back``
     - P0 to P4, tag SRAM, directory register file, pseudo-LRU, data array
   * - tracker
     - ``bd_tracker`` with ``bd_trk_entry``, ``bd_trk_lookup``,
       ``bd_trk_release``, ``bd_trk_snoop``, ``bd_trk_srsp``,
       ``bd_trk_pass``, ``bd_trk_age`` and ``bd_trk_oldest``
     - 64 entries, line locks, wait lists, snoop collection, GrantAck,
       control only
   * - snoop data buffer
     - ``bd_snp_data``
     - the line of each snoop response with data, one line per tracker
       entry, and the data of the tracker's completion passes
   * - remote access cache
     - ``bd_rac`` with ``bd_rac_req``, ``bd_rac_check``, ``bd_rac_fill``
     - GetS/GetX/Upg to the home and Nack retry (``bd_rac_req``), answer
       checks and their error reports (``bd_rac_check``), line buffers, fills,
       readers and Unblock (``bd_rac_fill``)
   * - write-back buffer
     - ``bd_wbb``
     - dirty victims from PutM to WbAck, serves forwards
   * - forward handler
     - ``bd_fwd`` with ``bd_fwd_intake``, ``bd_fwd_recall``,
       ``bd_fwd_answer`` and ``bd_fwd_window``
     - FwdGetS, FwdGetX and Inv, sequence window, recalls, answers
   * - fabric in, fabric out
     - ``bd_fab_in``, ``bd_fab_out``
     - CRC, format, destination and epoch checks, vnet arbitration, CRC
       generation, order of messages after a line's Unblock
   * - registers
     - ``bd_regs``, ``bd_err_log``, ``bd_reset_ctl``
     - APB3, error log and counters, interrupt, directory sweep, ClusterReset,
       epoch

Every unit is joined to the others by the interfaces in ``rtl/if`` and the
shared definitions in ``rtl/bd_pkg.sv``. The top level ``bd_l2`` has flat
ports only.

Address split
-------------

The line address is PA[45:6] (``line_addr_t``, 40 bits). Bits [1:0] of the
line address XORed with bits [11:10], [13:12] and [15:14] select the bank
(``addr_bank``). The set is line-address bits [9:2] (PA[15:8]) in the full
build and [7:2] in the reduced one (``addr_set``). The tag is every bit above
the set (``addr_tag``), 30 bits full and 32 reduced, so bank, set and tag give
back the address (``make_addr``) and no two lines alias.

Transaction resources
---------------------

A tracker entry is indexed by {core, transaction ID}, so every request has its
entry the moment it is accepted. A RAC entry is indexed by the tracker entry
that owns the miss. An owner has at most one request outstanding at the home,
so the RAC never runs out of entries and allocation needs no arbitration.
Readers merged onto a pending GetS keep their own tracker entries and are
served from the owner's RAC line buffer.

Bank pipeline
-------------

P0 takes at most one pass a cycle, from these sources in falling priority:

1. RAC fills (``PASS_FILL``, the fill register before the fill engine) and
   tracker completions (``PASS_SNPDONE``, ``PASS_EVICT``), fills first
2. forwards (``PASS_FWD``, ``PASS_FWDDONE``)
3. L1 write-backs (``PASS_WB``)
4. tracker replays (``PASS_REQ`` with ``replay`` set)
5. new requests from ingress (``bd_req_if``)

A fill in its first cycle on offer from the fill register goes after a new
request (only new requests pass it), and from its second cycle it ranks as
listed again. Poison updates (see below) rank above every source. A new request then reaches P2 without the
fill's cycle, and the fill waits at most one cycle for it. The fill's line is
locked from the Data answer on (see `Cases at the fill`_), so a pass that goes
ahead of the fill cannot use the line.

New requests are granted at least one cycle in eight when they are waiting,
so a stream of higher-priority passes cannot starve them. A pass that may
need a response line gets its slot as described in `Response reservations`_.

A new request from ingress is offered from ingress registers. When it was
offered straight from a core's port register, ingress checks it against the
tracker in the cycle the bank takes it and, if the check fails, asserts
``cancel`` in the next cycle. The bank then marks the pass in P1 dead,
whether P1 advances or holds in that cycle. A dead pass goes on through P2 to
P4 and takes part in the set hazard like any other, but makes no event,
writes nothing and gives back any response slot it holds in P4, as a pass
that found no use for its slot does.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - arbitration, tag SRAM read of the set, directory read
   * - P1
     - 16-way compare, line-lock and write-back buffer lookup (``bd_lookup_if``),
       hazard check against P2 to P4 of the same set
   * - P2
     - decode, directory and pseudo-LRU write, victim choice, data-array access,
       event to the other units (``bd_evt_if``)
   * - P3
     - data out of the array, SECDED check
   * - P4
     - line to the core's response buffer, the write-back buffer or the
       forward handler

Snoop responses change the directory only through the completion pass in P2,
never on arrival, so a pass in flight never reads an entry that a response has
changed under it. A pass in P1 whose set matches a pass in P2, P3 or P4 is held in P1 and the
pipeline behind it stalls until the set is clear, because the lock and
write-back buffer state it sees may not yet include the effect of the older
pass. The directory register file is written in P2 and read in P0, so passes
to the same set in flight are bypassed from the P2 write.

A fill writes its set's tags (the whole set, as the tag macro has no write
mask) into a tag write register in its P2 cycle. The register is written to
the tag array in the next cycle in which P0 issues nothing, so the single
port of the array costs P0 no cycle while the bank has idle cycles. A P0
read of the set held in the register takes the register's tags instead of
the array's, a P0 read in the fill's own P2 cycle takes the fill's new tags,
and a pass that is already in P1 when the register loads takes the new tags
into its own copy, as it does for a directory write, so a pass
held in P1 never writes back a set older than the register. Only a fill that reaches P2
while the register still holds an earlier fill's set closes P0, for the one
cycle in which the older tags are written and the new ones take the
register. A cache reset clears the register with the directory sweep, which
leaves every way invalid.

Besides the P1 address and valid, which the forward handler and the
write-back buffer look up, every bank presents on ``bd_lookup_if`` the pass
that enters P1 at the next clock edge: ``p1_load`` (the P1 register loads),
``p1_next_addr`` (the address it loads) and ``p1_next_valid`` (the P1 valid
after the edge). The tracker keeps its own copy of each bank's P1 address and
valid from these, so its lookup answers come from its own registers (see
`Lookups`_).

The front of the pipeline (``bd_bank_front``) holds P0 and P1 with the tag
and directory arrays, the pseudo-LRU and the hazard hold. The back
(``bd_bank_back``) holds P2 to P4 with the decode, the data array and the
outputs. They are joined by ``bd_bank_pipe_if``, which carries the P2 pass
to the back and returns the P2 writes, the sets in P3 and P4 and the poison
updates to the front.

A double error found in P3 on a line whose directory poison bit is clear
queues a poison update, a pass of its own (``PASS_POISON``) that sets the bit
in P2. Every such read queues its own update. The back keeps four, which is
enough because an update wins every pick at P0 and new requests are not
promoted by their share while one waits, so only the three passes behind the
failing read can add more. A data write to the way drops a pending update,
because the poison belonged to the data that was there before.

Pass decode in P2
-----------------

The P1 lookup tells whether the line is locked by a tracker entry, locked by a
forward entry, in a remote phase, mergeable (a GetS of an RdS owner pending at
the home), or in the write-back buffer. It also returns the ways of the set
that a tracker or forward entry holds (``trk_locked_ways``,
``fwd_locked_ways``), which victim choice treats as busy, so a line that is
being snooped, granted or recalled is never evicted under its owner. "Held" below means locked by any
other entry. "Others" means the sharer vector without the requester.

.. list-table:: ``PASS_REQ`` (new request or replay)
   :header-rows: 1

   * - Condition
     - Action
     - Event
   * - line in the write-back buffer
     - none
     - ``EVT_WAIT`` (wait for the entry to retire)
   * - RdS, held by a mergeable owner
     - none
     - ``EVT_MERGE`` with the owner
   * - held
     - none
     - ``EVT_WAIT`` with the owner
   * - tag hit, RdS, no L1-exclusive owner other than the requester
     - data read, sharers gain requester; DataE and ``l1_excl`` if no others
       and cluster E or M, else DataS
     - ``EVT_GRANT``
   * - tag hit, RdS, another L1 holds it exclusive
     - none
     - ``EVT_SNOOP`` SnpShared to the owner
   * - tag hit, RdX (or Upg from a non-sharer), cluster E or M, no others
     - data read, sharers = requester, ``l1_excl``; DataM
     - ``EVT_GRANT``
   * - tag hit, Upg from a sharer, cluster E or M, no others
     - sharers = requester, ``l1_excl``; GrantX
     - ``EVT_GRANT``
   * - tag hit, RdX or Upg, others not empty
     - none
     - ``EVT_SNOOP`` SnpInv to the others
   * - tag hit, Upg from a sharer, cluster S, no others
     - way marked busy
     - ``EVT_MISS`` with MSG_UPG, no victim
   * - tag hit, RdX (or Upg from a non-sharer), cluster S, no others
     - way marked busy
     - ``EVT_MISS`` with MSG_GETX into the same way, no victim
   * - tag miss, a way free of busy
     - victim chosen and marked busy
     - ``EVT_MISS`` with MSG_GETS (RdS) or MSG_GETX, victim fields
   * - tag miss, every way busy
     - none
     - ``EVT_RETRY``
   * - any row that grants, with no response slot held
     - none
     - ``EVT_RETRY``

A request that meets an Upg from a non-sharer is treated as RdX, so a core
that lost its S copy to an invalidation gets data.

``PASS_SNPDONE`` first applies the snoop results: dirty data returned by an L1
is written to the array and the cluster state becomes M, SnpInv removes the
snooped cores from the sharers, SnpShared clears ``l1_excl`` and leaves the
former owner a sharer. It then decodes the request again as above with the
lock held by the pass's own entry (never ``EVT_WAIT``), so an RdX on a line
the cluster holds in S continues with ``EVT_MISS`` (Upg) once the local
sharers are gone.

``PASS_EVICT`` takes a victim out of its way after its L1 copies were
back-invalidated. If the line is dirty in the L2 (cluster M) or the pass
carries dirty L1 data, a write-back buffer entry is claimed in P2
(``bd_wbb_alloc_if``) and the line (from the pass, or read from the array) is
written to it in P4. With no free entry the event is ``EVT_RETRY`` and the
tracker issues the pass again. Otherwise the directory entry becomes I with
no sharers and stays busy (reserved for the fill), and the event is
``EVT_EVICT_DONE`` with the RAC entry.

``PASS_FILL`` installs a fill. The tag is written in the pass's own P2 cycle
(into the tag write register, see `Bank pipeline`_), the directory gets the granted state (S, E or M), the
sharers are the readers in the pass, ``l1_excl`` is set for a single reader
with E or M, and busy is cleared. The data (when present) is written to the
array. The responses to the readers leave from the RAC line buffer, not from
the bank. The event is ``EVT_FILL_DONE``, after which the RAC sends Unblock.

``PASS_WB`` writes an L1 write-back. If the tag hits and the core is the
L1-exclusive owner, the data is written, the cluster state becomes M, the
core leaves the sharers, ``l1_excl`` clears, and the pass answers WbAck. This
is done whether or not the line is locked. Otherwise the data is dropped and
``SYN_WB_NOT_OWNER`` is reported. Either way the event is ``EVT_WB_DONE``, so
ingress releases the core's next SRSP message.

``PASS_FWD`` looks up a forward. A line in the write-back buffer gives
``FWDR_WBB`` for FwdGetS and FwdGetX, and ``FWDR_NOT_HELD`` (InvAck) for Inv,
which the home sends when a FwdGetS served from the buffer left the cluster
listed as a sharer. A line held in a local phase gives ``FWDR_WAIT``. Otherwise,
with the line absent or in I, the result is ``FWDR_NOT_HELD``. A forward that
the legality table of ``interface.rst`` forbids for the line's state gives
``FWDR_ILLEGAL``. If L1 copies must be recalled (SnpShared to an exclusive
owner for FwdGetS, SnpInv to every sharer for FwdGetX and Inv) the result is
``FWDR_RECALL`` with the cores. Otherwise the result is ``FWDR_DATA``: FwdGetS
leaves the cluster in S, FwdGetX and Inv leave it in I, busy is kept, and for
FwdGetS and FwdGetX the line is read and sent in P4 on ``bd_fwd_data_if``
with the dirty flag (cluster state was M). ``PASS_FWDDONE`` is the same final
step after a recall, with the L1 data merged.

Events
------

Every bank drives one ``bd_evt_if`` from P2 (registered, so it is seen one
cycle after P2). The tracker, RAC, forward handler and ingress watch all four.
A second ``bd_evt_if`` (``p2_evt``) carries the same decision unregistered in
P2, and only the RAC watches it, for ``EVT_MISS``.

.. list-table::
   :header-rows: 1

   * - Event
     - Fields used
     - Taken by
   * - ``EVT_GRANT``
     - trk
     - tracker: awaits GrantAck, line locked (local)
   * - ``EVT_WAIT``
     - trk, owner, owner_is_fwd, wbb (when waiting for a buffer entry)
     - tracker: joins the line's wait list
   * - ``EVT_MERGE``
     - trk, owner
     - tracker and RAC: reader joins the owner's fill, or replays if the
       owner's merges are closed
   * - ``EVT_SNOOP``
     - trk, snp_op, cores
     - tracker: sends snoops, then ``PASS_SNPDONE``
   * - ``EVT_MISS``
     - trk, msg_type, way, victim fields
     - tracker: remote phase, victim lock; RAC: request to the home
   * - ``EVT_EVICT_DONE``
     - trk, rac, wbb
     - tracker: victim lock released; RAC: victim out
   * - ``EVT_FILL_DONE``
     - trk, rac, addr, way
     - RAC: Unblock; tracker: readers await GrantAck, release records stop
       waiting for the fill
   * - ``EVT_WB_DONE``
     - addr, cores (the writing core)
     - ingress: next SRSP message of that core may go
   * - ``EVT_FWD_RESULT``
     - fwd, fwd_result, owner, cores, snp_op, wbb, dirty
     - forward handler; tracker for ``FWDR_WAIT``
   * - ``EVT_RETRY``
     - trk, kind of pass in msg_type
     - tracker: replays later (every way busy, no write-back buffer entry
       for an eviction, or no response slot)

Tracker
-------

An entry moves through these states: idle, queued (accepted by ingress, not
yet decoded), waiting (on a line's wait list, for a write-back buffer entry,
or for a retry), replaying (pass offered to the bank), snooping (line locked,
snoops out), missing (line locked, request at the home, optionally a victim
locked), merged (attached to another entry's fill), granted (data sent,
GrantAck awaited).

A line is locked while an entry is snooping, missing or granted on it, while a
victim is locked by a missing entry, and while a forward entry recalls it. The
phase is remote only while a missing entry waits for the home and its RAC
entry has no data (``rac_filling`` clear). Everything else is local. Readers
merged onto a fill keep the line locked until the last GrantAck.

Waiters on a line are woken oldest first when the lock is released. A forward
that waits on a line goes behind the waiters already queued whose request the
cluster's state for the line satisfies (RdS when the cluster holds S, E or M,
any request when it holds E or M) and ahead of the rest. A waiting forward is
also woken when its line goes remote (the owner's ``EVT_MISS``) and whenever a
release leaves only remote-phase locks on the line, because the home may be
holding the owner's request until the forward is answered. An entry waiting for
a write-back buffer entry replays when an entry of its bank retires. An entry
told ``EVT_RETRY`` replays after eight cycles.

Each bank has one replay register in the tracker, loaded round-robin from the
entries that replay in that bank. An entry is not loaded while its core's
response buffer was full (``rsp_full``) in the cycle before, and a replay that
the bank does not take while its core is full goes back to its entry and
gives the register to the next. A core that does not take its responses
therefore never holds back the replays of other cores.

Each bank's completion register is loaded and given back in the same way. A
``PASS_SNPDONE`` is not picked while its core was full in the cycle before,
and one that the bank does not take while its core is full returns its entry
to snooping with no snoops pending, so it is picked again later. A
``PASS_EVICT`` needs no response line and is never given back.

The banks pick new requests on the current ``rsp_full`` while the tracker
loads on the registered one, so a core's new requests could take every slot
that frees in its buffer and leave its own replay given back for ever. To
avoid this the tracker keeps, per entry, whether its replay or completion was
given back and not yet taken by the bank, and shows ingress one registered bit
per core (``given_back``). Ingress leaves the new requests of such a core out
of every bank's pick until the bit clears.

No timing path runs through the tracker from an input port to an output
port. Every output is formed from the tracker's own registers, and every
input ends in them. The units around it keep their side of each port as
before, so the port budgets of the constraints hold for the tracker's own
layout. The three places where an input used to reach an output are the P1
lookups, the SRSP handshake and the GrantAck wait that ingress reads, and
they are built as described below.

Lookups
~~~~~~~

Each bank's lookup is answered from two registers of the tracker: a copy of
the bank's P1 address and valid, loaded from ``p1_next_addr`` when
``p1_load`` is set and from ``p1_next_valid`` every cycle, and cleared by
``rst_n`` as the bank's P1 valid is. A P1 pass held by the set hazard does
not load, so the copy holds its address as P1 does. The answers (``trk_hit``,
``trk_owner``, ``trk_remote``, ``trk_mergeable`` and ``trk_locked_ways``)
are the same functions of the entries as before, taken over the copy, and
reach the bank in the P1 cycle. The bank takes the first four into P2 and the
locked ways into victim choice in P1, as before, so the hit latency does not
change.

A lookup also needs ``rac_filling`` of the owner, which the RAC forms from
its own registers. The tracker registers it (``filling_q``) and the lookup
uses the copy, so a missing entry's line turns local in the lookups one cycle
after ``rac_filling`` sets, and turns remote one cycle after it clears. The
late turn to local lengthens by one cycle the window in which a lookup calls
the line of an answer that was already taken remote. That window is two
cycles (cycles D + 1 and D + 2 of `Answers`_). No legal forward or Inv for
the line can reach P1 in it, because the home opens no transaction on the
line until this cluster's Unblock, which follows ``EVT_FILL_DONE``. A
forward that a faulty home sends then acts at once, finds the line not yet
installed and is answered NackSD or InvAck, which changes no line. A reader
whose lookup falls in the window is told mergeable, and its merge is refused
because the owner's merges closed in cycle D + 2, so it replays. The late
turn to remote at a new ``EVT_MISS`` is never seen, because the set hazard
holds every pass to the line in P1 until the miss has left P4, and by then the
copy has cleared. The release engines read ``rac_filling`` directly, since
it only reaches their registers.

SRSP intake
~~~~~~~~~~~

Each core's SRSP messages (snoop responses and GrantAcks, whose beats ingress
has already assembled into one message, and without their data) are taken
into an intake register of the tracker. Ingress still holds a snoop response
or GrantAck behind an earlier WbData of its core until that WbData's
``EVT_WB_DONE``, so the intake register only ever sees messages that may take
effect. The register is ready when
it is empty or when its message leaves in the same cycle, and whether it
leaves is decided from the tracker's registers only. For this the GrantAck
check reads a registered copy of ``rac_served`` (``served_q``). The copy sets
one cycle after ``rac_served`` and clears with it, at the ``EVT_MISS`` or
``EVT_MERGE`` of the entry's next request, so a new request is never shown
as served for its predecessor. A snoop response is checked, and a GrantAck
that will be reported is taken, only while its core's error record is free. A GrantAck cannot reach the check before the copy is set,
because ``rac_served`` sets in the cycle after the RAC writes the response
line, the core's second beat leaves in that cycle at the earliest, and the
check comes a cycle after the GrantAck's handshake. The ``await_ack`` that
ingress reads uses the same copy. The checks and effects
described below are made from the intake register, one cycle after the
handshake. A snoop response leaves the register when it is checked (one check
a cycle, round-robin over the cores). A GrantAck leaves when it is taken or
reported, and waits in the register while its release record or victim lock
is still being handed on.

The snoop data buffer captures the data of every core's SRSP message in the
cycle of the handshake (see `Snoop data buffer`_). When a snoop response with
data counts, the tracker tells the buffer in the same cycle to write that
core's captured line into the entry's line, and keeps the response's poison
in the entry. A completion pass is chosen only when the pending-snoop vector
is empty, which is after the cycle in which the last response counted, so the
pass never reads a line before its last write.

Ingress and the tracker are reset together by ``rst_n``. A message handed
over in a cycle in which ``rst_n`` is asserted is lost with the rest of the
cache's state, and the SRSP ports of the block are closed from the first
cycle of the reset, so no core's message is accepted and then lost.

A GrantAck for entry e, with the address of the entry's request, is taken by
the tracker when all of these hold:

* the entry is granted, or it is missing or merged and ``rac_served[e]`` is
  set (the RAC has written its line and the fill pass may still be in the
  bank)
* the entry's release record holds no line lock (``rel_main`` clear) and its
  victim lock is released (``release_victim`` clear)

If the address matches and only the second condition fails, the GrantAck
waits in the intake register. Every other GrantAck is reported
(``SYN_GRANTACK_NONE``) and dropped.

The entry is idle in the cycle after its GrantAck is taken. Ingress sees the
GrantAck earlier: in the cycle the GrantAck is taken from the intake
register, the tracker already reports the entry to ingress as it will be in
the next cycle (``busy`` and ``await_ack`` clear, ``rel_main`` set and
``rel_addr`` the entry's line), from its registers. A request on that ID can
therefore be accepted in that cycle, as before the intake register was
added. An entry whose GrantAck is taken in the cycle it is allocated keeps
the finished request's lock in its release record and takes the new request.
The line lock moves into the entry's release record, which allocation leaves
alone:

.. list-table::
   :header-rows: 1

   * - Field
     - Loaded when the GrantAck is taken
     - Changed later
   * - ``rel_main``
     - set
     - cleared when the release engine hands the line on (``main_done``)
   * - ``rel_addr``
     - the entry's line address
     -
   * - ``rel_way``
     - the entry's way, or ``evt.way`` when the ``EVT_FILL_DONE`` of the
       entry's fill is seen in the same cycle
     - loaded from ``evt.way`` by the ``EVT_FILL_DONE`` that clears
       ``rel_fill_wait``
   * - ``rel_fill_wait``
     - set if the entry was missing or merged and no ``EVT_FILL_DONE`` for its
       fill is seen in the same cycle
     - cleared by ``EVT_FILL_DONE`` with ``evt.rac`` equal to
       ``rel_fill_rac`` and ``evt.addr`` equal to ``rel_addr``
   * - ``rel_fill_rac``
     - e for a missing entry, its owner for a merged one
     -

The victim lock (``release_victim``, ``victim_addr``, ``victim_way``) is kept
the same way and is also left alone by allocation. A release record holds its
line like a lock of entry e: the P1 lookup finds it by ``rel_addr`` (local,
never remote or mergeable), ``rel_way`` is kept out of victim choice in its
set, and the release engine offers it as a token once ``rel_fill_wait`` is
clear. While ``rel_fill_wait`` is set the way is kept out by its busy bit
instead, because a merged reader's record learns its way only from the fill's
event. ``EVT_FILL_DONE`` changes the state of a missing entry only if the
entry's address matches, so a new request on a freed entry never takes the
previous fill's event. A GrantAck and the ``EVT_FILL_DONE`` of its fill in the
same cycle leave the entry idle with ``rel_fill_wait`` clear.

Each bank has a release engine of three stages. Stage A picks one released
lock of its bank a cycle (a release record whose fill is in, or a released
victim lock) and registers the pick. Stage S selects the picked lock's line
and registers it, or registers the line of a finished forward or of an
``EVT_MISS`` seen in that cycle, which go ahead of a pick (stage A then
holds its pick). Stage B compares the line with every entry's lines and hands
it on to the oldest waiter when no other lock remains. A lock is handed on
two cycles after it is picked, one more than before, because selecting a
line out of 128 and comparing it with every entry did not fit one cycle
across the tracker's layout. A picked lock counts as released only in stage
B, so it keeps the line held in every lookup until then, and it is not
offered again while it is in stage S or B. A wait that the bank decides from
a lookup in the cycle of stage B or in the cycle before arrives one or two
cycles after stage B, and is taken from the engine's record of recent
releases, which must therefore keep at least the last two. Stage S does not
widen this window, because every lookup shows the lock until stage B. An
engine names only lines of its own bank, so each line that an entry keeps
(its request's line, its release record's line and its victim's line) is
compared once, with the line of the engine of that line's bank, and the four
engines share these compares. The tracker checker asserts that a forward
result or ``EVT_MISS`` of a bank names a line of that bank, and that a held
victim lies in its entry's bank.

A new request of entry e never meets e's own release record. The tracker
gives ingress ``rel_main`` and ``rel_addr`` of every entry
(``bd_trk_alloc_if``), and a request whose entry's release record still holds
the request's line waits in the port register until ``rel_main`` clears.
Without this the request would find its own entry as the line's holder, which
the decode reads as a wait for a write-back buffer entry.

An entry awaits its GrantAck (``await_ack``, which holds a request on that ID
in the ingress port register) while it is granted, or missing or merged with
``rac_served`` set. A GrantAck that is queued behind a WbData of the same
core is taken only after that WbData's ``EVT_WB_DONE``, so the entry frees
then, and a request on that ID waits in the port register until it has.

No snoop or recall for a line can be sent while the line is locked, and the
lock moves from the entry to its release record without a gap, so a core
never sees a snoop for a line before its GrantAck for the line has been
taken. A snoop response and a GrantAck of one core come in arrival order on
its SRSP channel and neither passes the other.

``EVT_MERGE`` makes a queued entry merged unless ``rac_merge_closed`` of the
owner is set in that cycle. Then the entry replays after eight cycles, as for
``EVT_RETRY``, and the RAC ignores the merge.

A snoop response counts only when its core's bit is set in the entry's
pending-snoop vector and its line address matches. The bit is then cleared.
When the vector is empty the completion pass is offered.

Snoop data buffer
-----------------

``bd_snp_data`` holds the data of snoop responses, one line per tracker
entry, on the regfile macros of the 1R1W wrapper. It has no control of its
own. It captures each core's SRSP data in a register of that core in the
cycle of the handshake on the core's SRSP channel. It writes a core's
captured line into an entry's line when the tracker asks in the same cycle
(``bd_snp_data_if``: write, entry and core). It reads an entry's line when
the tracker picks that entry's completion pass, and loads the line into the
data register of the pass's bank in the cycle the tracker loads the pass into
that bank's slot, or zeros when the pass carries no data. The banks' pass
inputs are unchanged: at the top level each bank's completion pass is the
tracker's pass with the data register of that bank, and each replay pass is
the tracker's replay with zero data. The buffer's ports therefore end in
registers or in the regfiles, and no path runs through it from an input to
an output.

Remote access cache
-------------------

RAC entry r belongs to tracker entry r. It sends GetS, GetX or Upg with a
requester tag of {cluster, epoch, r, generation, attempt, escalated}. The
generation advances at each allocation. The attempt advances at each retry. A
Nack starts a backoff drawn from a 16-bit LFSR in a window that starts at
``BACKOFF_BASE`` and doubles per attempt up to 256 cycles. Attempts numbered
``ESC_THRESHOLD`` and above are escalated, by the register's value when the
attempt is decided, and retry within the base window. A request that was sent
escalated stays escalated until it ends.

Entry r holds the current request of tracker entry r and, separately, what is
left of its previous one once that request's fill has been loaded: the tag
for its Unblock, whether its fill is done, and the readers still to be served
from line buffer r. The two lists of readers (those merged on the current
request, and those of the previous one still to be served) are kept apart.
Every status the RAC gives the tracker refers to the current request.

Requests
~~~~~~~~

A miss is offered to the fabric in the cycle the bank decides it. Besides its
registered event, every bank presents its P2 decision unregistered on a second
``bd_evt_if`` (``p2_evt``), of which the RAC uses only ``EVT_MISS``. The
request carries generation ``gen + 1`` and attempt 0, and its escalation flag
is set only if ``ESC_THRESHOLD`` is 0 in that P2 cycle. The entry keeps the
flag decided there, so a write of the register after P2 does not change the
first attempt, and an escalated first attempt keeps its retries escalated.

The REQ port register takes one request a cycle. The RAC offers the first of
these:

1. an offer that was not taken in the cycle before, unchanged
2. an entry in ``R_RETRY`` (a retry whose backoff has ended), round-robin,
   from registered state
3. an entry in ``R_SEND`` (a miss still to be sent), round-robin, from
   registered state
4. a miss decided in the previous cycle's P2 and not offered then, from its
   bank's registered event, lowest bank first
5. a miss decided in this cycle's P2, lowest bank first

A miss of entry r is offered only once the previous request of r has its
fill done and its readers served, so line buffer r is never written while a
reader or a fill still needs the old line. The previous request's Unblock may
still be due, because it concerns another line and the home takes the next
generation as soon as it has opened the previous one's transaction
(``interface.rst``, rule 8 of the home). Its tag and line stay in the entry
until the fabric out reports the Unblock transferred on the RSP port, with
its entry (``bd_line_hold_if``). Until then an answer to the new request is
kept in line buffer r and waits for the fill engine, which takes it only
once the old tag has left, and the entry's Unblocks therefore leave in the
order of its requests. A request for a line whose Unblock has not yet left,
of this entry or of another, is held by the fabric out (see `Fabric
ports`_). The fabric out forms the CRC in the
cycle of the offer and loads the REQ port register (see `Fabric ports`_). A
miss offered from P2 is therefore on the port in the cycle after P2, and one
offered from its registered event a cycle later. In the cycle after P2 the
registered ``EVT_MISS`` sets up the entry, in ``R_WAIT`` if its request was
taken by the end of that cycle and in ``R_SEND`` otherwise.

A Nack taken on the RSP port in cycle N is checked in cycle N + 1, which
starts the backoff of d cycles. The entry enters ``R_RETRY`` in cycle N + 2 +
d and its retry is on the REQ port in cycle N + 3 + d. Retries go ahead of
misses, so only an offer the port did not take or another retry can delay
it.

Answers
~~~~~~~

A Data answer is checked in the cycle it is on the DAT port (cycle D), in
parallel with the port checks of the fabric in: entry in ``R_WAIT``,
generation and attempt, address, and a grant that fits the request. The
checks read the fields of entry r through the one-hot decode of the tag's
entry field. Whether the direct path may take the answer is decided in the
same cycle (victim out, nothing of the previous request of r still kept, its
Unblock tag included), and both results
are registered with the message. In cycle D + 1 the answer is taken when the
port checks and the RAC checks passed and no other answer for r was taken in
cycle D. Any other Data writes nothing and is dropped, logged and counted.
Nack and GrantX are checked in the cycle after the port, from the fabric-in
register.

The RAC asks for a slot of the owner's core in cycle D, from the message on
the port, and holds it into cycle D + 1. A Data answer that is taken goes the
direct path when, in cycle D + 1, the fill register of the line's bank is
empty, the fill engine's stage B is empty, and the slot was granted (all three
from registers). Then, in cycle D + 1:

* the owner's response line is written into its core's response buffer, and
  the egress presents its beat 0 in that cycle if the core has no older line
  waiting
* ``PASS_FILL`` is offered to the line's bank with the line, its poison bit,
  the way, the grant, and as ``cores`` the owner and the readers merged so
  far, and is loaded into the bank's fill register if P0 does not take it
* the line is written into line buffer r
* the request's tag is kept for the Unblock, and the entry's current request
  is free

The owner's response is DataS if a reader has merged by then or the grant is
S, DataE for a single reader granted E, and DataM for GetX and Upg. Both
beats carry the answer's poison bit. A fill register is offered to P0 from
the cycle after it is loaded, and fills take P0 in the order that `Bank
pipeline`_ gives.

Otherwise the answer is written into line buffer r with its poison bit, and
the fill engine takes it. Stage A takes an owner only once its victim is out,
then reserves a response line for the owner and reads the buffer. Stage B
writes the owner's response and offers ``PASS_FILL`` in the same cycle, as
soon as the fill register of the line's bank is empty, and the pass is loaded
into that register if P0 does not take it. Stage B does not wait for P0,
because the owner's beat 0 can leave in the write cycle and the bank's
arbitration (which ``rst_n`` closes) would then lie on a path from an input
port to an output port. A GrantX always takes the engine, without a buffer
read. Stage A does not try in a cycle in which a Data answer is on the DAT
port, and a slot asked for in that cycle is given back in the next if the
answer does not take the direct path. A Data answer to an Upg (the Upg lost its race at the
home) fills the reserved way with data.

Readers
~~~~~~~

``EVT_MERGE`` adds a reader to the current request's list while its merges
are open. They close in the cycle after the owner's response is written,
which is the cycle in which its fill pass is offered, because the owner's response
(DataE or DataS) and the sharers in the fill pass are fixed then. A merge that
arrives after that is refused and the tracker replays the reader. When the
fill is loaded the list becomes the previous request's serve list. The fill
engine serves it from line buffer r in merge order, with DataS and the line's
poison bit, after the owner's response. A reader merged by the cycle the Data
answer is in the fabric-in register is in the fill pass and makes the owner's
response DataS.

Unblock and reuse
~~~~~~~~~~~~~~~~~

Unblock is offered to the fabric out at ``EVT_FILL_DONE`` with the tag kept
at the fill, and the entries' Unblocks are offered round-robin. The next miss
of r can be decided as soon as the fill is loaded, and its request is sent
once the previous request's fill is done and its readers are served (see
`Requests`_). At no load the
Unblock leaves before the next miss of the same entry reaches P2.

From the cycle after its fill is loaded until the cycle its Unblock is
transferred on the RSP port, entry r holds back every REQ and DAT message
about its line at the fabric out. The fabric out gives the RAC the line of its
REQ port register and that of the head of its DAT queue (``bd_line_hold_if``),
and the RAC compares both with the kept line of every entry in that span, and
answers ``req_hold`` and ``dat_hold`` in the same cycle. The fabric out also
compares them with the Unblocks in its RSP queue (see `Fabric ports`_).

The RAC reports to the tracker through ``bd_wake_if``. All three signals are
registered and refer to the current request of the entry.

.. list-table::
   :header-rows: 1

   * - Signal
     - Set
     - Cleared
   * - ``rac_filling[r]``
     - the cycle after a Data or GrantX answer for r is taken
     - the cycle after ``EVT_FILL_DONE`` for r, or after the next
       ``EVT_MISS`` for r, whichever comes first
   * - ``rac_served[t]``
     - the cycle after the RAC writes the response line of tracker entry t
       (owner or reader)
     - the cycle after an ``EVT_MISS`` or ``EVT_MERGE`` for t
   * - ``rac_merge_closed[r]``
     - the cycle after r's owner response is written (and its fill pass
       offered)
     - the cycle after the next ``EVT_MISS`` for r

A new request of r is therefore remote from its ``EVT_MISS`` until its own
answer arrives, whatever the previous request's fill is doing. The previous
fill's lock is held by the release record of the tracker (see `Tracker`_).

Cases at the fill
~~~~~~~~~~~~~~~~~

A reader whose P1 lookup comes one cycle before the Data answer reaches the
port merges in the cycle the answer is in the fabric-in register. It is in the
fill pass, the owner gets DataS and the reader its DataS from the line buffer
from the second cycle after. A reader looked up later gets its merge refused
and replays. Once the tracker's copy of ``rac_filling`` is set, one cycle
after ``rac_filling``, it finds the line locked and waits.

The home sends no forward or Inv for a line while this cluster's transaction
on it is open, and it opens that transaction only after every earlier forward
to this cluster for the line was answered. A forward or Inv for the line in
the cycle of the fill can therefore only be a duplicate, which the sequence
window drops, or a message sent after the Unblock. The Unblock leaves after
``EVT_FILL_DONE``, and by then the line is locked by the owner or its release
record and by every reader still awaiting its GrantAck. The forward is told
``FWDR_WAIT`` and is served when the last lock is released. Fills outrank
forwards in P0, so a forward for the line issued in the same cycle as the
fill pass goes behind it.

When the owner's core has no free response line, the answer takes the engine.
``rac_filling`` is set as on the direct path, so the line is local, and the
fill pass waits with the owner's response until stage A gets a line.

A victim that is not out keeps the answer in line buffer r, whatever the
response buffer holds. The owner's core cannot have the line yet, so its
GrantAck cannot be queued ahead of its snoop response for the victim.

Write-back buffer
-----------------

An entry is claimed by a bank in P2 of ``PASS_EVICT`` and written in P4. It
sends PutM on the DAT vnet with a tag naming the entry and its generation and
stays until a matching WbAck. Lookups in P1 find it by address. A forward
that hits it reads the line through ``bd_wbb_read_if`` with the entry and the
line address. The entry can retire and be claimed again before that read, so
the answer carries ``hit`` only if the entry still held that line when the
array was read. At retirement it signals ``wbb_retire`` so waiting requests
replay, and the entry is free for the next claim in the following cycle.

The forward read check and the WbAck check compare every entry against the
message at once and select the entry's result with a one-hot match of the
index, so no encoded index drives a 16-way multiplexer in those paths. The
entry count is the parameter ``ENTRIES`` (``NUM_WBB`` in the design, 4 in the
proofs of ``formal.rst``).

Forward handler
---------------

Sixteen entries take FwdGetS, FwdGetX and Inv after the sequence-window
check. An entry offers ``PASS_FWD``, follows the result, sends recalls as
snoops with a tag whose top bit is set, collects the responses, offers
``PASS_FWDDONE`` and sends its answers: Data to the requester and ShWb
(dirty) or ShAck (clean) to the home for FwdGetS, Data to the requester and
FwdAck for FwdGetX, InvAck for Inv, NackSD for a FwdGetS or FwdGetX to a line
the cluster no longer holds. An entry told ``FWDR_WBB`` reads the write-back
buffer, one read at a time. Waiting entries are served round-robin, so an
entry is read after at most 15 reads for other entries (``fwd_wbb_fair``). If
the read answers without ``hit``, the entry offers ``PASS_FWD`` again, and the
bank finds the line gone (``FWDR_NOT_HELD``, answered with NackSD because the
home has the PutM) or in another buffer entry.

The unit is split into four modules. ``bd_fwd`` holds the entry states, the
line store and the staging registers in front of its write port, the pass
offers and the buffer reads, and it is joined to the others by one interface
each.

.. list-table::
   :header-rows: 1

   * - Module
     - Interface
     - Contents
   * - ``bd_fwd_intake``
     - ``bd_fwd_intake_if``
     - FWD port, lowest free entry, ``bd_fwd_window``, report of a rejected
       forward
   * - ``bd_fwd_recall``
     - ``bd_fwd_recall_if``
     - recall state of each entry, snoop ports, snoop responses and their
       report, recall lock for the P1 lookups
   * - ``bd_fwd_answer``
     - ``bd_fwd_answer_if``
     - DAT register loaded from the line store, RSP pick, message headers

Bank results, snoop responses and the picks of the snoop ports, the RSP
port, the buffer read and the illegal-forward report select entry fields
with a one-hot match (AND-OR) instead of an encoded index.

Core ingress and egress
-----------------------

Each core has one port register and one request slot per transaction ID. A
request is checked (opcode, ID in use) in the cycle after it is taken at the
port, against the tracker's registered state. A request whose entry awaits
its GrantAck is held in the port register until the GrantAck is taken, and so
is a request for the line that its entry's release record still holds (see
`Tracker`_). A request that passes the check claims its tracker entry and
moves into the slot of its ID, which is free because the entry was idle. The
port register is therefore free in the next cycle whatever the banks are
doing, and a request to a busy bank never blocks the core's requests to the
others.

Each bank picks round-robin among the cores, and within a core round-robin by
ID among the slots that hold a request for the bank. A core whose response
buffer is full (``rsp_full``) is left out of every bank's pick, so a core that
does not take its responses never holds a bank. So is a core whose replay or
completion the tracker has given back (``given_back``, see `Tracker`_). With no slot of the core
waiting for the bank, the request goes from the port register straight into
P0, in the cycle after it was taken. The request offered to a bank may change
before the bank takes it, when the offered core's buffer fills or when a
request of the same core comes first in the ID order.

The offers to the banks come from ingress registers only, so no path runs
from an ingress input to a bank. The picks use copies of ``rsp_full`` and
``given_back`` registered a cycle earlier, which the banks' own ``rsp_full``
check at P0 covers. A port register is offered straight to a bank on a
verdict registered in the cycle before: the check of the request against the
tracker's status in that cycle, with the status that a GrantAck of the same
core and ID handed to the tracker in that cycle will give (entry idle, its
release record on the GrantAck's line). The real check runs in the cycle of
the offer, against the tracker's status then. It alone claims the tracker
entry and moves the request into its slot or out of the port. When the bank
took a request that the real check does not pass, ingress asserts
``cancel`` to that bank in the next cycle and the request stays in the port
register, held or reported as before. A verdict that is wrong the other way
only sends the request through its slot, a cycle later.

Each core's SRSP messages are queued and retire in arrival order. WbData beats
are assembled into a line and offered to the bank as ``PASS_WB``. Each bank
picks round-robin among the cores whose queue head is a WbData for it, and
passes over a core whose ``rsp_full`` is set unless the bank shows
``slot_held`` (it asked for the write-back's slot in the cycle before or holds
that slot), because the slot was reserved for the core on offer. Both are
taken a cycle old, so the write-back pass to the bank comes from ingress
registers. In the cycle after the ask the core was not full when the bank
asked, and later the bank's hold of the cycle before keeps the offer. Only the
head of a core's queue is ever offered, so passing a core over never reorders
its messages. A snoop
response or GrantAck behind a WbData waits for that WbData's ``EVT_WB_DONE``.
With the queue empty and no WbData in the bank, a snoop response or GrantAck
is offered to the tracker in the cycle it is taken at the port, and is queued
only if the tracker does not take it then.

Each core's response buffer (``bd_rsp_buffer``) holds five lines. Slots leave in the order their
lines were written, two beats a line. Among lines written in one cycle the
RAC's is the oldest, then the banks' in bank order. A line is on the port from
the cycle after it is written, except a data line the RAC writes while its core
has no written line waiting. Its beat 0 is on the port in the cycle it is
written, and the slot is written as usual, so it goes on with beat 1 if that
beat is taken and with beat 0 if not. A GrantX from the RAC waits for the next
cycle like a bank's line.

Response reservations
~~~~~~~~~~~~~~~~~~~~~

A writer reserves a slot of a core before it writes a line for that core,
writes it later, and may give an unused slot back (``cancel``). The four
banks and the RAC are the writers (``bd_rsp_if``). No bank's P0 issue depends
on a reservation made in the same cycle.

.. list-table::
   :header-rows: 1

   * - Writer
     - Request
     - Answer
   * - RAC
     - ``rsv_valid``, ``rsv_core`` in cycle t
     - ``rsv_grant``, ``rsv_slot`` in cycle t, from the slot states at the
       start of t. The RAC may write the slot in t.
   * - bank b
     - ``rsv_valid``, ``rsv_core`` in cycle t
     - ``rsv_grant``, ``rsv_slot`` registered, valid in t + 1 only. The slot
       is reserved from t + 1.

The banks' requests of one cycle are served after the RAC's. Requests of
several banks for one core are served in rotating order, from a pointer per
core that moves past the last bank served, so a bank cannot lose every
contended slot to a lower-numbered one. The egress also gives every writer
``rsp_full``, one bit per core, set when the core had no free slot at the
start of the cycle.

A bank asks for at most one slot a cycle, for the first of these:

1. the write-back waiting at P0, if it holds no slot, its core's ``rsp_full``
   is clear and it did not ask in the cycle before
2. the pass in P1, if it may need a line and holds no slot
3. the write-back waiting at P0, if it holds no slot and its core's
   ``rsp_full`` is clear
4. the pass issued in P0 this cycle, if it may need a line

A write-back of a full core does not ask, because no slot of that core is free
at the start of the cycle and the grant is impossible. Otherwise a closed
core's write-back would take the ask of every other cycle from the pass in
P1.

A grant goes to the pass that asked, in P1 or P2 by then. A request pass
(new or replay) and ``PASS_SNPDONE`` may need a line. They issue without a
slot and are not picked while ``rsp_full`` is set for their core. The
tracker's replay and completion registers offer no such pass, and ingress
leaves the core out of its picks from the cycle after ``rsp_full`` is set,
so the bank's own check refuses the one it may offer in that cycle. A pass that
holds no slot in P2 and would write a line is decided ``EVT_RETRY`` with no
other effect, and the tracker issues it again after eight cycles. A
write-back issues only with its slot, which the bank holds from the grant
until the write-back issues. Fills and forwards need none. A pass that holds
a slot it does not use gives it back in P4. A hit at no load asks for its
slot in P0 and has it in P1.

Fabric ports
------------

Inbound messages are checked in the cycle they arrive and registered with the
check result. The registered messages go to their units in the next cycle.
The DAT port's message is also given to the RAC in the cycle it arrives,
unchecked (``dat_port``), so that the RAC's own checks run in parallel with
the port checks. Inbound RSP and DAT are always ready once the fabric side is
open. FWD is ready while the two-entry register stage in front of the forward
handler has room, so it takes up to 18 forwards before one is answered.

Outbound messages are arbitrated round-robin per vnet, stamped with the
source node and CRC, and leave from a port register. The REQ vnet has a
single source, the RAC. A REQ offer is loaded straight into the port register,
with its CRC formed in the same cycle, when the two-entry queue in front of
the register is empty and the register is empty or its message is taken in
that cycle. Otherwise the offer goes into the queue, and ``ready`` is the
queue's space. The RSP and DAT vnets leave through a two-entry queue whose
head is the port.

The ClusterReset of the reset control enters the RSP queue like any other
message, but its ``ready`` is given only in the cycle it is transferred on the
port, and the arbiter passes it over while it waits in the queue. The reset
control therefore counts a ClusterReset as sent only once it has left the
block. Its 4,096-cycle timer starts at that transfer, and an acknowledgement taken while
a resend waits opens the ports only in the cycle after the resend is
transferred. Every other source counts its message as sent when the queue
takes it.

No message about a line leaves before that line's Unblock. The rule is kept
here for every outbound message, not by each source. A REQ message in the
port register, or a DAT message at the head of its queue, is held (its
``valid`` low) while an Unblock of the same line is in the RSP queue or while
the RAC reports one that it has not yet handed over (see `Unblock and
reuse`_). The queue's Unblocks are its head and, when it holds two messages,
the one taken last, which the fabric out keeps a copy of. A message is held
only behind an Unblock of its own line, so no other line is delayed except
behind a held message on the same vnet. A held message stops nothing else,
and an Unblock never waits for REQ or DAT, so the hold cannot deadlock. The
RSP queue keeps its order, and no answer to a forward can concern a line whose
Unblock is due, because the home sends no forward for a line while this
cluster's transaction on it is open (see `Cases at the fill`_).

Registers, log and reset control
--------------------------------

Each unit reports into the error log through its own input of ``bd_l2``
(``ERR_*``). The order of the inputs is not that of the SOURCE field, and one
input can carry records of more than one SOURCE (a bank reports as CORE or
ECC). Every report of a cycle is counted in its class. The log keeps the one
with the lowest SOURCE, and of several with that SOURCE the one on the lowest
input. Each report is compared with every other in parallel, and the record is
selected with a one-hot AND-OR.

The reset control sweeps the directory, sends the ClusterReset and opens the
ports as ``registers.rst`` specifies. It counts the ClusterReset as sent when
the fabric out gives ``ready``, which is in the cycle of the transfer on the
port (see `Fabric ports`_).

Storage
-------

Every array over 4,096 bits sits on the PDK's memory macros through the RAM
wrappers ``bd_ram_sp`` (single-port) and ``bd_ram_1r1w``. Smaller ones are
flops inside the wrappers. ``ecc.rst`` gives the tiling.

.. list-table::
   :header-rows: 1

   * - Array
     - Size (full build)
     - Wrapper
   * - data, per bank
     - 4,096 lines of eight 72-bit codewords and poison
     - single-port
   * - tags, per bank
     - 256 sets of 16 x 30 bits
     - single-port
   * - directory, per bank
     - 256 sets of 16 entries
     - 1R1W
   * - RAC line buffers
     - 64 x 513
     - 1R1W
   * - write-back buffer
     - 16 x 513
     - single-port
   * - snoop data buffer
     - 64 x 512
     - 1R1W
   * - core response buffers
     - 5 lines per core
     - flops
   * - pseudo-LRU
     - 15 bits per set
     - flops

Budgets
-------

A hit at no load is handshaked in cycle 0, registered by ingress, enters P0
in cycle 1, and writes its line into the core's response buffer from P4, so
its first beat is on the RSP port in cycle 6 (``top_hit_latency``).

The four banks take one pass a cycle each, and a core's response port moves
half a line a cycle, so eight cores reading random lines over the four banks
can reach four accesses a cycle at most. A response line holds its slot for
at least six cycles, from the grant in P1 to its second beat, so a core
needs three slots to keep its port busy. The fifth line absorbs the bursts
in which several banks answer one core at once. A pass that finds no slot
in P2 is a bank cycle lost, and a full core's requests wait in their slots
while the banks serve other cores. Write-backs count as accesses because
each takes a bank pass and answers a WbAck.

.. list-table:: Random hits of eight cores, seed 1
   :header-rows: 1

   * - Load
     - Full build
     - Reduced build
   * - RdS of 1,024 and 1,600 lines shared with another cluster
     - 3.435 and 3.411
     - 3.284 and 3.313
   * - 25% RdX on 1,024 and 1,600 lines held dirty by the cluster alone
     - 2.273 and 2.180
     - 2.243 and 2.100

The figures are accesses a cycle from ``top_hit_throughput`` and
``top_hit_throughput_reduced`` for RdS, and from ``top_hit_rdx`` and
``top_hit_rdx_reduced`` for the RdX mix. The reduced build loses about 7% of its bank
cycles to the P1 set hold, because a random pass meets one of the three
older passes in its set about four times as often with 64 sets as with 256.
The RdX mix falls short of the 3.2 of the requirements. Each core drops its
DataE copies silently, so about a third of the requests find the line still
listed for another core and need a snoop and a completion pass, and each
DataM returns as a write-back pass. A count of bank issues over the RdX runs
of ``top_hit_rdx_reduced``, which the test does not report, gave 1.3
passes an access, so even with every bank cycle used the four banks would
carry about 3.1 accesses a cycle of that mix. The banks issued in 71% of
their cycles.

Remote reads are limited by the 64 transaction IDs of the cluster: at 0.5 line
a cycle each ID must turn around in 128 cycles. The fabric round trip is 120
cycles at the ports (``interface.rst``), and the core spends two more from
its first beat to its GrantAck, which leaves the block 6. It takes 5, so one
lost cycle per read is absorbed. The table follows one remote read at no
load, with the request taken at the core port in cycle 0 and the home
answering 120 cycles after its GetS.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - request taken into the ingress port register
   * - 1
     - check against the tracker, request into P0, slot asked for
   * - 2
     - P1: tag compare and lock lookup, slot granted
   * - 3
     - P2: ``EVT_MISS``; the RAC offers GetS, the fabric out forms its CRC and
       loads the REQ port register
   * - 4
     - GetS on the REQ port and taken; ``EVT_MISS`` seen by the tracker and
       RAC; the pass gives its slot back later in P4
   * - 124
     - Data on the DAT port; port checks and RAC checks, both registered
   * - 125
     - slot granted; owner's line written into the response buffer and beat 0
       on the core RSP port; ``PASS_FILL`` in P0; line written into the line
       buffer
   * - 126
     - beat 1; fill in P1
   * - 127
     - GrantAck taken into the tracker's intake register, and the next
       request on that ID taken into the port register; fill in P2, its tag
       written in that cycle
   * - 128
     - GrantAck taken from the intake register, the entry shown to ingress
       as free with its release record; ``EVT_FILL_DONE`` seen; the next
       request checked, allocated and into P0 (cycle 1 of the next read)
   * - 129
     - entry holds the next request, line lock in its release record, which
       its bank's release engine picks; Unblock offered to the RSP vnet
   * - 130
     - Unblock on the RSP port

The block's own cycles are 3 from the request leaving the port register to
the GetS on the port, 1 from the Data to the first beat, and 1 from the
GrantAck to the next request leaving the port register, so an ID turns around
in 127 cycles. A fill puts its tags into the tag write register in its own
P2, which is the GrantAck's cycle, and the register reaches the array in a
cycle in which P0 issues nothing, so the next request of the same ID finds
P0 open even in the fill's bank. The next request's GetS does not wait for
the previous Unblock, only for the previous fill to be installed, which at
no load it is two cycles before.

These cases cost a read more cycles. They are limits of the implementation.

.. list-table::
   :header-rows: 1

   * - Case
     - Cost
   * - two new requests for one bank in one cycle
     - 1 cycle for one of them (one pass a cycle)
   * - a request that reaches P0 while a fill of its bank is on offer for its
       second cycle, or in the cycle a fill reaches P2 while the tag write
       register is loaded
     - 1 cycle (the fill goes first, or the register is written)
   * - a second miss decided in the same P2 cycle in another bank, or a miss
       decided while a miss of the previous cycle is offered
     - 1 cycle (offered from its registered event)
   * - a third miss decided in one P2 cycle, or a miss decided while a retry
       or a miss in ``R_SEND`` waits, or before the previous fill of its
       entry is installed
     - 2 cycles or more (sent from ``R_SEND``)
   * - a Data answer that finds its bank's fill register loaded
     - at least 2 cycles (fill engine)
   * - the owner's core has a line waiting in its response buffer
     - 1 cycle or more (beat 0 from the buffer)
   * - the fill's bank closes P0 in the Data's cycle, or takes a new request
       in the fill's first cycle on offer
     - none for the owner; the fill waits in the fill register

``make test`` measures the remote path with five tests. ``top_remote_bw``
streams 500 reads from each of the eight cores through a 120-cycle round
trip with answers in order, each core reading consecutive lines, so the same
request of all eight cores goes to one set of one bank.
``top_remote_random`` and ``top_remote_random_reduced`` stream 360 reads
from each core to fresh lines of random banks and sets, in the full and the
reduced build. ``top_remote_bw_reorder`` adds up to 32 cycles of jitter to
``top_remote_bw`` and reorders the answers, and ``top_remote_latency`` sends
one read at a time through an 80-cycle round trip. The rate is taken over the
middle 80% of the reads. The block's cycles are means over every read of the
run for ``top_remote_bw``, and over the reads of the middle 80% for the
random tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Lines per cycle
     - Request to GetS
     - Data to beat 0
     - GrantAck to request
   * - ``top_remote_bw``
     - 1
     - 0.504
     - 4.56
     - 1.10
     - 0.00
   * - ``top_remote_bw``
     - 2
     - 0.504
     - 5.04
     - 1.18
     - 0.00
   * - ``top_remote_bw``
     - 3
     - 0.504
     - 4.50
     - 1.03
     - 0.00
   * - ``top_remote_random``
     - 1
     - 0.5020
     - 4.34
     - 1.20
     -
   * - ``top_remote_random``
     - 2
     - 0.5013
     - 4.34
     - 1.20
     -
   * - ``top_remote_random``
     - 3
     - 0.5021
     - 4.31
     - 1.17
     -
   * - ``top_remote_random``
     - 4
     - 0.5023
     - 4.30
     - 1.17
     -
   * - ``top_remote_random_reduced``
     - 1
     - 0.5020
     - 4.41
     - 1.13
     -
   * - ``top_remote_random_reduced``
     - 2
     - 0.5014
     - 4.39
     - 1.18
     -
   * - ``top_remote_random_reduced``
     - 3
     - 0.5013
     - 4.44
     - 1.23
     -
   * - ``top_remote_random_reduced``
     - 4
     - 0.5005
     - 4.53
     - 1.23
     -
   * - ``top_remote_bw_reorder``
     - 1
     - 0.496
     - 6.14
     - 1.41
     - 0.00
   * - ``top_remote_latency``
     - 1
     -
     - 4.00
     - 1.00
     -

At no load the block takes the 5 cycles of the table above, and the first beat
of ``top_remote_latency`` comes 85.0 cycles after its request. In
``top_remote_bw`` the request column is higher mainly because all 64 IDs ask
at once at the start and the REQ port takes one GetS a cycle, and because
passes of one set are held in P1 four cycles apart.

Reads of random lines meet the target, but the block's cycles of a read in
the middle of the stream add up to 5.47 to 5.76 of the 6 that the round trip
leaves, so the margin is small. Seeds 5 to 10 of both tests, run by hand
outside the suite, gave 0.5014 to 0.5020 line per cycle in the full build
and 0.5010 to 0.5017 in the reduced one. A probe of the block's handshakes over
``top_remote_random``, seeds 1 and 4, which is not part of the tests, split
the cycles above the no-load path as follows: 0.16 to 0.18 a read between
the port register and P0 (two new requests for one bank, a fill in its
second cycle on offer, a closed P0), 0.15 to 0.17 between P2 and the
REQ port (misses that meet at the port, and misses decided before their
entry's previous fill was installed), and 0.17 to 0.20 between the Data and
the first beat (fill engine, and lines already waiting for the core). Before
the tag write register, the fill order and the early request, the same
probe found, on seed 1, 0.47 a read of misses waiting for the previous
Unblock of their entry and 0.47 of requests waiting behind a fill's two P0
cycles.

The write-back buffer frees an entry only at its WbAck, about one fabric round
trip after the PutM, so its 16 entries carry about 0.13 dirty evictions a
cycle. Fills at 0.5 line a cycle therefore stall on evictions once more than
about a quarter of the victims are dirty. This is a limit of the
specification, not of the implementation.

Timing
------

``make synth`` synthesizes both builds at 384 MHz at the slow corner, and
``synthesis.rst`` lists their figures and paths. The worst paths of the full
build are these, by the synthesis estimate of the layout
(``make synth-full``):

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - a bank's registered event through the RAC's response write to the
       egress's slot order
     - +72 ps
   * - a bank's P2 pass through the RAC's miss offer to the RAC entry state
     - +74 ps
   * - ``rst_n`` to a write enable of a forward handler regfile
     - +104 ps
   * - ``fab_dat_in_msg`` to the fabric in's DAT syndrome register
     - +126 ps

No path runs through the tracker or the snoop data buffer from an input port
to an output port, and ingress offers its requests and write-backs to the
banks from its own registers. Every unit's layout takes the port budgets of the
constraints at its own ports and signs off only the paths within the unit.
A path from one unit to another is timed whole only by the timing of the
assembled block (``make timing-assembled``), which is described in
``synthesis.rst`` with its results.

A data line that the RAC writes can have its beat 0 on the core port in the
same cycle, so the RAC decides that write from registers only. The direct
path and stage B of the fill engine never wait for P0 in the write cycle (see
`Answers`_), which keeps the bank's arbitration and ``rst_n`` off the output.
