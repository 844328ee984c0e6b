Synthesis and layout
====================

Bundaberg-L2 is synthesized for one clock of 384 MHz (2,604 ps) at the slow
corner of the ASAP7 PDK (SS, 0.63 V, 100 C), with the RVT standard cells.
The SRAM and register-file macros that the RAM wrappers choose are black
boxes timed by their Liberty models. The whole top is far too large to lay
out in one piece, so each unit is synthesized, laid out and checked for
equivalence as its own top. Layout runs the stock OpenROAD-flow-scripts on
the synthesized netlist and signs off at the slow (WC) and fast (BC)
corners. ``tools/README.rst`` names the tool behind each step.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``bd_bank``
     - one bank: pipeline, tag, data and directory arrays (bank 0)
   * - ``bd_tracker``
     - transaction tracker
   * - ``bd_snp_data``
     - snoop data buffer
   * - ``bd_rac``
     - remote access controller
   * - ``bd_fwd``
     - forward handler
   * - ``bd_wbb``
     - write-back buffer
   * - ``bd_core_ingress``, ``bd_core_egress``
     - core ports
   * - ``bd_fab_in``, ``bd_fab_out``
     - fabric ports
   * - ``bd_regs``
     - register block with the error log, with ``NUM_ERR_SRC = 14`` as
       ``bd_l2`` sets it
   * - ``bd_reset_ctl``
     - reset controller

The register block and the reset controller are separate modules under
``bd_l2`` and are taken as two units. The list is ``UNITS`` in the
Makefile. ``SYN_UNITS``, ``PNR_UNITS`` and ``EQ_UNITS`` default to it.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Work
     - Results in
   * - ``make synth``
     - synthesis of the full build (``synth-full``) and of the 256 KiB build
       (``synth-reduced``)
     - ``build/syn/full``, ``build/syn/reduced``
   * - ``make synth-unit UNIT=bd_bank``
     - synthesis of one unit as its own top
     - ``build/syn/UNIT``
   * - ``make synth-units``
     - the same for each unit in ``SYN_UNITS``
     - ``build/syn/UNIT``
   * - ``make pnr``
     - synthesis, layout and sign-off of each unit in ``PNR_UNITS``, one
       after the other (``make pnr-UNIT`` for one)
     - ``build/pnr/UNIT``
   * - ``make signoff-UNIT``
     - the sign-off report of a finished layout, again
     - ``build/pnr/UNIT/signoff.log``
   * - ``make synth-glue``
     - synthesis of ``bd_l2`` with every unit left as a black box, which
       gives the top's own glue
     - ``build/syn/glue``
   * - ``make timing-assembled``
     - timing of the assembled block from the glue and every unit's routed
       netlist and parasitics, at both corners
       (``ASSEMBLED_SIGNOFF=0`` for an estimate that is not sign-off)
     - ``build/pnr/bd_l2/assembled.log``, ``build/pnr/bd_l2/assembled``
   * - ``make equiv``
     - synthesis of each unit in ``EQ_UNITS`` and equivalence of its
       netlist with its RTL (``make equiv-synth-UNIT`` for one;
       ``EQ_SYNTH=0`` checks the netlist of an earlier synthesis, such as
       that of a layout)
     - ``build/eq/UNIT/synth``
   * - ``make equiv-routed``
     - equivalence of each routed netlist with its RTL
       (``make equiv-routed-UNIT`` for one)
     - ``build/eq/UNIT/routed``
   * - ``make synth-parts-UNIT``
     - synthesis of a unit with the modules of ``PARTS_UNIT`` kept whole,
       which gives the cells of each part
     - ``build/syn/UNIT_parts``
   * - ``make equiv-parts-UNIT``
     - the same synthesis, and equivalence of each part with its own RTL
       (``EQ_SYNTH=0`` as above)
     - ``build/syn/UNIT_parts``, ``build/eq/UNIT/parts``
   * - ``make gate-test``
     - a top-level test (``GATE_TEST``, ``wb_l1_victim`` by default) on the
       netlist of ``make synth-full``
     - ``build/gate``
   * - ``make gate-reset``
     - each reset from unknown values on the same netlist
     - ``build/gate``

Every synthesis writes a summary of cells, area, slack and the worst paths
(``summary.txt``), with the number of outputs that a path from an input
port reaches and the worst such path. The target fails if a report is
missing or cannot be read, if the clock is missed by the estimate of the
layout, and, for a unit of ``NO_THROUGH_PATHS``, if any path runs from an
input port to an output port. Layout fails
on any unrouted net, any router DRC violation, negative setup or hold slack
at either corner, a corner without timing figures, and a DRC report that
cannot be read. The gate-level targets run outside CI and pass only on exit
0 with a PASS line and no FAIL line.

Constraints
-----------

``syn/bd_l2.sdc`` serves synthesis and layout, for the top and for every
unit. It holds no false path, multicycle path or other exception.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 2,604 ps on the port ``clk``
   * - port clock ``clk_ports``
     - virtual, 2,604 ps, with the latency of the clock tree
   * - input delay
     - 781 ps maximum, 0 ps minimum, on every input but ``clk``
   * - output delay
     - 781 ps maximum, 0 ps minimum, on every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``, with an input transition of 40 ps, on every
       input but ``clk``
   * - input transition of ``clk``
     - 20 ps
   * - load
     - 9.65 fF on every output: 50 um of signal wire (8.65 fF) and two
       flop inputs of 0.5 fF each

