Bank pipeline model
===================

The bank pipeline model is a Murphi description of one bank's tag pipeline,
cycle by cycle from T0 to T5, together with every table that the pipeline reads
at T1 and writes at T4. It sits beside the message-level coherence model and is
checked with rumur. You run both with ``make model``, which is not part of CI.

What the model contains
-----------------------

The bank is reduced to the smallest size at which requests still collide on a
set, an MSHR, a WBB entry and a response slot. ``make model`` runs it three
times, because one run with every event does not finish in five minutes. The
clean run has two lines and two ways, so that a clean and a hit on the other
line meet in one set. The snoop run has three lines and two ways, so that a
miss of the third line must evict one of the other two. A snoop can then meet
the victim's WRITE_BACK, and a request of another line can reach T4 while a
snoop probes, with the snooped line among the candidate victims. The one-way
snoop run has two lines and one way, so that every miss evicts the other
line, and two requests outstanding per L1.

.. list-table:: Model size
   :header-rows: 1

   * - Table or unit
     - Size in the model
     - Default of the design
   * - cores (L1s)
     - 2
     - 4
   * - sets and ways
     - 1 set, 2 ways (1 way in the one-way snoop run)
     - 512 sets, 16 ways
   * - lines
     - 2 (clean run and one-way snoop run), 3 (snoop run)
     - any
   * - requests outstanding per L1
     - 3 (clean run), 1 (snoop run), 2 (one-way snoop run)
     - 32
   * - MSHRs
     - 2
     - 12
   * - merged stores per MSHR
     - 2
     - 4
   * - WBB entries
     - 1
     - 8
   * - snoop tracker entries
     - 1
     - per the specification
   * - request-buffer slots per core
     - 2
     - RB_SLOTS
   * - response slots per core
     - 2 lines
     - 2 lines (the minimum)
   * - data-pipe places
     - 3
     - 8
   * - events per run
     - 3 requests, 1 clean-line DBE, and 1 clean (clean run) or 1 snoop,
       SNP_SHARED or SNP_INV (snoop runs)
     - any

T0 selects one pass per cycle, and the selection is registered into T1, which
reads the tag, directory and PLRU arrays. The priority is that of the RTL:
completion passes, snoop passes (lookup or complete), recovery passes, the one
woken request that the replay queue offers, and new requests. Maintenance and
internal passes have the lowest priority but go first once they have waited
too long, so the model lets them go at any cycle in which their set is free.
A pass that may answer a core with data or an UPGRADE grant reserves that
core's response slot at T0 and is not selected without one.

The T1 CAMs of the MSHRs and the WBB are carried to T4. A WBB entry that is
released on the way is dropped from the carried match. T4 applies the decision
table: hits, MSHR allocation with victim choice and WBB allocation, store
merge, parking with its wake condition, WRITE_BACK and EVICT handling, the
clean-line recovery pass, the snoop table, the completion pass and the
maintenance and internal passes. Probes go into lt_egress at T4. The rows that
T4 decides are written into the arrays at T5.

The data pipe is an in-order queue that finishes each operation after any
number of cycles, because the one-port data array is shared with fills and
victim reads. A hit read queues its response, and a partial store applies its
read-modify-write, when its operation finishes. A completion pass writes the
line and queues its response and merged-store acks in the same way. The dirty
flag that judges a double-bit error is taken at T4.

A maintenance clean by address goes through the pipeline as in the RTL. The
clean pass waits while an MSHR or another clean holds the line, finishes at
once when the line is absent or clean with no exclusive L1, and otherwise takes
a WBB entry, sends a downgrade probe to the exclusive L1 and clears the
exclusive flag. L1 dirty data from the ack is written into the line by a merge
pass. The entry sends WRITE_CLEAN when the line is dirty, and after the COMP a
finish pass turns a line that is still M into E and frees the entry. The
clean's way is locked against victim choice, a request to the line parks on the
entry, and a snoop takes the line over once the probe and merge are done.

The environment answers within its rules. L1s send requests as the
specification allows (one read per line, WRITE_PARTIAL only from I, UPGRADE
only from S), turn E into M on a store, take RSP and PRB in order and answer
probes at once. The home node sends fills (DATA_S or DATA_E) and COMPs at any
time, takes write-backs, and sends one snoop, never between a fill and its
COMP_ACK. It snoops only a line that it has filled for this L2 (home-node duty
1), and it keeps that listing after a WRITE_BACK, which allows more snoops than
a home node sends. Because it serializes each line, it sends no COMP for a line
while its snoop of that line is unanswered. One double-bit error may be found
by a hit read or a partial store of a line that is clean in the L2. COMP frees
a victim's WBB entry with no pipeline pass.

