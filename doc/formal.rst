Formal verification
===================

The proofs run ``lt_l2`` at the proof configuration against an abstract L1
per core and an abstract home node, and check coherence, inclusion, exactly
one response per request, progress and allocation inside the way mask. They
are bounded model checks (BMC) with SymbiYosys. The same properties run as
concurrent SVA in the top-level testbench, from the checker ``lt_coh_chk``.

Running the proofs
------------------

``make formal`` runs ``bash dv/formal/run_formal.sh`` at the full depths of
``dv/formal/lt_coh.sby``. ``make formal-ci`` runs the same tasks and covers
at the shorter depths that CI can afford, and is the formal step of CI. The
script checks that the tools are on the path and that the harness uses the
parameters of ``rtl/lt_l2_proof.f``, stages a copy of the sources in the
build folder, simulates the harness from reset to each start state (see
`Start states`_), runs the tasks of the table in `Runs`_, and prints one line
per property and per cover as each task ends. It exits non-zero when a
property fails that is not a known issue (see `Known failures`_), when a
cover task does not reach one of its covers within its depth, when the
``r3_copy`` task does not fail, when a run errors or times out, or when a
tool is missing. A time-out or an unreached cover is never a pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Meaning
   * - ``FORMAL_BUILD``
     - build folder, ``build/formal`` (``build/formal-ci`` for
       ``make formal-ci``) in the repository by default. The sby work
       folders, logs and failing traces (``engine_0/trace*.vcd``) are placed
       there, and so are the start states as witnesses (``start_*.yw``) and
       VCD files of their simulation (``start_*.vcd``)
   * - ``FORMAL_TIMEOUT``
     - wall-clock limit of each run in seconds, 1500 by default
   * - ``FORMAL_JOBS``
     - number of prover runs at once, 1 to 3, 3 by default. Each run uses one
       core

Every function of the RTL is declared ``automatic``, because Yosys refuses a
static function that is called from two always blocks.

Harness
-------

The top of the harness is ``lt_fv_top`` in ``dv/formal``. It holds the design,
two abstract L1s (``lt_fv_l1``), the abstract home node (``lt_fv_home``), an
APB writer for the partition registers, and the properties.

.. list-table:: Proof configuration
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Note
   * - ``NUM_CORES``
     - 2
     -
   * - ``NUM_BANKS``
     - 1
     -
   * - ``SETS_PER_BANK``
     - 4
     -
   * - ``NUM_WAYS``
     - 4
     -
   * - ``MSHRS_PER_BANK``
     - 2
     -
   * - ``PA_WIDTH``
     - 16
     - line addresses of 10 bits
   * - line addresses
     - 0x000, 0x004, 0x008, 0x001
     - three lines of set 0 and one of set 1
   * - transaction IDs per core
     - 0 to 3
     -

Reset is asserted in the first cycle and never again. In that cycle the
prover also picks the partition set-up. Either no register is written, or
``CTRL.PART_EN`` is set and one ``PART_OVERRIDE`` is written with ``EN`` and a
mask of the prover's choice, after which the cores start. The ``alloc`` task
writes no register and cuts the partition state instead (see below).

Every data, byte-mask and poison input is constant (data and poison zero,
byte masks all ones), because no property reads data. The memories and the
registers without reset start at zero, so the data array holds valid
codewords. Undriven nets of the RTL are tied to zero.

Abstract L1
~~~~~~~~~~~

Each L1 keeps its MESI state per line, its outstanding requests by
transaction ID, and the probes it has still to answer. Each cycle it can do
what the duties of the L1s in the interface specification allow:

* send RD_SHARED or RD_UNIQUE from I, UPGRADE from S, WRITE_BACK from M (two
  back-to-back beats, the line goes to I at once), EVICT from S or E, and up
  to three WRITE_PARTIALs to a line it holds in I, with at most one request
  per line otherwise (a read can follow a WRITE_BACK or EVICT);
* drop an S or E line silently, or store into an E line (E to M), on a line
  with no request outstanding;
* hold ``core_rsp_ready`` and ``core_prb_ready`` low, for at most 2 cycles;
* answer each probe within 3 cycles, in any order across lines, with the
  state before the probe (M with two data beats). The first probe after a
  WRITE_BACK and before its ack is answered M, a later one I, and an
  invalidate during an UPGRADE is answered S.

Responses install in S or E on the second data beat. An ack of an UPGRADE
turns S into E. A response and a probe in one cycle are taken in that order.

Abstract home node
~~~~~~~~~~~~~~~~~~

