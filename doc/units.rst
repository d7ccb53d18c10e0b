Unit interfaces
===============

This page gives the signals that pass between the cluster units and the
banks for reliability, maintenance and partitioning. What is visible at the
block's ports is in the interface specification. Widths use the names of the
include files (``LA_W``, ``SET_W``, ``WAY_W``, ``PART_W``, ``CORE_W``), and
every bus of per-bank signals is flattened with bank *b* in bits
``[b*W +: W]``. Every channel here is valid/ready in the sense of the
specification's channel rules unless the table says it is a pulse or a level.

Maintenance passes
------------------

lt_maint sends each bank one pass per line to be cleaned or removed. A pass
names a line either by address (looked up in every way, like a request) or
by set and way. The bank takes it at T0 at the lowest priority, shared
round-robin with scrub passes, and selects a waiting pass within 16 cycles.
Its result comes back at T4 of that pass, in the order the bank took the
passes.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``bk_mnt_valid``, ``bk_mnt_ready``
     - in, out
     - 1
     - a pass is offered, and taken at T0
   * - ``bk_mnt_op``
     - in
     - ``MNT_OP_W``
     - ``MNT_CLEAN`` or ``MNT_CLEAN_INV``
   * - ``bk_mnt_by_addr``
     - in
     - 1
     - 1: find ``bk_mnt_addr`` in any way. 0: act on ``bk_mnt_set`` and
       ``bk_mnt_way``
   * - ``bk_mnt_addr``
     - in
     - ``LA_W``
     - line address
   * - ``bk_mnt_set``, ``bk_mnt_way``
     - in
     - ``SET_W``, ``WAY_W``
     - set and way
   * - ``bk_mnt_part_en``, ``bk_mnt_part``
     - in
     - 1, ``PART_W``
     - act only when the line's stored partition ID equals ``bk_mnt_part``
       (partition flush)
   * - ``bk_mnt_res_valid``
     - out
     - 1
     - pulse, one per pass taken, at its T4
   * - ``bk_mnt_res_code``
     - out
     - ``MNT_RES_W``
     - ``MNT_RES_DONE``: nothing to do (invalid way, no match, partition
       differs, or a clean line that needs no WRITE_CLEAN and no probe).
       ``MNT_RES_STARTED``: the line went to a WBB entry (or, for a clean,
       is locked with a WBB entry) and finishes on its own.
       ``MNT_RES_RETRY``: the line or way is held by an MSHR, a probing snoop,
       a WBB entry or a clean in flight, or the WBB is full. lt_maint offers
       the same pass again later
   * - ``bk_mnt_wb_sent``
     - out
     - 1
     - pulse: a WBB entry started by a maintenance pass handed its
       WRITE_BACK or WRITE_CLEAN to the fabric port (counted in
       ``MAINT_STATUS.WRITEBACKS``)
   * - ``bk_mnt_pending``
     - out
     - 1
     - level: a pass is in T0 to T4, or a WBB entry or lock started by a
       maintenance pass has not yet been freed (probe acks, COMP)
   * - ``bk_way_enable``
     - in
     - ``NUM_WAYS``
     - level: ways that take part in lookup, scrubbing and error counting.
       A way leaves it only after its disable sweep has ended, and its
       lines are then all invalid

A clean-invalidate pass on a valid line evicts it like a victim: L1 copies
are invalidated, dirty data (L2 or L1) leaves as WRITE_BACK, and the entry is
freed at COMP. It counts in no partition counter. A clean pass follows the
specification's Maintenance cleans section.

A clean that meets a rebuilt directory entry (every core listed, exclusive
flag set) clears the exclusive flag at its first pass and keeps its WBB
entry until its merge pass, which then runs even without L1 dirty data. The
merge pass lists only the cores whose probe ack had a prior state other
than I.

A line that is being filled counts as held by its MSHR, so a pass on it
returns ``MNT_RES_RETRY`` until the MSHR completes. This is how an operation
covers every line that was valid or being filled when it was accepted.

Scrub passes
------------

lt_ras keeps the scrub position of each bank and offers one pass per
``SCRUB_CTRL.INTERVAL`` cycles.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``bk_scrub_valid``, ``bk_scrub_ready``
     - in, out
     - 1
     - a scrub pass is offered, and taken at T0
   * - ``bk_scrub_set``, ``bk_scrub_way``
     - in
     - ``SET_W``, ``WAY_W``
     - set to read, and way whose data is read when it holds a valid line

A scrub pass reads and corrects the set's tag, directory and PLRU entries
like any lookup, and writes back what it corrected. When the way is valid,
enabled and not held by an MSHR, WBB entry, clean or snoop in its probe
phase, its data goes through the data pipe. A single-bit error is written
back corrected. A clean line with a double-bit error is invalidated through
the WBB without a refetch, and a dirty line is rewritten poisoned.

Bank events
-----------

Each bank reports at T4, as pulses, the events that the counters and the
utility monitors take.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``bk_evt_valid``
     - out
     - 1
     - first lookup of RD_SHARED, RD_UNIQUE, UPGRADE or WRITE_PARTIAL
   * - ``bk_evt_hit``, ``bk_evt_miss``
     - out
     - 1
     - exactly one is set with ``bk_evt_valid``, as the ``HITS`` and
       ``MISSES`` counters define them
   * - ``bk_evt_part``, ``bk_evt_core``
     - out
     - ``PART_W``, ``CORE_W``
     - partition and core of the request
   * - ``bk_evt_addr``
     - out
     - ``LA_W``
     - line address of the request
   * - ``bk_evt_evict_valid``
     - out
     - 1
     - an allocation of a core request chose a valid victim line
   * - ``bk_evt_evict_owner``, ``bk_evt_evict_part``
     - out
     - ``PART_W``
     - stored partition ID of the victim, and partition of the allocating
       request. lt_csr counts only when they differ

Error events
------------

Each bank sends one event per entry or data word in error to lt_ras,
through a valid/ready channel. lt_ras takes at most one event per cycle over
all banks, round-robin, and is ready whenever it is not taking another
bank's event. A bank never drops an event. It keeps the errors found by a
pass, by the data pipe and in a request's payload in three queues, serves
them in turn, and holds new passes at T0 while one of them could overflow,
which costs nothing while errors are rare.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``bk_err_valid``, ``bk_err_ready``
     - out, in
     - 1
     - one error event
   * - ``bk_err_class``
     - out
     - ``ERR_CLASS_W``
     - log class (``ERR_CORRECTABLE`` to ``ERR_UE_UNCONTAINED``)
   * - ``bk_err_array``
     - out
     - ``ERR_ARRAY_W``
     - ``ARR_TAG``, ``ARR_DIR``, ``ARR_PLRU``, ``ARR_DATA``,
       ``ARR_TAG_AND_DIR`` or ``ARR_PAYLOAD``
   * - ``bk_err_set``, ``bk_err_way``, ``bk_err_word``
     - out
     - ``SET_W``, ``WAY_W``, 3
     - location. Way and word are 0 where the array has none
   * - ``bk_err_syndrome``
     - out
     - 8
     - syndrome of the decode, zero-extended