Every neighbour of the block (the cores, the fabric and the APB master)
registers its side of each port and sits on the same balanced clock tree.
Port delays are therefore counted from the clock edge at the registers,
which the virtual clock carries, and 30% of the period is left outside the
block. The minimum of 0 ps makes hold safe against a neighbour register with
no clock-to-output delay. The resets (``rst_n``, ``apb_rst_n``, ``por_n``)
are synchronous and timed like any other input. A unit laid out alone has
the same budgets at its own ports, so it has 40% of the cycle for a path
from port to port.

The driving cell is the smallest buffer that synthesis and layout may use,
and the one that the platform's own synthesis settings drive inputs with.
Its input transition of 40 ps is a point of the library's tables (5 to
320 ps), chosen and not measured. The wire of the load is 50 um at the
platform's signal wire capacitance of 0.173 fF/um (``setRC.tcl``), and the
D input of ``DFFHQNx1_ASAP7_75t_R`` takes 0.52 fF. The clock edge of 20 ps
stands for a strong clock driver above the block. These figures hold for
the block's ports and for the ports of every unit alike.

Between two units the budgets do not add up. A register-to-register path
from unit A to unit B is given 1,823 ps inside A and 1,823 ps inside B, 140%
of the cycle, and both layouts can pass while the path misses the clock.
The unit layouts therefore sign off only the paths within each unit and
those to and from the block's own ports. Every path that crosses from one
unit to another is timed whole by ``make timing-assembled`` (see Assembled
timing), which is the sign-off of 384 MHz for the block.

``bd_tracker`` and the snoop data buffer ``bd_snp_data`` must have no path
from an input port to an output port. Such a path has only the 40% of the
cycle that the two port budgets leave, and the tracker's layout missed setup
on its lookup paths of that kind (see Layout results). The two units are listed in ``NO_THROUGH_PATHS``
in the Makefile, and their synthesis fails on such a path. For every other
unit the summary gives the number of outputs reached from an input and the
worst path, and the full list is in ``through.txt`` of the synthesis folder.

Synthesis settings
------------------

The standard cells are the AO, INVBUF, OA, SEQ and SIMPLE libraries of the
RVT SS corner, with the platform's barred cells (``*x1p*_ASAP7*``,
``*xp*_ASAP7*``, ``SDF*``, ``ICG*``). Registers keep the polarity of the RTL,
so that equivalence checks can pair them. The macros and their files are
listed in ``syn/asap7.mk``.

The fabric CRC functions ``crc_hdr`` and ``crc_dat`` of ``bd_pkg`` compute
each check bit as the CRC of the all-zero message XORed with the parity of
the message under a constant mask. The masks are in
``rtl/bd_crc_table.svh``, written by ``rtl/gen_crc_table.py`` from the
header and line widths. The table must be written again whenever
``fab_hdr_t`` changes width, and the test ``crc`` fails until it is.

Layout settings
---------------

Layout reads the same constraints. ``syn/pnr/config.mk`` sets the corners
WC and BC (``PNR_CORNERS``), the macros' LEF and Liberty files (``ADDITIONAL_LEFS``,
``ADDITIONAL_LIBS``), a macro halo of 2 um, a core utilization of 40% and a
placement density of 0.6. A unit that needs settings of its own has them in
``syn/pnr/UNIT.mk``, which ``config.mk`` reads ahead of its defaults.
``syn/pnr/report.tcl`` times the routed design with its extracted
parasitics at both corners and counts unrouted nets, router DRC violations,
cells (fillers, taps and decaps left out) and macros.

Each corner is timed in a mode of its own (``syn/pnr/corners.tcl``, read
at every step in place of the platform's RC settings, which it then reads
itself). The port clock then takes the latency of the WC tree at WC and of
the BC tree at BC. With both corners in the flow's one mode (``CORNERS``)
the port clock took the fast tree's latency where it launches inputs and
the slow tree's where it captures outputs, at both corners. Every port path
was then padded for hold at one corner against a latency that no neighbour
has there, and the flow's hold repair stopped at its budget of 20% of the
cells with outputs short of hold at BC (``bd_bank`` by 22.8 ps, ``bd_wbb``
by 36.1 ps, and 30,622 hold buffers in ``bd_core_ingress``, whose tree
latencies differ by 230 ps). ``bd_wbb`` took 13,291 hold buffers in one mode
and 5,508 in two, although its RTL also changed between the two runs. The
flow's metrics report power without naming a mode, so they are skipped
(``SKIP_REPORT_METRICS``).

``syn/pnr/hold.tcl`` runs after the clock tree. It propagates the tree in
every mode, since the flow does so in the first alone, and repairs hold
again with a margin of 10 ps (``HOLD_SLACK_MARGIN``) for the change that
routing brings.

