Latur-L2 interface specification
================================

Latur-L2 (top module ``lt_l2``) is a 2 MiB, 16-way, inclusive L2 cache shared
by four cores. It is split into four banks selected by an address hash. It
keeps MESI coherence over the cores' L1 data caches, and it is one coherent
agent on a fabric whose home node serializes every line. Each bank holds 12
misses in flight, so the block holds 48. Ways are partitioned among the cores
in hardware from utility monitors, and every array is protected by SECDED and
a patrol scrubber.

Each core has a port with request, response, probe and probe-acknowledge
channels. One coherent fabric port leads to the home node, an APB port serves
the registers, and ``irq_err`` signals errors.

This page specifies what you can observe at those ports, fully enough to
build a reference model and a testbench from it. The L1s, the home node and
DRAM are testbench models, and their duties are part of this specification.

The block runs on one clock, ``clk``, at 320 MHz (3.125 ns), and has one
active-low asynchronous reset, ``rst_n``.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 30 38

   * - Parameter
     - Default
     - Range
     - Note
   * - ``NUM_CORES``
     - 4
     - 2 to 8
     - also the number of partitions
   * - ``NUM_WAYS``
     - 16
     - 8 to 16, and 4 for proofs
     -
   * - ``NUM_BANKS``
     - 4
     - 1, 2 or 4
     -
   * - ``SETS_PER_BANK``
     - 512
     - power of two, 4 to 512
     - 64 for layout, 4 for proofs
   * - ``MSHRS_PER_BANK``
     - 12
     - 4 to 16, and 2 for proofs
     -
   * - ``PA_WIDTH``
     - 44
     - 16 to 48
     - must leave a tag of at least one bit

Lines are 64 bytes and travel as two 256-bit beats. Beat 0 holds bytes 0 to
31 of the line and beat 1 bytes 32 to 63. Within a beat, byte *i* is
``data[8i+7:8i]`` and 64-bit word *w* is ``data[64w+63:64w]``, and poison bit
*w* belongs to word *w*. Fixed sizes used below:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Quantity
     - Value
     - Where it shows
   * - core transaction IDs per core
     - 32
     - ``core_req_txn_id``, 5 bits
   * - request-buffer slots per core and bank
     - 4
     - ``core_req_ready`` back-pressure
   * - data responses queued per core and bank
     - 2 lines
     - RSP back-pressure only
   * - ack queue places per core
     - 32
     - one per transaction ID, never full
   * - stores merged into one MSHR
     - at most 4
     - timing only
   * - writeback buffer (WBB) entries per bank
     - 8
     - fabric transaction IDs of kind WBB
   * - snoop tracker entries
     - 8
     - ``fab_snp_ready``
   * - sampled sets of the utility monitors
     - 32
     - partitioning only
   * - error log entries
     - 8
     - ``ERRLOG_STATUS``

Address map and bank hash
-------------------------

Every port carries line addresses, LA = PA[PA_WIDTH-1:6], ``LA_W`` =
``PA_WIDTH`` - 6 bits wide. Let B = log2(``NUM_BANKS``) and S =
log2(``SETS_PER_BANK``). Then:

* set = LA[B+S-1:B].
* tag = LA[LA_W-1:B+S].
* bank = LA[B-1:0] XOR F, where F is the XOR of every B-bit chunk of
  LA[LA_W-1:B]. Chunk *k* is LA[B+kB+B-1:B+kB], and the last chunk is padded
  with zeros above LA[LA_W-1]. With one bank (B = 0) the bank is 0.

For example, with four banks, LA = 0x34 has LA[1:0] = 0, chunks 1 and 3, so
F = 2 and the line lives in bank 2, set 13. LA = 0x5 lives in bank 0, set 1.
Because set and tag are plain bit fields, LA[B-1:0] is recovered from bank,
set and tag. The bank shows at the ports in the bank field of probe IDs and
fabric transaction IDs, in the error log and in the registers indexed by
bank. Bank fields are two bits wide, with zeros above the bank number.

The cache holds every address the fabric can name. There are no uncached or
device regions.

Channel rules
-------------

Every channel is valid/ready. A transfer happens in a cycle where valid and
ready are both high. Valid never waits for ready, and the payload stays
stable while valid is high and ready is low. Per-core buses are flattened, so
core *c* owns bits ``[c*W +: W]`` of a bus whose per-core width is W.

Each channel is in order by itself. There is no ordering between channels
beyond the rules in `Duties of the L1s`_ and `Duties of the home node`_.

Core port
---------

REQ channel (core to L2)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``core_req_valid``
     - in
     - 1
     -
   * - ``core_req_ready``
     - out
     - 1
     - low while the core's input queue or its credit for the target bank is
       exhausted
   * - ``core_req_opcode``
     - in
     - 3
     - see the opcode table
   * - ``core_req_txn_id``
     - in
     - 5
     - transaction ID, reused only after its response has fully transferred
   * - ``core_req_addr``
     - in
     - LA_W
     - line address
   * - ``core_req_beat``
     - in
     - 1
     - WRITE_BACK: beat number. WRITE_PARTIAL: the 32-byte half written.
       Otherwise 0
   * - ``core_req_data``
     - in
     - 256
     - WRITE_BACK and WRITE_PARTIAL data
   * - ``core_req_byte_mask``
     - in
     - 32
     - WRITE_PARTIAL byte enables, bit *i* for byte *i* of the beat. Ignored
       for other opcodes
   * - ``core_req_poison``
     - in
     - 4
     - poison per 64-bit word of the beat

.. list-table:: Core request opcodes
   :header-rows: 1
   :widths: 22 8 14 56

   * - Opcode
     - Code
     - Transfers
     - Use
   * - ``OP_RD_SHARED``
     - 0
     - 1
     - read for a load, from I
   * - ``OP_RD_UNIQUE``
     - 1
     - 1
     - read for a store, from I
   * - ``OP_UPGRADE``
     - 2
     - 1
     - ask for E on a line held in S
   * - ``OP_WRITE_BACK``
     - 3
     - 2
     - give up a line held in M, with its data. Beat 0 then beat 1 on two
       consecutive transfers of this core's REQ, with nothing in between
   * - ``OP_EVICT``
     - 4
     - 1
     - give up a clean line (S or E), without data
   * - ``OP_WRITE_PARTIAL``
     - 5
     - 1
     - store of the masked bytes of one 32-byte half into a line the L1
       does not hold

Codes 6 and 7 are reserved and must not be sent. The L1 never sends a
WRITE_PARTIAL with an all-zero byte mask.

RSP channel (L2 to core)
~~~~~~~~~~~~~~~~~~~~~~~~

One RSP transfer can carry a data beat, an ack, or both. The two fields
belong to different transactions.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``core_rsp_valid``
     - out
     - 1
     - high when either field below is valid
   * - ``core_rsp_ready``
     - in
     - 1
     -
   * - ``core_rsp_data_valid``
     - out
     - 1
     - the transfer carries a data beat
   * - ``core_rsp_txn_id``
     - out
     - 5
     - the data beat's transaction ID
   * - ``core_rsp_grant``
     - out
     - 1
     - ``GRANT_S`` 0, ``GRANT_E`` 1, the same on both beats
   * - ``core_rsp_beat``
     - out
     - 1
     - beat 0, then beat 1
   * - ``core_rsp_data``
     - out
     - 256
     -
   * - ``core_rsp_poison``
     - out
     - 4
     - poison per 64-bit word
   * - ``core_rsp_ack_valid``
     - out
     - 1
     - the transfer carries an ack
   * - ``core_rsp_ack_txn_id``
     - out
     - 5
     - the acknowledged transaction ID

A data response is exactly two data beats, beat 0 then beat 1, and no other
data beat goes to that core between them. Transfers that carry only an ack
can come between them. The ack field answers WRITE_BACK, EVICT and
WRITE_PARTIAL, and an UPGRADE that is granted E without data. Responses to
different transaction IDs can arrive in any order, and the L1 matches them by
ID.

PRB channel (L2 to core)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``core_prb_valid``
     - out
     - 1
     -
   * - ``core_prb_ready``
     - in
     - 1
     -
   * - ``core_prb_type``
     - out
     - 1
     - ``PRB_DOWNGRADE`` 0 (leave at most S), ``PRB_INVALIDATE`` 1 (leave I)
   * - ``core_prb_id``
     - out
     - 7
     - {bank[1:0], issuer[4:0]}, echoed in PACK
   * - ``core_prb_addr``
     - out
     - LA_W
     - line address

The issuer field names the bank resource that waits for the ack: 0 to 15 an
MSHR, 16 to 23 a WBB entry, 24 to 31 a snoop tracker entry. One issuer can
probe several cores at once with the same ID. At most one probe per core and
line is outstanding, and a probe ID is reused for a core only after that
core's ack has been received.

