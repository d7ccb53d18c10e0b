Layout block
============

The full design is too large to place and route as one block in the release
check, so the layout is made of a reduced build, the layout block. It is
``lt_l2`` with one bank of 64 sets and the shared units at their default sizes,
as ``rtl/lt_l2_layout.f`` sets it.

.. list-table:: Layout block parameters
   :header-rows: 1
   :widths: 30 15 55

   * - Parameter
     - Value
     - Note
   * - ``NUM_CORES``
     - 4
     - default, so every core port and every per-core structure is full size
   * - ``NUM_WAYS``
     - 16
     - default
   * - ``NUM_BANKS``
     - 1
     - the default is 4
   * - ``SETS_PER_BANK``
     - 64
     - the default is 512
   * - ``MSHRS_PER_BANK``
     - 12
     - default
   * - ``PA_WIDTH``
     - 44
     - default

The block contains every unit once. The bank has its tag pipeline, directory,
MSHRs, data unit and evict unit with every queue and buffer at full size, and
only the depth of its arrays is reduced. The cluster units (ingress, egress,
fabric, utility monitors, partitioning, RAS, maintenance and the registers)
are built for four cores and one bank, and the ports are as wide as at the
default size. The three other banks are left out, and with them the bank
steering of the ingress, the per-bank response queues of the egress and the
arbitration of the fabric unit over four banks. The full-size design is
synthesized and timed by ``make synth``, which places nothing.

Arrays of more than 4,096 bits go through the RAM wrappers to the platform's
fake macros, and smaller ones stay in flops. The testbench uses the project's
own simulation models of these macros in ``rtl/macros/models``.

.. list-table:: RAM macros of the layout block
   :header-rows: 1
   :widths: 30 30 15 25

   * - Array
     - Macro
     - Count
     - Organization
   * - data
     - ``fakeram7_256x256``
     - 12
     - 1,024 x 584 bits
   * - directory
     - ``fakeregfile_64x64``
     - 13
     - 64 x 832 bits
   * - tag
     - ``fakeregfile_64x64``
     - 11
     - 64 x 704 bits
   * - monitor shadow tags
     - ``fakeregfile_128x64``
     - 4
     - as the monitor needs

Constraints
-----------

The block has one SDC, ``syn/lt_l2.sdc``, which synthesis of the full design
and of the layout block and every stage of the layout read. The clock is
3,125 ps (320 MHz) with 50 ps of uncertainty. Every input and output has a
maximum delay of 35% of the period and a minimum delay of 20 ps. The port
delays count from the clock's arrival at the reset synchronizer's flops
(``-reference_pin``), which is the ideal clock edge until the clock tree is
built and then carries the tree's insertion delay at each corner. This models
neighbours whose registers are clocked through a tree as deep as the block's
own. Counted from the clock port instead, every input missed hold by up to
the insertion delay after the tree was built (about 560 ps at WC), and hold
repair stopped at its buffer limit with 31,741 endpoints still failing.

.. list-table:: Timing exceptions
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - false path from ``rst_n``
     - the port feeds only the reset synchronizer, which takes it
       asynchronously and releases it two clock edges later
   * - false path to the asynchronous pins of all registers, until placement
     - the synchronized reset reaches about 13,000 asynchronous pins on one
       net that is buffered only when the placed design is repaired. The
       layout's hook ``syn/layout/reset_timing.tcl`` removes the exception
       before that repair and again before the clock tree is built, so
       recovery and removal are timed from then on and in the sign-off
       figures

The slow corner (WC) is the SS library at 0.63 V and 100 C, and the fast
corner (BC) the FF library at 0.77 V and 25 C.

Running the layout
------------------

You run the release check with ``make pnr`` from the top of the repository.
It needs OpenROAD-flow-scripts in ``$FLOW_HOME`` and the tools named in
``tools/README.rst``. It runs these steps in order and stops at the first that
fails, a step that cannot run included.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Step
   * - ``pnr-syn``
     - synthesizes ``rtl/lt_l2_layout.f`` with the RAM macros against
       ``syn/lt_l2.sdc`` at the slow corner, and prints area, cells and the
       slack estimate per path group
   * - ``pnr-flow``
     - runs the stock flow with ``syn/layout/config.mk`` from the synthesized
       netlist to a routed, filled layout and its GDS
   * - ``pnr-report``
     - runs ``syn/layout/layout_report.py`` on the flow's reports
   * - ``pnr-eq``
     - proves the routed netlist equal to the RTL of the layout block
   * - ``pnr-gate``
     - runs a top-level test on the synthesized netlist