Stalls and bypasses
-------------------

The model has the stalls of the RTL and no bypass:

* A set is busy while a pass is in T1 to T5, and while the data pipe holds a
  read or an operation that answers with data or a grant.
* A snoop in its probe phase, from the T4 of a lookup that sends probes to the
  T4 of its complete pass, holds its line and not its set. A request of that
  line parks at T4 until the complete pass, and its recovery pass and a clean
  of the line wait at T0. A miss of another line never chooses the snooped
  way as its victim, and parks until a way is released or the snoop ends when
  no other way can be chosen. Passes of other lines go ahead.
* Completion passes, recovery passes and requests are checked against the busy
  sets of the cycle before and against the pass that entered T1 in this cycle.
* Snoops and maintenance and internal passes are checked against the busy sets
  of this cycle.
* A request-buffer slot that waits for a clean-line recovery holds its set
  against requests, replays, snoops and maintenance and internal passes, but
  not against completion passes. Requests and replays see that hold one cycle
  late, like the busy sets.
* A recovery pass that needs a WBB entry waits while none is free. The RTL
  runs the pass and leaves the slot waiting, which holds the set for the same
  cycles.
* The data pipe must have a free place for every pass in T1 to T4.
* A pass that needs a response slot waits for one at T0.
* A new request parks behind a parked request of its line, a replay only
  leaves the queue at the head of its line, and a miss parks when no MSHR is
  free, when its way is locked or when its victim needs a WBB entry and none is
  free.
* An UPGRADE of an S line sends its invalidate probes after its fill.

Because every line is in one set, at most one pass is in T1 to T5 at a time.
The model therefore takes the T1 to T4 edges in one step, and the edges into
and out of T5 in another. Events of the environment fall between the T1 CAM and
the T4 decision, and in the cycle after T5 in which only the check one cycle
ahead still holds the set. For the same reason the snoop tracker's entry
reads the same at a request's T1 CAM and at its T4, so the model checks the
snoop's hold at T4. The model applies the decided rows to its arrays
at T4, and it asserts that no pass reads the arrays at T1 in the cycle of a T5
write, which is the hazard that T5's place in the busy list closes.

What the model checks
---------------------

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - How it is checked
   * - one owner per line
     - invariant over tag array, MSHRs and WBB (an UPGRADE or probing MSHR
       keeps the line in its target way, and a clean keeps it in its own way)
   * - one writer or many readers, inclusion
     - invariants over the L1s and the directory presence bits
   * - data
     - every copy carries a flag that is cleared when another copy is written.
       A data response, a write-back or WRITE_CLEAN and snoop data must be
       current, and an L1 in E or M must hold current data
   * - order
     - answers to one core and line are checked against acceptance order
   * - hit answer before a later same-set pass reaches T4
     - assertion at every T4
   * - busy check one cycle ahead
     - assertion that a pass chosen by the registered check finds its set free
       now, and that no T1 read meets a T5 write
   * - a snoop keeps its line through its probe phase
     - assertion at its complete pass, and assertions that no completion
       pass or merge or finish pass of the snooped line runs before it
   * - exactly one answer per request
     - assertion at every answer, and every request must complete
   * - no lost wake-up
     - invariant that a parked request which is not woken waits on a condition
       still unmet (also for a retried snoop)
   * - response slots
     - invariant that free and held slots add up to two lines per core
   * - deadlock
     - rumur's deadlock check. Only a quiescent bank may stop
   * - merged-store acks
     - the acks owed by an MSHR are answered by its completion pass and
       checked for order and count like any answer
   * - races reached
     - covers, each of which must hold in some state: a clean waiting for an
       MSHR of its line, a request parked behind a clean, a clean waiting for
       its merge pass and for its finish pass, a snoop meeting a victim whose
       WRITE_BACK has gone, a request waiting for a snoop of its line, a
       request and a completion pass of another line during a snoop's probe
       phase, a miss that passes over the snooped way for a valid victim, a
       miss that waits for the snoop because no other way can be chosen, a
       completion pass running while a recovery waits, a cycle in which only
       the check one cycle ahead holds the set, and an UPGRADE probing after
       its fill. A cover of an event that a run leaves out holds at once

