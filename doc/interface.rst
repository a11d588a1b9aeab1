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
       ``lam_axi_b_t``, ``lam_axi_r_t``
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
2,048 and 2,064 cycles after ``rst_n`` is released. An access presented in the
first cycle after that is accepted normally.

A reset in mid-traffic drops the requests in flight without a response and
the outstanding AXI transactions without waiting for them. The host link logic
and the memory must be reset together with the engine, as AXI requires of
both ends. Registers return to the reset values in the register map.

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

The checks are made in the order decode, request, access, and the first
failing one gives the status. A request with any error status has no effect on the cache,
memory or sticky flags, and its response has data, poison, match and flags
zero. Codes 5 to 7 are never returned.

A host may have many requests outstanding, each with a tag. A request whose
tag equals that of an outstanding request of the same host is not rejected.
It is held in the port, and requests behind it from that host wait, until the
earlier response has been transferred on the response channel. Responses are
matched by tag. The hit path takes 15 cycles: a request accepted in cycle 0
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
line is poisoned, and is 0 for WRITE and for error statuses. The compare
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

FETCH_MIN and FETCH_MAX on F32 and F64 are IEEE 754-2019 minimum and maximum:
a NaN operand gives the canonical NaN, -0 is below +0, an sNaN raises nv, and
no other flag is raised.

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
and the line is then a plain line. A fold happens before any READ, WRITE,
fetching op, posted op of another type, or writeback of an accumulating line.
Posted FADD_P of the same format continues to accumulate.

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
  slice's FFLAGS register.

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
     - ``ST_MEM_ERR``, poison 1, no update, match 0
     - Line cached and poisoned. Each waiter meets it: READ returns poison,
       atomics and posted ops complete ``ST_OK`` with poison and no update.
       Its eviction writes it with WUSER 1 and full strobes
   * - READ miss answered SLVERR or DECERR
     - ``ST_MEM_ERR``, poison 1
     - The line is rewritten to memory with full strobes and WUSER 1
       (``TR_POISON_WB``) before any later request to the line takes effect,
       so waiters read a poisoned line with ``ST_OK``
   * - Read returns RUSER 1 with OKAY
     - ``ST_OK``, poison 1 (for a fill, no update)
     - A fill installs the line poisoned
   * - WRITE with poison set
     - ``ST_OK``
     - Bytes stored, line poisoned (hit), or WUSER 1 (miss)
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
     - None of its own. A FLUSH waiting for it gets ``ST_MEM_ERR``
     - The write is issued once more with the same data, full strobes and
       WUSER 1, and reads of the line stay held until it completes. Logged,
       counted, interrupt
   * - That reissue also answered SLVERR or DECERR
     - As above
     - The slice enters containment until reset: each read return
       transferred on its R channel in a later cycle is treated as poisoned
       (as if RUSER were 1). STATUS shows it
   * - Single-bit ECC error in the cache (LAM_ECC)
     - Not visible
     - Corrected, the corrected line written back to the cache. Logged as
       ``ERR_ECC_CORR`` and counted
   * - Double-bit ECC error in the cache (LAM_ECC)
     - As for a poisoned line
     - Line poisoned and made dirty, an accumulating line becomes plain.
       Logged as ``ERR_ECC_UNCORR`` and counted

A poisoned line never accumulates, and posted ops to it change nothing,
including its sticky flags. A fetching op on a poisoned line returns its
sticky flags and clears them like any other. ECC errors cannot be caused from
the ports. The testbench reaches them only by corrupting the cache RAM.

Ordering
--------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests that meet
     - Outcome
   * - One host, one line
     - Take effect in issue (accept) order. Their responses are delivered in
       that order too
   * - Different hosts, one line
     - Take effect in lock-grant order, which is the order of their
       ``TR_OP`` records in the slice's trace and of their sequence numbers
   * - Posted op, then any request ordered after it on the line
     - The later request sees the contribution. A posted op completes when it
       enters the line's value or accumulator
   * - Accumulating line, then a READ, WRITE, fetching op, posted op of
       another type or eviction
     - A fold is made first (a ``TR_FOLD`` record, or the writeback record
       of a fold-and-writeback slot)
   * - WRITE miss, then a later request to the line
     - The later request takes effect after the write response, and a read
       of the line sees the written bytes
   * - READ miss answered with an error, then a later request
     - The later request takes effect after the poison rewrite's write
       response
   * - Requests with an error status
     - Not ordered against any other request
   * - Different lines (any hosts)
     - Free. Responses of one host to different lines may come in any order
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
later of its response and its poison rewrite's write response, and the entry
counts against the host's reserve, cap and the shared pool until then. The
port holds up to three more requests of the host ahead of the grant (an
ingress register and a queue of two per slice) and up to three responses
behind the slice (a buffer of two per slice and the output register). A host
that stops taking responses can therefore have up to 102 accepted and
unanswered requests for one slice.

