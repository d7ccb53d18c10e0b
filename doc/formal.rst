Formal verification
===================

The proofs run ``lt_l2`` at the proof configuration against an abstract L1
per core and an abstract home node, and check coherence, inclusion, exactly
one response per request, progress and allocation inside the way mask, with
stashes and the internal fills that they push among the home node's choices. They
are bounded model checks (BMC) with SymbiYosys, some from reset and some
from states that a simulation of the harness reached, where the L1s hold
lines, victims wait in the WBB and snoops meet them. The same properties run
as concurrent SVA in the top-level testbench, mostly from the checker
``lt_coh_chk``.

Running the proofs
------------------

``make formal`` runs ``bash dv/formal/run_formal.sh`` at the full depths of
``dv/formal/lt_coh.sby``. ``make formal-ci`` runs the same tasks and covers
at the shorter depths that CI can afford, and is the formal step of CI. Four
tasks run only in ``make formal``: ``r3_copy`` and ``stray_evict``, which
need about 60 steps from reset, and ``state_alloc`` and
``state_alloc_cover``. The script checks that the tools are on the path and
that the harness's default parameters are those of ``rtl/lt_l2_proof.f``,
stages a copy
of the sources in the build folder, finds each start state by simulating the
harness from reset (see `Start states`_), runs the tasks of the table in
`Runs`_, and prints one line per property and per cover as each task ends. It exits non-zero when a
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
   * - ``FORMAL_TASKS``
     - the tasks to run, separated by spaces, all by default. Every task
       left out is reported as not run and fails the run, so a partial run is
       never a pass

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
     - 3 in the tasks of state ``j``, a parameter of the harness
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
prover also picks the partition set-up and the stash enables. Either no
partition register is written, or ``CTRL.PART_EN`` is set and one
``PART_OVERRIDE`` is written with ``EN`` and a mask of the prover's choice.
Then ``STASH_CTRL`` is written with the enables of the two partitions when
either is set, after which the cores start. A trace that writes nothing
starts its cores one cycle after reset, as before the stash, and each write
adds two cycles. The ``alloc`` task writes no partition register and cuts the
partition state instead (see below), and the directed tasks write no
register.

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
* It snoops a line whenever no transaction of the line is open and the line
  is not the address of a read waiting on FREQ, with SNP_SHARED while it
  lists this L2 as owner and SNP_INV while it lists this L2 as a holder
  (home-node duties 9 and 10). A WRITE_BACK waiting on FREQ can meet a snoop
  of its line, as it can when the snoop crosses it on the fabric. The home
  node then takes the WRITE_BACK only after the snoop answer, and drops its
  data when the answer has left the L2 as no holder (home-node duty 4).
* It raises ``fab_coh_ack`` within 3 cycles of ``fab_coh_req``.
* It sends SNP_STASH, when it sends no other snoop, for a line that it does
  not list this L2 as holding, under the same conditions as a snoop (no
  transaction of the line open, no read of it waiting on FREQ), with a
  partition ID of 0 to 7 of the prover's choice (home-node duty 11). IDs 2 to
  7 name partitions that the proof configuration lacks. The I/O write before
  the stash carries no data that a property reads, and its SNP_INV is the
  ordinary snoop choice above. The answer of a stash must be I without data
  and leaves the view as it was.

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

A state is not given as a seed and a step count, because the state that a
fixed prefix reaches moves with every change of the RTL. Instead each state
of ``dv/formal/lt_fv_states.txt`` names the covers that its cover task must
reach (``--find``) and a window (``--within``). The script simulates the
first seed for the steps given, reads the expression behind each listed
cover (the harness signal ``cov_NAME`` of cover ``c_NAME``) at every step,
and takes the first prefix after which every listed cover holds within the
window. Of the prefixes that start within one window of that one, it takes
the prefix whose last cover comes soonest. When a seed has no such prefix,
the next seed is tried, and the script fails when none of the seeds given
(``--seeds``) has one. Because the simulation itself continues from the state
through every listed cover, the prover can follow it to each of them. In the
runs of this revision it reached a cover that depends on the inputs of a step
two steps later than the simulation shows it after the prefix, so every
window is at least three steps shorter than the CI depth of the cover task of its
state. The script prints the seed and prefix taken, the step of each cover
after it, and the content of each state before the tasks start.

The options set the chance of a one per input bit (``--set``), fix an input
for every step (``--fix``), or allow ones only in some bits of an input
(``--mask``, which state ``a`` uses to keep both L1s to RD_SHARED and
UPGRADE). ``--lead`` keeps every cover at least that many steps after the
state, which gives the prover room for choices of its own before it.
The override is written at reset, with ``PART_EN`` set, for the partition
given. A mask window above zero means that ``p_way_mask`` checks no
allocation for that many more cycles. State ``f`` is still one fixed prefix,
because its covers need the cut masks of ``state_alloc``, which the
simulation does not have.

.. list-table:: Start states on this revision's RTL
   :header-rows: 1
   :widths: 8 30 62

   * - State
     - Stimulus and search
     - Content
   * - ``a``
     - override mask 0011, each L1 sends only RD_SHARED and UPGRADE, snoops
       at 0.15, stashes enabled and drawn at the default chance. Both L1s in
       S on one line, an UPGRADE of it and a snoop answer within 12 steps.
       Found with seed 13, prefix of 154 steps
     - Both L1s hold line 2 in S. L1 0 has three requests open (ages 42 to
       99) and L1 1 three (ages 67 to 133). The home node lists the L2 as S
       on line 1 and E on lines 2 and 3. A snoop is open on line 2 (age
       41). The WBB is empty. 23 cycles without a finished request, mask
       window 0, override on partition 1
   * - ``b``
     - override mask 0001, snoops at 0.05, silent drops and stores more
       often, stashes enabled and drawn at the default chance. A WRITE_BACK
       that the home node stalls on FREQ while it may still snoop the line,
       within 9 steps. Found with seed 33, prefix of 62 steps
     - Both L1s hold nothing. L1 0 has two requests open (ages 3 and 24) and
       L1 1 four (ages 19 to 47). The home node lists the L2 as E on lines 0,
       2 and 3. No snoop is open. WBB entry 0 holds line 0, whose WRITE_BACK
       goes to FREQ in the next step. 11 cycles without a finished request,
       mask window 13, override on partition 1
   * - ``c``
     - override mask 0001, snoops at 0.15, few silent drops, stores often,
       stashes enabled but none drawn. A masked miss that evicts a valid
       line, a back-invalidation and 36 cycles without a finished request
       within 7 steps. Found with seed 26, prefix of 211 steps
     - L1 0 holds line 2 in E with three requests open (ages 13, 54 and
       66). L1 1 holds nothing and has four requests open (ages 17 to 128).
       The home node lists the L2 as E on lines 1 to 3. No snoop is open and
       the WBB is empty. 35 cycles without a finished request, mask window
       0, override on partition 0
   * - ``d``
     - override mask 0001, snoops at 0.35, silent drops and stores more
       often, stashes disabled and none drawn. An owned line and a RD_SHARED
       of it by the other L1 within 9 steps. Found with seed 32, prefix of
       52 steps
     - L1 0 holds line 3 in M with two requests open (ages 26 and 31). L1 1
       holds nothing and has one request open (age 35). The home node lists
       the L2 as E on lines 0, 2 and 3. No snoop is open. WBB entry 0 holds
       line 0 as a victim whose L1 copies are being invalidated. 5 cycles
       without a finished request, mask window 23, override on partition 1
   * - ``e``
     - as ``c``, with stashes disabled. A request at least 95 cycles old and
       a snoop at least 80 cycles old within 12 steps. Found with seed 29,
       prefix of 300 steps
     - L1 0 holds line 1 in S with four requests open (ages 25 to 76). L1 1
       holds line 1 in S with two requests open (ages 29 and 94). The home
       node lists the L2 as S on lines 0 to 2 and E on line 3. Snoops are
       open on lines 0 (age 45), 1 (age 4) and 2 (age 84). The WBB is
       empty. 7 cycles without a finished request, mask window 0, override
       on partition 1
   * - ``g``
     - override mask 0001, snoops and silent drops at 0.1, stores often,
       stashes enabled and drawn at the default chance. An owned line and a
       RD_UNIQUE or WRITE_PARTIAL of it by the other L1 within 9 steps.
       Found with seed 33, prefix of 124 steps
     - L1 0 holds line 1 in E with three requests open (ages 8 to 65). L1 1
       holds line 0 in E with two requests open (ages 36 and 81). The home
       node lists the L2 as E on lines 0, 1 and 3. A snoop is open on line 1
       (age 13). The WBB is empty. 10 cycles without a finished request,
       mask window 0, override on partition 1
   * - ``h``
     - stashes at 0.5 of partitions 0 and 1 only, both enabled, snoops at
       0.02, requests at 0.08. A stash answer, a fill allocation and a fill
       dropped at T4 within 9 steps. Found with seed 40, prefix of 26 steps
     - Both L1s hold nothing, and each has one request open (ages 1 and 4).
       The home node lists the L2 as holding no line. Snoops (stashes) are
       open on lines 0 and 1. The WBB is empty. 3 cycles without a finished
       request, mask window 49, override on partition 0 with mask 1101
   * - ``j``
     - harness with 3 MSHRs per bank, stashes at 0.5 of partitions 0 and 1
       only, both enabled, snoops at 0.02, requests at 0.15, each L1 sends
       only RD_SHARED, RD_UNIQUE, EVICT and WRITE_PARTIAL. A stash answer and
       a fill allocation within 9 steps. Found with seed 40, prefix of 25
       steps
     - Both L1s hold nothing, and each has one request open (ages 5 and 3).
       The home node lists the L2 as holding no line. A stash is open on
       line 1 (age 3). The WBB is empty. 4 cycles without a finished request,
       mask window 50, override on partition 0 with mask 1101
   * - ``k``
     - as ``c`` with stashes drawn at the default chance. An urgent request
       taken and a snoop lookup passed by a completion pass within 9 steps.
       Found with seed 1, prefix of 316 steps
     - L1 0 holds nothing and has one request open (age 1). L1 1 holds line
       3 in S with four requests open (ages 44 to 107). The home node lists
       the L2 as E on lines 1 and 2 and S on line 3. A snoop is open on line
       2 (age 9). The WBB is empty. 1 cycle without a finished request, mask
       window 0, override on partition 1
   * - ``f``
     - seed 60, prefix of 101 steps, ``FREE_PART`` harness, no partition
       register writes, stashes enabled and drawn at the default chance,
       snoops more often and more silent drops
     - L1 0 holds line 1 in E and line 3 in S with three requests open (ages
       7 to 36). L1 1 holds nothing and has four requests open (ages 14 to
       66). The home node lists the L2 as S on line 0 and E on lines 1 and
       3. Snoops are open on lines 0 (age 32) and 1 (age 8). The WBB is
       empty. 8 cycles without a finished request
   * - ``i``
     - ``FREE_PART`` harness, options of ``h``. A stash answer and a fill
       allocation within 9 steps. Found with seed 40, prefix of 25 steps
     - Both L1s hold nothing. L1 1 has one request open (age 3). The home
       node lists the L2 as holding no line. A stash is open on line 1 (age
       3). The WBB is empty. 2 cycles without a finished request, no
       partition register written

