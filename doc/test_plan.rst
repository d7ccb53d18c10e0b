Test plan
=========

Latur-L2 is verified at the top level by one SystemVerilog testbench
(``lt_tb``) and, for the hardest units, by six unit testbenches. The
top-level testbench drives every port from behavioral models of the L1s, the
home node with its DRAM and a peer agent, and checks every read value, every
poison bit and exactly one response per request against a transaction-level
reference model written from the interface specification. The bound checkers
of ``rtl/chk`` run in every test, including the coherence properties of the
proofs as concurrent assertions. This page maps each section of the interface
specification to the tests that exercise it and to the cover points that show
the case was reached.

Tests are named as in ``dv/tests/tests.list``, which also gives the
configuration and seed of each run (the configurations are in
``dv/tests/configs.list``). Unit tests are named by testbench and task, for
example ``tb_bank/test_snoops``. The unit testbenches are ``tb_bank`` (one
bank with its five units), ``tb_lt_mshr``, ``tb_lt_data`` (random operations
against a model of the array) and ``tb_lt_part`` (monitors, allocation and
counters against a model).

Each model of the top-level testbench draws its random choices from a stream
of its own: every L1 model, the home node, every ready-stall channel and the
input noise of the maintenance tests. The test thread and the threads it
forks share one main stream. Every stream is seeded from the test's seed and
the stream's index, so a seed reproduces a run exactly in one simulator, and
the models do not depend on the per-process generator of the simulator. A
test fails when two streams begin with the same eight draws.

Cover points
------------

The cover points are covergroups in ``dv/tb/lt_tb_cov.sv``, a module that
is bound into ``lt_tb`` and samples the block's internal signals by
hierarchical reference. They never fail a test and run in both simulators,
but only Verilator counts them (``--coverage-user``). Every bin that must be
hit is listed in ``dv/coverage/cover_points.list`` as
``<covergroup type>::<coverpoint or cross>::<bin>``, which is the name
Verilator writes into its coverage data. Cross bins are named from their
coverpoint bins joined by ``_x_``, for example
``cg_req_lookup::x_opcode_state_holders::upgrade_x_s_x_one``.

Verilator ignores ``binsof``, so a cross holds every combination of its
coverpoint bins. Combinations that cannot occur are left out of the list and
named under `Bins left out`_ with the reason.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Covergroup
     - Sampled
     - Coverpoints and crosses
   * - ``cg_req_lookup``
     - every core request pass at T4, replays included
     - opcode, L2 state of the line, other L1 holders (none, one, several
       in S, one exclusive, or a rebuilt "unknown" entry), and their cross
   * - ``cg_store_merge``
     - the first pass of a WRITE_PARTIAL at T4 that meets an MSHR of its line
       with room for its merge (a miss of stores or a fill)
     - an older request of the line parked or not, merged or parked, and
       their cross
   * - ``cg_snoop_lookup``
     - the first lookup of every snoop at T4
     - snoop type, where the line is found (WBB eviction, clean in flight,
       S copy of an upgrading MSHR, MSHR holding data, MSHR with its read
       outstanding, tag array, nowhere), L2 state, and their cross
   * - ``cg_snoop_tag``
     - snoops that find the line in the tag array alone
     - snoop type, L2 state, listed L1 holders, and their cross
   * - ``cg_snoop_wbb``
     - snoops that find a WBB entry
     - snoop type and the entry's phase (probing, WRITE_BACK not yet handed
       to the fabric port, WRITE_BACK open until COMP, and the same three
       for a clean)
   * - ``cg_ecc_error``
     - every error found, once per array and kind in each access
     - single or double, array (tag, directory, PLRU, data), clean or dirty
       line, finder (request, completion pass, snoop, probing hit, scrub,
       maintenance, victim read, recovery pass, fill pass), and their cross
   * - ``cg_maint_pass``
     - every maintenance pass at T4
     - operation (clean and clean-invalidate by address and by set/way,
       partition flush, way-disable sweep), line state, listed L1 holders,
       and the crosses of the operation with each
   * - ``cg_part_events``
     - every cycle
     - epoch end, effective mask change, override applied, override
       fallback, inter-partition eviction
   * - ``cg_queue_full``
     - every cycle while the block is open for traffic
     - each queue or buffer full, listed in `Flow control`_
   * - ``cg_backpressure``
     - every cycle out of reset
     - valid high and ready low on each channel, FCOH request waiting for its
       acknowledge, and an APB access waiting for PREADY
   * - ``cg_reset_phase``
     - each assertion of ``rst_n`` after the first
     - a request queued, an MSHR waiting for its fill, one fill beat of two
       received, a completion pending, a WRITE_BACK or WRITE_CLEAN open

A fill pass reads the tag, directory and PLRU entries of its set as a
request pass does, and counts as the finder ``fill``. Only a tag double-bit
error in a dirty way found by a fill pass, the case of ``fill_victim_error``,
is listed, because the request bins already cover the decoders that the fill
pass shares. A line counts as dirty in ``cg_ecc_error`` when its L2 state is M. For tag
and directory errors the state is that of the way in error after correction,
so an error in an invalid way counts as clean. The finder of a data error is
the data operation that read the word, and a maintenance clean reads its line
as a victim read does.

The bins that only the timed tests of ``dv/tests/lt_tests_bins.svh`` reach,
and the window each test aims at, are listed in ``dv/coverage/unhit.rst``.

Parameters and address map
--------------------------

Every top-level test runs on one of seven configurations, from 2 cores, 8
ways and one bank with 4 MSHRs per bank (``c2w8b1``) to 8 cores, 16 ways and
4 banks with 16 MSHRs per bank (``c8w16b4``). Directed tests place their
addresses by bank and set with the specification's hash (``make_addr``), and
the tests that flip bits in one bank's arrays find no error when the block
hashes otherwise. ``smoke_regs`` checks ``CONFIG`` against the build
parameters. ``PA_WIDTH`` is run at 32, 40, 44 and 48 bits only, and no
top-level configuration has fewer than 16 sets per bank.

Channel rules and the core port
-------------------------------

``lt_tb_channel_check`` checks on every channel that valid never waits for
ready and that the payload holds while valid waits. The L1 models apply
random back-pressure on RSP and PRB (``set_backpressure``), and the home node
on FREQ, FSRSP and FDAT_DN.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Feature
     - Tests
     - Cover points
   * - REQ opcodes, two-beat WRITE_BACK, WRITE_PARTIAL byte masks
     - ``smoke_read_miss``, ``smoke_write_back``, ``store_merge_miss``,
       ``rand_shared``, ``rand_private``, ``tb_bank/test_partial_store``
     - ``cg_req_lookup::cp_opcode``
   * - RSP: two beats back to back, acks beside data beats, grants
     - every test through the reference model, ``review2_c6_merged_acks``
     - ``cg_backpressure::cp_rsp``
   * - PRB: probe types, probe never overtaking a queued response
     - ``review2_c2_probe_after_hit``, ``model_px1_completion_probe``
     - ``cg_queue_full::cp_probe_queue``, ``cg_backpressure::cp_prb``
   * - PACK: prior state, M data on two beats, always accepted
     - ``tb_bank/test_shared_modified``, ``model_wb_cross_downgrade``,
       ``prot_edge_pack``
     - ``cg_backpressure::cp_pack``, which only an input held valid during
       the init sweep can hit

Fabric port
-----------

The home model serves the transactions of each line one at a time, in the
order they reach it, and follows the home-node duties of the interface
specification. A peer read sends SNP_SHARED only for a line that lists this
L2 as the owner. For a line listed as S it sends no snoop, or, with the
chance that a test sets in ``peer_read_snoop_pct``, takes the line for the
peer with SNP_INV. A peer write sends SNP_INV only for a line listed as held.
No peer transaction of a line starts while a READ_SHARED or READ_UNIQUE of
it waits on FREQ, and a test can place one peer transaction ahead of the
next request of a line once FREQ has taken it (``snoop_first``).

