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
   * - monitor shadow tags, with SECDED
     - ``fakeregfile_128x64``
     - 5
     - 128 x 304 bits
   * - request buffer data, byte masks, poison and check bits
     - ``fakeregfile_32x46``
     - 15
     - 648 bits a slot
   * - operation queue of the data unit
     - ``fakeregfile_32x46``
     - 15
     - 8 operations

Constraints
-----------

The block has one SDC, ``syn/lt_l2.sdc``, which synthesis of the full design
and of the layout block and every stage of the layout read. The clock is
3,125 ps (320 MHz) with 50 ps of uncertainty for setup and 10 ps for hold.
Hold compares launch and capture on one clock edge, where cycle jitter does
not apply, and the propagated clock carries the skew once the tree is built.
Every input and output has a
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

Floorplan and pin access
------------------------

The flow takes its settings from ``syn/layout/config.mk`` and the hooks
beside it. Every setting that is not the platform's default is listed here.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 32 22 46

   * - Setting
     - Value
     - Reason
   * - core utilization, aspect ratio, core margin
     - 35%, 1, 2 um
     - the router left 425 violations at a shadow-tag macro at 40% and 81
       at 35% (sixth and seventh attempts)
   * - placement density
     - 0.60
     - also the target of the macro placer
   * - macro halo (``MACRO_PLACE_HALO``), kept in full by the macro placer
     - 10 um on every side
     - shadow-tag macros placed 2 um apart could not be routed
   * - rows cut around each macro (``MACRO_ROWS_HALO_X``, ``_Y``)
     - 10 um
     - no cell, supply rail or rail via stands near a macro pin
   * - shadow-tag macros moved off the M5 supply stripes after macro
       placement (``stripe_clearance.tcl``), checked after the power grid
       (``stripe_check.tcl``)
     - at least 1 um from the pin column
     - the eleventh attempt's router DRC violations
   * - V4 kept off the signal pins of every macro before detailed routing
       (``pin_access.tcl``)
     - the pin and 0.1 um around it
     - a via onto a shadow-tag pin reaches the macro's own supply rails
   * - hold and setup margin of timing repair (``HOLD_SLACK_MARGIN``,
       ``SETUP_SLACK_MARGIN``)
     - 10 ps and 10 ps
     - register-to-register paths lost at most 2 ps of hold slack from the
       estimate of global routing to the routed layout (Hold margin)
   * - hold margin at the macros' input pins and on the paths from the
       inputs, while the clock tree and global routing stages repair hold
       (``hold_margin.tcl``, ``hold_margin_end.tcl``)
     - 50 ps
     - these endpoints lost up to 39 ps of hold slack from the estimate to
       the routed layout (Hold margin)

The shadow-tag macro (``fakeregfile_128x64``) has its pins on M4 at one
edge, 0.024 um squares, and its M4 supply rails begin 0.024 um past their
inner edge. The M4 end of a via dropped onto such a pin overlaps the rails
or comes too near them, so ``pin_access.tcl`` keeps V4 off the pins and the
router reaches them on M4 from the side. The platform's power grid runs a
pair of M5 stripes (VSS and VDD, 0.12 um wide and 0.072 um apart) every
5.4 um across the whole core, over the macros as well. Where a pair lies just
outside the pin column, no V4 fits between the stripes and the pins, so every
wire to a pin must change layer beyond the stripes or on M3. ``stripe_clearance.tcl`` therefore moves each
shadow-tag macro sideways, in steps of 0.048 um (the M5 pitch), by the
shortest distance that leaves 1 um between its pins and the nearest stripe
and keeps the macro inside the core and its halo clear of every other
macro. It stops
the flow if no such place lies within 5.8 um. The stripe positions in that
script are those of the platform's grid, so ``stripe_check.tcl`` measures the
stripes of the built grid again and stops the flow if any shadow-tag macro
has one nearer than 1 um.

Hold margin
-----------

Timing repair pads every endpoint whose hold slack is below its margin with
hold buffers. The margin of the flow is 10 ps (``HOLD_SLACK_MARGIN``), and
two kinds of endpoint get 50 ps while the clock tree and global routing
stages repair hold: the input pins of the RAM macros, and the registers and
outputs reached from the inputs. ``syn/layout/hold_margin.tcl`` raises the
hold uncertainty at the macros' clock pins by 40 ps and lowers the minimum
input delay by 40 ps before the stage's repair, and ``hold_margin_end.tcl``
restores the SDC's values before the stage writes its constraints. The
layout is therefore signed off against ``syn/lt_l2.sdc`` as written, with the
hold uncertainty of 10 ps and the minimum input delay of 20 ps. Both hooks
repeat these two values, so a change of either in the SDC must be made in
the hooks as well. At the clock tree stage the raised margin is set before
the tree is built, because the clock tree step weighs the slack of the data
paths when it places its buffers.

The two kinds are those whose hold slack fell after routing in the earlier
attempts. With a margin of 10 ps a write data pin of a request payload macro
missed hold by 8.0 ps at BC (ninth attempt), with 30 ps an input missed it
by 0.3 ps at WC (tenth), and with 50 ps the worst endpoints were an input
(+11.3 ps at WC, twelfth) and a payload macro's write data pin (+19.2 ps at
BC, fourteenth). The input delays count from the clock leaf of the reset
synchronizer, so the hold slack of an input path carries the skew between
that leaf and the capture register's, and the macros ask 50 ps of hold at
both corners, because their one timing view is read at both.

A probe of the placed design after a clock tree was built without the
raised margin, before any hold repair, counted the endpoints below 50 ps of
hold slack.

.. list-table:: Endpoints below 50 ps of hold slack after the clock tree, before hold repair
   :header-rows: 1
   :widths: 40 20 20 20

   * - Endpoint
     - WC
     - BC
     - Below 0 ps at BC
   * - register, from a register
     - 464
     - 46,914
     - 11
   * - macro input pin, from a register
     - 83
     - 1,799
     - 331
   * - register, from an input
     - 3,199
     - 3,262
     - 209

The margin of 50 ps everywhere therefore padded some 47,000
register-to-register paths at BC that had between 10 ps and 50 ps of slack,
and these paths keep their slack after routing. In the sixteenth and
seventeenth attempts, with margins of 20 ps and 10 ps, the worst routed hold
slack of the block was 18.1 ps, at a register-to-register path, and 10.7 ps.
With 10 ps on
the RTL with the stash the worst routed hold slack of the block was 11.1 ps,
11.5 ps and 9.5 ps in the eighteenth to twentieth, and in the eighteenth and
twentieth it lay at a register-to-register path (the nineteenth's endpoint
was not looked up).

