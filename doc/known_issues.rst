Known issues
============

Each entry is a missed target, a failing test kept in the suite, a check that
is not run, or a weakness found by a test, a probe or by reading the design.
A test marked ``known`` in ``dv/tests/tests.txt`` runs in every ``make test``
but does not fail it.

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Remote reads reach 0.470 line per cycle against 0.5 (``top_remote_bw``,
       marked ``known``).
     - The RAC and fabric ports of the remote path in ``design.rst`` are
       built: a miss is on the REQ port in the cycle after its P2, and a Data
       answer's beat 0 two cycles after the DAT port. The tracker still frees
       an entry through its release pipeline after ``EVT_FILL_DONE``, which
       adds about six cycles from the GrantAck to the next request's P0, and
       the egress does not yet present beat 0 in the RAC's write cycle. Both
       are specified and not built. The testbench's streams put the same
       request of all eight cores into one set of one bank, so passes also
       wait in P1 for each other.
   * - ``bd_bank`` does not route (``make pnr-bd_bank``).
     - Four layouts were made, two on the current RTL. Each left router DRC
       violations on M4 at the pin edges of the directory regfiles, which
       the macro placer packs close together whatever the halo: 692 in the
       best layout of the current RTL and 323 in the best before it. Timing
       is met before detailed routing. Placing the directory regfiles by
       hand is the next step. The hold miss at BC of the earlier layout is
       cured by a timing mode for each corner.
   * - ``bd_core_ingress`` and ``bd_tracker`` are not laid out on the
       current RTL.
     - Their RTL changed with the merge of ``main`` at ``33033dd``, and the
       time left after the other units did not cover layouts of 100,000 and
       270,000 cells. A layout of ``bd_core_ingress`` on the earlier RTL, in
       one timing mode for both corners, was stopped after its clock tree
       took 30,622 hold buffers.
   * - Neither whole build is laid out.
     - At 855,581 and 808,798 cells each is far past the size the flow
       takes whole, so layout runs unit by unit.
   * - Equivalence of ``bd_tracker`` is not proved (``make equiv``).
     - The check of its 268,206 cells gave no answer in 46 minutes on one
       thread before the merge, nor in 15 minutes on the current RTL. It
       needs more threads, or the unit checked in parts.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - A request whose only answer is lost or corrupted on the fabric waits
       forever.
     - The RAC has no answer timeout. The specified fabric delivers every
       message, and the testbench's faults are copies added to the traffic.
   * - A GrantAck for an entry that is still missing or merged waits in its
       core's SRSP queue until ``EVT_FILL_DONE`` grants the entry.
     - The entry frees at its GrantAck only once it is granted. Taking the
       GrantAck of a missing entry needs ``rac_served`` from the RAC and a bank
       that retries a new miss of an entry whose previous fill is unfinished,
       and neither is in this build. A remote read's ID therefore does not yet
       turn around in the cycle of its GrantAck, as the remote path's budget
       needs.
   * - The tracker synthesized alone takes 264,363 cells.
     - The release records add a compare of every entry's record line to each
       of the four lookups and four release engines (about 41,000 cells). A
       few shared records per bank would be smaller but would make a
       GrantAck wait for a free record.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The equivalence checks say nothing of the values after reset.
     - They pair no registers and let the RTL start in whatever state
       matches the netlist. The gate-level reset runs (``make gate-reset``)
       check only that the control outputs are known after each reset.
   * - The gate-level runs use the synthesized netlist, not a routed one.
     - The whole top is not laid out, and the cell models run with their
       timing off.
   * - The top-level testbench takes about 11 minutes to build under
       Verilator.
     - Coverage therefore builds it once and runs every test from the same
       binary.
   * - The home's replay rule (rule 8 of ``interface.rst``) leaves copies
       sent before a ClusterReset to the epoch check.
     - The epoch is two bits, so four cache resets within the 1,024-cycle
       copy lifetime would let such a copy through. Only the reduced build's
       64-cycle sweep makes that possible, and no test does it.
   * - The rule that a line has one lock holder (or only the readers of one
       fill) is proved only for the tracker's lookup.
     - It also rests on the bank's P1 hold and the release engines of all 64
       entries. ``bd_tracker_chk`` checks it at every new hold in simulation.
   * - The tracker unit testbench's bank chooses victims without regard to
       release records.
     - The real bank keeps a record's way out of victim choice
       (``trk_locked_ways``). The tracker checker therefore counts a hold
       only until the GrantAck.
   * - No passing test keeps all 64 trackers and RAC entries busy, or backs
       off at the 256-cycle cap at the top level (``make coverage``).
     - Only ``top_remote_bw``, marked ``known``, keeps 64 misses in flight.
       The top-level tests escalate before the cap, and only the ``rac``
       unit test reaches it.
   * - No test resets the registers after a cache reset
       (``make coverage``).
     - The epoch is still 0 at every register reset of ``top_review_e`` and
       ``top_reset_apb``, so a register reset that cleared the epoch would
       not be seen.
   * - Some cases are reached only by random tests or by synthetic reports
       (``make coverage``).
     - ``top_victim_upg`` never has an upgrade open when its line is chosen
       as a victim. No top-level test sends a forward while the snoops of an
       eviction are open, or logs a format or core error.