Before every snoop and peer transaction the model checks itself against
duties 1, 2, 9 and 10: the transaction must be the oldest on its line with
nothing else open there, no fill of the line may wait for its COMP_ACK, the
snoop must take a permission away, at most two snoops may follow a fill, and
no read of the line may wait on FREQ. It also fails a test in which a FREQ
request waits 2,000 cycles, because the specification bounds that wait
without a figure. A broken duty fails the test with the duty's number.
The model fails as well on a snoop response or snoop data that it does not
expect (a second answer, SNP_INV answered S, or data for a line that this L2
is not listed as owning), so no snoop data is dropped unchecked.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Feature
     - Tests
     - Cover points
   * - FREQ: READ_SHARED, READ_UNIQUE, WRITE_BACK, WRITE_CLEAN
     - ``smoke_read_miss``, ``evict_victims``, ``maint_clean_ops``,
       ``perf_all_miss_dirty``
     - ``cg_backpressure::cp_freq``
   * - FSNP, FSRSP, FDAT_DN: snoop answers and snoop data
     - ``rand_shared`` (peer agent), the tests under `Snoops`_,
       ``flow_snoop_tracker_full``
     - ``cg_backpressure::cp_fsnp``, ``cp_fsrsp``, ``cp_fdat_dn``,
       ``cg_queue_full::cp_snoop_tracker``
   * - FDAT_UP: fill beats, COMP beside data, always accepted
     - ``perf_all_miss``, ``perf_all_miss_dirty``, ``prot_edge_fabric``,
       ``reset_fill_offered``
     - ``cg_backpressure::cp_fdat_up``, as for PACK
   * - FCOH connect sequence
     - ``reset_first_cycle``, ``reset_mid_traffic``,
       ``review_r6_reset_outstanding``
     - ``cg_backpressure::cp_fcoh``

APB port and interrupt
----------------------

``smoke_regs``, ``part_regs`` and ``part_epoch_len`` read and write the
register map, including an unmapped address with PSLVERR.
``reset_wait_ready`` and ``maint_reset_cmd`` access the APB port during reset
and the init sweep. ``err_irq`` raises and clears ``irq_err`` through
``IRQ_ENABLE`` and ``IRQ_STATUS``. The cover point is
``cg_backpressure::cp_apb``.

``regs_reset`` reads every offset of the register map after reset and
compares it with the reset value of the register field table, for every
core, partition, bank and way group up to 8 cores, 4 banks and 16 ways, where
entries the configuration lacks must read zero. It then writes the complement
of the reset value to every read-write field, or the value that the field
table says such a write leaves, and reads each one back. It also logs one
correctable tag error, finishes one clean with a write-back, has one start
rejected, sends a COMP that no write waits for and lets one short epoch end,
and checks each result in its registers. A second reset must return every
register to its reset value and lower ``irq_err``, with the error log, the
correctable counts, the counters and the status bits emptied. The test runs
in all eight configurations. Fields whose read value the specification does
not give for a write past the configuration (``MAINT_SETWAY`` and
``MAINT_CMD.PART``) are compared only on the bits that values inside it
set.

Line states and grants
----------------------

Every row of the core request table is a combination of
``cg_req_lookup::x_opcode_state_holders``. The reference model checks the
grant and the data of every response, and the coherence checker checks one
writer or many readers and inclusion in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Feature
     - Tests
   * - RD_SHARED hit and miss, grant E or S, downgrade of an exclusive holder
     - ``smoke_hit``, ``secondary_miss``, ``rand_shared``,
       ``tb_bank/test_shared_hit_probe``
   * - RD_UNIQUE and UPGRADE, with and without data
     - ``review_r1_upgrade_snp_inv``, ``tb_bank/test_upgrade_shared_line``,
       ``tb_bank/test_upgrade_owned_line``, ``rand_shared``
   * - WRITE_PARTIAL hit and miss, stores merged into a miss
     - ``store_merge_miss``, ``review2_c6_merged_acks``,
       ``tb_lt_mshr/test_store_merge``
   * - WRITE_BACK and EVICT, data dropped when the core is no longer listed
     - ``smoke_write_back``, ``evict_race_probe``, ``model_wb_cross_*``
   * - victims: dirty WRITE_BACK, L1-held victims invalidated first
     - ``evict_victims``, ``model_wb_cross_back_inval``,
       ``tb_bank/test_held_victim``, ``rand_private``

Ordering and meeting requests
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - requests from one core to one line, WRITE_PARTIALs of several cores
     - ``rand_shared`` (reference model order check), ``store_merge_miss``
   * - WRITE_BACK racing a probe or snoop
     - ``model_wb_cross_downgrade``, ``model_wb_cross_snp_shared``,
       ``model_wb_cross_snp_inv``, ``model_wb_cross_rd_unique``,
       ``review2_c3_wb_after_snp_shared``, ``wb_held_other_readers``
   * - EVICT racing a probe
     - ``evict_race_probe``
   * - UPGRADE racing an invalidate probe or SNP_INV
     - ``review_r1_upgrade_snp_inv``, ``tb_bank/test_upgrade_snoop_race``
   * - store meeting a miss in flight
     - ``store_merge_miss``, ``order_store_behind_parked``,
       ``order_store_random``, ``tb_lt_mshr/test_store_merge``, assertions
       ``a_merge_behind_waiting`` and ``a_replay_line_head`` of
       ``lt_tagpipe_chk``, cover points
       ``cg_store_merge::x_parked_outcome::older_parked_x_parks`` and
       ``cg_store_merge::x_parked_outcome::none_x_merges``
   * - read, WRITE_BACK or EVICT meeting a miss
     - ``secondary_miss``, ``tb_lt_mshr/test_replay``
   * - request meeting a snoop in its probe phase, miss meeting a snoop on
       another line of the set
     - ``model_px2_snoop_victim``, ``snoop_hold_line`` (hits and misses of
       other lines of the set beside a snoop whose probe ack is held for 300
       cycles, timed against their unloaded times, and a miss whose override
       mask holds only the snooped line's way)
   * - maintenance or scrub pass meeting a snoop in its probe phase, on its
       line or on another line of the set
     - ``maint_snoop_probe``, ``maint_snoop_bound``
   * - request meeting an eviction or a clean of its line
     - ``review2_c5_park_freed_wbb``, ``model_clean_store``
   * - maintenance operation meeting a miss
     - ``maint_flush_partition``, ``maint_reconfig_traffic``
   * - parked requests and response slots with every MSHR taken
     - ``review_r3_parked_slots``, ``tb_bank/test_parked_slots``

``order_store_behind_parked`` fills every MSHR of bank 0 with reads whose
fills the home node holds back, and answers every other read after 30 cycles.
Core 0 then sends WRITE_PARTIALs A and B to line X around a read of X from
core 1, and C and D about 150 cycles later, where D writes the bytes of B. A
misses with no MSHR free, so the read and B park behind it. The first held
fill is let go at 51 points, so that the READ_UNIQUE of X goes out from about
35 cycles before C is accepted to 44 cycles after D. Every read of X must show
the memory value with a prefix of A, B, C and D applied in that order, and the
final line must show all four. The reference model checks the same reads with
the stores of one core in the order they were accepted.

``wb_held_other_readers`` keeps core 0's WRITE_BACK of an M line in its L1
while the line changes under it. Reads of one or two other cores take the
data through a downgrade probe, which core 0 answers M from the WRITE_BACK
(L1 duty 7), and a clean then makes the L2 line E. In a third case a
SNP_SHARED takes the data and two cores read the S line. The WRITE_BACK then
reaches an E line with one or several S holders, or an S line with several,
and must be acked with its data dropped and no fabric WRITE_BACK.

Snoops
------

Each row of the snoop table is a bin of
``cg_snoop_lookup::x_type_where_state``. ``cg_snoop_tag`` splits the
tag-array row by the L1 holders that the snoop must probe, and
``cg_snoop_wbb`` the WBB rows by the phase of the entry, which separates a
WRITE_BACK that is cancelled from one already handed to the fabric port.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Snoop finds
     - Tests
   * - a WBB entry evicting the line
     - ``model_snp_victim_probe``, ``model_snp_wbb_sent``,
       ``review_r2_snoop_slow_victim``, ``err_recover_wbb_snoops``,
       ``snoop_wbb_phases``, ``snoop_shared_victim_dirty``
   * - a clean in flight
     - ``model_clean_snp_unsent``, ``model_clean_snp_sent``,
       ``snoop_wbb_phases``
   * - the line in the tag array
     - ``rand_shared``, ``tb_bank/test_snoops``, ``snoop_shared_one_holder``
   * - the S copy of an upgrading MSHR
     - ``review_r1_upgrade_snp_inv``, ``dir_dbe_upgrade_snoop`` (SNP_INV
       only, because duty 9 sends no SNP_SHARED to a line held in S)
   * - an MSHR holding data
     - ``review_r2_snoop_dirty_collect``
   * - an MSHR with its read outstanding, or nothing
     - ``rand_shared``, ``tb_bank/test_snoops``, ``snoop_shared_read_cross``,
       ``snoop_inv_read_cross``

``snoop_wbb_phases`` sends each snoop type into three phases of a clean by
address of a line that core 0 holds in M: while the downgrade probe of the
clean is unanswered (the L2 line is still E), while the WRITE_CLEAN waits for
FREQ behind reads of other lines of the bank, and after the WRITE_CLEAN has
reached the home node, which serves the peer's transaction first. It then
snoops a victim whose invalidate probe is held, in a one-way partition. The
snoop must not be answered before the probe ack it waits for, and its answer
must carry the L1's M data (S with data for SNP_SHARED, I with data for
SNP_INV and for every victim). ``snoop_shared_read_cross`` drops a clean line
silently through a clean-invalidate, so that the home node still lists this L2
as its owner, and lets the home node serve a peer read before the L2's own
READ_SHARED of the line. The SNP_SHARED then meets the MSHR with its read
outstanding and must be answered I without data. ``snoop_shared_one_holder``
shares an E line between two cores and lets one of them evict it, so that the
SNP_SHARED finds the line E in the tag array with one core listed in S. It
must send no probe, answer S without data and leave the line S.