The stash choice changed the stimulus of every state, because the search
draws every free input of the harness. States ``a``, ``b``, ``g`` and ``f``
were searched again with stashes drawn and are new. States ``d`` and ``e``
keep the stash inputs at zero, which leaves their stimulus as it was before
the stash, and the search found the same states as before. State ``c`` keeps
the stashes at zero but enables them, and its search also found the state it
found before. With stashes drawn, the searches of ``c``, ``d`` and ``e``
found no state within their eight seeds, because their covers came too
rarely.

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
proof reaches, because data is constant). A fill's allocation passes there
too, with ``tp_mshr_alloc_opcode_t4`` of ``OP_FILL``, no requester, and its
named partition in ``tp_mshr_alloc_part_t4``. ``p_alloc_mask`` also reads the
two cut registers, and ``p_bank_prot_quiet`` reads the banks' protocol error
reports (``bk_prot_err`` of ``lt_l2``) the same way. The fill properties read
the fill pushes of the snoop tracker (``fab_ifill_valid``, ``fab_ifill_part``
and ``fab_ifill_addr`` of ``lt_l2``), the outcome report of each fill pass
(``bk_ifill_evt_valid``, ``bk_ifill_evt_outcome`` and ``bk_ifill_evt_part``),
which the bank registers and so gives one cycle after T4, and the protocol
error bit ``PROT_STASH_BAD_PART`` of ``fab_prot_err``. Every other property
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
       response transfer at least every 1,672 cycles (``PROGRESS_BOUND``),
       or every 48 cycles in the ``progress`` and ``r3_copy`` tasks, where
       core 0 reads alone against a prompt home node and the first miss
       after reset takes 32 cycles. A deadlock fails it that many cycles
       after the last response. The bounds are those of `Progress bounds`_
     - ``a_progress``, at the response bound of the specification
   * - ``p_txn_bound``
     - every accepted request gets its last response transfer within 11,400
       cycles (``TXN_BOUND``), or within 96 cycles in the ``progress`` and
       ``r3_copy`` tasks
     - ``a_progress``, at the response bound of the specification
   * - ``p_snoop_progress``
     - every snoop is answered, data included, within 1,693 cycles of its
       valid (``SNOOP_BOUND``)
     - ``a_snoop_progress``, at the snoop bound of the specification
   * - ``p_urgent_first``, ``p_completion_bound``, ``p_lookup_bound``
     - the links of the progress chains at T0 (see `Progress in the
       proofs`_)
     - ``a_urgent_first``, ``a_completion_bound`` and
       ``a_snoop_lookup_bound`` of ``lt_tagpipe_chk``
   * - ``p_way_mask``
     - every miss allocates a way of the requester's effective way mask, and
       every fill a way of its named partition's mask, as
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
       than the one captured at acceptance can fail it. A fill allocation
       must find its way in the cut mask of the partition it names
     - ``a_alloc_mask``, and ``a_alloc_in_mask`` of ``lt_alloc_chk`` for
       fills
   * - ``p_fabric_legal``
     - COMP_ACK, snoop answers and FDAT_DN beats match an open transaction,
       and the L2 reads only lines of the harness
     - in part, ``a_snoop_answer_open``, ``a_write_data_after_req`` and ``a_dn_beats`` of ``lt_fabric_chk``
   * - ``p_snoop_answer``
     - SNP_INV is never answered S, and SNP_STASH is answered I without data
     - ``a_snoop_answer``, ``a_stash_answer_i`` and ``a_stash_no_data`` of
       ``lt_fabric_chk``
   * - ``p_fill_push``
     - the snoop tracker pushes a fill only for a stash that the home node
       sent, of a line of the harness and a partition that the
       configuration has and ``STASH_CTRL`` enables, with that line and
       partition, and at most once per stash. A stash of partitions 2 to 7
       or of a disabled partition pushes nothing
     - in part, ``a_fill_push`` of ``lt_fabric_chk``
   * - ``p_fill_alloc``
     - a fill takes an MSHR only for a line that its partition pushed, and
       the outcome report says filled, for that partition, exactly in the
       cycle after every fill allocation and in no other cycle
     - in part, ``a_fill_one_outcome`` of ``lt_tagpipe_chk``
   * - ``p_stash_error``
     - the protocol error ``STASH_BAD_PART`` is raised only for a stash of a
       partition that the configuration lacks, and for such a stash no later
       than the cycle its answer transfers
     - in part, ``a_stash_bad_part`` of ``lt_snoop_tracker_chk``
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

Progress bounds
~~~~~~~~~~~~~~~

A progress property counts cycles, so its bound must follow from the design
and from the duties of the L1s and the home node. The specification states
the response and snoop bounds as formulas of the configuration
(Interface specification, Performance, Progress bounds), and this section
derives them. ``rtl/include/lt_bounds.vh`` computes the same formulas as
functions, which the coherence checker, the testbench and the harness call
with their own figures.

Every wait inside the bank ends at the T0 arbiter, whose rank, registered
checks and urgency rule are given in Unit interfaces, T0 arbitration. The
chains below use these facts of the arbiter:

* an eligible urgent request or wake is taken in that cycle
  (``a_urgent_first``), and its hold keeps snoop lookups, other new requests
  and maintenance passes out of the bank while it is eligible or waits only
  for its set;
* a counter stops while the other request is urgent, so at most one urgent
  wake goes ahead of a turn request, and at most two urgent waits follow
  each other before snoop lookups have ``T0_REQ_URGENT`` free cycles;
* a completion pass goes ahead of everything but the ranks 1 and 2, an
  eligible one is taken before ``MSHRS_PER_BANK`` other completion passes go
  (``a_completion_bound``), and an MSHR has one completion pass per
  allocation;
* an eligible snoop lookup that no hold keeps back is taken before
  ``MSHRS_PER_BANK`` + 1 completion passes go (``a_snoop_lookup_bound``);
* a snoop checked one cycle ahead never takes the first free cycle of a set
  from a completion pass or an urgent request;
* a core's turn comes after at most ``NUM_CORES`` - 1 turns of other cores,
  and a request becomes the oldest of its core after at most ``RB_SLOTS`` - 1
  turns of that core (Unit interfaces, New-request order at T0).

The symbols are those of the specification: *N*, *B* and *M* for the cores,
banks and MSHRs per bank, *R* = 4 request-buffer slots per core and bank,
*W* = 8 WBB entries, *S* = 8 snoop tracker entries, *H* = 10 cycles of set
hold (passes on one set start 6 to 10 cycles apart in the traces), *U* = 32
cycles to urgency, and the figures *Ep*, *Ea*, *Ef*, *Ew* and *Es* of the L1s
and the home node.