In that probe the macros' clock pins got their clock 9.5 ps later than the
registers on average at BC, and a payload macro's write clock came 47 ps
after the clock of the ingress register that drives its data. With the
raised margin in place when the tree is built, the macros' clock pins get
their clock earlier than the registers instead: on the routed layout of the
sixteenth attempt 27 ps earlier on average at BC (from 20 ps later to 58 ps
earlier than the registers' mean across the 130 macro clock pins) and 58 ps
earlier at WC. The paths from the macros' outputs lose that much setup
slack, and the worst setup slack of the block stayed above 590 ps at WC in
that attempt. In the seventeenth and eighteenth attempts no chain of hold
buffers ended at a macro pin, and 6,153 of the 6,181 and 6,752 of the 6,820
hold buffers left in the routed netlist stood on paths from the inputs.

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
       ``syn/lt_l2.sdc`` at the slow corner, with every unit kept as a module
       of its own, and prints area, cells and the slack estimate per path group
   * - ``pnr-flow``
     - runs the stock flow with ``syn/layout/config.mk`` from the synthesized
       netlist to a routed, filled layout and its GDS
   * - ``pnr-report``
     - runs ``syn/layout/layout_report.py`` on the flow's reports
   * - ``pnr-eq-units``
     - proves each unit of the synthesized netlist equal to its RTL
   * - ``pnr-eq-routed``
     - proves the routed netlist equal to the synthesized netlist, gate to gate
   * - ``pnr-gate``
     - runs two top-level tests on the routed netlist from unknown start values

``pnr-report`` prints the die and core size, the area of the standard cells
and macros, the cell and macro counts, the utilization, the signal nets and
unrouted nets, the router's DRC count, the worst setup and hold slack and
their total negative slack at each corner, the hold buffers that timing
repair inserted at the clock tree and global routing stages and the number
of them that stand in the routed layout, and the time and peak memory of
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
     - threads of synthesis and of the flow, 4 by default
   * - ``PNR_DIR``
     - build folder of the release check, ``build/pnr`` by default
   * - ``PNR_SYN_NETLIST``
     - synthesized netlist, ``build/pnr/syn/lt_l2.v`` by default
   * - ``PNR_ROUTED_NETLIST``
     - routed netlist, ``build/pnr/flow/results/asap7/lt_l2_layout/base/6_final.v``
       by default
   * - ``PNR_UNITS``
     - units kept as modules by synthesis and proved one at a time
   * - ``PNR_EQ_WALL``
     - time budget of each unit proof, 1,800 s by default
   * - ``PNR_EQ_ROUTED_WALL``
     - time budget of the gate-to-gate proof, 3,600 s by default

The flow's logs, reports and results are placed in ``build/pnr/flow`` under
``logs``, ``reports`` and ``results``, and the layout is ``6_final.gds``
there.

Equivalence and gate-level test
-------------------------------

The routed netlist is proved equal to the RTL in two steps, and each step
passes only on a full proof within its time budget.

Synthesis keeps every unit of the layout block as a module with the ports of
its RTL (the ``PNR_UNITS`` list in the make include), and the flow is given
that hierarchical netlist. ``make pnr-eq-units`` then proves the units one at
a time. Each job compares the whole layout block with one unit in place and
every other unit as a box whose pins are compared, so the top level and the
bank's own logic are proved in every job, and each unit is proved with the
parameters that the layout block gives it. The RAM macros are boxes as well,
compared at their pins. A unit that gives no answer within its budget is run
once more with twice the budget, and a unit left without a proof fails the
step.

``make pnr-eq-routed`` proves the flattened, routed netlist of the flow
(``6_final.v``, with its clock tree, hold buffers and resized cells) equal to
the hierarchical synthesized netlist, gate to gate, in one job. Both are read
with the functions of the standard cells, the macros are compared at their
pins, and registers are matched by their logic rather than by name. Proved
against the RTL as one piece, the routed netlist gave no answer, which is why
the proof is split at the synthesized netlist.

``make pnr-gate`` runs ``smoke_read_miss`` and ``rand_shared`` (seed 1) in
the layout configuration on the routed netlist at zero delay, with the
platform's cell models and the project's macro models. Registers and macro
models start at X. Each test must pass and find every control output known
on every cycle from the second reset edge on. The testbench is built without
its bound checkers and cover points, because these read signals inside the
units.

Results
-------

The layout block passes the release check on the RTL of this revision. The
twenty-second attempt ran ``make pnr`` from scratch, as one run, on the RTL in
which a store no longer merges into an MSHR while older requests of its line
are parked, with the setting of the twenty-first, and every step passed. Its
figures are in the tables below.

Against the twenty-first attempt, synthesis gave 679 fewer cells (353,083 with
72 RAM macros) and 93,459 um2, and its worst setup slack estimate fell to +194
ps, on a path from the address-mode register of ``u_maint`` into the fill unit
of the tag pipeline (``u_fill.other_wait_q``). The die shrank to 523.55 um by
523.55 um with 337 more standard cells. The router's count fell from 42,645
after its first pass to 8,374, 1,489, 620, 365 and 0. The worst setup path at
WC now runs from the input ``fab_coh_ack`` to the output ``fab_snp_ready``,
and the setup slack fell by 24.1 ps at WC and 13.0 ps at BC. The worst hold
endpoints are the probe data register of the directory
(``u_dir/u_probe.dir_pack_data[176]``) at WC and the tag pipeline's snoop data
(``u_tagpipe/snp_data_t4[33]``), a register-to-register path, at BC, and the
hold slack rose by 1.1 ps at WC and 1.3 ps at BC. Hold repair inserted 6,659
buffers after the clock tree and 7,539 after global routing, against 5,837 and
4,196, and 7,091 stand in the routed layout, about twice the 3,637 of the
twenty-first attempt. A probe of the routed netlist traced 7,072 of them back,
through buffers only, to an input port. What in the RTL change doubled the
count was not traced.

Each of the 16 unit proofs took 2 s to 26 s (``lt_tagpipe`` the longest), the
routed netlist was proved equal to the synthesized one with the same 166,551
compare points in 22 s, and ``smoke_read_miss`` passed in 187 cycles and
``rand_shared`` in 25,456 cycles with 5,672 value checks on the routed
netlist, every control output known. ``rand_shared`` took 25,767 cycles with
5,807 checks in the twenty-first attempt, and the two netlists differ in
function only by the RTL change. The whole ``make pnr`` took 2,137 s: 52 s of
synthesis, 1,830 s of flow and 255 s of proofs and gate-level tests, on a
machine shared with top-level simulations at a load of 10 to 30 on eight
cores.

The router's log of the twenty-second attempt also names 422 violations that
it does not count, and ``make pnr-report`` does not read them.
A check of the final layout with the router's own checker found them all on
V4, cut shorts and cut spacing between vias of the VSS grid and the keep-outs
of ``pin_access.tcl``. With the keep-outs removed, as the flow removes them
before it writes the DEF and the GDS, the same check found no violation. The
final database (``6_final.odb``) still holds the keep-outs.

The twenty-first attempt ran ``make pnr`` from scratch, as one run, on the RTL
with the stride prefetcher before that change of the store merge, with the
setting of the twentieth, and every step passed. Synthesis kept 16 units,
``lt_prefetch`` among them, and gave 353,762 cells with 72 RAM macros, 93,519
um2 and a worst setup slack of +226 ps before placement. The die is 523.72 um
by 523.72 um, with 410,613 standard cells at a core utilization of 36.8%.
Every net was routed with no router DRC violation. The worst setup slack is
+584.9 ps at WC and +707.5 ps at BC, and the worst hold slack +35.2 ps at WC
and +11.1 ps at BC, after 5,837 hold buffers inserted after the clock tree and
4,196 after global routing, of which 3,637 stand in the routed layout. Each of
the 16 units of the synthesized netlist was proved equal to its RTL in up to
25 s, the routed netlist was proved equal to the synthesized one (166,551
compare points) in 19 s, and ``smoke_read_miss`` (187 cycles) and
``rand_shared`` (25,767 cycles, 5,807 value checks) passed on the routed
netlist from unknown start values with every control output known. The run
took 3,176 s (247 s of synthesis and 2,717 s of flow), about five times the
twentieth attempt's, because it shared the machine with a clean-clone CI run
and proof runs at a load of 15 to 60. A first run on the RTL with a fill
selection rule at T0 that was later taken out again was stopped during its
flow and gave no figures.

On the RTL with the stash, the layout block passed as follows. The
twentieth attempt ran ``make pnr`` on the RTL frozen for the check from
scratch, as one run, with the hold margin of 10 ps and 50 ps at the macros
and inputs (Hold margin), and every step passed with 9,844 hold buffers
inserted, where the margin of 50 ps everywhere had inserted 68,928 on the
release RTL. The eighteenth and nineteenth attempts passed with the same
setting on earlier states of the stash RTL, with 17,899 and 10,074. The sixteenth and
seventeenth attempts tried that margin from one placement of the release RTL
with the widened FSNP port, at 20 ps and at 10 ps. On the release RTL the
fourteenth attempt ran ``make pnr`` from scratch, as one run, and every
step passed. The setting of that run was first passed by the twelfth attempt,
on the RTL before the last change of the T0 arbiter. The third attempt passed
every step on an earlier state of this revision. The fourth to eighth, on the
RTL with the request payload protected by SECDED, left router DRC violations
at the pins of a shadow-tag macro. The ninth and tenth routed it clean with
V4 kept off the macros' pins and passed the proofs and the gate-level tests,
but missed hold after routing, the ninth by 8.0 ps at BC and the tenth by
0.3 ps at WC, and both took the design of an earlier attempt from the stage
they changed. The eleventh ran the tenth's setting as one ``make pnr`` on the
RTL with the directory recovery and left 97 router DRC violations. The
twelfth moved the shadow-tag macros off the M5 supply stripes and raised the
hold margin to 50 ps, and the thirteenth ran beside it without the move.

.. list-table:: Layout attempts of this revision
   :header-rows: 1
   :widths: 16 44 40

   * - Attempt
     - RTL and flow
     - Result
   * - third
     - shadow tags with SECDED and the data unit's queue in RAM (69
       macros), before the request payload took its check bits, stock power
       grid
     - every step of ``make pnr`` passed (the figures below)
   * - fourth
     - the request payload with SECDED as well (15 payload macros of 648
       bits a slot), before the last bank changes of this revision, stock
       power grid
     - 34 router DRC violations left after the router's last pass (20
       end-of-line keep-out, 6 shorts, 2 end-of-line spacing and 2 metal
       spacing, all on M5, and 4 cut spacing on V4), so the extraction of
       the final report refused the layout and no routed slack was measured
       (``make pnr-flow``)
   * - fifth
     - the RTL of this revision, with a power grid that gave every macro M5
       stripes of its own inside its edges and kept the core stripes off
       them
     - 418 router DRC violations, so the run was stopped, and the grid was
       taken back
   * - sixth
     - the RTL of this revision (71 macros) with the flow of the fourth
       attempt, run again to find where the violations stand
     - 425 router DRC violations when the router stopped because the count
       no longer fell, 420 of them at the pins of one shadow-tag macro
       (``make pnr-flow``)
   * - seventh
     - as the sixth, with a core utilization of 35% where it was 40%, run
       beside the sixth
     - 81 router DRC violations, all at the pins of the same shadow-tag
       macro (``make pnr-flow``)
   * - eighth
     - as the seventh, with the rows cut over the whole 10 um halo of every
       macro (``MACRO_ROWS_HALO_X`` and ``MACRO_ROWS_HALO_Y``), so that no
       cell, supply rail or rail via stands within 10 um of a macro
     - 66 router DRC violations, all at the pins of the same shadow-tag
       macro, so the extraction of the final report refused the layout
       (``make pnr-flow``)
   * - ninth
     - the eighth attempt's layout from global routing on, routed again with
       V4 kept off every signal pin of the macros
       (``syn/layout/pin_access.tcl`` before detailed routing)
     - no router DRC violation, setup met at both corners and hold at WC,
       hold missed at BC by 8.0 ps at 2 endpoints (``make pnr-report``).
       Every unit proved equal to its RTL, the routed netlist proved equal
       to the synthesized one, and both gate-level tests passed
   * - tenth
     - the ninth attempt's placement, with a hold margin of 30 ps where it
       was 10 ps (``HOLD_SLACK_MARGIN``), from the clock tree on, the layout
       configuration of this revision
     - no router DRC violation, setup met at both corners and hold at BC,
       hold missed at WC by 0.3 ps at 1 input (``make pnr-report``). The
       routed netlist proved equal to the synthesized one, and both
       gate-level tests passed
   * - eleventh
     - the tenth attempt's setting, run as one ``make pnr`` on the RTL with
       the directory recovery and the WBB's one-cycle COMP (the error log's
       registered tail came after it)
     - 97 router DRC violations when the router stopped because the count
       rose again (43,096 after its first pass, 20 before its last): 51 on
       V4, 43 on M4, 2 on M5 and 1 on V5, between nets of the utility
       monitor and obstructions at x = 494 um, y = 130 um to 190 um, so the
       extraction of the final report refused the layout and no routed slack
       was measured (``make pnr-flow``)
   * - twelfth
     - the RTL with the error log's registered tail, one ``make pnr`` from
       scratch, with the shadow-tag macros moved at least 1 um off the M5
       stripes and a hold margin of 50 ps
     - every step passed: no router DRC violation, worst hold slack +11.3 ps
       at WC and +21.9 ps at BC, setup met by +583.6 ps and +704.2 ps
       (``make pnr``, 4,183 s)
   * - thirteenth
     - as the twelfth without the move of the macros, run beside it, with the
       pins of four shadow-tag macros 0.258 um from a stripe pair
     - every step passed: no router DRC violation, worst hold slack +39.5 ps
       at WC and +30.8 ps at BC, setup met by +557.1 ps and +694.8 ps
       (``make pnr``, about 4,170 s)
   * - fourteenth
     - the release RTL (the T0 arbiter that takes an eligible urgent request
       first) with the twelfth attempt's setting, one ``make pnr`` from
       scratch
     - every step passed: no router DRC violation, worst hold slack +31.5 ps
       at WC and +19.2 ps at BC, setup met by +605.8 ps and +717.7 ps
       (``make pnr``, 3,355 s). The figures are in the tables below
   * - fifteenth
     - as the fourteenth with a core utilization of 34% (a die of 522.08 um
       by 522.08 um), run beside it as a spare
     - every step passed: no router DRC violation, worst hold slack +56.6 ps
       at WC and +35.6 ps at BC, setup met by +558.4 ps and +689.7 ps
       (``make pnr``, 3,429 s)
   * - sixteenth
     - the release RTL with the widened FSNP port and the internal-fill
       ports, before the stash was handled, placed once for the hold probe,
       from the clock tree on with a hold margin of 20 ps and 50 ps at the macros'
       input pins and the inputs (Hold margin)
     - no router DRC violation, worst hold slack +43.4 ps at WC and +18.1 ps
       at BC, setup met by +595.2 ps and +716.5 ps, 10,968 and 7,008 hold
       buffers inserted, 394,952 standard cells (``make pnr-report``)
   * - seventeenth
     - as the sixteenth, with a hold margin of 10 ps
     - no router DRC violation, worst hold slack +30.2 ps at WC and +10.7 ps
       at BC, setup met by +594.3 ps and +714.8 ps, 8,500 and 7,392 hold
       buffers inserted and 6,181 left in the routed netlist, 392,863
       standard cells (``make pnr-report``)
   * - eighteenth
     - the RTL with the stash, one ``make pnr`` from scratch with the
       seventeenth attempt's setting
     - every step passed: no router DRC violation, worst hold slack +34.0 ps
       at WC and +11.1 ps at BC, setup met by +150.0 ps and +658.4 ps,
       9,902 and 7,997 hold buffers inserted and 6,820 left (``make pnr``,
       1,329 s)
   * - nineteenth
     - the RTL frozen for the release check, with the register block's
       read as an AND-OR of its registers, one ``make pnr`` from scratch
       with the seventeenth attempt's setting
     - every step passed: no router DRC violation, worst hold slack +31.5 ps
       at WC and +11.5 ps at BC, setup met by +631.1 ps and +753.3 ps,
       6,224 and 3,850 hold buffers inserted and 4,274 left (``make pnr``,
       934 s)
   * - twentieth
     - the RTL frozen for the release check after the data unit's queue RAM
       read enable changed, one ``make pnr`` from scratch with the
       seventeenth attempt's setting
     - every step passed: no router DRC violation, worst hold slack +24.2 ps
       at WC and +9.5 ps at BC, setup met by +571.6 ps and +701.4 ps,
       5,177 and 4,667 hold buffers inserted and 4,524 left (``make pnr``,
       656 s). The figures are in the tables below
   * - twenty-first
     - the RTL with the stride prefetcher, one ``make pnr`` from scratch
       with the seventeenth attempt's setting, ``lt_prefetch`` added to the
       units that synthesis keeps and the proofs check
     - every step passed: no router DRC violation, worst hold slack +35.2 ps
       at WC and +11.1 ps at BC, setup met by +584.9 ps and +707.5 ps,
       5,837 and 4,196 hold buffers inserted and 3,637 left (``make pnr``,
       3,176 s on a heavily loaded machine)
   * - twenty-second
     - the RTL of this revision, in which a store no longer merges into an
       MSHR while older requests of its line are parked, one ``make pnr``
       from scratch with the twenty-first attempt's setting
     - every step passed: no router DRC violation, setup and hold met at
       both corners, 6,659 and 7,539 hold buffers inserted and 7,091 left
       (``make pnr``, 2,137 s). The figures are in the tables below