``snoop_inv_read_cross`` drops a clean line silently in the same way, once
from E and once from S, and lets the home node serve a peer write or a peer
read for ownership before the L2's own READ_SHARED of the line. The SNP_INV
meets the MSHR with its read outstanding and must be answered I without data,
and the fill must come after the peer transaction. ``snoop_shared_victim_dirty``
is the requirements' corner case of a fabric snoop to a line being evicted,
with the eviction held before the fabric port. FREQ ready is held low with a
read of another line in the fabric port's output register, and a miss in a
one-way partition then evicts an M line that no L1 holds, so its WRITE_BACK
waits in the WBB entry. A SNP_SHARED of the line must be answered I with data
while FREQ is still held. The WRITE_BACK is then either cancelled or sent, and
in that case the home node drops its data and says so in its COMP. These
tests send SNP_SHARED only for lines that the home node lists this L2 as
owning, as home-node duty 9 requires.

Maintenance cleans
~~~~~~~~~~~~~~~~~~

``maint_clean_ops`` runs each command on quiet lines, ``maint_flush_partition``
flushes after traffic and under waiting misses, ``maint_way_disable`` removes
ways with dirty and L1-held lines, and ``maint_reconfig_traffic`` runs all of
them while every core runs, checking that no dirty line is lost or written
back twice. A write-back that carries the data memory holds counts as a second
write-back only when no WRITE_BACK, WRITE_PARTIAL or M probe ack of the line
came after the request of its previous write, because an L1 can store the
bytes that the line already holds. ``maint_shared_holders`` runs a clean-invalidate by address on an
S line held S by two cores, a clean by set and way on an empty way and on an S
line with three S holders, and a clean-invalidate by set and way on the same
S line and on an M line that no L1 holds. The S holders get no probe from a
clean and exactly one invalidate probe from a clean-invalidate, no S line is
written to the fabric, and the M line is written back once. The cover points
are ``cg_maint_pass::x_op_state`` and ``x_op_holders``, and the clean that
meets a snoop is in ``cg_snoop_wbb``.

Internal fills
--------------

The fill tests (``dv/tests/lt_tests_fill.svh``) start each fill with a stash
of an I/O agent in the home model and judge it from the ports and the
registers: the fabric reads of the line, the grant and the data that later
reads get, the stash counters of the partition, ``HITS`` and ``MISSES``, and
the L2 state and partition ID of the line in the tag array. Every test checks
at its end that each stash sent ended in exactly one counted outcome, and
that ``HITS`` and ``MISSES`` moved only by the demand requests it made.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``fill_join_store_before``
     - A stash whose READ_SHARED waits behind other reads of its bank on
       FREQ, then a WRITE_PARTIAL to the line. The store must merge, turn the
       read into READ_UNIQUE and be acked only after the fill, and the line
       must end M in the stash's partition with the stored bytes over the I/O
       data
   * - ``fill_join_store_queued``
     - the same with a single read of another line held on FREQ, so that the
       fill's READ_SHARED waits inside the block. The specification lets the
       store merge or wait, and the test accepts either with the data and
       acks that each one gives
   * - ``fill_join_store_after``
     - A WRITE_PARTIAL that meets a fill MSHR whose READ_SHARED has gone out
       and whose fill the home node holds. The store must wait, run after the
       fill as a hit, and upgrade with READ_UNIQUE when the fill was granted
       S
   * - ``fill_join_read``
     - RD_SHARED and RD_UNIQUE that meet a fill MSHR before and after its
       READ_SHARED is sent. The read must be answered after the fill, once,
       and an RD_UNIQUE granted E, with a READ_UNIQUE only after a fill
       granted S
   * - ``fill_present_cases``
     - a stash that finds its line in the tag array, in the MSHR of a core
       miss, in the fill MSHR of an earlier stash of another partition, in a
       WBB entry whose WRITE_BACK waits on FREQ, behind a request parked for
       want of an MSHR, and under an open snoop. Each must count as present
       and leave the line to its first owner, with one fabric read
   * - ``fill_reserve``
     - stashes that flood one bank while every core misses there. At most
       ``MSHRS_PER_BANK`` - ``FILL_RESERVE`` fill reads may be open in the
       bank, and every core request must finish within the response bound
   * - ``fill_share``
     - stashes of two partitions that flood one bank. Both must get fills,
       and a partition must reach ``FILL_SHARE`` fills in flight
   * - ``fill_age_drop``
     - stashes held in the fill queue by a scrub pass in every cycle of
       their bank. A second stash of the partition must be dropped at once,
       a waiting one 256 cycles after its push, and stashes must fill again
       once the scrub passes stop
   * - ``fill_reset``
     - reset with fill reads in flight, then a stash in the first cycle in
       which the port is connected, then traffic and stashes
   * - ``fill_victim_dirty``
     - a fill that takes a dirty victim from the L2 and from an L1 in M. The
       victim must be written back once, after the back-invalidation, and
       counted in ``EVICTED_OTHERS`` of the stash's partition and
       ``EVICTED_BY_OTHERS`` of the victim's
   * - ``fill_victim_error``
     - fills whose victims hold a data double-bit error, dirty and clean, and
       a tag double-bit error. The dirty victim must leave poisoned and
       logged, the clean one without a write and read again from memory, and
       every line must read back as the reference model predicts
   * - ``fill_flush_disable``
     - a partition flush with three fills of that partition in flight, and a
       way disable of the partition's only way with its fill in flight. The
       flush must wait for the fills and remove them, and the disabled way
       must hold no line at the end

