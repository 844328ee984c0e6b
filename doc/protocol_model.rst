Protocol models
===============

The coherence protocol and the bank pipeline are model-checked in Murphi with
rumur. The message-level model holds the whole two-level protocol for one line
address: the L1s, each cluster's L2 with its tracker, remote access cache (RAC),
write-back buffer and forward handler, the home and an unordered fabric. The
compositional models check the same protocol at three clusters, and at two L1s
per cluster. The pipeline model follows one bank cycle by cycle, and the remote
fill model follows the remote read path through two banks. Every model checks
ownership, data value, the absence of unexpected messages and deadlock, and the
smaller ones also check that every request can complete.

``make model`` runs every model outside CI. It calls ``make -C model``, which
builds each checker under ``build/model/`` and stops at the first model that
fails. The generated C is compiled with ``-O2 -mcx16``. A failing run leaves its
trace in ``build/model/<model>.log.tmp``.

Files
-----

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``model/protocol.m``
     - types, state, rules and properties of the message-level protocol, shared
       by the models below
   * - ``model/msg_level.m``
     - constants of the whole model: two clusters, one L1 each
   * - ``model/compose_abstract.m``
     - constants of the first abstracted protocol: the home whole, three
       abstracted clusters
   * - ``model/compose_detail.m``
     - constants of the second abstracted protocol: cluster 0 whole with two L1s,
       cluster 1 abstracted
   * - ``model/bank_pipe.m``
     - the bank pipeline model
   * - ``model/remote_fill.m``
     - the remote fill model
   * - ``model/Makefile``
     - builds and runs the checkers; ``msg_level_replay_home``,
       ``msg_level_replay_fwd`` and ``msg_level_reset`` are ``msg_level.m`` with
       other constants, and ``compose_abstract_reset`` is
       ``compose_abstract.m`` with one cache reset

Message-level model
-------------------

Message and state names are those of ``bd_pkg`` (``MSG_GETS``, ``RSP_DATAE``,
``SRSP_WBDATA``, ``CL_M`` and so on), and message kinds and granted states keep
their ``bd_pkg`` encodings, so a trace reads against the interface description.
Data is one bit with a poison bit, and the two travel together through the core
channels, L1s, L2s, write-back buffers, fabric messages and memory. A store
writes the whole line and clears the poison. The ghost variable ``latest`` holds
the value of the last store. The ghost flag ``lost`` is set when the home poisons
the line and cleared by the next store.

L1
  MESI. Clean lines are dropped silently. A modified line is written back with
  ``WbData`` and the L1 sends no request for the line before the ``WbAck``. A
  snoop that finds no modified copy, a write-back in flight included, is answered
  with a dataless ``SnpAck``. An L1 keeps its shared copy while its ``Upg`` is
  outstanding. ``GrantX`` leaves the L1 in E and ``DataM`` in M.

Core channels
  REQ, RSP, SNP and SRSP per core, each in order, and independent of each other,
  so a snoop can overtake a response.

L2
  Exact directory entry (state, sharer vector, L1-exclusive flag), one tracker
  per core, the line lock with its local or remote phase and its ordered wait
  list, one RAC entry, one write-back buffer entry and one forward entry. SRSP
  messages take effect in arrival order. Every grant holds the line until its
  ``GrantAck``. A forward acts at once while the line is free or in its remote
  phase, is served from the write-back buffer on a hit, and otherwise waits in
  the list. The L2 may evict the line whenever it is unlocked: L1 copies are
  invalidated, a dirty line goes to the write-back buffer with a ``PutM`` and a
  clean one is dropped silently. A NACKed RAC entry retries after a delay that
  the model leaves free.

Home
  One transaction per line, NACK while busy, busy until both the ``Unblock`` and,
  after a forward, the owner's answer. Invalidation acks are collected at the
  home. ``NackSD`` makes the home serve the requester from memory, and an ``Upg``
  from a non-sharer is served as ``GetX``. The owner of record changes when the
  transaction ends. Every ``PutM`` is answered with ``WbAck`` at once. A ``PutM``
  from the requester of the open transaction writes memory. One from the owner of
  record writes memory too, unless the requester's own ``PutM`` has already
  arrived. Every other ``PutM`` is stale.

Fabric
  Unordered. Messages are kept packed and sorted in an array, so that the order
  of delivery is free and the slot order adds no states. In the replay variants
  the fabric may copy one message and deliver both copies.

A message that its receiver does not expect in its current state stops the
check with ``error``. The stale messages that the specification allows are
handled explicitly:

* a forward to a cluster that dropped the line is answered ``NackSD``
  (``FwdGetS``, ``FwdGetX``) or ``InvAck`` (``Inv``),
* a forward that hits the write-back buffer is served from it,
* a ``PutM`` from a cluster that is no longer the owner is acknowledged and does
  not write memory,
* a snoop for a copy the L1 has dropped, or whose write-back is in flight, gets
  ``SnpAck``, and a stale sharer bit costs only that snoop,
* a request from the owner of record (it dropped the line clean) is served from
  memory,
* an ``Upg`` from a core or cluster that lost its shared copy is served with
  data,
* a copy of a request, ``PutM`` or forward is dropped by the sequence checks,
* a second ``Data`` for one request, which a cache reset of the forward's target
  can cause, is dropped.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - single writer across L1s
     - an L1 in E or M excludes every other valid L1 copy, in any cluster
   * - single exclusive cluster
     - a cluster in E or M excludes every other cluster holding the line
   * - data value
     - every valid L1 copy, and every abstracted cluster's copy, holds ``latest``
       or is poisoned, and a poisoned copy is allowed only while ``lost`` is set
   * - memory
     - while the home is idle and no cluster owns the line, memory holds
       ``latest`` or is poisoned, and poisoned only while ``lost`` is set
   * - inclusion
     - an L1 copy implies the L2 holds the line with the core's sharer bit, and
       E or M in an L1 implies E or M in the L2 with the L1-exclusive flag
   * - no unexpected message
     - ``error`` in every receiver
   * - deadlock
     - rumur's deadlock check (a state with no successor other than itself)
   * - progress
     - rumur liveness: from every reachable state a state is reachable where no
       L1 has a request or a write-back outstanding

The progress property is the strongest rumur can check. It excludes states
from which a request can never complete, but does not bound how long one takes
and does not exclude a fabric that keeps NACKing the same requester.

Sequence numbers
~~~~~~~~~~~~~~~~

A request carries its requester tag, a ``PutM`` and its ``WbAck`` the
write-back buffer's sequence number, and a forward the home's sequence number
for its destination. The home accepts a request or a ``PutM`` only if its number
is the next one of that cluster's stream (a NACKed request counts as seen), and
the forward handler accepts only the next forward. Other copies are dropped. The
model counts modulo 2 and renumbers every stream from zero after each step, as
only the distance between the counters matters. A copy lives no longer than the
next message of its stream, so a one-bit counter never wraps onto a copy in
flight. The hardware counters are wide enough that this bound is not needed.

Cache reset
~~~~~~~~~~~

The ``msg_level_reset`` variant lets cluster 1 take one cache reset at any
time. Cluster 0 is not reset, because the two whole clusters behave alike.
``compose_abstract_reset`` does the same for cluster 2 of three abstracted
clusters. The reset clears the cluster's L2, trackers, RAC, write-back buffer
and forward entry, advances its epoch and sends ``ClusterReset`` with the new
epoch. Core request ports stay closed until the ``ClusterResetAck`` carrying
that epoch returns. The cluster's L1s are reset with it, because the lines they
hold are no longer in the directory and an L1 left valid would break inclusion.

A cluster drops every message whose epoch is not its own. Messages from the home
carry the epoch the home holds for the destination, and data from an owner
carries the requester's epoch, which the forward brings. The home drops every
message from a cluster whose epoch differs from the one it holds, except
``ClusterReset`` itself. A message that is dropped on arrival has no effect
whenever it arrives, so the model does not keep it. A message to the reset
cluster under its old epoch is never posted, and the old messages from the
cluster are removed when the home takes the ``ClusterReset``. Old messages that
reach the home before the ``ClusterReset`` are acted on as usual.

On ``ClusterReset`` the home takes the new epoch, restarts the cluster's
sequence numbers, removes it as sharer and owner and answers
``ClusterResetAck``. What it does with the line depends on the part the cluster
had in it.

.. list-table::
   :header-rows: 1

   * - reset cluster
     - home
   * - owner of record, no transaction open
     - poisons memory
   * - target of a forward not yet answered
     - counts the forward as answered with ``NackSD``, poisons memory and sends
       the requester the poisoned line, with grant S for a ``FwdGetS`` and M for
       a ``FwdGetX``
   * - sharer with an ``Inv`` not yet answered
     - counts the ``InvAck`` as received
   * - requester of the open transaction
     - no longer waits for its ``Unblock`` but still waits for the answers of
       the other clusters, and poisons memory when the transaction ends if it
       sent the requester ``Data`` or ``GrantX`` or its owner answered
       ``FwdAck``