lt_data lists the set, way and logged words of the last four lines that a
read left unwritten with words in error (a clean line with a DBE). A later
read of a listed line reports only its other words in error and adds them to
the list, and a write of the line takes it off.

Every correctable event of the tag, directory or data array adds one to the
``CE_COUNT`` of its bank and way, also when the log is full.

The request buffer reads a request's payload at T2 and corrects it at T3,
so T4 and the data pipe and MSHRs behind it take corrected data. A word with
a DBE leaves T3 with all eight mask bits and its poison bit set. The pass
that applies the data is known only at T4, so its payload events reach the
error queue at T5. Each request-buffer slot keeps the words it has logged
until a new request takes the slot, so a store that the data pipe sends back
to replay does not log the same word twice.

The request payload RAM of each bank (``u_tagpipe.u_rbuf.u_payload_ram``)
has one row per request-buffer slot. Word *w* of the payload is the code
word at bits ``[w*PAYLOAD_WORD_CODE_W +: PAYLOAD_WORD_CODE_W]``, which holds
the data, then the word's eight byte-mask bits, then its poison bit, and the
check bits on top. The shadow-tag RAM of lt_umon (``u_umon.u_shadow``) has
one row per core and sampled set, at row ``core * ROWS_PER_CORE + r``, where
*r* is ``{bank, set >> STRIDE_BITS}`` (only the set bits when there is one
bank, and every set is sampled when the cache has 32 or fewer). The entry at
stack position *p* (0 for the most recently used) is the code word at bits
``[p*SHADOW_CODE_W +: SHADOW_CODE_W]``, which holds the partial tag, then
the valid bit, and the check bits on top.

lt_umon sends its shadow-tag events on a channel of its own with the same
fields and a bank field (``umon_err_valid``, ``umon_err_ready``,
``umon_err_class``, ``umon_err_bank``, ``umon_err_set``, ``umon_err_way``,
``umon_err_word``, ``umon_err_syndrome``). The array is always
``ARR_SHADOW``, the way is the entry's position and the word is the core.
lt_ras serves it in the same round-robin as the banks. The monitor keeps its
events in a small queue and, when that queue is full, holds its update
pipeline, which only delays sampled events and so can drop them at its input
queue as it does under load.

The monitor updates a row in four stages. Stage 0 takes one sampled event
and reads its row, stage 1 checks and corrects the row's entries, stage 2
compares the tag with the row, and stage 3 writes the updated row back with
new check bits and counts the hit. An entry with a double-bit error is
invalid from stage 1 on. An event in stage 2 takes its row from stage 3 when
an event of the same row is there, or else from the row written in one of
the two cycles before, and not from its own read. It then reports no error
of that read, because the newer copy replaces it, so a bit flipped in a row
while an event of that row is in stages 1 to 3 is overwritten without an
event. Stage 3 sends one event per entry in error, the lowest position
first, to a queue of four events. It holds every stage for one cycle per
event beyond the first and while that queue is full.

Directory recovery
------------------

Every pass decodes the directory entries of all ways of its set. When it
finds a DBE, it writes the entry rebuilt (every core listed, exclusive flag
set) and puts the set, with a mask of the ways in error, into the bank's
recovery queue (lt_dir_recover), which holds eight entries. The queue feeds
recovery passes, one way of its head entry at a time, as internal passes by
set and way. A recovery pass comes after the merge and finish passes of
cleans and after the scrub recovery, in the bank's single internal-pass
register.

At T4 a recovery pass acts on its way as follows:

- When the way holds a line whose entry is still rebuilt and no MSHR, clean
  or snoop probe phase holds the way, it allocates an MSHR with the opcode
  ``OP_DIR_RECOVER``. The MSHR reads the line into its buffer and sends a
  downgrade probe to every core. It sends no fabric request and no
  response, and its completion pass writes the entry from the acks (every
  core whose prior state was not I, exclusive flag clear). When an ack
  brought M data, the completion writes it into the line, which becomes M.
  When the read of a clean line finds a data DBE and no ack brings the
  whole line, the MSHR refetches it with READ_SHARED after its probes, as
  an EVICT on a rebuilt entry does.
- Otherwise nothing is done. A held line is left to the probe round of the
  operation that holds it, and a line that has left or whose entry has been
  written since is no longer in doubt.

The way then leaves the queue entry, and any DBE that the recovery pass
found in its own set is added to the entry.

MSHR for a recovery
~~~~~~~~~~~~~~~~~~~

While the queue is not empty, the recovery takes the next free MSHR that no
parked request holds, ahead of the parked requests that wait for any MSHR,
and keeps it until a recovery pass allocates it or the queue runs empty. The
replay queue counts this MSHR with its own reservations, so other passes see
one MSHR fewer for that time. A recovery pass is offered only while it holds
the MSHR, so its T4 always finds one. No MSHR is set aside while no recovery
waits, so all 48 misses can be in flight otherwise.

The reservation replaces a first design in which new requests were held at
T0 after a recovery pass had found no MSHR. That design starved the recovery
under load, because the MSHRs freed in the meantime went to parked requests,
and it could deadlock: with every free MSHR reserved for a woken request, the
recovery was never offered, the held scrub pass became urgent and an urgent
pass blocks wakes at T0, so the woken requests never took their MSHRs. The
trace of ``err_accept_multi`` (``c2w8b1``, seed 1) shows this state, with
all four MSHRs of the bank free and reserved for woken requests. A
recovery with no MSHR, run as an internal snoop through the snoop probe
phase, was not chosen. It would need a probe issuer, an ack buffer and a
completion row of its own in the snoop path, and that completion row would
have to write ack data into the line. The MSHR path already does all of this
for an EVICT on a rebuilt entry, and changes the T4 decision only in the
fields of a new MSHR, away from the directory write row.

Queue room
~~~~~~~~~~

A bank holds new requests, request-buffer recoveries, maintenance passes and
scrub passes at T0 while fewer queue entries are free than the passes in
flight plus two. MSHR and snoop completions, snoop lookups, wakes and
internal passes are never held, because the queue drains through recovery
passes, which wait for the MSHR that a completion frees. A maintenance or
scrub pass held this way does not count as waiting for the T0 starvation
rule, so that it cannot hold back the wakes that free reserved MSHRs.

The bank checker carries these rules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``a_rec_never_lost``
     - no DBE is found while the queue is full
   * - ``a_rec_bound``
     - a waiting recovery reaches the T4 of a recovery pass within 64
       cycles (``REC_WAIT_BOUND``), counting only cycles in which it holds
       its MSHR or an unreserved MSHR is free
   * - ``a_rec_reserved``
     - a recovery allocates only the MSHR kept for it
   * - ``a_rec_round``
     - a recovery pass on a rebuilt entry that no operation holds downgrades
       every listed core
   * - ``a_rebuilt_closed_by_round``
     - the completion pass of every MSHR or snoop writes an entry that is
       not rebuilt

