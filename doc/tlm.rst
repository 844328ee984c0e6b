Transaction-level reference model
=================================

The transaction-level model is the block's reference model. It is written in
C from ``interface.rst`` alone, runs inside the simulator over DPI-C, and
checks every message that ``bd_l2`` sends against the messages it has
received. The model (``dv/tlm/bd_tlm.c``) holds the state of the cluster as
seen at the ports. The monitor (``dv/tlm/bd_tlm_mon.sv``) watches every
handshake and passes the decoded fields to it. Load values against the latest
store are the testbench's shadow memory's job. The model checks that the
block's messages are legal and carry the right data.

Connection
----------

``bd_tlm_mon`` has one input for every port of ``bd_l2``, with the same name,
type and width, so a testbench that declares the design's ports connects it
with ``.*``. It compiles with ``bd_pkg`` and takes ``BD_REDUCED`` for the
sweep length of the reduced build. The C file is given to the simulator with
the testbench sources.

A transfer is a rising edge at which valid and ready are both 1. The monitor
samples at the rising edge, so the testbench must drive the ports with
nonblocking assignments or from the falling edge. Within one cycle the
block's outputs are passed to the model before its inputs, because nothing
the block sends in a cycle can depend on what it takes in that cycle.

The model keeps a queue of violation messages. After every cycle the monitor
empties it with ``$error``, or with ``$display`` while expect mode is on. Each
message gives the cycle, the channel, the line, what was expected and what
was seen, for example::

  cycle 4146, core 3 SNP: line 0x0000001000: expected no SnpInv, since core 3
  cannot hold the line (sharers 0x01); seen SnpInv tag 4 line 0x0000001000

A testbench may also call these functions:

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``void bd_tlm_set_expect(int on)``
     - expect mode: violations are counted and printed without ``$error``
   * - ``int bd_tlm_violations()``
     - violations since time 0
   * - ``int bd_tlm_epoch()``
     - the epoch the model expects, or -1 before the first ClusterReset
   * - ``int bd_tlm_stat(int which)``
     - counters of the summary line printed at the end of simulation

With the plusarg ``+tlm_trace`` the model prints every transfer it sees. At
the end of simulation it prints a summary line and lists the core requests
and forwards still open, with the possible states of their lines, which is
where a hang is looked for first.

Model state
-----------

Every line that a message names gets a record, kept in a hash table by line
address. The record holds the possible states of the line (below), the RAC
entry with a request for the line, the RAC entry whose grant still waits for
its Unblock with the tag of that grant, and for each core the last cycle at
which that core may have held the line in S while the cluster held it in S.

One state of a line consists of:

- the cluster state I, S, E or M as granted by the home and changed by
  forwards, L1 write-backs and snoop data (E is clean, M is newer than memory)