A target that has already answered its forward no longer holds the line in E or
M, so its reset poisons nothing, and one that answered a ``FwdGetS`` is not
recorded as a sharer when the transaction ends. Once the home has answered for a target, the
requester can receive two ``Data`` messages for one request, the owner's and the
home's. It keeps the one that arrives first and drops the other, which no longer
matches its RAC entry. The model removes the second when the first is taken. It
also leaves out the home's ``Data`` if the requester has already sent its
``Unblock``, because its one-bit tags could not tell that ``Data`` from the
answer to a later request. The reasons for these rules are decisions 10 to 12.

Compositional models
--------------------

Three clusters with two L1s each do not fit the whole model, so the protocol is
split into two abstracted protocols by the method of the reference documents.
An abstracted cluster keeps its L2 state and data, RAC, write-back buffer and
forward handler, so all that the home and the other clusters see of it is
exact. It loses its L1s, trackers and core channels. Their effect on the L2 is
replaced by over-approximating rules: the cluster may miss at any time (``GetS``
or ``GetX`` from I, ``Upg`` from S), may take L1 data into its L2 (a
``WbData`` or ``SnpAckData``) with any value and no poison, may turn E into M
with its own data (an L1 that took ``DataM`` and wrote it back unchanged), and
may evict the line. The compositional models have no cache reset, so their
lines are never poisoned.

.. list-table::
   :header-rows: 1

   * - model
     - whole
     - abstracted
     - checks
   * - ``compose_abstract``
     - the home and fabric
     - clusters 0, 1 and 2
     - inter-cluster ownership and data with three clusters, progress
   * - ``compose_abstract_reset``
     - the home and fabric
     - clusters 0, 1 and 2, cluster 2 reset once
     - the home's reset rules with three clusters, such as a reset while two
       sharers are being invalidated
   * - ``compose_detail``
     - cluster 0 with two L1s, the home and fabric
     - cluster 1
     - every property of cluster 0 at two L1s, and the lemma obligations

Because every cluster runs the same logic, a lemma proved for cluster 0 in
``compose_detail`` holds for every cluster, which is what makes its use in the
abstracted clusters of both models sound. The induction over steps in the
reference documents applies unchanged.

``compose_detail`` was first run with two abstracted clusters. It had explored
5.3 million states with 150,000 still queued when it was stopped after 15
minutes, so it was cut down to one abstracted cluster. Three clusters with two
L1s in one of them are therefore not checked together: ``compose_abstract``
covers three clusters and ``compose_detail`` two L1s.

Lemmas
~~~~~~

.. list-table::
   :header-rows: 1

   * - name
     - statement, in terms of the L2
     - strengthens
     - counterexample that motivated it
   * - ``wb_implies_exclusive``
     - While a ``WbData`` (or ``SnpAckData``) from core k is queued on SRSP or
       is accepted, the directory entry of the line is in E or M with sharer
       bit k and the L1-exclusive flag set.
     - the rules "abstract cluster takes L1 data" and "abstract cluster takes
       unmodified L1 data" in both abstracted protocols
     - ``compose_abstract`` without the lemma: an abstracted cluster in I writes
       the line, and memory no longer holds the latest store (one step, 8
       states). The lemma is checked on cluster 0 in ``compose_detail``.

Bank pipeline model
-------------------

One bank with two cores on one line of one set, the smallest size at which
requests collide in the pipeline. Each clock edge moves every pass one stage.

.. list-table::
   :header-rows: 1

   * - stage
     - modelled work
   * - P0
     - arbitration (fill and tracker completions, forwards, L1 write-backs,
       replays, new requests) and directory read
   * - P1
     - hazard check against P2 to P4 of the same set (the pass is held), line
       lock lookup
   * - P2
     - decode, directory write, data-array read or write, wait-list insert
   * - P3, P4
     - data out and routing to the core, the RAC or the forward answer
       (no decisions)

The tables are the directory entry, the data array, the line lock (trackers
and forward entry with their phase) with its wait list, the RAC entry and one
write-back slot per core. Only the stated stalls and bypasses are modelled: the
P2 directory write is bypassed to the passes in P0 and P1, a pass in P1 is held
while P2 to P4 hold a pass of the same set, SRSP messages of a core retire in
order and a snoop response or ``GrantAck`` waits until that core's earlier
``WbData`` has written the array, the fill installs tag and state in P2 before
the ``Unblock``, and every grant holds the line until its ``GrantAck``. The
home and the other clusters are an environment that answers the RAC request
when it is not forwarding, and forwards ``FwdGetS``, ``FwdGetX`` or ``Inv`` by
its view of the cluster while no request of the cluster is being served.