The bank testbench (``tb_bank``) also runs fills into a full WBB and beside a
parked request.

Stashing
--------

The home model sends stashes from an I/O agent under home-node duty 11: a
SNP_STASH only for a line that it does not list this L2 as holding, after the
I/O write of the line has completed. It checks that every stash is answered I
without data, and the testbench checks that a stashed line is installed in a
way of the named partition's effective mask (or of the reading core's, when
a core's miss took the line first).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``stash_each_part``
     - lines stashed into every partition, each partition with ways of its
       own. Every fill must land inside its partition's mask, count as
       filled, and leave ``HITS`` and ``MISSES`` alone. Reads from the
       partition's core must then hit, with the I/O data and no fabric read
   * - ``stash_disabled``
     - stashes with ``STASH_CTRL`` clear. Each must be dropped and counted,
       with no fabric read, and with one partition enabled only its stashes
       may fill
   * - ``stash_bad_part``
     - stashes to partitions the configuration lacks. Each must be answered,
       counted nowhere and push no fill, and must set ``STASH_BAD_PART``
       with the first snoop ID in ``PROT_ERR_INFO`` and its interrupt
   * - ``stash_counters_freeze``
     - the stash counters held by ``COUNTER_CTRL.FREEZE`` and zeroed by
       ``CLEAR``, and the unused fourth word of each partition's block
       reading zero
   * - ``perf_stash_latency``
     - the read latency of stashed lines, reported beside the unloaded hit
       latency
   * - ``rand_shared_stash``, ``err_accept_random_stash``,
       ``err_accept_multi_stash``, ``maint_reconfig_traffic_stash``
     - the random, error and reconfiguration tests with the I/O agent
       stashing into every partition. The stash counters of each partition
       must add up to the stashes sent to it

Cover points of fills and stashes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cg_fill_outcome`` is sampled at every fill pass at T4 and at every drop in
a fill queue. A present fill counts in the bin of each place where its pass
found the line, and a dropped fill in the bin of each resource it lacked.
``cg_fill_join`` is sampled at every core request pass at T4 that meets a fill
MSHR, by request kind and by whether the MSHR's READ_SHARED has gone to the
fabric port, that is once it has transferred on FREQ. ``cg_stash`` is
sampled every cycle. The table gives the tests that hit each bin in
Verilator runs with coverage (Coverage, Results).

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Bins
     - Tests
   * - ``cg_fill_outcome``: ``filled``
     - every fill and stash test
   * - ``cg_fill_outcome``: ``present_tag``, ``present_request_mshr``,
       ``present_fill_mshr``, ``present_wbb``, ``present_parked``,
       ``present_snoop``
     - ``fill_present_cases``, and the first, second and fifth also
       ``err_accept_multi_stash``
   * - ``cg_fill_outcome``: ``dropped_reserve``, ``dropped_share``
     - ``fill_share``, ``fill_reserve``
   * - ``cg_fill_outcome``: ``dropped_no_way``
     - ``err_accept_multi_stash``, ``maint_reconfig_traffic_stash``
   * - ``cg_fill_outcome``: ``dropped_no_wbb``
     - ``fill_no_wbb_entry``
   * - ``cg_fill_outcome``: ``dropped_full``, ``dropped_age``
     - ``fill_age_drop``, and ``dropped_full`` also ``fill_share``
   * - ``cg_fill_join``: ``store_x_unsent``
     - ``fill_join_store_before``
   * - ``cg_fill_join``: ``store_x_sent``
     - ``fill_join_store_after``
   * - ``cg_fill_join``: ``read_x_unsent``, ``read_x_sent``
     - ``fill_join_read``
   * - ``cg_stash``: ``cp_ctrl_drop``
     - ``stash_disabled``
   * - ``cg_stash``: ``cp_missing_part``
     - ``stash_bad_part``
   * - ``cg_stash``: ``cp_banks_one_part``
     - ``stash_count_two_banks``
   * - ``cg_stash``: ``cp_first_cycle``
     - ``stash_first_cycle``
   * - ``cg_ecc_error``: ``double_x_tag_x_dirty_x_fill``
     - ``fill_victim_error``

``stash_count_two_banks`` first queues a stash of partition 0 in bank 0 and
one in bank 1 while a scrub pass in every cycle keeps them in their queues,
then offers a second stash of partition 0 to bank 1 at 17 offsets around the
first stash's age drop, and every step must add exactly three to
``STASH_DROPPED``. In the team's simulator the full-entry drop and the age
drop never met in one cycle, because the offsets moved the second push in
steps that skip the drop's cycle. The test then sends pairs of stashes of
one partition to banks 0 and 1 back to back while a scrub pass takes every
second or third cycle, so that the first bank's fill can wait a cycle at T0
and reach T4 in the cycle of the second bank's. Each pair must add two to
``STASH_FILLED``. ``cg_stash::cp_banks_one_part`` was hit by these pairs.
``fill_no_wbb_entry`` fills all eight WBB entries
of a bank with dirty victims whose COMP the home node holds, then stashes a
line into a partition whose only way holds a dirty line. The stash must be
dropped with no fabric read and the dirty line kept, and once the COMPs are
released the same stash must fill and write the dirty line back.
``stash_first_cycle`` resets the block, queues a stash once the home node
has dropped this L2, and lets the home model offer it with the rising
``fab_coh_ack``. The stash must transfer in the first connected cycle and be
filled, and a later read must hit with the I/O data. ``fill_reset`` sends its
stash as soon as the port connects without that option, so it transfers in
the second connected cycle.

``cg_fill_join`` judges a read as sent by its transfer on FREQ. A store that
meets a fill MSHR whose read has left the MSHR but not yet transferred counts
as ``store_x_unsent`` whether it merged or waited, so the bin does not tell
the two apart.

Stride prefetcher
-----------------