PACK channel (core to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``core_pack_valid``
     - in
     - 1
     -
   * - ``core_pack_ready``
     - out
     - 1
     - high whenever the block is out of reset and the init sweep
   * - ``core_pack_id``
     - in
     - 7
     - the probe's ID
   * - ``core_pack_state``
     - in
     - 2
     - the L1 state before the probe: ``ST_I`` 0, ``ST_S`` 1, ``ST_E`` 2,
       ``ST_M`` 3
   * - ``core_pack_beat``
     - in
     - 1
     - beat number
   * - ``core_pack_data``
     - in
     - 256
     - line data when the prior state is M
   * - ``core_pack_poison``
     - in
     - 4
     - poison per 64-bit word

An ack with prior state M is two transfers, beat 0 then beat 1, each with
data, and nothing else of that core's PACK between them. Any other prior
state is one transfer with beat 0 and no data. The L2 keeps its own copy's
data for S and E.

Fabric port
-----------

FREQ channel (L2 to home node)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fab_req_valid``
     - out
     - 1
     -
   * - ``fab_req_ready``
     - in
     - 1
     -
   * - ``fab_req_opcode``
     - out
     - 2
     - ``FOP_READ_SHARED`` 0, ``FOP_READ_UNIQUE`` 1, ``FOP_WRITE_BACK`` 2,
       ``FOP_WRITE_CLEAN`` 3
   * - ``fab_req_txn_id``
     - out
     - 7
     - {bank[1:0], kind, index[3:0]}. Kind 0 is an MSHR (reads, index 0 to
       ``MSHRS_PER_BANK`` - 1), kind 1 a WBB entry (writes, index 0 to 7)
   * - ``fab_req_addr``
     - out
     - LA_W
     - line address

A fabric transaction ID is not sent again until its previous use has
completed. For a write that is its COMP. For a read it is the completion
pass, which can be before the COMP_ACK has transferred, so the home node
matches a COMP_ACK to the oldest fill it sent with that ID that is not yet
acknowledged. The two data beats of a WRITE_BACK or WRITE_CLEAN go on FDAT_DN
in the cycle of the FREQ transfer or later. WRITE_BACK gives up the line.
WRITE_CLEAN sends dirty data and keeps the line.

FSNP channel (home node to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fab_snp_valid``
     - in
     - 1
     -
   * - ``fab_snp_ready``
     - out
     - 1
     - high only while the port is connected and one of the 8 snoop tracker
       entries is free. An entry is free once its answer has moved to the
       tracker's response register and its last data beat to the FDAT_DN
       output register (for a stash, once its answer has transferred), so up
       to 11 snoops can be open: 8 in entries and one each in the tracker's
       response register, the FSRSP output register and the FDAT_DN output
       register
   * - ``fab_snp_type``
     - in
     - 2
     - ``SNP_SHARED`` 0 (keep at most S), ``SNP_INV`` 1 (keep I),
       ``SNP_STASH`` 2 (bring the line into partition ``fab_snp_part``, see
       `Stashing`_). Type 3 is never sent and is handled as ``SNP_INV``
   * - ``fab_snp_id``
     - in
     - 8
     - chosen by the home node, unique among this L2's open snoops. A snoop
       is open until its response and its data beats have transferred
   * - ``fab_snp_addr``
     - in
     - LA_W
     - line address
   * - ``fab_snp_part``
     - in
     - 3
     - partition of a ``SNP_STASH``. Ignored for the other types

FSRSP channel (L2 to home node)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fab_srsp_valid``
     - out
     - 1
     -
   * - ``fab_srsp_ready``
     - in
     - 1
     -
   * - ``fab_srsp_kind``
     - out
     - 1
     - ``FSRSP_SNP_RESP`` 0, ``FSRSP_COMP_ACK`` 1
   * - ``fab_srsp_id``
     - out
     - 8
     - the snoop ID, or for COMP_ACK the fabric transaction ID of the read
       with a zero above it
   * - ``fab_srsp_state``
     - out
     - 1
     - snoop response: the state this L2 keeps, I 0 or S 1. Zero for COMP_ACK
   * - ``fab_srsp_data``
     - out
     - 1
     - snoop response: two beats of data follow on FDAT_DN. Zero for COMP_ACK

Every snoop gets exactly one response. The snoop's data beats and its
response transfer can come in either order. A ``SNP_STASH`` is answered
with state I and no data whatever the L2 holds, so its answer reports no
state of the line. Every READ_SHARED and
READ_UNIQUE gets exactly one COMP_ACK, sent once the line is installed.

FDAT_DN channel (L2 to home node)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fab_dn_valid``
     - out
     - 1
     -
   * - ``fab_dn_ready``
     - in
     - 1
     -
   * - ``fab_dn_kind``
     - out
     - 1
     - ``FDN_WRITE_DATA`` 0 (data of a WRITE_BACK or WRITE_CLEAN),
       ``FDN_SNOOP_DATA`` 1 (data of a snoop response)
   * - ``fab_dn_id``
     - out
     - 8
     - the fabric transaction ID with a zero above it, or the snoop ID
   * - ``fab_dn_beat``
     - out
     - 1
     - beat 0 then beat 1 on consecutive transfers of FDAT_DN
   * - ``fab_dn_data``
     - out
     - 256
     -
   * - ``fab_dn_poison``
     - out
     - 4
     - poison per 64-bit word

FDAT_UP channel (home node to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One FDAT_UP transfer can carry a fill beat, a COMP, or both. The two fields
belong to different transactions.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fab_up_valid``
     - in
     - 1
     - high when either field below is valid
   * - ``fab_up_ready``
     - out
     - 1
     - high whenever the port is connected
   * - ``fab_up_data_valid``
     - in
     - 1
     - the transfer carries a fill beat
   * - ``fab_up_resp``
     - in
     - 1
     - ``FUP_DATA_S`` 0, ``FUP_DATA_E`` 1, the same on both beats of a fill
   * - ``fab_up_txn_id``
     - in
     - 7
     - the read's fabric transaction ID
   * - ``fab_up_beat``
     - in
     - 1
     - beat 0 then beat 1 of one fill. Beats of other fills may come between
   * - ``fab_up_data``
     - in
     - 256
     -
   * - ``fab_up_poison``
     - in
     - 4
     - poison per 64-bit word
   * - ``fab_up_comp_valid``
     - in
     - 1
     - the transfer carries a COMP
   * - ``fab_up_comp_txn_id``
     - in
     - 7
     - the fabric transaction ID of the WRITE_BACK or WRITE_CLEAN completed

A READ_UNIQUE is always answered DATA_E. A READ_SHARED is answered DATA_S or
DATA_E at the home node's choice, and DATA_E only when no other agent holds
the line. Every WRITE_BACK and WRITE_CLEAN gets
exactly one COMP, and reads get none.

FCOH (coherency connect)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fab_coh_req``
     - out
     - 1
     - the L2 asks to be, or stays, a coherent agent
   * - ``fab_coh_ack``
     - in
     - 1
     - the home node treats this L2 as a coherent agent

The port is connected while ``fab_coh_req`` and ``fab_coh_ack`` are both
high. ``fab_up_ready`` is high, and ``fab_snp_ready`` can be, from the first
cycle of the connection. The block can start sending on FREQ, FSRSP and
FDAT_DN a few cycles later. The handshake is a four-phase one and is
described under `Reset`_.

APB port and interrupt
----------------------

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB3
   * - ``apb_paddr``
     - in
     - 12
     - byte address of a 32-bit register
   * - ``apb_pwdata``
     - in
     - 32
     -
   * - ``apb_prdata``
     - out
     - 32
     -
   * - ``apb_pready``
     - out
     - 1
     - may be low for wait states in the access phase
   * - ``apb_pslverr``
     - out
     - 1
     - the address is not in the register map, or ``apb_paddr[1:0]`` is not
       zero
   * - ``irq_err``
     - out
     - 1
     - level, high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set

An access that ends with PSLVERR writes nothing and reads zero. Reserved bits
read zero and ignore writes, and a write to a read-only register is ignored
without an error.

Line states and grants
----------------------

Lines are in state I, S, E or M, both in the L1s and in the L2 toward the
fabric. An L1 turns E into M on a store without telling the L2. The L2
directory keeps, per line, a presence bit per core and an exclusive flag
meaning that one listed L1 may hold the line in E or M. The L2 is inclusive:
every line present in an L1 is present in the L2 or in one of its MSHRs or
WBB entries.

The table gives the response to each request and the L1 state it grants. In
it, "other holders" are the cores other than the requester that the
directory lists.

.. list-table:: Core requests
   :header-rows: 1
   :widths: 18 32 25 25

   * - Request
     - L2 finds
     - L2 action
     - Response
   * - RD_SHARED
     - line E or M, no other holder
     - data array read
     - two beats, ``GRANT_E``
   * - RD_SHARED
     - line S, or other holders all in S
     - data array read
     - two beats, ``GRANT_S``
   * - RD_SHARED
     - line E or M, another core listed as exclusive
     - downgrade probe to that core, its M data kept
     - two beats, ``GRANT_S``, or ``GRANT_E`` when that core answered I and
       no other core is listed
   * - RD_SHARED
     - miss
     - READ_SHARED, fill, COMP_ACK
     - two beats, ``GRANT_E`` after DATA_E, ``GRANT_S`` after DATA_S
   * - RD_UNIQUE
     - line E or M
     - invalidate probes to other holders
     - two beats, ``GRANT_E``
   * - RD_UNIQUE
     - line S, or miss
     - READ_UNIQUE, fill, invalidate probes to other holders, COMP_ACK
     - two beats, ``GRANT_E``
   * - UPGRADE
     - as RD_UNIQUE
     - as RD_UNIQUE
     - an ack when the requester is still listed at the completion, else two
       beats, ``GRANT_E``
   * - WRITE_PARTIAL
     - line E or M
     - invalidate probes to other holders, store applied
     - ack
   * - WRITE_PARTIAL
     - line S, or miss
     - READ_UNIQUE, fill, invalidate probes to other holders, store merged,
       COMP_ACK
     - ack
   * - WRITE_BACK
     - requester listed as the only holder, exclusive flag set
     - data written, line M, requester no longer listed
     - ack
   * - WRITE_BACK
     - any other directory state
     - data dropped, requester's presence bit cleared, line state unchanged
     - ack
   * - EVICT
     - any
     - requester's presence bit cleared, and the exclusive flag when it was
       the requester's
     - ack

After a response with data the requester is listed, with the exclusive flag
set for ``GRANT_E``. After RD_UNIQUE and UPGRADE it is the only holder, and
after a WRITE_PARTIAL no core is listed. A line that takes a store
(WRITE_PARTIAL, or WRITE_BACK data) becomes M in the L2. An L1 ack with
prior state M also leaves the L2 line M (by L1 duty 7 it comes only from a
core that held the line in M).

On an S line, an MSHR for RD_UNIQUE, UPGRADE or WRITE_PARTIAL sends
READ_UNIQUE at once and sends its invalidate probes to the other holders
only after the fill has arrived. Its completion pass follows the last probe
ack. While the fabric read is outstanding only a snoop probes the line.

The requester of a WRITE_PARTIAL holds the line in I, so when the directory
still lists it (after a silent drop) its bit is cleared without a probe. A
request from the core that the directory lists as the only holder never
probes that core. The block can send a probe to a core that holds nothing,
after a silent drop or a directory error, and the L1 answers it with I. A
reference model checks that every needed probe is sent, not that no other
probe is.

A store writes exactly the masked bytes. The poison bit of a word that the
store covers completely becomes the store's poison bit for that word. A word
that the store covers in part keeps its other bytes, and its poison becomes
the OR of its old poison and the store's. Words with no masked byte are
unchanged. The old value is the line as it stands when the store takes
effect in the order of `Ordering and meeting requests`_, which can include a
store made by another core in its L1 after this store was sent. The same
rule holds when stores merge into a miss, with the fill as the old value.

A miss chooses its victim way from the requester's effective way mask (see
`Partitioning`_). A victim that is dirty in the L2 leaves as WRITE_BACK with
its data. A victim that an L1 may hold is first removed from the L1s by
invalidate probes, and L1 dirty data from those probes replaces the L2's
data. A clean victim that no L1 holds leaves silently. The fill of a miss
completes, and its response is sent, only after its victim's L1 copies are
invalidated.

Duties of the L1s
-----------------

The L1 models of the testbench must behave as follows, and the block relies
on it.

1. An L1 answers every probe with exactly one ack, without waiting for any
   of its own requests or responses.
2. An L1 accepts RSP and PRB transfers without waiting for anything else.
   ``core_rsp_ready`` and ``core_prb_ready`` can be held low for a while to
   apply back-pressure, but never until some other transfer happens. An L1
   never makes ``core_rsp_ready`` depend on a probe, a snoop or any other
   channel. A snoop can wait for the completion pass of a core's request and
   for the probes of its line, and a cycle in which that completion is held
   only because the core holds ``core_rsp_ready`` low, or in which a core
   that holds the snooped line, has an unanswered probe of it or has an open
   request to it (an EVICT or WRITE_BACK in flight, for example) holds
   ``core_prb_ready`` low against an offered probe, is that L1's delay, not
   the block's, because the probe of the snooped line waits behind the one
   refused. A core with an EVICT in flight is still listed in the
   directory, so the block must probe it.
3. An L1 takes RSP and PRB transfers in handshake order, and the RSP
   transfer first when both happen in one cycle. The block presents a probe
   to a core only after every response to that core and line that was queued
   before the probe has fully transferred (both beats, or the ack), so an L1
   sees a grant before any probe that the L2 issued after granting it. This
   holds for responses from hits and from completion passes alike.
4. An L1 keeps at most one request per line outstanding, with two
   exceptions: a WRITE_BACK or EVICT can be followed by a read of the same
   line before its ack, and several WRITE_PARTIALs to one line can be
   outstanding.
5. An L1 sends UPGRADE only from S, WRITE_BACK only from M, EVICT only from S
   or E, and WRITE_PARTIAL only for a line it holds in I. It can drop a line
   in S or E silently instead of sending EVICT. It never drops an M line
   silently.
6. A downgrade probe leaves the L1 in S (or I if it held nothing) and an
   invalidate probe leaves it in I. The ack reports the state before the
   probe, with the data when that state was M.
7. An L1 that sends a WRITE_BACK puts the line in I at once and keeps the
   data until the ack. The first probe of that line before the ack is
   answered with prior state M and the data, whether it is a downgrade or an
   invalidate. Any later probe before the ack is answered I. Once a later
   read of the line has been granted, the WRITE_BACK has taken effect, and a
   probe of the line is answered from the granted state. An L1 that has sent
   an EVICT answers I.
8. An L1 that has an UPGRADE outstanding and receives an invalidate probe
   for that line answers with prior state S, goes to I, and then takes the
   UPGRADE's response, which is then two data beats with ``GRANT_E``. A
   downgrade probe in that window is answered with prior state S and leaves
   the line in S. The L2 answers an UPGRADE with an ack only while the
   requester is still listed, and the ack grants E on the data the L1 holds.
9. Responses install as follows: ``GRANT_S`` in S, ``GRANT_E`` in E. An
   L1 reuses a transaction ID only after its response has fully
   transferred.
10. The L1s are reset with the block.

Duties of the home node
-----------------------

The home node model of the testbench must behave as follows.

1. It serializes the transactions of each line, so at most one transaction
   on a line is in progress at a time. It snoops this L2 only for a line it
   lists this L2 as holding.
2. After it sends a fill to this L2, it sends this L2 no snoop for that line
   until it has received the COMP_ACK of that read.
3. A READ from an agent that it lists as a holder of the line is treated as
   if that agent had first dropped a clean copy silently.
4. A WRITE_BACK or WRITE_CLEAN from an agent that does not own the line is
   answered with COMP and its data is dropped. A WRITE_CLEAN from the owner
   updates memory and leaves the agent the owner of a clean line.
5. It always drains FSRSP and FDAT_DN. ``fab_srsp_ready`` and
   ``fab_dn_ready`` can be held low for a while, but never until some other
   transfer happens.
6. It sends the COMP of a WRITE_BACK or WRITE_CLEAN only after it has
   received both data beats.
7. It keeps each channel in order, and orders nothing across channels beyond
   these rules. It matches write data and snoop data to their request or
   response by ID.
8. It follows the connect sequence under `Reset`_.
9. It snoops this L2 only to take a permission away: SNP_SHARED only for a
   line it lists this L2 as owning, and SNP_INV only for a line it lists this
   L2 as holding. Each snoop lowers its view of this L2, so between two fills
   of a line to this L2 at most two snoops of that line reach it. The one
   exception is SNP_STASH (duty 11), which grants nothing and takes nothing
   away.
10. It takes every FREQ request in a bounded time. ``fab_req_ready`` can be
    held low while a transaction of the same line is in progress, but while a
    READ_SHARED or READ_UNIQUE of this L2 waits on FREQ, the home node starts
    no new transaction of that line, a snoop of this L2 included. A
    WRITE_BACK or WRITE_CLEAN that waits on FREQ can still meet snoops of its
    line, at most two by duty 9.
11. It sends SNP_STASH only for a line that it does not list this L2 as
    holding, and only after the I/O write of that line has completed at the
    home node. The stash belongs to the I/O write's transaction, which stays
    open until the stash's answer arrives. It treats the READ_SHARED that may
    follow as a new transaction. Duty 1's rule that snoops go only to listed holders does
    not apply to SNP_STASH.

Without duties 9 and 10 a home node could keep the lines of one set busy
with snoops, or hold a read on FREQ behind snoops of its own line, without
limit. The progress bounds under `Performance`_ assume both.

Ordering and meeting requests
-----------------------------

Requests from one core to one line take effect in the order the block
accepted them. Requests to different lines complete in any order, and
responses on RSP can come in any order across transaction IDs. The table
lists every case in which two operations meet on one line or one resource,
with the outcome you must check, or the statement that the order is free.

.. list-table:: Meeting operations
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - two requests from one core to one line
     - applied in acceptance order. A read after a WRITE_BACK returns the
       written-back data. The responses can come in either order
   * - WRITE_PARTIALs from several cores to one line
     - each store is applied whole, one at a time. The order between cores is
       free, and the stores of one core keep their own order. The final line
       equals applying them one at a time in the chosen order
   * - requests from different cores to one line
     - served one at a time in an order that is free. Every read returns the
       line as last written before it in that order, including stores made
       in an L1 that held the line in M
   * - WRITE_BACK racing a probe to the same core and line
     - the L1 answers the probe with M and the data (L1 duty 7). The WRITE_BACK
       then finds the core no longer listed as the only holder, and its data
       is dropped and acked. The line keeps the data from the probe ack
   * - EVICT racing a probe
     - the probe is answered I, and the EVICT is acked. The L2 copy is
       current
   * - UPGRADE racing an invalidate probe or SNP_INV
     - the L1 answers S. At the UPGRADE's completion the requester is no
       longer listed, so it gets two beats with ``GRANT_E``. When the
       requester is still listed at completion, it gets an ack
   * - a store meeting a miss in flight to the same line
     - it merges into the MSHR when every request in the MSHR is a
       WRITE_PARTIAL, the MSHR holds fewer than four stores and has not begun
       its completion pass, and no request of the line whose first lookup
       came before the store's still waits in the bank. A request of another
       core that was accepted earlier but has not had its first lookup does
       not prevent the merge, because the order between cores is free. Fill
       bytes never overwrite stored bytes. Every merged store is acked after
       the fill, never before the line is owned. Otherwise the store waits for
       the MSHR to complete and then runs as a hit
   * - a read, WRITE_BACK or EVICT meeting a miss in flight to the same line
     - it waits for the MSHR to complete and then runs as a hit
   * - a request meeting a snoop in its probe phase on the same line
     - it waits for the snoop to finish
   * - a miss meeting a snoop in its probe phase on another line of the set
     - the snoop's line is never chosen as the victim. The miss waits for the
       snoop when no other way can be chosen
   * - a maintenance or scrub pass meeting a snoop in its probe phase
     - a pass on the snoop's line or way waits for the snoop to finish,
       except that a scrub pass leaves out the data read of that way. A pass
       on another line of the set is not delayed by the snoop and keeps the
       selection bound of `Scrubbing and way disable`_
   * - a request meeting an eviction of the same line in the WBB
     - it waits until the WBB entry is freed (by the COMP of its WRITE_BACK,
       or for a clean victim when its L1 copies are invalidated) and then
       misses. Its read therefore reaches the home node after the WRITE_BACK
       has completed. A WRITE_BACK or EVICT that finds the line gone is
       acked and its data dropped
   * - a request meeting a clean of the same line
     - it waits until the clean's COMP has arrived (or the clean needed no
       WRITE_CLEAN), then runs on the line as it stands
   * - a snoop meeting the line in any phase
     - see `Snoops`_
   * - a maintenance operation meeting a miss on its line or way
     - it waits until the MSHR completes, and covers every line that was valid
       or being filled when the operation was accepted
   * - requests from several cores on one bank, or on one fabric channel
     - order free. Every request gets exactly one response
   * - a stash meeting its line
     - see `Stashing`_

Snoops
------

A snoop is answered by the first row of this table that matches. Every snoop
leaves the L2 holding the line in at most S (SNP_SHARED) or I (SNP_INV), with
every L1 copy downgraded or invalidated to match. A snoop that probes L1s
answers only after all their acks have arrived. Apart from that, a snoop
waits only for a probe phase of another issuer in progress on its line, or
for an MSHR completion pass that needs nothing more from the fabric. It never
waits for a fabric response or for a core request.

.. list-table:: Snoop outcomes
   :header-rows: 1
   :widths: 34 66

   * - Snoop finds
     - Answer
   * - a WBB entry evicting the line
     - waits for the victim's L1 invalidations, then answers I, with data
       when the line is dirty (L1 dirty data first). The WRITE_BACK is
       cancelled when it has not yet been handed to the fabric port, and the
       entry is freed once the snoop data has left. Otherwise it still goes
       out on FREQ, the home node drops its data (home-node duty 4), and
       its COMP frees the entry. Which of the two happens is free
   * - a line with a clean in flight (in the tag array and a WBB entry)
     - handled as the next row, where the line counts as dirty until its
       COMP. The WRITE_CLEAN is cancelled, or still sent and dropped by the
       home node, as for a WRITE_BACK in the row above
   * - the line in the tag array, no MSHR on it
     - SNP_SHARED: a downgrade probe to a core listed as exclusive, answer S,
       with data when the L2 line is M or the probe returned M, and the L2
       line becomes S clean. SNP_INV: invalidate probes to every listed
       core, answer I, with data when dirty, and the line is invalidated
   * - the S copy of a line whose UPGRADE, RD_UNIQUE or WRITE_PARTIAL MSHR
       is waiting for its READ_UNIQUE fill
     - SNP_INV: the L2 copy is invalidated, every listed L1 is probed with
       an invalidate, the requester included, and the answer is I without
       data, without waiting for the MSHR. SNP_SHARED: answer S without
       data, nothing changes. When the SNP_SHARED finds a directory DBE on
       the line, or the entry rebuilt after one, it first sends downgrade
       probes to every core, the requester included, and answers after
       their acks, which rebuild the entry
   * - an MSHR that holds the line's data (fill received, or the probe acks
       of a hit collected) and has not completed
     - waits for the completion pass, then is answered as a tag-array hit
   * - an MSHR whose fabric read is outstanding or not yet sent, with no L2
       copy
     - I without data
   * - nothing
     - I without data

