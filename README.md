# Latur-L2

Latur-L2 is a 2 MiB, 16-way, inclusive L2 cache shared by a cluster of four
cores. It is split into four banks selected by an address hash, keeps MESI
coherence over the cores' L1 data caches, holds 48 misses in flight (12 MSHRs
per bank) and is one coherent agent on a fabric whose home node serializes
every line. Ways are partitioned among the cores in hardware from utility
monitors, and every array carries SECDED with a patrol scrubber. The RTL is
Verilog-2005 (`rtl/`), and the checkers and the testbench are SystemVerilog
(`rtl/chk/`, `dv/`). The block runs on one clock at 320 MHz with one
active-low asynchronous reset.

```
           core ports 0..3: REQ, PACK in                RSP, PRB out
                  |                                        ^
                  v                                        |
          +---------------+                        +---------------+
          |  lt_ingress   |                        |   lt_egress   |
          | queues, bank  |                        | response, ack |          APB
          | hash, credits |                        | and probe     |           |
          +---------------+                        | queues        |           v
              |   |   |   |                        +---------------+      +--------+
              v   v   v   v                          ^   ^   ^   ^        | lt_csr |--> irq_err
        +---------+---------+---------+---------+    |   |   |   |        +--------+
        | lt_bank | lt_bank | lt_bank | lt_bank |----+---+---+---+         |      ^
        |    0    |    1    |    2    |    3    |                          v      |
        +---------+---------+---------+---------+<-- scrub, errors --> +----------+
          each bank: lt_tagpipe (T0-T4),      <-- maintenance -------> | lt_ras   |
          lt_dir, lt_mshr, lt_data, lt_evict  <-- way masks, events -> | lt_maint |
              |   |   |   |                                            | lt_umon  |
              v   v   v   v                                            | lt_part  |
          +--------------------------------------+                     +----------+
          | lt_fabric: request and data arbiter, |
          | fill and COMP steering, snoop        |
          | tracker, coherency connect           |
          +--------------------------------------+
                              |
       fabric port: FREQ, FSNP, FSRSP, FDAT_DN, FDAT_UP, FCOH to the home node
```

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | the specification: ports, channels, encodings, duties of the L1s and the home node, ordering, errors, partitioning, maintenance, reset, register map, targets |
| `doc/units.rst` | the signals between the cluster units and the banks for errors, scrubbing, maintenance, partitioning and the registers |
| `doc/design_review.rst` | the faults found in the plan, their fixes and the tests that cover them, and the top-level test of every row of the error table |
| `doc/protocol_models.rst`, `doc/pipeline_model.rst` | the two Murphi models of the protocol and of one bank's pipeline |
| `doc/formal.rst` | the proof harness and the proof results |
| `dv/mutants/README.rst` | the table of deliberate test bugs and how they are run |
| `syn/lt_l2.sdc` | the timing constraints of synthesis |
| `sw/lt_l2_regs.h` | register offsets and fields for software |
| `tools/README.rst` | the team tools, their versions and which step each runs |

## Features

