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
| `make mutants` | runs the deliberate test bugs of the units whose rows are all killed |
| `make synth` | synthesizes the default configuration at the slow corner against the 320 MHz clock, with the RAM macros, and prints area and the worst slack of each path group (outside CI) |
| `make model` | checks the message model and two runs of the pipeline model with rumur (outside CI) |
| `make formal` | the bounded proofs at the proof configuration (outside CI). `FORMAL_JOBS=1` runs one task at a time |

The top-level tests are listed in `dv/tests/tests.list` with the configuration of each (`dv/tests/configs.list`). One test runs by hand with `LT_TEST_LIST=<file> bash dv/run_tests.sh`. The runner starts `LT_JOBS` tests at a time in list order, so the list begins with the tests that take 30 s or more, longest first.

The Verilator short list (`dv/tests/verilator.list`) is built with `LT_TB_BASE_TESTS` defined, which leaves the error, partitioning, maintenance and protocol-error test groups out of the testbench. It can therefore name only tests of `dv/tests/lt_tests.svh`, and a test of another group fails as unknown. Before that build, Verilator parses and elaborates the whole testbench, so a construct it cannot read fails in any group. With every group in, Verilator's translation takes about six minutes and the testbench module becomes one 23 MB C++ file, most of it one coroutine that holds every test. Without them the translation takes under two minutes, the largest file is 4 MB, and the C++ is built at `-O0` on every core.

CI runs `bash .ci/run` on a clean clone. It starts `make test-top-verilator` and `make lint` in the background, runs `make elab` and `make test-unit`, and then runs `make mutants` beside `make test-top`, so that the mutants fill the cores that the list's last long tests leave idle. Every log is printed. The last line, `ci: N passed, N failed`, adds up the unit testbenches, the top-level list, the mutants and the Verilator short list, and a step that stops without its count line (a missing tool, a failed build, a crash or a time-out) counts as one failure. CI aims at ten minutes. These are the times of each step run alone and in the last clean-clone run:

| Step | Alone, two threads | Clean-clone run, 8 cores |
| --- | --- | --- |
| `make lint` | 141 s | 1,100 s |
| `make elab` | 9 s | 10 s |
| `make test-unit` | 10 s | 16 s |
| `make test-top` | 1,775 s (`LT_JOBS=2`, the 140 tests before the protocol-error edge tests) | 1,092 s |
| `make mutants`, 28 rows | 772 s (one row at a time) | 820 s |
| `make test-top-verilator` | 288 s (`LT_JOBS=2`): 73 s translation, 135 s C++, about 60 s for the five tests | 1,215 s |
| `bash .ci/run` | | 1,215 s |

The times alone were taken on a machine that other jobs shared, so they are upper bounds. In the clean-clone run each figure is the time from the start of the run to the end of the step, because the steps overlap. Other jobs shared the machine during that run (load average about 35), and Verilator got 93 s of processor time for a translation that took 757 s.

## Verification