The checks are: every pass decodes in P2 the directory entry as it stands (no
stale read), every grant and forward answer carries ``latest`` (data written in
order wins), single writer between the cores and the other clusters, the data
value of every L1 copy, and progress. The constants ``DIR_BYPASS``,
``SRSP_IN_ORDER`` and ``UNBLOCK_AFTER_INSTALL`` can be cleared to see the
failure each rule prevents. Clearing ``DIR_BYPASS`` gives a stale decode in 920
states and clearing ``SRSP_IN_ORDER`` gives a forward answered with stale data
(DR-01) in 11,242 states. Clearing ``UNBLOCK_AFTER_INSTALL`` alone gives no
failure, because the fill holds the line in its local phase until its pass has
decoded, so a forward waits. DR-02 needs the victim eviction to show, and the
victim is not in this model.

Remote fill model
-----------------

The remote fill model follows a remote read cycle by cycle, from the miss in P2
to the hand-on of the line by the release record. It has one cluster with two
cores and two lines, line A in bank 0 and line B in bank 1. Two lines are the
least at which a tracker entry can be reused for another line while the fill
of its previous request is still in a bank, and two cores the least at which a
reader can merge onto a fill or hold the fill's bank.

.. list-table::
   :header-rows: 1

   * - unit
     - modelled work
   * - banks
     - P0 pick by the priority order of the design, in which a fill in its
       first cycle in the fill register goes after a new request, the tag
       write register with its write in a cycle in which P0 issues nothing
       and its closing of P0, the tag bypass to P0 and to a pass held in P1,
       the P1 hold, the lock lookup in P1, decode in P2, the response line
       written in P4 and an unused slot given back there. Each bank holds one
       line, so the P1 hold applies to every pass of the bank.
   * - events
     - registered, taken by the tracker, RAC and forward handler in the cycle
       after P2, and ``EVT_MISS`` also taken by the RAC in P2 (``p2_evt``)
   * - tracker
     - entry states, the GrantAck rule, release records with
       ``rel_fill_wait``, the release engine, wait lists with the placement of
       a forward, the wake of a forward at ``EVT_MISS`` and at a release that
       leaves only remote locks, and a waiter whose lookup missed a release
       in the last three cycles
   * - RAC
     - the direct path with its conditions, the fill engine stages A and B,
       the fill register of each bank, merges and their closing, readers
       served from the line buffer, ``rac_filling``, ``rac_served`` and
       ``rac_merge_closed`` with their registered timing, the previous
       request's Unblock tag and line kept until the Unblock leaves, and the
       next miss sent once the previous fill is done and its readers are
       served
   * - fabric out
     - each Unblock sent to the home at any time from ``EVT_FILL_DONE`` on
   * - core ports
     - the request port register and its holds, SRSP retired in arrival
       order behind a WbData until ``EVT_WB_DONE``, response buffers of two
       lines, the RAC's reservation granted in the cycle it is asked for and
       the banks' a cycle later, after the RAC's and lower bank first
   * - home
     - answers a request while it is not forwarding to the cluster and the
       cluster's Unblock for the line is not due, which stands for the hold
       of the fabric out. It takes an entry's next request while the entry's
       previous Unblock is still due, as rule 8 of the home allows once the
       previous transaction is open. It forwards ``FwdGetS``, ``FwdGetX`` or
       ``Inv`` for line B by its record of the cluster while the cluster has
       no transaction open on B. The other clusters store and drop their
       copies.

A Data answer that takes the direct path writes the owner's response in the
cycle it is in the fabric-in register, and its ``PASS_FILL`` is offered to P0 in
that cycle. Stage B of the fill engine writes the owner's response and offers
the pass whenever the bank's fill register is empty. A pass that P0 does not
take, because P1 is held or a fill in P2 meets a loaded tag write register,
is loaded into the fill register. It is offered from the next cycle, after
new requests in that first cycle and ahead of every other source from the
second.

The tags of a bank are one bit, set when the way holds the bank's line. A
fill in P2 loads them into the tag write register, which is written to the
tag array in the next cycle in which P0 issues nothing. Each pass takes its
copy in P0, from the fill in P2, the register or the array in that order,
and a pass held in P1 takes the new tags when the register loads. No line
leaves its way in this model, so a copy can only be stale before the bank's
first fill. Clearing ``TAG_BYPASS_FROM_P2`` gives a pass decoding with stale
tags (decision 18).

