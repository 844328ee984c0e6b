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
under ``build/formal/`` and prints ``N passed, N failed``. A task passes only
when SymbiYosys reports ``PASS``. A failure, an undecided induction
(``UNKNOWN``), a tool error and a time-out of ``FORMAL_TIMEOUT`` (300 s) all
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
   * - ``bd_err_log``, 2 sources, depth 4, 3-bit counters
     - The followed record leaves the log in order and intact. The level
       equals records logged less records popped. Each class counter and the
       overflow counter add the reports of the cycle (after a clear, from
       zero) and hold at the maximum instead of wrapping.
     - abc pdr
     - unbounded
     - pass
     - 20 s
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

Times are the wall-clock times that ``make formal`` printed on the project
machine. The cover tasks take 1 s each, except 7 s for ``bd_fwd_window`` and
22 s for ``bd_wbb``. The whole target takes about 3 minutes on a shared
machine.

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

``bd_err_log`` counts reports by ``syndrome_class`` of ``bd_pkg``, and the
wrapper computes the expected class counts, the logged record (lowest
reporting source) and the overflow count from the ports.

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

Not covered
-----------

The core egress reservation (one writer per slot, lines of a core leaving in
the order written, the two beats of a data line back to back) was written as
a wrapper with a reference model of the slots. Its proof was not decided in
the time available at full size, with either k-induction or ``abc pdr``, so
it is not part of ``make formal``. The tracker's pending-snoop vector and
line lock depend on all 64 entries and the bank protocol, and were not
isolated.