.. list-table:: Settings of single units
   :header-rows: 1

   * - Unit
     - Setting
     - Reason
   * - ``bd_bank``
     - die of 660 um by 660 um, macros placed by hand
       (``syn/pnr/macros_bd_bank.tcl``): the data arrays in the four
       corners, the tag arrays and directory regfiles on one line across
       the middle, every macro in a back-to-back pair (R0 and MY)
     - every macro has its pins on one edge, on M4, so each pin edge faces
       a channel (12 um between data arrays, 40 um on the middle line), and
       the logic takes a cross that runs straight from each edge to the
       other
   * - ``bd_bank``
     - rows end 20 um from either side of a macro (``MACRO_ROWS_HALO_X``)
     - no cell, rail or rail via lies within 20 um of a pin edge
   * - ``bd_bank``
     - M5 blocked over the pin column of each directory regfile, and M4
       from 0.048 um to 0.1 um inside its pin edge
     - the regfile's M4 obstruction starts 0.1 um inside the pin edge, and
       the router otherwise lands vias from M5 on the pins and runs M4
       between the regfile's own supply straps
   * - ``bd_bank``
     - pins by bus on the four edges (``syn/pnr/pins_bd_bank.tcl``), at
       least 0.36 um apart
     - without constraints 5,003 of the 5,037 pins went to the top edge
   * - ``bd_core_ingress``, ``bd_fwd``, ``bd_fab_out``, ``bd_fab_in``,
       ``bd_reset_ctl``
     - a square die of 520, 416, 150, 136 and 46 um
     - set by the pins rather than the cells, at 0.11 to 0.13 um of edge a
       pin (4,767 pins in ``bd_fab_in``, 19,070 in ``bd_core_ingress``)
   * - ``bd_core_ingress``
     - pins by core (``syn/pnr/pins_bd_core_ingress.tcl``), each group on a
       stretch of the perimeter in proportion to its pins
     - left to itself the pin placer puts the same bit of every core's
       snoop response buses together, and each core's logic is spread over
       the die
   * - ``bd_core_ingress``
     - hold repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``)
     - with 10 ps hold was 4.0 ps short at BC after routing
   * - ``bd_tracker``
     - core utilization of 20%, placement density of 0.45, no pin
       constraints, timing-driven global placement
       (``GPL_TIMING_DRIVEN = 1``)
     - every entry's lines run to the compares of all four lookups and
       release engines, and at 40% and 0.6 global routing did not
       converge; no path runs from a port to a port
   * - ``bd_snp_data``
     - a square die of 210 um, the eight regfiles in one row across the
       middle on the M4 track grid (``syn/pnr/macros_bd_snp_data.tcl``),
       each core's SRSP bus and each bank's pass data whole on one edge
       (``syn/pnr/pins_bd_snp_data.tcl``)
     - set by its 6,638 pins, with no edge over 1,713 of them

The bank's pin script is read both after floorplanning
(``IO_CONSTRAINTS``) and just before pin placement
(``PRE_IO_PLACEMENT_TCL``). The pin scripts of ``bd_core_ingress`` and
``bd_snp_data`` are read at the same two points.

The pin script of ``bd_core_ingress`` gives its groups, the order of the
groups round the die and the pitch of the packed groups to the procedure
``place_perimeter_pins`` of ``syn/pnr/pins_perimeter.tcl``. The procedure
centres the packed groups on the bottom edge, lets the other groups share
the rest of the perimeter evenly, cuts each group at the corners, shares its
pins between the pieces by length, and gives each piece to
``set_io_pin_constraint``. The script also gives the margin kept free at the
corners (0 um), the shortest piece kept (10 um) and the decimals of the
regions (2). The 30 lines ``pins of GROUP on REGION: N`` that it prints are
the same as those of the script's earlier form on the floorplan of the
``bd_core_ingress`` layout below.

.. list-table:: Pin groups of ``bd_core_ingress``
   :header-rows: 1

   * - Group
     - Pins
     - Place
   * - tracker status of each core (``trk_alloc.rel_addr``, ``busy``,
       ``await_ack``, ``rel_main``), ``trk_alloc.valid`` and
       ``core_req_ready``
     - 346 a core
     - bottom edge, cores 0 to 3 left and 4 to 7 right of the bank
       request outputs, one pin every 0.1 um
   * - ``req_out`` and ``init.ports_open``
     - 201
     - middle of the bottom edge
   * - request inputs (``core_req_*``) and ``trk_alloc.req``
     - 100 a core
     - bottom edge, outside the tracker status
   * - snoop response inputs (``core_srsp_*``), ``srsp_trk`` and
       ``srsp_fwd``
     - 1,462 a core
     - cores 4 to 7 from the lower right corner up the right edge, cores 3
       to 0 from the top left corner down the left edge
   * - ``wb_out``, ``evt``, ``err``, the other ``init`` inputs, ``clk``
       and ``rst_n``
     - 3,621
     - middle of the top edge

The status groups are packed round the bank request outputs because the
tracker status once reached ``req_out`` within the cycle, on a path from port
to port that had only the 1,042 ps that the two port budgets leave. The
offers to the banks now come from ingress registers (``design.rst``, Core
ingress and egress), and the status ends in the verdict and check registers
and in ``core_req_ready`` and ``trk_alloc.valid``. The pin order was kept.

Assembled timing
----------------

``make timing-assembled`` times the block as it is assembled from the unit
layouts, with ``syn/pnr/assembled.tcl``. It reads the top's own glue, each
unit's routed netlist under its instance, and the parasitics that the
unit's final report extracted. The glue comes from ``make synth-glue``,
which synthesizes ``bd_l2`` with every unit as a black box. It holds 38
AND gates, which keep the valid and ready signals of the core and fabric
ports low in reset, a tie cell, and 49,073 nets, of which some 41,000 run
between units. Each corner is timed in a mode of its own with the
constraints of ``syn/bd_l2.sdc``, as in the layouts. The layouts extract
with one set of rules for both corners, so one parasitics file of each unit
serves both, as it does in ``syn/pnr/report.tcl``.

The clock is propagated from the port ``clk`` through each unit's own tree,
so the skew between the trees of two units counts in setup and in hold. The
clock reaches the ``clk`` pin of every unit at the same time, with the edge
of the constraints, because the top has no clock tree of its own yet. The
port clock takes the latency of the assembled trees, by the same hook as in
the layouts. No step balances the latencies of the units' own trees, each
of which is built for its unit alone, so the whole difference between two
units' trees counts as skew between them.