The testbench in `dv/` has an L1 model per core, a home node with DRAM and a peer agent whose traffic snoops the block, and one transaction-level reference model written from the specification, with a partition model (shadow tags, allocation, counters) beside it. A scoreboard checks every read value and its poison, exactly one response per request, and single writer or many readers across the L1 models. Error tests flip bits in the behavioral RAM models of the tag, directory, PLRU and data arrays and check the error log against what was injected. Every handshake, FIFO and invariant has a bound checker in `rtl/chk/`, including an allocation-inside-the-mask check at every miss, and `lt_coh_chk` runs the proof properties as SVA in every top-level test. Before the data unit kept a list of the clean lines whose errors it has logged, `err_accept_random` was also run by hand, one list file per batch with `dv/run_tests.sh`, on seeds 1 to 20 of every configuration but the default and on seeds 2 to 4 of the default: 119 of 123 runs passed, and the four failures, c2w8b1 seeds 6, 8, 12 and 17, logged one double-bit error twice. `err_accept_multi` passed 70 of 72 runs on seeds 1 to 12 of the same six configurations, and c2w8b1 seeds 3 and 6 failed the same way. With the list, c2w8b1 seeds 6, 8 and 12 of `err_accept_random`, seeds 3 and 6 of `err_accept_multi` and `err_dbe_clean_scrub_window` pass. Seed 17 then failed on a directory double-bit error met by a snoop during an UPGRADE, and it passes since the rebuilt entry keeps the UPGRADE's requester listed. With the corrected poison model, seeds 17 to 30 of c2w8b1 pass. The other sweep runs were not repeated on that design. The protocol models were checked with rumur (`make model`) while the coherence RTL was being written, and brought up to the pipeline timing changes, the maintenance clean and the refetch after a clean-line double-bit error. They found three faults of the RTL, which are fixed, and now pass. The proofs (`make formal`) run the same RTL at 2 cores, 1 bank, 4 sets, 4 ways and 2 MSHRs per bank. One of their tasks cuts the partition registers and the effective way masks to values that the prover changes in every cycle and checks each miss allocation against the mask of its partition; their results are in `doc/formal.rst`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| unloaded hit, request transfer to first response beat | at most 14 cycles | 13 cycles | `make test` (`perf_hit_latency`) |
| random-address hits from four cores, L1s dropping clean lines silently | at least 0.85 of two lines per cycle | 0.879 | `make test` (`perf_random_hits`) |
| the same with L1s that send EVICT | reported | 0.610 | `make test` (`perf_random_hits_evict`) |
| all-miss loads, FDAT_UP cycles with a fill beat, 64-cycle home node | at least 0.80 | 0.991 | `make test` (`perf_all_miss`) |
| the same with dirty victims | reported | 0.918 | `make test` (`perf_all_miss_dirty`) |
| isolation, victim hit rate shared over alone (Equation 4.1 of Understanding Cache Interference, Section 4.7.2), streaming aggressor on core 3 | at least 0.98 | 1.0000 (default), 0.9823 (8 cores, 16 ways) | `make test` (`part_isolation`) |
| clock at the slow corner, default configuration with RAM macros, synthesis estimate before placement | 320 MHz, no negative slack | missed: worst setup slack -35 ps, 92 failing endpoints, total -3,118 ps | `make synth` |
| message model | no error, under 5 minutes | 2,044,756 states, 7,878,058 rules fired in 185 s, no error | `make model` |
| pipeline model, clean run (2 ways) | no error, under 5 minutes | 1,381,194 states, 3,658,969 rules fired in 61 s, no error | `make model` |
| pipeline model, snoop run (1 way) | no error, under 5 minutes | 1,046,886 states, 2,800,915 rules fired in 38 s, no error | `make model` |
| proofs at 2 cores, 1 bank, 4 sets, 4 ways and 2 MSHRs per bank | bounded, with the depth stated | safety properties to depth 28, progress to depth 59, allocation with free partition IDs and masks to depth 31, all held; the copy without the response-slot fix fails progress as required | `make formal` |
| deliberate test bugs (mutants) | every row killed, at most two waived | 29 of 30 killed, 1 survived (M23), none waived | `dv/mutants/run.sh` (all rows); `make mutants` runs the 28 rows of the units whose rows are all killed |

The figures are from the default configuration, seed 1, in the team's simulator, except where the row names another configuration. The model rows give one `make model` run with two checker threads. With two threads the count of states before an error changes from run to run.

`make synth` reads the default configuration with the RAM wrappers mapped to the platform's macros, against `syn/lt_l2.sdc` (a 3,125 ps clock, 35% of the cycle on every input and output). The last run gave 1,073,296 um2 in 1,191,252 cells, of which 596 are RAM macros, with 229,388 flip-flops, and this worst setup slack per path group:

| Path group | Worst slack | Make target |
| --- | --- | --- |
| input to register | 262 ps | `make synth` |
| register to register | -35 ps | `make synth` |
| register to output | 1,188 ps | `make synth` |
| input to output | 785 ps | `make synth` |

The failing paths end at the registered tag and directory rows of a bank's T4 decision, which are written at T5. The worst starts at the COMP of the fabric unit, which can release a WBB entry in the same cycle. The release drops the entry's match at T4, so that a snoop never meets a freed entry, and the snoop and completion row then chooses the way entry that is written. Before the release was taken out of the request row, the worst path (-73 ps, 393 failing endpoints, total -2,775 ps) started at the ack bookkeeping of the data unit's stage D3. The snoop data leaving D3 ends the WBB entry's snoop and so releases it, and the request row's hit or miss choice followed the release. The request row now matches against the registered WBB lookup, and a request that meets an entry released in that cycle parks with an immediate wake and replays. The WRITE_BACK on a rebuilt directory entry, which takes an MSHR, added a branch to that choice. Earlier runs met the clock with 145 ps and then 119 ps.

