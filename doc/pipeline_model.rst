Bank pipeline model
===================

The bank pipeline model is a Murphi description of one bank's tag pipeline,
cycle by cycle from T0 to T5, together with every table that the pipeline reads
at T1 and writes at T4. It sits beside the message-level coherence model and is
checked with rumur. You run both with ``make model``, which is not part of CI.

What the model contains
-----------------------

The bank is reduced to the smallest size at which requests still collide on a
set, an MSHR, a WBB entry and a response slot. ``make model`` runs it twice,
because one run with every event does not finish in five minutes. The clean
run has two ways, so that a clean and a hit on the other line meet in one set.
The snoop run has one way, so that every miss evicts the other line and a
snoop can meet the victim's WRITE_BACK.

.. list-table:: Model size
   :header-rows: 1

   * - Table or unit
     - Size in the model
     - Default of the design
   * - cores (L1s)
     - 2
     - 4
   * - sets and ways
     - 1 set, 2 ways (clean run), 1 way (snoop run)
     - 512 sets, 16 ways
   * - lines
     - 2
     - any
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
     - 3 requests, 1 clean-line DBE, and 1 clean (clean run) or 1 snoop
       (snoop run)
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
COMP_ACK. Because it serializes each line, it sends no COMP for a line while its
snoop of that line is unanswered. One double-bit error may be found by a hit
read or a partial store of a line that is clean in the L2. COMP frees a
victim's WBB entry with no pipeline pass.

Stalls and bypasses
-------------------

The model has the stalls of the RTL and no bypass:

* A set is busy while a pass is in T1 to T5, while the data pipe holds a read
  or an operation that answers with data or a grant, and while a snoop is
  between the T4 of a lookup that sends probes and the T4 of its complete pass.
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
ahead still holds the set. The model applies the decided rows to its arrays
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
       WRITE_BACK has gone, a snoop holding its set against a waiting request,
       a completion pass running while a recovery waits, a cycle in which only
       the check one cycle ahead holds the set, and an UPGRADE probing after
       its fill. A cover of an event that a run leaves out holds at once

Results
-------

``make model`` runs the clean run as shipped and the snoop run with the
constants ``NWAY=1 SNP_BUDGET=1 CLEAN_BUDGET=0``, with two checker threads.
The run script takes such overrides after the model name and applies them to
a copy in the build folder. With two threads the count of states before an
error changes from run to run.

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - clean run
     - no error
     - 1,381,194
     - 3,658,969
     - 61 s
   * - snoop run
     - no error
     - 1,046,886
     - 2,800,915
     - 38 s

A run with one way, a clean and a snoop together and the hold narrowed
explored 7,850,000 states in 13 minutes without an error and was stopped
before it ended, so it is no pass.

Five constants remove one rule each so that you can see what it guards
against, and one keeps a fault of the RTL in the model. The first four rows
were measured before the pipeline timing changes, with 2 ways and no clean,
and were not run again.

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
     - 1,262,260 (clean run), 336,495 (snoop run)

Without T5 in the busy list the model finds no error, because a pass that
T0 takes while another pass of its set is in T5 reaches T1 only after the
write. T5's entry therefore costs the next pass of the set one cycle without
closing a hazard of its own in the model. Whether the RTL has another reader
of the arrays that needs it was not checked.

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
* A snoop in its probe phase holds its whole set, so no request, completion or
  victim choice meets it at T4.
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
  first way that is not locked)
* a clean and a snoop in one run, so the snoop that takes a line over from a
  clean is checked only in the message model
* clean-invalidate, set/way operations, partition flush and way disable, which
  remove a line like a victim, and the patrol scrubber. A scrub read holds its
  set like a hit read, and a clean-line DBE that it finds is dropped through
  the WBB as the recovery pass does, without a refetch
* the starvation bound of maintenance passes, which holds new requests and
  replays back while such a pass waits (it only removes behaviours)
* poison of dirty-line DBEs, tag, directory and PLRU errors, and the refetch of
  a probing hit's MSHR after a clean-line DBE (the message model has it)
* the request buffer's parking order across cores (the model orders parked
  requests of one line by acceptance, where the RTL orders them by parking,
  and the order across cores is free)
* writes by other clusters, reset, the error queue and its hold, and the
  latency of ingress and the fabric
* silent drops of clean L1 lines (a constant, off in the shipped run)
* more than three requests in the shipped run, so the response-slot deadlock
  cannot occur there and has its own run