The prefetcher tests run one read at a time from the L1 models and wait for
the prefetches that each read starts before the next, so that the
specification's training and issue rules give the exact lines that must be
requested and every counter that must move. A stream is trained by three
reads of one page, and with a distance of D each later read lets it request
up to D strides ahead of itself, never past the page's edge. The monitor of
``dv/tb/lt_tb_pref.svh`` counts the fabric reads that no core was waiting
for, which without stashes are the prefetches filled. The scoreboard checks
every read against the reference model, so the prefetcher must be invisible
in the data. Where the resources of a configuration can drop a prefetch,
the tests check that every prefetch ended in exactly one of
``PREF_FILLED``, ``PREF_PRESENT`` and ``PREF_DROPPED``, that every hit was
the first hit of a prefetched line, and that the hits and misses add up to
the reads.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``pref_strides``
     - streams at stride +1, -1, +8 and -8 at distance 2, each in a page of
       its own. Each line of the window must be read once from the fabric,
       ahead of the core's read of it, and no other line. The first three
       reads of a stream miss and every later read is a first hit, with
       ``PREF_FILLED``, ``PREF_FIRST_HIT``, ``HITS`` and ``MISSES`` exact
   * - ``pref_page_cross``
     - streams of stride +1 and -1 through the edge of their page. Nothing
       of the next page may be read before a core asks for it, and the next
       page must train afresh from three misses
   * - ``pref_two_streams``
     - two cores of one partition interleaving streams of stride 4 into one
       of stride 2 in one page, which must prefetch at stride 2, streams at
       offsets 0 and 40 of one page, which must request nothing, and streams
       in two pages, which must both prefetch
   * - ``pref_lru_replace``
     - four trained streams and a fifth page, which must replace the least
       recently used stream while the other three keep requesting. The
       replaced stream's first hits must count and train it again
   * - ``pref_out_of_order``
     - a trained stream at distance 4 read two lines at a time, in two banks
       and in both orders, so that the reports can arrive out of order. The
       stream must request exactly what reads one at a time would
   * - ``pref_not_demand``
     - a prefetch fill of a line in a sampled set, with the monitors on,
       which must change neither ``HITS``, ``MISSES``, ``UMON_DROPS`` nor a
       shadow-tag row, and its first hit, which must count as a hit and
       reach the monitors
   * - ``pref_disabled``
     - a stream and a burst of misses with ``PREF_CTRL`` clear, which must
       leave every prefetch counter at zero with no fabric read beyond the
       cores', one partition enabled alone, and ``EN`` cleared and set again,
       after which the stream must start empty
   * - ``pref_report_drop``
     - bursts of misses of one partition from every core in every bank,
       which must fill the report queues and count
       ``PREF_REPORTS_DROPPED``, at distance 0 and 31
   * - ``pref_present_cases``
     - prefetches at distance 1 that find their line in the tag array, in a
       core's MSHR whose fill the home node holds, in a WBB entry whose COMP
       is held, parked for want of an MSHR (the prefetch waits in its entry
       until the held fills are released, before its age drop), parked
       behind the line's WBB entry, under a snoop whose probe ack is held and
       in the fill MSHR of another partition's stash. Each must count in
       ``PREF_PRESENT`` with no fabric read of its own. A prefetch into a
       bank whose MSHRs stay held past its age drop, and one whose only way
       in its partition's mask is locked by another line's miss, must count
       in ``PREF_DROPPED`` with no fabric read
   * - ``pref_store_merge``
     - a WRITE_PARTIAL that meets a prefetch MSHR while its READ_SHARED waits
       inside the block behind reads held on FREQ, where the specification
       allows a merge (READ_UNIQUE, no first hit) or a wait (a first hit
       after the fill), and one that meets it after the READ_SHARED, which
       must wait and then count the first hit
   * - ``pref_store_first``
     - a RD_UNIQUE and a WRITE_PARTIAL of another partition as the first
       accesses to prefetched lines, granted E (first hits, and a report only
       from the prefetcher's own partition) and granted S (misses with a
       READ_UNIQUE and the bit clear after the install)
   * - ``pref_errors``
     - single-bit errors in the prefetched bit, the tag and a data word of a
       prefetched line, which must keep the bit and count the first hit, a
       tag double-bit error, which must restore the entry with the bit clear
       and count no first hit, a data double-bit error, which must count the
       first hit and refetch, and poisoned fill data, installed with the bit
       set. Each error must be logged
   * - ``pref_flush_disable``
     - a partition flush and a way disable with prefetch fills held at the
       home node. The flush must wait for them and remove every line of the
       partition, the sweep must leave no line in the disabled way, and the
       streams must survive both
   * - ``pref_reset``
     - reset with a trained stream and two prefetch fills in flight, then a
       ``PREF_CTRL`` write and a read that transfer in the first cycle after
       the init sweep. The counters must be zero, the old stream gone, and
       the new page must prefetch from its third read, or from its fourth
       when the first read's report followed the old ``PREF_CTRL`` value
   * - ``pref_max_change``
     - ``PREF_CTRL.MAX`` lowered from 31 to 8, 0 and 4 under a stream.
       ``PREF_DISTANCE`` must follow within four cycles, and lines already
       requested are not requested again
   * - ``pref_regs``
     - ``VERSION``, the fields and reset values of ``PREF_CTRL``,
       ``PREF_DISTANCE`` and the five counters at their offsets for every
       partition, the ignored writes to read-only registers, and the counters
       under ``COUNTER_CTRL.FREEZE`` and ``CLEAR``

``cg_pref_report`` is sampled every cycle in every bank. A report at the head
of a bank's queue is taken, or waits while the prefetcher takes another
bank's, and a report that finds the queue full is dropped.
``cg_pref_outcome`` is sampled at every outcome a bank reports for a
prefetch fill, one cycle after its T4, with the place where a present
prefetch found its line taken from the T4 flags of the cycle before, and at
every first hit. ``cg_pref_reset`` is sampled as reset is asserted.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Bins
     - Tests
   * - ``cg_pref_report``: ``taken``
     - every prefetcher test
   * - ``cg_pref_report``: ``waiting``, ``dropped``
     - ``pref_report_drop``
   * - ``cg_pref_outcome``: ``filled``, ``first_hit``
     - ``pref_strides`` and every stream test
   * - ``cg_pref_outcome``: ``present_tag``, ``present_mshr``,
       ``present_wbb``, ``present_parked``, ``present_snoop``
     - ``pref_present_cases``
   * - ``cg_pref_outcome``: ``dropped``, ``dropped_queue``
     - ``pref_present_cases``, and ``dropped_queue`` also
       ``pref_report_drop`` at distance 31
   * - ``cg_pref_reset``: ``cp_fills``
     - ``pref_reset``

The prefetcher never pushes into an occupied entry, so ``dropped_queue``
counts the age drops alone.

Errors and poison
-----------------

The error tests flip bits in the behavioral RAM models and check every read
against the reference model, or its poison where the model predicts it, and
the error log against the injected errors. Each row of the error table is a
set of bins of ``cg_ecc_error::x_kind_array_line_finder``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Tests
   * - SBE in any array, written back
     - ``err_sbe_random``, ``err_sbe_writeback``, ``err_sbe_dir_plru``,
       ``err_accept_random``, ``err_scrub_first``, ``err_clean_victim_sbe``,
       ``err_probing_hit_sbe``, ``err_completion_finders``
   * - DBE in a clean line found by a hit, a probing hit or a WRITE_PARTIAL
     - ``review_r4_clean_dbe_hit``, ``review_r4_clean_dbe_hit_probe``,
       ``review_r4_clean_dbe_upgrade``, ``review2_c4_partial_clean_dbe``,
       ``err_upgrade_refetch``
   * - DBE in a dirty line, poison on RSP, snoop data and WRITE_BACK
     - ``err_dbe_dirty_poison``, ``err_dirty_poison_paths``
   * - DBE found by the scrubber or a victim read
     - ``err_scrub_idle``, ``err_dbe_clean_scrub_probe``,
       ``err_dbe_clean_scrub_window``, ``err_recover_wbb_snoops``,
       ``err_clean_victim_dbe``
   * - DBE in a directory entry, during a probe and for a WRITE_BACK
     - ``err_dir_dbe_probe``, ``err_dir_dbe_writeback``,
       ``tb_bank/test_upgrade_dir_dbe_snoop``, ``dir_dbe_random``
   * - DBE in a directory entry found by a pass of another line or by the
       scrubber, and an entry rebuilt after one met by a clean or a request
     - ``dir_dbe_other_line``, ``dir_dbe_scrub_probe``,
       ``dir_dbe_clean_rebuilt``, ``err_scrub_first``,
       ``dir_dbe_rebuilt_requests``, ``dir_dbe_rebuilt_unique_m``,
       ``err_completion_finders``
   * - DBE in a tag entry, in a PLRU word, in both tag and directory
     - ``err_tag_dbe``, ``err_plru_dbe``, ``err_tag_dir_uncontained``,
       ``err_completion_finders``, ``err_scrub_plru_dbe``
   * - SBE and DBE in a request payload word, on a store hit, a store miss and
       merge, a store that replays, and a dropped WRITE_BACK
     - ``tb_bank/test_payload_errors``
   * - error log, overflow, one event per word, interrupt
     - ``errlog_clean_dbe``, ``err_log_overflow``, ``err_multi_pass``,
       ``err_dbe_clean_two_readers``, ``err_irq``
   * - SBE and DBE in a request payload word, found by the pass that applies
       the data
     - ``err_payload_sbe``, ``err_payload_dbe``, ``err_payload_replay``,
       ``err_accept_random``, ``err_accept_multi``
   * - SBE and DBE in a shadow-tag entry, and errors in a row that no access
       has written
     - ``err_shadow_ecc``, ``err_accept_random``, ``err_accept_multi``
   * - several errors at once under random traffic
     - ``err_accept_random``, ``err_accept_multi``, ``dir_dbe_random``
       (directory errors only)