``host_req_ready[h]`` may depend on the slice that the presented request
addresses (PA[6], or both slices for FLUSH). It can drop when the host's use
in that slice is at 96, or at 8 or more while the slice's shared pool is
empty, and when the port's small queue for that slice is full. A slice that is
backpressured does not stop requests already queued for the other slice. A
host that stops taking responses fills only its entries and throttles
only itself: other hosts keep their reserve and the remaining shared entries.

Each slice orders requests through a lock table of 128 entries in 16 sets of
8 ways. An entry lives while its line has an owner or a waiter. Bit i of a
line's lock set is the XOR of PA[7+i+4k] over every k with 7+i+4k at most 40.
A request to a line without an entry needs a free way in its set. The slice
arbiter holds a host's queued request while the request's lock set has at
most one free way, so that the requests already granted can still be taken
in. A request that finds no free way when it reaches intake stops the slice's
intake until a way frees, and each such cycle is counted in ``lock_full``.
A held request holds the requests of its host to that slice behind it.

Cache replacement
-----------------

Each slice caches lines in a set-associative cache of 8 ways. A 256-line slice
has 32 sets and a 64-line slice has 8, and the set of a line is PA[11:7] or
PA[9:7]. READ and WRITE misses do not allocate a way. An atomic or posted op
that misses allocates one when the slice chooses its victim.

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
Filling, Folding or Evicting, and not being written back by a FLUSH walk. If
one of them holds no line, the lowest-numbered such way is taken. Otherwise
the tree is followed from node 0, and at each node the side that the node
points to is taken unless that side holds no candidate way. A miss that finds
no candidate waits and tries again. A dirty or accumulating victim is written
back (``TR_WRITEBACK`` with op 0) and a clean one is dropped without a record.

Flush
-----

FLUSH carries a byte length in data[63:0]. It covers every line that overlaps
[addr, addr+len), clipped at the top of the pool. A length of zero covers no
line. A FLUSH with PA[51:41] not zero gets ``ST_DECODE_ERR``. FLUSH has no
extent check, and its mask, etype and poison are ignored. A host has at most
one FLUSH in progress, and its next FLUSH waits in the port.

The FLUSH completes once these all hold, in both slices:

- Every posted op of the same host accepted before the FLUSH has entered its
  line (whatever its address).
- Every line in range that is dirty, accumulating or being folded when the
  walk reaches it has been folded if needed and written to memory, and the
  write response has returned. The line stays cached and clean.
- Every in-range line that was being evicted, and every writeback that was in
  flight when the walk ended, has its write response.

The response has ``ST_MEM_ERR`` if a write that the FLUSH waits for is
answered with SLVERR or DECERR while it waits, on either attempt, else
``ST_OK``. A failed attempt answered before the FLUSH began to wait for that
write does not count. When a FLUSH writeback
fails and its line is still cached, the cached copy becomes dirty again,
without poison, because it is the only good copy. It is written back again by
its eviction or by a later FLUSH. Memory meanwhile holds the line poisoned by
the reissue. Its flags are the OR of
the sticky flags of the lines that its walk wrote back, which are cleared.
Lines written back by an eviction give their flags to FFLAGS, not to the
FLUSH. Each slice's half emits a ``TR_FLUSH`` record, and the response is the
join of the two. Its status is the first of ``ST_DECODE_ERR``,
``ST_REQUEST_ERR``, ``ST_ACCESS_ERR``, ``ST_MEM_ERR`` and ``ST_OK`` that
either half has, and its flags and poison are the OR of both halves.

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
     - Held high out of reset

The manager guarantees:

- At most 64 reads and 34 writes outstanding, each with its own ID.
- At most 32 of those writes are WRITE misses or poison rewrites, which hold
  their line's lock. The other two write slots are kept for eviction and
  FLUSH walk writebacks, which hold no lock.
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
  still waiting for its handshake.

Registers
---------

APB4 subordinate, 32-bit registers at the byte offsets below. Accesses
complete with no wait state, except the extent window. An access to an offset
not in the table completes with ``apb_pslverr`` high, reads 0 and writes
nothing. Writes to read-only registers are ignored without error.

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
     - 0x4C414D01
   * - 0x0004
     - BUILD
     - RO
     - [0] LAM_COMBINE, [1] LAM_HALF, [2] LAM_ECC, [3] LAM_CAS128,
       [31:16] cache lines per slice (256 or 64)
   * - 0x0008
     - STATUS
     - RO
     - [0] extent table clear done, [8] slice 0 contained, [9] slice 1
       contained
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - [7:0] bit c set by every error of class c from either slice
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - [7:0] enable per class
   * - 0x0018
     - FFLAGS0
     - W1C
     - [4:0] sticky flags of lines evicted from slice 0: nv [4], dz [3],
       of [2], uf [1], nx [0]
   * - 0x001C
     - FFLAGS1
     - W1C
     - As FFLAGS0, for slice 1
   * - 0x0100 + 16c
     - ERR_LOG c
     - 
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
===  ==================  ================================================