In the sixth and seventh attempts the router's count fell from about 41,000
after the first routing pass to 122 and 27, and rose again to 425 and 81 in
its last pass, where it gave up. The violations lie on M4 along the pin edge
of the first shadow-tag macro of the utility monitor (``u_umon/u_shadow``,
column 0), which the macro placer turned with its pins to the right, facing
the pins of column 1, in both attempts. They are metal spacing, end-of-line
spacing, corner spacing and shorts between the wires to the pins and the
macro's own shapes. The pins of a ``fakeregfile_128x64`` are 0.024 um squares
on M4 at its edge, and its M4 supply rails begin 0.048 um inside the edge. The
wires to the failing pins end 0.04 um to 0.09 um inside the edge, on the rails
or too near them, which is where a via dropped onto the pin from M5 ends on
M4. The only other violations were 2 on M5 at the pin edge of shadow-tag
column 4, beside a pair of M5 supply stripes 0.1 um outside it, and 3 on M2 at
the edges of data macros, all in the sixth attempt. The platform cuts the rows
only 2 um from each macro, and in the seventh attempt 129 cells stood 2 um to
3 um from the pins of column 0, among the supply rails of those rows and their
vias up to the M5 stripes (and about as many at column 1, which was clean).
The violations of the fourth attempt on M5 and V4 could not be placed, because
its report was gone.