A snoop response carries data only for a dirty line. For a clean line it is
S (SNP_SHARED) or I (SNP_INV) without data. L1 dirty data returned to a snoop
is written into the data array when the L2 keeps the line.

An MSHR on the snooped line meets the snoop in one of these phases:

.. list-table:: Snoop against an MSHR on its line
   :header-rows: 1
   :widths: 40 60

   * - MSHR phase
     - Snoop
   * - allocated for a miss, read not yet sent or outstanding
     - I without data, at once
   * - upgrading an S copy, fill outstanding
     - the S-copy row of the table above, without waiting for the MSHR
   * - probing other L1 holders for a hit
     - waits for the probe phase to end, then goes on by the table above
   * - probe acks of a hit collected, waiting for its completion pass
     - waits for the completion pass, then is answered as a tag-array hit
   * - refetching the clean line of a probing hit after a DBE, its L1
       copies invalidated, read not yet sent or outstanding
     - the S-copy row of the table above, at once. The snoop must not wait,
       because the home node serves the read only after the snoop answer
   * - completed
     - the MSHR is gone and the line is in the tag array

A snoop cannot meet an MSHR between its fill and its completion pass,
because the home node sends no snoop for the line before the COMP_ACK. The
block would still hold such a snoop until the completion pass.

The victim of an MSHR is another line. A snoop for the victim finds its WBB
entry, or the tag array when the victim has not left yet.

Maintenance cleans
~~~~~~~~~~~~~~~~~~

A clean first sends a downgrade probe to an L1 listed as exclusive, so that
L1 dirty data is included (S holders have none). L1 dirty data from the ack
is written into the line, which becomes M. A line that is then M is sent as
WRITE_CLEAN with its data, and it stays in the tag array, locked against
every other operation except snoops, until the COMP arrives. At the COMP a
line still M becomes E. A snoop in between can downgrade or invalidate it. A
clean line needs no WRITE_CLEAN. Clean-invalidate and partition flush remove
lines like a victim, through the WBB with WRITE_BACK for dirty lines.

Internal fills
--------------

An internal fill asks a bank to bring one line into the cache for a named
partition, with no core waiting for it. A fill comes from a stash (see
`Stashing`_) or from the prefetcher (see `Stride prefetcher`_), its source. A
fill is a hint until it holds an MSHR. It
can be dropped in the fill queue or at its own T4 pass, never later, and it
ends in exactly one of three outcomes:

.. list-table:: Fill outcomes
   :header-rows: 1
   :widths: 14 62 24

   * - Outcome
     - When
     - Counted in
   * - filled
     - its pass took an MSHR
     - ``STASH_FILLED`` or ``PREF_FILLED``
   * - present
     - its pass found the line in the tag array in any state, or an MSHR, a
       WBB entry, a parked request or an open snoop of the line in its bank
     - ``STASH_PRESENT`` or ``PREF_PRESENT``
   * - dropped
     - its partition's fill entry was full, it waited 256 cycles in the
       queue, or its pass found no resources
     - ``STASH_DROPPED`` or ``PREF_DROPPED``

Each bank has a fill queue with two entries per partition, a stash entry and
a prefetch entry, each of which holds a line address. A push that finds its
entry full is dropped, unless the
entry is freed in the same cycle by its selection or its age drop, in which
case the push takes it. An entry that has not been selected is dropped in the
``FILL_AGE_MAX``-th (256th) cycle after its push, so a saturated bank sheds
fills instead of holding them. Partitions never share an entry, so one
partition's fills cannot crowd out another's.

