Bank pipeline model
===================

The bank pipeline model is a Murphi description of one bank's tag pipeline,
cycle by cycle from T0 to T4, together with every table that the pipeline reads
at T1 and writes at T4. It sits beside the message-level coherence model and is
checked with rumur. You run both with ``make model``, which is not part of CI.

What the model contains
-----------------------

The bank is reduced to the smallest size at which requests still collide on a
set, an MSHR, a WBB entry and a response slot.

.. list-table:: Model size
   :header-rows: 1

   * - Table or unit
     - Size in the model
     - Default of the design
   * - cores (L1s)
     - 2
     - 4
   * - sets and ways
     - 1 set, 2 ways
     - 512 sets, 16 ways
   * - lines
     - 2 (shipped run), 4 (slot-deadlock run)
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
   * - ack places per core
     - one per open request
     - 32
   * - open requests per L1
     - 3 (shipped), 4 (slot-deadlock run)
     - 32 transaction IDs

T0 selects one pass per cycle in the order of the specification: the clean-line
recovery pass, then MSHR and snoop completion passes, snoop lookups, the oldest
woken replay and new requests (any core). A pass that may answer a core with
data or an UPGRADE grant reserves that core's response slot at T0 and is not
selected without one. T1 takes the CAM of the WBB, which T4 compares with the
live state. T4 applies the decision table: hits, MSHR allocation with victim
choice and WBB allocation, store merge, parking with its wake condition,
WRITE_BACK and EVICT handling, the snoop table and the completion pass. Probes
go into lt_egress at T4.

The data pipe is an in-order queue of three operations that finishes each one
after any number of cycles, because the one-port data array is shared with
fills and victim reads. A hit read queues its response, and a partial store
applies its read-modify-write, when its operation finishes. A completion pass
writes the line and queues its response and merged-store acks in the same way.

The environment answers within its rules. L1s send requests as the specification
allows (one read per line, WRITE_PARTIAL only from I, UPGRADE only from S),
turn E into M on a store, take RSP and PRB in order and answer probes
at once. The home node sends fills (DATA_S or DATA_E) and COMPs at any time,
takes write-backs, and sends one snoop, never between a fill and its COMP_ACK.
One double-bit error may be found by a hit read or a partial store of a line
that is clean in the L2. COMP frees a WBB entry with no pipeline pass.

Stalls and bypasses
-------------------

The model has only the stalls that the specification states and no bypass:

* T0 blocks the set while a pass is in T1 to T4.
* T0 blocks the set while the data pipe holds a hit read, a read-modify-write or
  a response of a completion pass that has not been queued in lt_egress.
* T0 blocks the set for everything but the recovery pass while a clean-line
  DBE recovery is pending.
* A pass that needs a response slot waits for one at T0.
* A miss parks when no MSHR is free, when every way is locked or when its
  victim needs a WBB entry and none is free.

Because every line is in one set, at most one pass is in T1 to T4 at a time.
The model therefore takes the T2 and T3 edges in one step, and events of the
environment fall between the T1 CAM and the T4 decision.

In the RTL the tag, directory and PLRU writes decided at T4 land in the array
one cycle later (T5), and T0 also blocks the set while its pass is in T5. The
model's T4 stands for both cycles, because no pass of the same set can read
the arrays in between.

What the model checks
---------------------

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - How it is checked
   * - one owner per line
     - invariant over tag array, MSHRs and WBB (an UPGRADE or probing MSHR
       keeps the line in its target way)
   * - one writer or many readers, inclusion
     - invariants over the L1s and the directory presence bits
   * - data
     - every copy carries a flag that is cleared when another copy is written.
       A data response, a write-back and snoop data must be current, and an L1
       in E or M must hold current data
   * - order
     - answers to one core and line are checked against acceptance order
   * - hit answer before a later same-set pass reaches T4
     - assertion at every T4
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

Results
-------

``make model`` runs the shipped configuration with two checker threads. The
other runs used a copy of the model with the constants changed and one checker
thread, which gives the shortest trace. All ran on a machine shared with other
jobs, so the times vary.

.. list-table:: Runs
   :header-rows: 1

   * - Run
     - Result
     - States
     - Time
   * - shipped: 2 lines, 3 requests, 1 snoop, 1 DBE (``make model``)
     - no error
     - 1,094,238
     - 50 s
   * - slot-deadlock run with the fix: 4 lines, 4 RD_SHARED requests, 4 open per core
     - no error
     - 421,621
     - 85 s

Four constants remove one rule each so that you can see the fault it guards
against. Each run below used the shipped configuration with one constant
changed, except the slot-deadlock run.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Constant set false
     - Rule removed
     - Result
     - States to the error
   * - ``PARK_FREES_SLOT`` (slot-deadlock run)
     - a parked request gives back its response slot
     - deadlock: both MSHRs wait for slots held by two parked misses
     - 51,328
   * - ``DPIPE_INTERLOCK``
     - the set interlock covers the data pipe
     - a pass reaches T4 before the earlier answer of its set is queued
     - 99,403
   * - ``LIVE_WAKE_CHECK``
     - the wake condition is checked live at T4
     - a request parks on a WBB entry that freed after T1 and never wakes
     - 816,271
   * - ``CLEAN_DBE_DISCARD``
     - a partial store that finds a clean-line DBE is not applied
     - a later snoop answers with the corrupted line as current data
     - 717,548

Decisions taken in the model
----------------------------

The model needed the following rules, which the specification states:

* A completion pass's response counts as busy in the data pipe, like a hit
  read, until lt_egress has it. Otherwise a later probe of the same line is
  presented before the response and the L1 keeps a copy the directory no longer
  lists.
* A line that a snoop is probing is locked against victim choice, and a freed
  snoop wakes requests that wait for a way.
* The clean-line DBE recovery is a pass of its own. The set is blocked until it
  has moved the line to the WBB with its data dropped.
* A request that meets a snoop in its probe phase parks until the snoop frees.
  A victim that needs a WBB entry when none is free parks until one frees.
* A free MSHR or WBB entry wakes the oldest waiter, and the next one if that
  waiter parks elsewhere. A request parked behind an older request of its line
  wakes only when the older one has left the request buffer.
* An L1 with a WRITE_BACK outstanding answers a probe of that line as M with
  the written-back data.

What the model leaves out
-------------------------

The model leaves out the following, because the state space would not fit in
five minutes or because other checks cover them:

* more than one set, and so passes that overlap in T1 to T4
* the PLRU order (the victim is the first invalid way, else the first unlocked
  way)
* maintenance, clean, scrub and way disable
* poison of dirty-line DBEs, and tag, directory and PLRU errors
* writes by other clusters, reset, and the latency of ingress and the fabric
* silent drops of clean L1 lines (a constant, off in the shipped run)
* more than three requests in the shipped run, so the response-slot deadlock cannot occur
  there and has its own run