The top's wiring is estimated, not laid out. Every net of the top but the
clock gets 8.65 fF, the 50 um of signal wire of the port load in the
constraints, on top of the wire that the units' parasitics give it on both
sides of the border. The whole net is then one lumped capacitance, so the
resistance of the top wire and of the units' stretches next to their pins
is not counted. The timer reports the loads of a unit's input nets as not
joined to their drivers, since their driver lies in another unit's file. A
top net longer than 50 um, which will need repeaters, adds delay that this
estimate does not show.

``bd_bank`` is laid out for ``BANK`` 0, and its routed netlist stands for
all four banks. ``BANK`` sets only the two bank bits of the P2 victim and way
addresses. These are constant in every bank, so the four netlists differ
only in those constant bits, on which no path is timed. The glue's
parameters are dropped, since the timer's netlist reader takes none.

The target fails on negative setup or hold slack at either corner on any
path of the block, within a unit, between units or at the block's ports. It
also fails on a unit without its routed netlist or parasitics, on a link
that leaves a cell or unit unresolved, on a count of unit instances other
than 15, on a net of the top with loads and no driver or a unit input on no
net (which a port of the glue that the unit lacks leaves behind), on a
slack that is not a number and on a corner without a path between units.
It prints the worst and total negative slack of each corner, the worst path
of each pair of units among the 2,000 worst ends of paths between units
(``ASSEMBLED_PATHS``), and the worst path of the block and the worst path
between units whole. The reports
in ``build/pnr/bd_l2/assembled`` list the 200 worst paths of each corner
and check, and the worst path between units in full.

With ``ASSEMBLED_SIGNOFF=0`` the target gives an estimate that is not
sign-off. A unit with a layout is taken from its routed netlist and
parasitics, and one without from its synthesis, without wires. The clock is
ideal, so the skew between trees is not timed, and the target says so in
its output.

Budgets for each port between units, taken from the arrival times of the
flat synthesis so that the two sides add up to the cycle, were not chosen.
They would need a figure for each end of some 41,000 nets, taken from a
netlist that optimises across the unit borders and that no unit layout
reproduces, and they would leave the skew between the units' trees and the
top's wires untimed. The assembled timing times the routed units
themselves.

Synthesis results
-----------------

Slack is the estimate of the layout (wires, clock tree and port buffers).
Each build is balanced, so spare time is traded for area and most units end
near zero slack. Every figure comes from ``make synth`` for the builds and
from ``make synth-unit UNIT=...`` for the units, at the RTL of this release
(b8bd4f5).

.. list-table::
   :header-rows: 1

   * - Build or unit
     - Cells
     - Registers
     - Macros
     - Slack (ps)
     - Target
   * - full, 1 MiB
     - 918,925
     - 137,607
     - 192
     - +72
     - ``make synth-full``
   * - reduced, 256 KiB
     - 866,298
     - 126,462
     - 104
     - +47
     - ``make synth-reduced``
   * - ``bd_bank``
     - 45,644
     - 8,587
     - 40
     - +18
     - ``make synth-unit UNIT=bd_bank``
   * - ``bd_tracker``
     - 265,003
     - 20,236
     - 0
     - +21
     - ``make synth-unit UNIT=bd_tracker``
   * - ``bd_tracker`` with its lookups through from port to port and the
       snoop data buffer
     - 276,692
     - 20,960
     - 8
     - +35
     - ``make synth-unit UNIT=bd_tracker`` at 1884a30
   * - ``bd_snp_data``
     - 20,613
     - 6,144
     - 8
     - +420
     - ``make synth-unit UNIT=bd_snp_data``
   * - ``bd_rac``
     - 100,428
     - 13,883
     - 9
     - +18
     - ``make synth-unit UNIT=bd_rac``
   * - ``bd_fwd``
     - 44,272
     - 6,208
     - 12
     - +3
     - ``make synth-unit UNIT=bd_fwd``
   * - ``bd_wbb``
     - 20,944
     - 3,510
     - 3
     - +7
     - ``make synth-unit UNIT=bd_wbb``
   * - ``bd_core_ingress``
     - 117,334
     - 25,028
     - 0
     - +2
     - ``make synth-unit UNIT=bd_core_ingress``
   * - ``bd_core_egress``
     - 136,501
     - 24,320
     - 0
     - +44
     - ``make synth-unit UNIT=bd_core_egress``
   * - ``bd_fab_in``
     - 10,017
     - 907
     - 0
     - +137
     - ``make synth-unit UNIT=bd_fab_in``
   * - ``bd_fab_out``
     - 14,325
     - 1,967
     - 0
     - +12
     - ``make synth-unit UNIT=bd_fab_out``
   * - ``bd_regs``
     - 5,993
     - 1,149
     - 0
     - +25
     - ``make synth-unit UNIT=bd_regs``
   * - ``bd_reset_ctl``
     - 912
     - 79
     - 0
     - +824
     - ``make synth-unit UNIT=bd_reset_ctl``

.. list-table:: Macros of the full build
   :header-rows: 1

   * - Macro
     - Count
     - Use
   * - ``fakeram7_2048x39``
     - 120
     - data arrays, 30 a bank
   * - ``fakeram7_256x256``
     - 8
     - tag arrays, 2 a bank
   * - ``fakeregfile_128x64``
     - 32
     - directory, 8 a bank
   * - ``fakeregfile_64x64``
     - 17
     - snoop data buffer and RAC
   * - ``fakeregfile_32x46``
     - 12
     - forward handler
   * - ``fakeram7_64x256``
     - 3
     - write-back buffer