.. list-table:: Links of the chains
   :header-rows: 1
   :widths: 10 62 28

   * - Link
     - What it bounds
     - Cycles
   * - *Tp*
     - a probe and its ack. lt_egress queues the probes to one core, and
       every issuer (an MSHR, a WBB entry or a snoop) has at most one probe
       to that core at a time, so a probe waits behind at most one probe of
       every other issuer, each taken within *Ep* cycles
     - (*B* (*M* + *W*) + *S* + 1) *Ep* + *Ea*
   * - *Zr*
     - a response slot of the request's core in its bank. The older of the
       two queued responses sends its first beat 13 cycles after its
       selection and its second beat after at most one response of every
       other bank on the core's RSP
     - 13 + 2 *B*
   * - *Zs*
     - a snoop probe phase of the line: its probes, tracker offer 2, first
       offer cycle 1, the completion pass behind the set in use and the *M*
       completion passes, T0 to T4 4
     - *Tp* + 7 + (*M* + 1) *H*
   * - *Q*
     - one urgent wait. It suspends its hold while it waits for a response
       slot, at most *R* times because only the other *R* - 1 requests of
       its core in the bank can take a freed slot again, and for a snoop
       probe phase of its line, at most twice because the home node sends at
       most two snoops of a line between fills. An active hold of *H* comes
       before every suspension and after the last
     - (*R* + 3) *H* + *R* *Zr* + 2 *Zs*
   * - *T*
     - one turn of a new request or one wake: *U*, one urgent wait of the
       other request and its own
     - *U* + 2 *Q*
   * - *Lc*
     - an MSHR that holds its data, to the T4 of its completion pass: its
       probes, the completion pass behind the set in use, the other *M* - 1
       MSHRs and two urgent requests, a snoop probe phase of its line, T0 to
       T4 4
     - *Tp* + (*M* + 2) *H* + *Zs* + 4
   * - *Lm*
     - an MSHR from its allocation to the T4 of its completion pass: its read
       reaches FREQ within 2 cycles, the home node answers within *Ef*, and
       the beats of every other fill of the block can come first
     - *Lc* + 2 + *Ef* + 2 *B* *M*
   * - *Lp*
     - a park behind an MSHR of the line (*Lm*) or a WBB entry (the victim's
       probes and the WRITE_BACK to its COMP)
     - the larger of *Lm* and *Tp* + *Ew*
   * - *Lk*
     - a snoop lookup: two urgent waits, the set in use and the completion
       passes, first offer cycle 1
     - 2 *Q* + (*M* + 1) *H* + 1

A request waits behind at most its core's *R* - 1 older requests and the
other cores' turns between them, and a parked request behind the other
wakes of the replay queue, which offers one wake at a time. The request
buffer of a bank holds *N* *R* requests, so either wait is at most *N* *R*
turns.

.. list-table:: Request chain, the response bound
   :header-rows: 1
   :widths: 70 30

   * - Link
     - Cycles
   * - port to request buffer
     - 3
   * - T0 as a new request
     - *N* *R* *T*
   * - T0 to T4
     - 4
   * - a park behind an MSHR, a WBB entry or an older request of its line
     - *Lp*
   * - its wake
     - *N* *R* *T*
   * - its own MSHR
     - *Lm*
   * - its response
     - *Zr*
   * - total
     - 7 + 2 *N* *R* *T* + *Lp* + *Lm* + *Zr*

While requests are open, the buffer has a turn request or a wake that is
taken within *T*. It hits and finishes within *Zr*, allocates an MSHR and
finishes within *Lm* + *Zr*, or parks. A park behind an MSHR ends with that
MSHR's request finishing, and a park behind a WBB entry ends within *Tp* +
*Ew* and is followed by the wake within *T*. The harness's bound on cycles
without a finished request (``PROGRESS_BOUND``) is therefore 2 *T* + *Tp* +
*Ew* + *Lm* + *Zr*.

.. list-table:: Snoop chain, the snoop bound
   :header-rows: 1
   :widths: 70 30

   * - Link
     - Cycles
   * - FSNP transfer to the tracker and its offer register
     - 2
   * - lookup
     - *Lk*
   * - lookup retried behind an MSHR of its line that holds its data, then a
       second lookup. A snoop never waits for an MSHR's fabric read
     - *Lc* + *Lk*
   * - probe phase
     - *Tp*
   * - completion pass: two urgent requests, the set in use and the
       completion passes, first offer cycle 1
     - (*M* + 3) *H* + 1
   * - T0 to T4
     - 4
   * - the answer and two data beats, with the home node's stalls
     - 2 + 2 *Es*
   * - total
     - 2 *Lk* + *Lc* + *Tp* + (*M* + 3) *H* + 9 + 2 *Es*

The chains leave out maintenance, scrub and error-recovery passes, which no
proof task has, and a home node that refuses a read on FREQ while another
transaction of its line is open, for which home-node duty 10 gives no
figure. *H* is the longest distance between passes on one set seen in the
traces, not a proved figure. The chains were derived by hand from the rules
above and have not been checked by a tool. The links that the arbiter's
assertions state are checked in the proofs (see below).

.. list-table:: Bounds at the proof configuration, with the harness's figures
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figures and bounds
     - 2 MSHRs per bank
     - 3 MSHRs per bank
     - Harness parameter
   * - *Ep*, *Ea*, *Ef*, *Ew*, *Es*
     - 3, 4, 8, 11, 2
     - 3, 4, 8, 11, 2
     - ``PROBE_TAKE`` and the four that follow
   * - *Tp*, *Zr*, *Zs*, *Q*, *T*
     - 61, 15, 98, 326, 684
     - 64, 15, 114, 358, 748
     -
   * - response bound
     - 11,400
     - 12,288
     - ``TXN_BOUND``
   * - cycles without a finished request
     - 1,672
     - 1,807
     - ``PROGRESS_BOUND``
   * - snoop bound
     - 1,693
     - 1,856
     - ``SNOOP_BOUND``

The harness's figures follow from its models: an L1 holds
``core_prb_ready`` low for at most 2 cycles and answers a probe within 3,
and the home node takes a free line's read within 2 cycles, sends each fill
beat within 3 cycles of the step before, sends a COMP within 3 cycles of the
second data beat, and holds a ready low for at most 2 cycles.

Progress in the proofs
~~~~~~~~~~~~~~~~~~~~~~

``p_txn_bound``, ``p_progress`` and ``p_snoop_progress`` check the bounds of
the table above in ``bmc`` and in every state task. No trace of these tasks
comes near them: from reset the depth is at most 28, and from the start
states the covers reach a request 95 cycles old, 36 cycles without a
finished request and a snoop 80 cycles old, to which a state task adds at
most 18 cycles. The three properties are therefore vacuous in ``bmc`` and in
the state tasks. They stay in so that a deeper run checks them.

A request-age bound that these depths can reach is not a property of the
design. The chains allow far longer waits, the simulations below reached a
request wait of 341 cycles, and a bound below about 130 cycles would fail on
legal traces of the harness. The proofs check instead the links of the
chains, whose bounds are a few passes long:

.. list-table:: Links checked in ``bmc`` and every state task
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Meaning
     - Cover of the case
   * - ``p_urgent_first``
     - an urgent turn request or wake is taken in the first cycle in which
       it is eligible and T0 can take a pass
     - ``c_urgent_taken``, from state ``k``
   * - ``p_completion_bound``
     - an eligible completion pass is taken before ``MSHRS_PER_BANK`` other
       completion passes go
     - ``c_completion_passed``, not reached, so vacuous
   * - ``p_lookup_bound``
     - an eligible snoop lookup that no hold keeps back is taken before
       ``MSHRS_PER_BANK`` + 1 completion passes go
     - ``c_lookup_passed``, from state ``k``

Each restates an assertion of the tag pipeline checker (``a_urgent_first``,
``a_completion_bound``, ``a_snoop_lookup_bound``) on the signals of the
bank's arbiter, with the same counters. ``c_completion_passed`` needs two
completion passes eligible at once, one of them taken, which at 2 MSHRs means
two MSHRs holding data in different sets. The searches of state ``k`` over
three seeds of 400 steps met it in no step, so ``p_completion_bound`` is
vacuous in the proofs, and it is checked by ``a_completion_bound`` in every
top-level test.

The directed ``progress`` task keeps its own bounds of 48 and 96 cycles
(``DIRECTED_PROGRESS_BOUND``, ``DIRECTED_TXN_BOUND``), because core 0 reads
alone there against a prompt environment without snoops, and its depth of
59 (52 in CI) passes the first of them.

Simulations of the harness from reset (``lt_fv_stim.py``, 1,000 steps,
seeds 1 to 30) at the default chances and at a snoop chance of 0.3 gave the
longest waits below, in steps counted from reset. Yosys checked every
assertion of the harness while it replayed each witness, and none failed in
the 60 runs. They ran before the link properties were added.