Reliability, maintenance and partitioning
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Signal
     - From, to
     - Meaning
   * - ``ras_disable_valid``, ``mnt_disable_ready``, ``ras_disable_bank``,
       ``ras_disable_way``
     - lt_ras, lt_maint
     - a way whose correctable count reached ``CE_THRESHOLD`` asks for its
       disable sweep. lt_maint takes it when no command or sweep is running
   * - ``mnt_disable_started``
     - lt_maint, lt_ras
     - with the handshake: 1 when the sweep starts, 0 when it is refused
       (last enabled way, or the way is already disabled). lt_ras logs a
       way-disabled entry and sets ``IRQ_STATUS.WAY_DISABLED`` only for 1
   * - ``mnt_alloc_ways``
     - lt_maint, lt_part
     - per bank, the ways allocation may use: the enabled ways less any way
       whose disable has started. It changes before a sweep starts
   * - ``mnt_way_enable``
     - lt_maint, banks and lt_csr
     - per bank, ``bk_way_enable`` and the value ``WAY_ENABLE`` reads
   * - ``mnt_ce_clear``
     - lt_maint, lt_ras
     - pulse per bank and way, laid out like ``mnt_way_enable``: a ``WAY_ENABLE``
       write enabled the way again, and lt_ras clears its correctable count
   * - ``part_eff_mask``
     - lt_part, banks and lt_csr
     - per bank and partition, ``NUM_WAYS`` bits each, partition *p* of bank
       *b* at ``[(b*NUM_CORES+p)*NUM_WAYS +: NUM_WAYS]``

A bank takes the partition ID that lt_ingress captured from ``CORE_PART``
when the core port accepted the request. A miss chooses its victim at T3 of
the pass that allocates it, from ``part_eff_mask`` of that partition as it
stands in that cycle, ANDed with ``bk_way_enable``, and allocates that way at
T4. A mask value therefore holds for every allocation whose T3 falls in a
cycle that presents it. When the result leaves no way, the miss allocates
nothing and parks until an MSHR of its set or a WBB entry is released, or a
snoop of its set ends its probe phase. lt_part never presents such a mask,
because it applies the fallbacks of the specification's Partitioning section.

lt_maint waits 128 cycles after changing ``mnt_alloc_ways`` before the first
pass of a disable sweep. lt_part needs up to 64 of them to apply the new
masks, and the rest let an allocation made with the old mask leave the
pipeline. An MSHR that chose the way before that holds it, and the sweep's
pass on it retries until the MSHR completes.

lt_part registers ``part_eff_mask`` from ``mnt_alloc_ways`` of the cycle
before, so a way leaves every mask one cycle after it leaves
``mnt_alloc_ways``, well inside those 64 cycles. The bank's rerun of the
allocation follows within 40 cycles.

Utility monitors and allocation
-------------------------------

lt_umon keeps the hit counters in flops and lt_part reads them directly. An
allocation run first sums the counters of each partition's cores, one stack
position per cycle, into a table of gains. One engine per bank then hands out
the floors (one floor level per cycle) and the remaining ways (one way per
cycle) and forms the masks, so every bank finishes within 40 cycles of the
run's start.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Signal
     - From, to
     - Meaning
   * - ``umon_hit_count``
     - lt_umon, lt_part
     - ``UMON_CNT_W`` bits per core and stack position, core *c* position
       *k* at ``[(c*NUM_WAYS+k)*UMON_CNT_W +: UMON_CNT_W]``
   * - ``part_halve``
     - lt_part, lt_umon
     - pulse: halve every hit counter, in the cycle after the epoch's sum has
       read the last position. A hit counted in the same cycle is added
       after the halving

Register block
--------------

lt_csr decodes APB, keeps the read-write registers and drives their values
to the units as levels. Writes that start something reach the units as
one-cycle pulses. The units keep their own state and counters and lt_csr
reads them back.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Signal
     - To, from
     - Meaning
   * - ``csr_part_en``, ``csr_umon_en``
     - lt_part, lt_umon
     - ``CTRL`` bits
   * - ``csr_override_en``, ``csr_override_mask``
     - lt_part
     - ``PART_OVERRIDE`` per partition
   * - ``csr_floor``
     - lt_part
     - ``PART_FLOOR`` per partition, ``FLOOR_W`` each
   * - ``csr_epoch_len``, ``csr_epoch_restart``
     - lt_part
     - ``PART_EPOCH``, and a pulse on each write to it
   * - ``part_fallback``, ``part_epochs``, ``part_busy``
     - from lt_part
     - ``PART_STATUS`` fields and ``STATUS.PART_BUSY``
   * - ``umon_drops``
     - from lt_umon
     - ``UMON_DROPS``. lt_umon clears it on ``csr_counter_clear``
   * - ``csr_counter_clear``, ``csr_counter_freeze``
     - lt_csr_counters, lt_umon
     - ``COUNTER_CTRL.CLEAR`` pulse and ``FREEZE`` level
   * - ``cnt_value``
     - from lt_csr_counters
     - ``PART_CNT_KINDS`` counters of ``PART_CNT_W`` bits per partition,
       counter *k* of partition *p* at ``[(p*4+k)*32 +: 32]``
   * - ``cnt_stash_value``
     - from lt_csr_counters
     - ``STASH_CNT_KINDS`` stash counters of ``PART_CNT_W`` bits per
       partition, counter *k* of partition *p* at ``[(p*3+k)*32 +: 32]``
   * - ``cnt_pref_value``
     - from lt_csr_counters
     - ``PREF_CNT_KINDS`` prefetch counters of ``PART_CNT_W`` bits per
       partition, counter *k* of partition *p* at ``[(p*5+k)*32 +: 32]``
   * - ``csr_stash_enable``
     - lt_fabric
     - ``STASH_CTRL.ENABLE``, one bit per partition
   * - ``csr_scrub_en``, ``csr_scrub_interval``, ``csr_ce_threshold``
     - lt_ras
     - ``SCRUB_CTRL`` and ``CE_THRESHOLD``
   * - ``csr_errlog_pop``, ``csr_errlog_ovf_clear``
     - lt_ras
     - pulses: a write to ``ERRLOG_POP``, a write of 1 to
       ``ERRLOG_STATUS.OVERFLOW``
   * - ``csr_ce_clear``, ``csr_ce_clear_bank``, ``csr_ce_clear_group``
     - lt_ras
     - pulse on a write to ``CE_COUNT[b][g]``, with b and g
   * - ``ras_errlog_count``, ``ras_errlog_overflow``, ``ras_errlog_data0``,
       ``ras_errlog_data1``, ``ras_ce_count``
     - from lt_ras
     - ``ERRLOG_*`` read values, and the counts, 8 bits per bank and way
   * - ``ras_irq_set``
     - from lt_ras
     - ``IRQ_W`` pulses for the bits lt_ras owns (``CORRECTABLE`` to
       ``UE_UNCONTAINED``, ``WAY_DISABLED``, ``LOG_OVERFLOW``)
   * - ``csr_way_enable_wr``, ``csr_way_enable_bank``,
       ``csr_way_enable_data``
     - lt_maint
     - pulse on a ``WAY_ENABLE`` write, with bank and value
   * - ``csr_maint_start``, ``csr_maint_op``, ``csr_maint_part``,
       ``csr_maint_addr``, ``csr_maint_set``, ``csr_maint_way``,
       ``csr_maint_bank``
     - lt_maint
     - pulse on a write with ``MAINT_CMD.START``, with the command registers
       as they stand after that write
   * - ``csr_maint_done_clear``, ``csr_maint_rej_clear``
     - lt_maint
     - W1C pulses of ``MAINT_STATUS``
   * - ``mnt_busy``, ``mnt_done``, ``mnt_rejected``, ``mnt_writebacks``,
       ``mnt_done_set``
     - from lt_maint
     - ``MAINT_STATUS`` fields, and a pulse that sets
       ``IRQ_STATUS.MAINT_DONE``