The tracker answers its lookups from its own copy of each bank's P1
register, takes SRSP messages into an intake register, hands a line on from
a release engine of three stages, and no longer holds the snoop data, which
is in ``bd_snp_data``. The table gives its cells by part before that change
(RTL of 1884a30) and after it. Both columns come from
``make synth-parts-bd_tracker``, which synthesizes the unit with the modules
of ``PARTS_bd_tracker`` kept whole, and are read from ``cells.txt`` of its
folder. No logic is shared or optimised across a kept border, so a part
that passes a wide structure to its neighbours (each entry's control takes
the whole event of its bank) counts logic that the flat synthesis removes.
The parts add up to 377,807 cells before and 349,737 after, against 276,692
and 264,488 in the flat synthesis of ``make synth-unit UNIT=bd_tracker``.

.. list-table:: Cells of ``bd_tracker`` by part (``make synth-parts-bd_tracker``)
   :header-rows: 1

   * - Part
     - Modules
     - Cells before
     - Cells after
     - Registers after
   * - lookups
     - ``bd_trk_lookup`` (4)
     - 74,140
     - 71,236
     - 164
   * - entries
     - ``bd_trk_entry`` (64)
     - 73,984
     - 54,848
     - 12,544
   * - release engines
     - ``bd_trk_release`` with its ``bd_trk_oldest`` (4)
     - 49,113
     - 47,338
     - 1,540
   * - snoops and snoop responses
     - ``bd_trk_snoop``, ``bd_trk_srsp``
     - 20,981
     - 18,049
     - 1,203
   * - passes
     - ``bd_trk_pass``
     - 22,442
     - 15,692
     - 562
   * - wait-list ages
     - ``bd_trk_age``
     - 17,429
     - 17,513
     - 3,160
   * - rest of the unit: each entry's control (the event of its bank, the
       fill event of its record's bank, the compares with the release
       engines' lines), forward waiters, the copies of ``rac_filling`` and
       ``rac_served``, and before the change the snoop data buffer
     - ``bd_tracker``
     - 119,718
     - 125,061
     - 996
   * - all
     -
     - 377,807
     - 349,737
     - 20,169

The lookups, the entries and their control make up most of the unit. Each
bank's lookup compares the request, record and victim lines of all 64
entries and forms the locked ways of the set, and each release engine
compares its line with the same 192 lines, so their size follows from the
entry count and the four banks that ask in one cycle. No part was found out
of proportion to its job. The snoop data buffer took the eight regfiles and
the 2,048 flops of the completion passes' data out of the unit.
When the module list changes, ``PARTS_bd_tracker`` in the Makefile is
changed with it.

Worst paths
-----------

Both builds and every unit meet 384 MHz by the synthesis estimate. No path
runs through ``bd_tracker`` or ``bd_snp_data`` from an input port to an
output port (``input to output none`` in their summaries). The worst path
of each build starts in a register of one unit and ends in a register of
another. The unit layouts do not time such a path whole, since each takes
only its own stretch against the port budgets, and ``make
timing-assembled`` does.

.. list-table:: Worst paths of the current RTL
   :header-rows: 1

   * - Build or unit
     - Start
     - End
     - Slack (ps)
     - Depth
   * - full
     - ``g_bank[3].u_bank.u_back.evt.evt[91]``
     - ``u_egress.u_buffer.older_q[172]``
     - +72
     - 45
   * - full
     - ``g_bank[0].u_bank.u_front.pipe.p2_valid``
     - ``u_rac.u_req.st_q[0][1]``
     - +74
     - 48
   * - full
     - ``rst_n``
     - a write enable of a forward handler regfile
     - +104
     - 37
   * - reduced
     - ``u_rac.u_fill.serve_any_q[60]``
     - ``u_egress.u_buffer.slot_state_q[36]``
     - +47
     - 55
   * - reduced
     - ``rst_n``
     - ``apb_prdata[0]``
     - +48
     - 5
   * - ``bd_tracker``
     - ``u_srsp.in_valid_q[2]``
     - ``snp_data.wr_valid``
     - +21
     - 29
   * - ``bd_tracker``
     - ``g_bank_io[3].u_lookup.addr_q[3]``
     - ``lookup[3].trk_locked_ways[12]``
     - +26
     - 21
   * - ``bd_snp_data``
     - ``ctl.wr_core[0]``
     - the write data of a regfile
     - +420
     - 6

The worst paths of both builds cross three units in one cycle: a bank's
registered event through the RAC's response write to the egress's slot
order, a bank's P2 pass through the RAC's miss offer to the RAC entry state,
and a RAC serve list through the RAC's slot ask to the egress's slot state.
The path from a tracker entry through ingress's request check to a bank's P0,
which was the worst before ingress offered its requests from registers, no
longer exists. Depth counts the cells between the launching register or port
and the end.

Before the tracker answered its lookups from its own registers, ``make
synth-unit UNIT=bd_tracker`` found 172 outputs reached from its inputs: the
lookup answers from the bank's lookup address and valid and from
``wake.rac_filling``, the SRSP ready from the SRSP valid and transaction ID
and from ``wake.rac_served``, and ``await_ack`` from ``wake.rac_served``
(RTL of 1884a30, worst +140 ps by ideal clocks from ``lookup[2].addr[14]`` to
``lookup[2].trk_locked_ways[11]``, depth 19). The check now fails the
synthesis of the two units on any such path (``NO_THROUGH_PATHS`` in the
Makefile), and reports the others' paths without failing.

Layout results
--------------

Each unit was laid out by ``make pnr-UNIT`` from its own synthesis, with two
to four threads (``PNR_THREADS``). Figures are for the routed design with
extracted parasitics, and cells leave out fillers, taps and decaps. The last
column names the commit that the layout was made at.

