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
so that equivalence checks can pair them. Parity networks are rebuilt as
trees, because the CRC functions of ``bd_pkg`` are written as a loop over
the message bits (see below). The macros and their files are listed in
``syn/asap7.mk``.

Layout reads the same constraints. ``syn/pnr/config.mk`` sets the corners
``WC BC``, the macros' LEF and Liberty files (``ADDITIONAL_LEFS``,
``ADDITIONAL_LIBS``), a macro halo of 2 um and a core utilization of 40%,
which can be overridden per run. ``syn/pnr/report.tcl`` times the routed
design with its extracted parasitics at both corners and counts unrouted
nets and router DRC violations.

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
   * - ``fab_dat_in_msg[634]`` to ``dat_syndrome_q`` of ``bd_fab_in`` (and
       the CRC of ``bd_fab_out``), without the rebuild of parity networks
     - 7,510 ps, depth 180
     - Write ``crc_hdr`` and ``crc_dat`` as one XOR reduction per CRC bit
       over the message masked by a constant table, so that the CRC is a
       tree of depth log2 of the message width whatever the synthesis
       settings.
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

Layout was run on units of the full build. Figures are for the routed
design with extracted parasitics.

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
   * - ``bd_bank``, 25%
     - not timed
     - not timed
     - not timed
     - not timed
     - not counted
     - 429

``bd_wbb`` has 38,781 standard cells (16,061 of them buffers for repair),
three macros and a core of 18,262 um2; layout took under four minutes on
four threads.

``bd_bank`` does not close. At a core utilization of 40% (die of 539 um)
the router left 869 DRC violations, and at 25% (die of 681 um) 429 (Metal
Spacing 177, end-of-line rules 127, Short 98, Corner Spacing 24, Cut Spacing
3). At both sizes they lie in one spot near the top edge, where the standard
cells and the pins of the 5,037 port bits crowd between the macros, so
extraction stopped and the bank has no sign-off timing. Pin constraints that
spread the wide pass and line ports over the edges clear of the macros are
the next step.

Equivalence
-----------

The synthesized and the routed netlists of ``bd_wbb`` were proved equal to
its RTL, with the macros compared at their pins and the x of the RAM
wrapper's read past its single row (``bd_ram_sp``, ``row_rdata``) taken as
free. Each proof took under a minute. No other unit has been checked.

Not run
-------

Layout of the whole top, of the reduced build and of the units other than
``bd_wbb`` and ``bd_bank`` was not run. Hold is not timed in synthesis.