.. list-table:: Longest waits in simulations of the harness
   :header-rows: 1
   :widths: 28 12 30 30

   * - Wait
     - Bound
     - Default chances
     - Snoop chance 0.3
   * - request, accepted to its last response transfer
     - 11,400
     - 258 (seed 25, steps 490 to 748)
     - 341 (seed 18, steps 524 to 865)
   * - snoop, valid to its answer
     - 1,693
     - 112 (seed 5, steps 551 to 663)
     - 133 (seed 15, steps 787 to 920)
   * - cycles without a finished request
     - 1,672
     - 76 (seed 4, to step 278)
     - 72 (seed 19, to step 866)

The longest request wait is longer than before the present arbiter (297
cycles at seed 11 and a snoop chance of 0.3 in 600 steps), and the traces
of these runs were not analysed.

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
   * - ``state_a`` to ``state_e``, ``state_g``
     - as ``bmc``, from the start states ``a`` to ``e`` and ``g``
     - every property but ``p_alloc_mask``, over owned and shared lines,
       evictions, snoop races and long waits
   * - ``state_h``
     - as ``bmc``, from start state ``h``
     - every property but ``p_alloc_mask``, over stashes and fills
   * - ``state_j``
     - as ``bmc`` with 3 MSHRs per bank (``MSHRS_PER_BANK``), from start
       state ``j``
     - every property but ``p_alloc_mask``, over a fill MSHR allocated
       beside another MSHR, and over a fill MSHR that a store joins, which
       no cover shows
   * - ``state_k``
     - as ``bmc``, from start state ``k``
     - every property but ``p_alloc_mask``, over an urgent request and a
       snoop lookup passed by a completion pass
   * - ``state_alloc``
     - as ``alloc``, from start state ``f``, with the effective masks cut
       and the partition IDs of the registers
     - ``p_alloc_mask`` over misses that evict a valid line
   * - ``state_alloc_fill``
     - as ``state_alloc``, from start state ``i``
     - ``p_alloc_mask`` over fills under a restricting mask
   * - ``state_a_cover`` to ``state_e_cover``, ``state_g_cover``,
       ``state_h_cover``, ``state_j_cover``, ``state_k_cover``,
       ``state_alloc_cover``, ``state_alloc_fill_cover``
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
   * - ``c_write_back_held``
     - the home node stalls a WRITE_BACK on FREQ while it lists this L2 as
       holding the line and has no snoop open on it or offered, so that it
       can snoop the line in the next cycle
     - none, state ``b`` is found for it
   * - ``c_write_back_snoop_answered``
     - the snoop of ``c_snoop_on_write_back`` is answered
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
     - an open request reaches age ``TXN_WAIT`` (95), one cycle below the
       bound of ``p_txn_bound`` in the ``progress`` task and far below its
       bound of 11,400 cycles elsewhere
     - ``p_txn_bound``
   * - ``c_progress_wait``
     - ``PROGRESS_WAIT`` (36) cycles pass without a finished request while
       requests are open
     - ``p_progress``
   * - ``c_snoop_wait``
     - an open snoop reaches age ``SNOOP_WAIT`` (80), far below the bound
       of 1,693 cycles
     - ``p_snoop_progress``
   * - ``c_urgent_taken``
     - an urgent turn request or wake is taken
     - ``p_urgent_first``
   * - ``c_completion_passed``
     - a completion pass is taken while another MSHR's completion pass is
       eligible
     - ``p_completion_bound``
   * - ``c_lookup_passed``
     - a completion pass is taken while a snoop lookup is eligible and not
       held
     - ``p_lookup_bound``
   * - ``c_stash_answered``
     - a stash is answered
     - ``p_snoop_answer``, ``p_fabric_legal``, ``p_home_view``
   * - ``c_stash_bad_part``
     - a stash of a partition that the configuration lacks raises
       ``STASH_BAD_PART``
     - ``p_stash_error``, ``p_fill_push``
   * - ``c_fill_allocated``
     - a fill takes an MSHR at T4
     - ``p_fill_alloc``, ``p_way_mask``, ``p_inclusion``, ``p_one_response``
   * - ``c_fill_dropped_t4``
     - a fill pass is dropped at T4 for want of resources
     - ``p_fill_alloc``
   * - ``c_fill_present``
     - a fill pass finds its line present
     - ``p_fill_alloc``, ``p_inclusion``
   * - ``c_fill_joined_by_store``
     - a fill MSHR sends READ_UNIQUE, because a WRITE_PARTIAL merged into it
       before its read was loaded
     - ``p_one_response``, ``p_single_writer``, ``p_home_view``
   * - ``c_fill_read_held``
     - the read of a fill MSHR has waited three cycles to be loaded into the
       bank's read register, so that a store can still join it
     - none, state ``j`` is found for it
   * - ``c_free_victim_alloc``
     - in the environment of ``alloc``, a miss evicts a valid line
     - ``p_alloc_mask``
   * - ``c_free_masked_alloc``
     - in the environment of ``alloc``, a miss of partition 1 allocates
       while its mask restricts the ways and differs from partition 0's mask
     - ``p_alloc_mask``
   * - ``c_free_fill_masked``
     - in the environment of ``alloc``, a fill allocates while the mask of
       its partition restricts the ways
     - ``p_alloc_mask``

The tasks ``stray_cover`` and ``stray_evict_cover``
look, in the ``stray`` and ``stray_evict`` environments, for a stray fill
beat, COMP and PACK that the cluster units pass on to the bank
(``c_stray_fill_passed``, ``c_stray_comp_passed`` and
``c_stray_pack_passed``). ``alloc_cover`` runs the covers in the environment
of ``alloc``, where ``c_free_masked_alloc`` shows that a miss of partition 1
can allocate while its mask restricts the ways and differs from partition
0's mask. Of the cover tasks only those of the start states are part of
``make formal``, and all of them but ``state_alloc_cover`` of
``make formal-ci``. You run another with ``sby -f -d`` and a work folder in
the build folder, from ``dv/formal``.

Each cover task of a start state lists the covers that its state is found
for, and the search guarantees that the simulation reaches them. The cover
task of state ``d`` also lists ``c_snoop_on_victim``: state ``d`` holds a
victim in the WBB, and the prover snoops it by choices of its own, which the
home node allows, where the random stimulus meets a victim with a snoop too
rarely for a search to find it together with the other covers.

State ``b`` is found for ``c_write_back_held``, a WRITE_BACK of a victim that
the home node stalls on FREQ while it may still snoop the line (home-node
duties 9 and 10), and it is taken as late as the search allows, so that the
snoop's answer falls within the depth. The prover snoops the line by choices
of its own, and the snoop meets the WRITE_BACK on FREQ
(``c_snoop_on_write_back``) and is answered (``c_write_back_snoop_answered``)
within the depth of ``state_b_cover``. The random stimulus alone never met a
waiting WRITE_BACK with a snoop in about 6,000 simulated steps with four
settings of the stimulus, because a victim went out as WRITE_BACK only one to
four times in 1,000 steps and the home node takes it within 2 cycles when no
snoop of the line is open.

.. list-table:: Covers of each start state
   :header-rows: 1
   :widths: 18 82

   * - Cover task
     - Covers
   * - ``state_a_cover``
     - ``c_shared_by_two``, ``c_upgrade_of_shared``, ``c_snoop_answered``
   * - ``state_b_cover``
     - ``c_write_back``, ``c_snoop_on_write_back``,
       ``c_write_back_snoop_answered``
   * - ``state_c_cover``
     - ``c_masked_alloc``, ``c_victim_masked_alloc``, ``c_back_invalidate``,
       ``c_progress_wait``
   * - ``state_d_cover``
     - ``c_owned``, ``c_owned_read_by_other``, ``c_snoop_on_victim``
   * - ``state_e_cover``
     - ``c_txn_wait``, ``c_snoop_wait``
   * - ``state_g_cover``
     - ``c_owned``, ``c_owned_written_by_other``
   * - ``state_h_cover``
     - ``c_stash_answered``, ``c_stash_bad_part``, ``c_fill_allocated``,
       ``c_fill_dropped_t4``, ``c_fill_present``, ``c_fill_joined_by_store``
   * - ``state_j_cover``
     - ``c_stash_answered``, ``c_fill_allocated``, ``c_fill_read_held``,
       ``c_fill_joined_by_store``
   * - ``state_k_cover``
     - ``c_urgent_taken``, ``c_lookup_passed``
   * - ``state_alloc_cover``
     - ``c_free_victim_alloc``, ``c_free_masked_alloc``
   * - ``state_alloc_fill_cover``
     - ``c_fill_allocated``, ``c_free_fill_masked``

Set 0 holds at most three lines of the harness in its four ways, so no set
of the proof is ever full. A miss evicts a valid line when its mask holds
only ways with valid lines, which the cut masks of ``state_alloc`` allow. In
state ``f`` the home node lists the L2 as holding lines 0, 1 and 3, and
``state_alloc_cover`` reaches a miss that evicts a valid line in step 2.

State ``f`` holds seven open requests, and a fill, which T0 takes below every
new request, did not reach T4 within the 20 steps of ``state_alloc_cover``
in a run of ``make formal`` that listed ``c_free_fill_masked`` there. State
``i`` is found instead in the same harness, with few requests and many
stashes, and the prover reaches a fill under a restricting cut mask in
step 3.