Every unit was laid out under the present constraints, with the driving
cell, clock edge and load of every port. For each unit whose layout commit is
older than this release, ``make synth-unit UNIT=...`` at this release gives
the same netlist byte for byte as the synthesis that its layout used. The
nine units whose RTL did not change were laid out again at e6b6193 for the
assembled timing, and gave the figures of the table to the tenth of a
picosecond and the cell. Every routed netlist of these layouts, and of the
bank, ingress and RAC layouts, is proved equal to its RTL by ``make
equiv-routed``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Unrouted nets
     - DRC
     - Cells
     - Commit
   * - ``bd_bank``
     - +56.7
     - +62.6
     - +499.1
     - +16.5
     - 0
     - 0
     - 83,792
     - 0717fa4
   * - ``bd_tracker``
     - +70.3
     - +70.6
     - +806.3
     - +26.8
     - 0
     - 0
     - 372,344
     - 7d91e7c
   * - ``bd_snp_data``
     - +1,148.5
     - +31.4
     - +1,457.4
     - +17.8
     - 0
     - 0
     - 38,692
     - 43b9d07
   * - ``bd_rac``
     - +19.1
     - +40.0
     - +521.9
     - +7.7
     - 0
     - 0
     - 122,959
     - b8bd4f5
   * - ``bd_fwd``
     - +177.3
     - +27.1
     - +626.3
     - +10.6
     - 0
     - 0
     - 73,043
     - 8a425b2
   * - ``bd_wbb``
     - +177.2
     - +29.8
     - +614.7
     - +10.9
     - 0
     - 0
     - 30,105
     - 4a69d14
   * - ``bd_core_ingress``
     - +183.5
     - +45.5
     - +617.9
     - +14.9
     - 0
     - 0
     - 185,807
     - 0717fa4
   * - ``bd_core_egress``
     - +468.1
     - +47.3
     - +756.3
     - +20.5
     - 0
     - 0
     - 167,099
     - 75af23f
   * - ``bd_fab_in``
     - +702.5
     - +31.3
     - +918.3
     - +14.1
     - 0
     - 0
     - 12,268
     - 43b9d07
   * - ``bd_fab_out``
     - +469.9
     - +53.4
     - +754.7
     - +22.9
     - 0
     - 0
     - 18,235
     - 118c27d
   * - ``bd_regs``
     - +344.4
     - +77.1
     - +735.8
     - +33.7
     - 0
     - 0
     - 7,143
     - 118c27d
   * - ``bd_reset_ctl``
     - +921.1
     - +26.0
     - +982.8
     - +10.1
     - 0
     - 0
     - 1,049
     - 4a69d14

Every macro of the bank has all its pins on
its left edge, on M4, between its own M4 supply straps, and the macros are
placed by hand. The 30 data arrays (``fakeram7_2048x39``) fill the four
corners, row 0 at the top and row 1 at the bottom, columns 0 to 7 on the
left and 8 to 14 on the right, in back-to-back pairs with a channel of
12 um between pairs. The two tag arrays and the eight directory regfiles
(``fakeregfile_128x64``) sit in pairs on one line across the middle of the
die, 40 um apart. The logic fills the cross between the corners, through
which the paths from port to port run straight.

The earlier layouts left their router DRC violations at the pin edges of
the directory regfiles, whatever the halo or the distance to the next
macro. The regfile's M4 obstruction starts 0.1 um inside its pin edge,
while that of the tag and data arrays covers the pins. The router
therefore landed vias from M5 on the regfile pins, whose M4 came within
0.016 um of the supply straps, and shared one M5 track between
neighbouring pins. A routing blockage on M5 over each pin column, and on M4
from the straps' ends to the obstruction, leaves only access on M4 from the
channel, and the layout routes with no violation.

``bd_tracker`` is laid out whole at full size from the flat netlist of its
own synthesis, with no macro and no pin constraint, at a core utilization of
20% and a placement density of 0.45 (``syn/pnr/bd_tracker.mk``). Its
lookups answer from its own registers, so no path runs from port to port,
and its ports carry no line data. The same cells at a core utilization of
40% and a placement density of 0.6 (a core of 292 um) were stopped in
global routing with an overflow of 342,673 tracks, because every entry's
lines run to the compares of all four lookups and release engines.

``bd_snp_data`` takes a hold margin of 30 ps. With 10 ps and 20 ps its
layouts missed hold by 1.1 ps at BC and by 0.6 ps at WC, on a capture
register's data input from an SRSP data port.

The bank's macro placement was chosen from these layouts:

.. list-table:: Layouts of ``bd_bank``
   :header-rows: 1

   * - Macros
     - Router DRC violations
     - Worst setup slack at WC (ps)
   * - placed by the macro placer, halo of 10 um at the pin edges, fenced
       30 um inside the core
     - 1,693 (placement density 0.6), 1,701 (0.35)
     - -
   * - placed by the macro placer, halo of 20 um, fenced 30 um inside the
       core
     - 323
     - -
   * - placed by the macro placer, halo of 30 um, fenced 30 um inside the
       core
     - 1,529
     - -
   * - placed by the macro placer, halo of 30 um, fenced 60 um inside the
       core
     - 692
     - +56.1 before detailed routing
   * - by hand, the data arrays in a band of 15 at the top and at the
       bottom, the regfiles unblocked (d5cb9ce)
     - 1,542, every one within 3 um of a directory regfile
     - -261.2 before detailed routing
   * - by hand in the corners, the regfile pin columns blocked (d90ec04)
     - 0
     - +120.3