Each ERR_LOG record keeps the first error of its class since it was last
cleared. If both slices report one in the same cycle, slice 0's is kept.

===========  ==============  ==========================================
Offset       Word            Contents
===========  ==============  ==========================================
+0x0         VALID           [0] valid. Writing 1 to [0] clears the record
+0x4         HOST            [2:0] host
+0x8         ADDR_LO         addr[31:0]
+0xC         ADDR_HI         [19:0] addr[51:32]
===========  ==============  ==========================================

For request errors the address is the request's full PA. For memory and ECC
errors it is the line address << 6. The host is the requester's for classes 0
to 4, and not specified for classes 5 to 7.

Each slice has 17 counters, one per field of ``lam_slice_evt_t`` in
declaration order, at 4-byte steps from 0x200 + 0x80s. Offsets 0x244 to
0x27F and 0x2C4 to 0x2FF are unmapped. A counter is 32 bits, wraps, and is
set by a write. Counts are exact once the block is idle. A read during
traffic may miss the events of the last two cycles.

===  ===================  ==============================================
i    Counter              Counts
===  ===================  ==============================================
0    ``request``          Requests and FLUSH halves taken in by the slice
1    ``decode_err``       ``ST_DECODE_ERR`` responses
2    ``access_err``       ``ST_ACCESS_ERR`` responses
3    ``request_err``      ``ST_REQUEST_ERR`` responses
4    ``hit``              ``TR_OP`` records with no intake error, miss 0
5    ``miss``             ``TR_OP`` records with miss 1
6    ``eviction``         Lines chosen as victims (clean ones too)
7    ``writeback``        ``TR_WRITEBACK`` and ``TR_POISON_WB`` records
8    ``fold``             ``TR_FOLD`` records and fold-and-writeback slots
9    ``lock_full``        Cycles in which intake waits for a lock way
10   ``set_hold``         Cache set holds raised
11   ``ecc_corr``         Single-bit ECC errors
12   ``ecc_uncorr``       Double-bit ECC errors
13   ``mem_read_err``     Read returns with SLVERR or DECERR
14   ``mem_write_err``    WRITE misses with SLVERR or DECERR
15   ``writeback_err``    Writeback attempts with SLVERR or DECERR
16   ``contained``        Entries into containment (0 or 1)
===  ===================  ==============================================

The extent window reads and writes one 32-bit word per extent. Bits [31:9]
read 0 and are ignored on write. After reset all extents read 0 (no host,
atomics disabled). A read takes between 1 and 8 wait states, until the slice
0 RAM copy is read. A write holds ``apb_pready`` low until the update takes
effect: new requests to the extent are held, the requests to it already
taken in by the slices finish, and both RAM copies are then written. See
Ordering for what requests see.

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
     - Intake sequence number of the slice, +1 per request taken in, wraps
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
       status (the response may still get ``ST_MEM_ERR``)
   * - ``TR_FOLD`` (1)
     - A fold slot ahead of a request that needs it
     - line, etype, poison, and the flags of the fold. host, tag, op, seq,
       status and miss are zero
   * - ``TR_WRITEBACK`` (2)
     - Eviction of a dirty or accumulating line, and FLUSH walk writebacks.
       A fold-and-writeback slot emits only this record
     - line, miss 1, poison = WUSER, flags = the sticky flags leaving the line
       (including its fold's). host, tag and op are the FLUSH's for a walk
       writeback, else zero (op 0 marks an eviction)
   * - ``TR_FLUSH`` (3)
     - Each slice's half of a FLUSH, whatever its status
     - The FLUSH's fields, that half's status and flags
   * - ``TR_POISON_WB`` (4)
     - The poison rewrite after a READ miss error
     - host, tag and line of the READ, miss 1, poison 1

A clean victim is dropped without a record. A request's ``TR_OP`` record
appears on the trace port no later than the cycle in which its response is
valid at the host port. Records of one slice are in issue order, and the two
slices are not ordered against each other.

A checker replays each slice's records in order on a model of the lines and
of memory:

- ``TR_OP`` gives the expected response from the line's value (from memory
  when miss is 1). A WRITE with miss 1 writes memory directly, with the
  partial-strobe poison rule, unless its write response fails. Nothing else
  reaches that line before the write response, so the checker may replay the
  record when the response arrives.
- ``TR_FOLD`` marks where the accumulator is rounded.
- ``TR_WRITEBACK`` and ``TR_POISON_WB`` mark when memory receives the line's
  value and poison. A writeback of an accumulating line folds it first.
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
