Known issues
============

Each entry is a missed target, a failing test kept in the suite, a check that
is not run, a weakness found by a test, a probe or by reading the design, or a
limit that the specification sets.
A test marked ``known`` in ``dv/tests/tests.txt`` runs in every ``make test``
but does not fail it.

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The block cycles of a streamed remote read add up to 6.22 on seed 2
       of ``top_remote_bw`` (5.04 + 1.18) against the 6 that the round trip
       leaves. Seeds 1 and 3 give 5.66 and 5.53.
     - The means include the start of the run, when all 64 IDs ask at once
       and the REQ port sends one GetS a cycle, and the reads of all eight
       cores go to one set of one bank, so their passes are held in P1 four
       cycles apart. The rate of 0.504 line per cycle on every seed meets the
       target, because it is taken over the middle 80% of the reads. A
       probe of the block's handshakes on seed 2, which is not part of the
       test, gave 4.56 + 1.11 over the middle 80% of the reads and
       9.29 + 1.75 over the first 10%. For reads of random lines the test's
       own figures, over the middle 80%, are 5.47 to 5.76 (``design.rst``,
       Budgets).
   * - Nine wires of ``bd_bank`` end closer to the edge of its die than a
       block abutting the bank allows, in its layout at 0717fa4 (``make
       pnr-bd_bank``). No other unit's layout has such a wire.
     - The first is on M4 at the pin ``replay.pass[24]`` on the bank's right
       edge. The router warns of them but counts no DRC violation, because
       nothing abuts the bank in its own layout. No layout yet places a
       block against the bank, as neither whole build is laid out.
   * - Random hits with 25% RdX reach 2.314 and 2.181 accesses a cycle in
       the full build and 2.237 and 2.109 in the reduced one, on 1,024 and
       1,600 lines, against 3.2 (``top_hit_rdx`` and ``top_hit_rdx_reduced``,
       seed 1, marked ``known``). Random read hits meet the target
       (``top_hit_throughput``, ``top_hit_throughput_reduced``).
     - The cores drop DataE copies silently, so about a third of the
       requests find the line still listed for another core and need a snoop
       and a completion pass, and every DataM comes back as a write-back
       pass. At 1.3 bank passes an access, counted by a probe that is not
       part of the test, the four banks would carry about 3.1 accesses a
       cycle of this mix with every bank cycle used, and they issue in 71%
       of their cycles (``design.rst``, Budgets). One design change was
       measured against this mix (per-ID request slots, full cores left out
       of the picks and a fifth response line), and a second was not made,
       because the bank passes that the mix needs set the limit.
   * - The block assembled from the unit layouts misses 384 MHz: setup by
       2,007.2 ps at WC, hold by 360.1 ps at WC and by 83.6 ps at BC
       (``make timing-assembled`` at b8bd4f5, ``synthesis.rst``, Assembled
       timing results).
     - The setup paths between units cross two to four units in one
       cycle (a bank's P2 miss through the RAC to the fabric out's REQ
       buffer, a forward handler's offer to the egress slot state). Each
       unit meets its own port budgets, and the flat synthesis
       meets the paths (+72 ps), but the unit netlists are built only to
       their budgets. A register at a unit border would add a cycle to the
       miss and request paths and is not made. The hold misses come from the
       spread of the units' own clock trees (about 150 ps to 480 ps), which
       no top clock tree balances.
   * - The top's wires and clock are not laid out.
     - The assembled timing gives each top net 8.65 fF, with no resistance
       and no repeater, and brings the clock to every unit's ``clk`` pin at
       the same time. Neither whole build is laid out: at 918,925 and
       866,298 cells each is far past the size the flow takes whole, so
       layout runs unit by unit.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The tracker synthesized alone takes 265,003 cells
       (``make synth-unit UNIT=bd_tracker``), and its layout needs a core
       of 171,411 um2 at a core utilization of 20% (``make pnr-bd_tracker``).
     - Most of it is work that each bank needs in the same cycle. Each P1
       lookup compares the request, record and victim lines of all 64
       entries, and each release engine compares its line with the same
       lines. Those wires, not the cells, set the core, because global
       routing did not converge on a core of 292 um.
   * - Ingress picks new requests and write-backs with copies of
       ``rsp_full`` and ``given_back`` a cycle old, so a core whose response
       buffer has just filled can still be offered to a bank for one cycle,
       and the bank refuses it at P0.
     - The copies keep the tracker's and egress's outputs off the path to the
       banks. Random read hits now reach 3.435 and 3.411 accesses a cycle in
       the full build and 3.284 and 3.313 in the reduced one
       (``top_hit_throughput``, ``top_hit_throughput_reduced``), above 3.2,
       against 3.487, 3.483, 3.392 and 3.374 before the copies, the bank's
       tag write register and its fill order. On the reduced build, ingress
       alone gave 3.326 and 3.343 with the copies and 3.392 and 3.362 with the
       live signals in a trial.
   * - A request that ingress offers from its port register on a verdict that
       turns out wrong costs its bank a cycle, because the bank kills the pass
       (``cancel``). A verdict wrong the other way sends the request through
       its slot a cycle later.
     - The verdict follows the tracker's status and a GrantAck handed to the
       tracker in the cycle before, but not a GrantAck that the tracker keeps
       while the entry's release record or victim lock is handed on. One
       cancel was seen over the top-level runs that report them
       (``top_hit_throughput_reduced``, seed 1).
   * - Paths from an input port to an output port remain in several units,
       for example in ingress from the tracker's status to ``core_req_ready``
       and to the tracker's allocation, and from a core's SRSP port to the
       tracker and the forward handler, and in the bank from ``cancel`` to the
       response slot ask.
     - Each meets its unit's layout with the port budgets of both sides
       (``synthesis.rst``, Layout results), and the flat synthesis times the
       composed paths. Only the tracker and the snoop data buffer are built so
       that no such path exists, and their synthesis fails on one.
   * - ``bd_core_egress`` takes 136,501 cells and 24,320 flops with five
       response lines a core, against 106,947 and 19,748 with four
       (``make synth-unit UNIT=bd_core_egress``).
     - The fifth lines are 8 x 560 flops with their write and
       read multiplexers. They were added because random hits lost about 8% of
       their bank passes to passes that reached P2 without a slot.
   * - A reader whose lookup falls in the two cycles after the RAC takes
       its owner's Data answer is told the line is mergeable, has its
       merge refused and replays after eight cycles.
     - The tracker's lookups read a registered copy of ``rac_filling``,
       so the line turns local in the lookups one cycle after it does in
       the RAC (``design.rst``, Lookups). Before the copy the window was
       one cycle. It costs time, not correctness.

   * - Answers to forwards on the RSP vnet are not held behind an Unblock
       of their line at the fabric out, which holds only REQ and DAT
       messages (``design.rst``, Fabric ports).
     - The home sends no forward for a line while this cluster's
       transaction on it is open, and the sequence window drops copies, so
       such an answer cannot be due while the line's Unblock is. No check
       in the block enforces it.
   * - The line hold at the fabric out assumes that no REQ or DAT message
       about a line is already on its port when the RAC starts to cover the
       line, the cycle after the line's fill is loaded.
     - The line is locked in the tracker from the miss to the fill, a
       request for a line in the write-back buffer waits for its WbAck, and
       the home forwards nothing for the line meanwhile, so no other message
       about it can be waiting then. If one were, it would drop its
       ``valid``, which ``a_req_hold`` and ``a_dat_hold`` of
       ``bd_fab_out_chk`` report in every simulation.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - No check finds a testbench process that makes two nonblocking
       assignments to one variable in one time step.
     - Such a testbench runs different stimulus in the coverage build
       (``coverage.rst``, Verilator and the checkers). In ``fwd_wbb_fair`` the
       pair cut the stream of 16 forwards to one. The testbenches were
       searched only for a valid cleared right after its handshake, and no
       other case was found.
   * - The remote fill model (``make model``) does not reach a second fill
       that meets a loaded tag write register, nor a new request that goes
       ahead of a fill in the fill's first cycle on offer.
     - Its banks hold one set and one line, and its two requesters are busy
       with the owner's miss when a fill waits, so both rules are modelled
       but never exercised (``protocol_model.rst``, Remote fill model). The
       ``bank`` unit test and ``bd_bank_chk`` reach both.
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
       fill) is proved on the whole ``bd_tracker`` only at 2 cores of 2 IDs
       with four lines (``bd_tracker_lock``).
     - That proof is unbounded, but besides the bank's P1 hold and decode
       rules it assumes the contracts of ingress and the RAC, asks the
       bank's lookup in the cycle of the event rather than in P1, and counts
       each entry's requests modulo 4. At full size the rule is composed from
       the part proofs (``formal.rst``, One lock holder), in which a merged
       reader's owner holding the line until the fill is proved only to
       depth 20. Simulation checks the rule in the top-level tests and the
       ``tracker`` unit test (``bd_trk_lock_chk``).
   * - The whole-tracker proof assumes that a merge names, as its owner, the
       entry whose miss is still unfilled (``bd_tracker_lock``).
     - The lookup names the lowest-numbered holder of the line, which can be
       a merged reader's release record. A merge onto it would never be
       served. That needs a merge decided while a reader of the line is
       already served, and the RAC serves a merged reader only once the
       owner's fill runs, when the lookup no longer reports the line
       mergeable. This argument is not proved.
   * - The tracker unit testbench takes the end of a release record from
       ``rel_main``.
     - It checks that a record begins in the cycle after its GrantAck, keeps
       its line and way, does not end while its fill is due, and ends within
       3,000 cycles of the fill, but it does not predict the cycle of the
       hand-on. Its model ends a victim lock at the eviction, so the victim
       record that the tracker keeps until the hand-on is not checked.
   * - ``c_fwd_before_unblock`` is reached only by copies of forwards that
       the cluster has already answered (``top_fwd_before_unblock``).
     - The home handles one transaction per line and opens the next only
       after the Unblock, so no legal forward can reach the cluster between
       a fill's Data and its Unblock. The test shows that such a copy is
       dropped, counted as a replay and not answered, and that the fill
       completes.

Limits of the specification
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - A request whose only answer is lost, or arrives only corrupted, waits
       forever.
     - The RAC has no answer timeout, because ``interface.rst`` requires a
       fabric that delivers every message intact at least once. The
       testbench's faults are copies added to the traffic.
