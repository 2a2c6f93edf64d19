Ribbonfish-AMO interface specification
======================================

Ribbonfish-AMO executes atomics beside one home-node slice. Requesters send
atomics, barrier operations and monitor arms on ``s_req``. The unit acquires
the target line Unique from the home node, executes the operation in its own
line cache and answers on ``m_rsp``. Wake and barrier-release messages leave on
``m_evt``. The home node reaches the unit through ``s_hgnt`` and ``s_snp`` and
is reached through ``m_hreq`` and ``m_snprsp``. Configuration and status are on
APB4.

This document is what the reference model and the tests are written from. Where
the RTL and this document disagree, this document decides which one is fixed.

Clock, reset and parameters
---------------------------

There is one clock, ``clk`` (425 MHz target), and one synchronous active-low
reset, ``rst_n``. APB4 runs on ``clk`` and ``rst_n`` is its PRESETn, so the
unit has exactly one clock domain and one reset.

.. list-table:: Parameters of rfa_top
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``ENABLE_FP``
     - 1
     - FADD on 32 and 64 bits is built
   * - ``ENABLE_CAS128``
     - 1
     - CAS128 is built
   * - ``ENABLE_SYNC``
     - 1
     - Barriers and monitors (MON_ARM, BAR_ARRIVE, BAR_QUERY, WAKE and
       release events) are built
   * - ``RSP_CREDITS``
     - 8
     - Initial credit count for ``m_rsp`` (buffers in the response receiver)
   * - ``EVT_CREDITS``
     - 4
     - Initial credit count for ``m_evt``
   * - ``HREQ_CREDITS``
     - 4
     - Initial credit count for ``m_hreq``, at least 3
   * - ``SNPRSP_CREDITS``
     - 4
     - Initial credit count for ``m_snprsp``

With an option left out, its opcodes are answered PROTOCOL_ERROR, its
registers read zero and writes to them are ignored. Without ``ENABLE_SYNC`` no
event is ever sent, so ``m_evt_valid`` stays low (credit SYNC flits included,
because the event credit counter never leaves its initial value). Note that
``ENABLE_SYNC`` has nothing to do with the credit SYNC flits of the link
protocol, which are always built.

Ports
-----

.. list-table:: Ports of rfa_top
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_req_valid``
     - in
     - 1
     - Request flit valid
   * - ``s_req_flit``
     - in
     - 338
     - Request flit
   * - ``s_req_par``
     - in
     - 11
     - Request parity
   * - ``s_req_credit``
     - out
     - 1
     - Request credit return, one credit per cycle high
   * - ``m_rsp_valid``
     - out
     - 1
     - Response flit valid
   * - ``m_rsp_flit``
     - out
     - 146
     - Response flit
   * - ``m_rsp_par``
     - out
     - 5
     - Response parity
   * - ``m_rsp_credit``
     - in
     - 1
     - Response credit return
   * - ``m_evt_valid``
     - out
     - 1
     - Event flit valid
   * - ``m_evt_flit``
     - out
     - 25
     - Event flit
   * - ``m_evt_par``
     - out
     - 1
     - Event parity
   * - ``m_evt_credit``
     - in
     - 1
     - Event credit return
   * - ``m_hreq_valid``
     - out
     - 1
     - Home request flit valid
   * - ``m_hreq_flit``
     - out
     - 315
     - Home request flit (ACQUIRE_UNIQUE or WRITEBACK beat)
   * - ``m_hreq_par``
     - out
     - 10
     - Home request parity
   * - ``m_hreq_credit``
     - in
     - 1
     - Home request credit return
   * - ``s_hgnt_valid``
     - in
     - 1
     - Grant flit valid
   * - ``s_hgnt_flit``
     - in
     - 267
     - Grant flit (GRANT beat, RETRY, CREDIT_GRANT, WB_ACK)
   * - ``s_hgnt_par``
     - in
     - 9
     - Grant parity
   * - ``s_hgnt_credit``
     - out
     - 1
     - Grant credit return
   * - ``s_snp_valid``
     - in
     - 1
     - Snoop flit valid
   * - ``s_snp_flit``
     - in
     - 55
     - Snoop flit
   * - ``s_snp_par``
     - in
     - 2
     - Snoop parity
   * - ``s_snp_credit``
     - out
     - 1
     - Snoop credit return
   * - ``m_snprsp_valid``
     - out
     - 1
     - Snoop response flit valid
   * - ``m_snprsp_flit``
     - out
     - 271
     - Snoop response flit
   * - ``m_snprsp_par``
     - out
     - 9
     - Snoop response parity
   * - ``m_snprsp_credit``
     - in
     - 1
     - Snoop response credit return
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 PSEL
   * - ``s_apb_penable``
     - in
     - 1
     - APB4 PENABLE
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB4 PWRITE
   * - ``s_apb_paddr``
     - in
     - 12
     - APB4 PADDR, byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB4 PWDATA
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB4 PSTRB, ignored
   * - ``s_apb_pprot``
     - in
     - 3
     - APB4 PPROT, ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - APB4 PRDATA
   * - ``s_apb_pready``
     - out
     - 1
     - APB4 PREADY
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB4 PSLVERR
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is pending

Link layer
----------

Credits
~~~~~~~

Every fabric channel is a valid bit, a flit and a parity vector from the
sender, and a credit wire from the receiver. A flit is transferred in every
cycle its valid bit is high. The sender keeps a counter of free buffers at the
receiver. It sends a credited flit only while the counter is above zero and
decrements it for each one. Each cycle that the credit wire is high returns one
credit. A credit returned and a flit sent in the same cycle leave the counter
unchanged. Every flit of a two-flit message takes its own credit.

.. list-table:: Initial credit counts
   :header-rows: 1
   :widths: 15 20 20 45

   * - Channel
     - Sender
     - Initial count
     - Credit returned by the receiver
   * - ``s_req``
     - mesh
     - 8
     - when the flit leaves the input buffer (a dropped flit's credit comes
       back with a SYNC)
   * - ``m_rsp``
     - unit
     - ``RSP_CREDITS``
     - by the mesh
   * - ``m_evt``
     - unit
     - ``EVT_CREDITS``
     - by the mesh
   * - ``m_hreq``
     - unit
     - ``HREQ_CREDITS``
     - by the home node
   * - ``s_hgnt``
     - home node
     - 4
     - when the flit has been consumed, or at once for a dropped flit
   * - ``s_snp``
     - home node
     - 4
     - when the snoop slot frees, after the last flit of its response has
       been sent, or at once for a dropped snoop
   * - ``m_snprsp``
     - unit
     - ``SNPRSP_CREDITS``
     - by the home node

The beats of a two-flit message (WRITEBACK, a GRANT, a snoop response with
data) are sent beat 0 then beat 1, and no other flit of that channel is placed
between them. Cycles without a flit may separate them. The home node must
follow the same rule for GRANT on ``s_hgnt``.

Parity
~~~~~~

Each flit carries even parity per 32-bit slice: ``par[i]`` is the XOR of flit
bits ``32i+31`` down to ``32i``, and the last slice is zero-extended. A flit
with every parity bit matching is good. Unused fields are zero when the unit
sends them and are ignored (but still covered by parity) when it receives
them. The unit always sends correct parity.

.. list-table:: Parity slices
   :header-rows: 1

   * - Channel
     - Flit bits
     - Parity bits
     - Bits in the last slice
   * - ``s_req``
     - 338
     - 11
     - 18
   * - ``m_rsp``
     - 146
     - 5
     - 18
   * - ``m_evt``
     - 25
     - 1
     - 25
   * - ``m_hreq``
     - 315
     - 10
     - 27
   * - ``s_hgnt``
     - 267
     - 9
     - 11
   * - ``s_snp``
     - 55
     - 2
     - 23
   * - ``m_snprsp``
     - 271
     - 9
     - 15

Credit recovery
~~~~~~~~~~~~~~~

Flits on ``s_req``, ``m_rsp`` and ``m_evt`` may be dropped or corrupted by the
fabric, and each lost flit would otherwise lose its credit for good. On these
three channels the sender also sends SYNC flits:

* ``s_req``: opcode SYNC, the count in the seq field
* ``m_rsp``: status SYNC, the count in the seq field
* ``m_evt``: kind SYNC, the count in the generation field

Every other field of a SYNC is zero. A SYNC takes no credit and no buffer, and
it is never counted itself. Its count is the number, modulo 256, of credited
flits the sender has sent on that channel since reset.

The receiver keeps ``R``, the number modulo 256 of good credited flits it
has received on the channel. A flit with a parity error is discarded whole: it
is not counted, no credit is returned for it, and its type field is not
trusted. On a good SYNC with count ``C`` the receiver returns
``d = (C - R) mod 256`` credits, one per cycle merged with the normal returns,
and sets ``R = C``. Because the channel keeps its order and ``R`` never counts
a flit that was not sent, ``d`` is never more than the channel's initial
credit count. On ``s_req`` the unit also bounds a count that cannot be right
(Corrupted SYNC on ``s_req``).

We discard corrupted flits rather than return their credits because a
corrupted flit cannot be told apart from a corrupted SYNC, and a credit
returned for a SYNC misread as a request would overfill the receiver.

The unit accepts an ``s_req`` SYNC in any cycle, even with its input buffer
full, and drops one with a parity error (no count, no credit). The mesh sends
an ``s_req`` SYNC only while it holds no ``s_req`` credit, counting a credit
returned in the same cycle. The mesh must accept a SYNC on ``m_rsp`` and
``m_evt`` in any cycle.

