Lamprey-AMO interface specification
===================================

Lamprey-AMO executes atomics, floating-point reductions and plain line
accesses for eight hosts in front of one pooled memory. A host sends a request
on its port. The request is steered by PA[6] to one of two slices, checked
against the extent table, ordered with the other accesses to its 64-byte line
by the slice's lock table, executed on the slice's atomic cache and answered
on the same host port. Each slice reaches memory through an AXI4 manager.
Software sees an APB4 register block, and the testbench sees a commit trace of
the data-pipeline slots of each slice. With LAM_BI, hosts may also keep
read-only copies of lines. The engine records them in a snoop filter and
invalidates them over a BI channel per host before a line changes (see
Back-invalidation). With LAM_PAIR, a host can apply one operation to both
lines of a 128-byte block at once (see Two-line operations).

This note states what is visible at those ports, enough to build the
testbench and the reference model without the RTL. Where two requests can
meet on one line or resource, we give the outcome, or say that the order is
free.

Ports, clock and reset
----------------------

The types are those of ``lam_pkg``. Arrays of structs are packed, index 0 at
the least significant end (``host_req[3]`` is host 3's request).

.. list-table::
   :header-rows: 1
   :widths: 22 6 26 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously
   * - ``host_req_valid``
     - in
     - [7:0]
     - Request valid, one bit per host
   * - ``host_req_ready``
     - out
     - [7:0]
     - Request accepted when valid and ready are both high
   * - ``host_req``
     - in
     - lam_host_req_t [7:0]
     - Request payload (646 bits each)
   * - ``host_rsp_valid``
     - out
     - [7:0]
     - Response valid
   * - ``host_rsp_ready``
     - in
     - [7:0]
     - Host takes the response
   * - ``host_rsp``
     - out
     - lam_host_rsp_t [7:0]
     - Response payload (534 bits each)
   * - ``bi_valid``
     - out
     - [7:0]
     - Back-invalidation (BI) valid, one bit per host
   * - ``bi_ready``
     - in
     - [7:0]
     - Host takes the BI
   * - ``bi``
     - out
     - lam_bi_t [7:0]
     - BI payload (45 bits each)
   * - ``bi_ack_valid``
     - in
     - [7:0]
     - BI_ACK valid
   * - ``bi_ack_ready``
     - out
     - [7:0]
     - High outside reset with LAM_BI, low without it
   * - ``bi_ack``
     - in
     - lam_bi_ack_t [7:0]
     - BI_ACK payload (10 bits each)
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``, ``axi_r*``
     - 
     - [1:0] and lam_axi_* [1:0]
     - AXI4 manager of slice 0 (index 0) and slice 1 (index 1), valid/ready
       per channel, payloads ``lam_axi_ax_t``, ``lam_axi_w_t``,
       ``lam_axi_b_t``, ``lam_axi_r_t`` (see AXI4 manager)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - [15:0]
     - Byte address
   * - ``apb_pwdata``
     - in
     - [31:0]
     - Write data
   * - ``apb_pstrb``, ``apb_pprot``
     - in
     - [3:0], [2:0]
     - Ignored. A write writes the whole register
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - 1, [31:0], 1
     - APB4 completion
   * - ``trace_valid``
     - out
     - [1:0]
     - One record of slice s in this cycle
   * - ``trace``
     - out
     - lam_trace_t [1:0]
     - Commit-trace record (91 bits each)
   * - ``irq``
     - out
     - 1
     - Level, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

The valid/ready channels follow the AXI rules: a transfer happens in a cycle
with valid and ready high, valid never waits for ready, and a payload is held
stable while valid is high and ready low. The one exception is a host's BI
channel at the host's mark (see Unresponsive hosts). The trace has no ready.

There is one clock and one reset. ``rst_n`` is asserted asynchronously and
released through a synchronizer inside the block. While it is asserted all
valid outputs, ``host_req_ready``, ``apb_pready``, ``axi_rready``,
``axi_bready``, ``bi_ack_ready`` and ``irq`` are low, so no BI or BI_ACK is
transferred in reset. After release the extent table is cleared
(every host denied, atomics disabled), which takes one cycle per RAM word. No
host request and no APB access is accepted until the clear is done:
``host_req_ready`` rises, and an APB access in progress completes, between
2,048 and 2,064 cycles after ``rst_n`` is released, counted from the first
rising edge of ``clk`` with ``rst_n`` high. An access presented in the first
cycle after that is accepted normally.

A reset in mid-traffic drops the requests in flight without a response and
the outstanding AXI transactions without waiting for them. The host link logic
and the memory must be reset together with the engine, as AXI requires of
both ends. Registers return to the reset values in the register map. The
cached lines, with their accumulators and sticky flags, are lost, and a slot
in the pipeline at the reset emits no trace record. What memory holds after
the reset is up to the memory. If it keeps its contents, a line with a write
outstanding at the reset may hold its old or its new data and poison.
A reset also drops the two-line operations in flight and a first half that
waits for its second (see Two-line operations).

Reset also empties the snoop filter and clears BI_UNRESP, and the BIs in
flight are dropped. Hosts are reset with the engine and must drop every copy
they hold and every BI they have taken and not answered. With LAM_BI,
``bi_ack_ready`` rises together with ``axi_rready`` and ``axi_bready``, at the
third clock edge after ``rst_n`` is released, and stays high until the next
reset. A BI_ACK presented in the first cycle after the release is therefore not
transferred, and it waits under the channel rules. Once it is transferred it
names no BI sent since the reset, so it is a stray (see BI identifiers). No BI
is presented before the extent table clear is done, because only a granted
READ_S records a holder.

Terms
-----

A few terms name what happens inside a slice. The table ties each to what
the ports show.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Meaning
   * - Intake, taken in
     - A request is taken in when its slice's arbiter hands it to the slice.
       It then holds a request-buffer entry and gets the slice's next
       sequence number (``seq`` in the trace), so intake order is ``seq``
       order. Each slice takes in its own half of a FLUSH. A request that
       has been accepted but not taken in waits in its port (see Flow
       control) or in the register that holds the arbiter's grant
   * - Intake error
     - ``ST_DECODE_ERR``, ``ST_REQUEST_ERR`` or ``ST_ACCESS_ERR``, found at
       intake
   * - Slot
     - One pass through the slice's data pipeline. A slice issues at most one
       slot per cycle, and each slot emits one trace record nine cycles after
       it issues, so the trace shows the slots in issue order. A request's
       own slot emits its ``TR_OP`` record. Folds, writebacks, poison
       rewrites, probes and FLUSH completions have slots of their own. The
       eviction or walk writeback of an Accumulating line folds and writes
       it in one slot, the fold-and-writeback slot
   * - Trace records
     - ``TR_OP``, ``TR_FOLD``, ``TR_WRITEBACK``, ``TR_FLUSH``,
       ``TR_POISON_WB`` and ``TR_PROBE``, see Commit trace
   * - Lock entry, owner, waiter
     - A line with requests taken in and not finished has a lock entry in its
       slice. The first request taken in for a line without an entry becomes
       its owner, and later ones become waiters in intake order. Intake-error
       requests and FLUSH take no lock entry
   * - Lock grant
     - The owner passes the lock to the next waiter when its own slot issues.
       A WRITE miss passes it at its write response, and a READ miss
       answered with an error at the poison rewrite's last write response
       (the reissue's, if the first attempt fails). A WRITE or fetching
       half of a pair passes it at its final slot, never at its probe. The
       entry is freed when the lock is passed with no waiter. Lock-grant
       order is intake order
   * - Locked line
     - A cached line that has a lock entry
   * - Line states
     - Invalid, Filling, Clean, Dirty, Accumulating, Folding and Evicting,
       defined under Cache replacement
   * - Walk
     - A FLUSH's pass over its slice's cache tags, see Flush
   * - Sticky flags
     - The five FP flags kept with each cached line, see Sticky flags
   * - Changing operation
     - WRITE, the fetching ops (FETCH_ADD, FETCH_FADD, SWAP, FETCH_MIN,
       FETCH_MAX, CAS) and the posted ops (ADD_P, MIN_P, MAX_P, FADD_P), by
       opcode alone. A failed CAS, an all-zero mask and a half of a pair
       that is not applied still count. READ, READ_S, EVICT, FLUSH and
       intake-error requests never change a line
   * - Copy, holder
     - A host keeps a copy of a line from a READ_S response with the grant
       bit set. The host is then a holder of the line until it drops the copy
   * - BI, BI_ACK
     - A back-invalidation from the engine to a host, which tells the host to
       drop its copy of one line, and the host's answer, see Back-invalidation
   * - Snoop filter
     - The per-slice record of holders, in sets of 8 ways. A way is pinned
       while its line has a lock entry, and Recalling while a recall of its
       line is in progress
   * - Recall
     - BIs for a line that no operation changes: the line leaves the filter
       to make room for another, or an extent update removes hosts
   * - Marked host
     - A host whose bit is set in BI_UNRESP after a BI timed out
   * - Pair, half
     - A two-line operation and one of its two request messages, one for each
       line of an aligned 128-byte block (see Two-line operations)
   * - Vote, decision, probe
     - Each WRITE or fetching half of a pair votes in a probe slot whether
       its line lets the pair take effect. READ halves do not vote. The pair
       is decided applied once both halves vote yes, and not applied once
       either votes no. A half's final slot is the slot that answers it
   * - Build options
     - LAM_COMBINE, LAM_HALF, LAM_ECC, LAM_CAS128, LAM_BI and LAM_PAIR, see
       Build options
   * - Idle
     - No request accepted at a host port and not yet answered there, no BI
       presented or waiting to be presented, no BI pending its BI_ACK or
       timeout, no AXI
       transaction outstanding and no APB access in progress

Host requests and responses
---------------------------

Packing follows SystemVerilog packed struct order, the first field most
significant.

.. list-table:: lam_host_req_t (646 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``pair``
     - [645]
     - Half of a pair, the first if PA[6] is 0 (see Two-line operations)
   * - ``op``
     - [644:641]
     - Opcode, ``lam_op_e``
   * - ``etype``
     - [640:637]
     - Element type, ``lam_etype_e``
   * - ``addr``
     - [636:585]
     - Device physical address PA[51:0]
   * - ``tag``
     - [584:577]
     - Host's tag, returned in the response
   * - ``poison``
     - [576]
     - Write data is poisoned (WRITE only)
   * - ``mask``
     - [575:512]
     - Byte mask, bit i for byte i of the line
   * - ``data``
     - [511:0]
     - Line data, byte i in data[8i+7:8i]

.. list-table:: lam_host_rsp_t (534 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``pair``
     - [533]
     - The request had ``pair`` set
   * - ``half``
     - [532]
     - With ``pair`` set, PA[6] of the request. 0 otherwise
   * - ``applied``
     - [531]
     - The pair took effect on both lines. 0 for a single request
   * - ``tag``
     - [530:523]
     - Tag of the request
   * - ``status``
     - [522:520]
     - ``lam_status_e``
   * - ``poison``
     - [519]
     - The value read or operated on was poisoned
   * - ``match``
     - [518]
     - CAS compare succeeded
   * - ``grant``
     - [517]
     - READ_S only: the host may keep the line (see The grant bit)
   * - ``flags``
     - [516:512]
     - nv [516], dz [515], of [514], uf [513], nx [512]
   * - ``data``
     - [511:0]
     - Returned data, byte i in data[8i+7:8i]

Elements are little-endian. An element of n bytes at byte offset o occupies
data[8(o+n)-1:8o]. The line address is PA[40:6], the slice is PA[6] and the
extent is PA[40:28].

.. list-table:: Status codes
   :header-rows: 1
   :widths: 22 8 70

   * - Status
     - Code
     - Meaning
   * - ``ST_OK``
     - 0
     - Done. The poison bit may still be set
   * - ``ST_DECODE_ERR``
     - 1
     - PA[51:41] not zero
   * - ``ST_ACCESS_ERR``
     - 2
     - Host not in the extent's mask, or an atomic or posted op to an extent
       with atomics disabled. READ_S and EVICT are checked like READ
   * - ``ST_REQUEST_ERR``
     - 3
     - Opcode or type not legal or not in this build (READ_S and EVICT
       without LAM_BI), misaligned element, partly masked element, poison set
       on an op other than WRITE, READ, READ_S, EVICT or FLUSH. Also a
       message that fails the pair checks of its port
   * - ``ST_MEM_ERR``
     - 4
     - The request's own memory access got SLVERR or DECERR
   * - ``ST_RETRY``
     - 5
     - Half of a pair that was not applied because one of its halves met a
       full cache set. The host may send the pair again
   * - ``ST_NOT_APPLIED``
     - 6
     - Half of a pair that was not applied because of the other half

The checks are made at intake, after the port's pair checks, in the order
decode, request, access, and the first failing one gives the status. These
three are the intake errors. A request with an intake error takes no lock,
has no effect on the cache, memory, sticky flags or snoop filter, and its
response has data, poison, match, grant and flags zero.
``ST_MEM_ERR`` is not an intake error. A request answered with it was ordered
and executed like any other, and its response is given under Poison and
errors. ``ST_RETRY`` and ``ST_NOT_APPLIED`` are returned only to halves of a
pair, and code 7 is never returned.

A host may have many requests outstanding, each with a tag. A tag is
outstanding from the cycle its request leaves the port's ingress register
(see Flow control) until its response is transferred, or for a pair until
both responses are transferred. A request whose tag is
outstanding is not rejected. It is accepted and held in the ingress register,
so ``host_req_ready`` stays low and the host's later requests wait, until the
cycle after the earlier response has been transferred. Responses are matched
by tag. The hit path takes 15 cycles: a request accepted in cycle 0
to a cached line with no other traffic has its response valid in cycle 15.
This holds for READ_S and EVICT too, and for a changing operation whose line
has no holder that is not marked, because the filter lookup and the holder
check add no cycle. The responses of pairs are timed under Two-line
operations.

Operations
----------

.. list-table:: Opcodes
   :header-rows: 1
   :widths: 18 6 20 56

   * - Opcode
     - Code
     - Legal etype
     - Effect
   * - ``OP_READ``
     - 0
     - ignored
     - Returns the line
   * - ``OP_WRITE``
     - 1
     - ignored
     - Writes the bytes selected by the mask
   * - ``OP_FETCH_ADD``
     - 2
     - S32 U32 S64 U64
     - old + operand, modulo 2^n
   * - ``OP_FETCH_FADD``
     - 3
     - F32 F64
     - old + operand, rounded in the element's format
   * - ``OP_SWAP``
     - 4
     - S32 U32 F32 S64 U64 F64
     - Stores the operand
   * - ``OP_FETCH_MIN``
     - 5
     - S32 S64 U32 U64 F32 F64
     - Stores the smaller of old and operand
   * - ``OP_FETCH_MAX``
     - 6
     - S32 S64 U32 U64 F32 F64
     - Stores the larger of old and operand
   * - ``OP_CAS``
     - 7
     - S32 U32 F32 S64 U64 F64, B128 with LAM_CAS128
     - Stores the new value if old equals the compare value
   * - ``OP_ADD_P``
     - 8
     - S8 S16 S32 S64 U8 U16 U32 U64
     - Posted SIMD add, modulo 2^n
   * - ``OP_MIN_P``
     - 9
     - S8 S16 S32 S64 U8 U16 U32 U64
     - Posted SIMD minimum, signed or unsigned by type
   * - ``OP_MAX_P``
     - 10
     - S8 S16 S32 S64 U8 U16 U32 U64
     - Posted SIMD maximum
   * - ``OP_FADD_P``
     - 11
     - F64 F32, BF16 F16 with LAM_HALF
     - Posted FP add
   * - ``OP_FLUSH``
     - 12
     - ignored
     - Reduction barrier and writeback of a range
   * - ``OP_READ_S``
     - 13
     - ignored, with LAM_BI
     - Returns the line, which the host may keep if the grant bit is set
   * - ``OP_EVICT``
     - 14
     - ignored, with LAM_BI
     - Tells the engine that the host has dropped its copy

Opcode 15 and the combinations not listed get ``ST_REQUEST_ERR``. So do
READ_S and EVICT without LAM_BI, CAS.B128 without LAM_CAS128 and FADD_P.BF16 or
FADD_P.F16 without LAM_HALF.
Add, swap and CAS ignore signedness. SWAP and CAS on F32 and F64 work on bits
and raise no flags.

.. list-table:: Element types
   :header-rows: 1
   :widths: 20 10 10 60

   * - Type
     - Code
     - Bytes
     - Format
   * - ``ET_S8``, ``ET_S16``, ``ET_S32``, ``ET_S64``
     - 0 to 3
     - 1 to 8
     - Signed integer
   * - ``ET_U8``, ``ET_U16``, ``ET_U32``, ``ET_U64``
     - 4 to 7
     - 1 to 8
     - Unsigned integer
   * - ``ET_F16``
     - 8
     - 2
     - IEEE binary16
   * - ``ET_BF16``
     - 9
     - 2
     - bfloat16
   * - ``ET_F32``
     - 10
     - 4
     - IEEE binary32
   * - ``ET_F64``
     - 11
     - 8
     - IEEE binary64
   * - ``ET_B128``
     - 12
     - 16
     - 128 bits, CAS only

Operand placement
~~~~~~~~~~~~~~~~~

READ, READ_S, EVICT, WRITE and the posted ops address a whole line, and
addr[5:0] is ignored. READ, READ_S and EVICT also ignore etype, mask and data.

- READ and READ_S return the 64 bytes of the line.
- EVICT reads and writes nothing. It has no AXI transaction, makes no fold,
  leaves the line's cache state and sticky flags unchanged, and its record
  has miss 0.
- WRITE stores data byte i where mask bit i is set. An all-zero mask is legal
  and changes no data.
- A posted op applies to the elements whose bytes are all set in the mask,
  with the operand at the element's bytes of ``data``. An element whose
  bytes are only partly set is a request error. An all-zero mask is a legal
  no-op that completes.

Fetching ops (FETCH_ADD, FETCH_FADD, SWAP, FETCH_MIN, FETCH_MAX, CAS) act on
one element at offset addr[5:0], which must be a multiple of the element size
(else request error). The mask is ignored. The operand is at the element's
bytes of ``data``. CAS takes the compare value there and the new value at the
same bytes of the other half of the line (byte offset XOR 32). CAS.B128
compares and stores 16 bytes.

.. list-table:: Results
   :header-rows: 1
   :widths: 20 34 12 34

   * - Op
     - data
     - match
     - flags
   * - READ, READ_S
     - The line
     - 0
     - Line's sticky flags, which are cleared
   * - EVICT
     - 0
     - 0
     - 0, sticky flags kept
   * - WRITE
     - 0
     - 0
     - 0, sticky flags kept
   * - Fetching ops
     - Old element at its bytes, zero elsewhere
     - CAS: 1 if stored
     - Own flags OR the line's sticky flags, which are cleared
   * - Posted ops
     - 0
     - 0
     - 0, own flags ORed into the sticky flags
   * - FLUSH
     - 0
     - 0
     - OR of the sticky flags of the lines it wrote, see Flush
   * - Halves of a pair
     - As for the single-line op when the pair is applied, see Two-line
       operations
     - CAS: 1 if both stored
     - As for the single-line op when applied, else 0 with the sticky flags
       kept

The response's poison bit is set for a READ, READ_S, fetching op or posted op
whose line is poisoned, and is 0 for WRITE, EVICT, FLUSH and intake errors.
The grant bit is 0 in every response but that of a READ_S (see The grant
bit). The request's poison bit is used only by WRITE. READ, READ_S, EVICT and
FLUSH ignore it. The compare
of CAS is bitwise, so for F32 and F64 +0 and -0 differ and a NaN
can match. Integer ops raise no flags. Only FETCH_FADD, FETCH_MIN.F*,
FETCH_MAX.F*, FADD_P and the fold raise flags.

Floating point
--------------

All FP arithmetic is IEEE 754 with round to nearest, ties to even. Subnormal
inputs and results are kept, never flushed. A NaN result is always the canonical
quiet NaN of its format, with no payload kept:

=========  ======================
Format     Canonical NaN
=========  ======================
F64        0x7FF8000000000000
F32        0x7FC00000
F16        0x7E00
BF16       0x7FC0
=========  ======================

A signaling NaN operand raises nv. Invalid additions (+inf plus -inf) raise
nv. Overflow raises of and nx and gives infinity. Underflow (uf) is raised for
a tiny inexact result, with tininess detected after rounding. An addition
that gives a tiny result is always exact, so uf comes only from narrowing in
the fold. dz is never raised. The flags of an op are the OR over the elements
it computed.

FETCH_MIN and FETCH_MAX on F32 and F64 are IEEE 754-2019 minimum and maximum.
The stored value and the request's operand are both operands: a NaN in
either gives the canonical NaN, -0 is below +0, an sNaN in either raises nv,
and no other flag is raised.

Accumulation
~~~~~~~~~~~~

With LAM_COMBINE, FADD_P on F32, BF16 and F16 accumulates in a wider format
and rounds once:

=======  ===============  =========================
Data     Accumulator      Elements per line
=======  ===============  =========================
F32      F64              16
BF16     F32              32
F16      F32              32
=======  ===============  =========================

A line becomes accumulating in a format with its first FADD_P of that format.
It keeps a touched bit per element, all clear at the start, and each element
is kept as its stored bits until a reduction touches it. The first
contribution to an element widens the stored value exactly and adds the
operand (also widened) with one rounding in the accumulator format, and sets
its touched bit. Later contributions add to the accumulator with one rounding
each. Widening an sNaN raises nv and gives the canonical NaN of the
accumulator format.

The fold rounds each touched element once from the accumulator to the storage
format, with RNE and the of, uf, nx and nv flags of any narrowing. A NaN
becomes the storage format's canonical NaN. Untouched elements are returned unchanged
and raise no flags. The fold's flags are ORed into the line's sticky flags,
and the line is then a plain line. A fold happens before every request to an
accumulating line except a FADD_P of the line's data format and an EVICT, and
before its writeback. FADD_P.F64, FADD_P of one of the other two widened formats (F16 on
a BF16 line, for example), integer posted ops, READ, WRITE and fetching ops
therefore fold first, and so does READ_S. FADD_P of the same format
continues to accumulate. The
mask plays no part. A FADD_P with an all-zero mask makes a plain line
accumulating with no element touched, and the later fold (a ``TR_FOLD`` record
with flags 0) changes no bits. A request with an all-zero mask that is not a FADD_P of
the line's format folds the line like any other.

FP64 posted adds and all integer posted ops are never widened: they update the
plain line and FP64 rounds at each add. FETCH_FADD never accumulates. Without
LAM_COMBINE, FADD_P rounds each add in the storage format, so F32, BF16 and
F16 behave like F64.

Sticky flags
~~~~~~~~~~~~

Each cached line has five sticky flags, clear when the line is filled from
memory:

- Posted ops OR their flags, and the flags of their line's fold, into the
  line's sticky flags, and return none.
- A fetching op returns its own flags ORed with the sticky flags and clears
  them. READ and READ_S return the sticky flags and clear them. WRITE and
  EVICT leave them.
- A FLUSH returns the OR of the sticky flags of the lines its walk wrote back
  and clears them.
- When a line is evicted with sticky flags still set, they are ORed into its
  slice's FFLAGS register. Only a Dirty or Accumulating victim can have
  them, because the walk writeback that makes a line Clean takes its flags,
  and every op that sets flags makes the line Dirty.

Poison and errors
-----------------

Memory keeps one poison bit per line (AXI user bits). A line whose poison is
set has no defined data. The testbench compares only the poison bit of such a
line, and the data of a response with poison set is never compared. The table
gives each error and what is seen afterwards.

.. list-table::
   :header-rows: 1
   :widths: 26 32 42

   * - Case
     - Response of the request
     - Later effect
   * - Decode, access or request error
     - Its status, everything else zero
     - None. Logged and counted
   * - Half of a pair whose line is poisoned, whose fill fails or whose
       partner votes no
     - See Outcomes under Two-line operations
     - Neither line of the pair changes. A fill installs its line as for an
       atomic miss
   * - Fill (atomic or posted miss) answered SLVERR or DECERR
     - ``ST_MEM_ERR``, poison 1, no update, match 0, flags 0
     - Line cached Dirty and poisoned. Each waiter meets it: READ returns
       poison, atomics and posted ops complete ``ST_OK`` with poison, no
       update, match 0 and flags 0, and a WRITE follows the WRITE rows below.
       Its eviction or a FLUSH walk writes it with WUSER 1 and full strobes
   * - READ miss answered SLVERR or DECERR
     - ``ST_MEM_ERR``, poison 1
     - The line is rewritten to memory with full strobes and WUSER 1
       (``TR_POISON_WB``) before any later request to the line takes effect,
       so waiters read a poisoned line with ``ST_OK``
   * - Read returns RUSER 1 with OKAY
     - ``ST_OK``, poison 1 (for a fill, no update)
     - A fill installs the line Dirty and poisoned, as for a fill error
   * - WRITE with poison set
     - ``ST_OK``
     - Bytes stored, line poisoned (hit), or WUSER 1 (miss). With an all-zero
       mask too, so a miss then sends WSTRB 0 with WUSER 1 and memory
       poisons the line without changing a byte
   * - WRITE, mask not all ones, poison clear, to a poisoned line
     - ``ST_OK``
     - Bytes stored, line stays poisoned. On a miss the memory ORs WUSER into
       its stored poison
   * - WRITE, mask all ones, poison clear, to a poisoned line
     - ``ST_OK``
     - Poison cleared (hit), or replaced by WUSER 0 (miss)
   * - WRITE miss, write response SLVERR or DECERR
     - ``ST_MEM_ERR``
     - Memory assumed unchanged. Logged and counted
   * - Writeback (eviction, flush or poison rewrite) answered SLVERR or
       DECERR
     - None of its own. A FLUSH waiting for it gets ``ST_MEM_ERR``, and so
       does a FLUSH of each host that the writeback carries (see Flush)
     - The write is issued once more with the same AWID and data, full
       strobes and WUSER 1, and reads of the line stay held until it
       completes. The reissue has no trace record. Each failed attempt is
       logged, counted and raises the interrupt
   * - That reissue also answered SLVERR or DECERR
     - As above
     - The slice enters containment until reset: each read return
       transferred on its R channel in a cycle after that B is treated as
       poisoned (as if RUSER were 1). STATUS shows it from the third cycle
       after that B
   * - Single-bit ECC error in the cache (LAM_ECC)
     - Not visible
     - Corrected, the corrected line written back to the cache. Logged as
       ``ERR_ECC_CORR`` and counted
   * - Double-bit ECC error in the cache (LAM_ECC)
     - As for a poisoned line
     - Line poisoned and made Dirty. An accumulating line becomes plain
       without a fold and keeps its sticky flags. A full-mask WRITE that
       finds the error stores its own line and poison instead. Logged as
       ``ERR_ECC_UNCORR`` and counted
   * - BI not answered within BI_TIMEOUT (LAM_BI)
     - None. The operation or recall that sent it goes ahead as if the host
       had answered
     - Host marked in BI_UNRESP. Logged as ``ERR_BI_TIMEOUT`` with the host
       and line, counted in ``bi_timeout``. See Unresponsive hosts
   * - BI_ACK that names no pending BI of its host (LAM_BI)
     - None
     - Dropped. Logged as ``ERR_BI_STRAY`` with the host, counted in
       ``bi_stray``

Poison that a line gains from a memory or ECC error sends no BI. A host that
holds a copy of the line keeps it with the value it had.

A poisoned line never accumulates, and posted ops to it change nothing,
including its sticky flags. A fetching op on a poisoned line returns its
sticky flags and clears them like any other. Its own flags are 0, and a CAS
on it has match 0.

ECC errors cannot be caused from the ports. The testbench reaches them only
by corrupting the cache RAM, in which each cache entry is one word. The word
holds, from the most significant end, the 8 check bits of the touched mask,
the 8 check bits of each of lanes 15 to 0, the 32-bit touched mask and the
16 lanes of 64 data bits (1,192 bits, lane i in [64i+63:64i]). A plain line
is in lanes 0 to 7. One flipped bit in a lane or the mask with its check bits
is a single-bit error, and two flipped bits in one of them a double-bit error.
The way that holds a line is not visible at the ports.

A corruption is found by the first later slot that reads the entry from the
RAM: a request's slot on the cached line (WRITE included), a fold, or an
eviction or walk writeback. The slot counts one event, double-bit if any lane
or the mask has two flipped bits, and every slot but an eviction writes the
entry back re-encoded, so each corruption is counted once. A slot that takes
the line by forwarding from a slot fewer than seven cycles ahead of it, and a
fill, do not read the RAM, and their write replaces the corruption without an
event. An eviction or walk writeback that finds a double-bit error writes the
line to memory with WUSER 1, without a fold, and carries the line's sticky
flags as usual.

Ordering
--------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests that meet
     - Outcome
   * - One host, one line
     - Take effect in the order in which the port accepted them. Their
       responses are delivered in that order too. Requests with an intake
       error are not part of this order (see below)
   * - Different hosts, one line
     - Take effect in lock-grant order, which is the order of their
       ``TR_OP`` records in the slice's trace and of their sequence numbers
   * - Posted op, then any request ordered after it on the line
     - The later request sees the contribution. A posted op completes when it
       enters the line's value or accumulator, and its response is sent after
       that, so a request of any host accepted after the posted op's response
       has been transferred sees it
   * - Accumulating line, then any request other than a FADD_P of its
       format or an EVICT, or its eviction or walk writeback
     - A fold is made first (a ``TR_FOLD`` record, or the writeback record
       of a fold-and-writeback slot)
   * - WRITE miss, then a later request to the line
     - The later request takes effect after the write response, and a read
       of the line sees the written bytes
   * - READ miss answered with an error, then a later request
     - The later request takes effect after the poison rewrite's last
       write response, which is the reissue's if the first attempt fails
   * - Requests with an intake error
     - Not ordered against any other request. Their responses may come
       before or after any response of the same host. A FLUSH with a
       decode error is one of them (see Flush)
   * - Different lines (any hosts)
     - Free. Responses of one host to different lines may come in any order
   * - Posted ops of a host, then a FLUSH of that host
     - The FLUSH completes after each of them has entered its line, and
       after every in-range line they reached is in memory (see Flush)
   * - Non-posted requests of a host (READ, READ_S, EVICT, WRITE, fetching
       ops, pairs), then a FLUSH of that host
     - Not ordered. The FLUSH does not wait for them, so memory at its
       response may or may not hold their effect, and its response may come
       before theirs. A host that needs them in memory waits for their
       responses before sending the FLUSH
   * - Requests of other hosts, then a FLUSH
     - Not ordered. An effect that reached an in-range line before the walk
       did is in memory at the FLUSH response, and a later one may or may
       not be
   * - FLUSH, then later requests of the same host
     - Free. They are not held, and whether the FLUSH waits for their effects
       is not specified
   * - Two slices
     - Their traces are not ordered against each other. They serve disjoint
       lines
   * - A pair, and any request or pair to either of its lines
     - Take effect in the order in which the arbiters granted them, and the
       two halves of a pair are granted in one cycle. Two pairs on one block
       without intake errors are in the same order in both slices (see Pair
       order under Two-line operations)
   * - The two responses of a pair
     - Come in either order, and other responses of the host may come
       between them
   * - Extent update, then requests to the extent
     - A request whose trace record appears on the trace port in or before
       the cycle in which the APB write completes (``apb_pready`` high with
       ``apb_penable``) was checked against the old value, every later one
       against the new value
   * - Eviction and refill of a line
     - The refill reads memory after the writeback's write response, so it
       sees the written value
   * - A request to a line chosen as a victim whose eviction has not yet
       been issued (Evicting)
     - The request waits until the eviction has been issued and then misses
       (miss 1). Its read of memory, or a WRITE's write, is sent after the
       writeback's write response
   * - READ_S, EVICT, BIs and BI_ACKs
     - See Lines that meet under Back-invalidation

Throughput to one line
~~~~~~~~~~~~~~~~~~~~~~

Requests to one line take effect one at a time, each on the result of the
one before it. How soon the next request to the line can take effect depends
only on the earlier operation.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Earlier operation on the line
     - Next request to the line
   * - READ, READ_S, EVICT, WRITE, FETCH_ADD, SWAP, FETCH_MIN, FETCH_MAX
       (integer and FP), CAS, ADD_P, MIN_P, MAX_P
     - Can take effect one cycle later
   * - FETCH_FADD, FADD_P of any format, and the fold made ahead of a request
     - Takes effect at least four cycles later. An EVICT is not held by
       this spacing.

A stream of FP adds to one line is therefore served at no more than one
operation every four cycles, however many hosts send it. The spacing applies
per line, and requests to other lines of the slice are served in between.
A changing operation on a line with holders also waits for its BIs, so a
line that hosts keep reading with READ_S and others keep changing is served
at the rate of the BI round trip.

Flow control
------------

Each slice has 256 request-buffer entries. A host has 8 reserved in each slice
and may use at most 96 in a slice. The other 192 of each slice form a shared
pool. An entry is taken when the slice arbiter grants the request and is freed
when its response leaves the slice for the host port, and a FLUSH holds one in
each slice. A READ miss answered with a read error keeps its entry until the
later of its response and its poison rewrite's last write response, and the entry
counts against the host's reserve, cap and the shared pool until then. For
each slice the port holds up to nine more requests of the host ahead of the
grant (the ingress register and a queue of eight for that slice) and up to
three responses behind the slice (a buffer of two for that slice and the
output register). A host that stops taking responses can therefore have up to
108 accepted and unanswered requests for one slice.

``host_req_ready[h]`` comes from flops and does not depend on the presented
request. After the reset clear it is high while the port's ingress register
is empty, and otherwise only in a cycle in which the request in that register
moves on to the queue of its slice (PA[6]). The request moves on once its tag
is not outstanding and that queue has room. A FLUSH needs room in both queues
and also waits until the host's earlier FLUSH has its response valid at the
port. The second half of a pair does not wait for its tag, and each half of a
pair takes a place in the queue of its own slice.

Each slice's arbiter grants at most one queue head per cycle, in round-robin
order over the hosts, and heads that have waited 16 cycles go before the
others. A head is not granted while any of these holds:

- The host's use in that slice is at 96, or at 8 or more while the slice's
  shared pool is empty.
- Its extent has an update pending (see Registers).
- Its cache set is held (see Cache replacement).
- None of its line's lock candidates is free (below).
- The slice has stopped intake. It does so while a request waits at intake
  for a lock entry, for one cycle for each READ miss answered with an error,
  in a cycle in which an extent RAM copy is written, while its
  queue of intake-error slots is nearly full, and while an extent update
  walks its snoop filter (see Registers).

The two halves of a pair are granted together, in one cycle, by the rules
under Admission in Two-line operations, which also bound the waits of pairs
and single requests. A half that waits for its partner holds the host's later
requests to its slice like a held head.

A held head holds only the host's later requests to the same slice, which
wait in that slice's queue while the host's requests to the other slice go
on. Once the held slice's queue is full, the host's next request to that
slice waits in the ingress register, and ``host_req_ready`` stays low for
requests to either slice until the head is granted. The same applies while
the slice has stopped intake.

No bound on the wait for ``host_req_ready`` is given, because every hold above
lasts as long as the traffic that causes it. A host that stops taking
responses fills only its entries and throttles only itself: other hosts keep
their reserve and the remaining shared entries.

Each slice orders requests through a lock table of 128 entries in 8 ways of
16 rows. An entry lives while its line has an owner or a waiter. Way w (0 to
7) indexes its row with its own hash H_w of the line, so a line has exactly
one candidate entry in each way, 8 candidates in all.

The hash takes the line bits PA[40:7] (34 bits) in nine chunks,
c_k = PA[7+4k+3:7+4k] for k = 0 to 7 and c_8 = {2'b00, PA[40:39]}, and gives

.. code-block:: text

    H_w = XOR over k = 0..8 of ( c_k * alpha^((w*k) mod 15) )

The products are in GF(2^4) with the polynomial x^4 + x + 1 and alpha = x
(4'b0010). Multiplying by alpha shifts left by one and XORs in 4'b0011 when
the bit shifted out of bit 3 was 1. H_0 is therefore the plain XOR fold, in
which bit i is the XOR of PA[7+i+4k] over every k with 7+i+4k at most 40. Two
lines that differ only inside two neighbouring chunks share a row in at most
one way.

A request matches the valid candidate entry that holds its line, and at most
one can. Without a match it allocates the candidate of the lowest-numbered way
whose candidate is free. An entry freed in the same cycle counts as free and
is not matched, so a request to its line allocates again. If
none of the 8 candidates is free, the request waits at intake and stops the
slice's intake until one frees, and each such cycle is counted in
``lock_full``.

The slice arbiter holds a host's queued request only while none of its 8
candidates is free in an occupancy map of the 128 entries, which is one cycle
old. Requests already past the arbiter can still take the last free
candidate, so intake can still wait, though rarely. The arbiter does not see
whether the line already has an entry, so a request to a line that has one
is held the same way, and it matches or allocates when it reaches intake.
Each half of a FLUSH is held in the same way by the candidates of its own
address. FLUSH halves and requests with an intake error take no lock entry
and never wait at intake for one. A held request holds the requests of its
host to that slice behind it. Lock entry numbers
are not visible at the ports.

Cache replacement
-----------------

Each slice caches lines in a set-associative cache of 8 ways. A 256-line slice
has 32 sets and a 64-line slice has 8, and the set of a line is PA[11:7] or
PA[9:7]. READ and WRITE misses do not allocate a way. An atomic or posted op
that misses, and a WRITE half of a pair that misses, allocates one when the
slice chooses its victim. A way has room
for the line's accumulator, so it holds 128 bytes for a 64-byte line. Each
way is in
one of the states below. A state changes when the slot that changes it
issues, nine cycles before that slot's record is on the trace port.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning, and what puts a line in it
   * - Invalid
     - No line. Every way after reset
   * - Filling
     - Chosen for an atomic or posted miss, waiting for the fill
   * - Clean
     - Equal to memory. Only a FLUSH walk writeback makes a line Clean
   * - Dirty
     - Plain line to be written back on eviction. A fill (with or without
       error), a WRITE hit with any mask, a fetching or posted op on a line
       that is not poisoned, a finished fold, a double-bit ECC error and a
       failed walk writeback attempt make a line Dirty. The value need not
       change: a CAS that fails, a min or max that keeps the old value and
       an all-zero mask make it Dirty too
   * - Accumulating
     - Holds an accumulator (see Accumulation). Entered by a FADD_P of F32,
       BF16 or F16 with LAM_COMBINE, on a hit or in its fill, unless the line
       is poisoned
   * - Folding
     - A fold ahead of a request has issued and not finished
   * - Evicting
     - Chosen as a victim while Dirty or Accumulating, until its eviction
       slot issues

A READ never changes a line's state, and a fetching or posted op on a
poisoned line leaves it unchanged. A Clean line therefore stays Clean only
until a WRITE, fetching op or posted op reaches it. A half of a pair that is
not applied leaves its line's state unchanged, and its probe changes it only
as a fill or an ECC error does.

Each set keeps a pseudo-LRU tree of seven bits. Node 0 chooses between ways 0
to 3 (0) and ways 4 to 7 (1). Nodes 1 and 2 choose between the two pairs of
the lower and upper half, and nodes 3 to 6 between the two ways of pairs 0 to
3. The bits are 0 after reset. A way is touched when a request to a line that
has no lock entry takes a new one and finds the line Clean, Dirty,
Accumulating or Folding, and when it is chosen as a victim. Waiters that are
later handed the lock do not touch the way. A touch sets each node on the path
to the way so that it points away from the way. For way w (bits w2 w1 w0),
node 0 becomes not w2, node 1+w2 becomes not w1, and node 3+2*w2+w1 becomes
not w0. The other nodes keep their values. Touches take effect in the order in
which the slice takes in owners and chooses victims, which for requests sent
one at a time is request order.

The victim is chosen among the ways of the set that are not locked, not
Filling, Folding or Evicting, and not being written back by a FLUSH walk
(first write or reissue). Intake-error requests neither take a lock entry
nor touch the tree. If one of them holds no line, the lowest-numbered such way is taken. Otherwise
the tree is followed from node 0, and at each node the side that the node
points to is taken unless that side holds no candidate way. A miss that finds
no candidate waits and tries again, with no record. A miss also waits while
intake looks up a line of its set in the same cycle, because that lookup may
be about to lock one of the ways. Once it has waited 64 cycles, a single
request raises a hold on its cache set (counted in ``set_hold``), and the
arbiter grants no request or pair to that set until the miss has its way. A
half of a pair that has waited as long and finds no candidate raises no hold.
It stops waiting and votes for a retry. A half that finds a candidate but is
still kept from it by intake's lookups raises the hold as a single request
does. While a hold is raised, the halves of pairs in that set that wait for
their decisions withdraw (see Two-line operations). A Dirty or Accumulating victim is written back (``TR_WRITEBACK``
with op 0) and a Clean one is dropped without a record.

Victims are predictable from these rules when requests are sent one at a
time. When a lock, fill, fold or writeback of the set is in flight near the
choice, the victim may be any way that the rules allow at some cycle of that
interval.

Flush
-----

FLUSH carries a byte length in data[63:0]. It covers every line that overlaps
[addr, addr+len), clipped at the top of the pool. The end is computed without
overflow, so a length that reaches past 2^41 or past 2^64 covers every line
from addr to the top of the pool. A length of zero covers no line. A FLUSH
with PA[51:41] not zero gets ``ST_DECODE_ERR``. FLUSH has no extent check,
and its mask, etype and poison are ignored. A host has at most one FLUSH in
progress. Its next FLUSH waits in the port's ingress register, holding the
host's later requests, until the earlier FLUSH's response is valid.

The FLUSH completes once these all hold, in both slices:

- Every posted op of the same host accepted before the FLUSH has entered its
  line (whatever its address). A posted op with an intake error enters no
  line, and the FLUSH waits for its error record instead.
- Every line in range that is Dirty, Accumulating or Folding when the walk
  reaches it has been folded if needed and written to memory, and the write
  response has returned. The line stays cached and is Clean.
- Every in-range line that was being evicted, and every writeback of the
  slice that was in flight when the walk ended, has its write response. These
  are evictions, walk writebacks of any FLUSH and poison rewrites, of any
  line. WRITE misses are not waited for.

In each slice the walk starts only after the first condition holds there, so
every in-range line that those posted ops reached is written by the walk or
by an eviction that the FLUSH waits for. Non-posted requests of the host and
requests of other hosts are not waited for (see Ordering).

The walk reads the cache tags, not the range, so its time does not depend on
the length. It visits the sets in order from set 0, and in each set it offers
the writebacks of the in-range ways that are Dirty, Accumulating or Folding,
lowest way first. A set with nothing to write back takes one cycle. A FLUSH
accepted in cycle 0 while the block is idle, with nothing to write in either
slice, has its ``TR_FLUSH`` records in cycle 49 and its response valid in
cycle 51 (cycles 25 and 27 with 64 lines). An in-range Evicting way holds
the walk on its set until its eviction slot has issued. One walk runs at a
time in a slice, and the FLUSHes of other hosts wait for the walker in
round-robin order.

Request traffic cannot starve a FLUSH. A walk writeback or completion slot
that can issue waits at most seven cycles, not counting cycles taken by
read-return slots. A writeback can issue once a write slot is free and no FP
slot on its line is in flight. The ports do not show when such a slot is
offered, so this bound is a property of the design and not a timing that a
testbench can check.

A half has ``ST_MEM_ERR`` in two cases, and ``ST_OK`` otherwise:

- A write that the FLUSH waits for is answered with SLVERR or DECERR while
  it waits, on either attempt. The FLUSH waits for its own walk writebacks
  from the issue of their slots, so a failure of either attempt of one of
  them counts, and it waits for the reissue's write response. It begins to
  wait for the other writebacks at the end of its walk, which the ports do
  not show.
- The failure flag of the FLUSH's host is set in the slice when the half
  completes.

Because the end of the walk is not shown at the ports, a failed attempt of
another writeback of the slice answered while the FLUSH is outstanding may or
may not give ``ST_MEM_ERR`` by the first case. One answered before the FLUSH
was accepted never does by the first case, and gives it by the second only
if the write carries the FLUSH's host.

Each slice has an 8-bit failure flag, one bit per host, and each cache entry
records the hosts whose posted ops (integer and FP posted reductions, in
every build) have entered its line. An op enters its line at its slot, also
when the line is poisoned and the op changes nothing. An entry's hosts are
cleared when the entry is filled with a new line and when an eviction or walk
writeback of its line issues. That writeback takes the hosts with it, so they
stay with the write even if the entry holds another line before the write
response returns. In the trace, the hosts that a writeback carries are
those of the posted ops of its line whose ``TR_OP`` records (without an intake
error) come before the writeback's ``TR_WRITEBACK`` record and after the
line's previous one, provided the line stayed cached in between (a Clean
victim is dropped without a record, and its hosts with it). These hosts are
not the host field of the ``TR_WRITEBACK`` record. When either attempt of the writeback (the first write or its
reissue) is answered with SLVERR or DECERR, the flags of those hosts are set.
Poison rewrites and WRITE misses carry no hosts.

A flag stays set until the host's next FLUSH completes in that slice. The
half then reports it and clears it. The flag holds no address, so it is
reported whatever line failed, also a line outside the FLUSH's range or one
that the FLUSH never waited for. The error log keeps the address. A failed
attempt of a write that carries the host, whose B is transferred 11 or more
cycles before the half's ``TR_FLUSH`` record is on the trace port, is
reported by that half. A later one leaves the flag set for the host's next
FLUSH. A write that the FLUSH waits for has its B at least 11 cycles before
the half's record, so a failure that the FLUSH itself waited for is reported
by that FLUSH, which clears the flag, and the host's next FLUSH does not
report it again. Each host that the write carries is told once, and every
FLUSH that waited for the write reports it too. A half with the
decode error neither reports nor clears the flag, and reset clears every
flag.

When a FLUSH writeback fails, its line is still cached, because it is no
victim while the walk writeback is in flight (see Cache replacement). If the
line is still Clean, it becomes Dirty again with its poison bit unchanged, because it is the only
good copy. No trace record shows this. It is written back again by its
eviction or by a later FLUSH. Memory meanwhile holds the line poisoned by the
reissue.

The FLUSH's flags are the OR of the sticky flags of the lines that its walk
wrote back, which are cleared, and they stay with the FLUSH when a writeback
fails. Lines written back by an eviction give their flags to FFLAGS, not to
the FLUSH. When the walks of two FLUSHes cover one line, its flags go to the
one whose walk wrote it, and the other walk finds it Clean unless it was
written again in between. The later walk ends after the earlier one, so that
FLUSH also waits for the earlier walk's writeback if it is still in flight.

Each slice's half emits a ``TR_FLUSH`` record, and the response is the join
of the two. A half has ``ST_OK``, ``ST_MEM_ERR``, ``ST_DECODE_ERR`` or, for
a FLUSH that fails the pair checks of its port, ``ST_REQUEST_ERR``, and
poison 0. The response status is ``ST_REQUEST_ERR`` or ``ST_DECODE_ERR`` if
the halves have it (both do), else ``ST_MEM_ERR`` if either half has it, else
``ST_OK``. The
response flags are the OR of both halves, and its poison is 0.

Each half counts as a request of its slice. It is counted in ``request`` and
takes a ``seq``. A half's ``TR_FLUSH`` record carries the FLUSH's host, tag,
op and etype, line PA[40:6] of addr, the half's ``seq``, status and flags,
and miss and poison 0. It appears after the ``TR_WRITEBACK`` records of the
half's walk and after their write responses, and before the joined response
is valid.

A FLUSH with PA[51:41] not zero has the decode error in both halves, so it
is counted in ``decode_err`` of both slices and reported to ERR_LOG by both.
Its halves are handled like requests with an intake error. They have no walk
and wait for no posted op or writeback of the slice, nor for the walker.
Such a FLUSH accepted in cycle 0 while the block is idle has its
``TR_FLUSH`` records in cycle 14 and its response valid in cycle 16. At
the port it still waits, like any FLUSH, until the host's earlier FLUSH has
its response valid. A FLUSH that fails the pair checks is handled in the same
way, with ``ST_REQUEST_ERR`` in both halves whatever its PA[51:41] (see
Two-line operations).

Back-invalidation
-----------------

With LAM_BI a host may keep a read-only copy of a line. It asks for one with
READ_S, and the response's grant bit says whether it may keep the data. Each
slice records every granted copy in its snoop filter, and before a changing
operation takes effect on a line, the operation's owner sends a BI to every
holder of the line and waits until each has answered with a BI_ACK or timed
out. Hosts never hold a writable copy, so a BI returns no data. Without
LAM_BI none of this section applies (see Build options).

READ_S is a READ in everything else this note says: its hits, misses, folds,
read errors, poison rewrites, sticky flags, trace record and counters. EVICT
tells the engine that the host has dropped its copy. It removes the host from
the line's record, returns ``ST_OK`` with zero data and grant 0, and reaches
neither the cache nor memory. Both take a lock entry and are ordered on
their line like any other request, and neither sends a BI.

Messages
~~~~~~~~

Each host has a BI channel from the engine (``bi_valid``, ``bi_ready``,
``bi``) and a BI_ACK channel to it (``bi_ack_valid``, ``bi_ack_ready``,
``bi_ack``). They are separate from each other and from the request and
response channels. The engine holds ``bi_ack_ready`` high outside reset, so a
BI_ACK is never held. A host that stops taking BIs holds up only the BIs to
itself, and the operations that wait for them until they time out.

.. list-table:: lam_bi_id_t (10 bits), the BI identifier
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``slice``
     - [9]
     - Slice that sent the BI
   * - ``recall``
     - [8]
     - 0: sent by the owner of a changing operation. 1: sent by a recall
   * - ``index``
     - [7:1]
     - Lock entry (0 to 127), or with ``recall`` set the recall slot in
       index[2:0] (0 to 7) and zero in index[6:3]
   * - ``gen``
     - [0]
     - Generation, flipped each time that lock entry or recall slot sends BIs

.. list-table:: lam_bi_t (45 bits) and lam_bi_ack_t (10 bits)
   :header-rows: 1
   :widths: 24 14 62

   * - Field
     - Bits
     - Meaning
   * - ``lam_bi_t.line``
     - [44:10]
     - Line to drop, PA[40:6]
   * - ``lam_bi_t.id``
     - [9:0]
     - ``lam_bi_id_t``
   * - ``lam_bi_ack_t.id``
     - [9:0]
     - The identifier of the BI answered, unchanged

Lock entry and slot numbers mean nothing at the ports. The testbench uses the
identifier only to pair a BI_ACK with its BI.

Host rules
~~~~~~~~~~

The engine is correct only for hosts that keep these rules, and the host
model of the testbench keeps them.

- A host answers every BI with exactly one BI_ACK that carries the BI's
  identifier, whether or not it holds the line. It may answer in the cycle in
  which it takes the BI or later, and it never waits for any of its own
  requests or responses before taking or answering a BI.
- A host takes BIs and responses independently. Neither ``bi_ready`` nor
  ``host_rsp_ready`` waits for a transfer on the other channel.
- On taking a BI for a line, the host drops its copy of the line, and it
  makes no use of the copy after it sends the BI_ACK. Every READ_S of that
  line that the host has outstanding when it takes the BI is used once and not
  kept, whatever its grant bit. A READ_S counts as outstanding here if it was
  accepted in or before the cycle in which the BI is taken and its response
  was not transferred before that cycle.
- A READ_S response with the grant bit clear is used once and not kept.
- A host may drop a copy at any time without telling the engine, or by
  sending EVICT. It drops the copy when it sends the EVICT, and it uses once,
  and does not keep, the response of every READ_S of that line that was
  accepted before the EVICT and has not been answered when the EVICT is
  accepted.
  EVICT is legal whether or not the host holds the line.
- A copy holds the line's value as the READ_S read it, and it stays correct
  until a BI for the line arrives. A host's own changing operation on the
  line also sends it a BI, but the host's reads from its copy before that BI
  do not see the change. A host that needs its later reads to see its own
  change drops the copy when it sends the change.
- A host that is reset while the engine is not drops every copy, keeps the
  response of no READ_S that it had outstanding, and forgets every BI it has
  taken and not answered, for which it sends no BI_ACK.

The rule for EVICT is needed because the engine applies the EVICT in lock
order. A host with two READ_S of one line outstanding that keeps the first
response, evicts, and then keeps the second would hold a copy that the engine
no longer records.

When BIs are sent
~~~~~~~~~~~~~~~~~

Only the owner of a changing operation and a recall send BIs. A READ, READ_S,
EVICT, FLUSH, fold, writeback or poison rewrite never sends one, and neither
does a request with an intake error.

A changing operation sends its BIs at its turn in the lock order, which is
when its line is handed to it, and only then. The holders are the hosts that
the filter records for the line, less the hosts marked before the cycle in
which the operation asks for its BIs (see Unresponsive hosts). If there are
none, the operation goes ahead in the same cycle and its timing is as without
LAM_BI.
Otherwise the owner sends one BI to each holder and waits, and the requests
behind it on the line wait too. Requests to other lines go on. Every BI of the
operation has its BI_ACK transferred, or has timed out, before the
operation's ``TR_OP`` record is on the trace port. A BI_ACK transferred in
cycle a is followed by that record no earlier than cycle a + 16.

After the wait the line has no holder. A READ_S that takes effect later in
the lock order records its host again. The checker can therefore require, at
the ``TR_OP`` record of every changing operation, that no host that is not
marked holds a copy of the line or has a granted READ_S response of it in
flight that it will keep. A copy keeps the data and poison of its READ_S
record, and no change record of the line lies between that record and a use
of the copy. Poison that the line gains later from a memory or ECC error sends
no BI, so a copy can be older than the line's poison bit.

A BI may reach a host that no longer holds the line, because the host dropped
the copy silently, used a READ_S response once, or sent an EVICT that is
ordered after the change. This is legal, and the host answers it like any
other. For the scoreboard, the engine sends a BI for line L to host h only
while h is a recorded holder of L, computed as follows from the trace of L's
slice and the BI channels:

- h becomes a recorded holder of L at a ``TR_OP`` record of a READ_S of h to
  L with grant 1.
- h stops being one at a ``TR_OP`` record of an EVICT of h to L, at a
  ``TR_OP`` record of a changing operation on L (for every host), and when a
  BI for L to h with ``recall`` set ends (its BI_ACK is transferred, it times
  out, or h is marked).
- When h is marked it stops being a recorded holder of every line. After its
  mark is cleared it may still get BIs for lines it held before the mark
  (see Unresponsive hosts), and those BIs are permitted too.

A BI first valid at a port in cycle b is checked against the state computed
from every record of its slice that is on the trace port by cycle b + 4 and
every BI_ACK transferred before cycle b. A BI can precede by up to four cycles
the record of the READ_S that made its host a holder, because the next owner
of the line may ask for its BIs as soon as that READ_S's slot issues. A BI to
any other host, or for a line of the other slice, is an error. At most one BI
for a given line is pending for a given host at a time.

The grant bit
~~~~~~~~~~~~~

A READ_S is answered with grant 1 when, at its own turn in the lock order, its
host is not marked and the filter has a way for its line: the line was already
in the filter, or a READ_S of the same lock entry reserved a way when it was
taken in. The host is then recorded at that turn. Otherwise grant is 0 and
nothing is recorded. The grant does not depend on the response's status or
poison, so a READ_S answered ``ST_MEM_ERR`` or with poison 1 may be granted,
and the host then keeps the poisoned line. A response with an intake error has
grant 0.

A READ_S reserves a way at intake when its lock entry has neither a filter
way nor a reservation, and its host is not marked. It chooses among the ways
that are neither pinned nor Recalling, and only among those with fewer than
two filter writes waiting when there are any. Of these it takes an invalid
way if there is one, and otherwise a victim chosen by the set's pseudo-LRU,
so an invalid way with two writes waiting can be passed over. A victim with holders that are
not marked is recalled, and the reservation completes when the recall ends.
A READ_S reserves nothing when every way of its set is pinned or Recalling,
when the victim needs a recall and all eight recall slots of the slice are
busy, or when the victim needs none but its way still has two filter writes
waiting. A reservation belongs to the lock entry, so a READ_S that reserved
nothing can still be granted when a READ_S behind it on the line reserved a
way before its turn.

Grant 0 is therefore allowed only for a READ_S of a host that was marked at
its turn or at its intake, or one whose line was not in the filter and whose
set was full of pinned and Recalling ways, or short of a recall slot or of
room for the victim's write, at the intake of every READ_S of its lock entry
up to its turn. The ports show pinned ways only as locked lines, so the
scoreboard uses this sufficient condition. A READ_S must be granted if its
host is not marked and, in every cycle from its acceptance to its response:

- no request to another line of its filter set in its slice is accepted and
  unanswered, and no poison rewrite of such a line waits for its write
  response,
- fewer than eight other READ_S of its slice are accepted and unanswered, and
- no extent update that removes hosts is in progress.

Each slice's filter has 512 sets of 8 ways, and line PA[40:6] maps to set
PA[15:7] of the slice PA[6], in every build with LAM_BI that is tested. The
layout build of one slice has 64 sets, indexed by PA[12:7]. Which way holds a
line, and which victim the pseudo-LRU chooses, are not visible.

Recalls
~~~~~~~

A recall sends BIs with ``recall`` set for a line that no operation changes.
A reservation recall sends one to each holder of its victim that is not
marked, and when they have all ended, the victim leaves the filter and the
reserving line takes its way. The victim's holders are then no longer
recorded. An extent-update recall sends BIs only to the hosts that the update
removes (see Registers), and the line keeps its other holders.

Every request to a line that is being recalled waits until the recall has
ended, whatever its opcode, and then goes ahead as if the line had no holder,
so a changing operation sends no BI of its own. A READ_S of such a line finds
no filter way and reserves none while the recall runs, so the filter never
holds one line twice. It is answered with grant 0, unless a READ_S of the
line taken in after the recall ended reserved a way before its turn.
Requests meet only reservation recalls in this way, because the arbiters
hold the requests to an extent until its update is done.

Each slice has eight recall slots, shared by reservations and the extent walk.

Timeouts
~~~~~~~~

A BI is requested in the cycle in which its owner or recall asks for its
BIs, which the ports do not show, and its timeout counts from that cycle, not
from its transfer. Let q be that cycle and T the value of BI_TIMEOUT when
the BIs are requested (a value of 0 acts as 1). The slice takes the timeout
of an owner or recall in cycle q + T + 2 if its BIs are not all answered by
then. A slice takes one timeout a cycle, so when several of its owners and
recalls reach their timeouts together, each waits a cycle for every one taken
before it. A BI_ACK transferred before the cycle of the timeout is the BI's
answer, so one transferred in cycle q + T + 1 or earlier always is. Otherwise
the BI times out, whether or not the host has taken it. The owner or recall
then goes ahead as if the host had answered, the host is marked, and the
timeout is logged and counted (see Registers). A BI_ACK transferred later is a
stray.

The testbench can bound q from the ports. For a changing operation, q is at
least five cycles after the request's acceptance, and for a reservation
recall at least five cycles after the acceptance of the READ_S that
reserved. Every BI is first valid at its port in cycle q + 4 or later. Hence,
with A the acceptance cycle and b the cycle in which the BI is first valid:

- A BI_ACK transferred in cycle A + T + 6 or earlier is in time, unless
  another BI has marked the host first.
- A BI_ACK transferred in cycle b + T - 2 or later is late, unless the
  timeout waited for others of its slice.
- A BI that is never answered shows in BI_UNRESP no earlier than cycle
  A + T + 10 and, unless its timeout waited, no later than cycle b + T + 1.
  Its ``ERR_BI_TIMEOUT`` record, IRQ_STATUS bit 8 and ``bi_timeout`` count
  follow one cycle after BI_UNRESP.

On an idle engine these bounds are exact. A changing operation or a READ_S
that recalls a victim, accepted in cycle 0, requests its BIs in cycle 5, and
the first BI is valid in cycle 9 with the others following at one per cycle.
Under traffic a BI can wait for earlier BIs to the same host, for the other
slice's BIs to that port and for the slice's one BI per cycle.

Unresponsive hosts
~~~~~~~~~~~~~~~~~~

A host is marked when one of its BIs times out in either slice. The mark
shows in BI_UNRESP from a cycle called m below, and in the
``ERR_BI_TIMEOUT`` record, IRQ_STATUS bit 8 and the ``bi_timeout`` counter
from cycle m + 1. While the host is marked:

- Every BI still pending for it ends by cycle m, in both slices, as if
  answered, and the owners and recalls that waited for them go ahead. So one
  failed host costs one timeout, not one per line.
- It gets no new BIs. The BIs queued for it in the slices are dropped, and
  the mark acts on the port's BI output like a reset of it. A BI that the
  port presents and the host has not taken by cycle m - 1 is withdrawn in
  cycle m, and ``bi_valid`` stays low until the bit is cleared. This is the
  one exception to the rule that a presented payload is held until it is
  transferred. ``bi_ack_ready`` stays high.
- From cycle m + 1 its bit is left out of the holders of every line, so no
  operation waits for it. A change that asks for its BIs in cycle m or
  earlier may still send it one, which ends with the mark.
- Its READ_S reserve no way and are answered with grant 0. This holds for
  every READ_S whose ``TR_OP`` record is on the trace port in cycle m + 9 or
  later. A READ_S whose record is earlier may still be granted.
- Every BI_ACK transferred in cycle m or later, while its bit is set, is a
  stray. A BI_ACK is matched in the cycle after its transfer, so one
  transferred in cycle m - 1 still answers a BI that is pending until cycle
  m, as a BI of the slice that did not time the host out can be, and is not
  a stray.

The engine gives no guarantee about a marked host's copies. The host may keep
and use a stale copy until software resets it. Software must reset the host
before it clears the host's bit in BI_UNRESP. Every BI that the host can
have taken was transferred before cycle m, so the reset forgets all of them
(see Host rules), and after the clear the host answers only BIs sent after
it. A late answer to a BI sent before the mark therefore cannot be taken as
the answer to a later BI with the same identifier.

After the bit is cleared by a write whose setup cycle is w, a READ_S of the
host whose ``TR_OP`` record is on the trace port in cycle w + 10 or later may
be granted again. Those with records from cycle m + 9 to cycle w + 9 have
grant 0. The filter may still record the host as a holder of lines it held
before its reset, so it may receive BIs for them, which it answers like any
other.

BI identifiers and strays
~~~~~~~~~~~~~~~~~~~~~~~~~

The engine matches a BI_ACK by its identifier against the BIs pending for the
host that sent it. A BI_ACK is a stray when its identifier names no BI pending
for that host: a late answer after a timeout, any answer from a marked host,
an answer that names a lock entry or slot of the other generation, or one
that names a BI that was never sent. A stray is dropped, logged as
``ERR_BI_STRAY`` with the host and counted. It never ends a pending BI of
another generation, so a late answer to one use of a recall slot or lock
entry cannot end the BI of its next use. A host must return the identifier
unchanged. A BI_ACK with ``recall`` set and index[6:3] not zero names no
recall slot and is a stray too.

Lines that meet
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests that meet
     - Outcome
   * - READ_S of host h and a changing operation of another host, one line
     - Lock-grant order. If the READ_S comes first and is granted, the
       change sends a BI to h and takes effect after its BI_ACK or timeout.
       If the change comes first, the READ_S reads the changed line and no BI
       is sent to h for the change
   * - READ_S response and a BI for the same line to the same host
     - They arrive in either order, on separate channels. The host rules
       make both orders safe: a response that arrives after the BI is used
       once, and a response that arrives before it is dropped with the copy
   * - EVICT and a BI for the same line to the same host
     - If the EVICT takes effect before the change's turn, the host is not
       sent a BI for it. Otherwise the BI is sent, and the host answers it
       though it has dropped the copy
   * - A request to a line that is being recalled
     - Waits for the end of the recall. A READ_S of that line counts as a
       miss in the filter and reserves no way (see Recalls)
   * - READ_S into a set in which another line's way is Recalling
     - The READ_S cannot take that way. It reserves another one, or nothing
       and is answered with grant 0. It waits for a recall only if its own
       reservation started one
   * - READ_S of lines of one set, more than the set has free ways
     - Each reservation takes a way that is neither pinned nor Recalling,
       and the READ_S that find none are answered with grant 0. Which ones
       they are depends on intake order and is free
   * - Two READ_S of one line
     - The first one taken in that finds the line without a way reserves
       one, and the READ_S behind it use that reservation
   * - BI_ACK of an earlier use of a lock entry or recall slot
     - A stray. It does not end the BI of the current use
   * - BI of one slice and BI of the other, same host
     - Not ordered. The port takes them from the slices in turn
   * - BI and a response of any request, same host
     - Not ordered

Two-line operations
-------------------

With LAM_PAIR a host can apply one operation to both lines of an aligned
128-byte block. The two lines differ only in PA[6], so they sit in different
slices, and each slice applies the operation to its own line. The pair takes
effect on both lines or on neither, and no access by any host sees one line
changed by it and the other not. Without LAM_PAIR this section does not
apply (see Build options).

Release 1.1 has no two-line operations and none of the fields, codes,
counters and register bits that they add. Its request and response messages
are 645 and 531 bits and its trace record 84 bits.

Pair messages
~~~~~~~~~~~~~

A pair is two request messages with the ``pair`` bit set that the host sends
one after the other, with no other message between them. The first half is
for the line with PA[6] = 0 and the second half, for the line with PA[6] = 1,
is the next message. The host may leave idle cycles between them. Both carry
the same tag, opcode, element type and PA[51:7]. Each half carries the byte
mask, data and PA[5:0] of its own line in the layout of the single-line
operation (see Operand placement), so the elements of a fetching pair may sit
at different offsets in the two lines.

.. list-table:: Two-line forms
   :header-rows: 1
   :widths: 30 70

   * - Opcode
     - Element types
   * - ``OP_READ``, ``OP_WRITE``
     - ignored
   * - ``OP_FETCH_ADD``
     - S32 U32 S64 U64
   * - ``OP_FETCH_FADD``
     - F32 F64
   * - ``OP_SWAP``
     - S32 U32 F32 S64 U64 F64
   * - ``OP_FETCH_MIN``, ``OP_FETCH_MAX``
     - S32 S64 U32 U64 F32 F64
   * - ``OP_CAS``
     - S32 U32 F32 S64 U64 F64, B128 with LAM_CAS128

READ_S, EVICT, FLUSH and the posted operations have no two-line form. The
two-line CAS is a double compare and swap. It compares the element of each
line with that line's compare value and stores both new values only if both
compares succeed.

A pair is answered by two responses with its tag, one from each slice, in
either order and not necessarily in consecutive cycles. Each response has
``pair`` set, ``half`` equal to the PA[6] of the line it answers, and
``applied`` set if the pair took effect. The tag is outstanding from the
cycle in which the first half leaves the port's ingress register until both
responses have been transferred, and the second half is not held for it.
Each response leaves its slice like that of a single request, and the port
does not join them.

Port checks
~~~~~~~~~~~

A message with ``pair`` set and PA[6] = 0 opens a pair, and the next message
closes it. The port takes the two as a pair only if all of these hold:

- The second message has ``pair`` set, PA[6] = 1, and the tag, opcode,
  element type and PA[51:7] of the first.
- The opcode and element type have a two-line form in this build.
- Neither half has a request error of its own, that is a misaligned
  element or poison set on a fetching operation.

If any of them fails, both messages get ``ST_REQUEST_ERR``, whatever their
PA[51:41]. So does a message with ``pair`` set and PA[6] = 1 that does not
close a pair. The message that closes a pair never opens another one,
whatever its fields. No half has an element mask to check, because the
operations with a two-line form ignore the mask or, for WRITE, take any mask.

The port decides as soon as the message after a first half is in its
ingress register. Until then the first half is not granted, so a host that
sends a first half and nothing after it holds up only itself.

A message that fails these checks is an intake error of the slice of its own
PA[6], whatever its address, and it has no effect in either slice. It is
counted in ``request_err``, and ``ERR_REQUEST`` records its own address and
host. Its response has its own tag and echoes its ``pair`` bit and, with
``pair`` set, its PA[6] in ``half``. A FLUSH among them is taken in by both
slices as two request-error halves, and its response has
``ST_REQUEST_ERR``. The message that closes a failed pair follows the tag
rule of Host requests and responses, so if it carries the first half's tag it
waits in the ingress register until the first half's response has been
transferred.

Decode and access errors of a pair are found at intake, as for a single
request. Both halves have the same PA[51:41], host and extent, and they are
checked against the same extent value (see Registers), so both get the same
status.

Admission
~~~~~~~~~

Each half waits in the port's queue for its slice. A pair is admitted when
both slices grant its halves in the same cycle, and at most one pair is
admitted per cycle. A pair is grantable in a cycle when both halves are at
the heads of their queues, none of the holds of Flow control applies to
either half in its own slice, and one of the 32 pair entries is free. A pair
holds its entry from its admission until both halves have issued their final
slots (below). A single request's head is grantable when none of the holds
applies to it.

The slice arbiters admit pairs by these rules:

- In a cycle in which a pair is grantable, one grantable pair is admitted,
  chosen in round-robin order over the hosts, unless a pair was admitted in
  the previous cycle and a single request's head is grantable in either
  slice.
- A cycle that admits a pair grants no single request in either slice. In the
  other cycles each slice grants single requests as under Flow control, and
  pair halves are not candidates.

Pairs and single requests therefore take turns when both wait. A pair that
is grantable in every cycle from cycle t on is admitted no later than cycle
t + 15, and a single request's head that is grantable in every cycle from
cycle t on is granted no later than cycle t + 31. Heads and holds are not
visible at the ports, so these bounds are checked by a monitor bound into
the arbiter.

The holds apply to the pair as a whole. In particular a pair whose extent has
an update pending is not admitted, and a pair admitted before the update went
pending is granted in both slices, so it is among the requests that the
update waits for and never among those it holds.

Slots and votes
~~~~~~~~~~~~~~~

Each half takes its slice's lock on its line like a single request, and at
its turn in the lock order a changing half sends its BIs and waits for them
as a single changing operation does (see Back-invalidation), whatever the
pair's outcome.

A READ half is a READ of its line. Its slot is its final slot, it needs no
vote and no decision, and it hands its lock over like a single READ. Both
halves are granted in one cycle, so they stand at one point of the lock order
in both slices, and a READ pair therefore sees both lines as they were at that
point (see Pair order).

A WRITE or fetching half issues two slots, a probe and a final slot. The
probe reads the line, after a fold or a fill as for any owner, and votes:

- A WRITE half votes yes. A WRITE half that misses allocates a way as an
  atomic does and fills its line in its probe, whatever its mask.
- A fetching half votes no if the line is poisoned (also by a double-bit ECC
  error that the probe finds) or, for CAS, if the compare fails, and yes
  otherwise.
- A WRITE or fetching half whose fill is answered SLVERR or DECERR votes no.
- A WRITE or fetching half whose miss waits 64 cycles for a cache way (see
  Cache replacement) gives up the wait and votes no for a retry in a probe
  that reads nothing.

The probe writes nothing to the line but the fill, a corrected single-bit
ECC error and the poison of a double-bit one, and it clears no sticky flags.
It is never the half's final slot, and the half keeps its line locked until
its final slot.

The pair is decided applied when both halves have voted yes, and not applied
as soon as either votes no. A half that voted no issues its final slot at
once. A half that voted yes issues it once its pair is decided. A half whose
pair was decided before it voted is still probed (which may fill its line)
and is then answered. A half with a decode or access error is answered by its
intake error and counts as a no vote. The final slot applies the operation if
the pair is applied and otherwise writes nothing but an ECC correction, and
it answers the host. A final slot after an applied decision always applies.
If its line has become poisoned since the probe (by a double-bit ECC error),
the line stays poisoned and Dirty, the result is still written, and the
response has poison 1. A CAS half then stores its new value whatever its
compare and answers ``match`` 1. A WRITE half's final slot writes as a single
WRITE does, so a full mask clears the poison, and its response has poison 0.

lam_pair takes one vote from each slice in a cycle. Votes that arrive in one
cycle count ahead of a withdrawal in that cycle, so a withdrawal decides only
a pair that they leave undecided.

A half that has voted yes and waits for its decision withdraws while its
slice holds its cache set (see Cache replacement), unless its pair has been
decided. It then counts as a no vote for a retry.

A pair whose lines are both cached, and that meets no other request in
either slice's cache set while it is in flight, is never answered
``ST_RETRY``. A pair sent again after ``ST_RETRY`` can be answered
``ST_RETRY`` again while other traffic keeps its cache set locked, and the
engine gives no bound on the number of retries.

Outcomes
~~~~~~~~

A pair is applied if both halves vote yes. Each half is then answered as its
single-line operation would be on its line (see Results), ``applied`` is 1
and, for CAS, ``match`` is 1 in both responses. A READ half whose memory read
fails has ``ST_MEM_ERR`` and poison 1, like a single READ, and its pair is
still applied. A READ pair is therefore applied unless it has an intake
error.

A pair that is not applied changes neither line. Each half leaves its line's
data, poison, state and sticky flags as they were, except for what its probe
wrote and for poison from a double-bit ECC error that a slot finds. Both
responses have ``applied`` 0, ``match`` 0 and flags 0. A half that voted no is
answered by its own vote, and a half that voted yes by its partner's. This
holds also for a half whose probe came after the decision:

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Vote
     - Status
     - data and poison
   * - No, intake error
     - That status
     - 0
   * - No, line poisoned at the probe
     - ``ST_OK``
     - Old element, poison 1
   * - No, fill answered SLVERR or DECERR
     - ``ST_MEM_ERR``
     - 0, poison 1
   * - No, CAS compare failed
     - ``ST_OK``
     - Old element, poison 0
   * - No, for a retry (waited for a cache way, or withdrew)
     - ``ST_RETRY``
     - 0
   * - Yes, partner's CAS compare failed
     - ``ST_OK``
     - Old element, poison of the line at the final slot
   * - Yes, partner voted for a retry
     - ``ST_RETRY``
     - 0
   * - Yes, any other no vote of the partner
     - ``ST_NOT_APPLIED``
     - Old element (0 for WRITE), poison of the line at the final slot (0 for
       WRITE)

A failed double compare and swap thus returns both old elements with
``match`` 0 in both responses. Both halves of a pair with an intake error get
the same status. The status of a response depends only on the two votes, not
on which half voted first.

No error class is added. Messages that fail the port's checks are logged as
``ERR_REQUEST``, and the memory and ECC errors of halves are logged and
counted as those of single requests. BUILD shows the option, and four
counters of each slice count pairs (see Registers).

Pair order
~~~~~~~~~~

Each slice takes in requests in grant order, and the two halves of a pair are
granted in one cycle, so a pair takes its place in the lock orders of both
lines at once. Two pairs on one block, neither with an intake error, have
their ``TR_OP`` records in the same order in both slices. A half with an
intake error takes no lock entry and leaves through its slice's error queue,
so its record can come before or after the record of another pair's half on
the same line. Such a pair changes neither line, and a checker replays each
of its halves alone instead of holding the line for the other half. More
generally, the two slices' ``TR_OP`` records,
with the two records of each pair taken as one step, can be merged into one
order that keeps the order of the records of each line and puts a request or
pair whose
response (for a pair, both responses) was transferred before another was
accepted (for a pair, its first half) ahead of that other one. Every access
therefore sees both lines of a pair as before it or both as after it, and a
READ pair returns both lines as they were at one point of that order. The
order of one slice's records of different lines need not be kept: a half
that gives up its way wait, or has an intake error, can issue its final slot
ahead of the final slot of an earlier pair on another line of its slice.

Pairs are non-posted, so a FLUSH does not wait for them (see Ordering).

Trace
~~~~~

Each half's slots carry ``pair`` 1 and the number of its pair entry in
``pair_entry``. The entry is taken at admission and is free again once both
halves have issued their final slots, and every record of one use of an entry
appears on the trace port before any record of its next use. A half has
exactly one ``TR_OP`` record, at its final slot. A WRITE or fetching half
without an intake error has exactly one ``TR_PROBE`` record ahead of it, for
its probe, whatever the probe voted. A READ half and a half with an intake
error have no ``TR_PROBE`` record. Fold records ahead of a probe, writebacks
and poison rewrites have ``pair`` 0. A message that fails the port's checks
is not part of a pair, and its record has ``pair`` 0.

A checker replays a pair as follows:

- It joins the two ``TR_OP`` records by ``pair_entry``, host and tag.
- It replays each line in its slice's order and computes each half's vote
  from the value of its line at the half's ``TR_PROBE`` record. No record of
  another request's slot on the line lies between a half's ``TR_PROBE`` and
  ``TR_OP`` records, other than a FLUSH walk's writeback of the line or the
  record of a request with an intake error.
- It holds the replay of each line at a half's ``TR_OP`` record until the
  other half's record has appeared, then expects ``applied`` 1 in both
  records if both votes are yes (for a READ pair, unless it has an intake
  error), applies both halves if so, and checks both responses by the table
  above.
- A half's memory read is at its ``TR_PROBE`` record, and a WRITE half never
  writes memory directly.

Latency
~~~~~~~

On an idle engine, with both lines cached, plain and without holders, a pair
whose second half is accepted in cycle a has both responses valid by cycle
a + 17 for READ and by a + 29 for WRITE, the fetching operations and CAS.
These are rules for the RTL. A WRITE or fetching half holds its line until
its final slot, so the next request to that line waits at least until the
pair is decided.

Reset
~~~~~

A reset drops the pairs in flight with the other requests, clears the pair
entries, and drops a first half that waits at its port for the message after
it. The first message with ``pair`` set after the reset must therefore be a
first half.

AXI4 manager
------------

Each slice has an AXI4 manager with 512-bit data. Both address one memory,
and the interleave keeps their lines disjoint.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ARID
     - Read slot, 0 to 63
   * - AWID
     - Write slot, 0 to 33
   * - AxADDR
     - PA[40:6] << 6 (41 bits)
   * - AxLEN, AxSIZE, AxBURST
     - 0, 6 (64 bytes), INCR
   * - WSTRB
     - The WRITE's byte mask, or all ones for writebacks and poison rewrites
   * - WLAST
     - 1
   * - WUSER
     - Poison of the line
   * - RUSER
     - Poison of the line in memory
   * - RREADY, BREADY
     - Low in reset, high from the third clock edge after ``rst_n`` is
       released

The payloads are packed structs, the first field most significant. There
are no AxPROT, AxCACHE, AxLOCK, AxQOS, AxREGION, AxUSER or BUSER fields, and
memory is to take their AXI defaults.

.. list-table:: AXI payloads
   :header-rows: 1
   :widths: 22 78

   * - Struct
     - Fields
   * - ``lam_axi_ax_t`` (60 bits), AW and AR
     - id [59:54], addr [53:13], len [12:5], size [4:2], burst [1:0]
   * - ``lam_axi_w_t`` (578 bits)
     - data [577:66], strb [65:2], last [1], user [0]
   * - ``lam_axi_b_t`` (8 bits)
     - id [7:2], resp [1:0]
   * - ``lam_axi_r_t`` (522 bits)
     - id [521:516], data [515:4], resp [3:2], last [1], user [0]

The manager guarantees:

- At most 64 reads and 34 writes outstanding, each with its own ID.
- A WRITE miss or poison rewrite, which holds its line's lock, takes a write
  slot only while more than two are free, so at most 32 of them are
  outstanding. Eviction and FLUSH walk writebacks, which hold no lock, take
  any free slot, so all 34 writes can be writebacks. A reissue keeps the
  slot and AWID of the write it repeats.
- Accesses to one line reach memory in the order in which the manager
  reserved their slots. An AW is sent only when no earlier write or read of
  its line is outstanding, and an AR only when no earlier write of its line is
  outstanding. So there is never an AR of a line while a write of it is
  outstanding, and never an AW while a read or write of it is outstanding.
- Each W beat is sent with or after its AW, and W beats follow AW order.

It assumes of memory:

- Any latency, and responses in any order across IDs.
- RRESP and BRESP of OKAY or EXOKAY are success, SLVERR and DECERR are
  errors. RLAST is ignored.
- One poison bit per line, returned on RUSER. A write with all 64 strobes set
  replaces the stored poison with WUSER. A write with any strobe clear ORs
  WUSER into it.
- A write answered with SLVERR or DECERR leaves the line's data and poison
  unchanged.
- Every R and B carries the ID of a read or write that is outstanding. A
  response with any other ID is a protocol error. The manager accepts it and
  drops it without effect, unless its ID belongs to an AR or AW that is
  still waiting for its handshake. That is the ID of the AR or AW being
  presented, or of the next one, which the manager has already chosen. Such
  a response is taken as the response of that read or write, and the
  outcome is not specified.

Registers
---------

APB4 subordinate, 32-bit registers at the byte offsets below. Accesses
complete with no wait state, except the extent window. An access to an offset
not in the table, or with ``apb_paddr[1:0]`` not zero, completes with
``apb_pslverr`` high, reads 0 and writes nothing. Writes to read-only
registers and words are ignored without error. Bits not listed for a
register read 0 and are ignored on write. A register write takes effect at
the end of the access's setup cycle (``apb_psel`` high, ``apb_penable``
low), and a read returns the value in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 62

   * - Offset
     - Name
     - Access
     - Contents (reset value 0 unless stated)
   * - 0x0000
     - ID
     - RO
     - [31:8] 0x4C414D (ASCII "LAM"), [7:4] major and [3:0] minor version,
       so 0x4C414D12 for version 1.2
   * - 0x0004
     - BUILD
     - RO
     - [0] LAM_COMBINE, [1] LAM_HALF, [2] LAM_ECC, [3] LAM_CAS128,
       [4] LAM_BI, [5] LAM_PAIR, [31:16] cache lines per slice (256 or 64)
   * - 0x0008
     - STATUS
     - RO
     - [0] extent table clear done (reads 1, because no access completes
       before the clear), [8] slice 0 contained, [9] slice 1 contained
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - [9:0] bit c set by every error of class c from either slice
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - [9:0] enable per class. Bits 8 and 9 read 0 without LAM_BI
   * - 0x0018
     - FFLAGS0
     - W1C
     - [4:0] sticky flags of lines evicted from slice 0: nv [4], dz [3],
       of [2], uf [1], nx [0]
   * - 0x001C
     - FFLAGS1
     - W1C
     - As FFLAGS0, for slice 1
   * - 0x0020
     - BI_TIMEOUT
     - RW
     - [15:0] BI timeout in cycles, reset value 1024. A value of 0 acts as 1
   * - 0x0024
     - BI_UNRESP
     - W1C
     - [7:0] host h marked unresponsive, set when a BI to h times out
   * - 0x0100 + 16c
     - ERR_LOG c
     - RW, RO
     - Error record of class c (0 to 9), four words, below
   * - 0x0200 + 0x80s + 4i
     - COUNTER s, i
     - RW
     - Event counter i of slice s, below
   * - 0x8000 + 4e
     - EXTENT e
     - RW
     - [7:0] host mask, [8] atomics enable for extent e (0 to 8191)

Error classes are those of ``lam_err_class_e``:

===  ==================  ================================================
c    Class               Reported for
===  ==================  ================================================
0    ``ERR_DECODE``      ``ST_DECODE_ERR`` response
1    ``ERR_ACCESS``      ``ST_ACCESS_ERR`` response
2    ``ERR_REQUEST``     ``ST_REQUEST_ERR`` response
3    ``ERR_MEM_READ``    Read return with SLVERR or DECERR
4    ``ERR_MEM_WRITE``   WRITE miss with SLVERR or DECERR
5    ``ERR_WRITEBACK``   Writeback attempt with SLVERR or DECERR
6    ``ERR_ECC_CORR``    Single-bit cache ECC error
7    ``ERR_ECC_UNCORR``  Double-bit cache ECC error
8    ``ERR_BI_TIMEOUT``  BI timed out
9    ``ERR_BI_STRAY``    BI_ACK that names no pending BI
===  ==================  ================================================

Without LAM_BI, BI_TIMEOUT, BI_UNRESP, classes 8 and 9 and counters 17 to
21 read 0 and ignore writes, and their offsets stay mapped. The same holds for
counters 22 to 25 without LAM_PAIR.

Each ERR_LOG record keeps the first error of its class since it was last
cleared. A slice reports at most one error of each class per cycle. If both
slices report one in the same cycle, slice 0's is kept. A record does not
change while VALID reads 1, so its words can be read in any order. After
VALID is cleared by a register write, HOST and ADDR keep the old record until
the next error of the class.

===========  ======  ==============  =====================================
Offset       Access  Word            Contents
===========  ======  ==============  =====================================
+0x0         RW      VALID           [0] valid. Writing 1 to [0] clears
                                     the record
+0x4         RO      HOST            [2:0] host
+0x8         RO      ADDR_LO         addr[31:0]
+0xC         RO      ADDR_HI         [19:0] addr[51:32]
===========  ======  ==============  =====================================

For request errors the address is the request's full PA. For memory and ECC
errors and for ``ERR_BI_TIMEOUT`` it is the line address << 6, and for
``ERR_BI_STRAY`` it is 0. The host is the requester's for classes 0 to 4, the
host that timed out or sent the BI_ACK for classes 8 and 9, and not specified
for classes 5 to 7.

A slice reports at most one BI error per cycle. The BIs that time out
together in a slice belong to one owner or recall, so they are for one line.
Every host among them is marked, and the record gives the lowest-numbered one
with that line. When several stray BI_ACKs reach a slice in one cycle, the
record gives the lowest-numbered host. A stray whose BI_ACK is transferred in
the cycle before a timeout of its slice is counted but neither logged nor
raised in IRQ_STATUS, because the timeout is reported in its place.

BI_TIMEOUT is read by each BI request, so a write changes the timeout of BIs
requested after it and not of those already pending. BI_UNRESP is set by the
engine and cleared only by software, which must reset the host first (see
Unresponsive hosts).

Each slice has 26 counters, one per field of ``lam_slice_evt_t`` in
declaration order, at 4-byte steps from 0x200 + 0x80s. Offsets 0x268 to
0x27F and 0x2E8 to 0x2FF are unmapped. A counter is 32 bits, wraps, and is
set by a write. A read whose setup cycle is four or more cycles after the
block became idle (see Terms) sees every event, once the BI events still
waiting in the slices (below) have been added.

===  ===================  ==============================================
i    Counter              Counts
===  ===================  ==============================================
0    ``request``          Requests and FLUSH halves taken in by the slice,
                          intake errors included
1    ``decode_err``       ``ST_DECODE_ERR`` requests and FLUSH halves
2    ``access_err``       ``ST_ACCESS_ERR`` responses
3    ``request_err``      ``ST_REQUEST_ERR`` responses
4    ``hit``              ``TR_OP`` records with no intake error, miss 0
                          and a status other than ``ST_RETRY``. A waiter
                          served from the line that a fill installed is a
                          hit, and so is every EVICT
5    ``miss``             ``TR_OP`` records with miss 1
6    ``eviction``         Victims that held a line, Clean ones too. Taking
                          an Invalid way is not counted
7    ``writeback``        ``TR_WRITEBACK`` and ``TR_POISON_WB`` records.
                          Reissues are not counted
8    ``fold``             ``TR_FOLD`` records and fold-and-writeback slots,
                          also those that find a double-bit ECC error and
                          make no fold
9    ``lock_full``        Cycles in which intake waits for a lock entry
10   ``set_hold``         Cache set holds raised (see Cache replacement)
11   ``ecc_corr``         Slots that found single-bit ECC errors only
12   ``ecc_uncorr``       Slots that found a double-bit ECC error
13   ``mem_read_err``     Read returns with SLVERR or DECERR
14   ``mem_write_err``    WRITE misses with SLVERR or DECERR
15   ``writeback_err``    Writeback attempts with SLVERR or DECERR, first
                          attempts and reissues
16   ``contained``        Entries into containment (0 or 1)
17   ``bi_sent``          BIs of the slice taken by the host ports, also
                          one that its host's mark withdraws before it is
                          valid
18   ``bi_timeout``       Hosts marked by the slice's timeouts, one for
                          each host whose BI timed out
19   ``bi_stray``         Stray BI_ACKs whose identifier names the slice
20   ``recall``           Recalls started with hosts to send BIs to, by
                          reservations and extent walks
21   ``grant_refused``    ``TR_OP`` records of READ_S with no intake
                          error and grant 0
22   ``pair_admitted``    Halves of admitted pairs taken in by the slice,
                          intake errors included
23   ``pair_applied``     ``TR_OP`` records with pair 1 and applied 1
24   ``pair_failed``      ``TR_OP`` records with pair 1 and applied 0
25   ``pair_retry``       ``TR_OP`` records with ``ST_RETRY``
===  ===================  ==============================================

Counters 22 to 25 are at offsets 0x258 to 0x264 for slice 0 and 0x2D8 to
0x2E4 for slice 1. Each slice counts the halves on its own lines, so once the
block is idle both slices show the same four counts, and ``pair_admitted`` is
the sum of ``pair_applied`` and ``pair_failed``. Messages that fail the pair
checks of their port are not part of a pair and are counted only in
``request`` and ``request_err``.

Counters 17 to 21 are at offsets 0x244 to 0x254 for slice 0 and 0x2C4 to
0x2D4 for slice 1. A recall sends one BI to each of its hosts that is not
marked, all with one slot and generation, so with no host marked each recall
counted shows at the ports. A host marked by a timeout is counted once,
and its other BIs that end with the mark are not counted. It can be counted
by both slices when both time it out before the mark reaches the second.
A slice can take BIs from several host queues, time out several hosts and
see several strays in one cycle, but it adds at most one of each to its
counters a cycle. It keeps a count of those still to be added, so every
event is counted, a burst a cycle per event later. The counts of strays and
of timed-out hosts not yet added hold at most 255, and events beyond that are
not counted. Only strays can reach it in practice.

Events and errors reach the registers a fixed number of cycles after the
slice sees them. The table gives, for each, the port event it is tied to
and the first cycle in which a read returns the update. These delays are
exact, except that the BI events of a burst follow one a cycle. An error
updates its counter, IRQ_STATUS, its ERR_LOG record and ``irq`` in the same
cycle. A timeout sets its host's BI_UNRESP bit one cycle earlier.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Update
     - Tied to
     - First read that sees it
   * - ``hit``, ``miss``, ``writeback``, ``fold``, ``grant_refused``,
       ``pair_applied``, ``pair_failed``, ``pair_retry``
     - The record counted (``TR_WRITEBACK`` for a fold-and-writeback slot)
     - Second cycle after the record
   * - FFLAGS s, flags of an eviction
     - Its ``TR_WRITEBACK`` record
     - The cycle after the record
   * - ``ecc_corr``, ``ecc_uncorr``, classes 6 and 7
     - The record of the slot that found the error
     - Second cycle before the record
   * - ``mem_read_err``, class 3
     - The R transfer
     - Fourth cycle after the R transfer
   * - ``mem_write_err``, ``writeback_err``, classes 4 and 5, and
       ``contained``
     - The B transfer (of the failed reissue for ``contained``)
     - Fourth cycle after the B transfer
   * - ``request``, ``pair_admitted``
     - Intake
     - Third cycle after intake
   * - ``decode_err``, ``access_err``, ``request_err``, classes 0 to 2
     - Intake
     - Fourth cycle after intake, one cycle later for each cycle from intake
       on in which intake waits for a lock entry
   * - ``lock_full``
     - A cycle in which intake waits
     - Third cycle after it
   * - ``eviction``, ``set_hold``
     - The choice of a victim, the raise of a hold
     - Third cycle after it
   * - ``bi_sent``
     - The BI is first valid at its port, or would be but for its host's mark
     - Third cycle after it
   * - BI_UNRESP
     - The timeout (cycle q + T + 2 or later, see Timeouts)
     - Third cycle after it
   * - ``bi_timeout``, class 8
     - The timeout
     - Fourth cycle after it
   * - ``bi_stray``, class 9
     - The BI_ACK transfer
     - Fifth cycle after the transfer
   * - ``recall``
     - The recall's BI request
     - Second cycle after it, which is no later than the second cycle before
       its first BI is valid at a port

Intake, the choice of a victim, a set hold, a BI request and a timeout are
not shown at the ports (see Timeouts for the bounds).
A request accepted in cycle 0 while the block is idle is taken in in cycle 2,
so it is counted in ``request`` from cycle 5 and an intake error is in the
registers from cycle 6. Under traffic, intake can come later. An intake
error then still reaches the registers before its own trace record, and a
victim is counted before the record of the miss that chose it.

A register write whose setup cycle is the cycle before the first read that
sees an update meets that update. The outcome is:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - In one cycle
     - Outcome
   * - IRQ_STATUS bit c written 1, and a new error of class c
     - The bit stays set
   * - FFLAGS s bit written 1, and an eviction's flag with that bit
     - The bit stays set
   * - ERR_LOG c VALID written 1, and a new error of class c
     - The new error is recorded and VALID stays 1
   * - A counter written, and its event
     - The written value. The event is not counted
   * - BI_UNRESP bit h written 1, and a timeout of host h
     - The bit stays set

The extent window reads and writes one 32-bit word per extent. Bits [31:9]
read 0 and are ignored on write. After reset all extents read 0 (no host,
atomics disabled). A read takes between 1 and 8 wait states, until the slice
0 RAM copy is read. A write holds ``apb_pready`` low until the update takes
effect, in these steps:

#. The arbiters stop granting requests whose address is in the extent. A
   FLUSH is held by its base address only, so one whose range merely covers
   the extent is not held. A held request holds the later requests of its
   host to that slice. A pair in the extent is held as a whole, and a pair
   admitted before the update went pending has both halves granted, so both
   are noted in the next step.
#. Once no granted request of the extent waits to be taken in, each slice
   notes every request it has taken in, of any extent and any host, whose own
   trace record (``TR_OP``, or ``TR_FLUSH`` for a FLUSH half) has not yet
   appeared.
#. When all of those records have appeared, both RAM copies are written and
   the access completes. With LAM_BI, an update whose new host mask clears a
   bit of the old one first walks the snoop filter of each slice (below), and
   the copies are written once both walks are done.

The write does not wait for responses to be taken by the hosts, nor for the
write response of a WRITE miss, whose record comes with its data. It does
wait for misses that are waiting for memory and for FLUSHes in progress,
which have their record at completion, so no bound on its wait states is
given. See Ordering for what requests see.

The walk recalls the removed hosts' copies of the extent's lines. Each slice
stops intake and reads its filter one set per cycle, from set 0, for 512
cycles (64 in the layout build). For every line of the extent that the filter
records with a removed host that is not marked, it starts a recall that sends
BIs with ``recall`` set to those hosts alone. A line whose removed hosts are
all marked loses them from its record without a BI. The walk waits at a set
when it needs a recall slot and all eight are busy, and while a way of the
set that holds a line of the extent is pinned. A pinned way arises from a
WRITE miss waiting for its write response or a READ or READ_S miss waiting
for its poison rewrite. A way that is Recalling for a reservation is passed
over, because that recall removes every holder of its line. Once the walk has
read the last set and started its last recall, the slice takes in requests
again. The walk is done when every recall of a line of the extent has ended,
its own and any reservation recall started before it.

An update that removes hosts therefore holds each slice's intake for at least
512 cycles, plus the waits for pinned ways and for recall slots, about three
cycles for each recall that the walk starts, and every cycle in which a
request held at intake reads its set again. A wait for
a slot lasts up to a BI timeout when a removed host does not answer. Every BI of the walk is
answered or timed out before the access completes, and a removed host keeps
no copy of a line of the extent after that unless it is marked. An update
that removes no host has no walk.

Commit trace
------------

Each slice emits one record per data-pipeline slot, at most one per cycle.

.. list-table:: lam_trace_t (91 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``pair``
     - [90]
     - The slot is a probe or final slot of a half of an admitted pair
   * - ``pair_entry``
     - [89:85]
     - With ``pair`` set, the pair's entry (see Two-line operations). 0
       otherwise
   * - ``applied``
     - [84]
     - The response's ``applied`` bit in a ``TR_OP`` record. 0 in other
       records
   * - ``kind``
     - [83:81]
     - ``lam_trace_kind_e``
   * - ``host``
     - [80:78]
     - Requesting host
   * - ``tag``
     - [77:70]
     - Request tag
   * - ``op``
     - [69:66]
     - Request opcode
   * - ``etype``
     - [65:62]
     - Request element type, or the accumulator's data format for a fold
   * - ``line``
     - [61:27]
     - PA[40:6]
   * - ``seq``
     - [26:11]
     - Intake sequence number of the slice, +1 per request taken in, wraps.
       The first request taken in after reset has 0
   * - ``status``
     - [10:8]
     - ``lam_status_e``
   * - ``miss``
     - [7]
     - The slot's data came from or went to memory
   * - ``poison``
     - [6]
     - The response's poison bit. For a WRITE with miss 1, the poison sent
       to memory (WUSER)
   * - ``grant``
     - [5]
     - The response's grant bit. 0 in every record but the ``TR_OP`` of a
       granted READ_S
   * - ``flags``
     - [4:0]
     - See below

.. list-table:: Record kinds
   :header-rows: 1
   :widths: 18 36 46

   * - Kind
     - Emitted for
     - Fields
   * - ``TR_OP`` (0)
     - Each accepted request except FLUSH, once, at its slot (for a half of
       a pair, its final slot)
     - All from the request and its response. For a WRITE miss the record
       appears when the data is sent to memory, and its status is the intake
       status (the response may still get ``ST_MEM_ERR``). An intake error
       has miss 0
   * - ``TR_FOLD`` (1)
     - A fold slot ahead of a request that needs it
     - line, etype, poison, and the flags of the fold. host, tag, op, seq,
       status and miss are zero. Poison is 1 only when the fold found a
       double-bit ECC error, and the fold is then not made (flags 0)
   * - ``TR_WRITEBACK`` (2)
     - Eviction of a dirty or accumulating line, and FLUSH walk writebacks.
       A fold-and-writeback slot emits only this record
     - line, miss 1, poison = WUSER, flags = the sticky flags leaving the line
       (including its fold's). host, tag and op are the FLUSH's for a walk
       writeback, else zero (op 0 marks an eviction). etype, seq and status
       are zero
   * - ``TR_FLUSH`` (3)
     - Each slice's half of a FLUSH, whatever its status
     - The FLUSH's fields, that half's status and flags
   * - ``TR_POISON_WB`` (4)
     - The poison rewrite after a READ miss error
     - host, tag and line of the READ, miss 1, poison 1. op, etype, seq,
       status and flags are zero
   * - ``TR_PROBE`` (5)
     - The probe of a WRITE or fetching half of a pair, whatever it votes
     - host, tag, op, etype, line, seq, pair and pair_entry of the half.
       miss 1 if the probe is the line's fill, and status ``ST_MEM_ERR`` if
       that fill was answered with an error, else ``ST_OK``. poison is the
       line's after the probe. grant, flags and applied are zero. A probe
       that gave up its way wait has miss 0 and status ``ST_RETRY``

A clean victim is dropped without a record. A request's ``TR_OP`` record
appears on the trace port no later than the cycle in which its response is
valid at the host port. Records of one slice are in the order in which
their slots issued, and the two slices are not ordered against each other.
A writeback reissue and a miss that waits for a victim have no record.

A checker replays each slice's records in order on a model of the lines and
of memory:

- ``TR_OP`` gives the expected response from the line's value (from memory
  when miss is 1). A WRITE with miss 1 writes memory directly, with the
  partial-strobe poison rule, unless its write response fails. Nothing else
  reaches that line before the write response, so the checker may replay the
  record when the response arrives.
- ``TR_OP`` of a READ_S with grant 1 makes its host a holder of the line,
  and the host's copy holds the value the record read. ``TR_OP`` of an EVICT
  changes no value. See Back-invalidation for the holders and the BIs that
  the checker expects around a changing operation's record.
- ``TR_FOLD`` marks where the accumulator is rounded.
- ``TR_WRITEBACK`` and ``TR_POISON_WB`` mark when memory receives the line's
  value and poison. A writeback of an accumulating line folds it first. If
  that write is answered with an error, the reissue gives memory the same
  data with poison 1, unless it fails too.
- A line that is dirty in the model must have been written back before a
  record with miss 1 reads it again.
- ``TR_PROBE`` changes no value. The two ``TR_OP`` records of a pair are
  replayed as under Two-line operations.

Build options
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Option
     - Effect when off
   * - LAM_COMBINE
     - No accumulation and no fold. FADD_P on F32, BF16 and F16 rounds each
       add in the storage format. No ``TR_FOLD`` record is emitted
   * - LAM_HALF
     - FADD_P.BF16 and FADD_P.F16 get ``ST_REQUEST_ERR``
   * - LAM_ECC
     - No SECDED on cache data. The ECC counters and log classes stay zero
   * - LAM_CAS128
     - CAS.B128 gets ``ST_REQUEST_ERR``
   * - LAM_BI
     - READ_S and EVICT get ``ST_REQUEST_ERR``. ``bi_valid`` and
       ``bi_ack_ready`` are held low, so no BI_ACK is ever transferred and a
       host must not present one. Every response and trace record has grant
       0. The BI registers, log classes and counters are left out (see
       Registers)
   * - LAM_PAIR
     - Every message with ``pair`` set gets ``ST_REQUEST_ERR`` on its own,
       whatever its PA[51:41], and its response echoes ``pair`` and
       ``half``. The second half of a pair then waits for the first half's
       response like any request with an outstanding tag. ``applied`` and
       the trace's pair fields are 0, no ``TR_PROBE`` record is emitted, and
       the pair counters are left out (see Registers)

The default build has all options on and the minimal build all off.
The tested builds also turn each option off alone (the builds without LAM_BI
and LAM_PAIR are no_bi and no_pair). All of them have 256 cache lines per
slice and, with LAM_BI, 512 filter sets per slice. The 64-line size, with 64
filter sets, is used only for the layout of one slice.