The T0 arbiter selects a fill at the lowest rank, below new requests and
below maintenance and scrub passes that are not urgent, round-robin over the
partitions, and within a partition the stash entry ahead of the prefetch
entry. A fill needs no credit and no response slot. It never makes
another pass urgent, never holds one back, and is counted neither by the
urgency hold nor by the starvation bounds. Its entry is freed when it is
selected, and it is checked against busy sets like every other pass.

At T4 the pass decides in this order:

1. Present. A hit in any state, or a CAM match with an MSHR, a WBB entry, a
   parked request or a snoop of the line in its probe phase in the bank.
   Nothing else happens. A snoop that waits in the snoop tracker for its
   lookup is not seen, so the fill can allocate and the snoop then meets a
   fill MSHR whose read is outstanding.
2. Resources. The fill takes an MSHR only while more than ``FILL_RESERVE``
   MSHRs of the bank are free, where ``FILL_RESERVE`` is a quarter of
   ``MSHRS_PER_BANK``, at least one. An MSHR that the bank holds for a parked
   request or a directory recovery does not count as free. While a fill of
   another partition waits in the bank's queue or is in the pipeline ahead
   of its own T4, a partition that already holds ``FILL_SHARE`` fill MSHRs in
   the bank, (``MSHRS_PER_BANK`` - ``FILL_RESERVE``) / ``NUM_CORES`` and at
   least one, takes none, so freed MSHRs go first to the partitions below
   their share. The fill also needs a
   victim way in the partition's effective mask of the bank that is neither
   locked by an MSHR nor held by a snoop, and a free WBB entry when the
   victim needs one. Without any of these the fill is dropped. A fill never
   parks and never enters the replay queue.
3. Allocate. As for a miss of the named partition: the masked PLRU chooses
   the victim in that partition's mask, the victim leaves through the WBB
   with back-invalidation of its L1 copies, and the MSHR sends READ_SHARED.

An MSHR allocated by a fill (a fill MSHR) is an ordinary MSHR with no primary
target, and it is never dropped. Core requests that meet it merge or wait as
they would with a miss in flight (see `Ordering and meeting requests`_). In
addition, a store merges only while the MSHR still holds its READ_SHARED,
which the store turns into READ_UNIQUE, or after an earlier store has done
so. Once the READ_SHARED has transferred on FREQ, a store waits for the
completion and then runs as a hit on the line as the fill left it. While the
read waits inside the block for FREQ, either outcome is allowed, and the data
are the same.

The completion pass of a fill MSHR works as for a miss, for whatever
targets the MSHR gained. It writes the tag entry with the named partition's
ID and the state of the grant (S or E), or M when stores merged, writes the
directory with no L1 holder, updates the PLRU as a demand fill does, acks
the merged stores, wakes the parked requests and sends COMP_ACK. With no
merged store it sends nothing to any core.

A snoop treats a fill MSHR as an MSHR whose fabric read is outstanding.
Errors in the victim and in the fill data follow the rules for a miss. A
flush of a partition covers the fills of that partition in flight, because
it covers every line being filled, and a way disable sweeps a line that a
fill completes into the way after the sweep began.

Fills are not demand accesses. They change neither ``HITS`` nor ``MISSES``
and send nothing to the utility monitors. A victim that a fill takes from
another partition is counted in ``EVICTED_BY_OTHERS`` and
``EVICTED_OTHERS`` like the victim of any allocation of the named partition.
A WRITE_PARTIAL that merges into a fill MSHR counts as a miss of its own
partition, and later requests that find the filled line count as hits.

Stashing
--------

An I/O agent's full-line write can be stashed into a partition of this
cluster. The home node completes the write, which invalidates every cached
copy first (this L2's by SNP_INV), and then sends this L2 a ``SNP_STASH``
with the line address and the partition in ``fab_snp_part`` (home-node duty
11). The I/O data reaches the L2 through the READ_SHARED of the fill, so a
stash carries no data.

The snoop tracker takes a stash into a tracker entry like any snoop, so
``fab_snp_ready`` follows the same rule. It answers the stash on FSRSP with
state I and no data, without a bank lookup, and frees the entry when that
response transfers. The answer waits only for FSRSP, whose arbiter serves
snoop responses and COMP_ACKs in turn, so a stash never waits on a bank and
never takes an MSHR from the tracker's side. When ``STASH_CTRL.ENABLE`` is
set for the partition in the cycle in which the answer transfers, the
tracker then pushes a fill into the bank of the line's hash. Otherwise the
stash is dropped and counted in ``STASH_DROPPED`` of its partition.

A stash that names a partition the configuration lacks (``fab_snp_part``
at or above ``NUM_CORES``) is answered I like any stash, pushes no fill, is
counted nowhere, and sets the protocol error ``STASH_BAD_PART`` with the
snoop ID in ``PROT_ERR_INFO.ID``.

Every stash of a partition the configuration has ends in exactly one of
``STASH_FILLED``, ``STASH_PRESENT`` and ``STASH_DROPPED`` of that partition,
while the counters are not frozen. A fill lost by a reset is not counted,
because the reset clears the counters.

.. list-table:: A stash meeting its line
   :header-rows: 1
   :widths: 36 64

   * - The fill's pass finds
     - Outcome
   * - the line in the tag array, any state
     - present. The line, its state and its partition ID are unchanged
   * - an MSHR of a core request, its read not yet sent or outstanding
     - present. The MSHR's read returns the data that the home node holds
       when it serves the read
   * - the fill MSHR of an earlier stash of the line, of any partition
     - present. The line is filled once, into the earlier stash's partition.
       When two stashes of the line to different partitions wait in the
       queue together, which reaches T4 first is free
   * - a WBB entry of the line (a WRITE_BACK waiting for its COMP, or a clean
       victim still invalidating L1 copies)
     - present. The line is not brought back
   * - a parked request of the line, or an open snoop of the line
     - present
   * - nothing
     - filled, or dropped for want of resources
   * - a second stash of the line to the same partition while the first
       waits in the fill queue
     - the second is dropped
   * - a core request accepted before the fill's pass
     - order free. Either the request misses first and the fill is present,
       or the fill allocates first and the request meets the fill MSHR
   * - a core request after the fill's pass, before its completion
     - merges or waits as with a miss in flight (see `Internal fills`_)
   * - a snoop after the fill's completion
     - an ordinary snoop of a line in the tag array. The home node lists this
       L2 as a holder from the fill on
   * - a flush of the named partition or a way disable while the fill is in
       flight
     - the pass waits for the fill MSHR to complete, then cleans or removes
       the line

Stride prefetcher
-----------------

Each partition has a stride prefetcher that watches the misses of its cores
and the first hits of the lines it brought in, finds streams of a fixed stride
inside 4 KiB pages, and requests the lines ahead of each stream as internal
fills of source prefetch. Its requests travel the fill path of
`Internal fills`_ and are hints. The prefetcher is invisible in the data: a
read returns what it would return without it. ``PREF_CTRL`` enables it per
partition and sets the largest distance, and a throttle driven by the utility
monitors scales that distance down for a partition whose last ways still
earn hits. After reset every prefetcher is off.

Prefetched lines
~~~~~~~~~~~~~~~~

Each tag entry carries a prefetched bit beside the tag, state and partition ID,
under the same SECDED code. The directory's copy of the tag entry leaves the
bit out, so a tag entry restored from that copy after a double-bit error has
the bit clear.

* The completion pass of a prefetch fill MSHR that gained no merged store
  writes the bit set. Every other install writes it clear, a prefetch fill
  with a merged store included. The completion pass of a request that found
  the line in a state that does not serve it, such as an RD_UNIQUE or a
  WRITE_PARTIAL that found it in S, is an install too, so the bit is clear
  after it and the line's later hits count no first hit.
* A pass that rewrites the entry of a line that stays (an SBE write-back, a
  state change by a snoop, a clean or a directory recovery) keeps the bit.
* The first demand hit clears it. A demand hit is a pass of an RD_SHARED,
  RD_UNIQUE, UPGRADE or WRITE_PARTIAL that finds the line in a state that
  serves it without a fabric read (the ``HITS`` condition), at its first
  lookup or at a replay. That pass writes the tag entry back with the bit
  clear in its array-write cycle, which uses the tag array's write port and
  takes no lookup slot, and it is counted in ``PREF_FIRST_HIT`` of the
  partition stored with the line. A hit of any core's partition clears the
  bit.

The bit changes neither the line's state, its data, nor any response.

Reports
~~~~~~~

At the first lookup of a demand access (a request counted in ``HITS`` or
``MISSES``, see `Counters and the isolation measure`_), the bank reports it
to the prefetcher when the requester's partition has ``PREF_CTRL.EN`` set and
the access either misses (it is counted in ``MISSES``) or hits a line whose
prefetched bit is set. A report holds the line address and the requester's
partition. Replays make no report, and neither do WRITE_BACK, EVICT, snoops,
maintenance, scrub passes or fills.

Each bank has a report queue of ``PREF_RPT_DEPTH`` (two) entries. A report
that finds the queue full is dropped and counted in ``PREF_REPORTS_DROPPED``
of its partition. The prefetcher takes at most one report per cycle, from
the banks with a report waiting in turn, so the reports of one bank reach it
in order and reports of different banks can arrive out of order. A write to
``PREF_CTRL`` takes effect for reports within four cycles, and a report in
those cycles follows either value.

Streams and training
~~~~~~~~~~~~~~~~~~~~

Each partition has ``PREF_STREAMS`` (four) stream entries. A line address LA
lies in page LA[``LA_W`` - 1:6] at offset LA[5:0], so a page is 64 lines.
An entry holds:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - valid, page
     - the 4 KiB page of the stream
   * - last
     - offset of the last report that moved the stream
   * - stride
     - signed, -8 to +8 lines, 0 while none is known
   * - confidence
     - 0 to 3. The stream is confident at 2 or more
   * - furthest
     - offset of the furthest line requested, or ``last`` when none is
       ahead of it
   * - LRU order
     - among the partition's four entries

A report of partition p with page P and offset o is applied as follows. When
no valid entry of p holds page P, the first invalid entry, or else the least
recently used one, is replaced by a stream of page P with last and furthest o,
stride 0 and confidence 0, and the new stream becomes the most recently used.
Otherwise that entry becomes the most recently used, and with d = o - last
the first of these rules that applies is taken:

1. Window. The stream is confident and o lies ahead of last, not beyond
   furthest, in the direction of the stride. Last becomes o, the confidence
   rises by one up to 3 and the stride is kept.
2. Lag. The stride is not 0 and o lies at or behind last by at most
   ``PREF_LAG_MAX`` (eight) lines in the direction of the stride, or d is 0.
   Nothing changes. The report queues of four banks hold up to eight reports,
   so a stream's reports can arrive that far out of order.
3. Match. d equals the stride. Last becomes o and the confidence rises by
   one up to 3.
4. New stride. d lies in -8 to +8. The stride becomes d, the confidence 1,
   and last and furthest become o.
5. Otherwise the stride and the confidence become 0, and last and furthest
   become o.

After rules 1 and 3, furthest becomes last when it does not lie ahead of
last. A stride therefore has to be seen twice in a row, over three reports of
one page, before its stream is confident. Two streams interleaved in one page
share one entry, and they make it confident only where their reports form one
stride. The four entries of a partition serve four pages at a time, and a
fifth page replaces the least recently used stream.

Issue
~~~~~

A confident stream of a partition with ``PREF_CTRL.EN`` set and a distance D
above zero (see `Throttle`_) has a candidate n = furthest + stride when n lies
inside the page (offset 0 to 63) and within D strides of last, that is (n -
last) x sign(stride) <= D x abs(stride). The prefetcher requests at most one
line per cycle over the whole block. Partitions take turns, and within a
partition the streams with a candidate take turns. A request sets furthest
to n and pushes a fill of the line into the fill queue of the line's bank (by
the bank hash of `Address map and bank hash`_), as source prefetch and named
partition p. The lines last + k x stride for k = 1 to D are therefore
requested in order, each once while the stream stays in its window, and a
stream stops at the page's edge. The next page is trained afresh.

