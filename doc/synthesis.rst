Synthesis and layout
====================

Bundaberg-L2 is synthesized for one clock of 384 MHz (2,604 ps) at the slow
corner of the ASAP7 PDK (SS, 0.63 V, 100 C), with the RVT standard cells.
The SRAM and register-file macros that the RAM wrappers choose are black
boxes timed by their Liberty models. Layout runs the stock
OpenROAD-flow-scripts on the synthesized netlist and signs off at the slow
(WC) and fast (BC) corners. ``tools/README.rst`` names the tool behind each
step.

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
   * - ``make pnr``
     - synthesis and layout of each unit in ``PNR_UNITS`` (``bd_wbb`` by
       default), then the sign-off report
     - ``build/pnr/UNIT``
   * - ``make equiv``
     - equivalence of the synthesized netlist of ``EQ_UNIT`` (``bd_wbb`` by
       default) with its RTL
     - ``build/eq/UNIT/synth``
   * - ``make equiv-routed``
     - the same for the routed netlist
     - ``build/eq/UNIT/routed``

Every synthesis writes a summary of cells, area, slack and the worst paths
(``summary.txt``). The target fails if a report is missing or cannot be
read, and if the clock is missed by the estimate of the layout. Layout fails
on any unrouted net, any router DRC violation, and negative setup or hold
slack at either corner.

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

Every neighbour of the block (the cores, the fabric and the APB master)
registers its side of each port and sits on the same balanced clock tree.
Port delays are therefore counted from the clock edge at the registers,
which the virtual clock carries, and 30% of the period is left outside the
block. The minimum of 0 ps makes hold safe against a neighbour register with
no clock-to-output delay. The resets (``rst_n``, ``apb_rst_n``, ``por_n``)
are synchronous and timed like any other input.

Libraries and settings
----------------------

The standard cells are the AO, INVBUF, OA, SEQ and SIMPLE libraries of the
RVT SS corner, with the platform's barred cells (``*x1p*_ASAP7*``,
``*xp*_ASAP7*``, ``SDF*``, ``ICG*``). Registers keep the polarity of the RTL,
so that equivalence checks can pair them. The macros and their files are listed in
``syn/asap7.mk``.

Layout reads the same constraints. ``syn/pnr/config.mk`` sets the corners
``WC BC``, the macros' LEF and Liberty files (``ADDITIONAL_LEFS``,
``ADDITIONAL_LIBS``), a macro halo of 2 um and a core utilization of 40%,
which can be overridden per run. A unit that needs settings of its own has
them in ``syn/pnr/UNIT.mk``, which ``config.mk`` reads ahead of its
defaults. ``syn/pnr/report.tcl`` times the routed design with its extracted
parasitics at both corners and counts unrouted nets and router DRC
violations.

.. list-table:: Layout settings of ``bd_bank`` (``syn/pnr/bd_bank.mk``)
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - die (``DIE_AREA``)
     - 660 um by 660 um, 26% of the core in cells and macros
     - fixed, so that the macro fence can be given in microns
   * - macro fence (``RTLMP_ARGS``)
     - 30 um inside the core on every side
     - leaves a ring for the port buffers and the wires to the pins
   * - macro halo
     - 10 um, in full on every side (``-use_full_halo``)
     - every macro has its pins on one edge, on M4, and the pins of the
       directory regfiles cannot be reached across a gap under 20 um
   * - pins (``syn/pnr/pins_bd_bank.tcl``)
     - ``fill`` and ``done`` passes on the top edge, ``fwd`` and ``wb``
       passes on the left, the ``replay`` pass, ``fwd_data.data`` and
       ``evt.evt`` on the right, every other port on the bottom; pins at
       least 0.36 um apart (``PLACE_PINS_ARGS``)
     - without constraints 5,003 of the 5,037 pins went to the top edge

The pin script is read both after floorplanning (``IO_CONSTRAINTS``), so
that the macro placer keeps clear of the pin edges, and just before pin
placement (``PRE_IO_PLACEMENT_TCL``).

Synthesis results
-----------------

Slack is the estimate of the layout (wires, clock tree and port buffers).
Each build is balanced, so spare time is traded for area and every path
class ends near zero slack.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Slack (ps)
   * - full, 1 MiB
     - 829,473
     - 120,839
     - 555,950
     - 192
     - +19
   * - reduced, 256 KiB
     - 786,294
     - 109,721
     - 263,852
     - 104
     - +34
   * - ``bd_bank``
     - 42,908
     - 8,444
     - 114,295
     - 40
     - +6
   * - ``bd_tracker``
     - 268,797
     - 17,739
     - 36,396
     - 8
     - -282
   * - ``bd_wbb``
     - 19,474
     - 3,518
     - 7,211
     - 3
     - +6
   * - ``bd_fab_in``
     - 10,335
     - 907
     - 1,360
     - 0
     - +32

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
     - tracker and RAC
   * - ``fakeregfile_32x46``
     - 12
     - forward handler
   * - ``fakeram7_64x256``
     - 3
     - write-back buffer

The reduced build keeps every unit and changes only the arrays, so it is
nearly as large in cells. Both builds are far past 40,000 cells, so layout
runs unit by unit.

Worst paths of the full build
-----------------------------

