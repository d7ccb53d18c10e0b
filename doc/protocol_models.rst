Protocol models
===============

The coherence protocol of Latur-L2 is model-checked in Murphi with rumur before
and beside its RTL. Two models are kept in ``dv/protocol``: a message-level
model of the protocol between the L1s, the L2 and the home node
(``lt_msg.m``), and a cycle-level model of the bank pipeline
(``lt_pipe.m``). Both are run by ``make model``, which is not part of CI.

Running the models
------------------

``make model`` calls ``dv/protocol/run_model.sh`` four times for the message
model and three times for the pipeline model, each time with other
constants, and fails when any run fails. The script translates the model
with rumur, compiles the verifier with ``gcc -O2 -mcx16`` in a temporary
folder, and runs it with one thread under a limit of 300 s. With one thread
the count of states is the same in every run. It prints its progress every
10 s and ends with the run name, the count of states and rules fired, the
time and PASS or FAIL. It fails on a missing tool, a translation or compile
error, any failed invariant, assertion, cover or liveness property, a
deadlock and the time limit. On a failure the whole counterexample trace is
printed. You can run one model alone:

.. code-block:: sh

   bash dv/protocol/run_model.sh dv/protocol/lt_msg.m

Constants can be changed for one run by naming them after the model, for
example ``bash dv/protocol/run_model.sh dv/protocol/lt_pipe.m
RECOVERY_HOLDS_ALL=false``. The script applies them to a copy in the build
folder and fails on a name that the model does not declare. The environment
variables ``MODEL_BUILD_DIR`` (keep the build in that folder),
``MODEL_NAME`` (name of the run), ``MODEL_THREADS`` and ``MODEL_TIME_LIMIT``
change the defaults. The
apt package ``rumur`` and gcc must be installed.

Message model
-------------

Contents
~~~~~~~~

The message model contains two L1s, the L2 as one agent, and a home node
with memory, one peer agent and one I/O agent folded into it. The L2 holds one set with one
way, its directory entry (presence bit per core and exclusive flag), one
MSHR, one writeback buffer (WBB) entry and one snoop tracker entry per line.
One MSHR and one WBB entry are enough at this size, because a second miss in
a one-way set has no way to allocate and parks until the first completes.

Two line addresses map to the set, so every miss evicts the other line. The
peer, the maintenance clean, stores, partial stores, upgrades and silent
drops of clean lines act on line 0 only. The cores read, evict and
write back line 1, which keeps evictions of line 0 going in both directions.
Each line carries a data value (two values), and a ghost copy of the last
written value checks that no write is lost or applied twice. A store and a
partial store add one to the value, so a fill that overwrites a merged store,
or a store applied twice, leaves a wrong value.

One clean-line double-bit error may be found by the data read of a hit that
probes other holders. When no probe returns M data, the MSHR invalidates the L1
copies that the hit left (the cores it downgraded, and an UPGRADE requester)
and then refetches the line from the home node, which takes the read as a drop
of this L2's clean copy. A snoop during the refetch is answered as for the S
copy of an upgrade, and an UPGRADE is then answered with data.

An I/O agent writes line 0 once per run (``STASH_BUDGET``). The home node
first invalidates every cached copy, this L2's by SNP_INV when it lists the
L2, the peer's at once. It then writes memory with a new value, which becomes
the latest value, and sends SNP_STASH. It keeps the line busy until the
stash's answer arrives. The snoop tracker answers a stash at once with I and
no data and pushes a fill into the fill queue, which holds one entry (one
partition). A push that finds the entry full is dropped. The fill can be
dropped in the queue at any time, which stands for the age limit, a clear
``STASH_CTRL`` bit and the MSHR reserve. At its pass the fill is present when
the tag array, the MSHR, the WBB or the snoop tracker holds the line,
allocates the MSHR as a miss would (victim through the WBB) when it can, and
is dropped otherwise. The fill MSHR has no requester and sends its read in a
later step: READ_SHARED, or READ_UNIQUE when a WRITE_PARTIAL merged before
it. A store that comes after the read was sent waits, like any request of a
busy line, and then runs as a hit. Its completion installs the line in S or
E, applies the merged stores (line M) and acks them, and answers no core.

Each core may have one request outstanding. The L1 follows the rules of the
specification (interface specification, "Duties of the L1s"), including the rule that
an L1 with a WRITE_BACK outstanding answers the first probe of the line with
prior state M and the data.