The unit sends a SYNC on ``m_rsp`` or ``m_evt`` when the channel's credit
counter is below its initial value and nothing (credited flit or SYNC) has
been sent on the channel for ``SYNC_IDLE`` cycles. The SYNC goes out in the
next cycle, ``SYNC_IDLE + 1`` cycles after the flit before it, and while the
counter stays low the SYNCs follow one another at that spacing. A SYNC loses to any credited flit for the
channel. ``SYNC_IDLE = 0`` stops SYNC flits on both channels. The testbench
fabric may drop or corrupt SYNC flits like any other flit.

The home-node channels have no SYNC. They are assumed reliable.

Corrupted SYNC on ``s_req``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Parity misses two flips in one 32-bit slice, and the opcode and the count of
a SYNC share the first slice. A SYNC can therefore arrive with a wrong count,
or read as a credited request. Whatever a good SYNC says, the unit never
leaves the mesh holding more than 8 ``s_req`` credits, as long as every SYNC
was sent as one. A credited flit that two flips turn into a SYNC can return
up to ``8 - O`` credits that the mesh did not lose, and the overfill drop
(below) then keeps the input buffer safe.

For this the unit keeps ``O``, the number of credits it owes the mesh: the
flits counted in ``R`` less the credits returned, which is the flits in its
input buffer plus the returns not yet made. A credit counts as returned in
the cycle ``s_req_credit`` is high. Because the mesh holds no credit when it
sends a SYNC, ``8 - O`` in the cycle the SYNC arrives is exactly the number
of flits lost since the previous SYNC.

The unit takes the difference ``d = C - R`` of a good SYNC as a signed 8-bit
number (-128 to 127), with ``R`` and ``O`` taken in the cycle the SYNC
arrives, and applies it in the next cycle. ``R`` and ``O`` of that cycle
include the step of a SYNC in the cycle before. No credit is returned in the
cycle after a good SYNC, unless that SYNC repeats the count of a good SYNC in
the cycle before it, so a behind count can withhold the credit that would
have left then.

.. list-table:: SYNC outcomes on ``s_req``
   :header-rows: 1
   :widths: 25 75

   * - Count
     - Outcome
   * - equal (``d = 0``)
     - nothing returned
   * - ahead (``d > 0``)
     - ``min(d, 8 - O)`` credits returned, and ``R`` and ``O`` grow by the
       same number
   * - behind (``d < 0``)
     - ``min(-d, 8 + O)`` credits withheld, counting a credit already freed
       but not yet returned: that many of the credits that fall due next
       (freed buffers, later SYNCs) are not returned. ``R`` and ``O`` shrink
       by the same number.

A correct count is never cut. A count that is too high returns only the
credits that were lost, and ``R`` then matches the mesh again. A count that
is too low withholds credits until the next SYNC, whose count is then ahead
by the withheld number plus any later loss, and which returns them. ``O``
stays between -8 and 8.

A good credited flit that arrives while ``O`` is 8 cannot have been sent with
a credit. It is dropped as an overfill: it is not counted, no credit is
returned for it, and it counts in REQ_PAR_DROPS and sets IRQ cause
REQ_PARITY like a parity drop. This catches a SYNC that reads as a request
while the input buffer holds every flit the mesh has sent. A SYNC that reads
as a request while ``O`` is below 8 is counted and handled as that request.
Its credit takes the place of one lost flit, so the mesh still holds at most
8 credits and the next SYNC returns one credit fewer. The request itself is
beyond what parity protects and is executed like any other.

Flit layouts
------------

Bit positions are those of the shared definitions header. Field widths follow
from the positions.