Slack is the estimate of the layout. Depth counts the cells between the
launching register or port and the end.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Depth
   * - ``u_tracker.g_entry[14].u_entry.q[51]``
     - ``g_bank[1].u_bank.p2_victim_addr_q[24]``
     - +19
     - 44
   * - ``fab_rsp_in_msg[111]``
     - ``u_fab_in.rsp_syndrome_q[2]``
     - +85
     - 37
   * - ``cluster_id[2]``
     - ``u_fab_out.u_rsp_buf.mem[0][30]``
     - +161
     - 12
   * - ``rst_n``
     - ``apb_prdata[0]``
     - +169
     - 10
   * - ``rst_n``
     - ``core_req_ready[2]``
     - +200
     - 7
   * - ``u_egress.slot_state_q[58]``
     - ``core_rsp_data[1854]``
     - +521
     - 14

The first path runs from a tracker entry's lock fields through the P1 lookup
(address compare of all 64 entries and the ways that locks hold), victim
choice and the 16-way tag multiplexer into the P2 victim address. The
reduced build has the same worst path (+34 ps, depth 38).

Paths that miss 384 MHz
-----------------------

No path of either build misses the clock by the estimate. The paths below
miss it in other runs and need an RTL change.

.. list-table::
   :header-rows: 1

   * - Path
     - Miss
     - Change in the RTL
   * - ``lookup[1].addr[7]`` to ``lookup[1].trk_mergeable`` of
       ``bd_tracker`` synthesized alone, with 781 ps at both ports
     - 282 ps, depth 33
     - Compute ``trk_remote`` and ``trk_mergeable`` for each entry in
       parallel with the address compare and pick them with the one-hot
       first match, instead of encoding the owner's index and reading
       ``entries[owner]`` through a 64-way multiplexer.
   * - ``g_bank[0].u_bank.p2_pass_q[561]`` to ``g_bank[2].u_bank.p1_dir_q``,
       timed under ideal clocks before buffering
     - 1,032 ps, depth 35
     - Bank 0's P1 hold (the set compare against P2) opens its P0, whose
       reservation request passes the egress arbiter, which serves
       lower-numbered writers first in the same cycle, to the grant of bank 2
       and its P0 issue. Grant reservations a cycle after the request, or give
       each bank reservation credits of its own, so that no bank's P0 waits on
       another bank's pipeline.

The last path meets by the estimate only once its nets of 46 and 109 loads
are buffered, so it is the first to watch in a layout of the whole top.

In the whole top the tracker lookup runs from a bank's P1 register to its P2
register with the whole cycle, and meets. Alone, the tracker has only the
40% of the cycle that the port budgets leave, which is also its budget in a
layout unit by unit.

Layout results
--------------

Layout was run on units of the full build by ``make pnr-UNIT``. Figures are
for the routed design with extracted parasitics.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Unrouted nets
     - DRC
   * - ``bd_wbb``
     - +107.9
     - +34.8
     - +538.9
     - +9.8
     - 0
     - 0
   * - ``bd_bank``
     - +55.4
     - +36.8
     - +415.0
     - -22.8
     - 0
     - 0

``bd_wbb`` has 38,781 standard cells (16,061 of them buffers for repair),
three macros and a core of 18,262 um2. Layout took under four minutes on
four threads.

``bd_bank`` has 93,899 standard cells (32,756 of them buffers, 22,695 for
hold), 40 macros and a core of 432,738 um2. Layout took about seven minutes
on four threads. It routes clean and meets setup at both corners, but fails
sign-off on hold at BC by 22.8 ps (total -87.8 ps). Every register and
macro input meets hold at BC (worst +15.4 ps), and the misses are at outputs.

.. list-table:: Hold at BC of ``bd_bank``
   :header-rows: 1

   * - Output
     - Required (ps)
     - Arrival (ps)
     - Slack (ps)
   * - ``evt.evt[133]``
     - 535.3
     - 512.5
     - -22.8
   * - ``evt.evt[92]``
     - 535.3
     - 513.7
     - -21.6
   * - ``rsp.wr_line[349]``
     - 535.3
     - 520.7
     - -14.6
   * - ``evt.evt[43]``
     - 535.3
     - 523.5
     - -11.8
   * - ``evt.evt[30]``
     - 535.3
     - 527.7
     - -7.6

The required time is the latency that the port clock ``clk_ports`` takes
from the clock tree. The layout tool gives a virtual clock one latency for
all corners, that of the slow tree, and warns that ports then read worse
than they are. Against the faster tree at BC, a register that drives an
output with little logic after it misses hold. A second run with a hold
margin of 40 ps (``HOLD_SLACK_MARGIN``) did not clear them and moved the
worst to ``fwd_data.data[116]`` at -25.7 ps, so the margin was not kept. The miss is one of the port clock, not of the RTL, and the fix
belongs with the hook that aligns ``clk_ports`` (a latency per corner). A
delay cell on each of these outputs would also close it.

Earlier runs of ``bd_bank`` did not route. With halos of 2 um, at core
utilizations of 40% and 25%, the router left 869 and 429 DRC violations,
and with the pins spread and halos of 6 um that the macro placer narrowed,
1,385 and then 524. Every run placed them on M4 at the pin edges of the
directory regfiles (``fakeregfile_128x64``), where these faced another
macro across 2 to 17 um. The settings of the table above keep 20 um or more
in front of every pin edge.

Equivalence
-----------

The synthesized and the routed netlists of ``bd_wbb`` were proved equal to
its RTL, with the macros compared at their pins and the x of the RAM
wrapper's read past its single row (``bd_ram_sp``, ``row_rdata``) taken as
free. Each proof took under a minute. No other unit has been checked.

Not run
-------

Layout of the whole top, of the reduced build and of the units other than
``bd_wbb`` and ``bd_bank`` (``bd_core_egress`` and ``bd_rac`` among them)
was not run. The routed netlist of ``bd_bank`` was not checked for
equivalence, because the unit does not yet pass sign-off. Hold is not timed
in synthesis.