Every figure comes from ``make pnr-bd_bank``, and a slack before detailed
routing is that of the repair after global routing (``5_1_grt.log``). The
first two layouts were made before the merge of ``main``. In the
layout with bands of data arrays, the paths from the pass inputs on the
top edge to the ready outputs on the bottom edge crossed both bands, where
no buffer can be placed, and missed setup at ten output ports. Its final
report stopped at extraction, which refuses a layout with shorts, so it
has no figures after routing. The signed-off layout took 258 hold buffers
after the clock tree and 7,688 after global routing.

The pins of ``bd_core_ingress`` are placed core by core, in the groups
given under layout settings. Left to itself, the pin placer put the same bit
of every core's snoop response buses side by side, because each write-back
pass picks its bits from all eight cores, and the control of each core's
snoop response queue then drove loads all over the die.

``bd_core_ingress`` missed setup at WC by 108.4 ps at 7d91e7c, on the path
from the tracker status through the port check, the per-ID slot pick and the
bank pick to ``req_out``, which ran from port to port. With the offers to the
banks taken from ingress registers it meets setup by 183.5 ps, and its worst
paths end at the bank request outputs from the slot registers and at the
verdict registers from the tracker status.

``bd_rac`` meets setup at WC by 19.1 ps, at the fill pass outputs
(``fill[b].pass``).

Assembled timing results
------------------------

``make timing-assembled`` at b8bd4f5, with the layouts of the table above,
timed 1,364,158 cells in 15 unit instances and 49,209 top nets at both
corners. It fails.

.. list-table:: Assembled block (``make timing-assembled``)
   :header-rows: 1

   * - Corner
     - Worst setup (ps)
     - Total negative setup (ps)
     - Worst hold (ps)
     - Total negative hold (ps)
   * - WC
     - -2,007.2
     - -14,135,135.5
     - -360.1
     - -2,760,215.7
   * - BC
     - +587.7
     - 0
     - -83.6
     - -335,818.6

.. list-table:: Worst setup between units at WC
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
   * - ``g_bank[0].u_bank`` (P2 pass)
     - ``u_fab_out`` (REQ buffer), through ``u_rac``
     - -2,007.2
   * - ``g_bank[0].u_bank`` (P2 pass)
     - ``u_rac`` (request state)
     - -1,720.9
   * - ``u_tracker`` (SRSP intake)
     - ``u_tracker`` (entry), through other units
     - -994.7
   * - ``u_fwd``
     - ``u_egress`` (slot state)
     - -976.4
   * - ``u_fwd``
     - ``u_tracker`` (replay pass)
     - -941.8
   * - ``u_fwd``
     - ``u_ingress`` (SRSP queue)
     - -580.9
   * - ``u_rac`` (serve pick)
     - ``u_rac`` (serve list), through other units
     - -578.1

The worst path starts in bank 0's P2 pass register, crosses the RAC's
offer of a miss from P2 and the fabric out's CRC, and reaches the REQ
buffer at 4,824 ps against 2,817 ps required. The paths of the table cross
two to four units in one cycle. Each unit's stretch meets the port budgets
of its own synthesis and layout, and the flat synthesis, which optimises
across the borders, meets the same paths (+72 ps), but the unit netlists
are built only to their port budgets, so the assembled paths miss by far
more than a cycle's share of wire. The paths from the tracker's status
through ingress and a bank to the egress, which missed by 2,012 ps before
ingress offered its requests from registers, are no longer among them. The
worst path to a port runs from the tracker's SRSP intake through ingress's
request check to ``core_req_ready`` (-855.4 ps).

The worst hold paths between units at WC run from ``bd_regs`` (-131.9 ps),
``bd_wbb`` (-79.0 ps), ``bd_snp_data`` (-60.6 ps), ``bd_reset_ctl``
(-59.6 ps) and ``bd_rac`` (-43.1 ps) into the banks, and paths from the
block's ports miss too, such as ``core_srsp_data`` into ingress (-360.1 ps).
The units' own clock trees have insertion delays from about 150 ps to
480 ps, and the top has no clock tree to balance them, so the step times
them as skew between units. A top-level floorplan and clock tree would set
that skew and the top wires, which the step estimates at 8.65 fF a net. The
flow builds neither.

The block is therefore not shown to meet 384 MHz after layout. The setup
paths between units would need a register at a unit border, which adds a
cycle to the miss and request paths. That change is not made.

Equivalence
-----------

Each check compares a unit's netlist with the RTL of the same unit, with
the macros compared at their pins. Registers are not paired one to one, and
the RTL may start in whatever state matches the netlist, so the check says
nothing about the values after reset (the gate-level runs below do). A
check passes only with the verdict EQUIVALENT and exit 0, and a netlist
with one AND gate changed to an OR gate was found not equivalent.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routed netlist (``make equiv-routed-UNIT``)
     - Layout
   * - ``bd_bank``
     - equal
     - 0717fa4
   * - ``bd_tracker``
     - equal
     - 7d91e7c
   * - ``bd_snp_data``
     - equal
     - 43b9d07
   * - ``bd_rac``
     - equal
     - b8bd4f5
   * - ``bd_fwd``
     - equal
     - 8a425b2
   * - ``bd_wbb``
     - equal
     - 4a69d14
   * - ``bd_core_ingress``
     - equal
     - 0717fa4
   * - ``bd_core_egress``
     - equal
     - 75af23f
   * - ``bd_fab_in``
     - equal
     - 43b9d07
   * - ``bd_fab_out``
     - equal
     - 118c27d
   * - ``bd_regs``
     - equal
     - 118c27d
   * - ``bd_reset_ctl``
     - equal
     - 4a69d14

Each routed netlist is that of the layout in the table of layout results.
The layouts of the nine unchanged units made again at e6b6193 for the
assembled timing were checked as well, with the same result. The check of
``bd_tracker`` took about 17 minutes on four threads.