An Unblock leaves at any time from ``EVT_FILL_DONE`` on, and until then the
entry keeps its tag and line. The entry's next miss may be sent meanwhile.
Its answer then finds the direct path closed and waits in the line buffer,
and stage A takes it only once the old Unblock has left.

The cores issue RdS, RdX and Upg, store, drop clean lines, write back, and take
responses and snoops whenever they choose. Every run has a request budget.
Core 0 makes at most two requests, so that it can reuse its entry on the other
line. Core 1 makes at most one, a RdS of line A, so that it can merge onto the
fill of core 0 or hold the fill in its bank. The home starts out recording the
cluster as owner of line B, which the cluster has dropped clean, so that a
forward can meet B without a third request. Data is one bit per line and is
kept relative to the latest store, so that the stored value adds no states.

The checks are single writer, the data value of every L1 copy and of every read
response, the directory against the L1 copies (a valid copy has its sharer bit,
and E or M has the line in E or M with ``l1_excl``, except for a core whose
fill is loaded but not yet installed), the order of snoops against grants (no
snoop for a line reaches a core whose response for the line is unread or whose
GrantAck has not been taken), every pass decoding in P2 with the tags as they
stand, no fill loaded while its entry still keeps the previous Unblock, and
unexpected messages. The home stops the check on a request of an entry whose
previous request it has not yet answered. The request budget ends
every run in an idle state, which rumur's deadlock check would report, so the
check is off for this model. Deadlock is checked instead by two invariants: a
waiting request waits on a locked line, and a waiting forward waits on a line
in its local phase. A forward that waits on a remote phase is never released,
because the home holds the missing request until the forward is answered.

Cover points, which fail the run when they are not reached, confirm that the
model reaches a merge taken in the cycle its owner's Data is in the fabric-in
register, a direct fill with a merged reader, a fill through the engine, a fill
waiting in its bank's fill register, a pass in P1 with tags that only the tag
write register holds, an entry that misses on one line while its fill of the
other is still in the bank, a request sent before the entry's previous
Unblock, an answer waiting in the line buffer for that Unblock, a GrantAck
behind a WbData of the same core, and a forward waiting on a release record.

Three cases are not reached at this size and have no cover point. A request
pass does not reach P2 without a slot, because the budget leaves no core
enough requests to fill its response buffer while a request of its own is in
flight. A fill never meets a loaded tag write register. In a bank with one
set P0 cannot issue in three cycles running, because a pass is held in P1
while the pass ahead of it is in P2 or P3. P0 therefore has an idle cycle,
which writes the register, within three cycles of a fill's P2, and a second
fill of the bank's one line needs a new miss after the first is installed.
The case needs a bank with two sets. No new request goes ahead of a fill in its
first cycle in the fill register. A fill is loaded there only while P1 holds
a pass behind an older one of its bank, and these are the owner's miss and
the other core's request, so in the next cycle neither core has a new request
for the bank. That case needs a third requester.

``remote_fill_progress`` is the same model with core 1 making no request, and
adds the progress property: from every reachable state a state is reachable in
which no core has a request or write-back outstanding, no Unblock is due and
no forward is unanswered. It fails when the release engine does not hand a line on. With core
1's read, the liveness check still had 6.2 million states to prove after the
safety search, at about 2,600 a second, so it was stopped and is not run.

``FILLING_PER_REQUEST`` selects the rule for ``rac_filling``. Set, as in the
design, the signal refers to the entry's current request: it clears in the
cycle after the entry's next ``EVT_MISS``, and that miss is sent once the
previous fill is done and its readers are served, whether or not the previous
Unblock has left. Cleared, the signal clears only in the cycle after
``EVT_FILL_DONE`` and a miss is sent once the readers are served, which gives
``model_remote_forward_stale_filling`` after 450,325 states. With the signal
cleared, setting ``RETRY_MISS_WHILE_FILLING`` (a miss of an entry whose
previous fill is unfinished is decided ``EVT_RETRY``) also removes the
failure. Every invariant then holds over 10,898,911 states, and the run
fails only on the cover point of a miss while the previous fill is in the
bank, which that rule excludes. The runs that stop at an invariant use
``--threads 1``, so that their state counts repeat, and otherwise the
``remote_fill`` checker as ``make model`` builds it, with the constants
changed. ``WAKE_FORWARD_ON_FILL_DONE`` wakes a
waiting forward when a missing entry on its line turns remote at
``EVT_FILL_DONE``. It has not been run to the end.