Results
-------

``make model`` runs the model three times with one checker thread. The
constants below are set on the command line, and every other constant keeps
the value of the file.

.. list-table:: Runs of ``make model``
   :header-rows: 1
   :widths: 22 30 48

   * - Run
     - Constants
     - Left out
   * - ``lt_pipe`` (clean run)
     - none
     - snoops and a third line
   * - ``lt_pipe_snoop`` (snoop run)
     - ``NLINE`` 3, ``SNP_BUDGET`` 1, ``CLEAN_BUDGET`` 0, ``MAX_OUT`` 1
     - the clean and a second request outstanding per L1
   * - ``lt_pipe_snoop_one_way``
     - ``NWAY`` 1, ``SNP_BUDGET`` 1, ``CLEAN_BUDGET`` 0, ``MAX_OUT`` 2
     - the clean, a third line, a second way and so a miss that passes over
       the snooped way, and a third request outstanding per L1

Both snoop runs take SNP_SHARED as well as SNP_INV and have the clean-line
DBE. A snoop therefore meets a miss that must choose between the snooped way
and another way only with one request per L1, and meets two requests of one
L1 only with one way.

.. list-table:: Results
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - ``lt_pipe`` (clean run)
     - no error, every cover reached
     - 1,383,778
     - 3,664,521
     - 75 s
   * - ``lt_pipe_snoop``
     - no error, every cover reached
     - 530,841
     - 1,445,397
     - 41 s
   * - ``lt_pipe_snoop_one_way``
     - no error, every cover reached
     - 844,196
     - 2,231,074
     - 47 s

The figures are from the ``make model`` run given in the Protocol models
document, at a load of about 4 to 10 on the 8-core machine.

The snoop run was cut down twice. With three requests outstanding per L1 and
both snoop types (``NLINE=3 SNP_BUDGET=1 CLEAN_BUDGET=0``) it found no error
in 3,075,718 states and 8,787,061 rules fired but took 352 s. With two
requests and SNP_INV only, as ``make model`` ran it before the present runs,
it found no error in 1,544,590 states and took 145 s with one thread at a
load of about 6 to 10. The two snoop runs above replace it.

A run with one way, a clean and a snoop together and the hold narrowed
explored 7,850,000 states in 13 minutes without an error and was stopped
before it ended, so it is no pass. That run predates the line hold of
snoops.

Six constants remove one rule each so that you can see what it guards
against, and one keeps a fault of the RTL in the model. The first four rows
were measured before the pipeline timing changes, with 2 ways and no clean,
and were not run again. The one-way snoop run of ``RECOVERY_HOLDS_ALL`` and
the run of ``SNOOP_VICTIM_EXCLUSION`` use the constants of the present runs
and one thread.

.. list-table:: Constants under test
   :header-rows: 1

   * - Constant
     - Rule
     - Result
     - States to the error
   * - ``PARK_FREES_SLOT`` false (4 lines, 4 RD_SHARED requests)
     - a parked request gives back its response slot
     - deadlock: both MSHRs wait for slots held by two parked misses
     - 51,328
   * - ``DPIPE_INTERLOCK`` false
     - the set interlock covers the data pipe
     - a pass reaches T4 before the earlier answer of its set is queued
     - 99,403
   * - ``LIVE_WAKE_CHECK`` false
     - the wake condition is checked live at T4
     - a request parks on a WBB entry that freed after T1 and never wakes
     - 816,271
   * - ``CLEAN_DBE_DISCARD`` false
     - a partial store that finds a clean-line DBE is not applied
     - a later snoop answers with the corrupted line as current data
     - 717,548
   * - ``WRITE_STAGE_INTERLOCK`` false (clean run, ``RECOVERY_HOLDS_ALL``
       false)
     - T5 is in the busy list
     - no error, 1,839,661 states and 5,090,474 rules fired in 177 s
     - none
   * - ``RECOVERY_HOLDS_ALL`` true
     - a recovery that waits for a WBB entry holds its set against snoops and
       the merge and finish passes of cleans, as an older RTL did
     - deadlock, two cases below
     - 1,262,260 (clean run), 745,147 (one-way snoop run)
   * - ``SNOOP_VICTIM_EXCLUSION`` false (snoop run)
     - a miss never chooses the way of a snoop in its probe phase as its
       victim
     - the snoop's line is evicted during its probe phase, case below
     - 190,757