The eighth attempt cut the rows out of the whole halo and kept the macro
placement of the seventh, and the router left 66 violations at the same pins
(41,263 after the first pass, 23 at the lowest). Cells, supply rails and their
vias near the pins were therefore not the cause. The ninth attempt took the
eighth attempt's global routing and routed it again with an obstruction on V4
over every signal pin of every macro, 0.1 um wider than the pin on each side
(``syn/layout/pin_access.tcl``, which the flow runs before detailed routing).
The router then has to reach the pins on M4 from the side, and it ended with
no violation (40,936 after the first pass, then 7,290, 1,343, 509, 376, 1 and
0). The flow removes the obstructions before it writes the layout. The rest of
the ninth attempt ran from that routed layout: fill, the final report and the
GDS merge, then ``make pnr-report``, ``make pnr-eq`` and ``make pnr-gate``.

The hold margin of 10 ps left hold misses at 2 endpoints at BC after routing,
the worst -8.0 ps at a write input of a request payload macro
(``fakeregfile_32x46``, whose library asks 50 ps of hold) from a poison
register of ``u_ingress``, where the estimate of global routing had given
every endpoint at least +10.2 ps. The tenth attempt took the ninth's placed
design and ran the clock tree, global routing, detailed routing (with the
obstruction) and the final report again with a hold margin of 30 ps, in 1,002
s. Hold repair inserted 8,784 buffers after the clock tree and 8,166 after
global routing, against 1,236 and 7,570, the router ended with no violation
(40,931, 7,466, 1,345, 511, 386, 0), and every endpoint met hold by at least
30.0 ps on the estimate of global routing. After routing, hold at BC was met
(+7.3 ps) and one input missed it at WC by 0.27 ps (``fab_up_data[247]`` to
``u_fabric``). The minimum delay of that input, 20 ps, counts from the clock
at the reset synchronizer's flops. Setup slack was +570.2 ps at WC and +694.3
ps at BC, the routed netlist (390,638 cells) was proved equal to the
synthesized one in 43 s, and both gate-level tests passed on it. The tenth
attempt wrote no GDS, because its run stopped after the final report.