Maintenance decision module
---------------------------

lt_tp_mnt makes the T4 decision of every OPK_MAINT pass (scrub, maintenance
by address, maintenance by set and way, and the recover pass that invalidates
a clean line after a scrub finds a double-bit error). lt_tp_decide drives the
T4 command bus from its outputs for those passes. The tag and directory rows
it receives are already corrected, and lt_tp_decide writes them back whenever
the pass found an error, so the module only changes the ways it acts on.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``mnt_valid_t4``
     - in
     - 1
     - an OPK_MAINT pass is at T4
   * - ``mnt_sub_t4``
     - in
     - ``MNT_SUB_W``
     - ``MNT_SUB_SCRUB``, ``MNT_SUB_ADDR``, ``MNT_SUB_SET_WAY`` or
       ``MNT_SUB_RECOVER``
   * - ``mnt_op_t4``, ``mnt_way_t4``
     - in
     - ``MNT_OP_W``, ``WAY_W``
     - operation (``MNT_CLEAN_INV`` for a recover pass) and named way
   * - ``mnt_part_en_t4``, ``mnt_part_t4``
     - in
     - 1, ``PART_W``
     - partition filter of the pass
   * - ``addr_t4``
     - in
     - ``LA_W``
     - line address of an address pass, else the set alone
   * - ``tag_row_t4``, ``dir_row_t4``
     - in
     - ``NUM_WAYS`` entries
     - corrected tag and directory rows of the set
   * - ``fix_t4``
     - in
     - 1
     - the pass found an error in an enabled way
   * - ``tag_sbe_t4``, ``tag_dbe_t4``, ``dir_sbe_t4``, ``dir_dbe_t4``
     - in
     - ``NUM_WAYS``
     - errors found per enabled way
   * - ``hit_t4``, ``hit_way_t4``
     - in
     - 1, ``WAY_W``
     - matching way of an address pass, or the named way and whether it is
       valid
   * - ``locked_t4``
     - in
     - ``NUM_WAYS``
     - ways of the set that an MSHR targets, a clean in flight keeps, or a
       snoop in its probe phase keeps
   * - ``cam_mshr_t4``, ``cam_wbb_t4``
     - in
     - ``M``, ``WBB_ENTRIES``
     - MSHRs and WBB entries that hold the pass address
   * - ``mshr_state``
     - in
     - ``M`` states
     - state of every MSHR
   * - ``ev_free_any``, ``ev_free_idx``
     - in
     - 1, ``WBB_IDX_W``
     - a free WBB entry and its index
   * - ``ev_probing``, ``ev_dirty``
     - in
     - ``WBB_ENTRIES``
     - WBB entries that wait for probe acks, and that hold dirty data
   * - ``dat_free``
     - in
     - ``DAT_FREE_W``
     - free data-pipe queue places
   * - ``ev_clean``, ``ev_clean_addr``, ``ev_clean_way``
     - in
     - ``WBB_ENTRIES``, ``LA_W`` and ``WAY_W`` each
     - WBB entries that are cleans in flight, with their line and way
   * - ``ev_ipass_kind``, ``ev_ipass_idx``, ``ev_ipass_addr``
     - in
     - ``IPASS_KIND_W``, ``WBB_IDX_W``, ``LA_W``
     - what the internal pass in the pipe does (``IPASS_RECOVER``,
       ``IPASS_MERGE`` or ``IPASS_FINISH``), its WBB entry and line
   * - ``ev_pass_data_t4``, ``ev_pass_poison_t4``
     - in
     - ``LINE_W``, ``LINE_WORDS``
     - data of that WBB entry
   * - ``mnt_tag_wr_t4``, ``mnt_tag_row_t4``
     - out
     - 1, ``NUM_WAYS`` entries
     - write the tag row
   * - ``mnt_dir_wr_t4``, ``mnt_dir_row_t4``
     - out
     - 1, ``NUM_WAYS`` entries
     - write the directory row
   * - ``mnt_wbb_alloc_t4``, ``mnt_wbb_addr_t4``, ``mnt_wbb_dirty_t4``,
       ``mnt_wbb_drop_t4``, ``mnt_wbb_probe_cores_t4``, ``mnt_wbb_kind_t4``
     - out
     - 1, ``LA_W``, 1, 1, ``NUM_CORES``, ``WBB_KIND_W``
     - allocate WBB entry ``ev_free_idx``
   * - ``mnt_wbb_way_t4``, ``mnt_wbb_mnt_t4``
     - out
     - ``WAY_W``, 1
     - way of the allocated line, and the allocation comes from a
       maintenance pass
   * - ``mnt_ipass_done_t4``, ``mnt_wbb_merged_t4``, ``mnt_wbb_finish_t4``,
       ``mnt_wbb_pass_idx_t4``
     - out
     - 1, 1, 1, ``WBB_IDX_W``
     - the internal pass has run, merged its WBB entry back into the line, or
       finished that entry
   * - ``mnt_probe_t4``, ``mnt_probe_issuer_t4``, ``mnt_probe_cores_t4``,
       ``mnt_probe_type_t4``
     - out
     - 1, ``PRB_ISSUER_W``, ``NUM_CORES``, 1
     - start a probe
   * - ``mnt_dop_valid_t4``, ``mnt_dop_kind_t4``, ``mnt_dop_way_t4``,
       ``mnt_dop_idx_t4``, ``mnt_dop_dirty_t4``
     - out
     - 1, ``DOP_W``, ``WAY_W``, ``IDX_W``, 1
     - queue a data-pipe operation
   * - ``mnt_wbb_way_t4``, ``mnt_wbb_mnt_t4``
     - out
     - ``WAY_W``, 1
     - way of the line in a clean entry, and an entry started by the
       maintenance port (it counts in ``bk_mnt_pending`` and
       ``bk_mnt_wb_sent``)
   * - ``mnt_dop_scrub_t4``, ``mnt_dop_data_t4``, ``mnt_dop_mask_t4``,
       ``mnt_dop_poison_t4``
     - out
     - 1, ``LINE_W``, ``LINE_W/8``, ``LINE_WORDS``
     - a scrub read, and the line a merge pass writes
   * - ``mnt_ipass_done_t4``, ``mnt_wbb_merged_t4``, ``mnt_wbb_finish_t4``,
       ``mnt_wbb_pass_idx_t4``
     - out
     - 1, 1, 1, ``WBB_IDX_W``
     - the internal pass ended, and the clean entry whose merge or finish
       it was
   * - ``bk_mnt_res_valid``, ``bk_mnt_res_code``
     - out
     - 1, ``MNT_RES_W``
     - result of a pass from the maintenance port