The ``r3_copy`` task edits three lines of the staged copy
(``dv/formal/r3_unfix.py``): a parked request keeps its response slot, and a
woken request neither needs nor takes one. This is the design before the fix
of review R3, which the task must catch.

Results
-------

Every result is a bounded model check unless the table says it was proved.

The last runs on the RTL of this revision were the ``make formal-ci`` step of
one clean-clone run of ``bash .ci/run``, which passed, and one ``make formal``
with three prover runs at once and ``FORMAL_TIMEOUT=3000``, which passed in
1,859 s beside ``make model`` at a load of about 4 to 10 on 8 cores. Every
task reached the depth and result that the tables below give, ``r3_copy``
failed at step 57 as required, every prefetch cover was reached at the step
given under `Prefetch results`_, and every listed cover but the known misses
``c_fill_joined_by_store`` and ``c_fill_read_held`` was reached. The run
times in the tables and the text below come from the earlier runs that the
text describes, on earlier RTL.

The figures were measured on the RTL of this revision, with the stash path,
and with the present harness, models and start states, on a machine that
also ran other jobs at a load of 10 to 18 on 8 cores, so the run times vary
between runs. ``make formal-ci`` ran with three prover runs at once
(``FORMAL_JOBS=3``) and passed in 930 s. ``make formal`` ran after it
with ``FORMAL_JOBS=3`` and ``FORMAL_TIMEOUT=3000`` and passed in 2,572 s. On the
harness before the link properties, the three-MSHR state and the bounds of
the formulas, ``make formal-ci`` had passed in 383 s and ``make formal`` in
994 s at a load of 2 to 41. The abc pdr and k-induction results are those
of `Unbounded attempts`_, which were not run again on this revision.

.. list-table:: Tasks of ``make formal-ci`` and ``make formal`` on this revision
   :header-rows: 1
   :widths: 16 8 8 10 20 20 9 9

   * - Task
     - Depth
     - CI depth
     - Engine
     - Result at the CI depth
     - Result at the full depth
     - CI run time
     - Run time
   * - ``bmc``
     - 28
     - 20
     - Bitwuzla
     - every property bounded
     - every property bounded
     - 210 s
     - 418 s
   * - ``progress``
     - 59
     - 52
     - Yices
     - every property bounded
     - every property bounded
     - 245 s
     - 1020 s
   * - ``r3_copy``
     - 58
     - none
     - Yices
     - not run
     - ``p_progress`` failed as required
     - not run
     - 477 s
   * - ``alloc``
     - 31
     - 20
     - Bitwuzla
     - every property bounded
     - every property bounded
     - 198 s
     - 1078 s
   * - ``stray``
     - 28
     - 20
     - Bitwuzla
     - every property bounded
     - every property bounded
     - 182 s
     - 201 s
   * - ``stray_evict``
     - 62
     - none
     - Yices
     - not run
     - every property bounded
     - not run
     - 248 s
   * - ``state_a_cover``
     - 15
     - 15
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 85 s
     - 68 s
   * - ``state_b_cover``
     - 16
     - 16
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 85 s
     - 73 s
   * - ``state_c_cover``
     - 10
     - 10
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 77 s
     - 44 s
   * - ``state_d_cover``
     - 12
     - 12
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 99 s
     - 63 s
   * - ``state_e_cover``
     - 15
     - 15
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 104 s
     - 106 s
   * - ``state_g_cover``
     - 12
     - 12
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 97 s
     - 101 s
   * - ``state_h_cover``
     - 12
     - 12
     - Yices
     - every listed cover reached but ``c_fill_joined_by_store``, a known miss
     - every listed cover reached but ``c_fill_joined_by_store``, a known miss
     - 49 s
     - 68 s
   * - ``state_j_cover``
     - 16
     - 16
     - Yices
     - every listed cover reached but ``c_fill_read_held`` and ``c_fill_joined_by_store``, known misses
     - every listed cover reached but ``c_fill_read_held`` and ``c_fill_joined_by_store``, known misses
     - 86 s
     - 94 s
   * - ``state_k_cover``
     - 12
     - 12
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 46 s
     - 66 s
   * - ``state_alloc_cover``
     - 20
     - none
     - Yices
     - not run
     - every listed cover reached
     - not run
     - 778 s
   * - ``state_alloc_fill_cover``
     - 12
     - 12
     - Yices
     - every listed cover reached
     - every listed cover reached
     - 49 s
     - 68 s
   * - ``state_a``
     - 18
     - 16
     - Yices
     - every property bounded
     - every property bounded
     - 109 s
     - 124 s
   * - ``state_b``
     - 18
     - 16
     - Yices
     - every property bounded
     - every property bounded
     - 116 s
     - 153 s
   * - ``state_c``
     - 16
     - 12
     - Yices
     - every property bounded
     - every property bounded
     - 70 s
     - 68 s
   * - ``state_d``
     - 16
     - 14
     - Yices
     - every property bounded
     - every property bounded
     - 54 s
     - 137 s
   * - ``state_e``
     - 18
     - 16
     - Yices
     - every property bounded
     - every property bounded
     - 98 s
     - 305 s
   * - ``state_g``
     - 16
     - 14
     - Yices
     - every property bounded
     - every property bounded
     - 98 s
     - 284 s
   * - ``state_h``
     - 16
     - 14
     - Yices
     - every property bounded
     - every property bounded
     - 111 s
     - 203 s
   * - ``state_j``
     - 16
     - 14
     - Yices
     - every property bounded
     - every property bounded
     - 100 s
     - 211 s
   * - ``state_k``
     - 16
     - 14
     - Yices
     - every property bounded
     - every property bounded
     - 81 s
     - 123 s
   * - ``state_alloc``
     - 20
     - none
     - Yices
     - not run
     - every property bounded
     - not run
     - 138 s
   * - ``state_alloc_fill``
     - 16
     - 14
     - Yices
     - every property bounded
     - every property bounded
     - 46 s
     - 54 s

Every task of ``make formal-ci`` passed at its CI depth and every task of
``make formal`` at its full depth, with no time-out. The only covers that
a task did not reach are the known misses of `Known failures`_. The table below
gives, per property, the deepest check of the full depths and the SVA twin
that runs in the top-level tests.

.. list-table:: Results per property
   :header-rows: 1
   :widths: 16 22 20 24 18

   * - Property
     - Tasks, engine
     - From reset
     - From start states
     - SVA twin
   * - ``p_single_writer``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_single_writer``
   * - ``p_home_view``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_home_view``
   * - ``p_inclusion``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_inclusion``
   * - ``p_one_response``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_one_response``
   * - ``p_upgrade_ack``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_upgrade_ack``
   * - ``p_probe_legal``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_probe_legal``
   * - ``p_fabric_legal``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16, over a snoop that meets a waiting WRITE_BACK and its answer from ``b``
     - in part, ``a_snoop_answer_open``, ``a_write_data_after_req`` and ``a_dn_beats`` of ``lt_fabric_chk``
   * - ``p_snoop_answer``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16, over a snoop that meets a waiting WRITE_BACK and its answer from ``b``
     - ``a_snoop_answer``
   * - ``p_way_mask``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28, vacuous (every allocation is inside the mask window)
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16. Vacuous from ``b``, ``d`` and ``h``, whose mask windows (13, 23 and 49 cycles) outlast their depths, so no fill allocation is checked against the override
     - ``a_way_mask``
   * - ``p_connect``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices. abc pdr (``pdr``, ``pdr_fab``)
     - proved by pdr on the RTL before the T0 arbiter change, not run again. 28 on this revision
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_connect``
   * - ``p_fill_ready``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices. abc pdr (``pdr``, ``pdr_fab``)
     - proved by pdr on the RTL before the T0 arbiter change, not run again. 28 on this revision
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_fill_ready``
   * - ``p_config_write``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices. abc pdr (``pdr``, ``pdr_fab``)
     - proved by pdr on the RTL before the T0 arbiter change, not run again. 28 on this revision
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - none
   * - ``p_bank_prot_quiet``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices. ``stray``, Bitwuzla, and ``stray_evict``, Yices, with stray transfers
     - 28, and 62 on the scripted eviction with stray transfers
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16
     - ``a_bank_prot_quiet`` of ``lt_l2_chk``
   * - ``p_progress``
     - ``progress``, Yices, bound 48. ``bmc`` and the state tasks, bound 1,672
     - 59 in ``progress``. Vacuous in ``bmc``, whose depth is below its bound
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16, vacuous (see `Known failures`_)
     - ``a_progress``, at the response bound of the specification
   * - ``p_txn_bound``
     - as ``p_progress``, bounds 96 and 11,400
     - 59 in ``progress``, vacuous there because no request can get 96 cycles old within 59 steps. Vacuous in ``bmc``
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16, vacuous
     - ``a_progress``, at the response bound of the specification
   * - ``p_snoop_progress``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices, bound 1,693
     - 28, vacuous
     - ``a`` 18, ``b`` 18, ``c`` 16, ``d`` 16, ``e`` 18, ``g`` 16, ``h`` 16, ``j`` 16, ``k`` 16, vacuous, the cover reaches 80 cycles
     - ``a_snoop_progress``, at the snoop bound of the specification
   * - ``p_alloc_mask``
     - ``alloc``, Bitwuzla. ``state_alloc``, Yices
     - 31 in ``alloc``, vacuous for fills
     - ``f`` 20, with valid victims of two partitions. ``i`` 16, with a fill under a restricting mask
     - ``a_alloc_mask``, and ``a_alloc_in_mask`` of ``lt_alloc_chk``
   * - ``p_fill_push``, ``p_fill_alloc``, ``p_stash_error``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28, vacuous for fills at the CI depth of 20
     - ``h`` 16 over stash answers, a stash of a missing partition, a fill allocation and a fill dropped at T4. ``j`` 16, with 3 MSHRs per bank, over a fill allocation beside another MSHR's miss but no store that joins it. From ``a`` to ``g`` and ``k`` 16 to 18, over stashes that the prover sends, with no fill shown by a cover
     - in part, ``a_fill_push``, ``a_fill_one_outcome`` and ``a_stash_bad_part``
   * - ``p_urgent_first``
     - ``bmc``, Bitwuzla. ``state_a`` to ``state_e``, ``state_g``, ``state_h``, ``state_j`` and ``state_k``, Yices
     - 28, vacuous (no request is urgent within the depth)
     - as ``p_single_writer``, over an urgent request taken from ``k``
     - ``a_urgent_first`` of ``lt_tagpipe_chk``
   * - ``p_lookup_bound``
     - as ``p_urgent_first``
     - 28, with no cover run from reset
     - as ``p_single_writer``, over a lookup passed by a completion pass from ``k``
     - ``a_snoop_lookup_bound`` of ``lt_tagpipe_chk``
   * - ``p_completion_bound``
     - as ``p_urgent_first``
     - 28, with no cover run from reset
     - as ``p_single_writer``, vacuous, because no completion pass is passed by another in any state (``c_completion_passed``)
     - ``a_completion_bound`` of ``lt_tagpipe_chk``