The obstructions of the eleventh attempt's report are those of
``pin_access.tcl``. The macro placer had put shadow-tag columns 2 and 4 in the
rightmost column of macros, with their pins on their left edge at x =
494.208 um, facing the core, and their right edge 12 um inside the die. The
router dropped V4 onto 18 of their pins through the obstruction, and the M4
ends of those vias made the metal spacing faults and shorts against the
macros' supply rails and their own M4 shapes. The nets are the read and
write addresses of the shadow tags, which reach all five columns, and some of
their write data and write mask bits.
The pins of both macros stood 0.204 um right of a pair of M5 supply stripes
(VSS at 493.692 um to 493.812 um and VDD at 493.884 um to 494.004 um), and
those of the three other columns, which were clean, 0.82 um and 2.18 um from
the nearest stripe. In the sixth attempt 2 violations lay beside such a pair
0.1 um from the pins of column 4. The twelfth attempt therefore moved the
shadow-tag macros off the stripes after macro placement (Floorplan and pin
access) and raised the hold margin to 50 ps, and it passed every step as one
``make pnr`` from scratch. The thirteenth ran beside it without the move and
routed clean as well, with the pins of four shadow-tag macros 0.258 um from a
pair, so these two runs do not show that the move is needed. It is kept
because it costs under 1 um of macro position and removes the one difference
found between the failing and the clean pin columns.

The hold margin of 50 ps made hold repair insert 67,054 buffers after the
clock tree and 1,490 after global routing in the twelfth attempt (69,296 and
4,300 in the thirteenth), against 8,784 and 8,166 with 30 ps in the tenth,
because 52,741 endpoints had less than 50 ps of hold slack once the clock
tree was built. The block grew to 439,195 standard cells with 56,807 um2 of cell
area, and setup slack stayed above +550 ps at WC. The routed hold slack
fell to +11.3 ps at WC in the twelfth attempt, 38.7 ps below the margin. That
endpoint is the fill data register of ``u_fabric`` for ``fab_up_data[121]``,
which is also the worst hold endpoint at BC (+21.9 ps). Its input delay counts
from the clock at the reset synchronizer (530 ps at WC), and the capture
flop's clock arrives on another branch of the tree, so the skew between the
two leaves sets the slack. Every other endpoint met hold at WC by at least
29.5 ps.

The fourteenth attempt ran the twelfth's setting on the release RTL, whose
T0 arbiter takes an eligible urgent request first. The macro placer put the
shadow-tag macros elsewhere than in the twelfth attempt, and the pins of
column 3 stood 0.016 um from a stripe, so the hook moved it by -1.008 um and
column 1 by -0.144 um, and the check after the grid found every shadow-tag
pin column at least 1.008 um from the nearest stripe. The router ended with
no violation (41,431 after its first pass, then 7,784, 1,494, 575, 366 and
0). Hold repair inserted 67,187 buffers after the clock tree and 1,741 after
global routing. The worst hold endpoint at BC is a write data pin of a request
payload macro (+19.2 ps), and at WC a poison register of ``u_ingress``
(+31.5 ps). Every unit proof took 4 s to 37 s, the routed netlist (153,007
compare points) was proved equal to the synthesized one in 56 s, and
``smoke_read_miss`` passed in 187 cycles and ``rand_shared`` in 26,137 cycles
with 5,745 value checks on the routed netlist, every control output known.
The whole ``make pnr`` took 3,355 s on a shared machine, beside another layout
run: 259 s of synthesis, 2,639 s of flow and about 460 s of proofs and
gate-level tests.
The fifteenth attempt ran beside it on a die 7.45 um wider and taller, and
passed every step as well. Its macro placement differed, the hook moved two
shadow-tag macros by +0.096 um, and hold repair inserted 70,431 and 7,355
buffers. It shows that the setting does not depend on one die size. It is not
the release figure, because its utilization is not that of the configuration.