``dir_dbe_random`` places each presence-vector error in a line that an L1
holds in S, E or M, or that has an open WRITE_BACK, EVICT, unique request or
read, or whose set has a miss open, with peer snoops running and sent to
about a third of the lines it corrupts. From the port history of the line it
checks that every core, the requester included, is probed for the line after
the flip and before the line is next granted to a request accepted after the
flip, and within 1,000 cycles of the poll that read the log entry. Both
checks are excused by a completion pass that may have found the error
itself, because such a pass writes the entry from what its operation knows
and probes no core. The completion must be sent no later than 100 cycles
after that poll and belong to an operation on the line accepted before the
flip: the grant of an RD_UNIQUE or UPGRADE, a WRITE_PARTIAL ack, the grant of
an RD_SHARED that probed another core, or the answer to a snoop that probed.
At the ports an RD_SHARED has probed when a probe of its line reached another
core between its acceptance and its grant, and a snoop has probed when a
probe of its line reached any core between FSNP and its answer, so a probe
sent for another operation in that window also excuses. EVICT and WRITE_BACK
acks excuse nothing, because those requests take no MSHR and probe only for
an error they find themselves. An error whose entry was rewritten without an
event is counted and not checked.

``err_scrub_first`` lets the scrubber, one pass every 4 cycles, find a
single-bit error in the tag entry and in the directory entry of an M line, in
a PLRU word and a double-bit error in the directory entry of an M line, with
no other access to those sets. It expects exactly those four log entries and
then reads every line back. ``err_clean_victim_sbe`` puts a single-bit error
in a data word of a clean line that an L1 holds in E and lets the line leave
as a victim, through a clean-invalidate, or stay through a clean. The
specification leaves open whether the L2 copy of such a line is read, so the
test accepts one correctable entry for the word or none, and exactly one when
the line stays and is read again. ``dir_dbe_rebuilt_requests`` lets core 3's
miss on another line of the set find a double-bit error in the entry of a
line, then sends RD_SHARED on S, E and M lines, RD_UNIQUE on E, UPGRADE on E
and M, WRITE_PARTIAL on E and M, EVICT on M and a WRITE_BACK held in the L1
on an S line. Each request is sent once core 3 has the fill of its miss and
the directory recovery's probe of the line, and core 3 holds its probe acks
for 150 cycles more, so the recovery cannot end before the request arrives.
Each case
expects one uncorrectable, recovered log entry of the directory, a probe of
the line on every core but the requester, and the line's last value on a
later read.

``dir_dbe_rebuilt_unique_m`` adds RD_UNIQUE on an M line to those cases. It
waits for the directory recovery's probe of the line to reach core 3, which
holds the ack, and only then sends the store from core 1, so the request
meets the entry while the recovery keeps it rebuilt. Core 1 must get no grant
before core 3's ack, every other core must be probed, and the test expects
one uncorrectable, recovered directory entry in the log and the stored value
on a later read.

``err_completion_finders`` holds the fill of a miss at the home node while
it flips bits in the entry of an M line of the same set, so the miss's
completion pass is the first pass to read the error. It flips a tag entry
once with one bit and once with two, and a directory entry with two. Each case expects one log entry of the class that the error table
gives, downgrade probes of every core for the directory error, and the
line's store read back from the L2 with no fabric read or WRITE_BACK.
``err_probing_hit_sbe`` flips one data bit of a clean line that core 0 holds
in E, then lets core 1's read probe core 0 while core 0 holds the ack. The
read must wait for the ack, get the data without a refetch, and log one
correctable entry. A later read logs nothing. ``err_clean_victim_dbe`` puts a
double-bit error in a clean line that an L1 holds in E and removes the line
as a victim in a one-way partition or by a clean-invalidate. It accepts one
uncorrectable, recovered entry or none, as ``err_clean_victim_sbe`` does, and
requires no poison, no refetch and no fabric write before a later read
fetches the line again. ``err_scrub_plru_dbe`` lets the scrubber find a
double-bit error in a PLRU word and expects one uncorrectable, recovered
entry, with the set's lines read back afterwards.

Three directed tests cover the directory recovery that starts when a pass
finds the error in the entry of a line it does not act on. Line A is held in
M by one L1, or in S by two, when two bits of its entry are flipped. In
``dir_dbe_other_line`` a core that holds neither line then reads line B of
the same set, which is in the L2 alone (a hit) or nowhere (a miss). In
``dir_dbe_scrub_probe`` the scrubber finds the error, with one pass every 4
cycles, and no core touches the set. Both expect one log entry, uncorrectable
recovered in the directory, and exactly one downgrade probe of A on every
core within 200 cycles of the rise of ``irq_err``, and in
``dir_dbe_other_line`` also within 200 cycles of the response to B. Every PRB
and RSP is ready and the L1 models answer a probe at once, so the recovery
needs one pass, the probe queue and the acks, far less than the bound. A must
go to no RSP and no FREQ, its holders are left in S, and later reads return
the data an L1 stored. The entry must then list exactly the holders: a read
from a core that never held A probes nothing and is granted S, and a store
from another such core invalidates exactly the holders and that reader.

``dir_dbe_clean_rebuilt`` starts a clean by address of A between 8 cycles
before and 32 cycles after the read of B that finds the error, in steps of 4.
The clean can meet the entry that the read wrote rebuilt, find the error
itself, or come after the recovery. Which of these a case reached cannot be
seen at the ports, so every case checks what holds for all of them. Every
core gets a downgrade probe of A and no invalidate, and A goes to no RSP and
to the fabric only as the WRITE_CLEAN of an L1's M data, which must carry the
stored value (``MAINT_STATUS.WRITEBACKS`` is 1, or 0 for S holders). The
holders are left in S, and the entry lists exactly them, checked by the same
read and store as above.

``err_payload_replay`` sends a WRITE_PARTIAL to a clean line with a
double-bit error in a data word that the store covers in part, while every
MSHR of the bank waits on a held fill. Payload word 1 is corrupted before the
store's first pass and word 2 after that pass, while the replay waits for an
MSHR. The first pass must log the data error as recovered and word 1 as
correctable, the pass that applies the store must log word 2 alone, and the
store must be acked once and read back with its data.

The request payload and shadow-tag rows have no bins in ``cg_ecc_error``.
Their tests match every event in the log against the flip that caused it.

Scrubbing, way disable and protocol errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``err_scrub_idle`` and ``tb_bank/test_scrub_errors`` run the scrubber,
``err_ce_threshold`` and ``maint_ce_disable`` disable a way by the
correctable count, and ``review_r7_disable_override_way`` and
``review_r7_disable_8c8w`` disable ways under traffic. The way-disable sweep
is the ``way_disable`` bin of ``cg_maint_pass``. Protocol errors are covered
by ``prot_err_causes``, ``prot_err_first``, ``prot_edge_fabric``,
``prot_edge_pack``, ``prot_comp_before_data`` and ``prot_same_cycle``, and
random payloads on idle channels by ``prot_idle_fields``. They have no cover
points, because each test checks its own status bits.