The covers were reached from their states in these steps: from ``a``,
``c_shared_by_two`` (0), ``c_upgrade_of_shared`` and ``c_snoop_answered``
(2). From ``b``, ``c_write_back`` and ``c_snoop_on_write_back`` (2) and
``c_write_back_snoop_answered`` (11). From ``c``, ``c_progress_wait`` (2),
``c_masked_alloc`` and ``c_victim_masked_alloc`` (3) and
``c_back_invalidate`` (6). From ``d``, ``c_owned`` (0),
``c_owned_read_by_other`` and ``c_snoop_on_victim`` (2). From ``e``,
``c_snoop_wait`` (0) and ``c_txn_wait`` (2). From ``g``, ``c_owned`` (0) and
``c_owned_written_by_other`` (2). From ``h``, ``c_stash_answered`` (1),
``c_fill_allocated`` (2), ``c_stash_bad_part`` (4) and ``c_fill_dropped_t4``
(10). From ``j``, ``c_stash_answered`` (0) and ``c_fill_allocated`` (3).
From ``k``, ``c_urgent_taken`` (2) and ``c_lookup_passed`` (9). These are the
steps of ``make formal-ci``. From ``f`` in the
environment of ``state_alloc``, ``c_free_victim_alloc`` and
``c_free_masked_alloc`` (2), and from ``i``, ``c_fill_allocated`` and
``c_free_fill_masked`` (3), in ``make formal``. Every cover
step is below the depth of the proof task of its state, at the full and at
the CI depths. A separate cover run from state ``h`` to depth 28 reached
``c_fill_present`` in step 17, which is past the depth of ``state_h``, so a
fill that finds its line present is not checked by the proofs.

Unbounded attempts
~~~~~~~~~~~~~~~~~~

The attempts ran on the harness of ``bmc`` and its 13 safety properties,
every property of ``bmc`` but ``p_progress``, ``p_txn_bound`` and
``p_snoop_progress``. Every array is already at its proof size (4 sets, 4
ways and 2 MSHRs per bank). The WBB keeps its 8 entries, because no parameter
of the design reduces it, so the harness allows no further cut of the arrays.
After ``memory_map`` the AIG has 37,505 registers. The ternary simulation of
ABC's ``&scl`` finds 30,387 of them constant from the initial state, the data
and check bits that stay zero, and about 6,560 registers are left once equal
registers are merged as well.

The tasks ``pdr``, ``kind`` and ``pdr_coh`` to ``pdr_bank`` of
``lt_coh.sby`` hold the attempts. ``run_formal.sh`` does not run them, and
you run one with ``sby -f -d`` from ``dv/formal`` under a wall-clock limit
such as ``timeout 1200``, because none of them ends by itself. Each group task
keeps the properties of its group, and its engine runs ``&scl`` before
``pdr -a``, which proves or refutes each property on its own. A
counterexample found after ``&scl`` would need a run without it to give a
trace. The group runs of the table were made with the same Yosys and ABC
commands on an AIG written per group from the prepared design of ``pdr``,
and ``pdr_fab`` was also run through sby, where it proved the same three
properties. Each attempt had 20 minutes of wall-clock time, two at a time, on
a machine at a load of 20 to 35, on the RTL before the T0 arbiter change of
this revision. Writing an AIG took 3.5 minutes for ``pdr`` and 9 minutes for
``pdr_fab`` through sby at that load. Every result below that is not a proof
is undecided, and no attempt found a counterexample.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Attempt
     - Properties
     - Result
   * - ``pdr``, abc pdr without ``&scl``
     - all 13
     - ``p_fill_ready`` (frame 1), ``p_config_write`` and ``p_connect``
       (frame 3) proved within 4 s of the solver's start. The other 10 were
       undecided at frame 18 when the 20 minutes ran out
   * - ``kind``, k-induction, smtbmc with Yices, depth 20
     - all 13
     - undecided. The base case held to depth 20 in 56 s. The induction step
       came down to length 9 in 4 minutes and was still in the solver there
       when the 20 minutes ran out
   * - ``pdr_coh``, abc pdr after ``&scl``
     - ``p_single_writer``, ``p_home_view``, ``p_inclusion``
     - undecided at frames 16 and 17
   * - ``pdr_rsp``
     - ``p_one_response``, ``p_upgrade_ack``, ``p_probe_legal``
     - undecided at frames 14 to 18
   * - ``pdr_fab``
     - ``p_fabric_legal``, ``p_snoop_answer``, ``p_connect``,
       ``p_fill_ready``, ``p_config_write``
     - ``p_fill_ready`` (frame 1), ``p_config_write`` and ``p_connect``
       (frame 2) proved. ``p_fabric_legal`` and ``p_snoop_answer`` undecided
       at frames 14 and 18
   * - ``pdr_mask``
     - ``p_way_mask``
     - undecided at frame 10
   * - ``pdr_bank``
     - ``p_bank_prot_quiet``
     - undecided at frame 18

Depths
~~~~~~

A task that starts from a state checks the cycles after that state, so its
depth from reset is the length of the simulated prefix plus its own depth,
along that one prefix. The table gives both for the full depths of
``lt_coh.sby`` and the depths of CI, with the prefixes found on this
revision's RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 24 24

   * - Task
     - Prefix (steps)
     - Last cover step
     - Depth, full and CI
     - From reset, full and CI
   * - ``bmc``, ``stray``
     - none
     - none
     - 28 and 20
     - 28 and 20
   * - ``progress``
     - none
     - none
     - 59 and 52
     - 59 and 52
   * - ``alloc``
     - none
     - none
     - 31 and 20
     - 31 and 20
   * - ``r3_copy``, ``stray_evict``
     - none
     - none
     - 58 and 62, full depths only
     - 58 and 62
   * - ``state_a``
     - 154
     - 2
     - 18 and 16
     - 172 and 170
   * - ``state_b``
     - 62
     - 11
     - 18 and 16
     - 80 and 78
   * - ``state_c``
     - 211
     - 6
     - 16 and 12
     - 227 and 223
   * - ``state_d``
     - 52
     - 2
     - 16 and 14
     - 68 and 66
   * - ``state_e``
     - 300
     - 2
     - 18 and 16
     - 318 and 316
   * - ``state_g``
     - 124
     - 2
     - 16 and 14
     - 140 and 138
   * - ``state_h``
     - 26
     - 10
     - 16 and 14
     - 42 and 40
   * - ``state_j``
     - 25
     - 3
     - 16 and 14
     - 41 and 39
   * - ``state_k``
     - 316
     - 9
     - 16 and 14
     - 332 and 330
   * - ``state_alloc``
     - 101
     - 2
     - 20, full depths only
     - 121
   * - ``state_alloc_fill``
     - 25
     - 3
     - 16 and 14
     - 41 and 39

Known failures
--------------