The prefetcher does not request a line while the prefetch entry of its
partition in the line's bank is occupied or has a push on its way, so its
pushes never find their entry full, and that stream waits. A request is a
hint from then on, and it ends in exactly one of the outcomes of
`Internal fills`_, counted in ``PREF_FILLED``, ``PREF_PRESENT`` or
``PREF_DROPPED`` of its partition.

Throttle
~~~~~~~~

The distance of partition p is ``PREF_CTRL.MAX`` scaled by a step that the
throttle sets for p. With M = ``PREF_CTRL.MAX``:

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Step
     - Distance
     - Chosen when
   * - full
     - M
     - 8 x A x H_tail <= H_all, or the monitors are off
   * - half
     - M / 2, at least 1 when M > 0
     - 4 x A x H_tail <= H_all
   * - quarter
     - M / 4, at least 1 when M > 0
     - 2 x A x H_tail <= H_all
   * - zero
     - 0
     - otherwise

Divisions round down, and the first row that holds is taken. At the end of
every epoch (every ``PART_EPOCH`` cycles, whether ``CTRL.PART_EN`` is set or
not) while ``CTRL.UMON_EN`` is set, the throttle sets the step of every
partition from:

* A, the smallest number of ways in an effective mask of p over the banks,
  as ``EFF_MASK`` holds them in the cycle in which the epoch ends. An
  override is therefore included, and with ``CTRL.PART_EN`` clear A is the
  smallest number of enabled ways of a bank.
* H_tail, the sum over the cores whose ``CORE_PART`` is p of their
  shadow-tag hit counts at stack position A - 1, and H_all, the same sum over
  positions 0 to A - 1, both before the allocation halves them. The counts
  are read in the ``NUM_WAYS`` cycles after the epoch's end, position k in
  the (k + 1)-th, so a hit counted in those cycles can be included.

A partition with no core has H_all = 0 and gets the full step. After reset,
and in every cycle in which ``CTRL.UMON_EN`` is clear, every step is full. A
new step takes effect within 64 cycles of the epoch's end, and a change of
``PREF_CTRL.MAX`` within four cycles. ``PREF_DISTANCE`` reads the distance
in force and its step. Hits spread evenly over A ways give A x H_tail =
H_all and the zero step, while a stream that never hits keeps the full one.

A prefetch meeting its line
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A prefetch fill meets its line as a stash fill does (table in `Stashing`_),
with its outcome counted in the ``PREF_*`` counters. These cases add to it:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - The prefetch fill's pass finds
     - Outcome
   * - a stash and a prefetch of the line in the fill queue together
     - the stash entry of a partition goes first. Whichever reaches T4 first
       can fill, and the other is present
   * - a parked request of the line in the request buffer, or a demand miss
       of the line accepted before the pass
     - present, or order free as for a stash
   * - a demand read of the line after the pass, before the completion
     - the read waits on the fill MSHR, replays after the completion pass
       as a hit, clears the prefetched bit and counts a first hit
   * - a WRITE_PARTIAL after the pass, while the read is READ_SHARED
     - merges or waits as with any fill MSHR, and counts as a miss. After a
       merge the line is installed M with the prefetched bit clear
   * - a flush of the named partition or a way disable in flight
     - as for a stash. A prefetch still in the fill queue when the command is
       accepted is not being filled, so it can fill after the command

Mode changes, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Event
     - Effect on the prefetcher
   * - ``PREF_CTRL.EN`` of p cleared
     - within four cycles of the write, banks stop reporting for p, the
       prefetcher discards p's queued reports
       as it takes them (they are not counted), invalidates p's streams and
       requests nothing more for p. Prefetches already pushed go on and are
       counted. When EN is set again p's streams start empty
   * - ``PREF_CTRL.MAX`` changed
     - the new distance applies to later requests. Lines already requested
       beyond it are not cancelled
   * - ``CORE_PART`` changed
     - a report carries the partition its request was accepted with
   * - flush of a partition, way disable, ``WAY_ENABLE``, a mask change or
       an override
     - streams and queued reports are kept. Prefetch fills in flight are
       covered as every fill is, and a prefetch allocates under the mask in
       force at its own T4
   * - SBE in the tag entry of a prefetched line
     - corrected and written back with the bit
   * - DBE in that tag entry
     - restored from the directory copy with the bit clear, so the line's
       next hit counts no first hit and makes no report
   * - SBE or DBE in a data word of a prefetched line
     - as for any clean line. A hit that finds a double-bit error has already
       cleared the bit and counted a first hit at its T4, and its refetch is
       a replay and makes no report
   * - poison in a prefetch fill's data
     - the line is installed poisoned with the bit set, and reads carry the
       poison
   * - reset
     - streams, report queues, fill queues and steps are cleared, steps to
       full, ``PREF_CTRL`` and the prefetch counters to zero. Prefetch MSHRs
       are lost with every other MSHR

Prefetch fills are not demand accesses. They change neither ``HITS`` nor
``MISSES`` and send nothing to the utility monitors, while the first hit of a
prefetched line is a hit like any other and goes to the monitors.

Errors and poison
-----------------

Every array is protected by SECDED: each tag entry (tag, state, partition
ID), each directory entry (presence, exclusive flag, and a copy of the tag
entry), each PLRU word, each 64-bit data word together with its poison
bit, each 64-bit word of a request's payload in the request buffer together
with its eight byte-mask bits and its poison bit, and each shadow-tag entry
(valid bit and partial tag) of the utility monitors. A single-bit error (SBE) is corrected inline and the corrected entry is
written back before any later access to that line. Poison received on any
data channel is stored with its word and sent on with it. Poison is not an
error of the block and is not logged.

.. list-table:: Error handling
   :header-rows: 1
   :widths: 30 46 24

   * - Event
     - Action
     - Logged as
   * - SBE in a tag, directory or PLRU entry
     - corrected, entry written back
     - correctable
   * - SBE in a data word
     - corrected, word written back
     - correctable
   * - DBE in a data word of a clean line, found by a hit (also one that
       probes other holders) or a WRITE_PARTIAL
     - the response or the store is withheld. The line is invalidated
       through the WBB (L1 copies invalidated, L2 data discarded, never
       written back) and the request replays as a miss that refetches. When
       a probe of that hit returns M data, that data replaces the line and
       nothing is refetched
     - uncorrectable, recovered
   * - DBE in a data word of a dirty line
     - the word is sent and rewritten with poison set, so later readers and
       the WRITE_BACK carry it
     - uncorrectable, poisoned
   * - DBE in a data word of a clean line, found by the scrubber or by a
       victim read
     - line invalidated through the WBB without refetch
     - uncorrectable, recovered
   * - DBE in a directory entry
     - tag copy restored from the tag entry, presence set to every core with
       the exclusive flag, every core probed (the requester included, and with
       a downgrade when the operation needs nothing more), entry rebuilt from
       the acks' prior states. The same holds for a request or snoop that
       meets an entry rebuilt after an error. An EVICT, or a WRITE_BACK to a
       line that is S in the L2 (its data is dropped), sends downgrade probes
       and is acked after the last probe ack. A SNP_SHARED that finds the
       error on the S copy of an upgrading line (see `Snoops`_) downgrades
       every core and then answers S without data. When the error is found by
       the completion pass of an RD_UNIQUE, UPGRADE or WRITE_PARTIAL, that
       pass writes the entry whole (only the requester listed, or none) and no
       core is probed, because the MSHR's own probes have already removed
       every other copy. A WRITE_BACK that finds the error, or an entry
       rebuilt after one, on an E or M line sends invalidate probes to every
       core, the requester included, whose first-probe ack carries its data
       when the WRITE_BACK is still live (L1 duty 7). The WRITE_BACK's own
       data is then dropped and it is acked, leaving the line M with no core
       listed
     - uncorrectable, recovered
   * - DBE in a PLRU word
     - word reset to zero
     - uncorrectable, recovered
   * - DBE in a tag entry
     - tag, state and partition ID restored from the directory copy and
       the entry rewritten
     - uncorrectable, recovered
   * - DBE in the tag entry and the directory entry of one way
     - way invalidated, the line's address is lost, no probes
     - uncorrectable, uncontained
   * - SBE in a request payload word, found by the pass that applies the
       request's data
     - corrected on the way to the data array or the MSHR
     - correctable
   * - DBE in a request payload word, found by the pass that applies the
       request's data
     - the word's data, byte mask and poison are in doubt, so the store
       writes that whole word with poison set. The other words follow their
       own masks, and the request gets its normal response
     - uncorrectable, poisoned
   * - SBE in a shadow-tag entry
     - corrected, row written back by the monitor's update
     - correctable
   * - DBE in a shadow-tag entry
     - entry invalidated. Only the monitor's hit counts change
     - uncorrectable, recovered
   * - correctable count of a bank and way reaches ``CE_THRESHOLD``
     - way disable sweep of that way
     - way disabled
   * - FDAT_UP fill beat, COMP or PACK with no matching entry, a fill beat
       out of order, or a PACK beat 1 with no beat 0 before it
     - dropped
     - protocol error (``PROT_ERR_STATUS``), not in the error log

Each event of every row but the last writes one entry to the error log: its
class, array, bank, set, way, word and syndrome. For a request payload the
set is the request's set, the way is 0 and the word is the payload word. For
a shadow-tag entry the bank and set are those of the sampled set, the way is
the entry's position in the shadow row and the word is the core whose shadow
tags hold it. Each word in error is one event. A correctable event of a tag,
directory or data entry also adds one to the correctable count of its bank
and way (``CE_COUNT``), and payload and shadow-tag events add to no count.
Every logged class sets its bit in ``IRQ_STATUS``.

A word in error is one event however often it is read. A clean line with a
DBE is not rewritten, so its words keep their bad code until the line is
written again, and more than one read can find them before the line's
recovery removes it (a scrub read and a request, for example). Only the
first of those reads logs the line's words in error, and a later read logs
only words that have gone bad since. Each bank lists the last four lines
found this way, and a write of a line takes it off the list. A line found
again after four newer ones have been listed is logged again.

A DBE in a data word is judged clean or dirty by the line's L2 state before
the access, so a WRITE_PARTIAL to a clean line that finds a DBE is not
applied and replays. A hit that finds a clean-line DBE keeps its place in the
request buffer, so the replay needs no new resource. After a directory DBE
the acks restore the entry exactly. No entry stays rebuilt after the probes
of the operation that found the error, or met the rebuilt entry, have been
answered. The pass that ends those probes (the completion pass of the MSHR
or of the snoop) writes the entry. A request that waits behind an MSHR, a WBB
entry or an older request of its line, or for a free MSHR, sends no probe.
The entry is then rebuilt by the MSHR it waits for or by its own later pass.

Every pass reads the directory entries of all ways of its set, so it can
find a DBE in the entry of a line it does not act on: a request, snoop,
completion or maintenance pass of another line of the set, or a scrub pass.
That pass writes the entry rebuilt and the bank then runs a directory
recovery of the line, which sends downgrade probes to every core and
rebuilds the entry from the acks' prior states, as an EVICT on a rebuilt
entry does, with no response. M data in an ack is written into the L2
line, which becomes M. The recovery sends no fabric request, unless its read
of a clean line finds a data DBE that no ack replaces, in which case it
refetches the line with READ_SHARED as any clean-line DBE is refetched. A recovery whose line is held by
an MSHR, a WBB entry, a clean or a snoop is left to that operation's own
probe round. A clean or clean-invalidate that meets a rebuilt entry also
rebuilds it from its probe acks.

When the completion pass of an operation that probed the line (an MSHR or a
snoop) finds the error itself, no core is probed again. It writes the entry
from what the operation knows: the MSHR from the holders it saw at its
lookup and its probe acks, the snoop by listing every core that did not
answer its probe with I, with the exclusive flag clear. No core can take the
line while the operation holds it, and a listed core that holds nothing
answers a later probe with I.
The test of a presence-vector DBE during a probe checks that every core gets
a probe for that line, that every request completes and that the data stays
correct.