lt_evict offers the internal passes on the recover input, one at a time, and
holds their descriptor until the pass reaches T4. A clean whose probe returned
L1 dirty data asks for a merge pass, which writes that data into the line and
makes it M. After the COMP of its WRITE_CLEAN it asks for a finish pass, which
turns a line that is still M into E and frees the entry. A scrub read that
finds a double-bit error in a clean line asks for a recover pass, which
invalidates the line through the WBB when it is still clean and free. A
recover request that finds another one waiting is dropped, and the next
access to the line finds the error again.

While a request's clean-line recovery waits for a free WBB entry, T0 holds
its set against new requests, replays, maintenance and scrub passes. Internal
passes and snoops of that set still go ahead, because a clean's finish pass,
or a snoop that the COMP of a victim's WRITE_BACK waits for at the home node,
can be what frees the entry.

A snoop in its probe phase holds only its own line and way. T0 holds new
requests, replays, completion passes and the merge and finish passes of that
line until the snoop's completion pass has run. Passes on other lines of the
set go ahead, snoops included, so a request never overtakes a snoop of its
line that waits for a snoop of another line. The snooped way is
locked at T2 like the target way of an MSHR, and the lock reaches victim
choice at T3 and the maintenance decision at T4 from flops. A miss therefore
never chooses that way, and parks as above when no other way is left. A
maintenance pass that finds the way returns ``MNT_RES_RETRY`` and a scrub pass
skips its data. These passes are not held at T0, so they keep their selection
bound.

A snoop that finds a clean in flight retries while the clean probes or merges.
Otherwise lt_tagpipe hides the entry from the snoop decision, which then runs
on the tag-array rows, and withdraws the WRITE_CLEAN if it has not been
offered to the fabric port yet.

T0 arbitration
--------------

T0 takes at most one pass per cycle, the first eligible one in the order of
the table. A pass checked against the busy sets of the cycle before is also
compared with the pass that enters T1 in the cycle of selection, and it waits
one cycle after it is first offered, because its registered check is not
valid yet.

.. list-table:: Rank at T0
   :header-rows: 1
   :widths: 8 60 32

   * - Rank
     - Pass
     - Busy sets checked
   * - 1
     - a maintenance or scrub pass that has waited ``T0_STARVE_BOUND`` / 4
       cycles
     - of the cycle itself
   * - 2
     - an urgent wake, then an urgent turn request, in the first cycle in
       which it is eligible
     - of the cycle before
   * - 3
     - an MSHR completion pass, rotating over the MSHRs
     - of the cycle before
   * - 4
     - a snoop lookup or snoop completion
     - of the cycle before
   * - 5
     - a request-buffer recovery
     - of the cycle before
   * - 6
     - a woken replay
     - of the cycle before
   * - 7
     - a new request (see `New-request order at T0`_)
     - of the cycle before
   * - 8
     - any other maintenance, scrub or internal pass
     - of the cycle itself

Snoops are checked like completion passes, so in the first cycle in which a
set is free neither can be taken, and in the next one the rank decides. A
snoop checked against the busy sets of the cycle itself would win that cycle
from a waiting completion pass, and a snoop lookup retried behind an MSHR of
its own line could then hold off the completion pass that it waits for
without limit. The snoop tracker holds its offer until the bank takes it. In
the first cycle of an offer T0 takes nothing that ranks below snoops, so that
no request takes the set ahead of the snoop.

The turn request (the oldest request in RB_NEW of the core whose turn it
is) and the wake that the replay queue offers each count the cycles that
they wait. A request whose count reaches ``T0_REQ_URGENT`` (32 cycles) is
urgent until it is taken. While it is eligible or waits only for its set, its
hold is active:

* snoop lookups, every other new request and maintenance and scrub passes
  below rank 1 are held;
* in the first cycle in which it is eligible it is taken (rank 2).

Completion passes, snoop completions, recoveries, wakes and internal passes
still go while it waits for its set. The hold is suspended while the urgent
request waits for anything else (response slots of its core, a snoop probe
phase of its line, a recovery of its set), while the directory recovery
queue is short of room, and while a maintenance or scrub pass is urgent. The
reason is that a held lookup keeps every other snoop of the bank out of the
tracker's single offer, and such a wait can need one of those snoop
completions. An L1 can also stall its responses for far longer than a snoop
may wait.

Neither count advances while the recovery queue is short of room or while
the other request is urgent. At most two urgent waits therefore follow each
other, and then snoop lookups have ``T0_REQ_URGENT`` cycles before the next
hold. ``T0_REQ_URGENT`` is twice ``T0_STARVE_BOUND``, because a hit returns
its core's response slot about one hit latency after its selection, and a
turn request that waits only for that slot must not hold the other cores.

The tag pipeline checker states each rule as an assertion in every
simulation.

.. list-table:: Assertions of T0
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Rule
   * - ``a_snoop_offer_held``
     - a snoop offer keeps its address and kind until the bank takes it
   * - ``a_snoop_set_free_before``
     - a snoop is taken only into a set that was free in the cycle before
   * - ``a_completion_bound``
     - an eligible completion pass is taken before ``MSHRS_PER_BANK`` other
       completion passes go. Passes of rank 1 and 2 are not counted, because
       the maintenance rule and the urgency counters limit them
   * - ``a_snoop_lookup_bound``
     - an eligible snoop lookup that no hold keeps back is taken before
       ``MSHRS_PER_BANK`` + 1 completion passes go. No MSHR can be allocated
       meanwhile, because every pass that allocates one ranks below it
   * - ``a_urgent_first``
     - an urgent turn request or wake is taken in every cycle in which it is
       eligible and T0 can take a pass
   * - ``a_turn_oldest_first``
     - no other new request is taken while the turn request is eligible

Covers count an urgent turn request and an urgent wake that are taken
(``c_turn_urgent_taken``, ``c_wake_urgent_taken``), a snoop lookup held by
an urgent request (``c_snoop_held_by_urgency``) and a lookup taken while a
hold is suspended (``c_snoop_let_go``). The chains that these rules bound
are given in Formal verification, Progress bounds.