``pnr-report`` prints the die and core size, the area of the standard cells
and macros, the cell and macro counts, the utilization, the signal nets and
unrouted nets, the router's DRC count, the worst setup and hold slack and
their total negative slack at each corner, and the time and peak memory of
every stage of the flow. It fails when a report or a section of one is
missing, when a line cannot be parsed, and when a net is unrouted, the router
reports a DRC violation or a slack is negative at either corner. The
per-corner figures, the area and the routing check are written at the end of
the flow by ``syn/layout/final_checks.tcl`` on the extracted parasitics.

.. list-table:: Variables
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Meaning
   * - ``PNR_JOBS``
     - threads of synthesis and of the flow, 3 by default
   * - ``PNR_DIR``
     - build folder of the release check, ``build/pnr`` by default
   * - ``PNR_SYN_NETLIST``
     - synthesized netlist, ``build/pnr/syn/lt_l2.v`` by default
   * - ``PNR_ROUTED_NETLIST``
     - routed netlist, ``build/pnr/flow/results/asap7/lt_l2_layout/base/6_final.v``
       by default

The flow's logs, reports and results are placed in ``build/pnr/flow`` under
``logs``, ``reports`` and ``results``, and the layout is ``6_final.gds``
there.

Results
-------

The layout block does not pass the release check yet: the router leaves 806
DRC violations, so ``make pnr`` stops in ``pnr-flow`` and the routed timing,
the report script's figures and the GDS are missing. The figures below come
from one run of ``make pnr`` on the design of this revision, with three
threads on a machine that other jobs shared, so the times are upper bounds. Synthesis gave 341,726 cells, of which 40 are RAM macros and
73,181 are flip-flops, in 90,020 um2. The floorplan is a die of 480 um by
480 um at 40% utilization of the core.

.. list-table:: Release check of the layout block
   :header-rows: 1
   :widths: 40 25 35

   * - Figure
     - Measured
     - Make target
   * - cells after synthesis, of them RAM macros
     - 341,726, 40
     - ``make pnr`` (``pnr-syn``)
   * - area after synthesis
     - 90,020 um2
     - ``make pnr`` (``pnr-syn``)
   * - worst setup slack at WC, synthesis estimate before placement
     - -86 ps, one failing endpoint
     - ``make pnr`` (``pnr-syn``)
   * - setup slack after the clock tree, both corners
     - +501 ps, no failing endpoint
     - ``make pnr`` (``pnr-flow``, CTS report)
   * - hold after the clock tree, both corners
     - 5,833 failing endpoints, worst -3.0 ps at BC
     - ``make pnr`` (``pnr-flow``, CTS report)
   * - hold repair after global routing
     - 16,333 endpoints found failing, 24,564 buffers inserted
     - ``make pnr`` (``pnr-flow``, global routing log)
   * - slack after global routing, both corners, on parasitics estimated from
       the global routes
     - setup +501.8 ps, no setup and no hold violation
     - ``make pnr`` (``pnr-flow``, global routing report)
   * - design area and utilization after the clock tree
     - 102,068 um2, 45%
     - ``make pnr`` (``pnr-flow``)
   * - router DRC violations after detailed routing
     - 806: 352 metal spacing, 153 end-of-line spacing, 138 end-of-line
       keep-out, 101 shorts, 59 corner spacing, 3 cut spacing
     - ``make pnr`` (``pnr-flow``, router DRC report)
   * - slack at WC and BC after routing, unrouted nets, GDS
     - not measured, because extraction refused the shorted layout
     - ``make pnr`` (``pnr-flow``)