The home node keeps its view of this L2 per line (I, S or E) and serializes
each line. It follows the duties of the home node, with these choices:

* It accepts a FREQ request only when no transaction of that line is open
  and the fabric transaction ID is free, and then within 2 cycles.
* It sends each fill beat within 3 cycles of the previous step, beats of two
  fills in any interleaving. READ_UNIQUE is answered DATA_E, READ_SHARED with
  DATA_S or DATA_E at the prover's choice.
* It sends the COMP of a write within 3 cycles of the second data beat.
* It holds ``fab_srsp_ready`` and ``fab_dn_ready`` low for at most 2 cycles.
* It snoops a line, with SNP_SHARED or SNP_INV, whenever it lists this L2 as
  a holder, no transaction of the line is open, and the line is not the
  address of a read waiting on FREQ. This last rule keeps the home node from
  starving the L2. A WRITE_BACK waiting on FREQ can meet a snoop of its line,
  as it can when the snoop crosses it on the fabric. The home node then
  takes the WRITE_BACK only after the snoop answer, and drops its data when
  the answer has left the L2 as no holder (home-node duty 4).
* It raises ``fab_coh_ack`` within 3 cycles of ``fab_coh_req``.

Its view of the L2 becomes the fill's state on the first fill beat, the
answer's state on a snoop answer, and I when the last data beat of a
WRITE_BACK from the owner arrives.

Cut partition state
~~~~~~~~~~~~~~~~~~~

The ``alloc`` task makes the partition ID of every request and the effective
way masks free. Its script in ``lt_coh.sby`` applies the Yosys ``cutpoint``
command to two registers of the elaborated design: the ``CORE_PART``
register of each core in lt_csr (``csr_core_part_q``) and the effective mask
register of lt_part (``part_eff_mask_q``). The registers are removed and their outputs take a new
value of the prover's choice in every cycle, so lt_ingress captures a free
partition ID with each request and the bank reads a free mask for each
partition in every cycle. One assumption remains: a partition ID is below
``NUM_CORES``, because lt_csr ignores a larger ``CORE_PART`` write. A mask can
take any value, an empty one included.

The cut is made at the top level rather than in a harness of one bank. The
bank's other inputs (requests from lt_ingress, probe acks, fills, snoops and
the passes of lt_maint and lt_ras) then come from the product's own units and
from the same abstract L1s and home node as in the other tasks. A bank harness
would need a second model of every one of those interfaces, and an error in
that model could hide a fault or report a false one.

``bk_way_enable`` is not cut. No run writes ``WAY_ENABLE`` or injects an
error, so every way stays enabled and the bank's mask is the cut mask itself.
The fallbacks of the specification (an override that leaves no enabled way,
or a computed mask that has lost every way) are applied inside lt_part, which
the cut removes. At the bank's inputs they show only as masks that are never
empty. The free masks include empty ones, with which a miss parks and
allocates nothing.

Stray transfers
~~~~~~~~~~~~~~~

With the harness parameter ``STRAY`` set, the prover can put a transfer of
its own on a core's PACK channel in any cycle from step ``STRAY_FROM`` (0 by
default), in place of the model's transfer when there is one, and likewise a
fill beat or a COMP on FDAT_UP. A stray PACK carries any ID,
state and beat, a stray fill beat any fabric transaction ID and beat, and a
stray COMP any fabric transaction ID. The models still count a replaced
transfer as made. Mixed with the legal traffic of the models, this gives
every protocol error of the error table in the interface specification
(no entry, early, repeated, wrong core and beats out of order) and also
stray transfers that match an open transaction. Only ``p_bank_prot_quiet`` is
checked in this environment.

Start states
~~~~~~~~~~~~

A check from reset is slow past about 30 cycles, and in the harness the first
L1 line in E or M appears at step 35, after the connect sequence, the
partition set-up and a first miss. A bounded check from reset to depth 28
therefore sees no owned line, no eviction of a valid line and no wait long
enough for a progress bound. The ``state_*`` tasks start instead from states
in which the L1s hold lines, a victim sits in the WBB, a snoop is open or
requests have waited long.