New-request order at T0
-----------------------

Apart from an urgent turn request, T0 takes a new request only in a cycle
in which no completion, snoop, recovery, woken replay or waiting maintenance
pass is eligible. Among the new
requests it takes the oldest eligible request of the first core at or after
the core pointer that has one. The turn belongs to the first core at or after
the pointer with a request in RB_NEW, and the pointer moves past that core
only in a cycle that takes its oldest request in RB_NEW. While that request
is held (its set busy, its line in a snoop probe phase, its set recovering,
or no response slot of its core free), younger requests of the core and
requests of other cores are taken in its place and the pointer stays. A
younger request to a free set therefore never uses up the turn of its core,
which would let the other cores win the held set each time it frees.

Once the hold of the oldest request of the core whose turn it is clears, that
request is the next new request taken. A turn thus lasts one hold and the
passes that rank above new requests, a core gets the turn after at most
``NUM_CORES`` - 1 turns of the cores ahead of it, and a request becomes the
oldest of its core after at most ``RB_SLOTS`` - 1 turns of that core. The tag
pipeline checker asserts the first rule (``a_turn_oldest_first``).

Internal fills
--------------

lt_fabric pushes each enabled stash into the fill queue of its line's bank as
a one-cycle pulse, which the bank always takes (a push that finds its
partition's entry full is dropped there). Each bank reports the outcome of
every fill to lt_csr: the T4 outcome of a fill pass, and the drops in the
queue. lt_fabric reports the stashes it drops itself. lt_csr_counters adds
every report of one cycle into the stash counters of its partition.

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``csr_stash_enable``
     - to lt_fabric
     - ``NUM_CORES``
     - level, ``STASH_CTRL.ENABLE``
   * - ``fab_ifill_valid``
     - from lt_fabric
     - ``NUM_BANKS``
     - pulse, a fill is pushed into bank *b* (bit *b*). At most one bit is
       set. Each bank sees its own bit as ``bk_ifill_valid``
   * - ``fab_ifill_part``
     - from lt_fabric
     - ``PART_W``
     - its partition, below ``NUM_CORES``, as ``bk_ifill_part`` at every
       bank
   * - ``fab_ifill_addr``
     - from lt_fabric
     - ``LA_W``
     - its line address, as ``bk_ifill_addr`` at every bank
   * - ``bk_ifill_evt_valid``
     - to lt_csr_counters
     - 1
     - pulse in the cycle after a fill pass decided at T4
   * - ``bk_ifill_evt_outcome``
     - to lt_csr_counters
     - ``FILL_OUT_W``
     - ``FILL_FILLED``, ``FILL_PRESENT`` or ``FILL_DROPPED``
   * - ``bk_ifill_evt_part``
     - to lt_csr_counters
     - ``PART_W``
     - partition of that fill
   * - ``bk_ifill_qdrop``
     - to lt_csr_counters
     - ``NUM_CORES``
     - pulse per partition in the cycle after a fill of that partition was
       dropped in the queue (entry full at its push, or 256 cycles waited). A
       push that meets its entry's age drop or its selection at T0 in the same
       cycle takes the freed entry, so a bit counts one drop
   * - ``fab_stash_drop_valid``
     - from lt_fabric
     - 1
     - pulse, a stash of an existing partition was dropped because
       ``STASH_CTRL.ENABLE`` is clear for it
   * - ``fab_stash_drop_part``
     - from lt_fabric
     - ``PART_W``
     - its partition
   * - ``fab_prot_snp_id``
     - from lt_fabric
     - ``SNP_ID_W``
     - snoop ID of the stash that sets ``PROT_STASH_BAD_PART`` on
       ``fab_prot_err`` in the same cycle

Stashes in the snoop tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The snoop tracker takes a ``SNP_STASH`` into the lowest free entry by the
same ready rule as any snoop. The entry starts in the answer phase with its
response owed, state I and no data, so it never offers a pass to a bank and
never waits on one. It keeps the line address and ``fab_snp_part``. Types 0,
1 and 3 start a bank lookup as before, and type 3 is looked up as
``SNP_INV``.

The stash's answer goes through the tracker's response register and the FSRSP
register like any snoop response, and carries a stash flag and its entry
number with it. An ordinary snoop frees its entry when its answer leaves the
entry, but a stash keeps its entry until its answer transfers on FSRSP. In the
cycle after that transfer the entry is free, and lt_fabric either pulses
``fab_ifill_valid`` for the bank of ``lt_bank_of`` of the line (the tracker's
own bank hash) or pulses ``fab_stash_drop_valid``. ``csr_stash_enable`` is
sampled in the cycle of the transfer. A stash whose partition is
``NUM_CORES`` or more sets ``PROT_STASH_BAD_PART`` on ``fab_prot_err`` with
``fab_prot_snp_id`` in the cycle after its acceptance, and its answer then
pushes and reports nothing. Every accepted stash therefore ends in exactly one
push, drop report or protocol error.

The tracker's response register serves its eight entries round-robin, and
the FSRSP register serves the tracker and the COMP_ACKs of the
``NUM_BANKS`` banks round-robin, so snoop responses and COMP_ACKs take turns.
Ahead of a stash's answer there can be one response in the FSRSP register and
at most eight tracker answers (the one in the response register and one from
each other entry), each behind at most ``NUM_BANKS`` COMP_ACKs. You can
therefore rely on this bound, which the fabric checker asserts:

   A stash's tracker entry is free after at most
   (``SNP_ENTRIES`` + 1) x (``NUM_BANKS`` + 1) + 4 cycles in which
   ``fab_srsp_ready`` is high, counted from the cycle after its acceptance.
   That is 49 cycles with four banks, 31 with two and 22 with one.

With four banks at most 45 transfers go ahead of the stash's answer (the
answers and the COMP_ACKs before each of them and before the stash's own).
The four further cycles cover the transfer of the stash's own answer, the two
cycles after the connection in which the FSRSP register does not load yet,
and one cycle in which an empty response register takes the answer first.

Stash counters and protocol errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

lt_csr_counters registers every report, then registers each partition's
step per counter (up to 2 x ``NUM_BANKS`` + 1 dropped reports in one cycle),
and adds the step to the 32-bit counter in the third stage, stopping at the
maximum. A report shows in ``STASH_COUNTER`` three cycles after its pulse.
``COUNTER_CTRL.CLEAR`` and ``FREEZE`` zero the steps of the reports of their
own cycle, so each acts on the reports of its own cycle, and a clear also
zeroes the stash counters two cycles after the write, as it does the
partition counters. A read that follows the clearing write therefore reads
zero. lt_csr records a
``PROT_STASH_BAD_PART`` in ``PROT_ERR_INFO`` after every other cause of the
same cycle, bank reports included.

Prefetcher
----------

lt_prefetch takes the banks' reports, trains the stream tables and pushes
prefetch fills into the banks' fill queues. lt_part sets each partition's
throttle step, and lt_csr holds ``PREF_CTRL``, reads ``PREF_DISTANCE`` and
counts the prefetch outcomes that the banks report. Per-partition buses are
flattened with partition *p* in bits ``[p*W +: W]``, and per-bank buses as
elsewhere on this page.

.. list-table::
   :header-rows: 1
   :widths: 28 18 16 38

   * - Signal
     - From, to
     - Width
     - Meaning
   * - ``csr_pref_enable``
     - lt_csr, to lt_prefetch and every bank
     - ``NUM_CORES``
     - level, ``PREF_CTRL.EN`` of each partition. A bank registers it once
       before T4 uses it
   * - ``csr_pref_max``
     - lt_csr, to lt_prefetch
     - ``NUM_CORES`` x ``PREF_DIST_W``
     - level, ``PREF_CTRL.MAX``
   * - ``part_pref_step``
     - lt_part, to lt_prefetch and lt_csr
     - ``NUM_CORES`` x ``PREF_STEP_W``
     - level, the throttle step (``PREF_STEP_FULL`` to ``PREF_STEP_ZERO``),
       registered
   * - ``pf_distance``
     - lt_prefetch, to lt_csr
     - ``NUM_CORES`` x ``PREF_DIST_W``
     - level, the distance in force, registered, read as
       ``PREF_DISTANCE.DISTANCE``
   * - ``bk_pref_rpt_valid``, ``bk_pref_rpt_pop``
     - bank, lt_prefetch
     - 1 per bank each
     - the head of the bank's report queue is valid, and lt_prefetch takes
       it in this cycle (a pop only while valid)
   * - ``bk_pref_rpt_addr``, ``bk_pref_rpt_part``
     - bank, to lt_prefetch
     - ``LA_W``, ``PART_W`` per bank
     - line address and partition of that report, from flops
   * - ``bk_pref_busy``
     - bank, to lt_prefetch
     - ``NUM_CORES`` per bank
     - level, the prefetch entry of partition *p* in the bank holds a fill
       (the entry's valid flop). lt_prefetch also treats an entry as busy in
       the cycle of its own push to it and in the two cycles after, whatever
       the flag says, so the flag must show a push by the second cycle after
       it
   * - ``pf_fill_valid``
     - lt_prefetch, to the banks
     - ``NUM_BANKS``
     - pulse from a flop, a prefetch fill is pushed into bank *b* (bit *b*),
       at most one bit set. Each bank sees its bit as ``bk_pfill_valid``
   * - ``pf_fill_part``, ``pf_fill_addr``
     - lt_prefetch, to every bank
     - ``PART_W``, ``LA_W``
     - partition and line address of that fill, from flops, seen as
       ``bk_pfill_part`` and ``bk_pfill_addr``
   * - ``bk_ifill_evt_src``
     - bank, to lt_csr_counters
     - 1 per bank
     - source of the fill whose T4 outcome ``bk_ifill_evt_valid`` reports
       (``FILL_SRC_STASH`` or ``FILL_SRC_PREF``)
   * - ``bk_pfill_qdrop``
     - bank, to lt_csr_counters
     - ``NUM_CORES`` per bank
     - pulse per partition in the cycle after a prefetch fill of that
       partition was dropped in the queue, as ``bk_ifill_qdrop`` does for
       stashes
   * - ``bk_pref_hit_valid``, ``bk_pref_hit_part``
     - bank, to lt_csr_counters
     - 1, ``PART_W`` per bank
     - pulse in the cycle after the T4 of a demand hit that cleared a
       prefetched bit, with the partition stored with the line
       (``PREF_FIRST_HIT``)
   * - ``bk_pref_rdrop_valid``, ``bk_pref_rdrop_part``
     - bank, to lt_csr_counters
     - 1, ``PART_W`` per bank
     - pulse in the cycle after a report was dropped at a full queue, with
       the requester's partition (``PREF_REPORTS_DROPPED``)

In a bank, the T4 of a request's first lookup decides the report and the
cycle after it writes the report queue, so a report reaches the queue's head
two cycles after its T4 at the earliest. The queue's full flag is a flop, so
a report that finds both entries valid is dropped even when lt_prefetch pops
one in the same cycle. The tag array word of a way is the tag entry with the
prefetched bit above it (``TAG_WORD_W`` = ``TAG_ENTRY_W`` + 1) under one
SECDED code, and the directory keeps its copy of the ``TAG_ENTRY_W`` bits
only. The fill queue keeps the prefetch entries as its second row
(``FILL_SRC_PREF``), and the T0 arbiter, the share rule, the T4 fill row and
the fill MSHR serve both rows alike. A fill MSHR remembers its source, and
its completion pass sets the prefetched bit when the source is prefetch and no
store merged.

The report queue is lt_tp_pref inside lt_tagpipe, and the fill MSHR's source
is kept in the tag pipeline's copy of the MSHR fields. A demand hit that finds
the bit set writes the row back at T5, the cycle in which every tag write of
the pipeline lands, so it adds no pass and leaves the hit's data path alone.
The bit is read as clear in a way whose state is I, so a way that is
invalidated keeps no stale bit for the next line it holds. An empty pipeline
stage carries the kind code ``OPK_IDLE``, and a fill pass has its own code
``OPK_FILL``.

lt_prefetch is pipelined so that no path crosses more than one of these
steps per cycle: taking a report from the rotation into a register; matching
its page against the partition's four entries; applying the training rules
and writing the entry; finding each stream's candidate, its bank and whether
that bank's entry is free; choosing one candidate and loading the push flops.
A report that trains an entry in the cycle in which that entry's candidate is
chosen is applied after the request, so furthest is never moved back.

A report popped in cycle t trains its entry in cycle t + 2, and when it makes
the stream confident, the stream's first line is on ``pf_fill_valid`` in cycle
t + 5 at the earliest. A stream requests at most one line every second cycle,
because its candidate is found again after each request, and the streams of
all partitions share the one push per cycle. lt_prefetch registers
``csr_pref_enable``, so a partition can still push in the cycle after its
level falls, and never later. A candidate found before a training write that
moves ``last`` by a window report, or that changes nothing, stays valid,
because its line is still the stream's next one. Any other write to the entry
drops it for one cycle. lt_part computes the steps in its
epoch sequence, from the counters summed per partition before the halving,
with shifts and adds only. The sum of the allocation serves the throttle too,
and it runs at every end of the epoch timer while ``CTRL.UMON_EN`` is set,
while the allocation and the halving still need ``CTRL.PART_EN`` as well. A
is taken from ``part_eff_mask`` in the cycle of the timer's end, and A x H_tail
is formed one multiplier bit per cycle, so the step is written about 30 cycles
after the epoch's end.

Bank fill path
--------------

The fill queue (lt_tp_fill) sits in lt_tagpipe beside the request buffer. It
has one entry per source and partition, entry ``s * NUM_CORES + p``, which
holds a line address and an age. The stash (``FILL_SRC_STASH``) and the
prefetcher (``FILL_SRC_PREF``) are the two sources. A stash push goes to the
stash entry of ``bk_ifill_part``, and a prefetch push to the prefetch entry
of ``bk_pfill_part``; both can come in one cycle. It is dropped when that entry is full, unless the entry is
freed in the same cycle by its selection at T0 or by its age drop, in which
case the push takes it. The age counts from zero in the cycle after the push,
and the entry is dropped in the cycle in which its age reaches 255, the 256th
cycle after the push (``FILL_AGE_MAX``), unless it is selected in that cycle.
``bk_ifill_qdrop`` reports both kinds of drop one cycle later.

The T0 arbiter (lt_tp_arb) takes a fill only when it would take nothing else:
after new requests and after maintenance and scrub passes that are not urgent,
and never while the urgency hold is active or the directory recovery queue is
short of room. Every other pass is chosen as before, so with the queue empty
the arbiter selects exactly as in Release 1.0. Partitions take turns from a
pointer that moves past the partition of each fill taken, and within a
partition the lowest source goes first. An entry is held while its set is busy
in T1 to T5 or in the data pipe, or has a request-buffer recovery, with the
same check one cycle ahead that new requests use, so an entry pushed in the
last cycle waits one cycle. A fill is not held for a snoop probe phase of its
line, because T4 then finds the line present. A snoop that waits in the
tracker to retry holds nothing in the bank, so a fill can allocate meanwhile,
and the retried snoop then meets a fill MSHR whose fabric read is outstanding.
A fill needs no credit and no response slot, and it carries its partition down
the pipe in place of the request buffer's, so the victim choice at T3 uses
that partition's effective mask.

At T4 the fill row of lt_tp_decide decides in this order:

1. Present, when the line hits in any state, or the T1 lookups found an
   MSHR, a WBB entry, a parked request or a snoop probe phase of the line.
2. Dropped, when any of these holds: the room flag is low or no MSHR is free
   for a new request, the share flag of the partition is set, the PLRU found
   no way in the mask that is neither locked nor held by a snoop, or the
   victim needs a WBB entry and none is free.
3. Filled otherwise. The pass clears the victim way, sends a dirty or held
   victim to the WBB with back-invalidation of its L1 copies, and allocates
   an MSHR of kind ``MSHR_MISS`` with opcode ``OP_FILL``, which sends
   READ_SHARED.

The resource checks read flops and flags registered one cycle ahead, to keep
the row shallow for the clock. The replay queue (lt_replay) registers the room
flag every cycle from the free MSHR count of the next cycle (the count, less
an allocation and plus a completion pass at T4 in this cycle) and the reserved
count of the next cycle. The flag is set when the free count exceeds the
reserved count by more than ``FILL_RESERVE``. MSHRs kept for woken requests or
a directory recovery are counted as reserved. The fill queue counts the fill
MSHRs of each partition from their allocation to their completion pass and
registers two flags per partition: the count is at least ``FILL_SHARE``, and a
fill of another partition waits, in its queue entry or in T1 to T3. A fill
selected right behind another has not reached its MSHR yet, so it counts as
waiting, and the partition at its share yields to it. The share rule drops the
fill when both are set. Both flags are computed from the next state, so at T4
they describe the cycle of the decision.

A fill MSHR has no primary target and answers no core. A WRITE_PARTIAL
merges into it as into a miss in flight (the specification's Ordering and
meeting requests section), and only while its READ_SHARED has not been loaded
into the read register or its read is already READ_UNIQUE. The first merged
store turns the read into READ_UNIQUE, also when it merges in the cycle in
which the read is loaded. Every other request that meets a fill MSHR parks on
it and replays after the completion pass. The completion pass writes the tag
with the named partition and the install state (M after a merged store,
otherwise the grant), writes the directory with no L1 holder, updates the
PLRU, acks the merged stores and sends COMP_ACK. The outcome leaves the bank
on ``bk_ifill_evt_*`` in the cycle after T4. A fill that allocates over a
valid victim is reported on ``bk_evt_evict_*`` with the named partition, and a
fill raises no ``bk_evt_valid``, so the utility monitors and the hit and miss
counters do not see it.

The bank checkers hold these properties. They run in simulation in every bench
that binds them.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Property
     - Checker
     - Rule
   * - ``a_fill_one_outcome``
     - lt_tagpipe_chk
     - every push of a source and partition is reported once, as a queue drop
       or a T4 outcome of that source, and a source and partition with no fill
       in the queue, the pipe or the outcome register has none outstanding
   * - ``a_fill_age``, ``a_fill_age_drop``
     - lt_tagpipe_chk
     - no entry waits more than ``FILL_AGE_MAX`` cycles, and an age drop
       comes exactly then
   * - ``a_fill_share``
     - lt_tagpipe_chk
     - no fill MSHR for a partition that holds ``FILL_SHARE`` of them while
       a fill of another partition is in the queue or in T1 to T3
   * - ``a_fill_room``, ``a_fill_limit``
     - lt_mshr_chk
     - a fill allocates only with more than ``FILL_RESERVE`` unreserved MSHRs
       free, and a bank never holds more than ``MSHRS_PER_BANK`` -
       ``FILL_RESERVE`` fill MSHRs
   * - ``a_fill_kept``, ``a_fill_silent``
     - lt_mshr_chk
     - a fill MSHR stays valid until its completion pass and sends no
       response
   * - ``a_alloc_in_mask``
     - lt_alloc_chk
     - a fill allocates inside the named partition's effective mask, as any
       miss does
   * - ``a_pf_set_by_prefetch``
     - lt_tagpipe_chk
     - a prefetched bit goes from clear to set only at the completion pass of
       a prefetch fill MSHR that gained no store, in that MSHR's way
   * - ``a_pf_clear_written``
     - lt_tagpipe_chk
     - a demand hit that clears the bit writes the tag row in the next cycle
       and reports the first hit
   * - ``a_rpt_no_overflow``, ``a_rpt_in_order``
     - lt_tagpipe_chk
     - a report that meets two valid entries is dropped and reported, and the
       second entry is never valid without the head
   * - ``a_rpt_first_lookup``, ``a_rpt_pop_valid``
     - lt_tagpipe_chk
     - a report is pushed only in the cycle after the T4 of a first lookup,
       and a pop comes only while the head is valid

Cover properties in lt_tagpipe_chk show a fill allocated, a fill present for
each kind of match, a fill dropped at T4 for each reason in the order above,
an age drop, a push onto a full entry, a store merged into a fill MSHR, and a
store and a read parked on one. ``c_pref_filled``, ``c_pref_present``,
``c_pref_dropped``, ``c_pref_first_hit`` and ``c_pref_report_dropped`` show a
prefetch filled, present and dropped at T4, a first hit clearing the bit, and a
report dropped at a full queue. ``c_fill_alloc`` and ``c_pref_alloc`` in
lt_alloc_chk show a fill and a prefetch fill allocated under a mask narrower
than all ways.