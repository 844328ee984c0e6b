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
   * - Layout signs off for ``bd_wbb`` only (``make pnr``).
     - Two attempts were made on ``bd_bank``. The second routes with no DRC
       violation and meets setup at both corners and hold at the slow corner,
       but misses hold at the fast corner by 22.8 ps (total -87.8 ps) on five
       outputs. Every register and macro input meets hold. The port clock
       gets the slow corner's tree latency at both corners, which is the
       likely cause. No other unit and neither whole build has been laid out.
       The full design (829,473 cells) is far past the size the flow takes
       whole.
   * - Equivalence is proved for ``bd_wbb`` only (``make equiv``,
       ``make equiv-routed``).
     - No other unit has been run.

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