- Four banks (1, 2 or 4), each with a tag pipeline taking one lookup per cycle (arbitration at T0 registered before the arrays are read, array writes one cycle after the T4 decision), a same-set interlock that covers the data pipe and the write stage, and an init sweep after reset.
- MESI over 2 to 8 L1s with an inclusive directory (presence and exclusive flag per line, with its own SECDED and a copy of the tag entry), probes for every issuer (MSHR, writeback buffer, snoop), and back-invalidation.
- 4 to 16 MSHRs per bank running concurrently, secondary-miss merge, store merge into a pending miss, same-line ordering and a replay queue, and the response-slot rule that keeps parked requests from blocking completions.
- Masked tree PLRU under a per-bank, per-partition way mask, an eight-line writeback buffer, WRITE_BACK with COMP freeing the entry directly.
- A snoop tracker that never takes an MSHR, with the snoop table of the specification, and the coherency connect handshake.
- SECDED on tag, directory, PLRU and every 64-bit data word. Single-bit errors are corrected inline and written back. Poison is carried on every data channel. A clean-line double-bit error found by a hit, a probing hit or a partial store is recovered by invalidation and refetch, and one found by the scrubber or a victim read by invalidation. A dirty-line double-bit error is sent and rewritten poisoned. Tag errors are restored from the directory copy, directory errors rebuilt from probe acks, PLRU errors reset. Every entry or word in error is one event, also when more than one read finds it before its line is recovered, and no event is lost between a bank and the log.
- lt_ras: the error log of eight entries with its overflow flag, correctable counts per bank and way, way disable at `CE_THRESHOLD`, the error interrupt, and a patrol scrubber per bank.
- lt_umon and lt_part: true-LRU shadow tags of every core on 32 sampled sets with hit counters by stack position, and an epoch allocation per bank (floors, marginal gain, contiguous masks) that feeds the banks' effective masks without a flush, with software overrides and their fallback. Per-partition hit, miss and inter-partition eviction counters with freeze and clear.
- lt_maint: clean and clean-invalidate by address and by set/way, partition flush swept over every bank in parallel, and way disable by `WAY_ENABLE` or by the error threshold (the way leaves allocation, is swept, then leaves lookup). Cleans probe an exclusive L1, send WRITE_CLEAN and keep the line locked until the COMP.
- The register block with the full register map, per-core partition IDs and the APB port.

## Build and test

You need Verilator 5.052, slang, Verible, GNU make and a C++ compiler, and the team tools named in `tools/README.rst`. `bash .ci/run` runs what CI runs.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the default, layout (64 sets) and proof builds, and Verible's format check on every RTL file |
| `make elab` | reads each build into synthesis and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | the four unit testbenches and the top-level test list in the team's simulator, and a short top-level list in Verilator |
| `make mutants` | runs the deliberate test bugs of every unit on the table's CI line, now all 30 rows |
| `make synth` | synthesizes the default configuration at the slow corner against the 320 MHz clock, with the RAM macros, and prints area and the worst slack of each path group (outside CI) |
| `make model` | checks the message model and two runs of the pipeline model with rumur (outside CI) |
| `make formal` | the bounded proofs at the proof configuration (outside CI). `FORMAL_JOBS=1` runs one task at a time |
| `make pnr-syn pnr-flow pnr-report` | synthesizes, places and routes the layout block (one bank of 64 sets with the shared units) on ASAP7 and prints its area, routing check and slack at both corners (outside CI) |

The top-level tests are listed in `dv/tests/tests.list` with the configuration of each (`dv/tests/configs.list`). One test runs by hand with `LT_TEST_LIST=<file> bash dv/run_tests.sh`. The runner starts `LT_JOBS` tests at a time in list order, so the list begins with the tests that take 30 s or more, longest first.

The Verilator short list (`dv/tests/verilator.list`) is built with `LT_TB_BASE_TESTS` defined, which leaves the error, partitioning, maintenance and protocol-error test groups out of the testbench. It can therefore name only tests of `dv/tests/lt_tests.svh`, and a test of another group fails as unknown. Before that build, Verilator parses and elaborates the whole testbench, so a construct it cannot read fails in any group. With every group in, Verilator's translation takes about six minutes and the testbench module becomes one 23 MB C++ file, most of it one coroutine that holds every test. Without them the translation takes under two minutes, the largest file is 4 MB, and the C++ is built at `-O0` on every core.

CI runs `bash .ci/run` on a clean clone. It starts `make test-top-verilator` and `make lint` in the background, runs `make elab` and `make test-unit`, and then runs `make mutants` beside `make test-top`, so that the mutants fill the cores that the list's last long tests leave idle. Every log is printed. The last line, `ci: N passed, N failed`, adds up the unit testbenches, the top-level list, the mutants and the Verilator short list, and a step that stops without its count line (a missing tool, a failed build, a crash or a time-out) counts as one failure. CI aims at ten minutes. These are the times of each step run alone and in the last clean-clone run:

| Step | Alone, two threads | Clean-clone run, 8 cores |
| --- | --- | --- |
| `make lint` | 141 s | 506 s |
| `make elab` | 9 s | 9 s |
| `make test-unit` | 10 s | 13 s |
| `make test-top` (172 lines) | 1,775 s (`LT_JOBS=2`, the 140 lines of an earlier list) | 516 s |
| `make mutants` (30 rows) | 772 s (28 rows, one at a time) | 442 s |
| `make test-top-verilator` | 288 s (`LT_JOBS=2`): 73 s translation, 135 s C++, about 60 s for the five tests | 593 s |
| `bash .ci/run` | | 593 s |

The times alone were taken on a machine that other jobs shared, so they are upper bounds. In the clean-clone run, on an otherwise idle 8-core machine, each figure is the time from the start of the run to the end of the step, because the steps overlap. That run ended with `ci: 210 passed, 0 failed`.

## Verification

The testbench in `dv/` has an L1 model per core, a home node with DRAM and a peer agent whose traffic snoops the block, and one transaction-level reference model written from the specification, with a partition model (shadow tags, allocation, counters) beside it. A scoreboard checks every read value and its poison, exactly one response per request, and single writer or many readers across the L1 models. Error tests flip bits in the behavioral RAM models of the tag, directory, PLRU and data arrays and check the error log against what was injected. Every handshake, FIFO and invariant has a bound checker in `rtl/chk/`, including an allocation-inside-the-mask check at every miss, and `lt_coh_chk` runs the proof properties as SVA in every top-level test.

Beyond the seeds of the list, `err_accept_random` and `err_accept_multi` were run by hand, one list file per batch with `dv/run_tests.sh`, on about 450 seeds over the six configurations other than the default and on default seeds 2 to 12, while the design and the test changed during development. Every failure they found was traced. Three were faults of the block (an UPGRADE acked without data after a refetch, a stale WRITE_BACK accepted into a rebuilt directory entry, and one double-bit error logged twice), and one more (a snoop that missed an upgrading requester after a directory error) was found by c2w8b1 seed 17. The others were faults of the test's poison model. Each fault is fixed and each failing seed is in the list. The sweeps were not repeated on the final design.

The protocol models (`make model`) were checked with rumur while the coherence RTL was being written, and brought up to the pipeline timing changes, the maintenance clean and the refetch after a clean-line double-bit error. They found the UPGRADE fault above and two hangs of a recovery that waits for a WBB entry, which are fixed, and they now pass. The proofs (`make formal`) run the same RTL at 2 cores, 1 bank, 4 sets, 4 ways and 2 MSHRs per bank. One of their tasks cuts the partition registers and the effective way masks to values that the prover changes in every cycle and checks each miss allocation against the mask of its partition. Their results are in `doc/formal.rst`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| unloaded hit, request transfer to first response beat | at most 14 cycles | 13 cycles | `make test` (`perf_hit_latency`) |
| random-address hits from four cores, L1s dropping clean lines silently | at least 0.85 of two lines per cycle | 0.879 | `make test` (`perf_random_hits`) |
| the same with L1s that send EVICT | reported | 0.610 | `make test` (`perf_random_hits_evict`) |
| all-miss loads, FDAT_UP cycles with a fill beat, 64-cycle home node | at least 0.80 | 0.991 | `make test` (`perf_all_miss`) |
| the same with dirty victims | reported | 0.918 | `make test` (`perf_all_miss_dirty`) |
| isolation, victim hit rate shared over alone (Equation 4.1 of Understanding Cache Interference, Section 4.7.2), streaming aggressor on core 3 | at least 0.98 | 1.0000 (default), 0.9823 (8 cores, 16 ways) | `make test` (`part_isolation`) |
| clock at the slow corner, default configuration with RAM macros, synthesis estimate before placement | 320 MHz, no negative slack | worst setup slack 119 ps, no failing endpoint | `make synth` |
| message model | no error, under 5 minutes | 2,044,756 states, 7,878,058 rules fired in 185 s, no error | `make model` |
| pipeline model, clean run (2 ways) | no error, under 5 minutes | 1,381,194 states, 3,658,969 rules fired in 61 s, no error | `make model` |
| pipeline model, snoop run (1 way) | no error, under 5 minutes | 1,046,886 states, 2,800,915 rules fired in 38 s, no error | `make model` |
| proofs at 2 cores, 1 bank, 4 sets, 4 ways and 2 MSHRs per bank | bounded, with the depth stated | safety properties to depth 28, progress to depth 59, allocation with free partition IDs and masks to depth 31, all held; the copy without the response-slot fix fails progress as required. Run before the last bank changes (see Known issues) | `make formal` |
| deliberate test bugs (mutants) | every row killed, at most two waived | 29 of 30 killed, M23 waived (see Known issues) | `make mutants` (all 30 rows) |