Each start state is made by simulating the harness itself. The script
``dv/formal/lt_fv_stim.py`` draws every free input of ``lt_fv_top`` for each
cycle from a seeded random generator, with a chance per input bit that the
options of the state set, and writes the inputs as a Yosys witness. Yosys
elaborates the harness as the proofs do, replays the witness from reset with
``sim -r``, and writes the final state back as the initial value of every
register and memory bit (``sim -w``). The task reads that design and starts
the check from the state. The L1 and home node models apply the same rules to
the drawn inputs as to the prover's choices, so every start state is
reachable in the harness. A check of depth *D* from a start state covers
every trace that passes through that state, for *D* cycles after it. It
covers no other trace that reaches the same total depth from reset, so the
results are bounded checks from these states and not from reset.

The states are listed in ``dv/formal/lt_fv_states.txt``, and the script
prints the content of each before the tasks start. The override is written at
reset, with ``PART_EN`` set, for the partition given. A mask window above
zero means that ``p_way_mask`` checks no allocation for that many more
cycles.

.. list-table:: Start states
   :header-rows: 1
   :widths: 8 18 74

   * - State
     - Stimulus
     - Content
   * - ``a``
     - seed 13, 96 cycles, override mask 0011
     - L1 0 holds line 1 in E and line 3 in S, with two requests open (ages 43
       and 3). L1 1 holds line 3 in S, with three requests open (ages 14, 41
       and 82). The home node lists the L2 as E on all four lines. No snoop is
       open and the WBB is empty. 6 cycles without a finished request, mask
       window 0, override on partition 1
   * - ``b``
     - seed 33, 44 cycles, override mask 0001, snoops and stores more often
     - Both L1s hold nothing and have seven requests open (ages 7 to 33). The
       home node lists the L2 as E on lines 1 and 3. No snoop is open and the
       WBB is empty. 32 cycles without a finished request, mask window 30,
       override on partition 1
   * - ``c``
     - seed 25, 84 cycles, as ``b`` with snoops less often
     - L1 0 holds nothing and has two requests open (ages 65 and 20). L1 1
       holds line 0 in M and has three requests open (ages 46, 59 and 57).
       The home node lists the L2 as E on lines 0 and 3. Snoops are open on
       line 0 (age 4) and line 3 (age 21). The WBB is empty. 7 cycles
       without a finished request, mask window 0, override on partition 1
   * - ``d``
     - seed 32, 44 cycles, as ``b``
     - L1 0 holds nothing and has three requests open (ages 29, 24 and 19).
       L1 1 holds line 0 in E and has one request open (age 28). The home
       node lists the L2 as E on lines 0 and 3. No snoop is open. WBB entry 0
       holds line 0 as a victim whose L1 copy is being invalidated. 2 cycles
       without a finished request, mask window 30, override on partition 1
   * - ``f``
     - seed 42, 60 cycles, ``FREE_PART`` harness, no register writes
     - L1 0 holds line 3 in E and has three requests open (ages 3, 42 and
       47). L1 1 holds nothing and has four requests open (ages 12, 47, 6 and
       40). The home node lists the L2 as E on lines 0, 1 and 3, so two of
       the three lines of set 0 are valid and line 2 must miss. No snoop is
       open and the WBB is empty. 7 cycles without a finished request

Properties
----------

