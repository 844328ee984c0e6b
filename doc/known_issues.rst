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
   * - The block cycles of a streamed remote read add up to 6.42 on seed 1 of
       ``top_remote_bw`` against the 6 that the round trip leaves (5.85 and
       5.83 on seeds 2 and 3).
     - The means include the start of the run, when all 64 IDs ask at once
       and the REQ port sends one GetS a cycle (about 0.4 cycle). The stream
       sends the same request of all eight cores to one set of one bank, and
       those passes are held in P1 four cycles apart. Misses that meet in one
       cycle are sent from ``R_SEND`` two cycles later. The rate of 0.501 line
       per cycle still meets the target, because it is taken over the middle
       80% of the reads.
   * - ``bd_bank`` does not route (``make pnr-bd_bank``).
     - Four layouts were made, two on the current RTL. Each left router DRC
       violations on M4 at the pin edges of the directory regfiles, which
       the macro placer packs close together whatever the halo: 692 in the
       best layout of the current RTL and 323 in the best before it. Timing
       is met before detailed routing. Placing the directory regfiles by
       hand is the next step. The hold miss at BC of the earlier layout is
       cured by a timing mode for each corner.
   * - ``bd_tracker`` is not laid out on the current RTL
       (``make pnr-bd_tracker``).
     - One layout of the RTL at ``2006111`` stops at global routing, where
       the router found no access to 1,482 pins of the regfiles that the
       macro script had set off the M4 tracks. The script now puts them on
       the tracks, but the time left did not cover another layout. After
       the clock tree and its repair, setup at WC is missed by 1,128.9 ps
       on 4,651 ends, the worst at the lookup outputs, which synthesis meets
       by 25 ps. The tracker is unlikely to sign off on this die without
       work on those paths.
   * - ``bd_core_ingress`` fails sign-off (``make pnr-bd_core_ingress``).
     - One layout on the current RTL routes with no DRC violation but misses
       setup at WC by 651.8 ps and hold by 2.7 ps at WC and 4.0 ps at BC.
       Its synthesis meets by 13 ps, so the layout loses the margin, and the
       paths have not been analysed.
   * - The reduced build misses 384 MHz by 44 ps (``make synth-reduced``).
     - The path runs from ``rst_n`` to ``core_rsp_valid`` (depth 23), through
       the RAC's write of a data line whose first beat goes to the port in
       the same cycle. A port-to-port path has only the 1,042 ps that the
       port budgets leave. The full build meets by 19 ps. Registering the
       bypass decision, or the rst_n gating, is the RTL fix. A layout of ``bd_core_ingress`` on the earlier RTL, in
       one timing mode for both corners, was stopped after its clock tree
       took 30,622 hold buffers.
   * - Neither whole build is laid out.
     - At 878,453 and 827,043 cells each is far past the size the flow
       takes whole, so layout runs unit by unit.
   * - The flat netlist of ``bd_tracker``, which layout takes, is not
       proved equal to its RTL (``make equiv-synth-bd_tracker``).
     - Its check gave no answer in 46 minutes on one thread before the merge,
       in 15 minutes on the current RTL, nor in 31 minutes on three threads,
       when it was stopped because the machine had run out of memory. The
       unit is proved equal in parts (``make equiv-parts-bd_tracker``), but
       on a synthesis of its own that keeps the parts whole, with 406,372
       cells against 289,559. Laying out that netlist, or proving the flat
       one equal to it, would close the gap.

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
   * - The tracker synthesized alone takes 289,559 cells and meets 384 MHz
       by 25 ps (``make synth-unit UNIT=bd_tracker``), which is large for
       one layout and has not been laid out.
     - The release records add a compare of every entry's record line to each
       of the four lookups and four release engines (about 41,000 cells).
       Taking a GrantAck before the fill, with each record comparing its
       bank's fill event with its line, added 25,346 cells. A few shared
       records per bank would be smaller but would make a GrantAck wait for a
       free record.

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
   * - The unit testbenches of the tracker, the core and fabric ports, the
       RAM wrappers, the reference model and the common proofs keep their
       own fail and report code.
     - They stop at the first failure or count errors through ports, so they
       were not moved onto ``bd_unit_pkg``.
   * - The home's replay rule (rule 8 of ``interface.rst``) leaves copies
       sent before a ClusterReset to the epoch check.
     - The epoch is two bits, so four cache resets within the 1,024-cycle
       copy lifetime would let such a copy through. Only the reduced build's
       64-cycle sweep makes that possible, and no test does it.
   * - The rule that a line has one lock holder (or only the readers of one
       fill) is proved only for the tracker's lookup.
     - It also rests on the bank's P1 hold and the release engines of all 64
       entries. ``bd_tracker_chk`` checks it at every new hold in simulation.
   * - The tracker unit testbench never sets ``rac_served``.
     - Its core stand-in sends a GrantAck only after the fill pass, so a
       GrantAck taken while the entry is missing or merged, and a release
       record waiting for its fill, are exercised only by the top-level tests
       (``top_remote_bw``, ``top_random_mixed``).
   * - The tracker unit testbench's bank chooses victims without regard to
       release records.
     - The real bank keeps a record's way out of victim choice
       (``trk_locked_ways``). The tracker checker therefore counts a hold
       only until the GrantAck.
   * - Three cover points are not reached, and one only on one random
       stream (``doc/coverage.rst``).
     - No test has a register reset during a tracker snoop, a forward
       between a fill's Data and its Unblock, or a power-on reset while a
       write-back waits for its WbAck. ``c_power_reset_snoop`` is reached
       only by seed 2 of ``top_reset_power``.
   * - ``make coverage`` was not run on the final RTL.
     - Its line and branch figures in ``doc/coverage.rst`` are from the run
       before the last changes of the remote path, and the cover point count
       is from ``make test``. Seven points reached only by tests that have
       not yet run in a coverage build are listed as accepted unhit there
       until a coverage run confirms them.