``run_formal.sh`` lists no known failure and three known misses on this
revision. Every other failing property and every other cover that a task
does not reach fails the run. The script lists either as task and property
or task and cover, and then reports it without failing.

The first known miss is ``c_fill_joined_by_store`` in ``state_h_cover``: no
store joins a fill MSHR within the depth, so the properties of ``state_h``
are vacuous for a fill that a store joins. A fill MSHR takes stores only
until its READ_SHARED is loaded into the bank's read register, which happens
as soon as the register is free and no COMP_ACK of the same MSHR index is
owed. The harness's home node takes a COMP_ACK within 2 cycles of its offer,
and a store of the line cannot reach T4 before the fill's pass has left the
set, at least 6 cycles after the fill's T4, so the window is closed before
any store can use it. With 2 MSHRs per bank a fill allocates only while both
MSHRs are free, so no other read can hold the register. A separate cover
run from state ``h`` to depth 28 (one Yices run outside ``make formal``) did
not reach it either.

The other two are ``c_fill_read_held`` and ``c_fill_joined_by_store`` in
``state_j_cover``, the attempt with 3 MSHRs per bank. There a fill allocates
while one other MSHR is busy, but the bank's read register is then held
only while the fabric unit's FREQ register holds a request that the home
node refuses, and with two of three MSHRs free that request must be a
WRITE_BACK stalled by a snoop of its line (state ``b``). Its read register
must also hold the busy MSHR's read, and the store must come after the
fill's pass has left the set. Simulations of the 3-MSHR harness met no
store that joined a fill in 12 runs of 300 steps with two settings of the
stimulus, and no fill read that waited three cycles in 6 runs of 400 steps
with two more settings. The prover did not reach the join from three start states of the
3-MSHR harness: state ``j`` (a fill allocated among stores, depth 16), a
state found for ``c_write_back_held`` with stashes enabled (depth 24, where
not even a fill allocated, because T0 takes a fill below the six requests
that were open), and a state found for an earlier, wrong form of
``c_fill_read_held`` that counted a read already in the fabric unit (depth
16). The last two were single runs outside ``make formal``. The join is
covered in simulation only (``fill_join_store_before``, ``fill_join_read``).

The bounds of ``p_progress``, ``p_txn_bound`` and ``p_snoop_progress`` lie
far past every wait that ``bmc`` or a state task can reach, so the three
properties are vacuous there, and ``p_completion_bound`` is vacuous because
``c_completion_passed`` is reached nowhere (see `Progress in the proofs`_).
They are not listed as known failures, because they hold. Only the
``progress`` task checks a progress bound that its depth reaches, and only
for core 0 reading alone. The chains themselves are a hand derivation, and
the testbench checks the bounds of the specification that they give in
every top-level test.

What is left out
----------------

* Unbounded proofs of all but three properties. abc pdr and k-induction
  were tried on the safety properties of ``bmc`` without the three progress
  properties (see `Unbounded attempts`_). Only ``p_fill_ready``,
  ``p_config_write`` and ``p_connect`` were proved. Every other result here
  is bounded.
* Traces that do not pass through a start state. From reset, every property
  is bounded to the depth of ``bmc``, which ends before the first owned line.
  Owned lines, evictions of valid lines, snoop races and long waits are
  checked only after the eleven simulated prefixes, to the depth of their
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
  checked from the states whose mask window has closed (see `Start
  states`_). The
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
* Stash data and the I/O write itself. The home node's SNP_INV before a
  stash is an ordinary snoop, and no property checks that a fill returns the
  I/O agent's data. The message model checks that (see Protocol models).
* A store that joins a fill MSHR, at 2 and at 3 MSHRs per bank (see
  `Known failures`_).
* Fills in states ``a`` to ``g``. States ``d`` and ``e`` are found with
  ``STASH_CTRL`` clear, so their stashes are answered and dropped and push
  no fill. States ``a`` to ``c`` and ``g`` have the stash enabled and the
  prover can stash from them, but no cover shows a fill within their depths.
  Fills are checked from state ``h``, and from reset only within the depth of
  ``bmc``. The simulation that finds state ``h`` allocates its first fill at
  step 26, past the CI depth of ``bmc`` and ``alloc``.
* The stash counters, the fill queue's age limit of 256 cycles, the share
  rule of ``FILL_SHARE`` (two partitions' fills waiting while one holds its
  share) and a stash meeting a fill already queued for its partition. These
  lie beyond the depths or need more traffic than the start states hold. The
  top-level stash tests and the bank's checkers cover them.

Prefetch fills
--------------

The prefetch tasks check the bank's side of the stride prefetcher over
prefetch fills that the prover chooses: the prefetch entry of the fill queue,
the fill pass and fill MSHR of source prefetch, their outcome reports and the
prefetched bit of the tag entry. lt_prefetch itself (the reports, the stream
table, training, issue and the throttle) is not checked here. Its unit
testbench and ``lt_prefetch_chk`` cover it.

Free prefetch fills
~~~~~~~~~~~~~~~~~~~

With the harness parameter ``PREF_FREE`` set, the script of the task applies
the Yosys ``cutpoint`` command to the three push outputs of lt_prefetch
(``pf_fill_valid``, ``pf_fill_part`` and ``pf_fill_addr`` of ``lt_l2``), so
the prover chooses a push in every cycle. The assumption ``a_pref_push``
keeps each push to what the prefetcher may send (Unit interfaces,
Prefetcher):

* at most one bank bit is set. At the proof configuration the one bank is
  the bank of every line;
* the partition is below ``NUM_CORES``;
* the line is one of the four lines of the harness;
* no push comes while ``bk_pref_busy`` of its partition is set;
* no push comes while the synchronized reset of ``lt_l2`` still holds its
  units, in which lt_prefetch is held too. A bank in that reset would lose
  the push without an outcome.

The prover can therefore push more than lt_prefetch would. It can push any
line of the harness in any cycle after the units leave reset, for either
partition, with ``PREF_CTRL`` clear, the same line again and again, and in
the two cycles after its own push that lt_prefetch still counts as busy once
the entry has been taken. No push finds its entry full, so a queue drop needs the
256-cycle age limit, which no depth reaches. ``PREF_CTRL`` is never
written, so the banks make no report and the report queues stay empty.

The start states ``p`` and ``q`` are found in the same harness (see `Start
states`_). There the script joins the cut outputs to three harness wires
driven by the inputs ``pick_pref``, ``pick_pref_part`` and
``pick_pref_line`` (``connect -set``) instead of cutting them, so that the
simulation pushes prefetch fills by the same rules, and the state tasks cut
the outputs again. ``lt_fv_stim.py`` draws these inputs only with
``--prefetch`` and keeps them at zero for the other states, so their
stimulus is unchanged.

Prefetch properties
~~~~~~~~~~~~~~~~~~~

Three properties are added, and the properties of the other tasks run over
the prefetch fills unchanged. The harness takes a fill pass's source from
the fill row of the bank (``pref_t4`` of lt_tagpipe, by hierarchical
reference). ``p_fill_alloc`` now checks the stash push only for a fill of
source stash, and its outcome check covers both sources. ``p_way_mask``
checks a prefetch fill's way against its named partition's mask as for any
fill, and ``p_alloc_mask`` does the same against the cut masks in
``pref_alloc``.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Property
     - Meaning
     - SVA twin
   * - ``p_pref_alloc``
     - a fill of source prefetch takes an MSHR only for a line that its
       partition has pushed since its last prefetch allocation of that line
     - none
   * - ``p_pref_bit``
     - every tag row that the bank writes (T5) has the prefetched bit set
       in a valid way only for a line for which a prefetch fill has taken an
       MSHR
     - ``a_pf_set_by_prefetch`` of ``lt_tagpipe_chk``, which is stronger: the
       bit rises only in the completion pass of a prefetch fill MSHR without
       a merged store, in its own way
   * - ``p_pref_outcome``
     - per partition, the outcomes of source prefetch (a T4 report with
       ``bk_ifill_evt_src`` set, or a queue drop on ``bk_pfill_qdrop``)
       never outnumber the pushes, and at most six prefetches are open
     - ``a_fill_one_outcome`` of ``lt_tagpipe_chk``, which also checks that
       no prefetch stays without an outcome

``p_pref_bit`` is one expression over the row being written, so it sees
every bit that the array stores, because every write of the tag array
writes the whole row. It does not check that the bit is cleared.
``c_pref_first_hit`` only shows that a first hit is reached. The
prefetched bit changes no response, so the coherence properties do not see
it.

Prefetch covers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Cover
     - Case
     - Properties it concerns
   * - ``c_pref_filled``
     - a fill of source prefetch takes an MSHR at T4
     - ``p_pref_alloc``, ``p_fill_alloc``, ``p_way_mask``, ``p_inclusion``,
       ``p_one_response``
   * - ``c_pref_bit_set``
     - the bank writes a tag row that holds a prefetched line
     - ``p_pref_bit``
   * - ``c_pref_first_hit``
     - a demand hit clears the prefetched bit (``bk_pref_hit_valid``)
     - ``p_pref_bit``, ``p_one_response``
   * - ``c_pref_present``
     - a prefetch fill's pass finds its line present
     - ``p_pref_outcome``, ``p_fill_alloc``
   * - ``c_pref_dropped``
     - a prefetch fill is dropped at T4 or in the queue
     - ``p_pref_outcome``, ``p_fill_alloc``
   * - ``c_free_pref_masked``
     - in the environment of ``alloc``, a prefetch fill allocates while the
       mask of its partition restricts the ways
     - ``p_alloc_mask``