A request's payload is written once, when the request enters the request
buffer, and is checked only by the one pass that applies its data (writes it
toward the data array or merges it into an MSHR). Passes that park or replay
before it, and a WRITE_BACK or EVICT whose data is dropped, check nothing. A
WRITE_PARTIAL hit that finds a clean-line DBE in the data array has already
sent its data toward the array, so it logs its payload words in error, and
the pass that finally applies the store logs only words not logged before.
That later pass still corrects or poisons every word as it finds it. A
shadow-tag row is rewritten by every sampled access that reads it, and a row
that no access has written since reset is empty and is not checked. Neither
array is scrubbed.

Scrubbing and way disable
~~~~~~~~~~~~~~~~~~~~~~~~~

When ``SCRUB_CTRL.EN`` is set, each bank issues one scrub pass every
``SCRUB_CTRL.INTERVAL`` cycles at the lowest T0 priority. A maintenance or
scrub operation waiting at T0 is selected within 16 cycles. Pass *k* of a
bank reads set *k* mod ``SETS_PER_BANK`` (tags, directory and PLRU) and the
data of way (*k* div ``SETS_PER_BANK``) mod ``NUM_WAYS`` when that way holds
a valid line. Errors it finds are handled as in the table above.

A way is disabled when its correctable count reaches ``CE_THRESHOLD``
(non-zero), or when software clears its bit in ``WAY_ENABLE``. The way first
leaves allocation. Every line in it is then removed as by clean-invalidate,
with dirty lines written back once, and the way finally leaves lookup.
Partition masks of that bank are recomputed before the sweep starts. The last
enabled way of a bank is never disabled.

Protocol errors
~~~~~~~~~~~~~~~

A transfer from a core or the home node that breaks its duties in one of the
ways in the table below is a protocol error. It sets its cause in
``PROT_ERR_STATUS`` and ``IRQ_STATUS.PROTOCOL``, is recorded in
``PROT_ERR_INFO`` when it is the first, and is otherwise dropped. It writes
nothing to the error log and changes no other state of the block. Every other
transaction goes on as if the transfer had not come, and so does the
transaction it names when that one is not waiting for it. When the transfer
names an MSHR that is waiting for a fill beat, or a probe that is
outstanding on that core, that transaction may never complete, and what the
block then does on that line is not specified.

An MSHR waits for its fill from the cycle after its FREQ transfer, beat 0
first and then beat 1, until its beat 1 has transferred. A WBB entry waits for
its COMP from the cycle after both its FREQ transfer and the transfer of its
data beat 1 on FDAT_DN, until the COMP. A probe is outstanding on a core from
the cycle after its PRB transfer to that core until that core's ack has fully
transferred. A fill beat, COMP or PACK in the same cycle as the transfer that
opens its transaction is therefore a protocol error. Beat 1 of an M ack
belongs to the PACK transfer of the same core just before it, which must be a
beat 0 with prior state M, and its own ID is not compared. A beat 0 with prior
state M that is followed by another beat 0 of the same core is dropped without
a report, and its probe stays outstanding.

.. list-table:: Protocol errors
   :header-rows: 1
   :widths: 46 18 18 18

   * - Transfer
     - Cause
     - ``PROT_ERR_INFO.ID``
     - ``PROT_ERR_INFO.CORE``
   * - fill beat whose ID no MSHR is waiting on: an ID never sent, a read
       still waiting on FREQ, a fill whose beat 1 has transferred, a read
       that has completed, or the ID of a write
     - ``FUP_NO_ENTRY``
     - ``fab_up_txn_id``
     - 0
   * - fill beat 1 to an MSHR waiting for beat 0, or beat 0 to one waiting
       for beat 1
     - ``FUP_BAD_BEAT``
     - ``fab_up_txn_id``
     - 0
   * - COMP whose ID no WBB entry is waiting on: an ID never sent, the ID of
       a read, a write whose FREQ or data beat 1 has not yet transferred, a
       victim still probing the L1s, or a COMP repeated. An early COMP of a
       write leaves it waiting for its real COMP.
     - ``COMP_NO_ENTRY``
     - ``fab_up_comp_txn_id``
     - 0
   * - PACK whose ID has no probe outstanding on that core: an ID never sent,
       a probe still waiting on PRB, a probe already answered, or a probe
       sent only to other cores
     - ``PACK_NO_ENTRY``
     - ``core_pack_id``
     - the core
   * - PACK beat 1 that does not follow a beat 0 with prior state M, alone or
       with another ack of that core between the two beats
     - ``PACK_NO_ENTRY``
     - ``core_pack_id``
     - the core
   * - ``SNP_STASH`` whose ``fab_snp_part`` is ``NUM_CORES`` or more. The
       stash is still answered I (see `Stashing`_)
     - ``STASH_BAD_PART``
     - ``fab_snp_id``
     - 0

Bit 7 of ``PROT_ERR_INFO.ID`` is zero for every cause but ``STASH_BAD_PART``,
whose snoop ID is eight bits wide. For example, an ack of core 2 that sends beat 0 of probe 0x25 with
prior state M, then the one-beat ack of probe 0x41, then beat 1 of probe
0x25, completes probe 0x41, and its last transfer sets ``PACK_NO_ENTRY``
with ID 0x25 and core 2. Probe 0x25 may then never complete.

Partitioning
------------

Each core's partition is its ``CORE_PART`` register, read when the request
is accepted. Lookups search every way. Allocation uses the effective way mask
of the bank and the requester's partition, so no partition allocates outside
its mask. The victim is the masked tree-PLRU choice, which prefers an invalid
way, skips ways locked by an MSHR and never leaves the mask. Masks change
without a flush. Lines left outside their partition's new mask stay valid
until they are evicted.

Each line keeps the partition ID of the request whose miss allocated its way.
Hits, upgrades and stores of other partitions leave it unchanged, so the line
is counted and flushed as a line of that partition until it is evicted.

The effective masks are as follows, for each bank with E enabled ways and P
= ``NUM_CORES`` partitions:

* With ``CTRL.PART_EN`` clear, every mask is the bank's enabled ways.
* With ``CTRL.PART_EN`` set and ``PART_OVERRIDE.EN`` set for a partition,
  its mask is the override AND the enabled ways. When that leaves no way, the
  computed mask is used and ``PART_STATUS.FALLBACK`` is set for that
  partition. The flag is clear whenever ``CTRL.PART_EN`` is clear.
* Otherwise the mask is the one computed at the last epoch. Until the first
  epoch ends it is the bank's enabled ways.

At the end of each epoch (``PART_EPOCH`` cycles) with ``CTRL.PART_EN`` and
``CTRL.UMON_EN`` set, the allocation runs per bank:

1. When E < P, partition *p* gets the single enabled way of rank *p* mod E,
   counting enabled ways from way 0.
2. Otherwise each partition gets its floor (``PART_FLOOR``, at least 1).
   When the floors add up to more than E, the largest floor is lowered by
   one, the highest partition first among equals, until they fit.
3. The remaining ways go one at a time to the partition with the largest
   gain, the lowest partition first among equals. The gain of a partition
   holding *a* ways is the sum, over the cores in that partition, of their
   shadow-tag hits at LRU stack position *a* (zero when *a* is ``NUM_WAYS`` or
   more).
4. Partition 0 gets the lowest-ranked enabled ways, partition 1 the next,
   and so on, so each mask is contiguous in rank.
5. All stack-position hit counters are halved.

A write to ``CTRL``, ``PART_OVERRIDE`` or ``WAY_ENABLE``, and the end of an
epoch, change the effective masks within 64 cycles. An allocation in those
cycles can use the old or the new mask. You can read every effective mask in
``EFF_MASK``.

When the enabled ways of a bank change (a ``WAY_ENABLE`` write or a way
disable by the threshold) while ``CTRL.PART_EN`` and ``CTRL.UMON_EN`` are set
and at least one epoch has ended, steps 1 to 4 run again for that bank with
the counters as they stand. The counters are not halved and ``EPOCHS`` does
not count it. A computed mask never keeps a way that has left allocation. When
none of its ways is left, for instance because the ways changed while
``CTRL.UMON_EN`` was clear, the partition uses every enabled way of that bank
until the next allocation.

The utility monitors sample 32 sets across the cache, or all sets when the
cache has fewer. With T = ``NUM_BANKS`` x ``SETS_PER_BANK`` sets in all and
T > 32, set *s* of every bank is sampled when *s* mod (T / 32) is 0, so each
bank has 32 / ``NUM_BANKS`` sampled sets.

A demand access is a request counted in ``HITS`` or ``MISSES`` (see below),
at its first lookup, while ``CTRL.UMON_EN`` is set. A demand access to a
sampled set updates its core's shadow tags of that set. These are a true-LRU
stack of ``NUM_WAYS`` entries, each a valid bit and the low 12 bits of the
line's tag field (LA bits B+S+11 to B+S, or the whole tag field when it is
shorter). When a valid entry matches, the core's hit counter of that entry's
stack position (0 is the most recently used) adds one, stopping at 65,535,
and the entry moves to position 0. When none matches, the access goes in at
position 0, every entry moves down one, and the entry at the last position
is dropped. After reset every entry is invalid and every counter is zero.

Events of the four banks reach the monitors through a queue. An event that
finds the queue full is dropped and counted in ``UMON_DROPS``. Events of one
core to one sampled set are applied in the order of their first lookups.

Counters and the isolation measure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each partition has four 32-bit counters, which stop at their maximum:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Counts
   * - HITS
     - RD_SHARED, RD_UNIQUE, UPGRADE and WRITE_PARTIAL requests of the
       partition whose first lookup finds the line in the tag array in a state
       that serves them without a fabric read (any valid state for
       RD_SHARED, E or M for the others)
   * - MISSES
     - the same requests whose first lookup does not. Replays are not
       counted again
   * - EVICTED_BY_OTHERS
     - valid lines of this partition (by the partition ID stored with the
       line) chosen as victims by an allocation of another partition
   * - EVICTED_OTHERS
     - victims chosen by this partition's allocations that belong to another
       partition

Evictions by maintenance, way disable and error recovery are not counted.
Internal fills count only their victims (see `Internal fills`_).

Each partition also has three 32-bit stash counters, ``STASH_FILLED``,
``STASH_PRESENT`` and ``STASH_DROPPED``, which count the outcomes of its
stashes as `Stashing`_ gives them and stop at their maximum. Several banks
and the snoop tracker can count one partition's outcomes in the same cycle,
and every one of them is counted. ``COUNTER_CTRL`` clears and freezes them
with the other partition counters.

Each partition also has five 32-bit prefetch counters, which stop at their
maximum and follow ``COUNTER_CTRL`` in the same way. ``PREF_FILLED``,
``PREF_PRESENT`` and ``PREF_DROPPED`` count the outcomes of the partition's
prefetches, ``PREF_FIRST_HIT`` the first demand hits of prefetched lines that
the partition's ID is stored with, and ``PREF_REPORTS_DROPPED`` the reports
of its demand accesses dropped at a full report queue (see
`Stride prefetcher`_). Every prefetch is counted in exactly one of the first
three while the counters are not frozen.

Isolation is measured as in Equation 4.1 of the reference thesis
(Understanding Cache Interference, Section 4.7.2): the victim's hit rate,
HITS / (HITS + MISSES), when it shares the cache, divided by its hit rate
when it runs alone. The requirement is a ratio of at least 0.98 with a
streaming aggressor on core 3.

Reset
-----

The block has one clock domain and one reset. Asserting ``rst_n`` resets all
control state of the block at once. The L1 models are reset with it, and the
home node is not. The release of ``rst_n`` is synchronized inside the block.
Registers return to their reset values, the error log and the correctable
counts are emptied, and every MSHR, WBB entry, snoop tracker entry and queue
is emptied, the fill queues and fill MSHRs included. The contents of the L2 and of the L1s are lost, including dirty
data.

After the release each bank runs an init sweep that writes every tag,
directory and PLRU entry as invalid with a valid code. The data array is not
written. ``STATUS.INIT_DONE`` is set when the sweep ends, at most
``SETS_PER_BANK`` + 32 cycles after ``rst_n`` rises.