The first synthesis run of the design gave -1,831 ps. The tag, directory and PLRU arrays are now read from the registered T0 selection and written one cycle after T4 from registered rows, the data array takes every operation from flops, T0 checks waiting requests against busy sets one cycle ahead, and lt_maint registers the command from the register block. These changes cost two cycles of hit latency (11 to 13) and random-hit throughput (0.918 to 0.879).

In `make test` the four unit testbenches pass (lt_data, lt_mshr, the bank with all five bank units, and the utility monitors with the epoch allocation and the counters), and the top-level list gave 137 passed, 0 failed, with three `err_accept_random` known failures run and reported but not counted. One of them, `err_accept_random` at c2w8b1 seed 3, passes now and is counted, and two seeds of that test (c2w8b1 8 and 12) have been added since. The seven lines of the four protocol-error edge tests were added to the list after that run, and they pass when run by themselves in the team's simulator. A COMP that comes before its write's last data beat on FDAT_DN is now flagged as `COMP_NO_ENTRY`, so `prot_comp_before_data` passes. After that change the bank unit testbench and the `prot_*`, `smoke_*`, `maint_*` and `model_clean_*` lines and `perf_all_miss_dirty` were run by themselves and passed, but the whole list was not rerun. Also since that run, `err_accept_multi`, `err_dbe_clean_scrub_probe`, `err_dbe_clean_scrub_window`, `err_dbe_clean_two_readers`, `err_dir_dbe_writeback`, `err_upgrade_refetch` and `err_recover_wbb_snoops` were added and the reference model's poison rules were corrected, which turned the `err_accept_random` failures at c8w8b4 seed 4 and small seed 16 into passes. Those lines were run one at a time, not in a run of the whole list. Before the corrected poison model and the directed error tests were merged, the whole list was run once more with the refetch, rebuilt-entry and recovery-hold fixes in the design, and gave 149 passed, 0 failed, with four known-failure lines run and reported, of which `err_accept_random` at c2w8b1 seed 17 passes on this design. The list covers 2, 4 and 8 cores, 8 and 16 ways, 1, 2 and 4 banks and 4, 12 and 16 MSHRs per bank, with every channel backpressured, random register start values and every bound checker on. Five of its tests also run in Verilator on the 64-set configuration. The times of the CI steps are under Build and test. A clean-clone run of `bash .ci/run` on 8 cores that other jobs shared took 1,215 s (184 passed, 0 failed), so the ten-minute aim has not been shown.

## Known issues

Each line is a failing test, a missed or unmeasured target, a feature not yet built, or a weakness found by a run or by reading, with its reason.

Failing tests (run by `make test`, reported and not counted):

- `err_accept_random` was also run by hand on this design at small seeds 20 to 70, c8w8b4 8 to 40, default 2 to 8, c2w8b1 4 to 10, c2w16b2 and c4w8b2 1 to 10, and c8w16b4 1 to 4. Small 31 and c8w8b4 32 failed on two faults of the block that are fixed, and both are now in the test list. Seeds c8w8b4 26, 27 and 31 and c8w16b4 2 and 3 failed on faults of the test's poison model that are now corrected, as did small 16 and 40. Seeds c2w8b1 6 and 8 logged one clean-line data double-bit error twice, because a scrub read and a request read both found it before its recovery, which the data unit's list of logged lines now prevents. Every other seed passes. Small 16 and 40 are in the test list, the other failing seeds are not. With the corrected poison model, but before the data unit's list of logged lines was merged, `err_accept_random` also passed at small 71 to 100, c8w8b4 41 to 70, default 9 to 12, c8w16b4 5 to 10, c2w16b2 and c4w8b2 11 to 20 and c2w8b1 13 to 22, and `err_accept_multi` at small and c8w8b4 2 to 8 and c2w8b1 2, 4 and 5, except for these: c2w8b1 14 and 17 and `err_accept_multi` c2w8b1 3 logged a word twice (the case that the list of logged lines fixes, not rerun with it), and c8w8b4 44 failed because the model, when an UPGRADE let an L1 keep its copy of a poisoned word, took the word's value from one order of two overlapping writes where the block used the other. That test fault is corrected, since the model now accepts every value the word could have held without the poisoning, and c8w8b4 44 passes and is in the test list.

Model checks (run by `make model`, outside CI):

- Before the fixes of the refetch listing and of the recovery hold, the message model found an UPGRADE acked without data to a core that the refetch of a probing hit had invalidated (520,751 states), and both runs of the pipeline model found the deadlock of a recovery that waits for a WBB entry while holding the snoops and the internal passes of its set. The models keep these two older rules behind the constants `REFETCH_KEEPS_LISTING` and `RECOVERY_HOLDS_ALL`, which are now set to what the RTL does.