- the L1s that may hold the line (the directory's sharers) and the one that
  may hold it exclusive
- the line's value and a poison bit per beat
- the cores owed a WbAck, and the cores that wrote the line back and may
  still be snooped for it
- whether the line is a dirty victim waiting for its PutM, or in the
  write-back buffer waiting for its WbAck, with the value written back
- the forwards received for the line, each either waiting or taken into
  effect with the answers still owed (Data with its grant and value, and the
  answer to the home)

Global state covers the outstanding core requests by core and ID, with a
request held behind the GrantAck of its ID, the first beat of a response or
write-back on each core, the snoops awaiting a response by core and tag, the
64 RAC entries (free, waiting for an answer, Nacked, waiting for the
Unblock, with type, address, generation and attempt, and the lines whose
Unblock each entry owes in the order of its requests), the 16 write-back
buffer entries, the forward sequence window, the epoch and the reset phase.

Orderings left free
-------------------

Much of what the block does inside is not visible at the ports: when a
forward takes effect, when a clean line is dropped and when a dirty victim
moves to the write-back buffer. The model therefore keeps, for each line,
every state that the messages seen so far allow, up to 16. Before each event
on a line it adds the states reachable through these internal steps:

- A waiting forward takes effect. FwdGetS on an E or M line needs no L1 to
  hold the line exclusive, FwdGetX and Inv need no L1 to hold it at all, so
  the recall snoops and their responses come first. An Inv for a line in the
  write-back buffer owes InvAck and leaves the buffer entry in place. A
  forward that is illegal for the state is dropped without an answer.
- A clean line (S or E) that no L1 may hold, with no request at the home, is
  dropped silently.
- A dirty line (M) that no L1 may hold, with no request at the home, becomes
  a victim in the write-back buffer. It then serves forwards and its PutM
  must follow.

An outgoing message keeps the states in which it is legal and applies its
effect to each. An incoming message that passes the block's checks applies to
every state. A message legal in no state is a violation, and its effect is
then applied to every state to keep the model in step.

This allows, among others, the orders below, which the specification leaves
free or which follow from its rules:

- A forward received while local requests wait may take effect before or
  after any of them, and its answers may leave after later messages for the
  same line (for example a GetS that follows a FwdGetX).
- Responses, snoops and requests may leave any time after they were decided.
  The line stays locked until the GrantAck, so a late response is checked
  against the state it was decided in. An Upg decided while the cluster and
  the requesting core held S is accepted after an Inv has taken the line
  away, if the core may have held S at some point after its request.
- A forward that meets a dirty line may be answered from the write-back
  buffer, before the PutM is seen, or from the cache.
- A core that has written a line back may still receive one snoop for it.
- Reads merged onto one fill may all receive DataS.
- A RAC entry may send its next request as soon as its previous one has been
  granted, before that grant's Unblock. The entry can owe any number of
  Unblocks, which must leave in the order of its requests.

Checks on outgoing messages
---------------------------

.. list-table::
   :header-rows: 1

   * - Message
     - Checks
   * - core RSP DataS, DataE, DataM, GrantX
     - outstanding request of that core and ID for the line, the answer fits
       the request (RdS gets DataS or DataE, RdX DataM, Upg GrantX or DataM),
       beats 0 and 1 on consecutive transfers of the channel, address bits
       [5:0] zero. In some state: the cluster holds the line, DataS only if
       no other L1 may hold it exclusive, DataE, DataM and GrantX only with
       the cluster in E or M and no other L1 that may hold it, GrantX only to
       a core that still holds S, data equal to the line's value, poison kept
   * - core RSP WbAck
     - one beat with ID 0, for a WbData that the line's exclusive owner sent
       and that was written
   * - core SNP
     - tag not in use for that core, no core awaiting a GrantAck for the
       line, SnpInv only to a core that may hold the line, SnpShared only to
       its possible exclusive holder
   * - fabric REQ GetS, GetX, Upg
     - tag with the own cluster and the current epoch, attempt 0 and the next
       generation on a RAC entry with no request at the home and none Nacked
       (it may still owe Unblocks), one request per line, a core request
       for the line that needs it, no write-back buffer entry for the line.
       In some state: GetS only for a line the cluster does not hold. GetX
       for a line it does not hold, or holds in S with an RdX waiting or an
       Upg waiting from a core that no longer holds S. Upg only while the
       cluster holds S, for an Upg from a core that still holds S
   * - fabric REQ retry
     - after a Nack only, same entry, line and generation, the next attempt,
       the same type (or GetX for an Upg), the escalation bit never cleared
   * - fabric RSP Unblock
     - the tag of a received Data or GrantX, once, after the Unblocks of the
       entry's earlier requests. One that overtakes them is reported and then
       taken, so the entry's later Unblocks are still checked in order
   * - fabric RSP FwdAck, ShAck, InvAck, NackSD and DAT ShWb
     - the tag of a received forward that has taken effect and owes this
       answer, once. FwdAck, ShAck and ShWb only in a cycle after the
       forward's Data was transferred. ShWb carries the line's value
   * - fabric DAT Data
     - to the requester in the forward's tag, for a forward that has taken
       effect and owes it, with grant S for FwdGetS, M for a dirty line and E
       for a clean one for FwdGetX, and the line's value
   * - fabric DAT PutM
     - a dirty victim that no L1 may hold, with its value, on a free
       write-back buffer entry whose generation advances, one per line
   * - fabric RSP ClusterReset
     - after the sweep, with the new epoch in ``dst_epoch``, once per reset
       unless it is resent (see Reset)
   * - every fabric message
     - correct CRC, a type of the port's vnet, ``src`` the own cluster,
       ``dst`` the home (the requester for Data), ``dirty`` set for ShWb and
       PutM only, nothing before ClusterReset, nothing about a line between
       its grant and its Unblock

The monitor itself checks that every output of the block holds valid and its
payload while ready is low, and that valid, ready and any payload with valid
high are never X or Z while ``rst_n`` is high.

Incoming messages
-----------------

An incoming fabric message is taken only if it passes the checks of
``interface.rst`` in their order: CRC, type, vnet, destination, source,
epoch (and requester cluster), sequence window, RAC or write-back buffer
entry, generation and attempt, address, and the type the entry expects.
Anything else has no effect, so a reaction to it fails the checks above. Forward legality by line state is
part of the line states, as described above.

The window check is exact while the model knows which forwards the block has
answered. Because the block may have answered a forward before the answer
appears at its port, a forward between 128 numbers past the oldest forward
not yet answered at the port and 128 numbers past the oldest not yet
received is treated as uncertain: it may or may not be acted on, and any
answer is checked as usual.

Core messages are checked as the block checks them. A request with opcode 3
is dropped. A request with an ID whose previous response has been seen is
held until its GrantAck, and one whose response has not been seen is held as
uncertain, because the block may already have granted it. A snoop response
counts only for an outstanding snoop of that core, tag and line. A GrantAck
counts only for a response seen with that ID and line. WbData is written only
if its core is the line's exclusive owner. A second beat 0 replaces the first
and a beat 1 with no beat 0 is dropped.

Reset
-----

While ``rst_n`` is low the model clears every line and entry, and a transfer
on any port, in either direction, is a violation from the first rising edge
with ``rst_n`` low. The model then expects no transfer for the sweep, 256
cycles (64 with ``BD_REDUCED``) less one cycle of tolerance, then
ClusterReset, and no core request before a ClusterResetAck with the new
epoch.

The ClusterReset may be sent again, with the same epoch, when no
ClusterResetAck with that epoch has arrived 4,096 cycles after the previous
one was transferred. Each repeat restarts the count. A repeat is timed from
the cycle in which its valid was raised, which the monitor passes with every
outgoing fabric message. A repeat offered before the ack arrived is legal even
if it is transferred after the ack, because the block cannot withdraw it. A
repeat offered sooner than 4,096 cycles, with another epoch, or in a cycle
after the ack arrived is a violation. When the ack arrives while such a repeat
waits at the port, a core request before the repeat has been transferred is a
violation.

A reset with ``por_n`` low at any edge sets the expected epoch to 0. A reset
without it advances the epoch by one, modulo 4. ``por_n`` low while
``rst_n`` is high sets the epoch to 0 and changes nothing else. If the first reset of the
simulation comes without ``por_n``, the epoch is taken from the first
ClusterReset.

Limits
------

The model checks safety, not progress. It does not check:

- that every request, forward or write-back completes, which the testbench
  bounds
- the reason for dropping a line or evicting it, or the victim choice, so a
  clean line without L1 copies may leave the cluster at any time
- that RdS gets DataE whenever it could, or the order in which waiting
  requests and forwards are served
- backoff delays and the escalation threshold
- the error log, counters and interrupt
- poison that the block adds (an uncorrectable ECC error), which is accepted
  and kept for the line from then on

A WbData from a core whose ownership was removed by a snoop response just
before is judged at its transfer, while the block judges it when the write
reaches the bank. Only an illegal core can send one.

Self-test
---------

``dv/tests/tlm_selftest`` drives the monitor's inputs directly in expect mode.
It runs legal sequences, which must raise no violation, and illegal ones,
each after its own reset, which must raise exactly the number of violations
listed.

.. list-table::
   :header-rows: 1

   * - Group
     - Cases
   * - legal
     - read miss, snoops, write-back, FwdGetS and Inv on one line. Nack and
       retry, Upg with GrantX, PutM and refill. A grant ahead of a waiting
       FwdGetX, a FwdGetX ahead of a GetS, NackSD after a silent drop. A
       forward served from the write-back buffer. An Inv for a line in the
       write-back buffer after a FwdGetS served from it, before and after
       the PutM. Two readers on one fill.
       Corrupted and duplicated messages ignored, poison carried. GetX for
       an RdX on a shared line and for an Upg whose core lost its copy.
       Data with grant M or none to a GetS ignored. The epoch through 3 and
       back to 0 at a power-on reset. ClusterReset resent twice without an
       ack, and a resend held by the fabric while its ack arrives. A RAC
       entry's next request before the Unblock of its previous one, and two
       grants of one entry owing their Unblocks
   * - responses
     - DataE beside an exclusive L1, stale data, no request, DataM with the
       cluster in S, GrantX to a non-sharer, lost poison, beat 0 twice, WbAck
       without WbData
   * - snoops
     - SnpInv to a non-holder, SnpShared to an S holder, snoop before the
       GrantAck
   * - requests
     - GetS for a held line, Upg for a line never held, GetX with no core
       request, Upg for an RdX, GetX for an Upg from a core in S, Upg from a
       core that lost its copy, stale epoch, bad CRC, Unblock without a
       grant or after a corrupted Data, Unblock after Data with grant M to a
       GetS, DataE after Data with no grant, GetS for a line in the
       write-back buffer, PutM of a clean line, PutM before the Unblock. An
       Unblock ahead of an earlier one of its RAC entry, a second Unblock for
       one grant, a new request while the entry's previous one is at the
       home or Nacked
   * - forwards
     - NackSD or ShAck for a dirty line, grant M for a clean line, two
       answers, answer to a replay or to forwards that fail the checks,
       InvAck to an illegal Inv, answer before the L1 recall. FwdAck, ShAck
       or ShWb before the Data, FwdAck in the same cycle as the Data, and
       FwdAck from the write-back buffer before the Data
   * - ports
     - transfer during the sweep, wrong ClusterReset epoch, request before
       ClusterResetAck, payload changed while ready was low, input and
       output taken at the first edge of a reset, output in a later cycle of
       it, ClusterReset epoch 1 after a power-on reset. ClusterReset resent
       after 4,095 cycles, with another epoch, or after its ack