.. list-table:: Channels
   :header-rows: 1
   :widths: 25 75

   * - Channel
     - Modelled as
   * - REQ
     - Folded into the request buffer: one slot per core and line, taken in
       any order, because the request buffer holds every request until it is
       answered and takes them in any order across lines
   * - RSP and PRB
     - One queue per core. Responses leave in order, probes leave in order,
       and a probe leaves only after every response to its core and line that
       was queued before it
   * - PACK
     - FIFO per core, two beats as one message
   * - FREQ, FSNP, FSRSP, FDAT_DN, FDAT_UP
     - One FIFO each, a line as one message. The home node matches write and
       snoop data on FDAT_DN to their request or response by line

There is no ordering between channels other than the probe rule above and the
home-node rules: the home node serializes each line, snoops only an agent it
lists as a holder, sends no snoop for a line before the COMP_ACK of this L2's
read of it, treats a read from a listed holder as a silent drop first, and
drops the data of a WRITE_BACK or WRITE_CLEAN from a non-owner and answers
COMP.

A message that the receiving state does not expect stops the check with an
error, for example a response with no request outstanding, an UPGRADE ack
without data for a line that is no longer held, a probe ack that no issuer
waits for, a fill or COMP with no MSHR or WBB entry, or a COMP_ACK that the
home node does not wait for.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - one writer or many readers
     - across both L1s, the L2 and the peer. An L1 in E or M is the only
       valid copy. An L2 copy in E or M, or any valid L2 copy beside a peer
       in E or M, is an error
   * - inclusion
     - every valid L1 line is listed in the tag array entry, or in the WBB
       entry that still covers it, and an L1 in E or M is listed as the
       exclusive holder alone
   * - data
     - every valid L1 and peer copy holds the last written value. Every
       response, fill, peer grant and dirty probe ack carries it. A
       line with nothing in flight has the last written value in its owner
       (an L1 in M, the L2 copy, or memory)
   * - one probe per core and line
     - asserted at every probe
   * - exactly one response
     - a second response, or a response of the wrong kind, is an error. The
       liveness property below requires the first
   * - progress
     - liveness: from every reachable state a state can be reached in which
       every request is answered and the MSHR, WBB, snoop tracker and home
       node are idle. Deadlock detection is on as well
   * - covers
     - each race below must be reached, or the check fails