.. list-table:: Run time of each stage
   :header-rows: 1
   :widths: 40 20 20 20

   * - Stage
     - Time
     - Peak memory
     - Make target
   * - netlist read-in (``1_synth``)
     - 6 s
     - 0.7 GB
     - ``make pnr`` (``pnr-flow``)
   * - floorplan (``2_1_floorplan``)
     - 74 s
     - 1.9 GB
     - ``make pnr`` (``pnr-flow``)
   * - macro placement (``2_2_floorplan_macro``)
     - 56 s
     - 1.4 GB
     - ``make pnr`` (``pnr-flow``)
   * - tap cells (``2_3_floorplan_tapcell``)
     - 3 s
     - 0.5 GB
     - ``make pnr`` (``pnr-flow``)
   * - power grid (``2_4_floorplan_pdn``)
     - 6 s
     - 0.6 GB
     - ``make pnr`` (``pnr-flow``)
   * - global placement without pins (``3_1_place_gp_skip_io``)
     - 31 s
     - 0.7 GB
     - ``make pnr`` (``pnr-flow``)
   * - pin placement (``3_2_place_iop``)
     - 4 s
     - 0.6 GB
     - ``make pnr`` (``pnr-flow``)
   * - global placement (``3_3_place_gp``)
     - 595 s
     - 3.2 GB
     - ``make pnr`` (``pnr-flow``)
   * - repair of the placed design (``3_4_place_resized``)
     - 117 s
     - 2.3 GB
     - ``make pnr`` (``pnr-flow``)
   * - detailed placement (``3_5_place_dp``)
     - 168 s
     - 2.4 GB
     - ``make pnr`` (``pnr-flow``)
   * - clock tree and timing repair (``4_1_cts``)
     - 1,432 s
     - 4.3 GB
     - ``make pnr`` (``pnr-flow``)
   * - global routing and timing repair (``5_1_grt``)
     - 731 s
     - 4.7 GB
     - ``make pnr`` (``pnr-flow``)
   * - detailed routing (``5_2_route``)
     - 719 s
     - 6.0 GB
     - ``make pnr`` (``pnr-flow``)
   * - fill cells (``5_3_fillcell``)
     - 19 s
     - 2.5 GB
     - ``make pnr`` (``pnr-flow``)
   * - fill check (``6_1_fill``)
     - 8 s
     - 2.7 GB
     - ``make pnr`` (``pnr-flow``)
   * - final report, stopped at extraction (``6_report``)
     - 145 s
     - 3.0 GB
     - ``make pnr`` (``pnr-flow``)

Synthesis (``pnr-syn``) took 252 s, and the flow 4,193 s in all.

Of the 806 DRC violations, 772 are on M4 and 797 lie in one area of about
40 um by 80 um (x 240 to 280 um, y 280 to 360 um). The four shadow-tag macros
of the utility monitors (``fakeregfile_128x64``) stand there with gaps of about
2 um, the halo that the configuration sets, so the router has no room to reach
their pins. The extraction of the final report then stopped on the 101 shorts.

The clock tree stage ended with hold failures, which the repair after global
routing removed. Before repair, 61,879 endpoints failed hold, worst -61 ps at
an ingress queue flop (``ig_entry0_q``). Hold repair inserted 82,526 buffers, the limit of one
repair pass, and left 5,833 endpoints that still fail, worst -3.0 ps at BC on
a request buffer flop that holds its own value (``u_rbuf.data_q``). On that
path the 50 ps clock uncertainty is most of what the path has to cover. An
earlier run that counted the port delays from the clock port left 31,741
failing endpoints after 82,740 buffers, worst -303 ps at WC from
``core_pack_id`` into the ingress.

Known limits
------------

- The router leaves 806 DRC violations around the monitor's macros, and the
  routed timing and the GDS are not produced. A wider macro halo (the
  platform's own default is 10 um) or a placement that keeps those four macros
  apart is the next step. It has not been tried.

- The clock uncertainty of 50 ps applies to hold as to setup, which costs
  about 107,000 hold buffers (82,526 at the clock tree and 24,564 after global
  routing). Hold compares two registers on one clock edge, where jitter does
  not count and the propagated clock already gives the skew, so a smaller hold
  uncertainty, with its reason, would save most of them. It has not been
  tried.
- The fake macros have one timing view. The flow reads it at both corners and
  warns that the library was read before, so the macro pins are timed with the
  same arcs at WC and BC.
- The layout covers one bank. The full-size design is synthesized and timed
  by ``make synth`` without placement, so wires between the four banks and the
  cluster units are not measured.
