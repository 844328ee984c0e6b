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
   * - Remote reads reach 0.474 line per cycle against 0.5 (``top_remote_bw``,
       marked ``known``).
     - With the 120-cycle round trip at the fabric ports, each of the 64
       transaction IDs must turn around in 128 cycles. The second beat and
       the GrantAck take two of the eight left, so the block has 6. It takes
       13.6 on average: 7.9 from the core request to the GetS on the REQ
       port, 5.0 from the DAT to the first beat and 0.7 from the GrantAck to
       the next request on the ID. Two attempts at the RTL were made. The
       DAT to first beat path is long because a GetS fill still reads the
       RAC line buffer so that readers merged in the cycle the data arrives
       are served.
   * - A core's request to one bank can wait past the 4,000-cycle bound while
       the same core streams hits to another bank (``top_hit_other_bank``,
       marked ``known``).
     - With seed 1, the RdS of core 0 for line 0x0000350283 in bank 3 is taken
       at cycle 780 and its first beat leaves at 5224, once the stream to
       bank 0 has stopped. The first report is at cycle 4779 ("outstanding
       over 4000 cycles"). The revised response reservations of
       ``design.rst``, which serve one core's banks in round-robin order, are
       not yet in the RTL.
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
   * - The response reservations of the four banks are granted in one chain
       in the egress, so bank 0's P1 hold decides bank 2's P0 issue in the
       same cycle.
     - The path is 1,032 ps short under ideal clocks before buffering, and
       meets by the synthesis estimate only once its high-fanout nets are
       buffered. Granting reservations a cycle after the request, or giving
       each bank its own credits, is the RTL fix.
   * - The tracker synthesized alone misses 384 MHz by 282 ps.
     - The lock lookup reads the owner's state through a 64-way multiplexer.
       In the whole design the same path has a full cycle and meets.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - A second uncorrectable read while a poison update is pending loses the
       second update.
     - The data still leaves poisoned and the error is logged, but that
       line's directory poison bit is not set.
   * - The RAC keeps at most four pending error reports and drops further
       ones.
     - A burst of more than four bad responses in consecutive cycles can go
       uncounted. ``top_faults`` logs 100% of its faults at 2%.
   * - The elaboration check warns that four array reads can pass the end of
       their arrays (``bd_bank``, ``bd_bank_arb``, the RAM wrappers' row
       select).
     - The indices come from encoders that stay in range when they are used,
       but the synthesis tool cannot prove it, and a netlist may give any
       value there.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The bank unit test does not model locked ways.
     - Victim choice that skips ways held by another transaction is covered
       only by the top-level tests (``top_random_read`` and others).
   * - The data-array unit test runs on the full build only.
     - Its planted bit flips assume the full build's macro tiling.
   * - The top-level testbench takes about 11 minutes to build under
       Verilator.
     - Coverage therefore builds it once and runs every test from the same
       binary.
   * - The testbench declares no cover points.
     - Coverage is measured on lines and branches only.
   * - The home's replay rule (rule 8 of ``interface.rst``) leaves copies
       sent before a ClusterReset to the epoch check.
     - The epoch is two bits, so four cache resets within the 1,024-cycle
       copy lifetime would let such a copy through. Only the reduced build's
       64-cycle sweep makes that possible, and no test does it.
   * - The core egress reservation has no formal proof.
     - Its proof did not finish within 15 minutes at full size and was left
       out of ``make formal``.
