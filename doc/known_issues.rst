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
   * - Remote reads reach 0.463 line per cycle against 0.5 (``top_remote_bw``,
       marked ``known``).
     - Two attempts were made. The block adds about 12 cycles to the
       120-cycle round trip against a budget of 8: request to the fabric REQ
       port takes about 7 cycles, and DAT to the first beat about 5, because
       a GetS fill still reads the RAC line buffer so that readers merged in
       the cycle the data arrives are served. The testbench itself spends
       about 124 of the 128 cycles an ID may take, so the budget leaves
       almost no room.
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
   * - The home's replay check (rule 8 of ``interface.rst``) compares 4-bit
       attempt numbers within half their range.
     - A replayed request more than eight attempts old can be taken as new.
       ``top_review_b`` replays only the last eight attempts.

   * - The forward handler picks write-back buffer reads by lowest entry.
     - A forward with a high entry number could wait behind a steady stream
       of lower ones. No test has shown it.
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
   * - The core egress reservation has no formal proof.
     - Its proof did not finish within 15 minutes at full size and was left
       out of ``make formal``.
   * - The testbench's home model poisons a line lost to a cluster reset when
       its transaction ends even if a PutM wrote the line after the reset.
     - Rule 9 of ``interface.rst`` keeps such a PutM. The model is stricter
       than the rule, so no test can pass on a stale read because of it, but
       a test may see poison where the block's user would see data.
