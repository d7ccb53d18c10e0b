Design review
=============

The architecture was reviewed before its RTL was written, and again after
the first round of fixes. The reviewers worked concrete cases through it and
reported only faults they could show. Each row below gives the failing case,
its severity, the fix now in the architecture and in the interface
specification, and the test or run that covers it. Directed tests live in
``dv/tests``. Their results are reported with the test results, and a test
that does not pass yet is in the known issues of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Core 0 holds X in S and sends UPGRADE, so an MSHR sends READ_UNIQUE.
       A SNP_INV for X finds the MSHR and is answered I while the L2 and core
       0 keep their S copies. Core 0 is later granted E without data and
       writes stale data back over a peer's store.
     - high
     - The upgrade MSHR leaves the S copy in the tag array. SNP_INV
       invalidates it, probes every listed L1 including the requester, and
       answers I at once. Data or no data for the UPGRADE is decided at the
       completion pass.
     - ``review_r1_upgrade_snp_inv`` (UPGRADE, RD_UNIQUE and WRITE_PARTIAL
       on an S line), ``dir_dbe_upgrade_snoop`` (the same races on a
       directory entry with a double-bit error, at 4 and 8 cores),
       ``dir_dbe_random`` (directory errors beside open unique requests with
       peer snoops), message model
   * - R2
     - (a) COMP_ACK goes out with the fill while the completion pass waits
       for a victim's probe ack. A snoop then finds only the MSHR and answers
       I, and X is installed E, so two agents can write it. (b) An MSHR has
       collected core 1's M data for X, and a snoop answers from the stale
       tag-array copy.
     - high
     - COMP_ACK is sent from the completion pass. A snoop that finds an MSHR
       holding the line's data waits for its completion pass. I is answered
       only while the fabric read is outstanding.
     - ``review_r2_snoop_slow_victim``, ``review_r2_snoop_dirty_collect``,
       message and pipeline models
   * - R3
     - At 2 MSHRs per bank, misses A and B of core 0 hold both MSHRs, misses
       C and D park holding both of core 0's response slots, and neither
       fill can complete.
     - high (deadlock)
     - A request gives up its response slot when it parks or moves to an
       MSHR and takes one again on replay. Completion passes are served
       first and reserve the responses they owe.
     - progress proof, ``review_r3_parked_slots``, pipeline model
   * - R4
     - Core 0 hits clean X, the response is recorded in the egress queue,
       then the data shows a double-bit error. The invalidate probe that
       recovers X waits behind the withheld response, and the replay waits
       for the probe.
     - high (hang)
     - A hit's response is queued only after its data passes the check, and
       the set stays blocked at T0 until then.
     - ``review_r4_clean_dbe_hit`` (with and without another L1 holding X
       in E), ``review_r4_clean_dbe_hit_probe``, ``review_r4_clean_dbe_upgrade``,
       and the bank testbench case in which the core downgraded by the hit
       sends an UPGRADE before the refetch invalidates it
   * - R5
     - Core 1 holds X in M. A double-bit error in X's tag entry invalidates
       the way, core 0 reads stale data from the home node, and core 1's
       WRITE_BACK is dropped.
     - high
     - Each directory entry carries a copy of the tag entry under its own
       code, and a tag error is recovered from it. Only a double error in
       both entries of one way is uncontained, and it is logged.
     - tag and directory double-bit errors in the bank testbench
       (``dv/unit/bank``), and at the top level ``err_tag_dbe`` (a dirty
       line, and a line core 1 holds in M) and ``err_tag_dir_uncontained``
   * - R6
     - A READ is outstanding when ``rst_n`` pulses. After reset a new miss
       reuses the MSHR, the stale fill lands in it, and the home node waits
       for a COMP_ACK that never comes.
     - high
     - The FCOH connect handshake. The home node drops every transaction
       with the L2 and forgets it as a holder before acknowledging the
       disconnect, and the L2 uses the port only after reconnecting.
     - ``review_r6_reset_outstanding`` (misses, writebacks and snoops
       outstanding, access in the first cycle after reset),
       ``reset_miss_phases`` (reset in every phase of a miss and of a dirty
       eviction),
       ``reset_first_cycle``, ``reset_wait_ready``, ``reset_mid_traffic``,
       ``maint_reset_cmd``
   * - R7
     - An override gives partition 0 only way 0. Way 0 of bank 2 is
       disabled by the error threshold, and core 0's misses in bank 2 park
       forever. At 8 cores and 8 ways no disable was possible.
     - high (hang)
     - Masks are kept per bank and partition and recomputed before a
       disable sweep. An override is intersected with the enabled ways and
       falls back to the computed mask, with a flag, when that is empty.
       Masks overlap when ways are fewer than partitions. The last way of a
       bank stays enabled.
     - ``review_r7_disable_override_way``, ``review_r7_disable_8c8w``,
       ``maint_way_disable``, ``maint_ce_disable``, ``part_few_ways``
   * - R8
     - Every COMP took an FDAT_UP transfer, so with dirty victims fills used
       at most two thirds of the channel, below the 80% target.
     - high
     - COMP rides in its own field beside a fill beat.
     - ``perf_all_miss_dirty`` (fill-beat occupancy reported)
   * - R9
     - A WRITE_BACK held its WBB entry about 76 to 79 cycles, so four banks
       of eight entries carried 0.41 lines per cycle against 0.40 needed.
     - medium
     - COMP frees the entry directly, and only dirty or L1-held victims take
       one. The WBB stays at eight lines as the requirements fix. The 80%
       target is measured with clean victims and the dirty-victim figure is
       reported beside it.
     - ``perf_all_miss``, ``perf_all_miss_dirty``
   * - R10
     - Each ack for an L1 EVICT or WRITE_BACK took an RSP transfer, so a
       core port carried three transfers per line and random hits reached
       at most 66.7% of the peak.
     - high
     - The ack rides in its own field beside a data beat and waits in a
       per-core ack queue that takes no line slot.
     - ``perf_random_hits_evict`` beside ``perf_random_hits``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A clean of X has sent WRITE_CLEAN, X stays valid in the tag array,
       and core 1 holds X in M. A SNP_INV matches the WBB entry first and is
       answered from the WBB's data, so the home node gets stale data while
       the tag array and core 1 keep their copies.
     - high
     - The line stays locked in the tag array until COMP. A snoop that finds
       it is handled as a tag-array hit, counts the line as dirty until
       COMP, answers with the current data and cancels a WRITE_CLEAN not yet
       sent.
     - ``model_clean_snp_unsent``, ``model_clean_snp_sent``,
       ``model_clean_store``, ``maint_clean_ops``, message model
   * - C2
     - A hit's response waits for the data array while a later operation on
       the same set reaches T4 and queues a probe to the same core, so the
       L1 sees the probe before its grant.
     - high
     - T0 selects no operation on a set while an earlier operation on it is
       in T1 to T4 or its data access has not passed the check and been
       queued or withheld. A probe is presented only after every earlier
       response to that core and line has transferred.
     - ``review2_c2_probe_after_hit``, ``model_px1_completion_probe``,
       message and pipeline models
   * - C3
     - Core 0 holds X in M and sends WRITE_BACK. A SNP_SHARED downgrades the
       L2 to S and takes core 0's data by probe. The WRITE_BACK then writes
       the line and marks it M while the home node counts the L2 as a
       sharer.
     - high
     - A WRITE_BACK is accepted only when the directory lists its core as
       the only holder with the exclusive flag. Otherwise its data is
       dropped, the core's presence bit is cleared, the line state is kept
       and the request is acked.
     - ``review2_c3_wb_after_snp_shared`` (the WRITE_BACK waits in the
       request buffer while SNP_SHARED holds core 0's probe),
       ``model_wb_cross_snp_shared``, ``model_wb_cross_snp_inv``
   * - C4
     - A WRITE_PARTIAL to a clean line finds a double-bit error in the
       read-modify-write and writes the line back poisoned and dirty,
       although a clean copy could have been refetched.
     - high
     - The store carries the line's pre-store state. On a clean line with a
       double-bit error the store is not applied, the line is invalidated
       through the WBB without a writeback, and the store replays as a miss.
     - ``review2_c4_partial_clean_dbe``, ``review2_c4_partial_clean_dbe_probe``,
       pipeline model
   * - C5
     - A request parks on a WBB entry whose COMP frees it between the
       request's T1 lookup and its T4 decision, so no wake event ever comes.
     - high (hang)
     - At T4 the wake condition is checked against the live state,
       including releases since T1 and in the same cycle. A condition
       already met parks the request as woken.
     - ``review2_c5_park_freed_wbb``, pipeline model
   * - C6
     - Stores merged into MSHRs owe more acks to one core than its ack queue
       can hold, and the completion pass cannot deliver them.
     - high (hang)
     - Each core's ack queue has 32 places, one per transaction ID, so every
       ack it can be owed fits and acks need no reservation. An MSHR merges
       at most four stores, and a further store waits and runs as a hit.
     - ``review2_c6_merged_acks`` (32 WRITE_PARTIALs from one core with RSP
       held low)

Later work review
-----------------

The internal fill path, stashing and the stride prefetcher were reviewed in
the same way before their RTL was written. Rows L2 to L5 belong to the
stride prefetcher.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A fill for line X holds an MSHR whose READ_SHARED is not sent yet.
       Core 0's WRITE_PARTIAL to X merges and turns the read into
       READ_UNIQUE. The MSHR completes as a fill that answers nobody, so the
       store is never acked, and X stays E with the stored bytes until it is
       dropped as clean. Dropping the fill after the merge instead would lose
       the store and any read parked on the MSHR.
     - high (corruption and hang)
     - A fill can be dropped only in the fill queue or at its own T4 pass.
       Once it holds an MSHR it is an ordinary MSHR with no primary target,
       and its completion pass serves every target it gained: acks of merged
       stores, state M after stores, and wakes of parked requests.
     - ``fill_join_store_before``, ``fill_join_store_after``,
       ``fill_join_read``
   * - L2
     - Core 3's prefetch fills keep a fill queue shared by all partitions
       full, and every bank at the MSHR reserve, so partition 0's stash
       fills are all dropped and its loads of stashed lines miss.
     - high (isolation)
     - One stash entry and one prefetch entry per partition in each bank's
       fill queue, served round-robin by partition, and a partition that
       holds its share of fill MSHRs takes none while another partition's
       fill waits.
     - ``fill_pref_stash_share`` (stashes into partition 0 of one bank
       alone, beside a stream without prefetching and beside it with its
       prefetcher at distance 31), ``fill_share``. Not closed: 2 of 64
       stashes are dropped beside the prefetches at the default
       configuration and 14 against 5 at c2w8b1, because a fill that reaches
       T4 while the bank is at its MSHR reserve is dropped (README, Known
       issues)
   * - L3
     - A partition of 12 ways whose hits spread evenly has H_tail = H_all /
       12, and the unscaled throttle gave half the maximum degree instead of
       zero. Under an override of 2 ways with a computed mask of 10, the
       tail was read at stack position 9 and gave the maximum.
     - medium (performance)
     - The throttle test is scaled by the way count A of the partition's
       effective mask, override included, smallest over the banks.
     - the throttle unit bench (even, streaming and override cases against
       the formula), ``part_pref_throttle``, ``part_pref_throttle_override``,
       ``part_pref_throttle_off``
   * - L4
     - A core with 16 loads in flight and lines requested 7 ahead still
       waits about 0.7 of its latency without prefetching, so a degree of 7
       cannot halve it.
     - medium (performance)
     - A distance of up to 31 strides ahead, set per partition, replaces
       the degree, and the acceptance test states its load pattern.
     - ``perf_pref_stream_up``, ``perf_pref_stream_down``. The target is
       missed: 0.639 at stride +1 and 0.805 at stride -2, because streams
       stop at every page edge and the fill reserve holds about 36 lines in
       flight, which the case left out (README, Known issues)
   * - L5
     - In the isolation run cores 0 to 2 hit at about 1.7 lookups per
       cycle, so a prefetcher trained by every demand access at one per
       cycle loses over 40% of them, and core 3's stream sees strides of 1,
       2 and 3 and never becomes confident. Reports of two banks can also
       arrive out of order.
     - medium (performance)
     - Banks report only misses and first hits of prefetched lines, of
       partitions with the prefetcher on, through a two-entry queue. A
       report inside a stream's requested window confirms it without
       changing the stride, and a report up to eight lines behind the last
       one leaves the stream alone.
     - ``part_isolation_pref`` (reports the share of reports dropped), the
       unit bench of lt_prefetch (reports of two banks out of order)
   * - Minor
     - A stash that names a partition the configuration lacks has no free
       code in the protocol-error cause field.
     - minor
     - ``PROT_ERR_INFO.CAUSE`` is 3 bits wide (bits 14:12), and
       ``STASH_BAD_PART`` is cause 4.
     - ``stash_bad_part``

Error handling at the top level
-------------------------------

Reviews R4 and R5 and the requirement on errors rest on the error table of
the interface specification. Every row of that table is exercised at the top
level by the tests below, with bits flipped in the behavioral RAM models
while the cores run. ``err_accept_random`` covers all rows at once under
random traffic with peer snoops and the scrubber running, at the default
configuration and three others, and ``err_accept_multi`` does the same with
several open errors per set and every L1 hit checked.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Error table row
     - Directed tests
   * - SBE in a tag, directory or PLRU entry
     - ``err_sbe_writeback``, ``err_sbe_dir_plru``, ``err_multi_pass``
   * - SBE in a data word
     - ``err_sbe_random``, ``err_sbe_writeback``, ``err_scrub_idle``,
       ``err_multi_pass``
   * - DBE in a data word of a clean line, found by a hit or a WRITE_PARTIAL
     - ``review_r4_clean_dbe_hit``, ``review_r4_clean_dbe_hit_probe``,
       ``review_r4_clean_dbe_upgrade``, ``review2_c4_partial_clean_dbe``,
       ``review2_c4_partial_clean_dbe_probe``, ``errlog_clean_dbe``,
       ``err_dbe_clean_two_readers``, ``err_dbe_clean_scrub_probe``,
       ``err_upgrade_refetch`` (an UPGRADE sent from S during the refetch),
       ``err_recover_wbb_snoops`` (every WBB entry held by a victim whose
       COMP waits for a snoop), and ``err_accept_random`` at ``small`` seed
       31
   * - DBE in a data word of a dirty line
     - ``err_dbe_dirty_poison``, ``err_dirty_poison_paths`` (RSP, WRITE_BACK
       and a peer snoop)
   * - DBE in a clean line found by the scrubber or a victim read
     - ``err_scrub_idle``, ``err_dbe_clean_scrub_probe`` (the scrubber and a
       probing hit read the same word)
   * - the same clean-line DBE found again by a later read before the line
       is written (logged once)
     - the bank testbench (a scrub read, then a hit that probes an M
       holder), the data unit testbench (``double_bit_clean_logged_once``,
       ``double_bit_clean_kept_lines``), ``err_dbe_clean_scrub_window`` (a
       probing hit sent around the scrub pass of its line) and
       ``err_accept_random`` under random traffic
   * - DBE in a directory entry
     - ``err_dir_dbe_probe`` (also during a probe), ``err_dir_dbe_writeback``
       (a stale and a live WRITE_BACK meeting the error),
       ``err_accept_random`` at ``c8w8b4`` seed 32, the bank testbench
       case of a stale WRITE_BACK, ``dir_dbe_random`` (errors in lines
       held in S, E and M and beside open misses, upgrades, EVICTs and
       WRITE_BACKs under random traffic, at 4 and 8 cores),
       ``dir_dbe_other_line`` and ``dir_dbe_scrub_probe`` (the recovery
       after an error found by a pass of another line of the set or by the
       scrubber), and ``dir_dbe_clean_rebuilt`` (a clean that meets the
       rebuilt entry)
   * - DBE in a PLRU word
     - ``err_plru_dbe``
   * - DBE in a tag entry
     - ``err_tag_dbe`` (a dirty line, and a line an L1 holds in M)
   * - DBE in the tag and directory entries of one way
     - ``err_tag_dir_uncontained``
   * - SBE in a request payload word
     - ``err_payload_sbe`` (WRITE_PARTIALs that hit, that miss and merge into
       their MSHR, and that park behind a held fill, and WRITE_BACKs, with a
       data, byte-mask, poison or check bit flipped)
   * - DBE in a request payload word
     - ``err_payload_dbe`` (the same requests, with two data bits, two
       byte-mask bits, or the poison bit and a data bit flipped, and the
       poisoned words sent to the home node and read back)
   * - SBE and DBE in a shadow-tag entry
     - ``err_shadow_ecc`` (errors found by a miss and by a hit in the shadow
       tags, in the rows of two cores, and flips in a row that no access has
       written, which are never logged)
   * - correctable count reaches ``CE_THRESHOLD``
     - ``err_ce_threshold``, ``maint_ce_disable``
   * - protocol errors
     - ``prot_err_causes``, ``prot_err_first``, ``prot_idle_fields``,
       ``prot_edge_fabric``, ``prot_edge_pack``, ``prot_same_cycle`` (every
       row of the protocol error table, most cases both idle and under
       random traffic in the other banks), and ``prot_comp_before_data`` (a
       COMP before its write's data beats)
   * - log overflow, pop and the interrupt
     - ``err_log_overflow``, ``err_irq``

Protocol models
---------------

The protocol is model-checked by ``make model`` with a message model and a
bank pipeline model. Their contents, what they leave out and their results
are given in the Protocol models and Bank pipeline model documents. Each
trace below is a counterexample that a model gave without the rule in
question, either before the rule was added or in a copy with the rule
removed. The last column names the directed test that covers each trace.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Trace
     - Message model fault
     - Directed test
   * - CX1
     - SNP_INV on an upgrade's S copy answered I without invalidating it (R1)
     - ``review_r1_upgrade_snp_inv``
   * - CX2
     - COMP_ACK sent with the fill and a snoop not waiting for an MSHR that
       holds data (R2)
     - ``review_r2_snoop_slow_victim``
   * - CX3
     - WRITE_BACK accepted from any listed core (C3)
     - ``review2_c3_wb_after_snp_shared``, ``model_snp_wbb_sent``
   * - CX4
     - L1 answers I to a probe while its WRITE_BACK is outstanding
     - ``model_wb_cross_downgrade``, ``model_wb_cross_back_inval``
   * - CX5
     - probe presented before an earlier response to the same core and line
       (C2)
     - ``review2_c2_probe_after_hit``
   * - CX6
     - clean lock released when WRITE_CLEAN is sent (C1)
     - ``model_clean_store``

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Trace
     - Pipeline model fault
     - Directed test
   * - PX1
     - a completion pass's response is overtaken by a probe of a later pass
       on the set (C2)
     - ``model_px1_completion_probe``
   * - PX2
     - a miss picks as victim the line that a snoop is probing
     - ``model_px2_snoop_victim``, ``snoop_hold_line``
   * - PX3
     - a request parks on a WBB entry freed between T1 and T4 (C5)
     - ``review2_c5_park_freed_wbb``
   * - PX4
     - parked requests keep the response slots that completions need (R3)
     - ``review_r3_parked_slots``
   * - PX5
     - a partial store merged into a clean line's corrupt word (C4)
     - ``review2_c4_partial_clean_dbe``