The figures are from the default configuration, seed 1, in the team's simulator, except where the row names another configuration. The model rows give one `make model` run with two checker threads. With two threads the count of states before an error changes from run to run.

`make synth` reads the default configuration with the RAM wrappers mapped to the platform's macros, against `syn/lt_l2.sdc` (a 3,125 ps clock, 35% of the cycle on every input and output). The last run, on the design of the last CI run, gave 1,073,316 um2 in 1,191,724 cells, of which 596 are RAM macros, with 229,388 flip-flops, and this worst setup slack per path group:

| Path group | Worst slack | Make target |
| --- | --- | --- |
| input to register | 262 ps | `make synth` |
| register to register | 119 ps | `make synth` |
| register to output | 1,168 ps | `make synth` |
| input to output | 766 ps | `make synth` |

The worst register-to-register path is the write enable of a bank's data array, which synthesis leaves unbuffered on the 60 RAM macros of the bank and on the read-row register of the macro wrapper. Two later changes of the bank's decision at T4 missed the clock on the way: the WRITE_BACK on a rebuilt directory entry, which takes an MSHR, gave -73 ps (393 failing endpoints among the 2,000 listed), because the request row's hit or miss choice followed a WBB release caused by the data unit's snoop data at D3. The request row now matches against the registered WBB lookup, and a request that meets an entry released in that cycle parks with an immediate wake and replays, which gave -35 ps, with the worst path from the fabric unit's COMP through the release into the snoop and completion row. Keeping a rebuilt directory entry whole while an MSHR waits removed the rewrite of the entry from the request row, and the run above met the clock again.

The first synthesis run of the design gave -1,831 ps. The tag, directory and PLRU arrays are now read from the registered T0 selection and written one cycle after T4 from registered rows, the data array takes every operation from flops, T0 checks waiting requests against busy sets one cycle ahead, and lt_maint registers the command from the register block. These changes cost two cycles of hit latency (11 to 13) and random-hit throughput (0.918 to 0.879).

In the last clean-clone run of `bash .ci/run` (`make test`), the four unit testbenches passed (lt_data, lt_mshr, the bank with all five bank units, and the utility monitors with the epoch allocation and the counters), the top-level list gave 172 passed and 0 failed with no known failures left in it, and the five tests of the Verilator short list passed. The list covers 2, 4 and 8 cores, 8 and 16 ways, 1, 2 and 4 banks and 4, 12 and 16 MSHRs per bank, with every channel backpressured, random register start values and every bound checker on. In that list `err_accept_random` runs 17 lines over four configurations (default, small, c2w8b1 and c8w8b4) and `err_accept_multi` 3, and each line reports the errors it injected and how each was accounted for (for example 217 injected, 192 logged, 31 of them poisoned, and 25 rewritten, with 0 log overflows, at c8w8b4 seed 4).