Every property is a clocked ``assert property`` of one expression, as the
prover takes it. The expression is computed in the harness from the tracking
state. The allocation properties read the MSHR allocation of a miss at T4
(``tp_mshr_alloc_t4`` with kind ``MSHR_MISS``, ``tp_mshr_alloc_way_t4``,
``tp_mshr_alloc_core_t4`` and ``tp_mshr_alloc_txn_t4`` of ``lt_bank``) by
hierarchical reference. Every miss that allocates a way passes there: a
RD_SHARED, RD_UNIQUE or WRITE_PARTIAL that misses, one that replays after it
parked, and the replay that refetches a clean line after a data DBE (which no
proof reaches, because data is constant). ``p_alloc_mask`` also reads the two
cut registers, and ``p_bank_prot_quiet`` reads the banks' protocol error
reports (``bk_prot_err`` of ``lt_l2``) the same way. Every other property
observes only the ports.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Property
     - Meaning
     - SVA twin
   * - ``p_single_writer``
     - for every line, at most one L1 holds it in E or M, and then no other
       L1 holds it
     - ``a_single_writer``
   * - ``p_home_view``
     - an L1 holds a line in E or M only while the home node lists this L2
       as E, and in S only while it lists this L2 at all. A snoop answered
       without probing a holder, or a WRITE_BACK that leaves an L1 copy,
       fails here
     - ``a_home_view``
   * - ``p_inclusion``
     - the L2 never reads a line from the fabric (READ_SHARED) that an L1
       still holds, nor READ_UNIQUE a line that an L1 holds in E or M. This
       is the observable form of "every L1 line is present in the L2"
     - ``a_inclusion``
   * - ``p_one_response``
     - every data beat and ack answers an outstanding request that has been
       accepted, of a kind that takes that answer, with beats in order and
       no other data beat between them. A second response finds the ID idle
     - ``a_one_response``
   * - ``p_upgrade_ack``
     - an UPGRADE is acked without data only while the L1 still holds S
     - ``a_upgrade_ack``
   * - ``p_probe_legal``
     - a probe names a line of the harness, and at most one probe per core
       and line is outstanding
     - ``a_probe_legal``
   * - ``p_progress``
     - while any accepted request is open, some request gets its last
       response transfer at least every 48 cycles. A deadlock fails it 48
       cycles after the last response. With a prompt home node the first
       miss after reset takes 32 cycles, so the bound has room for one miss
       behind another
     - ``a_progress``, at the bound of the specification
   * - ``p_txn_bound``
     - every accepted request gets its last response transfer within 96
       cycles. The bound covers a request queued behind the other seven
       requests of the two cores on two MSHRs
     - ``a_progress``, at the bound of the specification
   * - ``p_snoop_progress``
     - every snoop is answered, data included, within 24 cycles of its
       valid
     - ``a_snoop_progress``, at the bound of the specification
   * - ``p_way_mask``
     - every miss allocates a way of the requester's effective way mask, as
       computed from the registers written (the override, or all four ways
       when the override is clear or zero). The specification lets a mask
       change take 64 cycles, during which the old mask (all four ways) is
       allowed too, so allocations within 64 cycles of a register write are
       not checked
     - ``a_way_mask``
   * - ``p_alloc_mask``
     - ``alloc`` task only. A miss allocation of way *w* by core *c* with
       transaction ID *t* must find bit *w* set in the cut ``part_eff_mask``
       of partition *p* in the cycle before the allocation, which is the
       request's T3, where the bank chooses the victim. *p* is the cut
       ``CORE_PART`` value of core *c* in the cycle the core port accepted
       the request (the first beat of a WRITE_BACK), kept by the harness per
       core and ID and not taken from the bank. A bank that used a later or
       earlier mask, the mask of another partition, or a partition ID other
       than the one captured at acceptance can fail it
     - ``a_alloc_mask``
   * - ``p_fabric_legal``
     - COMP_ACK, snoop answers and FDAT_DN beats match an open transaction,
       and the L2 reads only lines of the harness
     - in part, ``a_snoop_answer_open``, ``a_write_data_after_req`` and ``a_dn_beats`` of ``lt_fabric_chk``
   * - ``p_snoop_answer``
     - SNP_INV is never answered S
     - ``a_snoop_answer``
   * - ``p_connect``
     - FREQ, FSRSP and FDAT_DN are valid only while the port is connected
     - ``a_connect``
   * - ``p_fill_ready``
     - ``fab_up_ready`` is high whenever the port is connected
     - ``a_fill_ready``
   * - ``p_config_write``
     - the register writes of the harness get no PSLVERR
     - none
   * - ``p_bank_prot_quiet``
     - no bank reports a protocol error. The fabric unit and the ingress
       must drop every stray fill beat, COMP and probe ack before it reaches
       a bank, and pass on only what the bank also expects. While this
       holds, the register block's OR of the bank reports is always zero
     - ``a_bank_prot_quiet`` of ``lt_l2_chk``

Runs
----

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Task
     - Environment
     - Purpose
   * - ``bmc``
     - both cores, every choice above, snoops and the partition set-up
     - every property
   * - ``progress``
     - core 0 reads alone, every ready high and every fill and COMP as early
       as allowed, no snoops (``DIRECTED``)
     - a depth past the 48-cycle bound of ``p_progress``. Only
       ``p_progress`` and ``p_txn_bound`` are checked in this environment
   * - ``r3_copy``
     - as ``progress``, on a copy of the RTL without the response-slot fix of
       review R3
     - ``p_progress`` must fail
   * - ``stray``
     - as ``bmc``, with stray transfers (``STRAY``)
     - ``p_bank_prot_quiet`` only
   * - ``stray_evict``
     - as ``progress``, but core 0 reads line 0 and then line 1 with
       RD_UNIQUE and stores into line 0 once it holds it, and partition 0
       has way 0 alone (``DIRTY_EVICT``). In a simulation of the harness
       without strays, before the COMP change, line 0 is evicted with a probe
       at step 46 and written back with a FREQ at step 54, data beat 1 at step
       57 and a COMP at step 59. Stray transfers can
       come from step 40 (``STRAY_FROM``)
     - ``p_bank_prot_quiet`` while a probe, a WRITE_BACK and a second read
       are open, which the ``stray`` task cannot reach

   * - ``alloc``
     - as ``bmc``, with no register writes, and the partition IDs and
       effective masks cut to free values (``FREE_PART``)
     - ``p_alloc_mask`` only
   * - ``state_a`` to ``state_d``
     - as ``bmc``, from the start states ``a`` to ``d``
     - every property but ``p_alloc_mask``, over owned and shared lines,
       evictions, snoop races and long waits
   * - ``state_alloc``
     - as ``alloc``, from start state ``f``, with the effective masks cut
       and the partition IDs of the registers
     - ``p_alloc_mask`` over misses that evict a valid line
   * - ``state_a_cover`` to ``state_d_cover``, ``state_alloc_cover``
     - as the proof task of the same state
     - the covers of the table below, each of which must be reached