Results
-------

Measured by ``make model`` on the 8-core development machine with
``--threads 2`` in ``RUMUR_FLAGS``, while other jobs loaded it, so the times
are upper bounds.

.. list-table::
   :header-rows: 1

   * - model
     - size
     - states
     - run time
   * - ``msg_level``
     - 2 clusters, 1 L1 each, no copies, with progress
     - 425,818
     - 46 s
   * - ``msg_level_reset``
     - as above, one cache reset of cluster 1, with progress
     - 1,797,388
     - 176 s
   * - ``msg_level_replay_home``
     - as above, one copied request or ``PutM``, no progress check
     - 3,765,952
     - 225 s
   * - ``msg_level_replay_fwd``
     - as above, one copied forward, no progress check
     - 4,506,528
     - 238 s
   * - ``compose_abstract``
     - home, 3 abstracted clusters, with progress
     - 881,618
     - 80 s
   * - ``compose_abstract_reset``
     - as above, one cache reset of cluster 2, no progress check
     - 4,582,796
     - 368 s
   * - ``compose_detail``
     - cluster 0 with 2 L1s, 1 abstracted cluster, no progress check
     - 1,372,242
     - 94 s
   * - ``bank_pipe``
     - 1 bank, 2 cores, 1 line, with progress
     - 424,362
     - 15 s
   * - ``remote_fill``
     - 2 banks, 2 cores, 2 lines, requests 2 and 1, no progress check
     - 10,771,309
     - 197 s
   * - ``remote_fill_progress``
     - as above, core 1 makes no request, with progress
     - 413,483
     - 23 s

The two ``remote_fill`` rows were measured after the rest, each checker
through its own target of ``make -C model`` with ``--threads 2``, one after
the other on an otherwise idle machine (load average about 2, the checker's
own threads). Their times are therefore not upper bounds. The previous
``remote_fill`` took 224 s in the loaded run above and 105 s alone, so by the
same ratio the present one would take about seven minutes at that load.

A whole ``make model`` took 43 minutes at a load average of about 16, of
which 18 minutes were compiling, and at that load ``compose_abstract_reset``
ran past five minutes. The replay variants, ``compose_abstract_reset``, ``compose_detail`` and
``remote_fill`` leave out the progress check to stay within five minutes.
A first ``msg_level_reset`` that let either cluster be reset and kept the stale
messages in the fabric had explored 22 million states in 11 minutes when it was
stopped.

Decisions
---------

The specification left these points open or had to be changed.

1. A ``PutM`` from the owner of record writes memory also while a transaction
   is open, unless the requester's own ``PutM`` has already arrived. The
   owner's ``WbAck`` can free its write-back buffer before the forward reaches
   it, and the forward is then answered ``NackSD`` and served from memory. A
   ``PutM`` from the old owner that arrives after the requester's, or after the
   transaction has ended, does not write memory, because it would overwrite
   newer data.
2. While busy, the home accepts a ``PutM`` from the current requester if it was
   granted E or M. It writes memory and leaves the line unowned when the
   transaction ends. A ``PutM`` from a requester granted S is an error.
3. A request or ``PutM`` is accepted only as the next number of its cluster's
   stream, and a NACKed request counts as seen, so a copy of a NACKed request is
   never served later.
4. A ``GetS`` from the owner of record, and a ``GetS`` whose forward is answered
   ``NackSD``, are granted E from memory.
5. A forward that waits goes behind the longest run of queued requests at the
   head of the wait list that can finish inside the cluster.
6. Snoop responses reach the directory only through the completion pass in P2
   (``PASS_SNPDONE``, ``PASS_FWDDONE``), which clears the sharer bits of the
   snooped cores and the L1-exclusive flag. Writing them when they arrive left
   passes already in flight with a stale entry.
7. Granted fill data not yet installed is a local phase of the line, from the
   arrival of the data until the fill pass has decoded.
8. A pass whose P1 lookup found the line locked joins the wait list in P2, and
   the head of the wait list is examined again after every decode, so a
   ``GrantAck`` that frees the line between the lookup and the decode does not
   leave the pass waiting.
9. A cache reset also resets the cluster's L1s.
10. When the home counts a forward to the reset cluster as answered with
    ``NackSD``, it grants S for a ``FwdGetS``, not E as after a real
    ``NackSD`` (decision 4). The owner may have sent the requester its line
    with grant S before the reset, and the requester keeps whichever ``Data``
    arrives first, so a grant of E could leave the home recording an owner that
    holds S. Its next forward would then meet a line held shared.
