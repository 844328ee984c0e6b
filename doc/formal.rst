Formal proofs
=============

The proofs cover the properties that random simulation reaches least often:
order, nothing lost or duplicated, at most one acceptance, and progress within
a bound. Each unit is wrapped in ``formal/<unit>_formal.sv``, which drives the
unit's inputs freely, holds the environment assumptions and states the
properties as immediate assertions with helper registers for history. The
same properties are written as concurrent SVA in bound checkers that run in
the simulator (see `Simulation`_).

``make formal`` runs every task of every ``formal/*.sby`` in its own folder
under ``build/formal/``, ``FORMAL_JOBS`` tasks at a time (one a core by
default), and prints ``N passed, N failed``. A task passes only
when SymbiYosys reports ``PASS``. A failure, an undecided induction
(``UNKNOWN``), a tool error and a time-out of ``FORMAL_TIMEOUT`` (900 s) all
count as failed. Every wrapper starts in reset, and reset may be asserted
again at any cycle.

Method
------

Order and loss are checked with a shadow counter. A free input picks one
push, and the wrapper records the pushed value and the number of entries
ahead of it. Every pop decrements that number, and the pop that finds it at
zero must return the recorded value. Because the picked push is arbitrary,
the proof covers every entry: an entry that was lost, duplicated or
reordered changes either the count or the value seen at that pop.

Unbounded results come from ``abc pdr`` or from k-induction with ``smtbmc``.
For k-induction the wrapper also asserts invariants that tie its reference
state to the unit's registers, so that the induction step holds. The cover
tasks show that the assertions are not vacuous: each reaches the deepest
case of its property (the followed entry at the far end of a full queue, a
requester served after exactly N - 1 others, a replay of a number already
answered).

Properties
----------

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Property
     - Engine
     - Kind
     - Result
     - Time
   * - ``bd_fifo``, width 4, depth 3 and depth 4
     - The followed entry leaves with its own value after exactly the entries
       that were ahead of it. The fill level equals pushes less pops and
       never exceeds the depth. ``out_valid`` and ``in_ready`` follow the
       fill level.
     - abc pdr
     - unbounded
     - pass
     - 1 s, 2 s
   * - ``bd_rr_arb``, N 4 without hold, N 4 and N 5 with hold
     - While a requester keeps its request, at most N - 1 grants are used by
       others before its own is used. With ``advance`` asserted every cycle,
       a waiting requester is therefore granted within N cycles. A grant is
       one-hot, requested, and present whenever any request is.
     - abc pdr
     - unbounded
     - pass
     - under 1 s each
   * - ``bd_fwd_window``, full size (16-bit numbers, 128-entry window, 16
       answer ports)
     - No number at or beyond 128 from the window base is accepted. A number
       that was accepted is rejected as a replay until the window base has
       passed it. The base never passes a number that was accepted and not
       yet answered.
     - smtbmc bitwuzla
     - unbounded, k-induction with k = 6
     - pass
     - 45 s
   * - ``bd_err_log``, 3 inputs, depth 4, 3-bit counters
     - The record of the lowest SOURCE field, of the lowest input among
       equals, is logged. The followed record leaves the log in order and
       intact. The level equals records logged less records popped. Each
       class counter and the overflow counter add the reports of the cycle
       (after a clear, from zero) and hold at the maximum instead of
       wrapping.
     - abc pdr
     - unbounded
     - pass
     - 47 s
   * - ``bd_wbb``, 4 entries (``ENTRIES``), 4 banks
     - An entry is freed only by its own WbAck: the entry and generation of
       the tag, the line address, attempt 0, after its PutM left. A forward
       read that answers ``hit`` names an entry that held the forward's line
       in the cycle of the array read, and returns that entry's data and
       poison bit.
     - smtbmc yices
     - unbounded, k-induction with k = 4
     - pass
     - 8 s
   * - ``bd_rsp_buffer`` (the core egress slots and reservations), 2 cores,
       2-bit lines, with 2 banks and 2 lines, 4 banks and 2 lines, 2
       banks and 4 lines, and 2 banks and 3 lines a core (a count that is
       not a power of two, as the design's five)
     - A grant answers an ask (the RAC's in its cycle, a bank's of the cycle
       before) and names a slot that is free, and no two writers are given
       one slot, so a core never holds more lines than its buffer.
       ``rsp_full`` is set exactly when no slot of the core is left. Every
       written slot stays written until it is read, is read exactly once,
       in the order of writing, with the line that was written, and is free
       after the read.
     - abc pdr
     - unbounded
     - pass
     - 5 s, 12 s, 67 s, 19 s
   * - ``bd_rac_backoff``, full size
     - A retry delay lies between 1 and the window of its attempt: the base
       doubled per retry after the first, capped at 256, and the base alone
       once escalated.
     - abc pdr
     - unbounded
     - pass
     - 2 s
   * - ``bd_rac_req`` with ``bd_rac_check``, 4 entries (``BD_RAC_ENTRIES``),
       lines limited to 8 and a base window of 1 or 2 that may change in any
       cycle
     - The followed entry never holds the same line as another live entry. It
       acts on an answer at most once per tag (generation and attempt), and
       an answer it takes carries the tag and line of its current request.
       Once Nacked it leaves its backoff within the window drawn in the
       Nack's cycle, and with the REQ port ready it sends its retry within
       that window plus one cycle per entry. A first attempt is offered only
       when the entry's previous fill is installed and its readers served,
       and the direct path takes no answer while the entry keeps the record
       of its previous request.
     - smtbmc bitwuzla
     - bounded, depth 16
     - pass
     - 117 s

   * - ``bd_trk_lookup``, full size (64 entries), with a model of the
       bank's P1 register
     - The lookup's copy of P1 holds the bank's P1 valid, and its line while
       a pass is in P1. Every hold on that line (a request's lock, a release
       record or a victim lock) makes the lookup hit and name a holder as the
       owner, else a reserved entry. Every way that a hold keeps in the set
       is out of victim choice. The line is remote, and mergeable, exactly
       when its owner waits for the home without data.
     - abc pdr
     - unbounded
     - pass
     - 51 s
   * - ``bd_trk_age`` with ``bd_trk_oldest``, 4 slots, 2 banks
     - The age matrix orders every pair of inserted slots as they were
       inserted, the lower bank first within a cycle. Exactly one waiter is
       woken when any waits, and never one inserted after another waiter.
     - abc pdr
     - unbounded
     - pass
     - 1 s
   * - ``bd_trk_entry``, full size (8 cores)
     - The pending-snoop vector equals the cores snooped in the round less
       those whose answer was counted, so it empties exactly when the last
       of them has answered. A victim snoop round ends in the cycle after
       that.
     - abc pdr
     - unbounded
     - pass
     - 1 s
   * - ``bd_trk_entry`` lock fields, full size
     - A request's lock begins only at the bank's grant, snoop or miss for a
       queued or completion pass, or at the fill of the entry it merged on,
       and keeps the request's line. A release record begins only when the
       entry has none, on the request's line, in the cycle the request's lock
       ends or the merged request is acknowledged, also when a new request
       takes the entry in that cycle. It waits for a fill only from its start
       and stops waiting only at that fill. A victim lock begins only at the
       miss that chose it, and its record at the eviction. Records end only
       when a release engine hands them on.
     - abc pdr
     - unbounded
     - pass
     - 25 s
   * - ``bd_trk_release``, full size (64 entries), one bank
     - A hand-on names a record or victim lock of the engine's bank that was
       held in the cycle before and is still held, and never a record that
       waits for its fill, and the line it hands on is that lock's line. A
       lock in stage S is held by its entry, lies in the engine's bank, does
       not wait for its fill and is not in stage B. A waiter is woken only
       from the wait state, on the released line, with no request lock,
       record, victim lock or reservation left on that line. A wait on a line
       that a hand-on left free is taken when it arrives in the cycle of the
       hand-on or in one of the two cycles after, unless stage B named the
       line again or a wait on it was taken in between.
     - smtbmc yices
     - unbounded, k-induction with k = 2
     - pass
     - 85 s
   * - two ``bd_trk_entry``, an owner and a reader, full size
     - While the reader is merged, the owner holds the reader's line by its
       miss or by its record waiting for the fill, and that fill is still
       due. At the fill, and while the reader's record waits for that fill,
       the owner's request holds the line.
     - abc bmc3
     - bounded, depth 20
     - pass
     - 20 s
   * - ``bd_tracker`` whole, 2 cores of 2 IDs (4 entries), 16-bit line
       addresses, four lines in two banks
     - Every hold on a line (request lock, release record, victim lock,
       victim record) belongs to one request, or to one request and the
       readers merged on its fill. A victim lock or victim record shares its
       line with no other hold.
     - smtbmc bitwuzla
     - unbounded, k-induction with k = 1
     - pass
     - 25 s
   * - ``bd_core_srsp``, one core, queue depth 2 and depth 4
     - The followed message leaves after exactly the messages ahead of it,
       with its own core, opcode, tag, ID, address and poison. Nothing leaves
       that did not arrive, and nothing passes a write-back that the bank has
       not finished.
     - abc pdr
     - unbounded
     - pass
     - 15 s, 61 s
   * - ``bd_trk_srsp``, full size (64 entries, 8 cores)
     - Each core's intake register holds the message taken at the core's
       last handshake until the port is ready again, and the message is
       checked in that cycle. A snoop response clears exactly its own core's
       bit in the entry it names, when the interface rules let it count, and
       nothing else does. Its data are written to that entry's line, from
       its own core. A GrantAck frees exactly its own entry, and only once
       that entry is granted, or served by the RAC, with no release record
       or victim lock left. A GrantAck for such an entry that is still
       handing on its last locks waits. A response that does not count is
       reported in the next cycle.
     - smtbmc yices
     - unbounded, k-induction with k = 2
     - pass
     - 59 s

Times are the wall-clock times that ``make formal`` printed on the project
machine, partly while it was loaded. The cover tasks take 1 s to 6 s each,
except 11 s for ``bd_fwd_window``, 23 s for ``bd_rac``, 22 s for ``bd_wbb``,
12 s for ``bd_trk_srsp``, 26 s for ``bd_tracker_lock`` and 261 s for
``bd_trk_lock_release``. Run one task at
a time, the whole target took up to 8 minutes on the loaded machine.

Environment assumptions
-----------------------

``bd_fwd_window`` is proved under the contract that ``bd_fwd`` keeps: a
number is accepted only when the check returns ``SYN_NONE``, and an answer
names a number inside the window that was accepted and not yet answered.
The watched number is a free input held constant after reset.

``bd_wbb`` is proved under the contract of the banks and the forward
handler: a bank writes only the entry it was granted, once per grant, and the
forward handler keeps at most one read outstanding and names an existing
entry. WbAck headers, grants, PutM backpressure and reset are free. The
wrapper keeps a reference of each entry (generation counted from the grants,
line and data from the bank's write, PutM sent, freed by a matching WbAck)
and asserts invariants that tie it to the unit's registers and array, so
that the induction step holds. Line addresses are drawn from four values and
the data carry free values in the first and last bit and the poison bit,
with the other bits zero. The unit compares addresses only for equality and
moves data without inspecting them, which is why four addresses and two data
bits are taken to stand for all of them. The wrapper maps memories to
registers (``memory_map``). Without it, each cover step past the sixth took
more than a minute.

The ``bd_wbb`` cover task reaches an entry freed by its own WbAck after its
second grant (step 16), a hit on an entry in its second generation and a
miss on an entry that was reused (step 13), and a WbAck with a stale
generation refused while the entry waits (step 8).

``bd_rac_req`` and ``bd_rac_check`` are proved under the contract that the
banks, the tracker and the fill engine keep: a bank decides a miss only for
an idle entry whose line no other live entry and no miss in flight holds, the
fill engine takes only an owner that has its answer, and only once the
entry keeps no record of its previous request, and gives back only a fill it
took, and a Data answer reaches the fabric-in register in the cycle after the
port with the same header. ``BACKOFF_BASE`` and ``ESC_THRESHOLD`` are free in
every cycle, and the cluster, the epoch and the followed entry are free
inputs held constant after reset. A harness that takes the window from the
base of the cycle after the RAC draws the delay fails at the window
assertion. The unbounded proof (``abc pdr``) did
not finish within 300 s at 4 entries, so the result is bounded. Without the
fix that keeps a miss sent from P2 out of ``R_WAIT`` until its event arrives,
the same run fails at step 3 with two live entries on one line.

``bd_trk_lookup`` is proved for any contents of the 64 entries, under the lock
rule for the remote answers only: an entry that waits for the home holds its
line alone. It is one step of the rule that a line has one lock holder (see
`One lock holder`_). The bank's P1 register is modelled as the bank keeps it:
an issue loads it, and a pass that is not held leaves. Issue and hold are
free, also in reset. The answers are checked for the copy's line, and the
copy against the model, which together give the answers for the pass in P1.
Checked against the model directly, ``abc pdr`` did not finish within 14
minutes.

``bd_trk_age`` is proved under the rule of the tracker's event decode: a bank
inserts at most one slot a cycle, two banks never insert the same slot, and
only inserted slots wait. The followed pair is a free input held constant
after reset.

``bd_trk_entry`` is proved under the contracts of the parts around it: a
snoop leaves only for a core that has one to send, a response counts only
for a core whose snoop has left and that has not answered, the completion
pass is picked only with the vector empty, a request arrives only at an
idle entry or at one whose GrantAck is taken in the same cycle,
``EVT_FILL_DONE`` comes only to a missing entry whose victim
is out, and a GrantAck reaches a missing or merged entry only once its victim
is out and the victim lock handed on (the RAC serves the line only then). The
``bd_trk_srsp`` proof shows the second contract, and the tracker checker the
others in simulation.

The lock fields of ``bd_trk_entry`` (``bd_trk_lock_entry``) are proved with
every control input free except for these contracts: ingress allocates only an
idle entry, or one whose GrantAck is taken in the same cycle and then for
another line, a GrantAck is taken only once the entry's record and victim lock
are handed on (``bd_trk_srsp`` proof), the RAC fills a missing entry or its
merged readers only once the victim is out, the bank never tells a
completion pass to wait, and a release engine hands on only a record or
victim lock that is held, never a record that waits for its fill
(``bd_trk_release`` proof).

``bd_trk_release`` (``bd_trk_lock_release``) is proved for the engine of bank
1 with the entries, the forward waiters, the age matrix and the bank's events
free, under what the entry proof shows: a record waits for its fill only
from its start, keeps its line while it is held and is cleared only when
handed on, which for a line of the engine's bank only that engine does. An
entry never holds a victim lock and a victim record at once, and its victim
record keeps its line and the entry's bank while it is held. A victim lies
in its entry's bank, which the tracker checker asserts in simulation. Line
addresses are drawn from four values, two in the engine's bank and two in
another, because the engine compares addresses only for equality and by
bank. The order among waiters is left to the ``bd_trk_age`` proof, so only
the line and the locks of a woken waiter are checked here. The wrapper
reads the engine's pick register and stage B registers, and their part of
the property serves as the invariant of the induction.

The bank decides a wait from its P1 lookup, and the event reaches the engine
two cycles later. A lookup shows a lock until its hand-on in stage B, so a
wait decided from a lookup that saw the lock arrives at the latest two
cycles after the hand-on, which is the window of the wait property. The
wrapper follows the lines that hand-ons left free with ``bd_trk_late_wait``,
which ``bd_trk_release_chk`` uses for the same property in simulation. With
``HISTORY`` set to 2 the property is still proved. With ``HISTORY`` set to 1,
a cover of the property's failure, with all but two entries held idle,
reaches at step 5 a wait that arrives two cycles after the hand-on that left
its line free and is not taken. With stage A allowed to pick the lock in
stage S, a cover of the same kind reaches at step 3 a hand-on of a record
that stage S holds again. The cover task reaches, at step 4, a waiter woken
at the hand-on of a record and at that of a victim record, at step 5 a
hand-on of a pick that a forward result or a miss held in stage S, and at
step 6 a wait taken two cycles after the hand-on that left its line free.

``bd_trk_lock_merge`` joins two entries by the owner's fill as ``bd_tracker``
does: the fill names the owner as ``trk`` and ``rac``, on the line of a miss
of the owner that is still due, and it grants a merged reader and ends the
wait of a record by the same selection as the tracker. At most two misses of
the owner are due at once, the last and the one before. The bank merges the
reader only onto the owner, only while the owner holds the reader's line by
its miss or its waiting record with that fill due (the P1 lookup and hold of
step 2 below), and never in the cycle of the fill, because both come from
the line's bank. The other contracts are those of the ``bd_trk_lock_entry``
proof. ``abc pdr`` did not finish within 4 minutes, so the result is
bounded. With the release engine allowed to hand on a waiting record, the
same run fails at step 5.

``bd_core_srsp`` is proved with free port traffic, ready inputs and events.
The write-back arbiter takes only an offered write-back and the error log
only a pending record. The line data is left out of the followed message,
because the queue's own proof covers it. Together with the ``bd_trk_srsp``
proof this gives the SRSP path of one core: messages leave ingress once and
in order, and each snoop response clears one pending bit or is reported.

``bd_err_log`` counts reports by ``syndrome_class`` of ``bd_pkg``, and the
wrapper computes the expected class counts, the logged record (lowest
SOURCE field, then lowest input) and the overflow count from the ports.

``bd_rsp_buffer`` is proved for writers that keep to the reservation
protocol: a writer writes or gives back only a slot it was granted and has
not yet used, and only the RAC writes a slot in the cycle of its grant. The
wrapper keeps the state, owner, line and age rank of every slot from the
ports alone. Its cover task reaches a full core asked for by a bank, the
older of two written lines leaving, and a RAC write in the cycle of its
grant, all within 5 cycles of reset.

One lock holder
---------------

A hold of entry e on line L is a request lock (snooping, missing or
granted), a release record, a victim lock or a victim record. Each hold
belongs to a request. An allocation starts a new request of its entry, a
merged reader joins the request of its owner's hold on the line, and a
release record keeps the request of the hold it took over. An entry can take
a new request in the cycle its GrantAck is taken, and its record then keeps
the request before the new one. The rule is that
two holds of one line belong to one request, so a line has one holder or
only the holds of one request and the readers merged on its fill. A victim
lock or victim record shares its line with no other hold, and an entry never
holds its request's line and a record or victim on the same line.
``bd_trk_lock_holders`` keeps the requests, reports each entry whose holds
break the rule and gives the request locks. ``bd_trk_lock_chk`` uses it in
simulation with a 32-bit request count, and takes its request locks from it,
and the proof below uses it with a 2-bit count. The rule is stated only
there: ``bd_tracker_chk`` no longer has a check of its own on new locks.

Whole tracker
~~~~~~~~~~~~~

``bd_tracker_lock`` proves the rule on ``bd_tracker`` with all its parts,
built with ``BD_CORE_W=1``, ``BD_TXN_ID_W=1`` and ``BD_PA_W=22``: 2 cores of
2 IDs (4 entries) and 16-bit line addresses. The forward entries, banks, ways
and RAC entries keep their full counts. Requests, events, write-back
retirements and snoop responses name four lines, two of one set in bank 1
and two of one set in bank 2, and banks 0 and 3 send no events. The tracker
compares lines only for equality, by bank and by set, so these stand for all
of them. The tracker takes SRSP messages without their data
(``bd_srsp_ctl_if``) and offers its passes without lines
(``bd_pass_ctl_if``). Its port to the snoop data buffer (``bd_snp_data_if``)
is left open, because no hold depends on the data.

The wrapper keeps a P1 register for banks 1 and 2 and drives the tracker's
lookup inputs from it as ``bd_bank_front`` does. P1 loads a free line of its
bank when the free issue input is set and P1 is not held, keeps its line
while the free hold input is set, and is cleared by reset. ``p1_load`` is the
load, ``p1_next_addr`` the loaded line and ``p1_next_valid`` the P1 valid
after the edge. The P1 of banks 0 and 3 stays empty.

The bank side is free except for the bank's contract. A bank reports events
only on lines of its own bank and only for an entry whose pass it decoded:

.. list-table::
   :header-rows: 1

   * - Event
     - Sent only when
   * - ``EVT_GRANT``, ``EVT_SNOOP``, ``EVT_MISS``
     - the entry is queued or its completion pass is in the bank, the event
       is on the entry's line, the bank's P1 holds that line, and the
       tracker's lookup reports no hit or the entry itself as the owner
   * - victim of ``EVT_MISS``
     - the victim is another line of the set that no entry holds
   * - ``EVT_WAIT``
     - the entry is queued (a completion pass is never told to wait)
   * - ``EVT_MERGE``
     - the entry is queued, and unless the RAC has closed merging on the
       owner, the owner is another entry that holds the line by its miss or
       by its release record waiting for that miss's fill
   * - ``EVT_RETRY``
     - the entry is queued, its completion pass is in the bank, or its victim
       waits for eviction
   * - ``EVT_EVICT_DONE``
     - the entry's victim waits for eviction
   * - ``EVT_FILL_DONE``
     - the RAC fills a miss that a bank decided and that is not yet filled,
       naming the missing entry as ``trk`` and ``rac``, and a missing entry's
       victim is out

Ingress allocates only an entry that the tracker shows as not busy, and
never on the line of the release record that the tracker shows for it. In
the cycle in which an entry's GrantAck is taken from the intake register, the
entry is shown free with its request's line as the record, so it can be
allocated then. The RAC reports an entry served only once its victim is out.
Snoop responses, GrantAcks, ready signals, forward results, ``rac_filling``
and ``rac_merge_closed`` are free.

The bank decides from its P1 lookup, some cycles before its event reaches
the tracker. The P1 hold keeps every other decision on the set out of that
window, and a fill or a GrantAck adds holds only on a line that is already
held, so a line that the lookup found free is still free when the event
arrives. The proof therefore takes a grant, snoop or miss only in a cycle in
which the bank's P1 holds the event's line, and reads the lookup in that
cycle. The tracker answers it over its own copy of P1, as in the design.

The property ``a_one_holder`` is a clocked ``assert property``. The
induction is strengthened by immediate assertions, in the same cycle, of the
rule itself and of these invariants:

* The victim and record fields of each entry agree as the
  ``bd_trk_lock_entry`` proof shows, and a busy entry has no record on its
  own request's line. An entry that the tracker's copy of ``rac_served``
  marks as served has no victim, so a GrantAck taken on that copy leaves no
  victim lock behind.
* A merged reader's owner holds the reader's line, in the reader's request,
  by its miss or by a release record that waits for its own fill.
* A miss that the RAC has yet to fill is held by its entry's miss or by that
  entry's record waiting for the fill.
* The tracker's copy of each bank's P1 valid equals the wrapper's P1 valid,
  and while it is set the copy's address equals the P1 line.
* Stage S and stage B of each release engine each hold at most one lock,
  never the same one. A record there is a held record of the engine's bank
  that does not wait for its fill, and a victim lock there is a released
  victim lock of the engine's bank.
* Every held line is one of the four.

Without the lookup rule, or without the rule that P1 holds the event's line,
the run fails at step 4 with two misses on one line. With the release engine
allowed to pick a record that waits for its fill, the invariant of its stages
fails at step 6. The cover task reaches, at step 7, a
request waiting on a held line while two readers hold lines granted at the
fills of their owners' misses.

Full size
~~~~~~~~~

At full size the rule is composed from the part proofs and the bank's
contract:

1. By the ``bd_trk_lock_entry`` proof a hold begins in one of five ways: the
   bank's ``EVT_GRANT``, ``EVT_SNOOP`` or ``EVT_MISS`` for a pass of e's
   request on L, the ``EVT_MISS`` that chose L as e's victim, the fill of the
   owner that e merged on, e's GrantAck while merged (its record then waits
   for that fill), or a hand-over inside e (request lock to record, victim
   lock to victim record) on the same line in the same cycle, which adds no
   holder and leaves no gap. A hold ends only at such a hand-over or when a
   release engine hands it on.
2. The bank decides a grant, snoop or miss from its P1 lookup of L only when
   the lookup names no holder other than e, and takes a victim only from a
   way that the lookup does not report locked and that is not busy (see
   ``design.rst``, Pass decode in P2). The tracker answers the lookup over
   its own copy of P1, which loads and holds as P1 does (``design.rst``,
   Lookups). By the ``bd_trk_lookup`` proof the lookup reports every hold. A
   pass waits in P1 while a pass of its set is in P2 to P4, so the event of
   the previous decision on the set has reached the entries before the
   lookup, and the next decision is looked up only after this one's event. The first two ways therefore begin a hold only on
   a line that no other entry holds.
3. A merge onto owner o is decided only when the lookup shows o missing on L
   with a GetS. o holds L until its fill, or until its GrantAck, after which
   its record waits for the fill. By the ``bd_trk_lock_release`` proof a
   waiting record is never handed on, and by the entry proof it stops
   waiting only at the ``EVT_FILL_DONE`` of o on L. ``bd_tracker`` grants the
   merged readers at the same event, selected by its ``trk`` and ``addr``,
   and the RAC sets ``trk`` and ``rac`` of a fill to o. The readers that join
   by the third and fourth ways therefore join a line that o's request holds
   without a gap, and share it only with o and o's other readers until the
   last of their records is handed on.
4. By the ``bd_trk_lock_release`` proof a waiter is woken only once no lock,
   record or reservation is left on its line. Its replay takes the lock only
   through step 2.

Step 3's invariant is proved at full size only to depth 20
(``bd_trk_lock_merge``), for one owner and one reader, with the fill's
selection copied from ``bd_tracker``. Simulation checks the rule for every
entry (``a_one_holder`` in ``bd_trk_lock_chk``, and ``a_merged_owner`` in
``bd_tracker_chk``).

Simulation
----------

The concurrent SVA versions are bound into the units by the test folders
below. Each folder's ``files.f`` lists the unit, the bound checker and a
testbench. The checkers keep a reference queue instead of a followed entry
and disable themselves while ``rst_n`` is not 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Checkers
     - Testbench
   * - ``formal_sva_common``
     - ``bd_fifo_sva``, ``bd_rr_arb_sva``
     - own: queues of depth 3 and 4 and arbiters of 4 (without hold) and 5
       (with hold) under random traffic, with phases in which every grant
       is used
   * - ``formal_sva_fwd``
     - ``bd_fwd_window_sva``
     - the ``fwd`` unit testbench
   * - ``formal_sva_regs``
     - ``bd_err_log_sva``
     - the ``regs`` unit testbench, which needs ``dv/tests/regs/regs_dpi.c``
   * - ``wbb``
     - ``a_free_own_ack`` and ``a_hit_own_line`` in ``bd_wbb_chk``, with
       the full line compared
     - the ``wbb`` unit testbench, and every top-level test through
       ``dv/bind/checkers.f``
   * - ``io_core_egress``
     - ``bd_core_egress_chk``
     - the ``io_core_egress`` unit testbench, which also fails unless the
       checker's covers of a bank's slot reserved, written and read, a RAC
       write in the cycle of its grant, and a full core asked for were each
       reached
   * - ``rac``, every top-level test
     - ``bd_rac_chk`` (``a_one_entry_per_line``, ``a_act_once``,
       ``a_retry_in_window``, with a cover each, and ``a_req_after_serve``,
       ``a_fill_after_unblock``, ``a_unblock_order``)
     - the ``rac`` unit testbench, and the top-level testbench, which binds
       every unit's checker
   * - ``tracker`` and every top-level test
     - ``bd_tracker_chk``: a woken waiter is the first on the line, and the
       pending vector holds exactly the snooped cores that have not answered
     - the ``tracker`` unit testbench and ``dv/tb``
   * - ``tracker`` and every top-level test
     - ``bd_trk_lock_chk``: one lock holder on every line (``a_one_holder``).
       Of the ``bd_trk_lock_entry`` proof, where a request lock, release
       record, victim lock and victim record begin, that a request lock and
       a new record keep the request's line, that a record waits for its
       fill only from its start, and that records end only at a hand-on.
       The end of a record's wait at its fill is not checked. Of the
       ``bd_trk_lock_release`` proof, that each engine hands on at most one
       lock and wakes at most one waiter a cycle, that a hand-on names a
       held record that does not wait for its fill or a held victim record,
       and that a waiter is woken only from the wait state with nothing left
       on its line. Covers of a line held by the readers of one fill, of a
       granted reader next to the record of another, and of a waiter woken
       at a hand-on.
     - the ``tracker`` unit testbench, and ``dv/tb`` through
       ``dv/bind/checkers.f``
   * - ``tracker`` and every top-level test
     - ``bd_trk_release_chk``, bound to each ``bd_trk_release``: the rest of
       the ``bd_trk_lock_release`` proof. A hand-on names a lock of the
       engine's bank that was live in the cycle before and still is (a
       record is live while it is held and does not wait for its fill), and
       the engine's ``line`` is that lock's line (``a_hand_on_held``,
       ``a_hand_on_line`` and their victim forms). Stage S holds at most one
       lock, which is live and not in stage B (``a_pick_one``,
       ``a_pick_held``, ``a_victim_pick_held``), and stage B holds the whole
       line of the lock it names (``a_stage_b_whole``, ``a_stage_b_line``).
       Together these are also the invariant of the release stages in the
       ``bd_tracker_lock`` proof. A wait on a line that a hand-on left free,
       arriving in the cycle of the hand-on or one of the two after, is
       taken under the proof's exceptions (``a_late_wait_taken``). At the
       end each engine's checker prints how many such waits came two cycles
       after their hand-on and how many hand-ons followed a pick that an
       event held in stage S.
     - the ``tracker`` unit testbench, and ``dv/tb`` through
       ``dv/bind/checkers.f``
   * - ``io_core_ingress`` and every top-level test
     - ``bd_core_srsp_chk``: each core's SRSP messages leave once, in arrival
       order, against a reference queue
     - the ``io_core_ingress`` unit testbench and ``dv/tb``

The entry ``tracker fault=lock_second_holder`` of ``dv/tests/tests.txt``
shows that ``a_one_holder`` still fires. ``make test`` copies ``rtl/`` into
``build/test/faults/``, plants in the copy the one-line fault of that row of
``dv/mutants/checks.csv``, with which an entry that the bank tells to wait on
a held line takes the lock instead (``bd_trk_entry``), and runs the
``tracker`` unit test on it. The entry passes only when that run fails with
the message of ``a_one_holder`` from ``bd_trk_lock_chk.sv``. A run that
passes, fails with other messages only, does not build, or a row whose line
is no longer found in the RTL fails it. ``dv/mutants/run_mutants.py
--checks`` runs the rows alone. With the fault, ``a_one_holder`` fires at
cycle 14 of seed 1, and the testbench fails some 2,000 cycles later, when the
tracker does not drain.

The entries ``tracker fault=release_stage_s_mask`` and ``tracker
fault=release_late_wait`` do the same for ``bd_trk_release_chk``. The first
removes the stage S mask from the record tokens of ``bd_trk_release``, so
stage A can pick the record that stage S holds, and ``a_pick_held`` fires at
385 ns of seed 1. The second takes a late wait only from the newest entry of
the record of recent releases, and ``a_late_wait_taken`` fires at 34,685 ns,
on a wait that arrives two cycles after its hand-on. The testbench's own
checks fail in both runs, but more than 1,400 cycles later.

A fault in the lookup that hides a granted lock lets a second entry take the
line in the same way, but the unit test's own model of the locks stops it at
its first error, before the second lock reaches the entries. In
``top_random_mixed``, whose testbench keeps no such model, the same fault is
caught by ``a_one_holder`` alone and the test's own checks pass.

Not covered
-----------

The two beats of a data line leaving back to back are checked in simulation
only (``bd_core_egress_chk``). The rule that a line has one lock holder is
proved unbounded on the whole tracker only at the size of `Whole tracker`_.
At full size its merged readers' part (step 3 of `Full size`_) is proved only
to a bound.