Covers
------

Each cover shows that a case a property exists to catch is reached within
the depth of the check. The cover tasks start from the same states as the
proof tasks, and every proof task goes deeper than the last cover step of
its state, so the property is checked over the case and past it.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Cover
     - Case
     - Properties it concerns
   * - ``c_owned``
     - an L1 holds a line in E or M
     - ``p_single_writer``, ``p_home_view``, ``p_inclusion``
   * - ``c_owned_read_by_other``
     - a RD_SHARED is accepted for a line that the other L1 holds in E or M
     - ``p_single_writer``, ``p_home_view``, ``p_inclusion``
   * - ``c_owned_written_by_other``
     - a RD_UNIQUE or WRITE_PARTIAL is accepted for a line that the other L1
       holds in E or M
     - ``p_single_writer``, ``p_home_view``, ``p_inclusion``
   * - ``c_shared_by_two``
     - both L1s hold one line in S
     - ``p_single_writer``, ``p_upgrade_ack``
   * - ``c_upgrade_of_shared``
     - an UPGRADE is accepted while both L1s hold the line in S
     - ``p_upgrade_ack``, ``p_single_writer``
   * - ``c_snoop_on_victim``
     - a snoop is accepted for a line whose victim is in the WBB
     - ``p_snoop_answer``, ``p_home_view``, ``p_snoop_progress``
   * - ``c_snoop_on_write_back``
     - a snoop is accepted for a line whose WRITE_BACK has left the WBB and
       waits on FREQ or in the fabric unit
     - ``p_snoop_answer``, ``p_fabric_legal``, ``p_snoop_progress``
   * - ``c_write_back``
     - the home node accepts a WRITE_BACK
     - ``p_fabric_legal``, ``p_home_view``
   * - ``c_back_invalidate``
     - an invalidate probe of a WBB victim reaches an L1 that holds the line
     - ``p_inclusion``, ``p_probe_legal``, ``p_home_view``
   * - ``c_masked_alloc``
     - a miss allocates while the override restricts its partition
     - ``p_way_mask``
   * - ``c_victim_masked_alloc``
     - a miss evicts a valid line while the override restricts its
       partition, after the mask window has closed
     - ``p_way_mask``
   * - ``c_snoop_answered``
     - a snoop is answered
     - ``p_snoop_answer``, ``p_snoop_progress``
   * - ``c_txn_wait``
     - an open request reaches age ``TXN_BOUND`` - 1 (95)
     - ``p_txn_bound``
   * - ``c_progress_wait``
     - ``PROGRESS_WAIT`` (36) cycles pass without a finished request while
       requests are open. State ``b`` starts at 32 such cycles, so the count
       can reach the bound of 48 at step 16, within the depth of ``state_b``
     - ``p_progress``
   * - ``c_snoop_wait``
     - an open snoop reaches age ``SNOOP_BOUND`` - 1 (23)
     - ``p_snoop_progress``

   * - ``c_free_victim_alloc``
     - in the environment of ``alloc``, a miss evicts a valid line
     - ``p_alloc_mask``
   * - ``c_free_masked_alloc``
     - in the environment of ``alloc``, a miss of partition 1 allocates
       while its mask restricts the ways and differs from partition 0's mask
     - ``p_alloc_mask``