``err_ce_threshold_reset`` first checks that ``CE_THRESHOLD`` reads 0 after
reset. It then leaves it there and makes correctable data, tag and directory
errors on clean lines held in one way, until that way's count has reached 255
and gone 17 errors past it. After every step the way's ``CE_COUNT`` must reach
the errors made so far, capped at 255, within 64 cycles of the log showing
them and must not move on, ``WAY_ENABLE`` must keep every way, and
``IRQ_STATUS`` must read exactly ``CORRECTABLE``. Every ``CE_COUNT`` register
of every bank is read on every eighth step and at the end, and every count but
that way's must be zero. The log must hold only the correctable entries, and
the lines must keep hitting. The count is then cleared, one error makes it 1,
and ``CE_THRESHOLD`` is written to 2, so the next error must disable the way
and log a way-disabled entry. After the sweep ``IRQ_STATUS`` must read exactly
``CORRECTABLE`` and ``WAY_DISABLED`` and ``MAINT_STATUS`` must read 0, because
a sweep is no maintenance command and its lines are clean. The way's count
stays at 2, and its lines must refetch into other ways.

Partitioning and counters
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Feature
     - Tests
     - Cover points
   * - epoch allocation, floors, gains, contiguous masks
     - ``part_alloc``, ``part_few_ways``, ``tb_lt_part``
     - ``cp_epoch_end``, ``cp_mask_change``
   * - software override and its fallback
     - ``part_override``, ``review_r7_disable_override_way``
     - ``cp_override_applied``, ``cp_override_fallback``
   * - masks changed without a flush, lines outside the mask
     - ``part_shrink_hits``, ``part_disjoint``, ``part_toggle``
     - ``cp_mask_change``
   * - partition ID kept by the allocating partition
     - ``part_owner``
     -
   * - counters, freeze and clear, inter-partition evictions
     - ``part_counters``
     - ``cp_inter_partition_eviction``
   * - utility monitors and their dropped events
     - ``part_umon_drops``, ``tb_lt_part``
     -
   * - isolation ratio of at least 0.98
     - ``part_isolation``
     -

The allocation-inside-the-mask assertion (``a_alloc_mask``) checks every
miss in every test. The counter limits (2^32 - 1 and 65,535) are not reached
by any test.

Reset
-----

``reset_first_cycle`` accesses every port in the first cycle after the init
sweep, ``reset_wait_ready`` resets while transfers wait for ready,
``reset_mid_traffic`` and ``review_r6_reset_outstanding`` reset under
traffic, and ``maint_reset_cmd`` resets during a maintenance command and
starts one during reset. ``tb_bank/test_reset_in_traffic`` resets one bank.
``cg_reset_phase`` shows in which phase of a miss a reset was asserted.
``reset_fill_offered`` asserts reset while beat 1 of a fill is offered, with
a home node that keeps offering it for 40 cycles before it drops its
transactions (step 2 of the connect sequence sets no time for the drop), and
checks that FDAT_UP takes nothing in reset and in the init sweep and that the
line is read again after the connect. The reference model accepts either
value for a line whose WRITE_BACK was open at reset.

Performance
-----------

``perf_hit_latency``, ``perf_random_hits``, ``perf_random_hits_evict``,
``perf_all_miss`` and ``perf_all_miss_dirty`` measure the targets and print
each figure on a ``FIGURE`` line. ``part_isolation`` measures the isolation
ratio. The response and snoop bounds of the specification, computed from
the configuration, are checked by the testbench in every test. ``dir_dbe_random`` and
``snoop_hold_line`` also time them at the ports and print the longest of each.

Three flood tests put one set of one bank under pressure and time every
request and every snoop at the ports against the two bounds. In
``fair_snoop_flood`` every core but core 0 keeps its own lines of the set in E
or M, and the home node snoops each line away as soon as the COMP_ACK of its
fill allows, with SNP_INV or, for a third of them, SNP_SHARED. Core 0
meanwhile loads and drops two other lines of the set, so that a request of
it is nearly always waiting behind the snoops. In ``fair_request_flood`` the
other cores load, store and drop more lines of the set than it has ways,
including two lines that core 0 keeps in M and that the home node snoops in
the same way. ``fair_flood_stalls`` runs both floods with RSP and PRB
back-pressure within L1 duty 2 (ready 60% of cycles, with stretches of 20 to
120 cycles). A request is timed from its first REQ transfer to the last
transfer of its response, and a snoop from its FSNP transfer to its answer,
leaving out the L1 delays that the snoop bound does not count. Each test
fails past either bound and prints ``longest request wait N cycles`` and
``longest snoop wait N cycles``. It also fails when the flood did not take
place: fewer than 100 snoops of the flood lines, fewer than 50 requests of
core 0 to the set in the snoop flood, or fewer than a quarter of those
requests (or, in the request flood, of the snoops) meeting the other flood
while they waited.

Prefetcher performance and random traffic
-----------------------------------------