No port accepts a transfer while the logic behind it is in reset or in the
init sweep, so every ready output (``core_req_ready``, ``core_pack_ready``,
``fab_snp_ready``, ``fab_up_ready`` and ``apb_pready``) is low then, and
every valid output and ``fab_coh_req`` are low. Valid outputs fall as soon
as ``rst_n`` is asserted, even while a transfer waits for ready, and the
models drop that transfer. From the first cycle after
the sweep the core ports and the APB port accept transfers. Requests that
need the fabric wait until the port is connected.

Connect sequence:

1. ``fab_coh_req`` goes low as soon as ``rst_n`` is asserted and stays low
   through the init sweep.
2. While ``fab_coh_req`` is low, the home node drops every transaction with
   this L2: pending fills and COMPs are discarded, open snoops count as
   answered I without data, and this L2 is no longer listed as a holder of
   any line. It then lowers ``fab_coh_ack``.
3. After the sweep, the L2 raises ``fab_coh_req`` once ``fab_coh_ack`` is
   low.
4. The home node raises ``fab_coh_ack``. From then on the port is
   connected, and the L2 sends and accepts fabric transfers only while it
   is. The home
   node never lowers ``fab_coh_ack`` while ``fab_coh_req`` is high.

A WRITE_BACK or WRITE_CLEAN that was in flight at reset may or may not have
reached memory, so until the line is next written a reference model must
accept either value for it. Every other line reads as the home node's memory.

Register map
------------

Registers are 32 bits wide at 32-bit aligned byte addresses. Access types: RO
read only, RW read and write, W1C write 1 to clear, W1S write 1 to start
(reads 0), WO write only (reads 0). Indexed registers exist for every core,
partition and bank up to 8 cores and 4 banks, and for every group of four
ways up to 16 ways. Entries for indices the configuration lacks read zero and
ignore writes.

.. list-table:: Register summary
   :header-rows: 1
   :widths: 14 30 56

   * - Offset
     - Register
     - Purpose
   * - 0x000
     - ``ID``
     - block identifier
   * - 0x004
     - ``VERSION``
     - register map version
   * - 0x008
     - ``CONFIG``
     - build parameters
   * - 0x00C
     - ``CTRL``
     - partitioning enables
   * - 0x010
     - ``STATUS``
     - init, connect and busy flags
   * - 0x014
     - ``IRQ_STATUS``
     - error and event flags
   * - 0x018
     - ``IRQ_ENABLE``
     - enables for ``irq_err``
   * - 0x01C
     - ``PROT_ERR_STATUS``
     - protocol error causes
   * - 0x020
     - ``PROT_ERR_INFO``
     - first protocol error
   * - 0x040 + 4c
     - ``CORE_PART[c]``
     - partition ID of core c
   * - 0x060 + 4p
     - ``PART_OVERRIDE[p]``
     - software way mask of partition p
   * - 0x080 + 4p
     - ``PART_FLOOR[p]``
     - minimum ways of partition p
   * - 0x0A0
     - ``PART_EPOCH``
     - epoch length
   * - 0x0A4
     - ``PART_STATUS``
     - override fallback flags, epoch count
   * - 0x0A8
     - ``UMON_DROPS``
     - dropped monitor events
   * - 0x0AC
     - ``STASH_CTRL``
     - stash enable per partition
   * - 0x0C0 + 4p
     - ``PREF_CTRL[p]``
     - prefetcher enable and maximum distance of partition p
   * - 0x0E0 + 4p
     - ``PREF_DISTANCE[p]``
     - distance in force of partition p
   * - 0x100 + 4(8b + p)
     - ``EFF_MASK[b][p]``
     - effective way mask of bank b and partition p
   * - 0x180
     - ``SCRUB_CTRL``
     - scrubber enable and interval
   * - 0x184
     - ``CE_THRESHOLD``
     - correctable count that disables a way
   * - 0x190 + 4b
     - ``WAY_ENABLE[b]``
     - enabled ways of bank b
   * - 0x1A0
     - ``ERRLOG_STATUS``
     - log fill level and overflow
   * - 0x1A4
     - ``ERRLOG_DATA0``
     - oldest log entry, first word
   * - 0x1A8
     - ``ERRLOG_DATA1``
     - oldest log entry, second word
   * - 0x1AC
     - ``ERRLOG_POP``
     - removes the oldest log entry
   * - 0x1C0
     - ``MAINT_CMD``
     - maintenance command
   * - 0x1C4
     - ``MAINT_ADDR_LO``
     - line address, low word
   * - 0x1C8
     - ``MAINT_ADDR_HI``
     - line address, high word
   * - 0x1CC
     - ``MAINT_SETWAY``
     - bank, set and way
   * - 0x1D0
     - ``MAINT_STATUS``
     - maintenance progress
   * - 0x200 + 16p + 4k
     - ``PART_COUNTER[p][k]``
     - counter k of partition p: 0 HITS, 1 MISSES, 2 EVICTED_BY_OTHERS,
       3 EVICTED_OTHERS
   * - 0x280
     - ``COUNTER_CTRL``
     - counter clear and freeze
   * - 0x300 + 16b + 4g
     - ``CE_COUNT[b][g]``
     - correctable counts of ways 4g to 4g+3 of bank b
   * - 0x400 + 16p + 4k
     - ``STASH_COUNTER[p][k]``
     - stash counter k of partition p: 0 ``STASH_FILLED``, 1
       ``STASH_PRESENT``, 2 ``STASH_DROPPED``. Offset 0x400 + 16p + 12 reads
       zero
   * - 0x500 + 32p + 4k
     - ``PREF_COUNTER[p][k]``
     - prefetch counter k of partition p: 0 ``PREF_FILLED``, 1
       ``PREF_PRESENT``, 2 ``PREF_DROPPED``, 3 ``PREF_FIRST_HIT``, 4
       ``PREF_REPORTS_DROPPED``. Offsets 0x500 + 32p + 20 to 28 read zero

Register fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 18 10 10 44

   * - Register
     - Field
     - Bits
     - Access, reset
     - Meaning
   * - ``ID``
     - ID
     - 31:0
     - RO, 0x4C544C32
     - "LTL2"
   * - ``VERSION``
     - VERSION
     - 31:0
     - RO, 0x00010002
     - major 1, minor 2
   * - ``CONFIG``
     - CORES
     - 3:0
     - RO
     - ``NUM_CORES``
   * -
     - WAYS
     - 8:4
     - RO
     - ``NUM_WAYS``
   * -
     - BANKS
     - 14:12
     - RO
     - ``NUM_BANKS``
   * -
     - SETS_LOG2
     - 19:16
     - RO
     - log2(``SETS_PER_BANK``)
   * -
     - MSHRS
     - 24:20
     - RO
     - ``MSHRS_PER_BANK``
   * -
     - PA_WIDTH
     - 31:26
     - RO
     - ``PA_WIDTH``
   * - ``CTRL``
     - PART_EN
     - 0
     - RW, 0
     - use partition masks for allocation
   * -
     - UMON_EN
     - 1
     - RW, 0
     - run the utility monitors and the epoch allocation
   * - ``STATUS``
     - INIT_DONE
     - 0
     - RO, 0
     - init sweep finished
   * -
     - FCOH_REQ
     - 1
     - RO, 0
     - value of ``fab_coh_req``
   * -
     - FCOH_ACK
     - 2
     - RO
     - value of ``fab_coh_ack``
   * -
     - MAINT_BUSY
     - 3
     - RO, 0
     - a maintenance command or way-disable sweep is running
   * -
     - PART_BUSY
     - 4
     - RO, 0
     - an epoch allocation is running
   * - ``IRQ_STATUS``
     - CORRECTABLE
     - 0
     - W1C, 0
     - a correctable error was logged
   * -
     - UE_RECOVERED
     - 1
     - W1C, 0
     - an uncorrectable, recovered error was logged
   * -
     - UE_POISONED
     - 2
     - W1C, 0
     - an uncorrectable error was sent on with poison
   * -
     - UE_UNCONTAINED
     - 3
     - W1C, 0
     - a line was lost
   * -
     - PROTOCOL
     - 4
     - W1C, 0
     - a protocol error was seen
   * -
     - WAY_DISABLED
     - 5
     - W1C, 0
     - a way was disabled by the threshold
   * -
     - LOG_OVERFLOW
     - 6
     - W1C, 0
     - an event found the error log full and was not logged
   * -
     - MAINT_DONE
     - 7
     - W1C, 0
     - a maintenance command finished
   * - ``IRQ_ENABLE``
     - same bits
     - 7:0
     - RW, 0
     - ``irq_err`` is the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE``
   * - ``PROT_ERR_STATUS``
     - FUP_NO_ENTRY
     - 0
     - W1C, 0
     - fill beat for no MSHR waiting for one
   * -
     - COMP_NO_ENTRY
     - 1
     - W1C, 0
     - COMP for no WBB entry waiting for one
   * -
     - PACK_NO_ENTRY
     - 2
     - W1C, 0
     - probe ack for no outstanding probe
   * -
     - FUP_BAD_BEAT
     - 3
     - W1C, 0
     - fill beat out of order
   * -
     - STASH_BAD_PART
     - 4
     - W1C, 0
     - stash to a partition the configuration lacks
   * - ``PROT_ERR_INFO``
     - ID
     - 7:0
     - RO, 0
     - fabric transaction ID, probe ID or snoop ID of the first error
   * -
     - CORE
     - 10:8
     - RO, 0
     - core of a PACK error, 0 for the other causes
   * -
     - CAUSE
     - 14:12
     - RO, 0
     - the recorded error's bit number in ``PROT_ERR_STATUS``
   * -
     - VALID
     - 31
     - RO, 0
     - set by the first error while ``PROT_ERR_STATUS`` is zero, cleared
       when ``PROT_ERR_STATUS`` returns to zero. When several errors come in
       one cycle, the first of these is recorded: fill beat, COMP, PACK of
       the lowest core, stash
   * - ``CORE_PART[c]``
     - PART
     - 2:0
     - RW, c
     - partition of core c. A write of ``NUM_CORES`` or more is ignored
   * - ``PART_OVERRIDE[p]``
     - MASK
     - 15:0
     - RW, 0
     - ways of partition p. Bits at and above ``NUM_WAYS`` read zero
   * -
     - EN
     - 31
     - RW, 0
     - use MASK instead of the computed mask
   * - ``PART_FLOOR[p]``
     - FLOOR
     - 4:0
     - RW, 1
     - minimum ways of partition p, 0 acts as 1
   * - ``PART_EPOCH``
     - LENGTH
     - 31:0
     - RW, 0x00100000
     - cycles per epoch, values below 1024 act as 1024. A write restarts the
       epoch
   * - ``PART_STATUS``
     - FALLBACK
     - 7:0
     - RO, 0
     - bit p: ``CTRL.PART_EN`` is set and the override of partition p leaves
       no way in some bank, so the computed mask is used there
   * -
     - EPOCHS
     - 31:16
     - RO, 0
     - epoch allocations completed, wrapping
   * - ``UMON_DROPS``
     - COUNT
     - 31:0
     - RO, 0
     - monitor events dropped, stops at its maximum
   * - ``STASH_CTRL``
     - ENABLE
     - 7:0
     - RW, 0
     - bit p lets stashes of partition p push a fill. Bits of partitions the
       configuration lacks read zero
   * - ``PREF_CTRL[p]``
     - EN
     - 0
     - RW, 0
     - run the prefetcher of partition p (see `Stride prefetcher`_)
   * -
     - MAX
     - 12:8
     - RW, 0
     - largest distance, 0 to 31 strides
   * - ``PREF_DISTANCE[p]``
     - DISTANCE
     - 4:0
     - RO, 0
     - distance in force, ``PREF_CTRL.MAX`` scaled by the step
   * -
     - STEP
     - 9:8
     - RO, 0
     - throttle step: 0 full, 1 half, 2 quarter, 3 zero
   * - ``EFF_MASK[b][p]``
     - MASK
     - 15:0
     - RO, enabled ways
     - ways partition p may allocate in bank b. Bits at and above
       ``NUM_WAYS`` read zero
   * - ``SCRUB_CTRL``
     - EN
     - 0
     - RW, 0
     - run the patrol scrubber
   * -
     - INTERVAL
     - 31:16
     - RW, 0x0100
     - cycles between scrub passes of a bank, 0 acts as 1
   * - ``CE_THRESHOLD``
     - THRESHOLD
     - 7:0
     - RW, 0
     - correctable count that disables a way, 0 never disables
   * - ``WAY_ENABLE[b]``
     - ENABLE
     - 15:0
     - RW, present ways
     - enabled ways of bank b. Bits at and above ``NUM_WAYS`` read zero.
       Clearing bits starts a way-disable sweep. Setting a bit enables an
       empty way and clears its correctable count. A write while
       ``STATUS.MAINT_BUSY`` is set is ignored, and a write that would
       disable every way keeps the lowest enabled way
   * - ``ERRLOG_STATUS``
     - COUNT
     - 3:0
     - RO, 0
     - entries held, 0 to 8
   * -
     - OVERFLOW
     - 8
     - W1C, 0
     - an event found the log full
   * - ``ERRLOG_DATA0``
     - CLASS
     - 2:0
     - RO, 0
     - 0 correctable, 1 uncorrectable recovered, 2 uncorrectable poisoned, 3
       uncorrectable uncontained, 4 way disabled
   * -
     - ARRAY
     - 6:4
     - RO, 0
     - 0 tag, 1 directory, 2 PLRU, 3 data, 4 tag and directory, 5 request
       payload, 6 shadow tag
   * -
     - BANK
     - 9:8
     - RO, 0
     -
   * -
     - WAY
     - 15:12
     - RO, 0
     -
   * -
     - WORD
     - 18:16
     - RO, 0
     - data word within the line for data and request payload errors, core
       for shadow-tag errors, 0 for other arrays
   * -
     - VALID
     - 31
     - RO, 0
     - the log is not empty
   * - ``ERRLOG_DATA1``
     - SET
     - 8:0
     - RO, 0
     -
   * -
     - SYNDROME
     - 23:16
     - RO, 0
     - syndrome of the SECDED decode, 0 for a way-disable entry
   * - ``ERRLOG_POP``
     - POP
     - 31:0
     - WO
     - any write removes the oldest entry, ignored when the log is empty
   * - ``MAINT_CMD``
     - OP
     - 2:0
     - RW, 0
     - 0 clean by address, 1 clean-invalidate by address, 2 clean by
       set/way, 3 clean-invalidate by set/way, 4 flush partition
   * -
     - PART
     - 6:4
     - RW, 0
     - partition to flush
   * -
     - START
     - 31
     - W1S
     - start the command. Ignored with ``MAINT_STATUS.REJECTED`` set when a
       command or sweep is running or OP is above 4
   * - ``MAINT_ADDR_LO``
     - LA_LO
     - 31:0
     - RW, 0
     - line address bits 31:0. Bits at and above ``LA_W`` read zero and
       ignore writes
   * - ``MAINT_ADDR_HI``
     - LA_HI
     - 15:0
     - RW, 0
     - line address bits above 31, as far as ``LA_W``. Bits at and above
       ``LA_W`` read zero and ignore writes
   * - ``MAINT_SETWAY``
     - SET
     - 8:0
     - RW, 0
     -
   * -
     - WAY
     - 19:16
     - RW, 0
     -
   * -
     - BANK
     - 25:24
     - RW, 0
     -
   * - ``MAINT_STATUS``
     - BUSY
     - 0
     - RO, 0
     - same as ``STATUS.MAINT_BUSY``
   * -
     - DONE
     - 1
     - W1C, 0
     - the last command finished
   * -
     - REJECTED
     - 2
     - W1C, 0
     - a start was ignored
   * -
     - WRITEBACKS
     - 31:16
     - RO, 0
     - lines sent as WRITE_BACK or WRITE_CLEAN by the last command or sweep,
       stops at its maximum
   * - ``PART_COUNTER[p][k]``
     - COUNT
     - 31:0
     - RO, 0
     - see `Counters and the isolation measure`_
   * - ``STASH_COUNTER[p][k]``
     - COUNT
     - 31:0
     - RO, 0
     - see `Counters and the isolation measure`_
   * - ``PREF_COUNTER[p][k]``
     - COUNT
     - 31:0
     - RO, 0
     - see `Counters and the isolation measure`_
   * - ``COUNTER_CTRL``
     - CLEAR
     - 0
     - W1S
     - clears every partition counter, every stash and prefetch counter and
       ``UMON_DROPS``. A register read after the write returns the cleared
       values
   * -
     - FREEZE
     - 1
     - RW, 0
     - partition, stash and prefetch counters hold their values
   * - ``CE_COUNT[b][g]``
     - COUNT0 to COUNT3
     - 7:0, 15:8, 23:16, 31:24
     - RO, 0
     - correctable count of way 4g+i of bank b, stops at 255. Any write
       clears all four