The eighteenth attempt ran the seventeenth's setting as one ``make pnr``
from scratch on the RTL with the stash (the internal fill path of the bank,
the stash registers and counters). Every step passed. The worst setup path at
WC now runs from ``apb_paddr[10]`` through the read multiplexer of the
register block into ``csr_rdata_q[1]`` (+150.0 ps), which the synthesis
estimate gave as -185 ps. The worst hold endpoints are register-to-register
paths of the tag pipeline's snoop data, +11.1 ps at BC and +34.0 ps at WC.
Hold repair inserted 9,902 buffers after the clock tree and 7,997 after
global routing, 6,820 stand in the routed layout, and 6,752 of these lie on
paths from the inputs. The macros' clock pins got their clock 19 ps earlier
than the registers on average at BC and 43 ps earlier at WC. The block has
403,939 standard cells, against 440,054 in the fourteenth attempt, although
synthesis gave 4,638 more cells than on the release RTL. The whole
``make pnr`` took 1,329 s on a machine shared with other jobs (a load of
about 40 on eight cores): 104 s of synthesis, 1,007 s of flow and 218 s of
proofs and gate-level tests. Every unit proof took 1 s to 34 s, and the
routed netlist (155,737 compare points) was proved equal to the synthesized
one in 25 s. ``smoke_read_miss`` passed in 187 cycles and ``rand_shared`` in
25,767 cycles with 5,807 value checks on the routed netlist, every control
output known.