The tasks ``stray_cover`` and ``stray_evict_cover``
look, in the ``stray`` and ``stray_evict`` environments, for a stray fill
beat, COMP and PACK that the cluster units pass on to the bank
(``c_stray_fill_passed``, ``c_stray_comp_passed`` and
``c_stray_pack_passed``). ``alloc_cover`` runs the covers in the environment
of ``alloc``, where ``c_free_masked_alloc`` shows that a miss of partition 1
can allocate while its mask restricts the ways and differs from partition
0's mask. Of the cover tasks only ``state_a_cover`` to ``state_d_cover``
are part of ``make formal``. You run another with ``sby -f -d`` and a work
folder in the build folder, from ``dv/formal``.

The ``r3_copy`` task edits three lines of the staged copy
(``dv/formal/r3_unfix.py``): a parked request keeps its response slot, and a
woken request neither needs nor takes one. This is the design before the fix
of review R3, which the task must catch.

Results
-------

The table gives the results of one run of ``make formal`` with
``FORMAL_JOBS=1`` and ``FORMAL_TIMEOUT=1500``, so the four tasks ran one after
another on one thread each, with a limit of 1,500 seconds per task. The run
took 39 min 40 s and ended in PASS. Every result is a bounded model check, with
no unbounded proof. That run had no ``stray`` or ``stray_evict`` task, because they
came from another branch afterwards. Their results are given further down,
from runs without the ``alloc`` task.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Property
     - Result
     - Task, depth, solver and run time
   * - ``p_single_writer``, ``p_home_view``, ``p_inclusion``,
       ``p_one_response``, ``p_upgrade_ack``, ``p_probe_legal``,
       ``p_fabric_legal``, ``p_snoop_answer``, ``p_connect``,
       ``p_fill_ready``, ``p_config_write``
     - bounded to depth 28
     - ``bmc``, Bitwuzla, 6 min 12 s for every property together
   * - ``p_way_mask``
     - bounded to depth 28, vacuously
     - ``bmc``. Every allocation within 28 cycles falls in the 64 cycles
       after the set-up writes, where the old mask (every way) is allowed
   * - ``p_progress``, ``p_txn_bound``, ``p_snoop_progress``
     - bounded to depth 28, vacuously
     - ``bmc``. None of the three counters can reach its bound within 28
       cycles
   * - ``p_progress``
     - bounded to depth 59
     - ``progress``, Yices, 14 min 33 s. The depth covers a deadlock that
       starts by step 10
   * - ``p_txn_bound``
     - bounded to depth 59, vacuously
     - ``progress``. The 96-cycle bound is out of reach at this depth
   * - ``p_progress`` on the copy without the R3 fix
     - failed at step 57, as required
     - ``r3_copy`` at depth 58, Yices, 6 min 11 s. In the trace core 0
       sends four reads to four lines, two of them go to the fabric and
       their fills arrive, and no response is sent. The two parked reads
       hold both response slots, which is the fault of review R3
   * - ``p_alloc_mask``
     - bounded to depth 31
     - ``alloc`` at depth 31, Bitwuzla, 12 min 43 s. The depth was chosen
       before this run, as the deepest that finished within 20 minutes in an
       earlier run to depth 40, which checked steps 0 to 30 in 17 min 32 s
       and was stopped in step 31 at 20 minutes. Because this run was
       faster, depth 32 or 33 may also finish within 20 minutes, which was
       not tried

In the ``alloc`` environment the first miss allocates at step 16, so depth 31
checks the allocations of steps 16 to 30, with partition IDs and masks
changing in every cycle. A run of the ``alloc_cover`` task by hand to depth
31 (Bitwuzla, 8 min 35 s) reached ``c_free_masked_alloc`` at step 16, so an
allocation under a restricting mask that differs between the partitions is
checked. It did not reach ``c_free_victim_alloc`` (a miss whose victim holds
a valid line), nor ``c_owned``, ``c_shared_by_two``, ``c_snoop_answered``
and ``c_write_back``. Within depth 31 no line is installed yet, so the
property covers the masked choice among invalid and MSHR-locked ways, and
not the tree-PLRU choice among valid lines. A second run of ``alloc_cover``
by hand, to depth 44 with a 40-minute limit, reached ``c_owned`` at step 35
(the first L1 line in E) and found no miss that evicts a valid line up to
step 34. It was stopped at the limit in step 35. The top-level tests check
the tree-PLRU choice with ``a_alloc_mask``.

