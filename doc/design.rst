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
     - ``bd_core_ingress``
     - per-core request queues per bank, request checks, bank hash, SRSP
       queues and beat assembly, in-order retirement of each core's SRSP
   * - core egress
     - ``bd_core_egress``
     - per-core response buffers of four lines with reservation, snoop queues
   * - bank (x4)
     - ``bd_bank``
     - P0 to P4, tag SRAM, directory register file, pseudo-LRU, data array
   * - tracker
     - ``bd_tracker``
     - 64 entries, line locks, wait lists, snoop collection, GrantAck
   * - remote access cache
     - ``bd_rac``
     - GetS/GetX/Upg to the home, line buffers, NACK retry, fills, Unblock
   * - write-back buffer
     - ``bd_wbb``
     - dirty victims from PutM to WbAck, serves forwards
   * - forward handler
     - ``bd_fwd``
     - FwdGetS, FwdGetX and Inv, sequence window, recalls, answers
   * - fabric in, fabric out
     - ``bd_fab_in``, ``bd_fab_out``
     - CRC, format, destination and epoch checks, vnet arbitration, CRC
       generation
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

1. RAC fills (``PASS_FILL``) and tracker completions (``PASS_SNPDONE``,
   ``PASS_EVICT``), fills first
2. forwards (``PASS_FWD``, ``PASS_FWDDONE``)
3. L1 write-backs (``PASS_WB``)
4. tracker replays (``PASS_REQ`` with ``replay`` set)
5. new requests from ingress (``bd_req_if``)

New requests are granted at least one cycle in eight when they are waiting,
so a stream of higher-priority passes cannot starve them. A pass that needs a
response line (a request, or a write-back that answers WbAck) is picked only
once the egress has granted a reservation for that core. A pass whose
reservation turns out to be unused returns it.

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
to the same set in flight are bypassed from the P2 write. A tag write (fill
only) takes the next cycle's read slot.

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

``PASS_FILL`` installs a fill. The tag is written (a whole-set write in the
next read slot), the directory gets the granted state (S, E or M), the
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
     - tracker and RAC: reader joins the owner's fill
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
     - trk, rac
     - RAC: Unblock; tracker: readers await GrantAck
   * - ``EVT_WB_DONE``
     - addr, cores (the writing core)
     - ingress: next SRSP message of that core may go
   * - ``EVT_FWD_RESULT``
     - fwd, fwd_result, owner, cores, snp_op, wbb, dirty
     - forward handler; tracker for ``FWDR_WAIT``
   * - ``EVT_RETRY``
     - trk, kind of pass in msg_type
     - tracker: replays later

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

The RAC answers a fill's readers from its line buffer while the fill pass is
still in the bank, so a reader's GrantAck can arrive before the entry is
granted. Such a GrantAck (for a missing or merged entry with a matching
address) is held in the core's SRSP queue until ``EVT_FILL_DONE`` grants the
entry. For the same reason an entry whose RAC entry is filling counts as
awaiting its GrantAck, so a request that reuses its ID is held in ingress and
not refused.

A snoop response counts only when its core's bit is set in the entry's
pending-snoop vector and its line address matches. The bit is then cleared.
When the vector is empty the completion pass is offered. A GrantAck counts
only for an entry that is granted with a matching address. Every other one is
reported and dropped.

Remote access cache
-------------------

RAC entry r belongs to tracker entry r. On ``EVT_MISS`` it sends GetS, GetX or
Upg from the bank's P2 event with a requester tag of {cluster, epoch, r,
generation, attempt, escalated}. The generation advances at each allocation.
The attempt advances at each retry. A Nack starts a backoff drawn from a
16-bit LFSR in a window that starts at ``BACKOFF_BASE`` and doubles per
attempt up to 256 cycles. At ``ESC_THRESHOLD`` attempts the escalation flag is
set and the window stays at the base.

Data for entry r is written to line buffer r. It is used only when the victim
is out (``EVT_MISS`` without a victim, or ``EVT_EVICT_DONE``). Then the RAC
reserves a response line for the owner, reads the buffer once, writes the
owner's response and offers ``PASS_FILL`` in the same cycle, then serves each
merged reader from the buffer in turn. ``rac_filling`` is set from the data's
arrival until ``EVT_FILL_DONE``. Unblock is sent at ``EVT_FILL_DONE``, and the
entry frees when Unblock has left and every reader has its line. A GrantX
answers an Upg. A Data answer to an Upg (the Upg lost its race at the home)
fills the reserved way with data.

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

Each core has one request queue per bank, so a request to a busy bank never
blocks the core's requests to the others. A request is checked (opcode, ID
in use) before it is queued. A request whose entry awaits its GrantAck is
held in the port register until the GrantAck is taken. Each bank picks
round-robin among the eight cores' queues for it. With the bank's queues
empty the request goes from the port register straight into P0.

Each core's SRSP messages are queued and retire in arrival order. WbData beats
are assembled into a line and offered to the bank as ``PASS_WB``. A snoop
response or GrantAck behind a WbData waits for that WbData's ``EVT_WB_DONE``.

Each core's response buffer holds four lines. A writer (a bank or the RAC)
reserves a slot before it reads data for that core, writes the slot later and
may give an unused slot back. Slots leave in the order their lines were
written, two beats a line.

Fabric ports
------------

Inbound messages are checked in one cycle and handed to their unit with the
check result. Inbound RSP and DAT are always ready once the fabric side is
open. FWD is ready when the forward handler has a free entry. Outbound
messages are arbitrated round-robin per vnet, stamped with the source node
and CRC, and registered.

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
   * - core response buffers
     - 4 lines per core
     - flops
   * - pseudo-LRU
     - 15 bits per set
     - flops

Budgets
-------

A hit at no load is handshaked in cycle 0, registered by ingress, enters P0
in cycle 1, and writes its line into the core's response buffer from P4, so
its first beat is on the RSP port in cycle 6 (``top_hit_latency``).

The four banks take one pass a cycle each. A core's response port moves half
a line a cycle, and four response lines per core keep the banks from waiting
on a slow core. Write-backs count as accesses because each takes a bank pass
and answers a WbAck (``top_hit_throughput`` reports read hits and hits with
25% RdX).

Remote reads are limited by the 64 transaction IDs of the cluster: at 0.5 line
a cycle each ID must turn around in 128 cycles, which leaves 8 cycles of the
block around a 120-cycle fabric round trip (``top_remote_bw``).

The write-back buffer frees an entry only at its WbAck, about one fabric round
trip after the PutM, so its 16 entries carry about 0.13 dirty evictions a
cycle. Fills at 0.5 line a cycle therefore stall on evictions once more than
about a quarter of the victims are dirty. This is a limit of the
specification, not of the implementation.

Timing
------

``make synth`` synthesizes the full build at 384 MHz at the slow corner, and
``synthesis.rst`` lists its figures and paths. The worst paths of the full
build are these, by the synthesis estimate of the layout:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - tracker entry state to the bank's P2 victim address (lock lookup,
       victim choice and tag select in P1)
     - +19 ps
   * - fabric RSP input to the fabric-in syndrome register (CRC and checks)
     - +85 ps
   * - ``rst_n`` to ``apb_prdata`` and ``core_req_ready``
     - +169 ps

The CRC networks meet only because synthesis rebuilds them as balanced parity
trees, and the egress reservation of one bank decides the next bank's grant
in the same cycle, which meets only after buffering. Both are listed in
``known_issues.rst`` with their RTL fixes.
