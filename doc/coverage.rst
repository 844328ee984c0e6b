Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the
simulator that runs the regression counts neither. Every test of
``dv/tests/tests.txt`` is built with coverage and run with each of its seeds,
and the counts of the passing runs are merged. The same runs count the cover
points of the test plan, which are SVA cover properties in bound modules under
``dv/bind/``. ``make coverage`` does all of this and fails unless the merged
figures meet the target below and every cover point is hit.

The coverage build keeps the concurrent assertions of the bound checkers on,
so every run also checks them under Verilator. A test marked ``nocoverage``
in ``tests.txt`` is left out of the coverage build. No test is marked at
present. An entry that runs a test on a planted fault (``fault=``) is left
out too.

Measured code
-------------

Only the sources under ``rtl/`` are measured. The testbench, the reference
model's monitor, the memory macro models under ``dv/models/`` and the bound
checkers (``rtl/*/bd_*_chk.sv``) are switched off in
``dv/coverage/coverage.vlt``, so they add neither points nor build time. Their
cover properties are still counted.

Verilator places two kinds of point in the RTL:

.. list-table::
   :header-rows: 1

   * - Kind
     - Points
   * - line
     - every procedural block, every arm of an ``if`` that has an ``else``,
       and every case item, ``default`` included
   * - branch
     - both arms of every conditional operator, and the taken and the
       fall-through arm of every ``if`` without an ``else``

``verilator_coverage --write-info`` turns them into an lcov trace, in which
a source line is covered when any point on it was reached, and each branch
point is one branch. ``lcov --summary`` gives the line and branch figures from
that trace. Continuous assignments without a conditional operator carry no
point, and the functions of ``bd_pkg`` get none either.

A source point reached from several tops or instances is counted once, so a
unit's figure combines its own unit test with the top-level tests. A bank, for
example, is covered by ``bank`` and by the four bank instances of every
top-level test.

Flow
----

``dv/coverage/run_coverage.py`` reads the test list and each test's
``files.f``. Lines of ``files.f`` that start with ``+`` (other than
``+define+``, ``+incdir+`` and ``+libext+``) are run-time arguments and are
passed to the model when it runs. Tests whose remaining sources, defines and
C files are the same share one model. All top-level tests except
``top_reduced_smoke`` therefore run from one model of ``dv/tb/files.f``, which
is built once, and the reduced build and each unit test get a model of their
own.

Every model is verilated with ``--coverage-line --coverage-user --assert
--timing``, and ``dv/coverage/check_past.py`` then reads the generated C++
(`Verilator and the checkers`_). The C++ is compiled with ``OPT_FAST=-O1``,
which takes about half the compile time of the default ``-Os``. One generated makefile
holds the verilation, compilation and runs, and is run with
``COVERAGE_JOBS`` jobs (2 by default), which the C++ compiles share through
make's job server. Each run gets ``+seed=N`` and ``+verilator+seed+N`` and is
stopped at the test's time-out. A test marked ``randinit`` also gets
``+verilator+rand+reset+2``, so every variable without an initial value
starts from a random value drawn from the seed.

Verilator inlines every task into the process that calls it, so an initial
block that calls all the directed cases of a testbench becomes one C++
function. In the tracker testbench it grew to about 302,000 lines, which gcc
took 35 minutes to compile on an idle machine. Under Verilator the tracker's
cases therefore run as the single branch of a fork (``RUN_CASE`` in
``dv/tests/tracker/tb.sv``), which Verilator builds as a function of its own.
The largest of these has about 21,600 lines, and the model compiles in under 6
minutes with three jobs, most of which goes into the testbench's clocked
process (about 121,000 lines). Verilator starts the branch at once and resumes
the initial block when it ends, so the order of events is that of a call, and
the runs print the same counts as with plain calls. The regression simulator
schedules the branch and the join among the other processes of the time step,
which changes the run, so there the cases are called directly.
``/*verilator no_inline_task*/`` is no alternative, because Verilator refuses
it (IMPURE) on a task that uses variables of its module.

``make coverage ONLY=name1,name2`` builds and runs only the named tests, as
``make test`` does. Its gate then fails on the points that those tests do
not reach, but ``cover_points.txt`` gives the hits of the points they do
reach, which confirms the points of new tests without a full run.

A run passes under the same rule as ``make test``: exit status 0, a ``PASS``
line and no ``FAIL`` in its log. Only passing runs are merged with
``verilator_coverage --write``. A run that fails, times out or does not build
fails the target, unless the test is marked ``known`` in the test list.

``dv/coverage/report.sh`` then calls the tools on the merged data and writes:

.. list-table::
   :header-rows: 1

   * - File in ``build/coverage/``
     - Contents
   * - ``summary.txt``
     - the figures of every RTL file and overall from ``lcov --list`` and
       ``lcov --summary``, every cover point with its hits, and the errors
   * - ``rtl.info``
     - the lcov trace of the RTL, from which ``lcov --remove`` has taken the
       cover points of ``dv/`` and of the checkers
   * - ``annotate/``
     - the sources annotated by ``verilator_coverage --annotate``, with every
       point and its count, and ``%`` on each line with a point never reached
   * - ``cover_points.txt``
     - the hits of each cover point in each instance, taken from the
       annotated sources
   * - ``merged.dat``
     - the merged data of every passing run
   * - ``<build>/``
     - each model, its logs, and the log and data of each run

``genhtml build/coverage/rtl.info -o build/coverage/html`` gives the same
trace as browsable pages.

Checks
------

The target fails when any of the following holds:

* the line or the branch figure of ``lcov --summary`` is under 90%
* that summary or the annotated sources cannot be read
* a run fails or a model does not build
* the generated C++ of a model gives several instances of an assertion one
  history written from one of them
* a source under ``rtl/`` or ``dv/`` changed while the models were built and
  run, since a model can then mix old and new files
* an exclusion does not land on the line its label and pattern name, or a
  rule by file leaves out a file of the design (`Exclusions`_)
* a cover point was never hit and is not listed under `Points not hit`_
* a listed point is not declared, or was hit

Some points are reached only on one random stream, and the coverage build
does not draw the same stream as the simulator of ``make test``.

The target of 90% is fixed and is never lowered to match a result.

Verilator and the checkers
--------------------------

Two behaviours of Verilator 5.052 differ from the standard and from the
regression simulator, and the checkers and testbenches are written around
them.

Verilator keeps a single history for ``$past``, ``$stable`` or the antecedent
of ``|=>`` when the expression names a signal declared inside a generate
block, and fills it from the first instance of the block. Every other
instance then compares its own values with that instance's history, which
gives false failures and hides real ones. A checker therefore takes such a
signal from a packed array declared outside the block (``bank_pass`` in
``bd_rac_chk``), or states ``a |=> b`` as ``a |-> ##1 b``, which Verilator
checks per instance (``a_free_after_read`` in ``bd_core_egress_chk``).
``check_past.py`` fails a build whose C++ reads a history written from one
instance in several instances. A history of a checker port, which is the same
for every instance, is accepted.

In a process that waits on the clock, two nonblocking assignments to one
variable in one time step take effect in Verilator in the order of the
source, not the order in which they ran. A driver that sets ``valid`` at the
start of a task and clears it after the handshake then loses the next call's
set. Testbenches drop such a signal once, after the last transfer, or drive it
from a single assignment per cycle.

Exclusions
----------

An excluded line gets no point from Verilator. Only code that cannot be
reached by design may be excluded, such as a defensive arm that the checkers
prove unreachable. Code that is merely hard to reach is left counted, and
needs a test.

Each excluded line is a row of ``dv/coverage/exclusions.csv``: the file, a
label, a pattern and the reason. The line carries the label in a comment at
its end (``// coverage: event default``), so the exclusion follows the line
when the lines above it change. ``run_coverage.py`` finds the line by its
label, checks that the code on it matches the pattern, and writes its number
as a ``coverage_off`` line into its copy of ``dv/coverage/coverage.vlt``,
``build/coverage/coverage.vlt``, which the models are built with.
``coverage.vlt`` itself keeps only the rules by file, which leave out
``dv/`` and the checkers.

.. list-table::
   :header-rows: 1

   * - Source
     - Label, and pattern of the line
     - Excluded
     - Reason
   * - ``rtl/trk/bd_trk_entry.sv``
     - ``event default``, ``^default\s*:``
     - the ``default`` arm of the event case
     - ``bd_tracker`` sets ``evt_hit`` only for the eight event kinds that
       have arms here

``make coverage`` fails before it builds anything when a label is on no
line of its file or on several, when the code on the labelled line does not
match the pattern, when a label in ``rtl/`` has no row, when
``coverage.vlt`` names a line, or when a rule by file of ``coverage.vlt``
matches a file of the design (``rtl/bd_l2.f`` or ``rtl/bd_l2_reduced.f``).
``python3 dv/coverage/run_coverage.py --exclusions-only`` makes these checks
alone and prints each excluded line.

The exclusion used to name line 146, the line of the arm when it was
written. Lines added above it later moved the arm to line 169, and line 146
became ``d.release_victim = 1'b1`` of the ``EVT_EVICT_DONE`` arm, which was
left out in its place until the exclusion took its label.

Note that the runs from a random initial state can reach such an arm before
reset, as they reach the ``default`` arm of ``bd_bank_decode``, and an arm
that is reached stays counted.

Cover points
------------

The cover points are SVA cover properties in five bound modules. Where they
can, they watch the ports of the cluster, the interfaces of ``rtl/if/`` and
the ports of units whose internals change often, and keep their own record of
the transactions open at the ports. Only ``bd_cover_log`` and
``bd_cover_wbb`` read signals inside a unit.

.. list-table::
   :header-rows: 1

   * - Module
     - Bound into
     - Reads
   * - ``bd_cover_top``
     - ``bd_l2``
     - the ports, and the ``cfg``, ``trk_alloc``, ``wake``, ``rsp_wr`` and
       ``lookup`` interfaces
   * - ``bd_cover_log``
     - ``bd_err_log``
     - the reports at its ports, and ``push`` and ``pick_rec`` for what
       enters the log
   * - ``bd_cover_wbb``
     - ``bd_wbb``
     - ``free_vec`` and the ``rd`` interface
   * - ``bd_cover_ecc``
     - ``bd_data_array``
     - the decoder results at its ports
   * - ``bd_cover_fwd_window``
     - ``bd_fwd_window``
     - its ports, from which it keeps the oldest open sequence number

The modules are listed in ``dv/bind/checkers.f`` for the top-level tests.
``bd_cover_log``, ``bd_cover_wbb``, ``bd_cover_ecc`` and
``bd_cover_fwd_window`` are also in the file lists of ``regs``, ``wbb``,
``data_array`` and ``fwd``. A point of a module bound into several instances
is hit when any instance hits it.

A message from the fabric counts for ``bd_cover_top`` only when it is
accepted, addressed to the cluster and carries a good CRC. A request is open
from its acceptance on the REQ port to its last response beat, and a grant
from there to its GrantAck.

The hits of each point in each test come from ``verilator_coverage
--filter-type user --report hier`` on that run's data. The tables below give
up to three tests that hit each point, directed tests first.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Point
     - Case
     - Module
     - Hit by
   * - ``c_fwdgetx_dropped_line``
     - NackSD answers a FwdGetX, so the cluster had dropped the line
     - ``bd_cover_top``
     - ``top_case_putm_before_forward``, ``top_faults``, ``top_fwd_dropped``
       and 3 more
   * - ``c_fwd_meets_putm``
     - FwdGetS or FwdGetX arrives while the cluster's PutM of the line awaits
       WbAck (also DR-17)
     - ``bd_cover_top``
     - ``top_faults``, ``top_fwd_wb_race``, ``top_reset_cache`` and 8 more
   * - ``c_victim_pending_upgrade``
     - A tracker SnpInv reaches a core that has an Upg offered or open for the
       line while no other core and no forward wants it, so the line is
       an inclusion victim
     - ``bd_cover_top``
     - ``top_faults``, ``top_wb_write_heavy``, ``top_randinit_mixed`` and 1
       more
   * - ``c_nack_all_cores``
     - Nack for a line on which all eight cores have a request open (also
       DR-05)
     - ``bd_cover_top``
     - ``top_nack8``
   * - ``c_grant_no_entry``
     - Data or GrantX reported with ``SYN_NO_ENTRY``
     - ``bd_cover_log``
     - ``top_faults``, ``top_grant_none``, ``regs``

Design review
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Point
     - Case
     - Module
     - Hit by
   * - ``c_srsp_after_wbdata``
     - DR-01: a core's SnpAck or SnpAckData for a line whose WbData from that
       core awaits WbAck
     - ``bd_cover_top``
     - ``top_faults``, ``top_reset_apb``, ``top_reset_cache`` and 6 more
   * - ``c_fwd_before_unblock``
     - DR-02: a forward for a line whose Data or GrantX has arrived and whose
       Unblock has not left
     - ``bd_cover_top``
     - ``top_fwd_before_unblock``
   * - ``c_snoop_not_pending``
     - DR-03: a snoop response reported with ``SYN_SNP_NOT_PENDING``
     - ``bd_cover_log``
     - ``regs``
   * - ``c_cluster_reset_ack``
     - DR-04: ClusterResetAck received
     - ``bd_cover_top``
     - ``top_case_dir_bypass``, ``top_case_model_reset_forward_target``,
       ``top_case_model_reset_late_owner_store`` and 33 more
   * - ``c_stale_epoch``
     - DR-04: a message reported with ``SYN_STALE_EPOCH``
     - ``bd_cover_log``
     - ``top_case_model_reset_late_owner_store``,
       ``top_case_model_reset_stale_request``, ``top_reset_cache`` and 2
       more
   * - ``c_nack_escalated``
     - DR-05: Nack for an escalated request
     - ``bd_cover_top``
     - ``top_faults``, ``top_nack8``, ``top_review_b`` and 1 more
   * - ``c_backoff_cap``
     - DR-05: Nack of a request that is not escalated and whose next window,
       ``BACKOFF_BASE`` shifted left by its attempt, reaches 256 cycles
     - ``bd_cover_top``
     - ``top_backoff_cap``, ``top_capped_window``
   * - ``c_capped_window``
     - DR-05: an entry in backoff waits 255 cycles, the last cycle of the
       window capped at 256
     - ``bd_rac_chk``
     - ``top_capped_window``
   * - ``c_poison_putm``
     - DR-06: PutM sent poisoned
     - ``bd_cover_top``
     - ``top_ecc``
   * - ``c_poison_shwb``
     - DR-06: ShWb sent poisoned
     - ``bd_cover_top``
     - ``top_ecc``
   * - ``c_poison_data_out``
     - DR-06: Data sent poisoned to a requester
     - ``bd_cover_top``
     - ``top_ecc``, ``top_reset_cache``, ``top_review_d``
   * - ``c_req_while_grantack``
     - DR-07: a core's request accepted for a line whose grant to another core
       awaits its GrantAck
     - ``bd_cover_top``
     - ``top_case_dir_bypass``, ``top_faults``, ``top_reset_apb`` and 7 more
   * - ``c_fwd_meets_eviction``
     - DR-09: FwdGetS or FwdGetX for a line with a tracker snoop open and no
       core request, a victim under eviction
     - ``bd_cover_top``
     - ``top_faults``, ``top_fwd_eviction``, ``top_wb_write_heavy``
   * - ``c_wbb_read_hit``
     - DR-17: a forward served from the write-back buffer
     - ``bd_cover_wbb``
     - ``top_faults``, ``top_fwd_wb_race``, ``top_reset_apb`` and 10 more
   * - ``c_req_held_for_reset_ack``
     - DR-19: a core request offered after ClusterReset left and before its
       ClusterResetAck
     - ``bd_cover_top``
     - ``top_review_c``
   * - ``c_apb_reset_with_epoch``
     - DR-21: ``apb_rst_n`` asserted while the epoch is not 0
     - ``bd_cover_top``
     - ``top_reset_apb_epoch``
   * - ``c_grantack_before_unblock``
     - DR-22: a GrantAck for a line whose Unblock has not left, the fill still
       in the bank
     - ``bd_cover_top``
     - ``top_case_dir_bypass``, ``top_case_model_reset_forward_target``,
       ``top_case_model_reset_late_owner_store`` and 33 more
   * - ``c_id_reuse_before_unblock``
     - DR-23: a core offers a request with an ID whose previous line is granted
       and acknowledged but not yet unblocked
     - ``bd_cover_top``
     - ``top_faults``, ``top_hit_throughput``, ``top_reset_apb`` and 9 more
   * - ``c_lookup_locked_ways``
     - DR-24: a bank lookup returns ways held by the tracker or the forward
       handler
     - ``bd_cover_top``
     - ``top_case_dir_bypass``, ``top_case_model_reset_forward_target``,
       ``top_case_model_reset_late_owner_store`` and 33 more
   * - ``c_upg_sent_as_getx``
     - DR-25: GetX sent for a line on which a core has an Upg open
     - ``bd_cover_top``
     - ``top_case_srsp_order``, ``top_faults``, ``top_reset_apb`` and 6 more
   * - ``c_fwd_wake``
     - DR-26: a waiting forward is woken
     - ``bd_cover_top``
     - ``top_faults``, ``top_nack8``, ``top_reset_apb`` and 9 more
   * - ``c_inv_meets_putm``
     - DR-28: Inv for a line whose PutM awaits WbAck
     - ``bd_cover_top``
     - ``top_wb_inv_buffer``, ``top_wb_write_heavy``
   * - ``c_poison_data_in``
     - DR-31: Data from the home arrives poisoned
     - ``bd_cover_top``
     - ``top_case_model_reset_forward_target``,
       ``top_case_model_reset_late_owner_store``,
       ``top_case_model_reset_stale_request`` and 4 more
   * - ``c_wbb_read_miss``
     - DR-32: a write-back buffer read misses, so the forward is offered again
     - ``bd_cover_wbb``
     - ``top_faults``, ``wbb``

Resources
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Point
     - Case
     - Module
     - Hit by
   * - ``c_trackers_all_busy``
     - All 64 bits of ``trk_alloc.busy`` set
     - ``bd_cover_top``
     - ``top_remote_bw``, ``top_remote_bw_reorder``, ``top_review_d``
   * - ``c_rac_all_busy``
     - 64 RAC entries each with a request sent and no Unblock yet
     - ``bd_cover_top``
     - ``top_remote_bw``, ``top_remote_bw_reorder``
   * - ``c_rsp_lines_full``
     - Egress refuses a response line reservation, since the core's four lines
       are taken
     - ``bd_cover_top``
     - ``top_faults``, ``top_hit_throughput``, ``top_reset_apb`` and 6 more
   * - ``c_wbb_full``
     - All 16 write-back buffer entries in use
     - ``bd_cover_wbb``
     - ``top_wb_full_buffer``, ``wbb``
   * - ``c_fwd_window_far_edge``
     - A forward accepted 127 numbers past the oldest open one
     - ``bd_cover_fwd_window``
     - ``fwd``

Error log
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Point
     - Case
     - Module
     - Hit by
   * - ``c_log_integrity``
     - An integrity error enters the log
     - ``bd_cover_log``
     - ``top_faults``, ``regs``
   * - ``c_log_format``
     - A format error enters the log
     - ``bd_cover_log``
     - ``regs``
   * - ``c_log_stale``
     - A stale message enters the log
     - ``bd_cover_log``
     - ``top_case_model_reset_late_owner_store``,
       ``top_case_model_reset_stale_request``, ``top_faults`` and 3 more
   * - ``c_log_replay``
     - A replayed message enters the log
     - ``bd_cover_log``
     - ``top_case_replayed_forward``, ``top_faults``, ``regs``
   * - ``c_log_protocol``
     - A protocol error enters the log
     - ``bd_cover_log``
     - ``top_faults``, ``top_grant_none``, ``regs``
   * - ``c_log_core``
     - A core error enters the log
     - ``bd_cover_log``
     - ``regs``
   * - ``c_log_ecc_corrected``
     - A corrected ECC error enters the log
     - ``bd_cover_log``
     - ``top_ecc``, ``regs``
   * - ``c_log_ecc_uncorrected``
     - An uncorrected ECC error enters the log
     - ``bd_cover_log``
     - ``top_ecc``, ``regs``
   * - ``c_grantack_none``
     - A GrantAck reported with ``SYN_GRANTACK_NONE``
     - ``bd_cover_log``
     - ``regs``

ECC
~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Point
     - Case
     - Module
     - Hit by
   * - ``c_ecc_single_beat0``
     - A single error in beat 0 of a line read
     - ``bd_cover_ecc``
     - ``data_array``, ``top_ecc``
   * - ``c_ecc_single_beat1``
     - A single error in beat 1
     - ``bd_cover_ecc``
     - ``data_array``
   * - ``c_ecc_double_beat0``
     - A double error in beat 0
     - ``bd_cover_ecc``
     - ``data_array``, ``top_ecc``
   * - ``c_ecc_double_beat1``
     - A double error in beat 1
     - ``bd_cover_ecc``
     - ``data_array``

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Point
     - Case
     - Module
     - Hit by
   * - ``c_cache_reset_request``
     - ``rst_n`` asserted with a core request open
     - ``bd_cover_top``
     - ``top_case_model_reset_late_owner_store``,
       ``top_case_model_reset_stale_request``, ``top_reset_cache`` and 1
       more
   * - ``c_cache_reset_home``
     - ``rst_n`` asserted with a request at the home
     - ``bd_cover_top``
     - ``top_case_model_reset_late_owner_store``,
       ``top_case_model_reset_stale_request``, ``top_reset_cache`` and 1
       more
   * - ``c_cache_reset_unblock``
     - ``rst_n`` asserted with a grant not yet unblocked
     - ``bd_cover_top``
     - ``top_reset_cache``
   * - ``c_cache_reset_snoop``
     - ``rst_n`` asserted with a core snoop open
     - ``bd_cover_top``
     - ``top_reset_cache``
   * - ``c_cache_reset_forward``
     - ``rst_n`` asserted with a forward not yet answered
     - ``bd_cover_top``
     - ``top_reset_cache``
   * - ``c_cache_reset_writeback``
     - ``rst_n`` asserted with a write-back awaiting WbAck
     - ``bd_cover_top``
     - ``top_reset_cache``
   * - ``c_apb_reset_request``
     - ``apb_rst_n`` asserted with a core request open
     - ``bd_cover_top``
     - ``top_reset_apb``, ``top_review_e``
   * - ``c_apb_reset_home``
     - ``apb_rst_n`` asserted with a request at the home
     - ``bd_cover_top``
     - ``top_reset_apb``, ``top_review_e``
   * - ``c_apb_reset_unblock``
     - ``apb_rst_n`` asserted with a grant not yet unblocked
     - ``bd_cover_top``
     - ``top_reset_apb``, ``top_reset_apb_epoch``, ``top_review_e``
   * - ``c_apb_reset_snoop``
     - ``apb_rst_n`` asserted with a core snoop open
     - ``bd_cover_top``
     - ``top_reset_apb_snoop``
   * - ``c_apb_reset_forward``
     - ``apb_rst_n`` asserted with a forward not yet answered
     - ``bd_cover_top``
     - ``top_reset_apb``, ``top_review_e``
   * - ``c_apb_reset_writeback``
     - ``apb_rst_n`` asserted with a write-back awaiting WbAck
     - ``bd_cover_top``
     - ``top_reset_apb_writeback``
   * - ``c_power_reset_request``
     - ``por_n`` asserted with a core request open
     - ``bd_cover_top``
     - ``top_reset_ports``, ``top_reset_power``
   * - ``c_power_reset_home``
     - ``por_n`` asserted with a request at the home
     - ``bd_cover_top``
     - ``top_reset_ports``, ``top_reset_power``
   * - ``c_power_reset_unblock``
     - ``por_n`` asserted with a grant not yet unblocked
     - ``bd_cover_top``
     - ``top_reset_power``
   * - ``c_power_reset_snoop``
     - ``por_n`` asserted with a core snoop open
     - ``bd_cover_top``
     - ``top_reset_power_snoop``, ``top_reset_power``
   * - ``c_power_reset_forward``
     - ``por_n`` asserted with a forward not yet answered
     - ``bd_cover_top``
     - ``top_reset_ports``, ``top_reset_power``
   * - ``c_power_reset_writeback``
     - ``por_n`` asserted with a write-back awaiting WbAck
     - ``bd_cover_top``
     - ``top_reset_power_writeback``

Review cases without a point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some serious cases of ``design_review.rst`` cannot be shown at the cluster's
ports or in its units.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Case
     - Reason
     - Covered by
   * - DR-08, DR-18, DR-30
     - The case is an order of messages at the home, which only the home
       model sees.
     - home model rules 2, 4 and 8, ``top_random_mixed``, ``top_review_b``,
       ``top_review_putm_race``
   * - DR-10, DR-11
     - The case is a throughput figure.
     - ``top_remote_bw``, ``top_hit_throughput``
   * - DR-15
     - The case exists in the reduced build, which is built without the
       bound cover modules.
     - ``top_reduced_smoke``
   * - DR-20, DR-29
     - A cache reset in each phase of a transaction is a point of the resets
       table (``c_cache_reset_forward`` for DR-29).
     - ``top_reset_cache``, ``top_review_d``

Points not hit
--------------

A point that the coverage build does not reach is listed here with the
reason, and ``make coverage`` then accepts it. A listed point that the build
reaches fails the check, so the list always matches the last run. Each point
is also listed in ``known_issues.rst``.

No point is listed at present. Two points are reached only by the directed
tests written for them. ``top_reset_apb_writeback`` asserts ``apb_rst_n``
while the home model holds back the WbAck of a PutM, for
``c_apb_reset_writeback``. ``top_capped_window`` keeps all 64 RAC entries
retrying from the capped window, for ``c_capped_window``. Its 4,992 draws from
that window (``make test``) leave a chance of about 3e-9 that none is the last
cycle, if the draws are taken as uniform. With ``make coverage
ONLY=top_reset_apb_writeback,top_capped_window`` the first point is hit twice
and the second 24 times.

Results
-------

The figures below were measured by ``make coverage`` in a run of
``bash .ci/run`` on a clean clone of this release, with the exclusion found
by its label.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - lines (``lcov --summary``)
     - 99.7% (2,808 of 2,817)
   * - branches (``lcov --summary``)
     - 97.8% (10,176 of 10,402)
   * - cover points reached (test plan and checkers)
     - 76 of 76

The branch count of lcov is larger than the number of decisions because
``verilator_coverage --write-info`` writes each point of a line that holds
several points as a branch, once for each instance of its module.
``build/coverage/summary.txt`` lists the figure of each file and
``build/coverage/annotate/`` shows each line and point.

``COVERAGE_JOBS`` can be raised where more cores are free.