Without T5 in the busy list the model finds no error, because a pass that
T0 takes while another pass of its set is in T5 reaches T1 only after the
write. T5's entry therefore costs the next pass of the set one cycle without
closing a hazard of its own in the model. Whether the RTL has another reader
of the arrays that needs it was not checked.

Without the victim exclusion, core 1 reads line 1 and core 0 reads line 0,
and both miss. The fill of line 1 completes, and an SNP_INV of line 1 probes
core 1. Core 1 takes its response and reads line 2, which finds the way of
line 0 locked by the MSHR of core 0 and chooses the snooped way. The snoop's
complete pass finds its line gone. With the exclusion the read parks until
the snoop ends.

The wide recovery hold was a fault of the RTL, found by this model and fixed.
A hit read of a clean S line finds a double-bit error, and its recovery pass
needs a WBB entry to invalidate the two L1 copies. The only entry is held in
one of two ways:

* by a clean whose COMP has arrived and whose finish pass is held by the
  recovery, so the entry is never freed;
* by a victim whose WRITE_BACK has gone out while the home node snoops that
  line first. The COMP waits for the snoop answer, and the snoop is held by the
  recovery.

In the RTL a bank has eight WBB entries, so the hang needs all of them held in
these ways by lines of the recovering set. The RTL now holds only requests,
replays and maintenance commands behind a waiting recovery, which is
``RECOVERY_HOLDS_ALL`` false, and with that hold the model finds no error.

Decisions taken in the model
----------------------------

The model needed the following rules, which the specification states:

* A completion pass's response counts as busy in the data pipe, like a hit
  read, until lt_egress has it. Otherwise a later probe of the same line is
  presented before the response and the L1 keeps a copy the directory no longer
  lists.
* A snoop in its probe phase holds its line, not its set. A request of that
  line waits for the snoop, and a miss of another line never chooses the
  snooped line as its victim and waits only when no other way can be chosen.
  Both wake when the snoop's complete pass reaches T4.
* The clean-line DBE recovery is a pass of its own. The set is held until it
  has moved the line to the WBB with its data dropped.
* A victim that needs a WBB entry when none is free parks until a WBB entry
  or an MSHR of the set is released.
* A free MSHR goes to the oldest request waiting for one, and the next one if
  that waiter parks elsewhere. A replay leaves the queue only at the head of
  its line.
* An L1 with a WRITE_BACK outstanding answers a probe of that line as M with
  the written-back data.
* A clean keeps its WBB entry, and so its line lock, until the finish pass
  after the COMP, so that no store reaches the line before M turns into E.

What the model leaves out
-------------------------

The model leaves out the following, because the state space would not fit in
five minutes or because other checks cover them:

* more than one set, and so passes that overlap in T1 to T5 and the sets of
  other lines in the busy lists
* the PLRU order and way masks (the victim is the first invalid way, else the
  first way that is neither locked nor held by a snoop)
* a clean and a snoop in one run, so the snoop that takes a line over from a
  clean is checked only in the message model, and a clean of another line
  during a snoop's probe phase is not checked. The model lets it go ahead and
  holds a clean of the snooped line
* in the snoop runs, a snoop with two requests outstanding per L1 and two
  ways, and a snoop with three requests outstanding per L1 (`Results`_)
* clean-invalidate, set/way operations, partition flush and way disable, which
  remove a line like a victim, and the patrol scrubber. A scrub read holds its
  set like a hit read, and a clean-line DBE that it finds is dropped through
  the WBB as the recovery pass does, without a refetch. The sweeps' rule of
  skipping a snooped way and retrying it is therefore not checked
* the starvation bound of maintenance passes, which holds new requests and
  replays back while such a pass waits (it only removes behaviours)
* poison of dirty-line DBEs, tag, directory and PLRU errors, and the refetch of
  a probing hit's MSHR after a clean-line DBE (the message model has it)
* the request buffer's parking order across cores (the model orders parked
  requests of one line by acceptance, where the RTL orders them by parking,
  and the order across cores is free)
* writes by other clusters, reset, the error queue and its hold, and the
  latency of ingress and the fabric
* silent drops of clean L1 lines (a constant, off in every run of ``make
  model``)
* more than three requests in the runs of ``make model``, so the
  response-slot deadlock cannot occur there and has its own run
