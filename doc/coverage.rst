Coverage
========

Line and branch coverage is measured on the shipped RTL, that is every file
under ``rtl/`` except the bound checkers (``rtl/chk/``) and the simulation
models of the RAM macros (``rtl/macros/``). Verilator builds the unit
testbenches and the top-level testbench with ``--coverage-line`` and
``--coverage-user``, every run writes its own data file, and the files are
merged into one figure. The same runs collect the testbench's covergroups,
which are checked against the test plan's list of cover points.

Running it
----------

``make coverage`` runs ``bash dv/coverage/run_coverage.sh``. The script

#. builds and runs the six unit testbenches through ``dv/unit/run_units.sh``,
#. builds and runs the tests of ``dv/coverage/coverage.list`` through
   ``dv/run_tests.sh``, one configuration at a time,
#. merges the data files with ``verilator_coverage --write`` and writes the
   merged data as lcov with ``--write-info``, and
#. runs ``dv/coverage/coverage_report.py``, which prints the figures per unit
   and in total and checks the targets and the cover points.

Its results are placed in ``build/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``data/*.dat``
     - the data of each run, named after its configuration, test and seed
   * - ``merged.dat``, ``merged.info``
     - the merged data, and the same as lcov for a viewer such as genhtml
   * - ``uncovered.txt``
     - every uncovered line and branch of the RTL, per unit, with its
       source text
   * - ``units.log``, ``top.log``
     - the logs of the two test runners

The first 28 tests of the list, all of the small configuration, were chosen with
``verilator_coverage --rank`` from every test of the top-level list that runs
in the small configuration, together with the tests of the maintenance,
partitioning and error groups that the top-level list runs only in the default
configuration, which pass in the small configuration too. Each test of the
list adds points that the unit testbenches and the tests ranked before it
leave. One configuration keeps the time of the step down, because Verilator
translates and compiles the whole testbench once per configuration. Six tests
of the race group in the small configuration follow the ranked 28, because
they reach snoop, directory-error, reset and maintenance bins of the cover
points. The list also holds the timed cover-point tests, the stash variant
``err_accept_multi_stash`` and the fill and stash tests that reach the bins
of internal fills and stashing, which were added by bin and not ranked, so it
holds 67 tests, all in the small configuration.

Both runners take the variables they take elsewhere. ``LT_JOBS`` sets the
number of tests run at once and the build threads, and ``LT_COVERAGE_LIST``
names another test list. ``LT_VERILATOR_ARGS`` and ``LT_COVERAGE_DIR`` are set
by the script: the first adds the coverage options and
``dv/coverage/coverage.vlt``, which leaves the testbench and the checkers
uninstrumented, and the second makes every Verilator run write its data file
there (``+verilator+coverage+file+``).

The check fails when either figure is below its target, when a listed cover
point has no hit or is not in the data, when the data or the lcov file is
missing or empty, when a line of either cannot be parsed, when an exclusion no
longer matches its source line, when an RTL module with procedural code has no
coverage records, and when a test of either runner fails.

How the figures are computed
----------------------------

Verilator's line coverage places one point on every block of statements
(``block``) and one on every arm of a decision: both arms of an ``if``
(``if``, ``else``, and ``elsif`` for an arm that is itself an ``if``), every
case item (``case``) and both arms of the conditional operator (``cond_then``,
``cond_else``). The arms of a plain ``if`` have the point type ``branch``, the
others the type ``line``. Each point carries the lines that its statements
span. A continuous assignment without a conditional operator has no point, so
a purely structural module (``lt_l2``, ``lt_data_enc``) has no records.

``verilator_coverage --write-info`` turns the points into two lcov records.
``DA`` is written for every source line that some point spans, with the
largest count among those points. ``BRDA`` is written for every point that
shares its line with another point, and for no other point. ``BRDA`` therefore
counts lines that hold several points, not decisions: it leaves out an arm
that is alone on its line, and counts block points that share a line with an
arm. The figures are defined as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - Definition
   * - Lines
     - the ``DA`` records of the RTL files in ``merged.info``. A line is hit
       when its count is above zero
   * - Branches
     - the points of ``merged.dat`` that are one arm of a decision (type
       ``branch``, or type ``line`` with the comment ``if``, ``else``,
       ``elsif`` or ``case``). Points of different instances and
       configurations are merged by file, line, column and arm, and an arm is
       hit when the sum of its counts is above zero

The ``BRF`` and ``BRH`` totals of ``merged.info`` are not used. The targets
are 90% of lines and 90% of branches over the whole RTL. Each figure is also
printed per unit, where a unit is a group of files:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Files
   * - ``lt_tagpipe``
     - ``lt_tagpipe.v`` and ``lt_tp_*.v``
   * - ``lt_dir``, ``lt_mshr``, ``lt_data``, ``lt_bank``, ``lt_part``,
       ``lt_ras``, ``lt_maint``, ``lt_csr``
     - the files whose names begin with the unit name
   * - ``common``
     - ``rtl/common/`` and ``rtl/include/``
   * - other units
     - the file of the same name

Exclusions
----------

Every exclusion is one line of ``dv/coverage/exclusions.list``, with the file
and line range, a piece of text that must still be found on the first line of
the range, and the reason. An entry removes every line and branch point of its
range from both figures. The check fails on an entry whose text is no longer
on its line or whose range holds no coverage record, so an entry cannot
drift to other code when the file changes.

Cover points
------------

The test plan lists the covergroup bins that must be hit in
``dv/coverage/cover_points.list``, one per line as
``<covergroup type>::<coverpoint or cross>::<bin>`` followed by a short
description. Verilator records every bin of a covergroup as a point of type
``covergroup``, whatever the instance:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Key
     - Value
   * - ``page``
     - ``v_covergroup/`` and the covergroup type
   * - ``h``
     - ``<covergroup type>.<coverpoint or cross>.<bin>``
   * - ``bin``
     - the bin name. A bin array ``b[]`` gives ``b[0]``, ``b[1]`` and so on,
       an automatic bin is ``auto_<n>``, and a cross bin is the names of its
       coverpoint bins joined by ``_x_`` (``hit_x_core0``)

A listed bin ``group::point::bin`` is the point with the page
``v_covergroup/group`` and the hierarchy ``group.point.bin``. Its counts are
summed over every run, and the check fails when the bin is not in the data or
its sum is zero, unless the bin is named in
``dv/coverage/cover_points_known.list`` with what it needs. Such a known miss
is reported and not counted, the way the test runner treats a known failure,
and each one stands in the known issues of the README. The check also fails
on a known miss that is not a listed bin, and reports one that is hit now so
that it can be taken off.

Results
-------

The figures below come from the ``make coverage`` step of one clean-clone
run of ``bash .ci/run`` on the RTL of this revision: the six unit testbenches
and the 72 tests of ``dv/coverage/coverage.list`` in the small configuration,
every one of them passing, merged from 78 data files.

.. list-table:: Coverage per unit (``make coverage``)
   :header-rows: 1
   :widths: 28 24 24

   * - Unit
     - Lines
     - Branches
   * - ``lt_ingress``
     - 130/130 (100%)
     - 47/47 (100%)
   * - ``lt_egress``
     - 189/189 (100%)
     - 83/83 (100%)
   * - ``lt_tagpipe``
     - 1575/1583 (99.5%)
     - 489/496 (98.6%)
   * - ``lt_dir``
     - 108/108 (100%)
     - 47/47 (100%)
   * - ``lt_mshr``
     - 325/325 (100%)
     - 129/129 (100%)
   * - ``lt_replay``
     - 136/136 (100%)
     - 61/61 (100%)
   * - ``lt_data``
     - 169/169 (100%)
     - 116/116 (100%)
   * - ``lt_evict``
     - 44/44 (100%)
     - 15/15 (100%)
   * - ``lt_plru``
     - 52/52 (100%)
     - 24/24 (100%)
   * - ``lt_wbb``
     - 140/140 (100%)
     - 70/72 (97.2%)
   * - ``lt_bank``
     - 250/250 (100%)
     - 94/96 (97.9%)
   * - ``lt_fabric``
     - 192/193 (99.5%)
     - 81/83 (97.6%)
   * - ``lt_snoop_tracker``
     - 241/242 (99.6%)
     - 92/93 (98.9%)
   * - ``lt_umon``
     - 126/126 (100%)
     - 59/60 (98.3%)
   * - ``lt_prefetch``
     - 263/263 (100%)
     - 86/86 (100%)
   * - ``lt_part``
     - 351/351 (100%)
     - 132/134 (98.5%)
   * - ``lt_ras``
     - 145/145 (100%)
     - 71/74 (95.9%)
   * - ``lt_maint``
     - 168/168 (100%)
     - 70/70 (100%)
   * - ``lt_csr``
     - 432/432 (100%)
     - 103/103 (100%)
   * - common
     - 57/57 (100%)
     - 35/36 (97.2%)
   * - ``lt_l2``
     - no points
     - no points
   * - Total (target 90% and 90%)
     - 5093/5103 (99.8%)
     - 1904/1925 (98.9%)

The seven entries of the exclusions file remove 29 lines and 10 branch
points: the constant functions of the SECDED include file, which the encoder
and the decoder share, and of the parameter include file, the saturation of
the 32-bit event counters, now one function for the partition, stash and
prefetch counters, and the saturation of ``MAINT_STATUS.WRITEBACKS``. Of the
319 listed cover points, 318 were hit in that run. The one known miss is
``cg_pref_outcome::cp_outcome::dropped_queue``, a prefetch dropped in the fill
queue, because the prefetcher never pushes into an occupied entry and an age
drop needs T0 held by higher ranks for 256 cycles while a prefetch waits,
which only ``fill_age_drop`` arranges, for stashes. Against Release 1.1, 13
bins of the prefetcher and the 2 bins of ``cg_store_merge`` were added.
Against Release 1.0, the five bins of a SNP_SHARED on a line that this L2
holds in S have left the list, and the
Test plan gives the reason under Bins left out. The document Coverage holes,
beside the list files, describes behaviour that an earlier, shorter list did
not reach.

The one-bank branches of the bank hash are not reached, because the list has
no one-bank configuration. In that run, on eight cores shared only with the
other steps of the run, the testbench with coverage translated in 835 s and
compiled in 292 s, and ``make coverage`` took 1,726 s in all. Alone on the
machine the translation took 94 s to 136 s in earlier runs.