Prefetch runs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Task
     - Environment
     - Purpose
   * - ``pref``
     - as ``bmc``, with free prefetch fills (``PREF_FREE``)
     - every property but ``p_alloc_mask``
   * - ``pref_alloc``
     - as ``alloc``, with free prefetch fills
     - ``p_alloc_mask`` over prefetch fills
   * - ``state_p``
     - as ``pref``, from start state ``p``
     - every property but ``p_alloc_mask``, over a prefetched line and its
       first hit
   * - ``state_q``
     - as ``pref``, from start state ``q``
     - every property but ``p_alloc_mask``, over prefetches that fill and
       that find their line present
   * - ``pref_cover``, ``pref_alloc_cover``, ``state_p_cover``,
       ``state_q_cover``
     - as the proof task of the same name
     - the covers listed for it in `Prefetch results`_, each of which must
       be reached

Start states p and q
~~~~~~~~~~~~~~~~~~~~

From reset, the first prefetch fill takes an MSHR at step 12, after the
bank's initialization and the connect sequence, and the first hit of a
prefetched line lies well past the depths that a check from reset can
afford. States ``p`` and ``q`` are searched as the other states are (see
`Start states`_), in the harness with ``PREF_FREE`` set and with prefetch
pushes drawn by the search.

.. list-table:: Start states of the prefetch tasks on this revision's RTL
   :header-rows: 1
   :widths: 8 30 62

   * - State
     - Stimulus and search
     - Content
   * - ``p``
     - prefetch pushes at 0.3 (``--prefetch``), snoops at 0.02. A tag row
       with a prefetched line written and a first hit within 10 steps.
       Found with seed 40, prefix of 27 steps
     - Both L1s hold nothing. Each has two requests open (ages 13 and 1,
       and 13 and 5). The home node lists the L2 as S on line 0. No snoop is
       open and the WBB is empty. 12 cycles without a finished request, mask
       window 48, override on partition 0 with mask 1101, so ``p_way_mask``
       checks no allocation within the depth of ``state_p``
   * - ``q``
     - prefetch pushes at 0.5, requests at 0.08, snoops at 0.02. A prefetch
       that fills and one that finds its line present within 10 steps.
       Found with seed 41, prefix of 11 steps
     - Both L1s hold nothing and have no request open. The home node lists
       the L2 as holding no line. No snoop is open and the WBB is empty. Mask
       window 64, override on partition 0 with mask 1011, so ``p_way_mask``
       checks no allocation within the depth of ``state_q``

Prefetch results
~~~~~~~~~~~~~~~~

The CI depths ran on the RTL of this revision with ``FORMAL_TASKS`` naming
the five prefetch tasks of ``make formal-ci`` and one prover run at once, on
a machine at a load of about 45. The other tasks were not run in that run.
Every property of these tasks was bounded, with no failure, and every listed
cover was reached. The full depths ran earlier, with three prover runs at
once and ``FORMAL_TIMEOUT=3000``, on an RTL of this release whose T0 took a
fill only while an MSHR above the reserve was spare (a change that was later
taken out) and on the harness before ``a_pref_push`` waited for the units to
leave reset. On this revision the full depths then ran as part of one
``make formal`` tree in two parts (a full disk stopped the first part after 22
tasks, and the other 14 ran with ``FORMAL_TASKS``), with three prover runs at
once: ``pref`` 28 bounded in 368 s, ``pref_alloc`` 24 in 170 s, ``state_p``
18 in 193 s, ``state_q`` 16 in 36 s, ``pref_cover`` reached ``c_pref_filled``
at step 12 and ``c_pref_dropped`` at step 14 in 402 s, ``pref_alloc_cover``
reached both covers at step 12 in 103 s, ``state_p_cover`` reached
``c_pref_bit_set`` at step 2 and ``c_pref_first_hit`` at step 9, and
``state_q_cover`` reached ``c_pref_filled`` at step 2 and ``c_pref_present``
at step 10. The table keeps the earlier full-depth times.

.. list-table:: Prefetch tasks
   :header-rows: 1
   :widths: 18 8 8 10 30 13 13

   * - Task
     - Depth
     - CI depth
     - Engine
     - Covers reached, with their steps
     - CI run time
     - Earlier full run
   * - ``pref``
     - 28
     - 20
     - Bitwuzla
     - none of its own (see ``pref_cover``)
     - 146 s
     - 385 s, bounded
   * - ``pref_cover``
     - 20
     - none
     - Bitwuzla
     - ``c_pref_filled`` (12), ``c_pref_dropped`` (18), on the earlier RTL
     - not run
     - both covers within 388 s, stopped before its depth
   * - ``pref_alloc``
     - 24
     - none
     - Bitwuzla
     - none of its own (see ``pref_alloc_cover``)
     - not run
     - 241 s, bounded
   * - ``pref_alloc_cover``
     - 13
     - none
     - Bitwuzla
     - ``c_pref_filled`` and ``c_free_pref_masked`` (12), on the earlier RTL
     - not run
     - 189 s
   * - ``state_p``
     - 18
     - 12
     - Yices
     - none of its own (see ``state_p_cover``)
     - 31 s
     - 286 s, bounded
   * - ``state_p_cover``
     - 14
     - 14
     - Yices
     - ``c_pref_bit_set`` (2), ``c_pref_first_hit`` (9)
     - 64 s
     - 94 s
   * - ``state_q``
     - 16
     - 12
     - Yices
     - none of its own (see ``state_q_cover``)
     - 29 s
     - 59 s, bounded, from an earlier state ``q``
   * - ``state_q_cover``
     - 13
     - 13
     - Yices
     - ``c_pref_filled`` (2), ``c_pref_present`` (10)
     - 60 s
     - 63 s, from an earlier state ``q``

From reset a prefetch fill takes an MSHR at step 12. On the RTL before the
fill-selection change, a first cover run from reset reached a prefetch
dropped at T4 at step 14 and one that found its line present at step 20.
With the change the drop came at step 18. ``pref`` checks the drop within
its CI depth of 20, and its full depth of 28 goes past all three. It
reaches no prefetched bit and no first hit, so ``p_pref_bit`` is vacuous in
``pref`` and is checked over a prefetched line only from state ``p``. The
mask windows of states ``p`` and ``q`` are still open at their depths, and
``pref`` from reset checks a prefetch allocation only against every way or
inside a mask window, so ``p_way_mask`` is vacuous for prefetch fills.
Allocation inside the mask is checked for them only by ``p_alloc_mask`` in
``pref_alloc``. ``pref_cover``, ``pref_alloc`` and ``pref_alloc_cover`` run
only in ``make formal``, because ``pref_cover`` needs 14 to 18 steps from
reset and ``pref_alloc_cover`` took 527 s at depth 16.

What the prefetch tasks leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* lt_prefetch, the banks' reports and report queues, the report drop, the
  ``PREF_*`` registers and counters, and the throttle. ``PREF_CTRL`` is never
  written.
* A queue drop. No push finds its entry full under ``a_pref_push``, and the
  256-cycle age limit lies past every depth.
* A store that merges into a prefetch fill MSHR, a prefetched line first hit
  by a store or by an upgrade, and errors or poison on a prefetched line. No
  cover shows them. The merge cannot happen at the proof configuration for
  the reason given for ``c_fill_joined_by_store`` (see `Known failures`_).
* That the prefetched bit is cleared by the first hit and by every other
  install. ``p_pref_bit`` only bounds where the bit can be set, and
  ``p_pref_outcome`` does not check that every push gets an outcome. The
  checker ``lt_tagpipe_chk`` checks both in simulation.
* More than one bank, so the rule that a push goes to the line's own bank is
  not exercised.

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
     - formula
     - the response bound of the specification at the configuration
       (53,370 cycles at the default), from acceptance to the last response
       transfer, not counting cycles in which the core holds
       ``core_rsp_ready`` low while the L2 offers it a response. A local
       parameter, computed by ``lt_request_bound``
   * - ``SNOOP_BOUND``
     - formula
     - the snoop bound of the specification at the configuration (4,432
       cycles at the default), from a snoop's acceptance to its answer, not
       counting cycles in which a core with an open request to the snooped
       line holds ``core_rsp_ready`` low while the L2 offers it a response,
       or a core that holds the line or has an unanswered probe of it holds
       ``core_prb_ready`` low against an offered probe. A local parameter,
       computed by ``lt_snoop_bound``
   * - ``MASK_SETTLE``
     - 64
     - cycles after a register write during which allocations are not
       checked against the mask, because an allocation past its mask lookup
       can still use the old mask