Before the restructure ``bd_tracker`` was checked in parts, since the check
of its flat netlist had never given an answer: not in 46 minutes on one thread before the
merge, nor in 15 minutes on a later RTL, nor in 31 minutes on three
threads, after which it was stopped because the machine had run out of
memory. ``make equiv-parts-bd_tracker`` synthesizes the unit again with the
modules of ``PARTS_bd_tracker`` kept whole, so that each is built once
for all its instances. The rest of the unit is checked against its RTL with
these modules as black boxes, whose outputs are free there and whose inputs
are compared. Each kept module is then checked against its own RTL,
``bd_trk_release`` once for each value of ``BANK``.

.. list-table:: Parts of ``bd_tracker`` (``make equiv-parts-bd_tracker``, RTL at ``2006111``; all eleven checks equal again at ``1ab3fd4`` and ``25d0333``)
   :header-rows: 1

   * - Part
     - Instances
     - Cells
     - Registers
     - Result
     - Time (s)
   * - rest of the unit, parts as black boxes
     - 1
     - 102,988
     - 868
     - equal
     - 114
   * - ``bd_trk_entry``
     - 64
     - 1,138
     - 196
     - equal
     - 8
   * - ``bd_trk_lookup``
     - 4
     - 18,556
     - 0
     - equal
     - 114
   * - ``bd_trk_release``, ``BANK`` 0, 1, 2, 3
     - 1 each
     - 23,884 to 23,969
     - 257
     - equal
     - 485 to 637
   * - ``bd_trk_pass``
     - 1
     - 22,285
     - 2,610
     - equal
     - 596
   * - ``bd_trk_age``
     - 1
     - 17,408
     - 3,160
     - equal
     - 24
   * - ``bd_trk_snoop``
     - 1
     - 6,024
     - 397
     - equal
     - 30
   * - ``bd_trk_srsp``
     - 1
     - 14,940
     - 366
     - equal
     - 104

The kept borders cost area, since no logic is shared or optimised across
them: this synthesis has 406,372 cells and 20,973 registers against the
289,559 and 20,960 of the flat one, and meets the clock by 12 ps by its
estimate. A second run of the whole target gave the same netlist and the
same results. The layout takes the flat netlist of ``make synth-unit
UNIT=bd_tracker``, which is therefore not proved equal to the RTL. A netlist
with one AND gate changed to an OR gate was found not equivalent, once in
an entry and once in the rest of the unit.

No port or point is left out of any check. Where the RTL has an x, the
netlist may hold any value there (``golden_x: dont_care``). The x points
below are the only ones, with the units that have them.

.. list-table:: Points where the RTL gives x
   :header-rows: 1

   * - Point
     - Units
     - Reason
   * - the default of a case whose arms cover every value of its selector
     - ``bd_rac``, ``bd_fwd``, ``bd_core_ingress``, ``bd_core_egress``, ``bd_fab_in``, ``bd_fab_out``, ``bd_reset_ctl``
     - no input reaches it
   * - a bit picked from a vector by an index that cannot pass its end,
       which the reference writes as a shift that gives x past the end
       (``rsp_full`` by core number in the bank, a bit of a core vector
       by the snoop response being checked in ``bd_trk_srsp``)
     - ``bd_bank``, ``bd_tracker``, ``bd_core_ingress``
     - the index never reaches the x

Gate-level simulation
---------------------

The netlist of ``make synth-full`` runs in the simulator with the PDK's
RVT cell models (specify paths and timing checks off) and the behavioural
macro models of ``dv/models``. Every register and memory starts unknown.
The top-level test uses the testbench of the RTL tests without the
checkers that bind into the RTL's modules. The runs below were made on the
netlist of the RTL at b8bd4f5, the RTL of this release.

.. list-table::
   :header-rows: 1

   * - Run
     - Check
     - Result
   * - ``make gate-test`` (``wb_l1_victim``, seed 1)
     - four rounds in which other cores' load misses fill a set until the
       L2 evicts a line that a core's stores left dirty, and the line leaves
       as a PutM to its home; checked by the testbench's models and the
       reference model
     - passed in 5,079 cycles
   * - ``make gate-reset``, ``power``
     - ``por_n``, ``rst_n`` and ``apb_rst_n`` asserted for 8 cycles; every
       valid and ready output, ``irq``, ``apb_pready`` and ``apb_pslverr``
       known from the last cycle of reset through 1,200 cycles after it
     - passed
   * - ``make gate-reset``, ``cache``
     - ``rst_n`` alone; every valid and ready output of the core and fabric
       ports known
     - passed
   * - ``make gate-reset``, ``apb``
     - ``apb_rst_n`` alone; ``irq``, ``apb_pready`` and ``apb_pslverr`` known
     - passed

The neighbours are idle in the reset runs: no request is offered, and every
port that receives is ready. After ``rst_n`` alone ``irq`` stays unknown,
because the error log that drives it is reset only by ``apb_rst_n``. The
reset run watches only the outputs of the reset that it asserts, and with
``irq`` watched after ``rst_n`` alone it fails, as it should.

Not run
-------

Neither whole build has been laid out: at 918,925 and 866,298 cells each is
far past the size the flow takes whole, so layout runs unit by unit. The top
has no floorplan and no clock tree, so the assembled timing estimates its
wires and leaves the skew between the units' trees unbalanced. The parts
check of ``bd_tracker`` (``make equiv-parts-bd_tracker``) and the checks of
the synthesized netlists (``make equiv``) were not run on this RTL, since
every routed netlist is proved equal whole. Hold is not timed in synthesis.