## Known issues

Each line is a missed or unmeasured target, a waiver, a feature not yet built, or a weakness found by a run or by reading, with its reason. No test of the list fails.

Not built yet:

- The equivalence check of the routed netlist and the gate-level test of the layout block (`pnr-eq`, `pnr-gate`): not scripted, so `make pnr` stops after `pnr-report`.
- `make coverage`: not set up. The testbench without the error, partitioning, maintenance and protocol-error groups builds and runs in Verilator (`dv/tests/verilator.list`), which is the step coverage will use. Coverage of the whole list needs the whole testbench in Verilator, whose translation alone takes about six minutes.

Targets and checks not met or not measured:

- The layout block fails `make pnr-report` on 3 router DRC violations at one input pin of a shadow-tag macro of the utility monitor, where the wire meets a supply wire. This is the best figure after two attempts (806 in the first). Every net is routed, timing is met at both corners and the GDS is written (Layout block, Results).
- Timing is checked only by the synthesis estimate, with ideal clocks and wire loads estimated from area, and its margin is 119 ps. Hold, the fast corner and placed wires are checked only on the layout block of one bank, where `make pnr-report` gave a worst setup slack of +491.1 ps at WC and a worst hold slack of +12.1 ps at BC after routing. The snoop and completion row at T4 still takes the WBB release of the same cycle. The path from the fabric unit's COMP through that release was the worst one (-35 ps) in the run before the rebuilt-entry rewrite left the request row, by a reading of the RTL and not traced gate by gate, so a change of either row should be followed by `make synth`.
- `make formal` proves nothing unbounded. In its last whole run (one task at a time, 1,500 s limit per task, 39 min 40 s, PASS) the safety properties held to depth 28, `p_progress` to depth 59, and the allocation property with free partition IDs and masks to depth 31. After the change of the data unit, the WBB and the fabric unit, only the `bmc` and `alloc` tasks were run again, with the same result, and the stray tasks (`p_bank_prot_quiet`, depths 28 and 62) were run on their own. The later bank changes (the recovery hold, the refetch listing, the WRITE_BACK on a rebuilt directory entry, the rebuilt entry kept while an MSHR waits, and the request row's registered WBB match) have not been through the proofs. At those depths `p_way_mask` of the `bmc` task, `p_txn_bound` and the progress counters of the `bmc` task are vacuous, and the allocation property sees only the allocations before any line is installed, so it does not reach a victim that holds a valid line (the tree-PLRU choice). The top-level tests check every allocation with `a_alloc_mask`. The proofs do not cover data, errors, maintenance, way disable, or the way lt_part derives the masks from the registers (see `doc/formal.rst`).
- The protocol models are cut down to fit five minutes: the message model acts on one line with stores and has one double-bit error, of a probing hit, and the pipeline model covers one set in two runs (a clean with two ways, a snoop with one way), leaves out the scrubber, clean-invalidate, set/way operations, flush and way disable, and shows the response-slot deadlock only in a separate larger run.
- `perf_random_hits_evict` (0.610) is bounded by the bank lookup rate, because every EVICT takes a pipeline pass, and by the issue rate of the L1 model.
- The isolation ratio at 8 cores and 16 ways is 0.9823, only just above the 0.98 target, after the pipeline timing changes (0.9947 before them).
- Mutant M23 in lt_csr, which drops the banks' protocol error reports, survives and is waived, the first of the two waivers allowed. No sequence at the ports reaches a bank's detector alone, because the fabric unit and the ingress pass a fill beat, COMP or probe ack on to a bank only when it matches their own open transactions, which open no earlier and close no later than the bank's. The bank reports are therefore always zero at the top level, and the fault changes no port. The assertion `a_bank_prot_quiet` checks this in every top-level test, and the proof tasks `stray` and `stray_evict` bound it (to depth 28 with every choice free and to depth 62 around one scripted dirty eviction), with no unbounded proof. It also survives `prot_edge_fabric`, `prot_edge_pack`, `prot_same_cycle` and `prot_comp_before_data`. The bank detectors are kept as a second check.
- The partition counters stop at 2^32 - 1 and the monitors' hit counters at 65,535, but no test reaches either limit: the first needs over four billion counted requests and the second 65,536 sampled hits at one stack position within about one epoch.

Weaknesses found by reading or by runs:

- A request whose T4 pass meets a WBB entry that is released in the same cycle parks with an immediate wake and replays, because the request row now matches against the registered WBB lookup to shorten the bank's worst path. No test is written to reach that case, so how often it happens is not measured.
- A directory entry rebuilt after a double-bit error stays rebuilt, with every core listed, while an MSHR of a unique request waits for its fill, so that a snoop in that time probes the requester too. Such a snoop also probes cores that may hold nothing, which the specification allows. The bank testbench checks the race with two cores (`test_upgrade_dir_dbe_snoop`); the form with four or more cores was checked by reading, and no top-level directed test of it is written yet.
- CI builds the C++ of the testbench in Verilator only without the error, partitioning, maintenance and protocol-error groups. For the whole testbench Verilator only parses and elaborates, so a construct that fails in its later passes or in the C++ compiler shows only when the whole testbench is built by hand, for example with `LT_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" LT_TEST_LIST=dv/tests/verilator.list bash dv/run_tests.sh`, which takes about ten minutes.
- A snoop in its probe phase blocks its whole set at T0, which is safe but costs throughput under snoop load.
- T5 is in the same-set busy list, which holds the next pass of the set one more cycle. The pipeline model finds no error without it, because the check one cycle ahead and the registered selection already keep every T1 read after the T5 write; whether another reader of the arrays needs it has not been checked.
- A maintenance or scrub pass waiting at T0 goes ahead of every other pass after four cycles, and new requests are held back while its set is busy, so it is taken within the specification's 16 cycles only while its set is not held longer. A snoop in its probe phase or a run of completions to that set can delay it further.
- An EVICT, or a WRITE_BACK to a line that is S in the L2, that finds a directory entry rebuilt after a double-bit error does not probe the other cores (the WRITE_BACK's data is dropped, because no L1 can hold such a line in M), so the entry stays rebuilt until the next read or store of the line. A WRITE_BACK to an E or M line on a rebuilt entry takes an MSHR and invalidates every core, which also removes S copies that a downgrade would have kept, and leaves the line M even when its data did not change.
- A clean-line double-bit error found by the data read of a hit that probes another holder is refetched by that hit's own MSHR in the same way, not through the WBB and a replay as a miss. The ports see the same invalidate probes, no write back, one fabric read and the grant a miss would give, but the line stays in its way and keeps its stored partition ID, where a miss would choose a victim and take the requester's partition. A SNP_SHARED during the refetch is answered S and leaves the L2 copy, which the refetch replaces, in E.
- A scrub read that finds a clean-line double-bit error while another recovery waits in its bank is dropped, and so is a recovery whose line has become dirty, been locked or left; the next access to the line finds the error again. It is not logged again while the line is among the last four such lines of its bank, but a line found again after four newer ones is logged twice. The scrub interval timer is shared by the banks, and the scrub position is kept when `SCRUB_CTRL.EN` is cleared and set again.
- A way-disable request already offered to lt_maint is not withdrawn when software clears that way's correctable count in the meantime.
- An MSHR that was hit by a SNP_INV during an upgrade sends a second, redundant invalidate probe after its fill.
- A WRITE_BACK or WRITE_CLEAN already offered to the fabric unit can no longer be cancelled by a snoop, so the home node drops its data as coming from a non-owner (the specification allows both outcomes).
- A way-disable sweep ends with `MAINT_BUSY` clearing but sets neither `MAINT_STATUS.DONE` nor `IRQ_STATUS.MAINT_DONE`, which belong to commands. A set/way command naming a bank, set or way that the configuration lacks finishes at once without touching the cache.
- lt_maint waits 128 cycles between taking a way out of allocation and its first sweep pass, which covers a mask update of up to 64 cycles in lt_part. A flush or set/way pass retries on a way locked by any MSHR, whatever its partition, so a flush under heavy miss traffic can take long.
- The shadow tags of the utility monitors carry no SECDED. An error there changes only the hit counts that steer the allocation, never data or coherence.
- The allocation of an epoch sums the hit counters over 18 cycles while monitor events keep arriving, so a test that predicts the exact masks must stop traffic before the epoch ends. `part_umon_drops` needs the monitor queue to overflow under hits from four cores, which the specification does not require.
- The count model of `part_counters` predicts hits only while every L2 line is E or M and every mask holds every way, so the counters are checked exactly only under those conditions.
- `err_accept_random` learns the poison of a data double-bit error from the error log, because the testbench does not track whether the L2 copy is dirty. It accepts either outcome for a word that a store or an L1 copy may have replaced (reported as poison outcomes left open), does not check L1 hits, keeps at most one open error per set, and treats an error whose word changes and then stays unlogged for 2,000 cycles as rewritten. `err_accept_multi` runs the same traffic with up to three open errors per set, in different code words and never in the tag and directory entries of one way, and checks every L1 hit. It also requires a data double-bit error to be logged as recovered when the line's L2 copy is clean for sure, that is filled from the fabric before the injection and given no WRITE_BACK, M probe ack or WRITE_PARTIAL since. That holds for few errors (0 to 19 per run), and for every other line the poison is still learned from the log. Both tests keep the 2,000-cycle rule.
- The error tests accept either poison outcome for a poisoned word once an L1 has sent M data without poison on that word (WRITE_BACK or probe ack), or while a WRITE_BACK of the line is open at the log entry, because the L1's copy may predate the poisoning. The unpoisoned outcome then takes the word's value from any write that was live without the poisoning, in either order of overlapping writes, so it is as loose as the check of a read at that time.
- `err_dbe_clean_scrub_probe` holds a probe ack while the scrubber sweeps the line's set and way, but the scrubber and the hit do not both log the word there, so only `err_dbe_clean_scrub_window`, which times the read against the scrub pass, reproduced the double entry before the data unit's fix. The hold is kept under the 2,000 cycles that the coherence checker allows a request.
- The older helper `flip_data_word` flips the two bits of a double-bit error in separate cycles, so the hardware can see two single-bit errors instead. The newer error tests flip both bits at once.
- The coherence checker takes the grant of a fill beat that the block drops as a protocol error, so `prot_err_causes` and `prot_edge_fabric` repeat the real grant in their injected beats, and inject beats only into reads whose grant they know, never into reads of the random traffic.
- A beat 0 of an M probe ack followed by another beat 0 of the same core is dropped without a report, and a beat 1 is matched to the beat 0 before it without comparing IDs, as the specification states. A broken M ack is reported only when a beat 1 comes without its beat 0, and the probe it belonged to stays open.
- The protocol-error edge tests run their random traffic in every bank but the one they inject into, so no other request shares that bank's MSHRs, WBB entries or probe IDs while the errors come. The round under traffic is left out on one-bank configurations, and `prot_same_cycle` runs with the block idle only.
- The request buffer of each bank keeps 8,192 bits of request data in flops, above the 4,096-bit size at which other arrays use RAM macros (`make synth` lists it with the other flop arrays).
- `make elab` warns that the read of the data unit's seven-place queue can pass the end of the array. The read pointer wraps at seven, so the read never leaves the array.