11. A transaction whose requester is reset is not ended at once. It still
    waits for the answers of the other clusters, because an owner that has not
    yet seen its ``FwdGetX`` still holds the line and can go on storing. The
    home poisons the line when the transaction ends, not at the
    ``ClusterReset``, so that a store the owner makes in between, which the
    ``FwdGetX`` then carries to the reset cluster, is counted as lost.
12. The data a reset requester was acquiring counts as sent to it when the home
    sent ``Data`` or ``GrantX``, or the owner answered ``FwdAck``. A
    ``GrantX`` carries no data but lets the cluster store, and a ``FwdAck``
    means the owner's line went to the requester. The model also passes when
    ``Data`` with grant S does not poison the line, so that case is poisoned
    only because the specification asks for it.
13. A request or forward told to wait by a lookup that missed a release of its
    line is woken when its event is taken. The remote fill model counts a
    release as missed when it came in the three cycles from the lookup to the
    event. The design states no rule for this case, and without one such a
    waiter is never woken.
14. Stage A of the fill engine takes the first entry, in entry order, that has
    an owner ready (its previous Unblock has left) or a reader left to serve,
    and waits for a slot of that core rather than pass it over. The design does
    not state the order across entries.
15. A reader merged in the cycle in which stage B writes the owner's response
    is in both the response, which becomes DataS, and the ``cores`` of the
    fill pass that stage B offers in that cycle.
16. ``rac_filling`` refers to the current request of the entry. It clears in
    the cycle after ``EVT_FILL_DONE`` or the entry's next ``EVT_MISS``,
    whichever comes first, and the next request is sent once the previous
    fill is done and its readers are served. With the signal
    kept for the entry, a new miss reads as local until the old fill ends,
    and a forward that looks the line up then waits with nothing to wake it
    (``model_remote_forward_stale_filling``).
17. In the remote fill model a core takes its line in one step and may send
    its GrantAck in the cycle after the line is written, a cycle sooner than
    two beats allow. A tracker replay after ``EVT_RETRY`` or a refused merge
    comes after a free delay rather than eight cycles.
18. A pass that P0 issues in a fill's P2 cycle takes the fill's tags from P2,
    as it takes the P2 directory write. It enters P1 at the edge at which the
    tag write register loads, so neither the register's bypass to P0 nor the
    update of a pass already in P1 reaches it. Without the bypass from P2
    (``TAG_BYPASS_FROM_P2`` cleared) it decodes a miss on the line just
    installed, after 18,686 states.

Counterexamples
---------------

Each counterexample is kept as a scenario in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1

   * - scenario
     - model
     - found
     - decided
   * - ``model_putm_before_forward``
     - ``msg_level``
     - The old owner's ``PutM`` overtakes the ``FwdGetX``, is ignored, and its
       ``WbAck`` frees the buffer. The forward is answered ``NackSD`` and the
       requester gets stale memory.
     - decision 1
   * - ``model_replayed_forward``
     - ``msg_level_replay_fwd``
     - A copy of an old ``FwdGetS`` arrives after the next forward. With the
       model's first one-bit counter it looked new and met a second forward.
     - The forward handler rejects a forward already seen. The model bounds the
       lifetime of a copy (sequence numbers above).
   * - ``model_snoop_result_in_p2``
     - ``bank_pipe``
     - A ``SnpAck`` written to the directory on arrival leaves a forward pass in
       flight with a stale entry.
     - decision 6
   * - ``model_dir_bypass``
     - ``bank_pipe`` with ``DIR_BYPASS`` cleared
     - A request read in P0 misses the fill's P2 write.
     - Confirms the bypass.
   * - ``model_srsp_order``
     - ``bank_pipe`` with ``SRSP_IN_ORDER`` cleared
     - A ``SnpAck`` overtakes the same core's ``WbData`` and the forward answers
       with the old array data.
     - Confirms DR-01.
   * - ``model_reset_stale_request``
     - ``msg_level_reset``
     - A ``GetX`` sent before the reset reaches the home before the
       ``ClusterReset``. Its ``FwdGetX`` moves the other cluster's dirty line to
       the reset cluster, which drops it as stale, and memory keeps an old
       value that it does not mark.
     - decision 12 (``FwdAck``)
   * - ``model_reset_forward_target``
     - ``msg_level_reset``
     - The owner answers ``FwdGetS`` with grant S and is reset before its
       answer reaches the home. The home served the requester with grant E and
       recorded it as owner while it held S, and the next ``FwdGetS`` met a
       line held shared.
     - decision 10
   * - ``model_reset_upgrade_granted``
     - ``msg_level_reset``
     - The reset cluster was granted its ``Upg`` with ``GrantX`` and stored
       before its ``Unblock`` reached the home. No data had been sent to it, so
       the home did not poison the line, and memory kept the old value.
     - decision 12 (``GrantX``)
   * - ``model_reset_late_owner_store``
     - ``msg_level_reset``
     - With the line poisoned at the ``ClusterReset`` of the requester, the
       owner stores before the ``FwdGetX`` reaches it, and that store goes to
       the reset cluster and is lost after the poisoning.
     - decision 11
   * - ``model_remote_forward_stale_filling``
     - ``remote_fill`` with ``FILLING_PER_REQUEST`` cleared
     - Core 0 takes its DataE for A and its GrantAck frees entry 0 while the
       fill of A is held in P1 behind a RdS of core 1. Entry 0 misses on B.
       A ``FwdGetS`` for B (the cluster dropped B clean) looks B up while
       ``rac_filling`` of entry 0 is still set by A, is told ``FWDR_WAIT``,
       and is never woken. The forward, the GetS and the home wait on each
       other.
     - ``rac_filling`` refers to the current request (decision 16)

