Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the
simulator that runs the regression counts neither. Every test of
``dv/tests/tests.txt`` is built with coverage and run with each of its seeds,
and the counts of the passing runs are merged. ``make coverage`` does this and
fails unless the merged figures meet the targets below.

Measured code
-------------

Only the sources under ``rtl/`` are measured. The testbench, the reference
model's monitor, the memory macro models under ``dv/models/`` and the bound
checkers (``rtl/*/bd_*_chk.sv``) are switched off in
``dv/coverage/coverage.vlt``, so they add neither points nor build time. Their
cover properties and covergroups are still counted.

Verilator places two kinds of point, and both are reported as it counts them:

.. list-table::
   :header-rows: 1

   * - Figure
     - Points
   * - line
     - every procedural block, every arm of an ``if`` that has an ``else``,
       and every case item, ``default`` included
   * - branch
     - both arms of every conditional operator, and the taken and the
       fall-through arm of every ``if`` without an ``else``

Together the two cover every decision in procedural code and in continuous
assignments. Continuous assignments without a conditional operator carry no
point, and the functions of ``bd_pkg`` get none from Verilator either. A point is covered when it was reached at least once in any
passing run.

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
``top_reduced_smoke`` therefore run from one model of ``dv/tb/files.f``, and
the reduced build and each unit test get a model of their own.

Every model is verilated with ``--coverage-line --coverage-user --assert
--timing``. Its C++ is compiled with ``OPT_FAST=-O1``, which takes about
half the compile time of the default ``-Os``. One generated makefile
holds the verilation, compilation and runs, and is run with
``COVERAGE_JOBS`` jobs (4 by default), which the C++ compiles share through
make's job server. Each run gets ``+seed=N`` and ``+verilator+seed+N`` and is
stopped at the test's time-out. A test marked ``randinit`` also gets
``+verilator+rand+reset+2``, so every variable without an initial value
starts from a random value drawn from the seed.

A run passes under the same rule as ``make test``: exit status 0, a ``PASS``
line and no ``FAIL`` in its log. Only passing runs are merged with
``verilator_coverage --write``. A run that fails, times out or does not build
fails the target, unless the test is marked ``known`` in the test list.

``dv/coverage/report.py`` then reads the merged data, keeps the points in
``rtl/``, applies the exclusions and writes:

.. list-table::
   :header-rows: 1

   * - File in ``build/coverage/``
     - Contents
   * - ``summary.txt``
     - line and branch figures per unit and overall, the files with the most
       uncovered points, the exclusions and the cover points
   * - ``uncovered.txt``
     - every uncovered point by file, with its lines, kind and source text
   * - ``rtl.dat``
     - the counted points alone, in Verilator's format
   * - ``annotate/``
     - the RTL sources annotated by ``verilator_coverage --annotate``
   * - ``merged.dat``
     - the merged data of every passing run
   * - ``<build>/``
     - each model, its logs, and the log and data of each run

A unit is a folder of ``rtl/``. ``bd_l2.sv`` and ``bd_pkg.sv`` are reported
as ``top``.

Checks
------

The target fails when any of the following holds:

* the overall line or branch figure is under 90%
* a run fails or a model does not build
* a source under ``rtl/`` or ``dv/`` changed while the models were built and
  run, since a model can then mix old and new files
* the data, a line of it or a section of the tool's summary cannot be read
* the totals of the script differ from ``verilator_coverage --report
  summary`` on ``rtl.dat``
* an exclusion matches no point, or an excluded point was reached
* a declared cover point was never hit

The target of 90% is fixed and is never lowered to match a result.

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line, as the
file, a line range or a ``/pattern/`` matched against the point's line, and
the reason. Only code that cannot be reached by design may be excluded, such
as the ``default`` arm of a case that lists every value of its selector, or a
defensive arm that the checkers prove unreachable. Code that is merely hard to
reach is left counted and reported, and needs a test.

Note that the runs from a random initial state can reach such an arm before
reset, as they reach the ``default`` arm of ``bd_bank_decode``, and an arm
that is reached stays counted.

An exclusion that matches nothing is an error, so exclusions are removed
when the RTL that they name is removed. An excluded point that is reached is
an error too, since the point was reachable after all.

Cover points
------------

Cover properties and covergroups in the testbench, the checkers or the RTL
are counted with ``--coverage-user`` and listed with their hit counts in
``summary.txt``. Each must be hit at least once. Verilator ignores ``binsof``
and returns 0 from ``get_coverage()``, so only the plain hit counts of the
bins are used.

Results
-------

The figures below were measured with ``make coverage`` as CI runs it (8
jobs on the 8-core build machine, 12 minutes for the whole CI run). The merge
holds every run of the test list except ``top_remote_bw``, a known issue.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - bank
     - 100.0% (81/81)
     - 99.2% (131/132)
   * - common
     - 100.0% (9/9)
     - 100.0% (28/28)
   * - ecc
     - 100.0% (7/7)
     - no points
   * - fwd
     - 100.0% (70/70)
     - 100.0% (114/114)
   * - io
     - 100.0% (66/66)
     - 100.0% (80/80)
   * - rac
     - 100.0% (65/65)
     - 100.0% (108/108)
   * - ram
     - 100.0% (4/4)
     - 100.0% (12/12)
   * - regs
     - 100.0% (46/46)
     - 96.6% (56/58)
   * - trk
     - 98.9% (92/93)
     - 98.2% (165/168)
   * - wbb
     - 100.0% (29/29)
     - 100.0% (46/46)
   * - overall
     - 99.8% (469/470)
     - 99.2% (740/746)

One point is excluded (the ``default`` arm of ``bd_trk_entry``). No cover
property or covergroup is declared yet, so the cover-point section is empty.

Most of the time goes into the C++ compile of the two top-level models (about
116 MB of C++ each) and of the ``tracker`` unit test (78 MB). The runs
themselves take under 4 minutes in all. On a machine shared with other work,
a clean run took 31 minutes and 50 CPU minutes, and a run after a change to
the testbench, which reused the unit models, took 18 minutes.
``COVERAGE_JOBS`` can be raised where more cores are free.
