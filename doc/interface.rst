Lamprey-AMO interface specification
===================================

Lamprey-AMO executes atomics, floating-point reductions and plain line
accesses for eight hosts in front of one pooled memory. A host sends a request
on its port. The request is steered by PA[6] to one of two slices, checked
against the extent table, ordered with the other accesses to its 64-byte line
by the slice's lock table, executed on the slice's atomic cache and answered
on the same host port. Each slice reaches memory through an AXI4 manager.
Software sees an APB4 register block, and the testbench sees a commit trace of
the data-pipeline slots of each slice.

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
     - Request payload (645 bits each)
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
     - Response payload (530 bits each)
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
     - Commit-trace record (83 bits each)
   * - ``irq``
     - out
     - 1
     - Level, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

The valid/ready channels follow the AXI rules: a transfer happens in a cycle
with valid and ready high, valid never waits for ready, and a payload is held
stable while valid is high and ready low. The trace has no ready.

There is one clock and one reset. ``rst_n`` is asserted asynchronously and
released through a synchronizer inside the block. While it is asserted all
valid outputs, ``host_req_ready``, ``apb_pready``, ``axi_rready``,
``axi_bready`` and ``irq`` are low. After release the extent table is cleared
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
       rewrites and FLUSH completions have slots of their own. The eviction or
       walk writeback of an Accumulating line folds and writes it in one
       slot, the fold-and-writeback slot
   * - Trace records
     - ``TR_OP``, ``TR_FOLD``, ``TR_WRITEBACK``, ``TR_FLUSH`` and
       ``TR_POISON_WB``, see Commit trace
   * - Lock entry, owner, waiter
     - A line with requests taken in and not finished has a lock entry in its
       slice. The first request taken in for a line without an entry becomes
       its owner, and later ones become waiters in intake order. Intake-error
       requests and FLUSH take no lock entry
   * - Lock grant
     - The owner passes the lock to the next waiter when its own slot issues.
       A WRITE miss passes it at its write response, and a READ miss
       answered with an error at the poison rewrite's last write response
       (the reissue's, if the first attempt fails). The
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
   * - Build options
     - LAM_COMBINE, LAM_HALF, LAM_ECC and LAM_CAS128, see Build options
   * - Idle
     - No request accepted at a host port and not yet answered there, no AXI
       transaction outstanding and no APB access in progress

Host requests and responses
---------------------------

Packing follows SystemVerilog packed struct order, the first field most
significant.

.. list-table:: lam_host_req_t (645 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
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

.. list-table:: lam_host_rsp_t (530 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - [529:522]
     - Tag of the request
   * - ``status``
     - [521:519]
     - ``lam_status_e``
   * - ``poison``
     - [518]
     - The value read or operated on was poisoned
   * - ``match``
     - [517]
     - CAS compare succeeded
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
       with atomics disabled
   * - ``ST_REQUEST_ERR``
     - 3
     - Opcode or type not legal or not in this build, misaligned element,
       partly masked element, poison set on an op other than WRITE, READ or
       FLUSH
   * - ``ST_MEM_ERR``
     - 4
     - The request's own memory access got SLVERR or DECERR

The checks are made at intake in the order decode, request, access, and the
first failing one gives the status. These three are the intake errors. A
request with an intake error takes no lock, has no effect on the cache, memory
or sticky flags, and its response has data, poison, match and flags zero.
``ST_MEM_ERR`` is not an intake error. A request answered with it was ordered
and executed like any other, and its response is given under Poison and
errors. Codes 5 to 7 are never returned.

A host may have many requests outstanding, each with a tag. A tag is
outstanding from the cycle its request leaves the port's ingress register
(see Flow control) until its response is transferred. A request whose tag is
outstanding is not rejected. It is accepted and held in the ingress register,
so ``host_req_ready`` stays low and the host's later requests wait, until the
cycle after the earlier response has been transferred. Responses are matched
by tag. The hit path takes 15 cycles: a request accepted in cycle 0
to a cached line with no other traffic has its response valid in cycle 15.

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

Opcodes 13 to 15 and the pairs not listed get ``ST_REQUEST_ERR``. So do
CAS.B128 without LAM_CAS128 and FADD_P.BF16 or FADD_P.F16 without LAM_HALF.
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

READ, WRITE and the posted ops address a whole line, and addr[5:0] is
ignored.

- READ returns the 64 bytes of the line.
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
   * - READ
     - The line
     - 0
     - Line's sticky flags, which are cleared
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

The response's poison bit is set for a READ, fetching op or posted op whose
line is poisoned, and is 0 for WRITE, FLUSH and intake errors. The request's
poison bit is used only by WRITE. READ and FLUSH ignore it. The compare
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
accumulating line except a FADD_P of the line's data format, and before its
writeback. FADD_P.F64, FADD_P of one of the other two widened formats (F16 on
a BF16 line, for example), integer posted ops, READ, WRITE and fetching ops
therefore fold first. FADD_P of the same format continues to accumulate. The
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
  them. READ returns the sticky flags and clears them. WRITE leaves them.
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
       format, or its eviction or walk writeback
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
   * - Non-posted requests of a host (READ, WRITE, fetching ops), then a
       FLUSH of that host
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
   * - READ, WRITE, FETCH_ADD, SWAP, FETCH_MIN, FETCH_MAX (integer and FP),
       CAS, ADD_P, MIN_P, MAX_P
     - Can take effect one cycle later
   * - FETCH_FADD, FADD_P of any format, and the fold made ahead of a request
     - Takes effect at least four cycles later

A stream of FP adds to one line is therefore served at no more than one
operation every four cycles, however many hosts send it. The spacing applies
per line, and requests to other lines of the slice are served in between.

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
port.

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
  in a cycle in which an extent RAM copy is written, and while its
  queue of intake-error slots is nearly full.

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
that misses allocates one when the slice chooses its victim. A way has room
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
until a WRITE, fetching op or posted op reaches it.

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
Filling, Folding or Evicting, and not being written back by a FLUSH walk.
Intake-error requests neither take a lock entry nor touch the tree. If
one of them holds no line, the lowest-numbered such way is taken. Otherwise
the tree is followed from node 0, and at each node the side that the node
points to is taken unless that side holds no candidate way. A miss that finds
no candidate waits and tries again, with no record. Once it has waited 64
cycles it raises a hold on its cache set (counted in ``set_hold``), and the
arbiter grants no request to that set until the miss has its way. A Dirty or
Accumulating victim is written back (``TR_WRITEBACK`` with op 0) and a Clean
one is dropped without a record.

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

When a FLUSH writeback fails, its line is still cached, because a Clean line
being written back is never chosen as a victim. If the line is still Clean,
it becomes Dirty again with its poison bit unchanged, because it is the only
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
of the two. A half has ``ST_OK``, ``ST_MEM_ERR`` or ``ST_DECODE_ERR``, and
poison 0. The response status is ``ST_DECODE_ERR`` if the halves have it
(both do), else ``ST_MEM_ERR`` if either half has it, else ``ST_OK``. The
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
its response valid.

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
       so 0x4C414D10 for version 1.0
   * - 0x0004
     - BUILD
     - RO
     - [0] LAM_COMBINE, [1] LAM_HALF, [2] LAM_ECC, [3] LAM_CAS128,
       [4] LAM_BI, [31:16] cache lines per slice (256 or 64)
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
     - [15:0] cycles a BI may wait for its BI_ACK, reset value 1024. A
       value of 0 acts as 1
   * - 0x0024
     - BI_UNRESP
     - W1C
     - [7:0] bit h set when a BI to host h times out in either slice. A
       timeout in the cycle of a clear leaves the bit set
   * - 0x0100 + 16c
     - ERR_LOG c
     - RW, RO
     - Error record of class c, four words, below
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
8    ``ERR_BI_TIMEOUT``  BI not answered within BI_TIMEOUT cycles
9    ``ERR_BI_STRAY``    BI_ACK that names no pending BI of its host
===  ==================  ================================================

Without LAM_BI, BI_TIMEOUT, BI_UNRESP, classes 8 and 9 and counters 17 to
21 read 0 and ignore writes, and their offsets stay mapped.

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

For request errors the address is the request's full PA. For memory, ECC and
BI timeout errors it is the line address << 6, and for a stray BI_ACK it is
0. The host is the requester's for classes 0 to 4, the BI's or BI_ACK's for
classes 8 and 9, and not specified for classes 5 to 7.

Each slice has 22 counters, one per field of ``lam_slice_evt_t`` in
declaration order, at 4-byte steps from 0x200 + 0x80s. Offsets 0x1A0 to
0x1FF, 0x258 to 0x27F and 0x2D8 to 0x2FF are unmapped. A counter is 32 bits, wraps, and is
set by a write. A read whose setup cycle is four or more cycles after the
block became idle (see Terms) sees every event.

===  ===================  ==============================================
i    Counter              Counts
===  ===================  ==============================================
0    ``request``          Requests and FLUSH halves taken in by the slice,
                          intake errors included
1    ``decode_err``       ``ST_DECODE_ERR`` requests and FLUSH halves
2    ``access_err``       ``ST_ACCESS_ERR`` responses
3    ``request_err``      ``ST_REQUEST_ERR`` responses
4    ``hit``              ``TR_OP`` records with no intake error, miss 0.
                          A waiter served from the line that a fill
                          installed is a hit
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
17   ``bi_sent``          BIs taken by the host ports
18   ``bi_timeout``       Pending BIs ended by their timeout
19   ``bi_stray``         BI_ACKs that matched no pending BI
20   ``recall``           Snoop filter recalls started
21   ``grant_refused``    READ_S answered with the grant bit clear
===  ===================  ==============================================

Events and errors reach the registers a fixed number of cycles after the
slice sees them. The table gives, for each, the port event it is tied to
and the first cycle in which a read returns the update. These delays are
exact. An error updates its counter, IRQ_STATUS, its ERR_LOG record and
``irq`` in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Update
     - Tied to
     - First read that sees it
   * - ``hit``, ``miss``, ``writeback``, ``fold``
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
   * - ``request``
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

Intake, the choice of a victim and a set hold are not shown at the ports.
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

The extent window reads and writes one 32-bit word per extent. Bits [31:9]
read 0 and are ignored on write. After reset all extents read 0 (no host,
atomics disabled). A read takes between 1 and 8 wait states, until the slice
0 RAM copy is read. A write holds ``apb_pready`` low until the update takes
effect, in these steps:

#. The arbiters stop granting requests whose address is in the extent. A
   FLUSH is held by its base address only, so one whose range merely covers
   the extent is not held. A held request holds the later requests of its
   host to that slice.
#. Once no granted request of the extent waits to be taken in, each slice
   notes every request it has taken in, of any extent and any host, whose own
   trace record (``TR_OP``, or ``TR_FLUSH`` for a FLUSH half) has not yet
   appeared.
#. When all of those records have appeared, and the write clears host bits
   of the extent's mask, each slice recalls the removed hosts' copies of
   lines in the extent (with LAM_BI only).
#. When both slices have ended that walk, or none was needed, both RAM
   copies are written and the access completes.

The write does not wait for responses to be taken by the hosts, nor for the
write response of a WRITE miss, whose record comes with its data. It does
wait for misses that are waiting for memory and for FLUSHes in progress,
which have their record at completion, so no bound on its wait states is
given. See Ordering for what requests see.

Commit trace
------------

Each slice emits one record per data-pipeline slot, at most one per cycle.

.. list-table:: lam_trace_t (83 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - [82:80]
     - ``lam_trace_kind_e``
   * - ``host``
     - [79:77]
     - Requesting host
   * - ``tag``
     - [76:69]
     - Request tag
   * - ``op``
     - [68:65]
     - Request opcode
   * - ``etype``
     - [64:61]
     - Request element type, or the accumulator's data format for a fold
   * - ``line``
     - [60:26]
     - PA[40:6]
   * - ``seq``
     - [25:10]
     - Intake sequence number of the slice, +1 per request taken in, wraps.
       The first request taken in after reset has 0
   * - ``status``
     - [9:7]
     - ``lam_status_e``
   * - ``miss``
     - [6]
     - The slot's data came from or went to memory
   * - ``poison``
     - [5]
     - The response's poison bit. For a WRITE with miss 1, the poison sent
       to memory (WUSER)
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
     - Each accepted request except FLUSH, once, at its slot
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
- ``TR_FOLD`` marks where the accumulator is rounded.
- ``TR_WRITEBACK`` and ``TR_POISON_WB`` mark when memory receives the line's
  value and poison. A writeback of an accumulating line folds it first. If
  that write is answered with an error, the reissue gives memory the same
  data with poison 1, unless it fails too.
- A line that is dirty in the model must have been written back before a
  record with miss 1 reads it again.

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

The default build has all options on and the minimal build all off.
The tested builds also turn each option off alone. All of them have 256 cache
lines per slice. The 64-line size is used only for the layout of one slice.