Scenario format
~~~~~~~~~~~~~~~

A scenario is plain text, one event per line, in the order the model took
them. Lines starting with ``#`` are comments. Clusters and cores are numbered
from 0, and ``C.K`` names core K of cluster C (the bank scenarios have one
cluster and name only the core).

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - ``core C.K RdS|RdX|Upg``
     - the core sends the request
   * - ``core C.K store V``, ``core C.K drop``, ``core C.K WbData V``
     - the core stores V, drops a clean line, or writes its line back
   * - ``core C.K take OP``, ``core C.K answer OP``
     - the core takes the next response, or answers the next snoop
   * - ``core C.K GrantAck``, ``core C.K SnpAck``
     - the core's SRSP message, where its order matters
   * - ``fabric deliver MSG [field=value ...] SRC->DST``
     - the fabric delivers that message (``home`` names the home)
   * - ``fabric replay MSG ...``, ``fabric deliver copy MSG ...``
     - the fabric makes a copy of a message in flight, and later delivers it
   * - ``l2 C evict``
     - the L2 of cluster C chooses the line as a victim
   * - ``reset cluster C``
     - cache reset of cluster C
   * - ``core K RdS A``, ``core K take DataE A``, ``line=A``
     - the remote fill scenarios name the line, A in bank 0 or B in bank 1
   * - ``clock N``
     - N cycles of the bank pass
   * - ``expect TEXT``
     - what the specification requires at that point

Left out
--------

* Only one cache reset is checked, of cluster 1 in ``msg_level_reset`` and of
  an abstracted cluster in ``compose_abstract_reset``. The ``ClusterReset`` is
  never lost or sent again, and the register reset is not modelled.
  ``compose_detail`` and the bank model have no cache reset, so a reset of a
  cluster with two L1s is not checked.
* Escalation and the home's reservation for the oldest escalated requester are
  abstracted to a free retry delay. Starvation is not checked.
* Merging of reads onto a pending ``GetS`` is modelled only in the remote fill
  model. In the other models a second reader waits in the wait list.
* CRC, ECC and the error log are not modelled, so poison comes only from a
  cache reset, never from a data error. Every store writes the whole line, and a
  partial store to a poisoned line is not modelled. Copies of responses are not
  injected.
* One line address only, so inclusion victims of other lines and the
  write-back buffer full case are outside the message-level model. The bank
  model has no victim eviction and no write-back buffer.
* In the bank model the fill's data reaches the core from P4 rather than
  straight from the RAC buffer.
* The remote fill model has no victims, ``PASS_EVICT`` or write-back buffer,
  one set per bank and one way per set (so every way is never busy), no Nack,
  timeout or repeated answer from the home, no poison and no answer that
  fails its checks. It
  leaves out the grant of new requests one cycle in eight. A merge onto an
  entry whose previous readers are still unserved needs a third requester and
  is not reached. Starvation, such as a write-back at P0 that never wins the
  bank's slot ask, is not checked.
* In the bank and remote fill models the P1 hold ends once the older pass of
  the set has left P3. The design holds P1 while that pass is in P4 as well.