The nineteenth attempt ran the same setting as one ``make pnr`` from
scratch on the RTL frozen for the release check. It differs from the
eighteenth attempt's in the register block, which now reads its registers as
an AND-OR under exclusive selects, and in the tag pipeline's fill and
arbiter timing. Every step passed. The worst setup slack at WC went back to
+631.1 ps, the worst hold slack is +11.5 ps at BC and +31.5 ps at WC, and hold
repair inserted 6,224 buffers after the clock tree and 3,850 after global
routing, of which 4,274 stand in the routed layout among 396,107 standard
cells. The count moved by 7,825 inserted buffers between the two runs.
Their clock trees differ (a skew of 173.5 ps against 120.9 ps in the clock
tree step's report), and what in the RTL changes moved the tree was not
traced. The whole ``make pnr`` took 934 s: 70 s of synthesis, 696 s of
flow and 168 s of proofs and gate-level tests. Every unit proof took 1 s to
18 s, the routed netlist (155,737 compare points) was proved equal to the
synthesized one in 20 s, and ``smoke_read_miss`` (187 cycles) and
``rand_shared`` (25,767 cycles, 5,807 value checks) passed on the routed
netlist with every control output known.

The twentieth attempt was the release check of Release 1.1. It ran the
same setting as one ``make pnr`` from scratch on the RTL frozen after the
data unit's operation queue RAM took its read enable without the T4 push,
the only change of the RTL from the nineteenth attempt's. Every step passed.
The worst hold slack is +9.5 ps at BC and +24.2 ps at WC, both at the
syndrome register of the request buffer's T5 stage
(``u_rbuf.rb_err_syndrome_t5[22]``), so the routed slack of a
register-to-register path fell 0.5 ps below the margin of 10 ps. The worst
setup slack is +571.6 ps at WC, at the output ``fab_snp_ready``. Hold repair
inserted 5,177 buffers after the clock tree and 4,667 after global routing,
4,524 stand in the routed layout, and the block has 384,828 standard cells,
where the margin of 50 ps everywhere had inserted 68,928 buffers and left
440,054 standard cells on the release RTL (fourteenth attempt). A first run
on that commit stopped in global routing, because the disk had filled up and
the route guides could not be written (ODB-0307), and it was run again from
scratch. The run that passed took 656 s on a lightly loaded machine: 45 s of
synthesis, 490 s of flow and 121 s of proofs and gate-level tests. Every unit
proof took up to 12 s, the routed netlist (155,737 compare points) was proved
equal to the synthesized one in 15 s, and ``smoke_read_miss`` (187 cycles)
and ``rand_shared`` (25,767 cycles, 5,807 value checks) passed on the routed
netlist with every control output known.

The table of the release check below gives the twenty-second attempt's
figures beside those of the twentieth (Release 1.1), the fourteenth, on the
release RTL, and the third. The rest of this section describes the third
attempt, which ran on the RTL with the shadow tags of the utility monitors
protected by SECDED (five ``fakeregfile_128x64`` macros of 304 bits a row,
where there were four of 208 bits) and with the data unit's operation queue in
15 ``fakeregfile_32x46`` macros, so the block now has 69 macros where it had
53. It is also the first attempt that lays out the netlist with its units kept
as modules.

The layout configuration (``syn/layout``), the SDC and the settings of the
macro placer are as in the second attempt, so no change of the flow was made
for the 3 router DRC violations of that attempt. They did not recur on the new macros and
their new placement, and the router ended its optimization passes with no
violation (40,835 after the first routing pass, then 8,417, 1,648, 778, 531,
7, 3 and 0). Because the macros, the netlist and the placement all changed
at once, this run does not tell which of them removed the violations. The timing
moved little. Setup slack grew at both corners (+584.3 ps at WC against
+491.1 ps), and the hold slack fell to +18.2 ps at WC and
+5.8 ps at BC (from +22.9 ps and +12.1 ps). Every figure is positive.

The run was made on a machine that other jobs shared heavily (a load of
about 35 on eight cores), so its times are upper bounds. Synthesis (``make
pnr-syn``) took 283 s and the flow (``make pnr-flow``) 2,956 s, against 230 s
and 951 s in the second attempt on a lighter load. The steps ran as ``make
pnr-syn``, ``make pnr-flow``, ``make pnr-report``, ``make pnr-eq-units``,
``make pnr-eq-routed`` and ``make pnr-gate`` on one revision of the scripts,
the unit proofs partly beside the flow and the last two steps side by side.
Run one after the other, as ``make pnr`` runs them, they add up to about 65
minutes of wall time: 283 s of synthesis, 2,956 s of flow, 407 s of unit
proofs, 87 s of gate-to-gate proof and 160 s of gate-level tests. The
summary of ``make pnr-syn`` first stopped at the hierarchy lines of the
synthesis log, which it now reads, and was run again on the same log.

.. list-table:: Release check of the layout block
   :header-rows: 1
   :widths: 24 16 16 16 14 14

   * - Figure
     - Twenty-second attempt
     - Twentieth attempt
     - Fourteenth attempt
     - Third attempt
     - Make target
   * - cells after synthesis, of them RAM macros
     - 353,083, 72
     - 337,471, 71
     - 332,973, 71
     - 327,029, 69
     - ``make pnr-syn``
   * - area after synthesis
     - 93,459 um2
     - 90,906 um2
     - 90,243 um2
     - 88,955 um2
     - ``make pnr-syn``
   * - worst setup slack at WC, synthesis estimate before placement
     - +194 ps, no failing endpoint
     - +159 ps, no failing endpoint
     - +204 ps, no failing endpoint
     - +337 ps, no failing endpoint
     - ``make pnr-syn``
   * - die
     - 523.55 um by 523.55 um
     - 516.49 um by 516.49 um
     - 514.63 um by 514.63 um
     - 478.05 um by 478.05 um
     - ``make pnr-report``
   * - standard cells, macros, fill, decap and tap cells
     - 410,950, 72, 571,623
     - 384,828, 71, 537,184
     - 440,054, 71, 539,786
     - 370,739, 69, 689,371
     - ``make pnr-report``
   * - area of standard cells and of macros
     - 55,633 um2 and 43,837 um2
     - 52,295 um2 and 43,603 um2
     - 56,834 um2 and 43,603 um2
     - 50,280 um2 and 43,398 um2
     - ``make pnr-report``
   * - utilization of the core
     - 36.9%
     - 36.5%
     - 38.5%
     - 41.7%
     - ``make pnr-report``
   * - hold buffers inserted after the clock tree and after global routing
     - 6,659 and 7,539
     - 5,177 and 4,667
     - 67,187 and 1,741
     - 1,498 and 6,804
     - ``make pnr-flow`` (repair logs)
   * - hold buffers left in the routed layout
     - 7,091
     - 4,524
     - not counted
     - not counted
     - ``make pnr-report``
   * - router DRC violations after detailed routing
     - 0
     - 0
     - 0
     - 0
     - ``make pnr-report``
   * - signal nets, unrouted nets
     - 420,101, none unrouted
     - 393,328, none unrouted
     - 448,540, none unrouted
     - 379,143, none unrouted
     - ``make pnr-report``
   * - worst setup slack at WC, total negative slack
     - +560.8 ps, 0 ps
     - +571.6 ps, 0 ps
     - +605.8 ps, 0 ps
     - +584.3 ps, 0 ps
     - ``make pnr-report``
   * - worst hold slack at WC, total negative slack
     - +36.3 ps, 0 ps
     - +24.2 ps, 0 ps
     - +31.5 ps, 0 ps
     - +18.2 ps, 0 ps
     - ``make pnr-report``
   * - worst setup slack at BC, total negative slack
     - +694.5 ps, 0 ps
     - +701.4 ps, 0 ps
     - +717.7 ps, 0 ps
     - +708.5 ps, 0 ps
     - ``make pnr-report``
   * - worst hold slack at BC, total negative slack
     - +12.4 ps, 0 ps
     - +9.5 ps, 0 ps
     - +19.2 ps, 0 ps
     - +5.8 ps, 0 ps
     - ``make pnr-report``
   * - units of the synthesized netlist proved equal to their RTL
     - 16 of 16
     - 15 of 15
     - 15 of 15
     - 15 of 15
     - ``make pnr-eq-units``
   * - routed netlist proved equal to the synthesized netlist
     - yes, 166,551 compare points in 22 s
     - yes, 155,737 compare points in 15 s
     - yes, 153,007 compare points in 56 s
     - yes, 148,909 compare points in 85 s
     - ``make pnr-eq-routed``
   * - top-level tests passed on the routed netlist from X
     - 2 of 2, every control output known
     - 2 of 2, every control output known
     - 2 of 2, every control output known
     - 2 of 2, every control output known
     - ``make pnr-gate``
   * - run time of ``make pnr``
     - 2,137 s
     - 656 s
     - 3,355 s
     - about 65 minutes, steps run apart
     - ``make pnr``

The routed slack and the routing check are read on the extracted parasitics
by the final report of the flow.

.. list-table:: Run time of each stage
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Stage
     - Twenty-second attempt
     - Peak memory
     - Twentieth attempt
     - Peak memory
     - Fourteenth attempt
     - Peak memory
   * - netlist read-in (``1_synth``)
     - 2 s
     - 0.7 GB
     - 1 s
     - 0.7 GB
     - 7 s
     - 0.6 GB
   * - floorplan (``2_1_floorplan``)
     - 13 s
     - 1.9 GB
     - 14 s
     - 1.8 GB
     - 86 s
     - 1.8 GB
   * - macro placement (``2_2_floorplan_macro``)
     - 7 s
     - 1.4 GB
     - 11 s
     - 1.4 GB
     - 43 s
     - 1.3 GB
   * - tap cells (``2_3_floorplan_tapcell``)
     - 1 s
     - 0.6 GB
     - 1 s
     - 0.6 GB
     - 4 s
     - 0.6 GB
   * - power grid (``2_4_floorplan_pdn``)
     - 3 s
     - 0.6 GB
     - 2 s
     - 0.6 GB
     - 16 s
     - 0.8 GB
   * - global placement without pins (``3_1_place_gp_skip_io``)
     - 7 s
     - 0.8 GB
     - 8 s
     - 0.7 GB
     - 33 s
     - 0.7 GB
   * - pin placement (``3_2_place_iop``)
     - 2 s
     - 0.7 GB
     - 2 s
     - 0.6 GB
     - 6 s
     - 0.6 GB
   * - global placement (``3_3_place_gp``)
     - 83 s
     - 3.4 GB
     - 71 s
     - 3.2 GB
     - 455 s
     - 3.2 GB
   * - repair of the placed design (``3_4_place_resized``)
     - 36 s
     - 2.4 GB
     - 20 s
     - 2.3 GB
     - 103 s
     - 2.2 GB
   * - detailed placement (``3_5_place_dp``)
     - 44 s
     - 2.5 GB
     - 34 s
     - 2.4 GB
     - 168 s
     - 2.4 GB
   * - clock tree and timing repair (``4_1_cts``)
     - 252 s
     - 4.2 GB
     - 64 s
     - 4.2 GB
     - 445 s
     - 4.0 GB
   * - global routing and timing repair (``5_1_grt``)
     - 223 s
     - 4.4 GB
     - 58 s
     - 4.2 GB
     - 323 s
     - 4.4 GB
   * - detailed routing (``5_2_route``)
     - 581 s
     - 6.4 GB
     - 93 s
     - 6.0 GB
     - 414 s
     - 6.1 GB
   * - fill cells (``5_3_fillcell``)
     - 15 s
     - 2.3 GB
     - 3 s
     - 2.2 GB
     - 15 s
     - 2.3 GB
   * - fill check (``6_1_fill``)
     - 9 s
     - 2.6 GB
     - 3 s
     - 2.4 GB
     - 11 s
     - 2.5 GB
   * - final report (``6_report``)
     - 222 s
     - 4.2 GB
     - 29 s
     - 4.0 GB
     - 218 s
     - 4.2 GB
   * - GDS merge (``6_1_merge``)
     - 246 s
     - 2.7 GB
     - 43 s
     - 2.6 GB
     - 141 s
     - 2.7 GB

The stage times are printed by ``make pnr-report``.

In the second attempt, the 3 violations lay in one spot of 0.05 um by 0.1 um
on M4, at an input pin on the left edge of a shadow-tag macro of the
utility monitor, where the wire to the pin came too close to a VSS supply
wire and to the macro's own shapes. In the first attempt, 797 of the 806
violations lay in one area of about 40 um by 80 um, where the four
shadow-tag macros stood with gaps of about 2 um, and hold repair inserted
about 107,000 buffers under a hold uncertainty of 50 ps. The second attempt
changed the macro halo to 10 um on every side (``MACRO_PLACE_HALO``, with the
full halo asked of the macro placer as ``tools/README.rst`` says), the hold
uncertainty to 10 ps, and moved the bank's request data into 13
``fakeregfile_32x46`` macros.

Every unit of the synthesized netlist was proved equal to its RTL on the
first attempt, each within its budget of 1,800 s. The units hold 327,016 of
the 327,029 cells, and the top level keeps the other 13 (the reset
synchronizer among them), which every job proves as well. The times are the
wall times of the equivalence checker on a shared machine, without the
writing of each job's reference. The whole step took 407 s.

.. list-table:: Unit proofs of the synthesized netlist (``make pnr-eq-units``)
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells
     - Proof time
   * - ``lt_ingress``
     - 19,047
     - 17 s
   * - ``lt_egress``
     - 24,700
     - 23 s
   * - ``lt_fabric``
     - 33,628
     - 17 s
   * - ``lt_umon``
     - 13,235
     - 10 s
   * - ``lt_part``
     - 7,770
     - 16 s
   * - ``lt_ras``
     - 1,909
     - 5 s
   * - ``lt_maint``
     - 1,886
     - 3 s
   * - ``lt_csr``
     - 1,889
     - 4 s
   * - ``lt_csr_counters``
     - 2,897
     - 4 s
   * - ``lt_tagpipe``
     - 52,215
     - 29 s
   * - ``lt_dir``
     - 23,116
     - 27 s
   * - ``lt_mshr``
     - 74,600
     - 59 s
   * - ``lt_data``
     - 23,031
     - 18 s
   * - ``lt_evict``
     - 36,078
     - 29 s
   * - ``lt_bank_err``
     - 11,015
     - 15 s

The gate-to-gate proof (``make pnr-eq-routed``) compared 148,909 points
(1,665 outputs, 10,358 macro pins and the register inputs) with none open
and no difference. The routed netlist holds 61,513 registers against 61,743
in the synthesized one, because the flow removes 1,879 cells whose outputs
drive nothing when it reads the netlist, and the proof shows that nothing at
an output or a macro pin depends on them. On the routed netlist
``smoke_read_miss`` passed in 187 cycles and ``rand_shared`` in 25,477 cycles
with 5,742 value checks, every control output known from the second reset
edge on (``make pnr-gate``).

Known limits
------------

- The move of the shadow-tag macros off the M5 stripes is not shown to be
  needed. It follows the geometry of the eleventh attempt's violations, but
  the thirteenth attempt routed clean without it.
- The inputs keep a hold margin of 50 ps during repair, because the hold
  slack of an input path carries the skew between the reset synchronizer's
  clock leaf, from which the input delays count, and the capture register's
  leaf, and the estimate of global routing does not foretell it. In the
  seventeenth, eighteenth and twenty-second attempts nearly all hold buffers
  left in the layout stood on these paths.
- The margin of 10 ps for register-to-register paths leaves little room. The
  worst routed hold slack of the release check is +12.4 ps at BC, at a
  register-to-register path of the tag pipeline, 2.4 ps above the margin, and
  on Release 1.1 it fell 0.5 ps below the margin. A path that loses more than
  the margin after routing would fail the check, and the margin would then
  have to be raised for it.
- ``make pnr-report`` reads only the violations that the router counts, and
  the router leaves out those between cells, supplies, fill and blockages.
  No step of ``make pnr`` fails on such a violation, and those of the release
  check were looked up by hand (Results).
- The macros get their clock early only because the clock tree step weighs
  the raised hold margin at their clock pins. No constraint asks for it, so
  a change of the tree's builder can take it away, and the macros' input
  pins would then need hold buffers again.
- The obstruction on V4 over the macros' pins is a workaround for the
  shadow-tag macro, whose M4 supply rails begin 0.024 um past the inner edge
  of its pins. It stops every via onto every macro pin, not only there.
- The proofs drop the equivalence checker's pulse rule, so glitches
  on the clock and the clears are not looked for. ``tools/README.rst`` gives
  the reason.
- The gate-level tests run at zero delay, so they check the routed netlist's
  logic and its start from X, not its timing.
- The only DRC check of the layout is the router's. The platform has no
  sign-off DRC deck, and neither LVS nor an analysis of the power grid's
  voltage drop has been run.
- The fake macros have one timing view. The flow reads it at both corners and
  warns that the library was read before, so the macro pins are timed with the
  same arcs at WC and BC.
- The layout covers one bank. The full-size design is synthesized and timed
  by ``make synth`` without placement, so wires between the four banks and the
  cluster units are not measured.