A maintenance command applies to one line (by address, or by bank, set and
way) or to every line whose stored partition ID is ``MAINT_CMD.PART`` in
every bank (flush). It covers every line that was valid or being filled when
it was accepted, and it sets ``MAINT_STATUS.DONE`` and
``IRQ_STATUS.MAINT_DONE`` once every WRITE_BACK it sent has had its COMP. A
``CORE_PART`` write takes effect for requests accepted after the write.

Performance
-----------

The block must meet these targets at the default parameters. ``make test``
measures them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Target
   * - unloaded hit latency
     - beat 0 of the response is valid on RSP no later than 14 cycles after
       the cycle in which the request transferred
   * - random-address hits from four cores
     - at least 85% of the peak of two lines per cycle (one beat per cycle on
       every core's RSP), with L1s that accept every cycle
   * - all-miss loads
     - fill beats on FDAT_UP in at least 80% of cycles, against a home node
       that sends the first fill beat 64 cycles after it accepts the read.
       The run with dirty victims is reported beside it

These three targets hold with ``STASH_CTRL`` zero and no stash sent, and with
``PREF_CTRL`` zero. The
read latency of a stashed line, from acceptance to beat 0, is reported
beside the unloaded hit latency and has no target of its own.

The prefetcher has targets of its own, also measured by ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Target
   * - streaming loads
     - one core reads through many pages at stride +1, and in a second run
       at stride -2, with all of its ``RB_SLOTS`` x ``NUM_BANKS`` (16)
       request slots in use, against the 64-cycle home node. The average
       read latency, from acceptance to beat 0, with ``PREF_CTRL.MAX`` 31 and
       ``CTRL.UMON_EN`` clear is at most half of that with the prefetcher off
   * - throttle
     - a partition whose hits spread evenly over the ways of its mask gets
       the zero step at the first epoch end after its traffic fills the
       mask, while a streaming partition keeps the full step, with computed
       masks, with an override of two ways and with ``CTRL.PART_EN`` clear
   * - isolation
     - the isolation run with the aggressor's prefetcher at distance 31 keeps
       the victim at 0.98 or more, and reports the share of the aggressor's
       reports dropped

Progress bounds
~~~~~~~~~~~~~~~

Every request's response must have fully transferred within the response
bound of the configuration, counted from the request's acceptance, and every
snoop must be answered within the snoop bound, counted from its FSNP
transfer. The bounds are formulas of the configuration, derived by hand in
Formal verification, Progress bounds, from the rank, hold and urgency rules
of the T0 arbiter, and they hold for L1s and a home node that follow their duties
and keep to the figures of the reference environment below. The checkers of
the testbench compute both bounds from the configuration and check them in
every top-level test.

The response bound does not count the cycles in which the requesting core
holds ``core_rsp_ready`` low against an offered response. The snoop bound
does not count the cycles that L1 duty 2 gives to an L1, those in which the
core with an open request to the snooped line has a response offered on RSP
and holds ``core_rsp_ready`` low, and those in which a core that holds the
snooped line, or has an unanswered probe of it, holds ``core_prb_ready`` low
against an offered probe. It also leaves out the cycles in which the home
node holds ``fab_srsp_ready`` low against an offered response.

.. list-table:: Symbols of the bounds
   :header-rows: 1
   :widths: 12 68 20

   * - Symbol
     - Meaning
     - Value
   * - *N*, *B*, *M*
     - ``NUM_CORES``, ``NUM_BANKS``, ``MSHRS_PER_BANK``
     - configuration
   * - *R*
     - request-buffer slots of one core in one bank
     - 4
   * - *W*, *S*
     - WBB entries of a bank, snoop tracker entries
     - 8, 8
   * - *H*
     - cycles for which one pass holds its set
     - 10
   * - *U*
     - cycles after which a waiting turn request or wake is urgent
     - 32
   * - *Ep*
     - an L1 takes every offered probe within *Ep* cycles
     - 2
   * - *Ea*
     - an L1 sends the last beat of a probe's ack within *Ea* cycles of the
       probe's transfer
     - 4
   * - *Ef*
     - the home node sends the last fill beat of a read within *Ef* cycles of
       its offer on FREQ, while no other fill to this L2 is due
     - 72
   * - *Ew*
     - the home node sends the COMP of a WRITE_BACK within *Ew* cycles of its
       offer on FREQ
     - 32
   * - *Es*
     - the home node holds ``fab_srsp_ready`` or ``fab_dn_ready`` low for at
       most *Es* cycles in a row
     - 8

.. list-table:: Links and bounds
   :header-rows: 1
   :widths: 46 54

   * - Link
     - Cycles
   * - *Tp*, a probe round trip behind one probe of every other issuer
     - (*B* (*M* + *W*) + *S* + 1) *Ep* + *Ea*
   * - *Zr*, a response slot of the core in its bank
     - 13 + 2 *B*
   * - *Zs*, a snoop probe phase of the line
     - *Tp* + 7 + (*M* + 1) *H*
   * - *Q*, one urgent wait with all its suspensions
     - (*R* + 3) *H* + *R* *Zr* + 2 *Zs*
   * - *T*, one turn of a new request or one wake
     - *U* + 2 *Q*
   * - *Lc*, an MSHR that holds its data, to its completion pass
     - *Tp* + (*M* + 2) *H* + *Zs* + 4
   * - *Lm*, an MSHR allocation to its completion pass
     - *Lc* + 2 + *Ef* + 2 *B* *M*
   * - *Lp*, a park behind an MSHR or a WBB entry of the line
     - the larger of *Lm* and *Tp* + *Ew*
   * - *Lk*, a snoop lookup
     - 2 *Q* + (*M* + 1) *H* + 1
   * - response bound
     - 7 + 2 *N* *R* *T* + *Lp* + *Lm* + *Zr*
   * - snoop bound
     - 2 *Lk* + *Lc* + *Tp* + (*M* + 3) *H* + 9 + 2 *Es*

.. list-table:: Bounds of the tested configurations
   :header-rows: 1
   :widths: 40 30 30

   * - *N*, *B*, *M*
     - Response bound
     - Snoop bound
   * - 4, 4, 12 (default)
     - 53,370
     - 4,432
   * - 4, 1, 12
     - 35,844
     - 3,016
   * - 4, 2, 4
     - 26,838
     - 2,096
   * - 2, 1, 4
     - 11,876
     - 1,800
   * - 2, 2, 16
     - 25,302
     - 4,184
   * - 8, 4, 4
     - 67,514
     - 2,688
   * - 8, 4, 16
     - 123,866
     - 5,304

The bounds add the worst case of every link, so they lie far above the waits
that the testbench measures (up to about 1,900 cycles for a request and a
few hundred for a snoop under the floods of the fairness tests). A request's
wait grows with *N* *R*, because the requests of every core to one set can
be queued ahead of it, and each turn can hold an urgent wait.

The derivation leaves out maintenance, scrub and error-recovery passes,
which take T0 by their own bounds and are not among its links. The
testbench checks the same bounds in the tests that have such passes, and
with models that at times exceed the reference figures (every L1 model
refuses probes at random, and the stall tests and directed holds hold a
ready low for hundreds of cycles), so there the check is stricter than the
derivation supports.