Not built yet:

- `make pnr`, the equivalence check of the routed netlists and the gate-level test: not scripted, so the layout of one bank reduced to 64 sets with the shared units has not been run.
- `make coverage`: not set up. The testbench without the error, partitioning, maintenance and protocol-error groups builds and runs in Verilator (`dv/tests/verilator.list`), which is the step coverage will use. Coverage of the whole list needs the whole testbench in Verilator, whose translation alone takes about six minutes.

Targets and checks not met or not measured:

- The ten-minute aim of CI is not shown. The only clean-clone run of the present CI order took 1,215 s on a machine that other jobs loaded to about 35 runnable jobs on 8 cores. The steps run alone took about 3,600 s of processor time in all, which an unshared 8-core machine needs at least 7.5 minutes for. The time of an unshared run has not been measured.
- The 320 MHz clock is missed by 35 ps in the synthesis estimate (`make synth`, 92 failing endpoints). The worst path runs from the COMP of the fabric unit to the tag row written after T4. Reading the RTL, it goes through the WBB release and the snoop and completion row, which was not traced gate by gate. Taking the release out of that row needs another way to hold a snoop that meets an entry being freed, without a change at the fabric port, and has not been done. Timing is checked only by the synthesis estimate, with ideal clocks and wire loads estimated from area. Hold, the fast corner and placed wires are checked only by `make pnr`, which is not scripted.
- `make formal` proves nothing unbounded. In its last run (one task at a time, 1,500 s limit per task, 39 min 40 s, PASS) the safety properties held to depth 28, `p_progress` to depth 59, and the allocation property with free partition IDs and masks to depth 31. After the later change to the data unit, the WBB and the fabric unit, only the `bmc` and `alloc` tasks were run again, with the same result. At those depths `p_way_mask` of the `bmc` task, `p_txn_bound` and the progress counters of the `bmc` task are vacuous, and the allocation property sees only the allocations of the first 15 cycles after the first miss, before any line is installed, so it does not reach a victim that holds a valid line (the tree-PLRU choice). The top-level tests check every allocation with `a_alloc_mask`. The proofs do not cover data, errors, maintenance, way disable, or the way lt_part derives the masks from the registers (see `doc/formal.rst`). The stray tasks, which check that the banks report no protocol error, came from another branch: they passed on the design just before the COMP match moved behind the write data and again after that change, `p_bank_prot_quiet` bounded to depths 28 and 62, but were not part of the run above.
- The protocol models are cut down to fit five minutes: the message model acts on one line with stores and has one double-bit error, of a probing hit, and the pipeline model covers one set in two runs (a clean with two ways, a snoop with one way), leaves out the scrubber, clean-invalidate, set/way operations, flush and way disable, and shows the response-slot deadlock only in a separate larger run.
- `perf_random_hits_evict` (0.610) is bounded by the bank lookup rate, because every EVICT takes a pipeline pass, and by the issue rate of the L1 model.
- The isolation ratio at 8 cores and 16 ways is 0.9823, only just above the 0.98 target, after the pipeline timing changes (0.9947 before them).
- One mutant survives: M23 in lt_csr, which drops the banks' protocol error reports. No sequence at the ports reaches a bank's detector alone, because the fabric unit and the ingress pass a fill beat, COMP or probe ack on to a bank only when it matches their own open transactions, which open no earlier and close no later than the bank's. The bank reports are therefore always zero at the top level, and the fault changes no port. The assertion `a_bank_prot_quiet` checks this in every top-level test, and the proof tasks `stray` and `stray_evict` bound it, to depth 28 with every choice free and to depth 62 around one scripted dirty eviction with stray transfers from step 40 (Formal verification, Results), but there is no unbounded proof, so the row is neither killed nor shown equivalent. It also survives `prot_edge_fabric`, `prot_edge_pack` and `prot_same_cycle` (small seed 1, and c8w8b4 seed 2) and, once the COMP fix was in, `prot_comp_before_data` (small seed 1), which raise every cause at the edges of its transaction, idle and under traffic. lt_csr has not joined the mutant run of CI.
- The partition counters stop at 2^32 - 1 and the monitors' hit counters at 65,535, but no test reaches either limit: the first needs over four billion counted requests and the second 65,536 sampled hits at one stack position within about one epoch.

Weaknesses found by reading or by runs:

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