The stash adds covers of its own: the I/O write's SNP_INV of an L2 copy, a
stash meeting a miss of its line, a fill pass that finds the line in the tag
array, the MSHR or the WBB, a fill dropped for want of resources, a fill
MSHR, a store merging into it before its read, a read and a store waiting on
it after its read, and a fill completing with and without a merged store.
Each cover of a feature that a run leaves out (the stash, the double-bit
error, the peer's shared or unique reads, the clean) holds at once in that
run. The three covers of SNP_INV on an S line are counted at every snoop
lookup for that reason.

The covers name the races that the model must reach: a snoop meeting an
eviction before and after its WRITE_BACK, a snoop waiting for a victim's
probe phase, SNP_INV meeting an UPGRADE, an RD_UNIQUE and a WRITE_PARTIAL on
an S line, an UPGRADE answered with data after its copy was invalidated, a
fill held back by a victim probe, a snoop waiting for an MSHR that holds L1
dirty data, a SNP_SHARED downgrade and a back-invalidation meeting a
WRITE_BACK in flight, a WRITE_BACK dropped after a probe took its data, a
store merging into a miss, a store parked behind a clean, a snoop
cancelling or crossing a WRITE_CLEAN, a refetch after a clean-line double-bit
error, and a snoop meeting that refetch.

Results
~~~~~~~

The model with every feature (one stash, the double-bit error, both kinds of
peer read, silent drops and the clean) does not finish within the limit, so
``make model`` runs it five times, each without some features. The constants
below are set on the command line, and every other constant keeps the value
of the file. ``PEER`` 3 gives the peer unique reads only, ``PEER_EXCLUSIVE``
0 grants every shared read of the peer S, so that the peer never stores, and
``CORE_RD_UNIQUE`` 0 stops the L1s from sending RD_UNIQUE.

.. list-table:: Runs of ``make model``
   :header-rows: 1
   :widths: 20 30 50

   * - Run
     - Constants
     - Left out
   * - ``lt_msg``
     - ``STASH_BUDGET`` 0, ``DBE_BUDGET`` 0
     - the stash and the double-bit error
   * - ``lt_msg_dbe``
     - ``STASH_BUDGET`` 0, ``PEER`` 3, ``SILENT_DROP`` 0
     - the stash, the peer's shared reads and so every SNP_SHARED, and
       silent drops
   * - ``lt_msg_dbe_shared``
     - ``STASH_BUDGET`` 0, ``CLEAN`` 0, ``PEER`` 1
     - the stash, the clean, and the peer's unique reads and so every SNP_INV
   * - ``lt_msg_stash``
     - ``DBE_BUDGET`` 0, ``PEER`` 0, ``CLEAN`` 0
     - the double-bit error, the clean and the peer, so that the only snoops
       are the I/O write's SNP_INV and the stash
   * - ``lt_msg_stash_peer``
     - ``DBE_BUDGET`` 0, ``CLEAN`` 0, ``PEER`` 1, ``PEER_EXCLUSIVE`` 0,
       ``SILENT_DROP`` 0, ``CORE_RD_UNIQUE`` 0
     - the double-bit error, the clean, the peer's unique reads and its E
       and M copies, silent drops and RD_UNIQUE

Every feature and every cover is therefore checked in some run, and the
double-bit error meets both snoop types, the clean, the peer's unique reads
and silent drops. These combinations are in no run: the stash with the
double-bit error or the clean, the stash with a peer that holds the line in
E or M or reads it unique, and the stash with the peer together with silent
drops or RD_UNIQUE. The stash meets silent drops and RD_UNIQUE only in
``lt_msg_stash``, which has no peer. Earlier, ``make model`` ran the model
twice, without the stash (``STASH_BUDGET`` 0, 2,044,756 states) and with it
(``DBE_BUDGET`` 0, ``PEER`` 1, ``CLEAN`` 0, 1,750,486 states). The first of
these ran past the 300 s limit once at a load of 12 to 25, and at a load of
25 to 45 the two took 578 s and 657 s.

.. list-table:: Results
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Run time
     - Result
   * - ``lt_msg``
     - 986,392
     - 3,801,112
     - 77 s
     - pass, every cover reached
   * - ``lt_msg_dbe``
     - 1,002,174
     - 3,829,578
     - 74 s
     - pass, every cover reached
   * - ``lt_msg_dbe_shared``
     - 848,740
     - 3,306,142
     - 62 s
     - pass, every cover reached
   * - ``lt_msg_stash``
     - 480,046
     - 1,913,209
     - 37 s
     - pass, every cover reached
   * - ``lt_msg_stash_peer``
     - 1,050,237
     - 4,464,140
     - 81 s
     - pass, every cover reached
   * - every feature (the file's constants), two threads
     - 7,902,462
     - 35,177,410
     - 232 s
     - not finished, stopped at a cover before its liveness check
   * - ``REFETCH_KEEPS_LISTING`` 1 with the constants of ``lt_msg_dbe``
     - 249,856
     - 816,464
     - 12 s
     - error: UPGRADE acknowledged without data for a line no longer held

The times are from one ``make model`` with one checker thread, which took 12
minutes in all with the translations and compiles, beside proof runs that
kept the load of the 8-core machine (one-minute average) at about 4 to 10.
Every run took under 100 s there, a third of the limit. In an earlier run at
a load of 12 to 31 they took 94 s, 82 s, 73 s, 41 s and 96 s. The run time of a full run includes the liveness proof,
which takes nearly as long as the search. The run with every feature was made
on the first version of the model with the stash. ``lt_msg`` has the same
states as the model before the stash and the refetch were added.

The stash part of the model found no error in the rules of the
specification. Its runs with a fault put into a copy, each with the
constants of the earlier run with the stash (``DBE_BUDGET`` 0, ``PEER`` 1,
``CLEAN`` 0) and one thread, failed as follows. They were not repeated with
the present runs.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Failed check
   * - a WRITE_PARTIAL merges into a fill MSHR after its READ_SHARED was
       sent
     - the assertion that a fill with a merged store is granted E, after
       8,061 states. Without that assertion, one writer or many readers
   * - a fill MSHR sends READ_SHARED although a store has merged
     - the same, after 7,958 states, and one writer or many readers without
       the assertion
   * - the fill pass does not count a WBB entry of its line as present
     - a second L2 request to one line at the home node (the READ_SHARED of
       the fill while the victim's WRITE_BACK is open), after 278,686 states

The error was a fault of the RTL, found by this model and fixed. The
constant ``REFETCH_KEEPS_LISTING`` set to 1 keeps the older directory update
after a refetch, in which a core that the refetch invalidated stays listed when it
answers prior S. In the trace of the earlier run, core 1 holds the line in E, core 0 reads it,
and the MSHR downgrades core 1, which then sends UPGRADE. The MSHR's data read
finds a clean-line double-bit error, so it invalidates core 1 (which answers S
by L1 duty 8) and refetches. Core 1 stays listed, and its UPGRADE is later
acked without data although it holds nothing. The RTL now lists only the
requester after a refetch, which is the shipped setting 0.

The model was also run with single faults put into a copy, to show that it
catches the faults of the design review. Each copy failed within a few
seconds:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Failed check
   * - SNP_INV on the S copy of a pending upgrade answered I without
       invalidating the copies
     - one writer or many readers
   * - COMP_ACK sent when the fill arrives, and a snoop not waiting for an
       MSHR that holds data
     - stale value granted to the peer
   * - a snoop not waiting for an MSHR that holds L1 dirty data
     - one writer or many readers
   * - WRITE_BACK accepted from a core listed but not exclusive
     - one writer or many readers
   * - an L1 answering a probe I while its WRITE_BACK is outstanding
     - stale value returned to RD_UNIQUE
   * - a probe overtaking an earlier response to its line
     - inclusion
   * - the clean lock released when WRITE_CLEAN is sent instead of at COMP
     - second L2 request to one line at the home node

COMP_ACK sent at the fill alone does not fail: the snoop still waits for the
completion pass of an MSHR that holds data.

What it leaves out
~~~~~~~~~~~~~~~~~~

The model leaves out the pipeline and its timing, credits and response
slots, the parking order of requests (a parked request is simply not taken
until its line is free), more than one request per core, two beats per line,
poison, ECC errors other than the one clean-line double-bit error of a probing
hit, the recovery of a plain hit or store through the WBB (its messages are
those of a victim followed by a miss), the "unknown" directory after a
double-bit error and the probe of the requester that it needs, way disable, flush and set/way maintenance, reset and the
coherency connect handshake, and partitions. The peer's data and the upgrade,
store and silent-drop paths are exercised on one line only. Values wrap at
two, so a copy two writes old is not told from the latest.

Of the stash it leaves out the partitions and their fill entries (one entry
stands for the stash entry of the named partition), the rules of
``FILL_RESERVE`` and ``FILL_SHARE`` (with one MSHR the reserve would refuse
every fill, so a fill takes the free MSHR and is dropped when it cannot),
the 256-cycle age limit, ``STASH_CTRL`` and the stash counters (each appears
only as a drop), the stash of a partition that the configuration lacks, the
prefetch source, and more than one I/O write per run. The fill pass takes a
request still in the request buffer as not yet passed, which is one of the
two orders that the specification leaves free. No single run holds every
feature, and the combinations that no run checks are listed under
`Results`_.

Decisions
~~~~~~~~~

Writing the model needed these decisions, which the interface specification
states:

* An L1 that sends WRITE_BACK goes to I and keeps the data until the ack. The
  first probe of the line before the ack is answered M with the data, and
  later ones I. Without this the data is lost when a probe gets there first,
  because the WRITE_BACK is then dropped.
* A unique request on an S line sends READ_UNIQUE at once and invalidates the
  other S holders only after the fill, so that only a snoop probes the line
  while the fabric read is outstanding.
* Every request, WRITE_BACK and EVICT included, waits while its line has an
  MSHR, a WBB entry or a snoop in its probe phase. Only a partial store that
  merges into a miss is taken, and only while no older request of its line is
  parked, so that it never passes them.
* A snoop answer carries data only when the line is dirty. A snoop that finds
  an eviction answers I, also for SNP_SHARED.
* A clean downgrades only an exclusive L1 holder, writes L1 dirty data into
  the line, sends WRITE_CLEAN only when the line is dirty, and turns the line
  from M to E at COMP. The RTL does the last step in a finish pass after the
  COMP and keeps the line locked until then, so no request reaches the line in
  between, and the model takes both as one step.
* A probing hit that finds a clean-line double-bit error and gets no M data
  invalidates every L1 copy it left before its refetch read goes out, because
  the home node takes that read as a drop of this L2's copy. An UPGRADE
  requester is among them, so a refetched UPGRADE is answered with data.
* RD_SHARED is granted E when the line is E or M and no other core is listed
  after its probes. UPGRADE is answered without data only while its
  requester is still listed.
* A WRITE_PARTIAL requester's presence bit is cleared when its store is
  applied.
* At most one probe is outstanding per core and line, and every issuer waits
  for the probe phase of another on its line.
* The home node keeps a stashed line busy until the stash's answer arrives,
  so the stash closes the I/O write's transaction and the READ_SHARED of the
  fill is a new one (home-node duty 11). Because the home node takes FREQ at
  once, a stash can come while a read of this L2 for the line has been taken
  and not yet served. Its fill then finds the MSHR and is present.
* A fill MSHR's merged store needs a grant of E, so the read of a fill that
  a store joined is READ_UNIQUE, and the model fails a fill completion with
  a merged store on a grant of S. A store that comes after the read has been
  sent is not merged into it.

Pipeline model
--------------

The cycle-level model of one bank's tag pipeline is described in the Bank
pipeline model document. Both models run from ``make model``.