.. list-table:: s_req flit (338 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - rid
     - 6:0
     - 7
     - Requester ID
   * - seq
     - 14:7
     - 8
     - Sequence number (SYNC: running count)
   * - ack
     - 22:15
     - 8
     - Cumulative acknowledgment
   * - opcode
     - 27:23
     - 5
     - Opcode
   * - size
     - 29:28
     - 2
     - 0 = 32 bits, 1 = 64 bits, 2 = 128 bits, 3 reserved
   * - addr
     - 81:30
     - 52
     - Byte address
   * - operand
     - 337:82
     - 256
     - Operands

.. list-table:: m_rsp flit (146 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - rid
     - 6:0
     - 7
     - Requester ID of the request
   * - seq
     - 14:7
     - 8
     - Sequence of the request (SYNC: running count)
   * - status
     - 17:15
     - 3
     - Status
   * - value
     - 145:18
     - 128
     - Old value, zero-extended, or a barrier word

.. list-table:: Response status codes
   :header-rows: 1
   :widths: 15 25 60

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - executed
   * - 1
     - CMP_FAIL
     - executed, compare failed or barrier generation mismatch, no write
   * - 2
     - POISONED
     - executed on poisoned or uncorrectable data, no write
   * - 3
     - RETRY
     - not executed, may be sent again
   * - 4
     - PROTOCOL_ERROR
     - not executed, malformed or outside the window
   * - 7
     - SYNC
     - credit recovery, not a response

Codes 5 and 6 are never sent.

.. list-table:: m_evt flit (25 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - kind
     - 1:0
     - 2
     - 0 = WAKE, 1 = RELEASE, 2 = SYNC, 3 reserved
   * - rid
     - 8:2
     - 7
     - WAKE: the monitor's requester. Zero otherwise.
   * - barrier
     - 16:9
     - 8
     - RELEASE: barrier ID. Zero otherwise.
   * - generation
     - 24:17
     - 8
     - RELEASE: the generation that completed. SYNC: running count.

.. list-table:: m_hreq flit (315 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - type
     - 1:0
     - 2
     - 0 = ACQUIRE_UNIQUE, 1 = WRITEBACK, 2 and 3 unused
   * - tag
     - 5:2
     - 4
     - Miss buffer (ACQUIRE_UNIQUE) or writeback slot (WRITEBACK)
   * - line
     - 51:6
     - 46
     - Line address, ``addr[51:6]``
   * - credit
     - 52
     - 1
     - ACQUIRE_UNIQUE resent after CREDIT_GRANT
   * - dirty
     - 53
     - 1
     - WRITEBACK: the line was written while held
   * - beat
     - 54
     - 1
     - WRITEBACK beat number
   * - data
     - 310:55
     - 256
     - WRITEBACK: 32 bytes of the line
   * - poison
     - 314:311
     - 4
     - WRITEBACK: one bit per 64 data bits

.. list-table:: s_hgnt flit (267 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - type
     - 1:0
     - 2
     - 0 = GRANT, 1 = RETRY, 2 = CREDIT_GRANT, 3 = WB_ACK
   * - tag
     - 5:2
     - 4
     - Tag of the ACQUIRE_UNIQUE or WRITEBACK answered
   * - beat
     - 6
     - 1
     - GRANT beat number
   * - data
     - 262:7
     - 256
     - GRANT: 32 bytes of the line
   * - poison
     - 266:263
     - 4
     - GRANT: one bit per 64 data bits

.. list-table:: s_snp flit (55 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - type
     - 0
     - 1
     - 0 = CLEAN_INV, 1 = INV_RET_DIRTY
   * - id
     - 8:1
     - 8
     - Snoop ID, echoed in the response
   * - line
     - 54:9
     - 46
     - Line address

.. list-table:: m_snprsp flit (271 bits)
   :header-rows: 1
   :widths: 20 15 10 55

   * - Field
     - Bits
     - Width
     - Meaning
   * - id
     - 7:0
     - 8
     - Snoop ID
   * - data flag
     - 8
     - 1
     - 0 = INV without data (one flit), 1 = INV with data (two flits)
   * - beat
     - 9
     - 1
     - Beat number
   * - dirty
     - 10
     - 1
     - With data: the line was written while held
   * - data
     - 266:11
     - 256
     - 32 bytes of the line
   * - poison
     - 270:267
     - 4
     - One bit per 64 data bits

Data is little-endian. Beat ``b`` carries line bytes ``32b`` to ``32b+31``,
and byte ``k`` of the beat is data bits ``8k+7:8k``. Poison bit ``j`` of beat
``b`` covers data bits ``64j+63:64j``, which is granule ``4b+j`` of the line
(line bytes ``8(4b+j)`` to ``8(4b+j)+7``).

Requests
--------

Opcodes
~~~~~~~

.. list-table:: Opcodes
   :header-rows: 1
   :widths: 14 6 10 12 58

   * - Opcode
     - Code
     - Sizes
     - Option
     - New memory value and status
   * - ADD
     - 0
     - 0, 1
     -
     - ``old + A`` modulo 2^n, OK
   * - AND
     - 1
     - 0, 1
     -
     - ``old & A``, OK
   * - OR
     - 2
     - 0, 1
     -
     - ``old | A``, OK
   * - XOR
     - 3
     - 0, 1
     -
     - ``old ^ A``, OK
   * - SMIN
     - 4
     - 0, 1
     -
     - signed minimum of ``old`` and ``A``, OK
   * - SMAX
     - 5
     - 0, 1
     -
     - signed maximum, OK
   * - UMIN
     - 6
     - 0, 1
     -
     - unsigned minimum, OK
   * - UMAX
     - 7
     - 0, 1
     -
     - unsigned maximum, OK
   * - SWAP
     - 8
     - 0, 1
     -
     - ``A``, OK
   * - CAS
     - 9
     - 0, 1
     -
     - ``B`` and OK if ``old == A``, else no write and CMP_FAIL
   * - LOAD
     - 10
     - 0, 1
     -
     - no write, OK
   * - FADD
     - 11
     - 0, 1
     - ``ENABLE_FP``
     - ``old + A`` in IEEE 754, OK
   * - CAS128
     - 12
     - 2
     - ``ENABLE_CAS128``
     - ``B128`` and OK if ``old128 == A128``, else no write and CMP_FAIL
   * - MON_ARM
     - 13
     - 0, 1
     - ``ENABLE_SYNC``
     - no write, OK, the requester's monitor is armed on the line
   * - BAR_ARRIVE
     - 14
     - 0
     - ``ENABLE_SYNC``
     - arrival at a barrier
   * - BAR_QUERY
     - 15
     - 0
     - ``ENABLE_SYNC``
     - barrier state, OK
   * - ACK
     - 16
     - any
     -
     - only the ack field is used, no slot, no response
   * - SYNC
     - 17
     - any
     -
     - credit recovery, see Credit recovery

Codes 18 to 31 are undefined.

Operands, alignment and values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``n`` is 32 for size 0 and 64 for size 1. Operand ``A`` is ``operand[31:0]``
(32 bits) or ``operand[63:0]`` (64 bits). It is the ADD, logic, minimum and
maximum operand, the SWAP value, the CAS compare value and the FADD addend.
Operand ``B`` is ``operand[95:64]`` (32 bits) or ``operand[127:64]`` (64 bits)
and is the CAS swap value. CAS128 compares with ``A128 = operand[127:0]`` and
swaps in ``B128 = operand[255:128]``. Operand bits an opcode does not use are
ignored.

The word addressed is ``n/8`` bytes at ``addr``, little-endian. Addresses must
be naturally aligned: 4 bytes for 32 bits, 8 bytes for 64 bits and 16 bytes for
CAS128. ``old128`` is the 16 bytes at ``addr``, so ``old128[63:0]`` is the
64-bit word at ``addr``.

The response value is the old value zero-extended to 128 bits for OK and
CMP_FAIL. It is the barrier word for barrier operations, and zero for
POISONED, RETRY and PROTOCOL_ERROR. Only status OK writes memory. Every
atomic with status OK writes the word as in the table, except LOAD and
MON_ARM, even when the new value equals the old one.

FADD is IEEE 754 binary32 or binary64 addition with round to nearest even.
Subnormal inputs and results are kept (no flush to zero). Every NaN result,
including a propagated input NaN, is written and returned as the canonical
quiet NaN, ``0x7FC00000`` or ``0x7FF8000000000000``. No exception flags are
reported. The old value returned is the memory word before the add, unchanged.

A request is answered PROTOCOL_ERROR, not executed, when any of these holds:

* the opcode is undefined, or belongs to an option not built
* the size is 3, or not one listed for the opcode
* the address is not aligned for the size
* a barrier operation has a nonzero address or size

Barrier operations
~~~~~~~~~~~~~~~~~~

Barrier operations use ``operand[7:0]`` as the barrier ID and
``operand[15:8]`` as the generation, and ignore the rest. Each of the 256
barriers holds a member count ``M``, an arrival count ``N``, an 8-bit
generation ``G`` and a staged member count. All barrier responses carry this
barrier word:

.. list-table:: Barrier word in the response value
   :header-rows: 1

   * - Bits
     - Content
   * - 7:0
     - arrival count ``N`` before the operation
   * - 15:8
     - generation ``G`` before the operation
   * - 23:16
     - member count ``M`` before the operation
   * - 24
     - 1 if this arrival released the barrier
   * - 127:25
     - zero

The outcomes:

* BAR_QUERY returns OK with the barrier word and changes nothing.
* BAR_ARRIVE with generation equal to ``G`` and ``M > 0`` returns OK. ``N`` in
  the word is this arrival's index, counted from 0. If ``N + 1 == M`` the
  arrival releases the barrier: ``G`` becomes ``G + 1`` modulo 256, ``N``
  becomes 0, a staged member count (if any) becomes ``M``, bit 24 is set and
  one RELEASE event with the barrier ID and the old ``G`` is sent. Otherwise
  ``N`` becomes ``N + 1``.
* BAR_ARRIVE with a generation other than ``G``, or with ``M == 0``, returns
  CMP_FAIL with the barrier word and changes nothing. A late arrival for a
  generation that has wrapped back to the same value as ``G`` cannot be told
  apart and is counted, so requesters must not fall 256 generations behind.

A staging write (register BAR_STAGE) sets the staged member count of a
barrier. It is applied at once if ``N`` is zero and otherwise when the barrier
next releases. A second staging write before that replaces the staged value.

A staging write and the barrier operations in flight take effect in one
serial order. In it the barrier operations keep their ``s_req`` order and the
staging write sits at a single point. An operation answered on ``m_rsp``
before the setup phase of the write is ordered before it, and an operation
whose ``s_req`` flit arrives after the cycle in which PREADY completes the
write is ordered after it. Between the two the order is free. Each operation
sees the barrier wholly before or wholly after the write, and the write finds
``N`` zero or not according to the operations ordered before it.

After reset the barrier table is cleared (``M``, ``N``, ``G`` zero, nothing
staged) by a walk of 256 cycles that starts when ``rst_n`` rises. Until
BAR_STATUS.WALK_DONE is set, BAR_ARRIVE and BAR_QUERY are answered RETRY and
staging writes get PSLVERR. BAR_ARRIVE and BAR_QUERY are also answered
RETRY while the barrier unit holds six or more operations, because the barrier
table has one port and a counted arrival uses it twice, so sustained arrivals
run at about one every two cycles.

Barrier operations take a pool entry and are captured and replayed like any
executed operation. They take no tracker entry.

Monitors
~~~~~~~~

Each requester has one monitor. MON_ARM reads the addressed word like LOAD,
returns it and arms the requester's monitor on the word's 64-byte line, so no
update can fall between the read and the arm. Arming replaces any earlier
monitor of that requester. The monitor is armed only when MON_ARM is answered
OK. A POISONED MON_ARM leaves the requester's monitor as it was.

An armed monitor wakes when the unit writes the line for any atomic with
status OK (from any requester, including its own), or when the line leaves the
unit (snoop answer or eviction). A wake disarms the monitor and queues one
WAKE event for its requester. A requester has at most one WAKE queued, and a
re-arm does not cancel a queued WAKE. Because events can be dropped,
requesters must also poll with LOAD after a timeout of their own.

Sequence window and duplicates
------------------------------

Each requester has sequences ``base`` to ``base+7`` open, all arithmetic
modulo 256. For each open sequence the unit keeps a slot (``seq mod 8``) in
state FREE, IN_FLIGHT or DONE, and keeps the response of every DONE slot in a
256-entry response pool. After reset every ``base`` is 0 and every slot is
FREE, so a requester starts at sequence 0.

Each good ``s_req`` flit other than SYNC is handled in this order.

1. The ack is applied. Starting at ``base``, DONE slots are released (their
   pool entries are freed and ``base`` advances) until ``base`` equals the
   ack or the next slot is not DONE. An ack that stops short of its value
   (at a FREE or IN_FLIGHT slot, or past the 8 open slots) is a protocol
   error. It is counted in PROT_ERR_COUNT and sets IRQ cause PROT_ERR, and no
   response is sent for it. An ack with ``(ack - base) mod 256`` equal to 0 or
   at least 128 is stale and is ignored without error. The ack is applied for
   every opcode and whatever the outcome of step 2.
2. For ACK, nothing more is done. Otherwise the sequence is classified with
   ``d = (seq - base) mod 256``:

   * ``d >= 8``: outside the window, answered PROTOCOL_ERROR.
   * FREE slot: NEW.
   * IN_FLIGHT slot: MERGE. The flit is dropped, and the original's single
     response answers both.
   * DONE slot: REPLAY. The stored response is sent again bit for bit.

3. A NEW request that fails a decode check (see Operands, alignment and
   values) is answered PROTOCOL_ERROR. Otherwise it needs a pool entry and,
   for every opcode but BAR_ARRIVE and BAR_QUERY, a tracker entry. It is
   answered RETRY when the tracker is full, when the pool is full, or when its
   sequence is not ``base`` and 64 or fewer pool entries are free (the pool
   reserve). A tracker entry is free again for a request whose flit
   arrives in the cycle the entry's response is on ``m_rsp``, or later. The
   chain slot of a line is free again for a request whose flit arrives 68
   cycles after the last response of the line is on ``m_rsp``, or later,
   when no request of the line was admitted after that response. The
   tracker ends one empty chain per cycle and passes over an empty chain at
   most 63 times. A snoop or set-pressure hold on an empty chain does not
   keep its slot, and a hold that arrives with the last response owes a
   hold done that waits for at most four others. Both waits are inside the
   68 cycles. A chain that a miss timeout emptied keeps its slot until the
   late GRANT of its line is written, within the fills of the line work
   ``E`` (Response bound), and its slot is free again for a flit that
   arrives 68 cycles after that write, or later. The tracker has one chain
   slot per entry. A request that finds every chain slot taken is answered
   RETRY as for a full tracker, even when its line has a chain, and an
   atomic admitted just ahead of it counts as taking a chain slot even when
   it joins a chain.
   A barrier operation is also answered RETRY while the barrier
   table is being cleared after reset or its queue is nearly full (see Barrier
   operations). Otherwise it is admitted and its slot becomes IN_FLIGHT. Free
   pool entries are counted after the request's own ack and after every
   earlier NEW request on ``s_req`` has taken its entry. An entry whose stored
   response is queued for a REPLAY stays taken until the replay has read it,
   even when an ack releases its slot first, so for a few cycles after such
   an ack the count can be lower than the released slots suggest and a
   request can be answered RETRY.

RETRY and PROTOCOL_ERROR are never captured and leave the slot FREE, so a
resend after RETRY is NEW. Every executed outcome (OK, CMP_FAIL, POISONED) is
captured in the pool before its response leaves, and the slot becomes DONE.
The unit does not compare a duplicate's opcode or operands with the original.

For the requester this means:

* OK, CMP_FAIL and POISONED are final. RETRY and PROTOCOL_ERROR are not, and
  the requester must not ack past such a sequence until it has a final
  response for it (after PROTOCOL_ERROR it reuses the sequence for a
  well-formed request).
* The ack it sends is the first sequence for which it has no final response.
* A PROTOCOL_ERROR for a sequence that already has a final response (a late
  copy arriving behind ``base``) is to be ignored.
* An idle requester releases its DONE slots with an ACK.

Execution
---------

An atomic executes only while the unit holds its line Unique, exactly once per
admitted request. Poisoned or uncorrectable data is never returned as a value
and never written back without its poison bit. An operation that reads a
poisoned or uncorrectable granule (either granule for CAS128) does not write
and is answered POISONED. This includes LOAD and MON_ARM. Poison on a granule
is cleared only by the home node, with a new grant of the line.

Ordering
~~~~~~~~

* Atomics, LOAD and MON_ARM on one 64-byte line take effect in allocation
  order, which is the order in which their NEW requests arrive on ``s_req``.
  This holds across requesters and across word sizes.
* The mesh delivers the flits of one requester on ``s_req`` in the order
  they were sent. A resent copy therefore arrives before any later flit that
  acknowledges its sequence, and is replayed rather than answered
  PROTOCOL_ERROR.
* Two NEW requests for one line in consecutive cycles execute in arrival
  order, and a copy one cycle behind its original is merged.
* Operations on different lines are not ordered, even from one requester. A
  requester that needs order waits for the response.
* Barrier operations on one barrier take effect in the order their NEW
  requests arrive on ``s_req``. Different barriers are not ordered against
  each other or against atomics.
* The order of responses on ``m_rsp`` is free.
* A WAKE is sent after the write or loss that caused it, so a LOAD sent after
  the WAKE arrives sees the write. A RELEASE is sent after the last arrival
  has taken effect. The order between ``m_evt`` and ``m_rsp`` is free, and
  WAKEs for different requesters and RELEASEs of different barriers leave in
  any order.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Cycle 0 is the cycle the request flit is valid on ``s_req``.

.. list-table:: Targets
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Target
   * - Uncontended cache hit, response credit available
     - ``m_rsp`` flit valid by cycle 14
   * - 64-bit ADD to one word from 64 requesters with full windows
     - at least 0.9 OK completions per cycle, sustained after warm-up
   * - Atomics to distinct missing lines, home latency 120 cycles (every
       ACQUIRE_UNIQUE answered by its second GRANT beat and every WRITEBACK
       by its WB_ACK 120 cycles after it, the ``L`` of the Response bound)
     - at least 0.12 completions per cycle
   * - 1% of ``s_req``, ``m_rsp`` and ``m_evt`` flits dropped, 1 in 1000
       with a single-bit flip, SRAM flips injected
     - no lost or duplicated update, every single-bit error corrected,
       every double-bit error reported and contained

Throughput is measured in cycles, with the mesh returning each credit in the
cycle after the flit and the home node returning ``m_hreq`` and ``m_snprsp``
credits in the cycle after the flit.

Home-node protocol
------------------

Messages
~~~~~~~~

.. list-table:: Home-node messages
   :header-rows: 1
   :widths: 18 12 10 60

   * - Message
     - Channel
     - Flits
     - Use
   * - ACQUIRE_UNIQUE
     - ``m_hreq``
     - 1
     - Ask for the line Unique. Tag is the miss buffer. Credit flag set when
       resent after CREDIT_GRANT.
   * - WRITEBACK
     - ``m_hreq``
     - 2
     - Return a valid victim, clean or dirty, with its dirty flag and poison.
       Tag is the writeback slot, which has the index of the miss buffer
       that evicted it.
   * - GRANT
     - ``s_hgnt``
     - 2
     - The line, beat 0 then beat 1, with the acquire's tag.
   * - RETRY
     - ``s_hgnt``
     - 1
     - The acquire is refused for now. A CREDIT_GRANT with the same tag
       follows.
   * - CREDIT_GRANT
     - ``s_hgnt``
     - 1
     - The unit resends the ACQUIRE_UNIQUE with the credit flag.
   * - WB_ACK
     - ``s_hgnt``
     - 1
     - The WRITEBACK with this tag is done and its slot is free.
   * - CLEAN_INV
     - ``s_snp``
     - 1
     - Invalidate. Data is returned only if the line is dirty.
   * - INV_RET_DIRTY
     - ``s_snp``
     - 1
     - Invalidate and return the line, with its dirty flag.
   * - INV without data
     - ``m_snprsp``
     - 1
     - Snoop answer, data flag 0.
   * - INV with data
     - ``m_snprsp``
     - 2
     - Snoop answer with the line, beat 0 then beat 1, dirty flag and poison.

A line is dirty when an atomic has written it since its last grant. A GRANT
brings a clean line. The unit sends at most one ACQUIRE_UNIQUE per line at a
time and never acquires a line again before the WB_ACK of its last WRITEBACK.
For a valid victim a miss buffer is taken only when its writeback slot is
free, and the fill waits until the victim has been read out.

The unit takes GRANT beats in the order they arrive on ``s_hgnt``, and RETRY,
CREDIT_GRANT and WB_ACK in the order they arrive, but a RETRY, CREDIT_GRANT or
WB_ACK is taken in the cycle after it arrives even when GRANT beats that
arrived before it still wait for their victim's read-out.

The home node must:

* keep a precise directory and record the unit as owner when it sends GRANT
* answer every ACQUIRE_UNIQUE with one GRANT, or one RETRY and later one
  CREDIT_GRANT; an ACQUIRE_UNIQUE with the credit flag is never retried
* never retry a WRITEBACK, and answer each with one WB_ACK
* handle its request channel (``m_hreq``) in order
* discard the data of a WRITEBACK when the unit is no longer the recorded
  owner of the line, and still return WB_ACK
* withhold WB_ACK for a line until every snoop it sent for that line before
  the WRITEBACK arrived has been answered
* change the recorded owner when the snoop response arrives, and hold an
  ACQUIRE_UNIQUE for a line with a snoop outstanding until that snoop is
  answered
* snoop only lines it has recorded the unit as owning, with at most one snoop
  outstanding per line, and at most one snoop per line per GRANT
* return ``m_hreq`` and ``m_snprsp`` credits within its latency bound ``L``

Snoops
~~~~~~

A snoop is answered according to what it matches when it arrives:

.. list-table:: Snoop outcomes
   :header-rows: 1
   :widths: 30 70

   * - Snoop meets
     - Outcome
   * - nothing (miss)
     - INV without data at once, for both snoop types
   * - an outstanding acquire (miss buffer waiting or parked)
     - held until the fill completes, then handled as a hit on the line
   * - an outstanding writeback
     - answered from the writeback slot once the victim has been read out,
       with the victim's dirty flag. The WRITEBACK is still sent, and the
       home node discards its data.
   * - a resident line with an empty chain and nothing in flight
     - answered at once from the line
   * - a resident line with queued work
     - the snoop hold, below

The ports do not fix the order of a snoop and a request for one line that
arrive within a few cycles of each other, because each reaches the tag stage
after its own pipeline. The snoop answer holds the line as it stands after
some prefix of the serial order of the line's requests, and the snoop hold
bounds how much queued work that prefix can take in. A request that arrives while its line is being read out for a snoop
(or a yield) is queued behind the read-out and the line is acquired again for
it. A way that is held or read out for a snoop is never taken as a victim,
so a line answered to a snoop from the cache is never written back
afterwards. (A snoop answered from a writeback slot is the one case where the
WRITEBACK is still sent, and the home node discards its data.)

CLEAN_INV returns data only for a dirty line. INV_RET_DIRTY always returns
data when the line or its writeback slot is present. The snoop credit is
returned when the last flit of the answer has been sent. The line leaves the
unit with the answer, and armed monitors on it wake.

Snoop hold
~~~~~~~~~~

Let ``q`` be the number of operations linked in the line's chain but not yet
issued when the snoop matches. Operations already issued finish. Then exactly
``min(4, q)`` of the queued operations, the oldest first, complete. The line
is then read out and the snoop is answered with the line's data after all of
them. The way stays reserved for the line, and if the chain still holds
operations the line is acquired again. If a chain of another line in the set
(the same ``addr[11:6]``) is waiting for a way when the read-out starts, the
way is instead freed as after a yield, and the snooped chain then waits for a way like any other
chain. A snoop held on an outstanding acquire counts ``q`` at the fill, so
entries that a miss timeout answered RETRY are not counted and resends that
joined behind the fill are. The snoop data therefore always equals
the line's value after a prefix of its allocation order.

When a chain waits because every usable way of its set is pinned, the oldest
pinned chain of the set is put under the same hold rule. After its
``min(4, q)`` operations its line is written back (WRITEBACK), its way goes to
the oldest waiting chain, and it then waits for a way like any other chain. The oldest pinned chain is the one whose oldest unissued
operation is oldest, among the chains of the set that hold their line with no
hold running.

Crossing cases
~~~~~~~~~~~~~~

* Snoop against an outstanding acquire: held until the fill, because the
  precise directory means the grant is already on its way.
* Snoop against an outstanding writeback: answered from the writeback slot.
* Snoop against a resident idle line: answered at once.
* Snoop against a line with queued work: the hold.
* Snoop that misses: INV without data.
* WB_ACK against a new acquire of the line: the acquire waits for the WB_ACK.
* Late WRITEBACK after a snoop answered the line: the home node discards its
  data (unit no longer owner) and returns WB_ACK.
* Snoop in flight when the WRITEBACK arrives at the home node: the home node
  withholds WB_ACK until the snoop is answered, so the unit cannot acquire the
  line again while the snoop is still unanswered.

Response bound
~~~~~~~~~~~~~~

Every admitted request gets a final response or RETRY within ``B`` cycles of
its request flit on ``s_req``. The bound assumes:

* ``L``: every ACQUIRE_UNIQUE is answered by its second GRANT beat, or by
  RETRY, within ``L`` cycles, and every WRITEBACK by its WB_ACK within ``L``
  cycles, not counting the cycles in which the home waits for an ``s_hgnt``
  credit or for the unit's answer to a snoop (Home-node protocol)
* ``D``: a CREDIT_GRANT follows its RETRY within ``D`` cycles, and the
  credited acquire is granted within ``L``, counted in the same way
* ``Cr``: the mesh returns every ``m_rsp`` credit within ``Cr`` cycles of its
  flit, and no ``m_rsp`` flit is lost
* the home node returns every ``m_hreq`` credit in the cycle after its flit
* the home node sends at most one snoop per line per GRANT, as required
  under Home-node protocol
* ``MISS_TIMEOUT`` is zero or larger than ``L + D + R + 2G + 2P``, so no miss
  timeout fires, and there is no home-channel error

The home may return ``m_snprsp`` credits as late as the Home-node protocol
allows, and ``P`` counts that wait.

.. list-table:: Terms of the bound
   :header-rows: 1
   :widths: 12 58 30

   * - Term
     - Meaning
     - Shipped value
   * - ``N``
     - tracker entries, the longest chain a request can sit at the end of
     - 64
   * - ``H``
     - hold budget, the queued operations a held or yielding chain completes
     - 4
   * - ``K``
     - ownerships until the last entry of a full chain completes,
       ``ceil(N / H)`` when every way of the request's set is usable and
       ``N`` when a way of the set is quarantined
     - 16 or 64
   * - ``g``
     - credit shortfall of ``m_rsp``, ``max(0, Cr + 2 - RSP_CREDITS)``
     - 0 for ``Cr`` up to 6
   * - ``S``
     - send wait, the cycles within which a waiting atomic response is
       chosen for ``m_rsp``, ``9 + ceil(10 / RSP_CREDITS) * g`` (below)
     - 9 cycles
   * - ``O``
     - output wait, from the write of a response into the completion queue
       to its flit on ``m_rsp``,
       ``2N + 13 + ceil((2N + 8) / RSP_CREDITS) * g`` (below)
     - 141 cycles
   * - ``P``
     - snoop answer wait, to the last flit of a snoop answer on ``m_snprsp``
       from the cycle the cache takes its read-out, or, for a snoop answered
       from a writeback slot, from the later of its arrival and the second
       beat of the WRITEBACK,
       ``10 + Wp + ceil(8 / SNPRSP_CREDITS) * max(L + 2, SNPRSP_CREDITS)``
       with the RAM port wait ``Wp`` of 14 cycles at four ``m_hreq`` credits
       and 10 at three (below)
     - 268 cycles
   * - ``E``
     - line work of one ownership: the fills, the operations of the
       ownership and the older ones that issue ahead of them, the hold done
       and the snoop answer (below)
     - 3,941 cycles
   * - ``Q``
     - first-acquire wait, from the cycle a miss buffer is taken to its
       ACQUIRE_UNIQUE on ``m_hreq``, ``7 * NUM_MB + k(NUM_MB - 1)`` with
       ``k`` of 2 at four or more ``m_hreq`` credits and 3 at three (below)
     - 142 cycles
   * - ``R``
     - resend: the unit sends each credited ACQUIRE_UNIQUE on ``m_hreq``
       within ``R`` cycles of its CREDIT_GRANT on ``s_hgnt``
     - 16 cycles
   * - ``T``
     - read-out turn, the cycles one read-out holds the unit's read-out
       request register, from its load to the load of the next (below)
     - 47 cycles
   * - ``V``
     - read-out wait, from the cycle a read-out is asked for to the cycle
       the cache takes it, ``6 * (64 + 2T) + T`` for a writeback slot
       (victim or yield) and ``9T`` for a snoop slot
     - 995 or 423 cycles
   * - ``G``
     - grant credit wait, the cycles an answer of the home can wait for an
       ``s_hgnt`` credit, ``V + 28F + 75`` with ``V`` of a writeback slot
       and a fill beat taken within ``F`` = 34 cycles (below)
     - 2,022 cycles
   * - ``A``
     - acquire, ``Q + L + G + P`` without RETRY and
       ``Q + 2(L + G + P) + D + G + R`` with it
     - 2,552 or 7,080 cycles at ``L = 120``, ``D = 80``

The shipped values of ``S``, ``O`` and ``E`` hold for ``Cr`` up to 6, where
``g`` is 0 at the shipped ``RSP_CREDITS`` of 8. ``P``, ``E`` and ``A`` are
given at ``L = 120``.

A line is taken from its chain after every ``H`` operations at worst, by a
snoop (at most one per GRANT) or by a set-pressure yield. Each ownership then
costs the wait for a way, the acquire and the line work:

* The wait for a way is at most ``A + E + V``. Under set pressure the way
  comes from the first holder of the set that is read out for a snoop, or
  else from the oldest holder by a yield. That holder may still wait up to
  ``A`` for its own fill, because its acquire can be answered RETRY too, and
  then runs its own hold, waits up to ``V`` for its read-out and is read
  out. The chain's own WRITEBACK leaves within ``W`` of its read-out (below)
  and its WB_ACK within ``L + G + P`` after that, a free miss buffer comes
  within ``L + G + P`` (within ``D + R + L + 2G + 2P`` when every buffer is
  parked after RETRY), and these are waited for at the same time.
  ``W + L + G + P`` and ``D + R + L + 2G + 2P`` are at most ``A + E + V``.
* A holder with no operation left cannot be named by the yield, but its
  chain ends, and its way is back for the victim pick at most 71 cycles
  after its last entry is freed (Sequence window and duplicates). That
  entry is one of the operations of the holder's line work, and 71 cycles
  are far below ``A + E + V``.
* The acquire takes ``A``. The fill also waits for the read-out of the
  victim, which is asked for when the miss buffer is taken and is taken
  within ``V``, and ``V`` is less than ``G``.
* The line work takes ``E``, and the read-out that ends it waits up to
  ``V``.

A chain that yields, or frees its way after a snoop, waits for a way as soon
as its read-out is done, and the waiting chains of the set are given ways in
the order of their oldest unissued operations. For the request at the end of
that chain this costs the hold and read-out of another chain on every
ownership, which is the ``E + V`` inside the wait term.
For a request on a younger chain every ownership taken ahead of it completes
at least ``min(H, q)`` older operations, so the older work ahead of it is
finished within the same ``K`` ownerships.

An ownership of a line with a single queued operation completes only that
one, for example when every queued request of the set is on a line of its
own. With all four ways of the set usable, four such ownerships run side by
side, and we take the count to stay at ``ceil(N / H)``. Once a way of the set
is quarantined, at most three run side by side, so we count one ownership
per tracker entry. We have reasoned both counts through but not proved them.

The response of the last operation is written into the completion queue
behind at most ``N - 1`` atomic and four barrier responses. Before each of
those sends, at most one immediate response that has waited 32 cycles goes
first, and at most four replay reads of the response pool hold back its
capture. One ``m_rsp`` credit carries a flit every ``Cr + 2`` cycles, so the
response is on ``m_rsp`` within ``O`` cycles of its write, plus the 14 cycles
of the hit path::

    B = K * (2A + 2E + 2V) + O + 14

.. list-table:: Bound at the shipped sizes, ``L = 120``, ``D = 80``
   :header-rows: 1
   :widths: 46 24 30

   * - Case
     - ``B``, ``Cr`` up to 6
     - ``B``, ``Cr`` of 6 or more
   * - every way usable, no home RETRY
     - 239,771 cycles
     - 190,517 + 8,209 ``Cr`` cycles
   * - every way usable, every first acquire answered RETRY
     - 384,667 cycles
     - 335,413 + 8,209 ``Cr`` cycles
   * - a way of the set quarantined, no home RETRY
     - 958,619 cycles
     - 761,909 + 32,785 ``Cr`` cycles
   * - a way of the set quarantined, every first acquire answered RETRY
     - 1,538,203 cycles
     - 1,341,493 + 32,785 ``Cr`` cycles

The bench ``top_bound`` runs the worst stimuli we know for these four cases
at ``Cr = 1``, and its slowest request waits at most 1.5% of ``B``
(verification plan, Bench top_bound). Its deep chain gives up its way only
when another chain of the set waits at its snoop read-out, and the
set-pressure yield picks the holder with the oldest unissued operation,
which is seldom a chain that is making progress. The test therefore does not
pay the wait term on every ownership, and we know of no stimulus that does.
The bench ``top_slow_mesh`` runs the unit with ``m_rsp`` credits back as late
as 100 cycles and home credits as late as ``L`` (verification plan, Bench
top_slow_mesh).

The resend term ``R`` is a limit on the unit, counted from the cycle the
CREDIT_GRANT is on ``s_hgnt``. Its worst case has every miss buffer parked
after RETRY, the home sending the CREDIT_GRANTs back to back, and writebacks
and snoop read-outs waiting, with ``HREQ_CREDITS`` at least 3:

* A CREDIT_GRANT on ``s_hgnt`` in cycle ``c`` with nothing else to send gives
  the credited ACQUIRE_UNIQUE on ``m_hreq`` in cycle ``c + 3``.
* RETRY, CREDIT_GRANT and WB_ACK are taken in the cycle after they arrive
  (Messages), so at most one resend a cycle becomes ready to send.
* Credited acquires go out in the order of their CREDIT_GRANTs, ahead of
  every first acquire and of every writeback that has not started. Snoop
  read-outs and snoop answers do not use ``m_hreq``.
* Take a busy period to be the cycles in which a credited acquire waits. In
  its first six cycles the unit can lose cycles to the beats of the one
  writeback started before it and to credits still held by flits sent before
  it. A credit spent on an acquire is back for use three cycles later, and
  one spent on a writeback beat at most seven cycles after the writeback
  started, which is at most six cycles into the busy period. After those six
  cycles only credited acquires hold credits, at most three at a time, so one
  is sent in every cycle.

At most six cycles of a busy period are lost, and the resends become ready
no faster than one a cycle, so at most six resends wait ahead of any resend.
At the ports, a resend waits from cycle ``c + 2``, and no writeback starts
after that while it waits. A writeback from the RAM puts its two beats on
``m_hreq`` four and five cycles after it starts, and a direct writeback one
and two cycles after, so the beats of at most one writeback can reach
``m_hreq`` while a resend waits, ahead of it.
The worst case is ``3 + 6 = 9`` cycles, which the shipped ``R`` of 16 cycles
covers. The number of miss buffers does not enter it.

The writeback wait ``W`` runs from the cycle the line of a WRITEBACK is read
out of the cache to the cycle its second beat is on ``m_hreq``. The unit
starts writebacks in the order their lines were read out, and takes first
acquires and writeback starts in turn while both wait. A first acquire that
leaves while a writeback waits is followed by a writeback start before the
next first acquire, and a writeback start, direct or from the RAM, taken
while a first acquire waits is followed by that acquire before the next
writeback start. The unit takes no miss buffer and no yield while four or
more writebacks wait to start, so at most five writebacks are read out before
it and not yet started. Ahead of it go those five writebacks, one first
acquire for each writeback start, and every credited acquire that waits or
becomes ready meanwhile. At most ``NUM_MB + 6`` of those can pass it, because
only a first acquire sent in the meantime can lead to a second resend of the
same miss buffer. A writeback from the RAM holds its two credits for six
cycles each, an acquire holds its credit for three, and the two beats of a
writeback from the RAM can keep an acquire from one free credit for two
cycles. This work therefore needs at most
``6 * 12 + 6 * 3 + (NUM_MB + 6) * 3 + 6 * 2`` credit-cycles, which four
credits serve in 42 cycles at 16 miss buffers. A first acquire that a
writeback start has passed holds the next writeback start until it leaves,
and it can wait through the two beat cycles of that writeback while credits
lie unused, which adds up to two cycles for each of the six writeback
starts. With up to seven cycles for the credits held when the line is read
out, four for its write into the RAM, five for its own beats and one for each
of up to six snoop reads of the RAM, ``W`` is 76 cycles. ``W`` is derived and
not checked by a test, and ``W + L`` is at most ``A + E`` because ``W`` is at
most ``E``.

A first ACQUIRE_UNIQUE at the head of its queue waits in the unit for the
credited acquires sent meanwhile, the beats of writebacks already started, at
most one writeback start and a credit. It leaves within ``6 + k * r`` cycles
of reaching the head, where ``r`` is the number of resends sent meanwhile and
``k`` is 2 with four or more ``m_hreq`` credits and 3 with three. Each first
acquire ahead of a newly taken miss buffer adds at most 7 cycles. At most
``NUM_MB - 1`` resends are sent in that time, because a credited acquire is
not answered RETRY and a buffer taken again queues behind. The
ACQUIRE_UNIQUE is therefore on ``m_hreq`` within ``Q`` cycles of the cycle
its miss buffer was taken, and ``A`` counts it. ``Q`` holds for every
``HREQ_CREDITS`` of at least 3. At most one writeback start passing a first
acquire is checked in every bench, and the wait at the head in every bench
while the credits come back in the cycle after their flits. The figures of
the wait at the head come from bounded runs of the ``m_hreq`` sender alone at
3, 4 and 8 credits, and the sum over the queue is derived.

The home holds an ACQUIRE_UNIQUE of a line with a snoop outstanding, and the
requests behind it, until the unit has answered that snoop. The unit asks
for a line again only after the read-out of its snoop has been taken, so
that hold ends within ``P`` of the flit. The home also holds a WB_ACK until
every snoop of the line sent before the WRITEBACK arrived is answered. Such
a snoop can find the line in the writeback slot. It is then answered from
the slot's RAM, and its read waits for the RAM port behind at most three
other snoop reads and the writeback starts that the ``m_hreq`` credits
allow, which gives ``Wp``. Its answer ends within ``P`` of the later of its
arrival and the second beat of the WRITEBACK. ``A`` counts ``P`` on every
answer of the home to an acquire, in case the requests behind a WRITEBACK
wait for its WB_ACK, and the wait for a way counts it on the WB_ACK. At five
or more ``m_hreq`` credits the writeback starts are not limited by the
credits, and ``Wp`` is not derived.

The read-out wait ``V`` runs from the cycle a read-out is asked for to the
cycle the cache takes it. A writeback slot asks when its miss buffer is taken
with a valid victim, or when the hold of its yield is done, and a snoop slot
when its hold is done or its line is found idle. The unit loads one read-out
at a time into its request register, and a read-out holds the register for
at most ``T`` cycles from its load to the load of the next. Writeback slots
are served in the order they asked and snoop slots round-robin. Snoop slots
go first, except that once writeback slots have waited 64 cycles without a
load, not counting cycles in which a writeback read-out holds the register,
the next load is a writeback slot. So:

* a writeback slot waits for at most five other writeback slots, because at
  most six writebacks are taken and not started (above), and each of those
  six loads, its own included, comes within ``64 + 2T`` cycles of the one
  before or of its request. Its wait is ``V = 6 * (64 + 2T) + T``.
* a snoop slot is loaded after the read-out in the register, the three other
  snoop slots and at most one writeback slot before each of these four snoop
  turns. Its wait is ``9T``.

A read-out is presented one cycle after its load and waits up to 10 cycles
for atomics of its line issued before its hold was done (a victim has none).
The cache then takes it within 34 cycles, because a read-out held back by
bank slots gets a bank claim after at most one fill claim, and the register
loads again two cycles after the take, or once the read-out data queue has
room for a writeback slot. This gives ``T`` of 47 cycles, ``V`` of 995
cycles for a writeback slot and 423 for a snoop slot. ``T`` is derived and
not checked by a test, but the 34 cycles of the cache are checked in every
bench. The order and the counts of read-outs loaded ahead are
checked by ``a_wb_rdo_due``, ``a_wb_rdo_ahead`` and ``a_snp_rdo_ahead`` in
every bench.

The line work ``E`` runs from the cycle the second GRANT beat of the
ownership is on ``s_hgnt`` to the cycle the read-out that ends it is asked
for, and again from the cycle the cache takes that read-out to the last flit
of the snoop answer. ``V`` lies between the two, and ``T`` holds the wait of
the read-out for atomics in flight and for a bank claim. ``E`` has four
parts:

* The fills take at most ``V + 8 + 4(F + 1) + 5`` = 1,148 cycles. At most
  four beats are ahead of the last beat of the ownership, three in the grant
  queue and one in the fill register. The victims of their miss buffers are
  back within ``V + 8`` cycles (below). Each beat is presented in the cycle
  after the one ahead of it is taken and is taken within ``F``, and the chain
  can issue five cycles after its last beat is taken.
* The operations issue within ``(N - H)(21 + 2S) + H(25 + 2S)`` = 2,512
  cycles. A bank hold keeps a completion-queue entry for its held pick
  (microarchitecture note, Issue), so the oldest ready head issues within
  ``19 + S`` cycles of the first pick in which the issue limits hold it back.
  A head that waits only for room in the completion queue is not ready, and
  a pick has room again within ``S + 2`` cycles. While older heads are ready,
  one of them therefore issues within every ``21 + 2S`` cycles. At most
  ``N - H`` entries are older than the operations of the ownership, and the
  next operation of the chain is ready at most four cycles after one issues.
* The read-out is asked for within 13 cycles of the last issue. The hold
  request of the snoop reaches the tracker up to six cycles after the snoop
  arms the hold, the read-out is asked for three cycles after the later of
  the two, and the holds of the other three snoop slots and of the yield can
  end first.
* The snoop answer takes ``P``. From a read-out of the cache it is ready
  seven cycles after the take, and the four snoop slots send their answers
  round-robin, one flit per cycle while an ``m_snprsp`` credit is held, so at
  most three answers of two flits go first. A credit is back for use within
  ``L + 2`` cycles of the cycle it is spent. That gives
  ``7 + ceil(8 / SNPRSP_CREDITS) * max(L + 2, SNPRSP_CREDITS)`` = 251 cycles,
  which ``P`` covers.

This gives ``E = 1,148 + 2,512 + 13 + 268`` = 3,941 cycles. ``E`` is derived
and not checked by a test. The kept entry of the held pick is checked in
every bench (``a_hold_keeps_entry``, ``a_held_pick_has_room``), and so is the
order of the sends behind ``S`` and ``O``, counted in sends
(``a_completion_turn``, ``a_atomic_send_wait``).

The send wait ``S`` and the output wait ``O`` come from the send order of the
unit. It sends one response per cycle while it holds an ``m_rsp`` credit, and
a credit spent in cycle ``t`` is back for use in ``t + Cr + 2`` at the
latest, so the ``j``-th send from any cycle comes within
``(j - 1) + ceil(j / RSP_CREDITS) * g`` cycles. Ahead of the first atomic
response go at most four barrier responses and, before each send, at most one
immediate response that has waited 32 cycles. Timeout RETRYs, replays and
other immediate responses wait for an empty completion queue.

The home can send a CREDIT_GRANT only with an ``s_hgnt`` credit, and the
unit can hold all four of them with GRANT beats whose victims are not yet read
out. The unit takes a RETRY, CREDIT_GRANT or WB_ACK in the cycle after it
arrives, and a GRANT beat once the victim of its miss buffer is read out and
the fill register is free. Each victim is asked for before its ACQUIRE_UNIQUE
leaves, so it is read out, and its line back, within ``V + 8`` cycles of
every GRANT beat behind which it waits. After that the beats leave one fill at
a time, each within ``F`` = 34 cycles, because a fill held back by bank slots
gets a bank claim after at most one read-out claim, and no other choice,
the victim read-out chosen ahead of a fill included, takes the choice of
that claim. A message leaves within four cycles of its arrival, and a freed credit returns within three cycles. The home can have
every answer ready at once, at most 32 GRANT beats and 16 other messages. An
answer behind all of them waits for the victim, for 28 fills (four of the
beats ahead hold the credits it waits for) and for the messages, so it gets
its credit within ``G = V + 8 + 28F + 16 * 4 + 3`` cycles. A home that waits
for a credit therefore answers at most ``G`` cycles later than ``L`` and ``D``
allow, and ``A`` counts that wait on every answer of the home.

If the home node breaks ``L``, the miss timeout still answers every entry of
the line that waits when it fires RETRY ``MISS_TIMEOUT`` cycles after its
acquire, but ``B`` no longer holds. A miss buffer times out once (Miss
timeout), so a request that joins the chain after the timeout waits for the
late grant.

Miss timeout
~~~~~~~~~~~~

When a miss buffer waits for its grant longer than ``MISS_TIMEOUT`` cycles
(from the ACQUIRE_UNIQUE, or from the resend after CREDIT_GRANT), the event is
logged, IRQ cause MISS_TIMEOUT is set, and every waiting entry of the line's
chain is answered RETRY (its slot becomes FREE and its pool entry is freed).
The miss buffer, its way and the line's chain stay reserved until the late
grant arrives, and a resend joins that chain behind the same fill. A late fill
with an empty chain leaves the line resident. The count also runs while the
buffer is parked after a home RETRY. A miss buffer times out at most once
between its allocation and its grant, even when its ACQUIRE_UNIQUE is resent
after the timeout. ``MISS_TIMEOUT = 0`` disables the timeout.

The timeout fires ``MISS_TIMEOUT`` cycles after the ACQUIRE_UNIQUE (or the
resend) is on ``m_hreq``. Its RETRYs reach ``m_rsp`` from 7 cycles after
that, at most one every second cycle. Completions, other timeouts and
``m_rsp`` credits can delay them further. A write of MISS_TIMEOUT applies at
once to a buffer already waiting, counted from its ACQUIRE_UNIQUE (or
resend), so a buffer that has waited longer than the new value times out at
once.

Home-channel errors
~~~~~~~~~~~~~~~~~~~

Every error below is logged in HOME_ERR_LOG (first one kept), sets IRQ cause
HOME_ERR, and returns the flit's credit. The first one is taken in the order
the unit takes the flits (Messages), so a RETRY, CREDIT_GRANT or WB_ACK can be
logged ahead of a GRANT beat that arrived before it. When a GRANT beat and one
of the other messages are dropped in the same cycle, the GRANT beat is logged.

A miss buffer waits for a grant from the cycle its first ACQUIRE_UNIQUE is
sent until a GRANT beat 0 or a RETRY for it is taken. A miss buffer that is
allocated but has not sent its acquire, or that is parked or resending, does
not wait for a grant. Home-channel errors are fatal to the
lines involved, and a reset is the way to recover.

.. list-table:: Home-channel errors
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - parity error in slice 0 (type, tag, beat) of any ``s_hgnt`` flit
     - flit dropped
   * - parity error only in the data slices of a GRANT beat
     - beat stored with all four granules poisoned
   * - parity error in RETRY, CREDIT_GRANT or WB_ACK
     - flit dropped
   * - GRANT beat for a miss buffer not waiting for a grant, beat 1 not
       after beat 0, or beat 0 twice
     - flit dropped (unexpected)
   * - RETRY for a miss buffer not waiting for a grant, including one whose
       credited ACQUIRE_UNIQUE was sent
     - flit dropped (unexpected)
   * - CREDIT_GRANT for a miss buffer not parked after RETRY
     - flit dropped (unexpected)
   * - RETRY or CREDIT_GRANT that arrives while a GRANT beat for the same
       miss buffer, which arrived before it, has not been taken
     - flit dropped (unexpected)
   * - WB_ACK for a writeback slot with no WRITEBACK sent
     - flit dropped (unexpected)
   * - parity error on ``s_snp``
     - snoop dropped, not answered

Errors and containment
----------------------

SRAM words carry SECDED. Every read that finds a correctable error counts
once in CORR_COUNT, and every read that finds an uncorrectable one counts
once in UNCORR_COUNT. A flipped word that is read twice before it is
rewritten therefore counts twice. Both kinds are logged in ERR_LOG.

.. list-table:: Error outcomes
   :header-rows: 1
   :widths: 30 30 40

   * - Event
     - Logged, counted, IRQ cause
     - Outcome
   * - single-bit error in any SRAM
     - ERR_LOG, CORR_COUNT, CORR
     - corrected and written back where the pipeline rewrites the word,
       normal response
   * - double-bit error in a cache granule
     - ERR_LOG, UNCORR_COUNT, UNCORR
     - granule poisoned, POISONED for operations on it, line quarantined when
       its chain drains unless it holds the last usable way of its set
   * - double-bit error in the tracker operand RAM
     - ERR_LOG, UNCORR_COUNT, UNCORR
     - operation not executed, POISONED
   * - double-bit error in one response pool copy on replay
     - ERR_LOG, UNCORR_COUNT, UNCORR
     - replay answered from the other copy
   * - double-bit error in both pool copies on replay
     - ERR_LOG, UNCORR_COUNT, UNCORR
     - replay answered POISONED
   * - double-bit error in a writeback slot beat
     - ERR_LOG, UNCORR_COUNT, UNCORR
     - all four granules of that beat sent poisoned
   * - double-bit error in a barrier row
     - ERR_LOG, UNCORR_COUNT, UNCORR
     - the barrier operation is answered POISONED. A BAR_STAGE write to that
       barrier rewrites the row with the staged count, ``N`` and ``G`` zero.
   * - poisoned GRANT beat (poison bits set)
     - none
     - poison stored per granule, POISONED for operations on it
   * - atomic on a poisoned granule
     - none
     - no write, POISONED
   * - writeback or snoop data of a poisoned or uncorrectable granule
     - as above
     - poison bit set for that granule
   * - ``s_req`` parity error or overfill
     - REQ_PAR_DROPS, REQ_PARITY
     - flit dropped, no credit returned (the next SYNC recovers it), no response
   * - bad opcode, size, alignment or window
     - PROT_ERR_COUNT, PROT_ERR
     - PROTOCOL_ERROR
   * - ack past a FREE or IN_FLIGHT slot
     - PROT_ERR_COUNT, PROT_ERR
     - ack applied below that slot, no response
   * - home-channel parity error or unexpected message
     - HOME_ERR_LOG, HOME_ERR
     - see Home-channel errors
   * - miss timeout
     - MISS_TIMEOUT
     - waiting entries RETRY

A failed CAS or CAS128 and every error case leave memory unchanged. The
response pool is kept in two copies in separate RAMs, written together.

SECDED code
~~~~~~~~~~~

Every SRAM row holds a data word of ``k`` bits and ``r`` check bits above
it: row bit ``i`` is data bit ``i`` for ``i < k``, and row bit ``k + j`` is
check bit ``j``.

.. list-table:: SRAM rows
   :header-rows: 1

   * - RAM
     - RAM field
     - ``k``
     - ``r``
     - Data word
   * - cache data
     - 0
     - 65
     - 8
     - granule in bits 63:0, poison bit in bit 64
   * - tracker operands
     - 1
     - 256
     - 10
     - operand
   * - pool copy 0 and copy 1
     - 2, 3
     - 131
     - 9
     - captured response
   * - writeback slots
     - 4
     - 260
     - 10
     - one beat and its four poison bits
   * - barrier table
     - 5
     - 33
     - 7
     - barrier row

The code is an extended Hamming code with ``h = r - 1`` Hamming check bits.
Data bit ``i`` sits at Hamming position ``p(i)``, the ``i``-th integer from 3
upwards that is not a power of two, counted from 0 (3, 5, 6, 7, 9, 10 and so
on). The highest position is ``p(k - 1) = k + h``. Check bit ``j``, for
``j < h``, is the XOR of the data bits whose position has bit ``j`` set.
Check bit ``h`` gives the whole row, data and check bits, even parity, so a
row of zeros is a valid word.

On a read the unit recomputes the Hamming check bits. The syndrome ``s`` is
the XOR of the ``h`` stored and recomputed Hamming check bits, and ``P`` is
the XOR of every bit of the row as read. The SYNDROME field of ERR_LOG is
``P * 2^h + s``.

.. list-table:: Syndrome decoding
   :header-rows: 1

   * - ``P``
     - ``s``
     - Meaning
     - SYNDROME
   * - 0
     - 0
     - no error
     - not logged
   * - 1
     - 0
     - check bit ``h`` flipped, corrected
     - ``2^h``
   * - 1
     - ``2^j``
     - check bit ``j`` flipped, corrected
     - ``2^h + 2^j``
   * - 1
     - ``p(i)``
     - data bit ``i`` flipped, corrected
     - ``2^h + p(i)``
   * - 1
     - above ``k + h``
     - three or more flips, uncorrectable
     - ``2^h + s``
   * - 0
     - not 0
     - two flips, uncorrectable
     - ``s``, which is ``p(a) XOR p(b)`` for data bits ``a`` and ``b``

For example, a flip of bit 0 of a cache data granule gives SYNDROME 0x83, and
a flip of its poison bit (row bit 64) gives 0xC8. Three or more flips can
look like one and are then miscorrected.

Quarantine
~~~~~~~~~~

A cache way whose data read finds an uncorrectable error is marked, and a
quarantine scan takes it out of use. The scan visits one way per cycle, all
256 in turn, and runs all the time. At a marked way that still holds its line
with an empty chain and no scrub read, it quarantines the way.
QUARANTINE_COUNT counts the quarantined ways. The last usable way of a set is
never quarantined and keeps its line with the poisoned granules.

A quarantined way is never used for a new line until reset. Its line is
written back when the scan next comes to the way, one round later at the
earliest, and finds the line's chain empty and no scrub read on it. If the
chain holds work at that visit, the scan tries again on its next round. The
scan waits at a way whose write-back cannot start at once, so a round can
take longer than 256 cycles. The write-back is a WRITEBACK of the line with
its dirty flag and poison bits, for a clean line as well, and the way then
stays empty. Until then requests hit the line as usual (POISONED on a
poisoned granule). A request that arrives once the write-back has started
follows the hold rule of a set-pressure yield (Snoop hold) and then waits for
another way of the set. A line that a snoop takes first leaves with the snoop
answer. If requests wait for it, it is acquired again into the same way, as
after any snoop, and written back at a later visit of the scan.

Scrub
~~~~~

While CTRL.SCRUB_EN is set and SCRUB_INTERVAL is not zero, the scrub reads
one resident line every SCRUB_INTERVAL cycles. It reads only a line whose
chain is empty and that has nothing in flight, and the line stays pinned
while it is read. An error found by the scrub is counted, logged and
contained like one found by any other read. A single-bit error is written
back corrected, and a double-bit error leaves the granule poisoned. The scrub
sends nothing on the ports and changes no data.

Reset
-----

From the first clock edge at which ``rst_n`` is low until reset ends, every
valid output and every credit output is low, PREADY is low and ``irq`` is
low. No input is accepted while ``rst_n`` is low. The link partners
(mesh and home node) are reset with the unit, so no flit is in flight across
a reset. A reset discards every line held, dirty lines included, every open
window and every pooled response.

After reset every credit counter holds its initial value, every window is at
sequence 0 with all slots FREE, every register holds its reset value, and
every monitor is disarmed. A request in the first cycle after reset is
accepted and handled normally, except that barrier operations get RETRY until
the clearing walk ends (256 cycles). An APB transfer may start in the first
cycle after reset.

Registers
---------

The registers are 32 bits at word offsets on APB4 with a 12-bit PADDR.
``PADDR[1:0]`` is ignored. Every transfer has one wait state: PREADY is low in
the first cycle of the access phase and high in the second. PSTRB is ignored,
so every write updates the whole register, and PPROT is ignored. An unmapped
address gets PSLVERR (reads return zero, writes have no effect). Writes to
read-only fields are ignored without error. Registers of an option not built
read zero.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 18 22 10 12 30

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - [31:0] ID
     - RO
     - 0x52464101
     - Block identifier
   * - 0x004
     - BUILD
     - [0] FP, [1] CAS128, [2] SYNC
     - RO
     - from parameters
     - Options built
   * - 0x008
     - CTRL
     - [0] SCRUB_EN
     - RW
     - 0
     - Background scrub enable
   * - 0x00C
     - SCRUB_INTERVAL
     - [15:0] CYCLES
     - RW
     - 0x0400
     - Cycles between scrub line reads, 0 stops scrub
   * - 0x010
     - IRQ_STATUS
     - [5:0] causes
     - W1C
     - 0
     - Pending causes, set whatever IRQ_ENABLE holds
   * - 0x014
     - IRQ_ENABLE
     - [5:0] causes
     - RW
     - 0x0E
     - ``irq`` is high while a cause is set in both IRQ_STATUS and
       IRQ_ENABLE
   * - 0x018
     - MISS_TIMEOUT
     - [23:0] CYCLES
     - RW
     - 0x004000
     - Miss timeout, 0 disables
   * - 0x01C
     - SYNC_IDLE
     - [15:0] CYCLES
     - RW
     - 0x0040
     - Idle cycles before a credit SYNC, 0 disables
   * - 0x020
     - CORR_COUNT
     - [31:0]
     - RO, write clears
     - 0
     - Corrected SRAM errors
   * - 0x024
     - UNCORR_COUNT
     - [31:0]
     - RO, write clears
     - 0
     - Uncorrectable SRAM errors
   * - 0x028
     - REQ_PAR_DROPS
     - [31:0]
     - RO, write clears
     - 0
     - ``s_req`` flits dropped for parity (SYNC included) or overfill
   * - 0x02C
     - PROT_ERR_COUNT
     - [31:0]
     - RO, write clears
     - 0
     - PROTOCOL_ERROR responses and bad acks
   * - 0x030
     - RETRY_COUNT
     - [31:0]
     - RO, write clears
     - 0
     - RETRY responses sent
   * - 0x034
     - COMPLETION_COUNT
     - [31:0]
     - RO, write clears
     - 0
     - Executed outcomes captured (OK, CMP_FAIL, POISONED), replays not
       counted
   * - 0x040
     - ERR_LOG
     - [0] VALID, [1] UNCORR, [6:4] RAM, [25:16] SYNDROME
     - VALID W1C, rest RO
     - 0
     - First SRAM error since VALID was cleared
   * - 0x044
     - ERR_LOG_ROW
     - [11:0] ROW
     - RO
     - 0
     - Row of the logged error
   * - 0x048
     - HOME_ERR_LOG
     - [0] VALID, [1] CHANNEL, [2] KIND, [5:4] TYPE, [6] BEAT, [15:8] ID
     - VALID W1C, rest RO
     - 0
     - First home-channel error since VALID was cleared
   * - 0x04C
     - QUARANTINE_COUNT
     - [8:0] WAYS
     - RO
     - 0
     - Ways quarantined
   * - 0x050
     - BAR_STAGE
     - [7:0] BARRIER, [15:8] MEMBERS
     - WO, reads 0
     - 0
     - Stage a member count (sync option)
   * - 0x054
     - BAR_STATUS
     - [0] WALK_DONE, [1] STAGE_BUSY
     - RO
     - 0
     - Barrier table state (sync option)

Counters are 32 bits and saturate at 0xFFFFFFFF. A write of any value clears a
counter. An event in the cycle of the clearing write is lost. A request that
carries both a bad ack and a PROTOCOL_ERROR counts twice.

IRQ causes, one bit each in IRQ_STATUS and IRQ_ENABLE:

.. list-table:: IRQ causes
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 0
     - CORR
     - a corrected SRAM error
   * - 1
     - UNCORR
     - an uncorrectable SRAM error
   * - 2
     - HOME_ERR
     - a home-channel parity error or unexpected message
   * - 3
     - MISS_TIMEOUT
     - a miss timeout
   * - 4
     - PROT_ERR
     - a PROTOCOL_ERROR response or a bad ack
   * - 5
     - REQ_PARITY
     - an ``s_req`` parity or overfill drop

A cause that is set in the same cycle as a W1C write to its IRQ_STATUS bit
stays set, so no event is lost to a clear. A write of IRQ_STATUS or
IRQ_ENABLE changes the register at the end of the cycle in which PREADY
completes it. ``irq`` follows IRQ_STATUS in the same cycle and IRQ_ENABLE
one cycle later.

ERR_LOG holds the first SRAM error after VALID was cleared, except that an
uncorrectable error replaces a logged correctable one. The RAM field is 0 for
cache data, 1 for tracker operands, 2 for pool copy 0, 3 for pool copy 1, 4
for writeback slots and 5 for the barrier table. ROW is the row within that
RAM. For cache data it is ``{bank[2:0], set[5:0], way[1:0]}`` (11 bits, set
is ``addr[11:6]`` and bank is ``addr[5:3]``), for writeback slots
``{slot[3:0], beat}`` and for the barrier table the barrier ID. For tracker operands and the pool copies it is the entry, which is not
seen at the ports. SYNDROME is formed as in SECDED code and zero-extended.
When several errors are found in one cycle, the log takes an uncorrectable
one before a correctable one, then the lowest RAM field, and within cache
data the lowest bank.

A W1C write of VALID takes effect at the end of the cycle in which PREADY
completes the write. An SRAM error found in that cycle is logged as the first
error after the clear, so VALID stays set and the other fields describe that
error. An error found in an earlier cycle while VALID is set is not logged,
as before any clear. Clearing VALID leaves the other fields as they were.
HOME_ERR_LOG follows the same rule for home-channel errors. Writing 0 to
VALID changes nothing.

HOME_ERR_LOG holds the first home-channel error after VALID was cleared.
CHANNEL is 0 for ``s_hgnt`` and 1 for ``s_snp``. KIND is 0 for a parity error
and 1 for an unexpected message. TYPE, BEAT and ID are copied from the flit as
received (ID is the 4-bit tag zero-extended for ``s_hgnt``, the snoop ID for
``s_snp``). For an ``s_snp`` parity error TYPE is the snoop type
zero-extended and BEAT is 0.

BAR_STAGE takes effect in rfa_sync when the staged count is written to the
barrier table. STAGE_BUSY is set from the cycle after PREADY completes the
write until then. This has no fixed limit, because the write waits for room
in the queue of RELEASE events, which drains only as they leave on
``m_evt``, so software reads BAR_STATUS before each BAR_STAGE write. A
BAR_STAGE write while STAGE_BUSY is set, including during the clearing walk,
gets PSLVERR and is dropped.