The ``make formal`` run above staged the RTL before a later change to the
data unit, the WBB and the fabric unit (the list of logged clean lines with
a double-bit error, and the COMP that waits for the write's last data beat).
On the RTL with that change, the ``alloc`` task was run again by hand and
``p_alloc_mask`` held to depth 31 (Bitwuzla, 10 min 24 s). So was ``bmc``, whose properties held to depth 28 (Bitwuzla, 5 min 3 s). ``r3_unfix.py``
still edits its three places in that RTL. After the merge of the stray tasks into the harness, a
last run of ``alloc`` by hand was stopped at a 14-minute limit in step 30,
with steps 0 to 29 checked and no failure. ``progress`` and ``r3_copy`` were
not run again on it.

The run staged the harness before it took the partition of a WRITE_PARTIAL
to the upper half. The abstract L1 sends every WRITE_PARTIAL as beat 0, so
the change does not alter what the ``alloc`` task checks.

Earlier runs found one fault, since fixed: ``fab_up_ready`` followed the
port's connection two cycles late, which failed ``p_fill_ready`` at step 11.
A separate run of the ``cover`` task, before the pipeline timing changes,
reached ``c_masked_alloc`` at step 19. The other covers of that task were
not run to their end.

A later run of ``run_formal.sh`` on two threads, with the stray tasks added,
on the design just before the COMP change below, took about 20 minutes and ended in PASS: every
property of ``bmc`` held to depth 28 (5 min 47 s), ``p_progress`` and
``p_txn_bound`` held to depth 59 in ``progress`` (13 min 44 s, Yices), the
copy without the R3 fix failed ``p_progress`` at step 57 as required, and
``p_bank_prot_quiet`` held to depth 28 in ``stray`` (5 min 42 s) and to depth
62 in ``stray_evict`` (4 min 57 s). These are still bounded results.

The two stray tasks came after the first run. They were first run on their
own, each with sby on one thread, and the ``bmc`` task was rerun beside them
with the stray wiring in place and ``STRAY`` off, where every property,
``p_bank_prot_quiet`` included, held to depth 28 (Bitwuzla, 4 min 44 s).
After the change that opens a write's COMP match only once its data beat 1
has left, the two stray tasks were run again on the present design, and the
last row of each pair below is that run.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Property
     - Result
     - Task, depth, solver and run time
   * - ``p_bank_prot_quiet``
     - bounded to depth 28
     - ``stray``, Bitwuzla, 8 min 25 s, before the COMP change
   * - ``p_bank_prot_quiet``
     - bounded to depth 28
     - ``stray``, Bitwuzla, 3 min 10 s
   * - ``p_bank_prot_quiet``
     - bounded to depth 62
     - ``stray_evict``, Yices, 9 min 50 s, before the COMP change
   * - ``p_bank_prot_quiet``
     - bounded to depth 62
     - ``stray_evict``, Yices, 3 min 51 s

A run of ``stray_evict_cover`` on the present design reached a stray fill
beat and a stray probe ack that the cluster units pass on to the bank at
step 48, and a stray COMP that the fabric unit passes on at step 58, the
cycle after the WRITE_BACK's data beat 1, all within the depth of
``stray_evict``. It was stopped after that, because its remaining covers
(a line shared by both cores, a snoop answer) cannot be reached with core 0
alone and no snoops. A run of ``stray_cover`` reached a passed stray fill
beat at step 20 and was stopped before its other covers.

To show that the property sees a bank report on each path, three copies of
the design before the COMP change were edited for this check only, each with one cluster filter
removed. With the fabric unit passing on every fill beat, ``stray`` fails at
step 13. With it passing on every COMP, ``stray_evict`` fails at step 42, and
with the ingress passing on every one-transfer probe ack, at step 43.

Known failures
--------------

``p_txn_bound`` (96 cycles) and ``p_snoop_progress`` (24 cycles) fail with
both cores, snoops and the stalls that the models allow. A simulation of the
harness from reset with seed 1 and the default chances of
``lt_fv_stim.py`` (200 cycles, without an override) holds a snoop of line 0
open for 34 cycles, past its bound from step 101, and a request open for 138
cycles, past its bound from step 134, although some request finishes at
least every 30 cycles. The
``state_*`` tasks then find both failures as bounded counterexamples, in the
steps given in `Results`_. Neither count comes near the bounds of the
specification (2,000 cycles per request and 500 per snoop), which the
testbench's checker uses. The harness bounds were set for the directed
environment of ``progress``, where they hold, and are kept as they are. The
two failures are known issues of the present design or of those bounds, and
``run_formal.sh`` lists them, so they are reported as known and do not fail
``make formal``. Every other failure does.

What is left out
----------------

* Unbounded proofs. abc pdr and k-induction were not run on this harness,
  because the design at the proof configuration has about 16,000 word-level
  cells and BMC alone slows past depth 30 from reset and past depth 18 from a
  start state. Every result here is bounded.
* Traces that do not pass through a start state. From reset, every property
  is bounded to the depth of ``bmc``, which ends before the first owned line.
  Owned lines, evictions of valid lines, snoop races and long waits are
  checked only after the five simulated prefixes, to the depth of their
  tasks.
* An unbounded proof of ``p_bank_prot_quiet``. With every choice free it is
  bounded to the depth of ``stray``, which is before the first probe or
  WRITE_BACK, and on the one scripted eviction of ``stray_evict`` to depth 62.
* Data values, SECDED errors and poison. Data is constant, so neither the
  value a read returns nor any error path is covered, and neither is the
  recovery hold or the refetch list of the bank. The testbench and the
  reference model cover them.
* Mid-run reset, maintenance operations, the scrubber, way disable, the
  utility monitors and the epoch allocation. ``bk_way_enable`` stays all ones
  in every task.
* More than one bank, and more than four lines or four transaction IDs per
  core.
* Register writes while the cores run, and the way lt_part derives the masks
  from the registers (overrides, fallbacks, epochs and the 64-cycle update).
  ``p_way_mask`` is vacuous within the ``bmc`` depth, because every
  allocation from reset falls in the 64 cycles after the set-up writes. It is
  checked from states ``a`` and ``c``, whose mask window has closed. The
  ``alloc`` and ``state_alloc`` tasks cover mask and partition changes under
  traffic at the bank. lt_part is covered by the unit testbench of the
  utility monitors and the epoch allocation, and by the ``part_*`` top-level
  tests.
* In ``state_alloc`` the partition ID of each core is its register value
  (core 0 in partition 0, core 1 in partition 1), because the elaborated
  design of a run without register writes holds the ``CORE_PART`` registers
  as constants. Only the masks are cut there. Free partition IDs are checked
  from reset by ``alloc``.
* A home node that accepts a FREQ request for a busy line and queues it.

SVA checker
-----------

``rtl/chk/lt_coh_chk.sv`` holds the same properties as concurrent SVA
(``a_single_writer``, ``a_home_view``, ``a_inclusion``, ``a_one_response``,
``a_upgrade_ack``, ``a_probe_legal``, ``a_progress``, ``a_snoop_progress``,
``a_snoop_answer``, ``a_way_mask``, ``a_alloc_mask``, ``a_connect`` and
``a_fill_ready``). ``a_alloc_mask`` is ``p_alloc_mask`` on every bank: it
keeps the ``CORE_PART`` output of the register block at each request's
acceptance and checks each miss allocation against ``part_eff_mask`` of the
cycle before it. ``a_way_mask`` checks against the masks computed from the
register writes, with the enabled ways standing for a computed mask, so it
is weaker than ``a_alloc_mask`` once epochs have run. With ``a_alloc_mask``
in place, every ``part_*``, ``maint_way_disable``, ``maint_reconfig_traffic``
and ``review_r7_*`` entry of the test list passed, and so did
``err_accept_random``, ``err_dbe_dirty_poison``, ``reset_mid_traffic`` and
``maint_flush_partition`` on one configuration each. On a copy of the RTL
whose victim choice ignores the mask, ``part_override`` failed on it. The
checker is
bound to ``lt_l2`` and listed in ``rtl/lt_chk.f`` for the top-level tests. It
has no abstract models of its own. It infers each L1's state from the core
port and the home node's view from the fabric port, at every address, so it
works with any testbench that follows the duties of the L1s and the home
node. A silent drop is not visible at the port, so the checker may still list
a dropped line until the next probe of it, which the L2 must send. A
downgrade probe therefore leaves the line S only provisionally: when the ack
reports a prior state of I and no request or grant of that core and line came
in between, the checker sets the line to I.

``p_bank_prot_quiet`` runs as ``a_bank_prot_quiet`` in the top-level checker
``lt_l2_chk``, which reads the banks' reports inside ``lt_l2``.

.. list-table:: Checker parameters
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``PROGRESS_BOUND``
     - 2000
     - cycles from acceptance to the last response transfer, not counting
       cycles in which the core holds ``core_rsp_ready`` low while the L2
       offers it a response
   * - ``SNOOP_BOUND``
     - 500
     - cycles from a snoop's acceptance to its answer
   * - ``MASK_SETTLE``
     - 64
     - cycles after a register write during which allocations are not
       checked against the mask, because an allocation past its mask lookup
       can still use the old mask