These tests measure the prefetcher's targets of the interface specification
(Performance) and run it under random traffic. Each prints its figures on a
``FIGURE`` line, and the reference model checks every read as in every other
test, so the prefetcher must stay invisible in the data.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``perf_pref_stream_up``, ``perf_pref_stream_down``
     - core 0 loads 1,536 lines through new pages, at stride +1 upwards and
       at stride -2 downwards, with ``CTRL`` zero, a 64-cycle home node and
       L1s that accept every cycle. The L1 model keeps exactly 16 loads
       outstanding, one for each request slot of the core. The run is
       made once with ``PREF_CTRL`` zero and once with ``PREF_CTRL.MAX`` 31
       for partition 0, each after a reset. The average read latency, from
       the REQ transfer to beat 0 of the data and leaving out the first page,
       must be at most half as long with the prefetcher as without it. The
       test also prints the average of the first 16 loads of each page, in
       stream order, apart from the others. The
       run with the prefetcher must count fills and first hits, and the run
       without it no prefetch at all
   * - ``part_pref_throttle``
     - core 0 (the victim) loads random lines among 16 per sampled set (one
       per way) in two sampled sets per bank, and drops each from its L1 at
       once, while core 1 streams new lines at stride +1. Both partitions
       have ``PREF_CTRL.MAX`` 31. Every step must be full before the first
       epoch end. ``PART_EPOCH`` is then written to 4,096 cycles with the
       traffic running, and at each of the next two epoch ends
       ``PREF_DISTANCE`` must read step zero for the victim and the full step
       with distance 31 for the stream. The partition model must find the
       victim's hits spread evenly (its own step zero), or the test's
       pattern failed
   * - ``part_pref_throttle_override``
     - as ``part_pref_throttle`` with an override of two ways for the
       victim, whose loads go to two lines per sampled set. The computed
       mask of the victim is far larger than two ways and its tail position
       has no hits, so the step is zero only when A comes from the
       override
   * - ``part_pref_throttle_off``
     - as ``part_pref_throttle`` with ``CTRL.PART_EN`` clear and
       ``CTRL.UMON_EN`` set, and half the ways of the last bank disabled, so
       A is half the ways. The victim's loads go to that many lines per
       sampled set. ``PART_STATUS`` counts no epoch here, so the steps are
       read 300 cycles before the end of the 4,096-cycle epoch (full) and
       104 cycles after it (zero for the victim)
   * - ``fill_pref_stash_share``
     - 64 stashes of new lines into partition 0, all in bank 0, one every
       40 to 80 cycles after the previous one was answered: first with no
       other traffic, then beside a stride +1 stream of the last core with
       its prefetcher off, then beside the same stream with its prefetcher at
       distance 31. The stream keeps at most 16 loads outstanding, and at
       most half the MSHRs of the block, because at one bank its own misses
       would otherwise hold every MSHR. Every stash must fill when alone, the prefetcher must
       fill lines, and no more stashes may be dropped beside the prefetches
       than beside the stream alone
   * - ``part_isolation_pref``
     - the isolation run of ``part_isolation`` with the aggressor's
       prefetcher at distance 31, once with the aggressor of
       ``part_isolation`` (random new lines in the victim's sets) and once
       with the aggressor streaming at stride +1 through pages that hold the
       victim's sets, which trains its prefetcher. In both the victim's hit
       rate must stay at or above 0.98 of its rate alone. The test prints
       the share of the aggressor's reports dropped, as
       ``PREF_REPORTS_DROPPED`` over the aggressor's ``MISSES`` plus
       ``PREF_FIRST_HIT``. A first hit at a replay follows a miss that has
       already reported, so the share is a lower bound
   * - ``rand_shared_pref_stash``
     - 800 random operations per core over the first half of six pages that
       map onto the same sets, with stride walks of 6 to 15 loads and stores
       (strides of +-1, +-2, +3, +4 and +-8) through the whole of those
       pages, peer traffic, the I/O agent stashing into every partition,
       every prefetcher at distance 31, and epochs of 4,096 cycles with
       partitioning and the monitors on. The stash counters must add up to
       the stashes sent, and the prefetchers must have made prefetches, and
       filled lines where a bank has 8 MSHRs or more. With 4 MSHRs per bank
       the random misses hold a bank at its fill reserve nearly all the
       time, and every prefetch can end present or dropped
   * - ``err_accept_random_pref_stash``, ``err_accept_multi_pref_stash``,
       ``maint_reconfig_traffic_pref``
     - the random error tests with the I/O agent, and the reconfiguration
       test, with every prefetcher turned on at distance 31 after each
       connect. Every 60 to 180 cycles a walk of 6 to 15 loads at a stride of
       +-1, +-2, +4 or -8 starts at a random pool line of a random core and
       stays inside its page, so that streams form. The prefetchers are
       turned off when the random traffic has run out, and no register
       command follows for 320 cycles, so that the checks at the end (a flush
       of every partition must leave every line missing) meet no prefetch
       that was already queued. The test fails when no prefetch was made

Release 1.1's figures with ``PREF_CTRL`` zero are measured by the unchanged
``perf_random_hits``, ``perf_all_miss``, ``perf_hit_latency`` and
``part_isolation``.

Flow control
------------

Each queue and buffer of the specification has a bin in ``cg_queue_full``:
the ingress queue of a core (two beats), a core's head request waiting for
its bank's credit, every request-buffer slot of one core in one bank, every
MSHR of a bank, all eight WBB entries of a bank, every request-buffer slot of
a bank parked in the replay queue, both response lines of one bank to one
core, every transaction ID of a core waiting for its ack (in the ack queue or
offered on RSP, because the oldest ack leaves the queue when it is offered), a
core's probe queue in ``lt_egress``, and all eight snoop tracker entries.
``review_r3_parked_slots`` fills the MSHRs and the response queues, and
``tb_bank/test_mshr_pressure`` the MSHRs of one bank. ``flow_ack_queue_full``
sends 32 WRITE_PARTIALs to missing lines from core 0 while it holds RSP ready
low, and ``flow_snoop_tracker_full`` sends ten SNP_SHAREDs to lines that core
0 holds in M while it holds its probe acks, so that eight wait in the tracker
and one more waits on FSNP. ``flow_probe_queue_full`` holds core 0's PRB
ready low while core 1 reads ten lines of four banks that core 0 holds in M,
so the probe queue of core 0 fills. No read may complete before its probe is
taken, and each line must then be downgraded once, with core 0's M data
going to core 1. ``flow_replay_full`` holds the fills of every MSHR of one
bank and then sends four reads from each core to other lines of that bank, so
that every request-buffer slot of the bank waits in the replay queue for a
free MSHR. No parked read may be answered or reach FREQ while the fills are
held, and each read must get one response once they are released.

Bins left out
-------------

These combinations of a cross, or bins of a coverpoint, cannot occur and are
not in the list.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bins
     - Reason
   * - ``cg_store_merge``: ``older_parked_x_merges``, ``none_x_parks``
     - a store that finds an older request of its line parked parks on the
       MSHR, and one that finds none merges
   * - ``cg_req_lookup``: state I with any holders but ``none``
     - a miss has no directory entry, so the cover point counts no holders
   * - ``cg_req_lookup``: state S with ``exclusive``
     - an L1 is granted E only on an E or M line, and a snoop that turns a
       line S clears the exclusive flag
   * - ``cg_snoop_lookup``: ``wbb_victim`` with S, E or M
     - an evicted line has left the tag array
   * - ``cg_snoop_lookup``: ``wbb_clean`` with I or S
     - a clean holds its line in the tag array, and only an E line probed
       for an exclusive L1 or an M line takes a WBB entry
   * - ``cg_snoop_lookup``: ``mshr_s_copy`` with I, E or M, and ``mshr_read``
       with S, E or M
     - the S-copy row needs the line in S, and a miss MSHR has no copy. The
       refetch of a probing hit's clean line after a DBE, which the snoop
       table also answers by the S-copy row, is counted there only when the
       line is S, because its state while it refetches is left to the design
   * - ``cg_snoop_lookup``: ``mshr_data`` with I or S
     - the home node sends no snoop between a fill and its COMP_ACK, so an
       MSHR holding data meets a snoop only while a hit probes, and a probing
       hit is on an E or M line
   * - ``cg_snoop_lookup``: ``tag`` and ``nowhere`` with the states they
       exclude
     - by definition
   * - ``cg_snoop_tag``: S with ``exclusive``
     - as for ``cg_req_lookup``
   * - ``cg_snoop_lookup``: ``snp_shared_x_tag_x_s`` and
       ``snp_shared_x_mshr_s_copy_x_s``. ``cg_snoop_tag``: SNP_SHARED on S
       with ``none``, ``one`` and ``several``
     - home-node duty 9 sends SNP_SHARED only for a line that the home node
       lists this L2 as owning, and a line that this L2 holds in S is listed S,
       because it was filled with DATA_S or lowered by an earlier SNP_SHARED.
       The refetch of a probing hit's clean line, which the snoop table also
       answers by the S-copy row, counts here only in S, and the block keeps
       that line in E while it refetches. The RTL keeps these rows of the
       snoop table for a home node that does not follow duty 9
   * - ``cg_snoop_wbb``: ``victim_clean``
     - a clean victim leaves the WBB in the cycle its last probe ack arrives
       unless its own data read is still in the data pipe, and that window
       cannot be aimed at from the ports
   * - ``cg_ecc_error``: PLRU with a clean or dirty line, tag, directory and
       data with no line
     - a PLRU word belongs to a set, not a line
   * - ``cg_ecc_error``: tag, directory and PLRU found by a probing hit or a
       victim read
     - these finders are data reads. The lookup that chose the victim finds
       its tag and directory errors as a request
   * - ``cg_ecc_error``: data found by a completion pass or a maintenance
       pass, and a clean line found by a snoop
     - a completion pass writes the line without reading it, a maintenance
       clean reads it as a victim read, and a snoop reads the data array only
       for an M line
   * - ``cg_fill_join``: ``other`` with ``unsent`` and ``sent``
     - an UPGRADE, WRITE_BACK or EVICT comes from an L1 that holds the line,
       and by inclusion no L1 holds a line that a fill MSHR is bringing in
   * - ``cg_ecc_error``: any array found by a recovery pass
     - a recovery pass follows the access that found the error within a few
       cycles, and the testbench flips bits only between accesses that it
       controls
