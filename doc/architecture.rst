Lamprey-AMO microarchitecture
=============================

Lamprey-AMO runs atomics, floating-point reductions and plain line accesses
for eight hosts in front of one pooled DDR5 channel. A request arrives on its
host port and is steered by PA[6] to one of two slices. The slice that owns
the line checks the request against the extent table and orders it behind
the earlier accesses to the line in its lock table. It then executes the
request on its atomic cache and reaches memory through the slice's AXI4
manager. The block has one clock (333 MHz, 3.0 ns) and one active-low reset.

What the ports and registers show is specified in the interface
specification. This note records how we build it.

.. code-block:: text

   lam_sarb ──> Intake 1..3 ──> lam_lock (lock entries, waiter lists)
                  │   │                      │
            lam_xtbl  lam_rbuf               ▼
                               D0 issue <── read returns, writebacks, lam_flush
                                 │
                               D1..D2  cache and payload RAM read, forwarding
                               D3..D6  lam_alu
                               D7      cache write, lam_resp, trace, lam_mreq

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Unit
     - Count
     - Contents
   * - lam_hport
     - 8
     - Ingress register, queue of eight per slice, request-buffer use per
       slice, outstanding-tag vector, FLUSH split and join, merge of both
       slices' responses into the host output register
   * - lam_sarb
     - 1
     - One age-weighted round-robin arbiter over the eight ports per slice,
       the shared request-buffer pool count, and the holds for held cache sets,
       busy lock candidates and a pending extent
   * - lam_xtbl
     - 1
     - 8,192 extents of a host mask and an atomics enable, one RAM copy per
       slice, the clear walk after reset and the drained update sequence
   * - lam_csr
     - 1
     - APB4 registers, event counters, error log, interrupt and the trace
       port
   * - lam_rbuf
     - 2
     - 256-entry request buffer with its free list, control fields in flops,
       waiter next pointers and the request payload RAM
   * - lam_lock
     - 2
     - 128 lock entries in 8 skewed ways of 16 rows, per-line waiter lists
       and miss selection
   * - lam_lcache
     - 2
     - 256 entries of 128 bytes in 32 sets of 8 ways, tags and states in
       flops, tree pseudo-LRU, the SECDED data RAM, and the data pipeline with
       its spacing and forwarding control. D0 takes owners from the ready FIFO
       and the write queue of lam_lcache_ready
   * - lam_alu
     - 2
     - 16 lanes of 64 bits in four stages (D3 to D6), with lam_alu_int_lane,
       lam_alu_minmax and lam_alu_cas
   * - lam_mreq
     - 2
     - AXI4 manager with 64 read slots (lam_mreq_rd) and 34 write slots with a
       data buffer indexed by slot (lam_mreq_wr), line hazard checks,
       writeback reissue and containment
   * - lam_flush
     - 2
     - Per-host barrier counters for posted reductions and the range walk
       over the slice's tags
   * - lam_resp
     - 2
     - Response payload RAM, per-host completion lists and delivery to the
       ports against response credits

Common pieces are lam_pkg (sizes, opcodes, message and trace structs), the
RAM wrappers lam_ram_1r1w and lam_ram_1rw, lam_fifo, lam_rr_arb and
lam_rst_sync. Assertions sit in bound checker modules named
lam_<unit>_chk.

The table below lists what passes between units.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Between
     - What passes
   * - lam_hport to lam_sarb
     - Head of each per-slice queue, presented while the host may take a
       request-buffer entry in that slice
   * - lam_sarb to lam_slice
     - One granted request per slice per cycle (sarb_slice_req) from the
       Arbitrate register, against slice_sarb_ready
   * - lam_slice to lam_sarb
     - slice_sarb_set_hold, one bit per cache set, and
       slice_sarb_lock_busy, one bit per lock entry
   * - lam_xtbl to lam_sarb
     - The pending extent of an update in progress
   * - lam_slice and lam_xtbl
     - Extent lookup in Intake 1 and its entry one cycle later,
       xtbl_slice_busy while a copy is written, the snapshot pulse and the
       drained level of an update
   * - lam_slice to lam_hport
     - One response per cycle, sent only against a response credit of the
       host (two per host per slice), and one request-buffer free per cycle
       with its host
   * - lam_hport to lam_slice
     - Response credit returns, one pulse per response taken
   * - lam_slice to lam_csr
     - Trace records, event pulses, four error record ports (intake, data
       pipeline, memory read, memory write), sticky flags of evicted lines
       and the containment level
   * - lam_lock to the data pipeline
     - Head of the ready FIFO (a lock entry, or an intake-error slot) at D0
   * - Data pipeline and lam_alu
     - Control, operand line and request data into D3. Results at D3 to D6,
       return data, CAS match and flags at the end of D6
   * - Data pipeline and lam_mreq
     - Read requests of miss owners, read return slots, write slot
       reservation at D0, write data at D7 and write done events
   * - Data pipeline to lam_resp
     - One completion per cycle at D7, keyed by request-buffer index and
       always accepted
   * - lam_flush and the data pipeline
     - Walk writeback and FLUSH completion slots offered at D0, tag reads of
       the walked sets, write slots taken and done, and D7 completions for
       the posted-reduction counts
   * - lam_resp to lam_rbuf
     - Entry free when its response leaves the slice

Addresses
---------

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Field
     - Bits
     - Use
   * - Pool offset
     - PA[40:0]
     - 2 TB pool. PA[51:41] not zero is a decode error
   * - Line
     - PA[40:6]
     - Unit of locking, caching and memory transfer
   * - Slice
     - PA[6]
     - Interleave between the two slices
   * - Extent
     - PA[40:28]
     - 8,192 extents of 256 MB
   * - Cache set
     - PA[11:7], or PA[9:7]
     - 32 sets, or 8 sets in the 64-line build
   * - Cache tag
     - PA[40:12], or PA[40:10]
     - Held in flops next to the state
   * - Lock rows
     - Eight hashes of PA[40:7] to 4 bits
     - One row in each of the 8 ways. Way 0 is the XOR fold, and the
       others weight the 4-bit chunks differently (see below)
   * - Element
     - PA[5:0]
     - Element offset of a fetching atomic. Ignored for READ, WRITE and
       posted reductions

The AXI address is the line address shifted left by six. Both managers
address one memory, and the interleave keeps their lines disjoint.

Request path and latency
------------------------

A request advances one stage per cycle. The hit path below is the budget for
the 16-cycle target, and no stage may be added to it.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Cycle
     - Stage
     - Work
   * - 0
     - Port
     - Host request taken into the port's queue for its slice
   * - 1
     - Arbitrate
     - The queue head is presented if the host has an entry available.
       lam_sarb grants one request per slice into its output register
   * - 2
     - Intake 1
     - Request-buffer entry popped from the free list, payload written,
       extent lookup presented, lock rows hashed
   * - 3
     - Intake 2
     - Extent and request checks. Lock candidates read and matched, then
       allocate (owner) or append (waiter). Tag set read
   * - 4
     - Intake 3
     - Tag compare and state. The owner becomes ready (hit), miss-pending or
       blocked
   * - 5
     - D0
     - Slot issued from the ready FIFO
   * - 6
     - D1
     - Cache data RAM and request payload RAM read
   * - 7
     - D2
     - SECDED correction, operand alignment, forwarding select
   * - 8 to 11
     - D3 to D6
     - lam_alu stages 1 to 4
   * - 12
     - D7
     - Cache data write, response payload write, completion to lam_resp,
       trace record, write data to lam_mreq
   * - 13
     - Deliver 1
     - lam_resp picks a host with a credit and reads the response payload RAM
   * - 14
     - Deliver 2
     - The slice presents the response from the RAM output, and lam_hport
       loads its output register

The response is valid at the host port in cycle 15. A request with an error
found at intake takes no lock and is queued in the ready FIFO for a slot,
so each request passes the data pipeline and shows on the trace once.

Request buffer and credits
--------------------------

Each slice has 256 request-buffer entries. A host holds at most 96 of them in
a slice, and 8 per slice are reserved for it. The other 192 form a shared
pool, which lam_sarb counts. lam_hport counts the host's use in each slice
from grants and the frees that the slice reports, and presents a request only
while the host is under its reserve, or under its cap with a shared entry
free. lam_sarb makes at most one grant per slice per cycle and updates the
counts in that cycle, so the pool cannot be overdrawn.

An entry is held from Intake 1 until its response leaves the slice, and
lam_rbuf reports the free to the host's port with the response. A READ miss
answered with a read error keeps its entry for its poison rewrite, and if the
rewrite's write response comes after the response, the entry is freed then.
lam_rbuf reports that free one cycle after the write response, and lam_resp
picks no host in the cycle of the write response, so a slice reports at most
one free per cycle and such a report never meets a response. The port's count
thus covers every entry that the slice holds for the host, and a host below
its reserve always finds a free entry.

The slice sends a response only when it holds a credit for that host, and each
slice starts with two credits per host. A host that stops taking responses
therefore fills only its entries and throttles only itself.

Behind its ingress register each port has a queue of eight requests per
slice, and the arbiter sees only the heads. A head that the arbiter holds (at
the cap, for a held cache set or a flagged lock set, or for a pending extent
update) stops only its own queue. The ingress register goes on passing the
host's requests to the other slice until the held queue is full, and only
then does a request to the held slice wait in the ingress register and hold
the host. Requests to different slices are to different lines, so the order
of one host's requests to a line is kept. Eight entries cover a hold during
which the host sends up to eight requests to the held slice, and a longer
hold still stops the host.

The port holds a request whose tag is still outstanding until that tag's
response has been delivered. Requests behind it from the same host wait too.
Nothing is rejected.

Lock table and ordering
-----------------------

A lock entry lives while its line has an owner or a waiter. The first request
to an unlocked line allocates an entry and becomes the owner. Later requests
to the line append to its waiter list, a FIFO linked through the request
buffer's next pointers. Besides the line and the list head and tail, the
entry keeps the line's cache entry (or "not cached"), a copy of its cache
state and the head waiter's next pointer. A new owner therefore issues
without a second tag lookup, and the handoff needs no list read in the issue
cycle. Cache entries of locked lines are pinned, which keeps the hint valid.

The table is skewed-associative. It has 8 ways of 16 rows, and each way
indexes its row with its own hash of the line, so a line has one candidate
entry in each way. The specification gives the hashes. Way 0 is the XOR fold of the
release 1.0 lock set, and way w multiplies the k-th 4-bit chunk of the line
by alpha^(w*k mod 15) in GF(16) before the fold. Every product by a constant
is a fixed XOR network, so each row is an XOR tree of at most 22 line bits.
Lines that collide in one way rarely collide in another, and lines that
differ only in two neighbouring chunks share a row in at most one way.

Intake 1 computes the 8 rows, and Intake 2 reads the 8 candidates, matches
the line and allocates or appends in the same cycle. A request that follows
another in the next cycle therefore sees its allocate, append or free
exactly, and Intake 2 also sees a free made by the release queue in the same
cycle. Two requests to one line cannot both allocate, and no append is lost
when requests to a line arrive in consecutive cycles. A new line takes the
candidate of the lowest-numbered free way. When all 8 candidates hold other
lines, the request holds the slice's intake until one frees, and each such
cycle is counted.

To keep such a wait rare, the slice sends the arbiter a registered copy of
its 128 valid bits, and the host port keeps the 8 rows of each queued request
in its narrow route copy, next to its extent and cache set. The port computes
the rows where it computed the lock set, from its ingress register. The
arbiter picks the 8 candidate bits of each head from the map and holds the
head while all of them are set. The map is one cycle old and a few requests
are between the arbiter and Intake 2, so one of them can still take the last
free candidate. READ misses to random lines at 150 ns keep about 70 of 128
entries live. If the ways were busy independently, all 8 candidates of a
random line would then be busy for (70/128)^8, about 0.8% of lines, and
filling the low ways first only lowers that (an estimate).

The hold adds an XOR level to the hash and an 8-input AND after the row
multiplexers, against the release 1.0 flag select. The rows reach the arbiter
from the queue's flops or, for a request that falls through an empty queue,
from the hash of the ingress register.

Ownership passes when the owner issues its final data-pipeline slot. The
next waiter becomes the owner in that cycle. Because the pipeline is in order
and forwards by cache entry, the new owner enters the ready FIFO as soon as
the spacing rule allows, or goes to miss selection if its line is not cached.
If the owner has no waiter, the entry is freed in the issue cycle. A request
arriving a few cycles later therefore allocates a fresh entry instead of
joining one that nothing would hand over.

Two cases keep ownership past the final slot:

- A WRITE miss completes and passes ownership at its write response, because
  AXI does not order a later read of the line behind a write in flight.
- A READ miss whose read returns SLVERR or DECERR keeps its lock and its
  request-buffer entry until the poison rewrite has its write response (see
  Errors).

These rules give the ordering the requirements ask for. Port queues,
arbitration, intake and waiter lists are all FIFO, so one host's requests to
a line take effect in port order. Across hosts, requests to a line take
effect in intake order, which is the lock-grant order. Each slice stamps a
sequence number at intake, and the trace carries it, so the testbench can
check FIFO service per line directly.

Atomic cache
------------

An entry is 128 bytes so that an accumulating line can hold its wide
accumulator. Plain lines use the low 64 bytes. The data sits in a 1R1W RAM
with SECDED per 64-bit lane. Tags, states and the other entry fields are in
flops: accumulator format, touched-element mask, poison, sticky FP flags, the
blocked-owner field and the posting hosts (see Flush). Each set keeps its
tree pseudo-LRU bits.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - Invalid
     - No line
   * - Filling
     - Reserved for a miss. The data arrives with the owner's fill slot
   * - Clean
     - Plain line equal to memory
   * - Dirty
     - Plain line newer than memory
   * - Accumulating
     - Wide accumulator in one format, with a touched bit per element
   * - Folding
     - Fold slot issued, result not yet written
   * - Evicting
     - Chosen as victim, data not yet read out by its eviction slot

Atomics and posted reductions allocate on a miss and execute in their fill
slot. READ and WRITE misses do not allocate. A WRITE miss is sent to memory
with its byte mask as WSTRB, and a READ miss returns memory data through its
return slot.

A victim is chosen by pseudo-LRU among the ways of the set that are neither
pinned, nor in a transient state (Filling, Folding, Evicting), nor being
written back by a FLUSH walk. When no way qualifies, the miss waits and
tries again. Pinned lines can stay locked for good under steady traffic, so a miss that has waited 64 cycles raises the
hold bit of its cache set. lam_sarb then grants no request whose line maps to
that set, the queues of the pinned lines drain, and the hold drops once the
miss has its way.

A clean victim is dropped. A dirty victim gets a writeback slot and an
accumulating one a fold-and-writeback slot. Such a victim turns Evicting when
it is chosen, and the new line's AR is sent only after the eviction slot has
issued, so a fill does not wait for its victim. All tag and state changes are
made in one stage, and an intake lookup and a victim choice in the same cycle
see each other's updates.

An owner whose lookup finds its line Evicting is blocked. The entry records
the lock entry in its blocked-owner field, and the eviction slot wakes the
owner as a miss. Its read then waits in lam_mreq until the writeback has its
response. This retry is what the line-state model checks.

Data pipeline
-------------

Each slice has one in-order data pipeline with one slot per cycle. A slot
does not stall once issued. Owners that may issue wait in a per-slice ready
FIFO of lock entries, and D0 takes its head. There is no age matrix and no
oldest-first select over the request buffer.

Beside the FIFO, D0 keeps a wait line of four stages for owners that it
knows to be spaced. These are the successor handed over at a four-stage
final slot and the owner of a fold slot. Such an owner skips the FIFO and is
offered to D0 ahead of the FIFO head four cycles after its producer issued,
which is the first cycle its entry is clear. If it does not issue then, it
joins the back of the FIFO. The offer is decided one cycle early, so the
only logic it adds in front of the cache-state read is a 2:1 select. The
FIFO head gives way to waiting owners for at most three cycles in a row, so
the FIFO keeps moving under many busy FP lines.

Request writes (WRITE misses and poison rewrites) do not enter the FIFO.
They wait in a write queue of their own until a request write slot is free,
so that a FIFO head never has to wait for a write slot. The queue holds
the same records as the FIFO without the cache entry, and it is as deep as
the FIFO (128 entries of 24 bits per slice), because every lock entry can be
a waiting request write. Its head is offered to D0 only when a request slot
is free and, for a poison rewrite, no rewrite hold is on. The offer depends
on flops alone, so the select in front of the cache-state read becomes a
3:1 select with registered controls. While both could go, the write queue
and the FIFO head take turns.

D0 is built as two modules. lam_lcache_ready holds the ready FIFO, the
write queue, the wait line, the error slots and the read return register,
and offers D0 one owner per cycle by the turns above. lam_lcache_issue
chooses the slot among that owner and the other sources, checks its spacing
and makes its state, lock, tag and write-slot changes.

With this, two FP lines that each take a slot every four cycles leave half
of the cycles to owners of other lines, and a fold no longer holds up the
owners behind its owner. The figure is measured by ``make test``
(``target_mixed_issue``).

D0 chooses among these sources, highest priority first:

1. A memory read return. It is the fill and execution of an allocating owner,
   the data of a READ miss, or the poisoned response of a READ miss with an
   error. Returns cannot wait, so RREADY is held high.
2. Writeback slots: eviction writebacks and fold-and-writebacks, each once
   a write slot is free.
3. A waiting owner whose spacing has ended, then the head of the write
   queue or of the ready FIFO in turn. Each holds its owners in the order
   they became ready. Error slots take turns with them. D0 reads the
   owner's cache state. If the line is Accumulating and the operation is
   not a posted reduction of the same format, a fold slot issues first and
   the owner moves to the wait line until the fold's spacing allows it to
   follow.
4. Flush walk slots and FLUSH completion slots, with a guaranteed share of
   the issue cycles so that they cannot starve.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - D0
     - Pick a slot, check spacing, update the entry state and next-issue
       cycle, reserve a write slot, hand the lock to the next waiter
   * - D1
     - Read the cache data RAM and the request payload RAM
   * - D2
     - Correct with SECDED, align the operand, select the forwarded line
   * - D3
     - ALU stage 1. Single-stage operations finish here
   * - D4, D5
     - ALU stages 2 and 3. Single-stage results are carried for forwarding
   * - D6
     - ALU stage 4. FP adds, widening and fold finish at the end of D6
   * - D7
     - Write the cache data RAM, the response payload and the completion,
       emit the trace record, send write data to lam_mreq
   * - D8
     - Register holding the last entry written, used only for forwarding

The cache data RAM is read at D1 and written at D7. A read in the cycle of a
write to the same word returns the old data. An entry's state changes at D0,
but its data reaches the RAM only at D7, so a later slot on the entry takes
the line by forwarding. The select is made in D2 by cache entry. With a
consumer issued d cycles after its producer, the sources are as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 22 36 26

   * - Distance d
     - Producer is in
     - Source
     - Allowed producers
   * - 1
     - D3
     - alu_pipe_line_d3, combinational
     - Single-stage
   * - 2
     - D4
     - alu_pipe_line_d4
     - Single-stage
   * - 3
     - D5
     - alu_pipe_line_d5
     - Single-stage
   * - 4
     - D6
     - alu_pipe_line_d6, combinational
     - All
   * - 5
     - D7
     - D7 register
     - All
   * - 6
     - D8
     - D8 register
     - All
   * - 7 or more
     - Past D8
     - Cache data RAM
     - All

Spacing is set by the producer and checked at D0 for all kinds of slot.
Each cache entry with a slot in flight has a next-issue cycle, which its last
producer sets.

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Producer
     - Slots
     - Next slot on the entry
   * - Single-stage
     - READ, WRITE, FETCH_ADD, SWAP, FETCH_MIN, FETCH_MAX (integer and FP),
       CAS, ADD_P, MIN_P, MAX_P, writeback
     - 1 cycle later
   * - Four-stage
     - FETCH_FADD, FADD_P in any format (including the widening of a first
       contribution), fold, fold-and-writeback
     - 4 cycles later

The rule holds for any consumer, including a READ, a writeback or a walk
slot. It keeps the results bit-exact with sequential rounding in lock-grant
order. Every owner that D0 itself makes spaced goes through the wait line.
An owner that reaches the FIFO head while still spaced by some other slot,
such as a walk writeback that folds its line, is pushed to the back of the
FIFO, and that cycle issues no owner. Each lock entry has at most one place
among the FIFO, the write queue and the wait line, so reordering owners
between them keeps the per-line order.

We measure the D0 cycles that are lost this way. A cycle has a ready owner
if some owner in the ready FIFO, the write queue or the wait line could
issue under the spacing rule and the write-slot limit, that is, no
four-stage producer of its entry is in D1 to D3, and a request write has a
request write slot (and, for a poison rewrite, no rewrite hold). Such a
cycle is lost if D0 issues no slot at all. At most 2% of the cycles with a
ready owner may be lost. ``make test`` (``target_d0_issue``) counts them with
a monitor bound into the issue stage, under folds, walk writebacks, WRITE
misses against slow write responses and hits to other lines, and it also
prints the cycles in which a walk or fold slot went ahead of such an owner
and those in which the only waiting owners needed a write slot.

The resources that a slot needs at D7 are reserved at D0. A WRITE miss,
writeback, fold-and-writeback, poison rewrite or walk writeback takes its
write slot at D0, and the slot's entry in the write data buffer comes with
it. A request write (a WRITE miss or a poison rewrite) needs more than two
free slots, and a writeback needs one. Completions into lam_resp and trace
records have no backpressure, so they need nothing reserved.

ALU
---

lam_alu has 16 lanes of 64 bits and occupies D3 to D6. Each lane does one
FP64 add, two FP32 adds, or a SIMD integer add, min or max on elements of 8
to 64 bits. The ALU also does FP min and max, swap, CAS compare and select
(two lanes for CAS.B128), widening of BF16 and FP16 to FP32 and of FP32 to
FP64, and the fold. Rounding, NaN and flag behaviour are those of the
Floating point section of the interface specification.

Single-stage operations produce the new line in D3 (alu_pipe_line_d3) and
carry it unchanged through D4 to D6 so that it can be forwarded. These are
READ, the byte-mask merge of WRITE, FETCH_ADD, SWAP, FETCH_MIN, FETCH_MAX,
CAS, ADD_P, MIN_P and MAX_P. FETCH_FADD, FADD_P and the fold use all four
stages and produce their line only at the end of D6. For a fetching
operation the slice sets the control mask to the element's bytes, which it
derives from PA[5:0] and the element size.

With LAM_COMBINE, posted FP32, BF16 and FP16 reductions accumulate in a wider
format.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Data
     - Accumulator
     - Elements
     - Placement
   * - F32
     - F64
     - 16
     - One per 64-bit lane
   * - BF16, F16
     - F32
     - 32
     - One per 32-bit half lane

A plain line that enters accumulation keeps all elements as their raw stored
bits, and its touched mask starts clear. An element is widened at its first
contribution, so the stored value is part of the sum, and its touched bit is
set. The fold rounds each touched element once to the storage format. An
element whose touched bit is clear keeps its raw bits and raises no flags, so
integers or NaN payloads that share a line with a masked reduction survive
the fold. After the fold the line is plain again.

FP64 posted adds and integer posted reductions update the plain line
directly, and FP64 rounds at each add. Without LAM_COMBINE, FADD_P rounds
each add in its storage format and no line accumulates.

A fetching operation returns its own flags. Posted reductions OR theirs, and
those of the line's fold, into the line's sticky flags. A READ or fetching
operation returns and clears the sticky flags, and a FLUSH returns the OR of
the lines its walk wrote. Sticky flags still set when a line is evicted go to
the slice's FFLAGS register in lam_csr.

Memory interface
----------------

Each slice has one AXI4 manager with 512-bit data and single-beat bursts.
RUSER and WUSER carry one poison bit per line.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Resource
     - Count
     - Use
   * - Read slots
     - 64
     - ARID is the slot. A miss owner's read, returned through a read return
       slot
   * - Write slots
     - 34
     - AWID is the slot. Request writes (WRITE misses and poison rewrites)
       may use all but the last two free slots, and writebacks may use any
       free slot
   * - Write data buffer
     - 34 (64 words)
     - Data, strobes and poison of one write, indexed by write slot and
       written at D7

lam_mreq does not put two writes of one line in flight, nor send a read of
a line that has a write in flight. It checks each AR and AW against the
lines of its busy write slots. A write slot's AW is held only by an older
busy slot, in reservation order, to the same line. A read slot's AR is held
by any busy write slot to its line, and a held read does not block other
reads. No write is made to a line with a read in flight, because that read
belongs to the line's owner and the line is uncached or Filling and pinned.

W beats go out in AW order. Write data is kept per slot, so a slot held back
for an older write to its line does not block another slot's data, and a
reissue takes its beat from its slot. AW and W of one write go in the same
cycle, or W later.

Slot numbers are 6 bits wide on every path, from the pick and from the R and
B channels, while there are only 34 write slots. The write side reads its
slot arrays through one-hot selects, so a number past the last slot selects
nothing, and the write data buffer has a word for each of the 64 numbers (it
fills one 64-word macro either way). An R or B whose ID names no slot that
waits for it is dropped before it can free a slot or reach the pipeline or
lam_flush.

Eviction and walk writebacks bypass the lock table. They may take any free
write slot, and request writes leave the last two free slots to them, so
that evictions keep moving behind a burst of WRITE misses or failed READ
misses. A poison rewrite is reissued and reported like a writeback, but it
holds its line's lock, so it counts as a request write. The issue stage
marks such writes as locked when it takes the slot, and the checker of
lam_mreq counts the busy slots of each class from that bit.

A writeback whose write response is SLVERR or DECERR keeps its slot, and the
line's reads stay held. The slot also keeps the posting hosts it took from
the cache entry, and every failed attempt reports them to lam_flush. It is
issued once more with the same data, full strobes and WUSER set, and it
reports done with an error only after that.
If the reissue fails too, the slice enters containment. Each read return
accepted by that slice afterwards is treated as poisoned until reset, because
memory may now hold stale data without poison. A WRITE miss with a failed
write response reports done with an error at once and is not reissued.

The tables are sized for the throughput target of 1.7 lines per cycle over
both slices, which is 0.425 reads and 0.425 writes per cycle in each slice.
At 100 ns memory and about 41 cycles per access including the pipeline, a
slice has about 18 reads, 18 writes, 36 locks and 50 request-buffer entries
in flight. Each fits its table with margin.

Flush
-----

lam_hport splits a FLUSH into one half per slice and sends one response when
both halves are done. A host has at most one FLUSH in progress, and its next
FLUSH waits in the port.

In a slice, a legal FLUSH takes a request-buffer entry but no lock and leaves
the intake stages after Intake 2. lam_flush counts each host's posted
reductions from Intake 1 until their slot completes at D7, under a one-bit
epoch per host. The FLUSH flips its host's epoch at Intake 1 and waits until
the old epoch's count is zero. The earlier reductions of the host have then
entered their lines, and the tags show their state.

We walk one FLUSH at a time. FLUSHes of other hosts queue for the walker in
round-robin order, and a FLUSH that has finished its walk waits for its
write responses while the next one walks. The walker has two stages:

- Stage A reads the tags of the next set from the flops and compares its
  eight lines with the range.
- Stage B holds one set, reads the states of its ways every cycle, and
  offers their writebacks to D0 one at a time. A way given a new line since
  stage A read it is dropped, because a line leaves the cache only through an
  eviction, whose writeback is then in flight.

A set with nothing to write back takes one cycle, so a walk that writes
nothing takes 33 cycles.

A way in range that is Dirty, Accumulating or Folding gets a walk writeback
slot, which reads the line and writes it back to its entry at D7 like a READ.
For an Accumulating line the slot also folds, so that the folded line goes to
memory and to the entry. A Folding line is written behind its fold, which the
spacing rule guarantees. The slot makes the entry Clean at D0, and the line
stays cached. The walk skips no locked line, because its slot is ordered
against the owner's slots by the pipeline like any other slot on the entry.
The slot changes the state of an entry that may be unpinned, so the entry
offered to D0 is kept out of the victim choice. An in-range Evicting line
holds the walk on its set until its eviction slot has issued.

Flush slots come last in the D0 priority. One that has waited seven cycles
goes ahead of everything but a read return, so the walker and the
completions get at least one slot in eight cycles.

When its walk ends, the FLUSH adds every writeback then in flight to those it
waits for. Once all of them have their write responses, a completion slot
emits the ``TR_FLUSH`` record and the response. The status is
``ST_MEM_ERR`` if an attempt of one of these writes was answered with an
error while the FLUSH waited for it, or if the host's failure flag is set
when the completion slot issues. lam_flush takes each attempt's outcome
from the B responses that lam_mreq accepted, because lam_mreq reports a
writeback done only after its reissue. A stray B therefore never fails a
FLUSH or makes a line dirty again.
The flags are the OR of the ``TR_WRITEBACK`` records of the walk.

The failure flag covers a writeback that failed before the FLUSH began to
wait for it. By then an evicted line's entry may hold another line, so the
cache cannot tell whose reductions the failed write carried. The record
travels with the write instead:

- Each tag entry keeps an 8-bit set of posting hosts. D0 adds the host of
  each posted op that issues on the entry (its own slot or the fill slot of
  a posted miss). The set is cleared when a clean or invalid way is chosen
  as a victim and by the fill slot, which adds its own host if it is
  posted.
- An eviction or walk writeback slot reads the set at D0, clears it, and
  passes it to lam_mreq with the write slot. Request writes and poison
  rewrites pass an empty set.
- Each failed attempt of the slot, first write or reissue, ORs the set into
  the per-host flag in lam_flush. The flag is sticky.
- A completion slot reads its host's flag as it issues and clears it in that
  cycle. A failure raised in the same cycle stays set for the next FLUSH.

The flag holds no address, so a host can get ``ST_MEM_ERR`` for a line
outside its range. The error log has the address. The set is updated at D0
because the D0 order of a posted op and a writeback on one entry is the
order in which the op reaches the written data.

Because a line that the walk is writing back is no victim (see the cache
above), a failed attempt always finds its own line in the entry, and it makes
the line Dirty again if it is still Clean. The line can be evicted once the
walk writeback's last attempt has its response, and memory then ends with
the cached value without poison. Requests of the host after
the FLUSH are not held.

Errors
------

Intake errors are found in Intake 2 in the order decode, request, access, and
the first one decides the status. Such requests have no effect on the cache,
memory or flags.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Action
   * - Decode, request or access error
     - No lock. A slot returns the status
   * - Fill returns SLVERR or DECERR
     - The line is installed Dirty and poisoned, so that its eviction writes
       the poison to memory. The owner completes with a memory error and no
       update, and the waiters meet the poisoned line
   * - READ miss returns SLVERR or DECERR
     - The return slot records the poisoned response, and the READ's trace
       record and response come from it. The owner keeps its lock and
       request-buffer entry and is queued for a poison rewrite slot
       (TR_POISON_WB), which waits for a request write slot and writes the
       line with full strobes and WUSER set. The return slot stores the line
       in the owner's request-buffer entry at D7, so no rewrite issues while
       a failed READ return is in D1 to D6. Ownership passes at that write's
       response
   * - Read returns OKAY with RUSER set
     - Response poisoned. A fill installs the line poisoned
   * - WRITE with poison, or a partial WRITE to a poisoned line
     - The cached line stays or becomes poisoned. On a miss, memory ORs WUSER
       into its stored poison for a write with partial strobes
   * - Full-mask WRITE to a poisoned line
     - Poison cleared in the cache, or replaced by WUSER in memory
   * - WRITE miss gets a write error
     - The WRITE completes with a memory error. No reissue
   * - Writeback gets a write error
     - Reissued once with WUSER set. Logged, counted, interrupt. A FLUSH
       waiting for it completes with a memory error, and the failure flags
       of the hosts it carries are set
   * - Writeback reissue gets a write error
     - The slice enters containment until reset
   * - Single-bit cache ECC error
     - Corrected in D2, counted, and the corrected line written at D7
   * - Double-bit cache ECC error
     - Line poisoned and made Dirty. An accumulating line becomes plain

Every error is counted in lam_csr. The first error of each class since the
log was last cleared is logged with its address and host, and raises the
interrupt when enabled.

Extent table updates
--------------------

An APB write to an extent is held in wait states until it takes effect.
lam_xtbl marks the extent pending, and lam_sarb grants no new request to it
while ports with other heads keep going. Each slice snapshots its requests
that have been granted and have not issued their final slot, including those
still in intake. A snapshot entry counts as drained once the trace record of
its final slot has left the slice. When both slices report drained, lam_xtbl
writes both RAM copies and completes the APB write. The requests checked
against the old value therefore show on the trace port no later than the
cycle in which the write completes, and the requests granted afterwards are
checked against the new value.

A RAM copy being written cannot take a lookup in that cycle. lam_xtbl raises
xtbl_slice_busy, and the slice holds its intake for the cycle. An APB read
of the extent window waits for a free cycle of slice 0's copy.

After reset lam_xtbl clears both copies, one word per cycle, to every host
denied and atomics disabled. The host ports and the extent window wait until
the clear is done.

Reset
-----

rst_n is asserted asynchronously and released through lam_rst_sync. All
control state is reset, including valid bits, counters, free lists, FIFOs and
state machines, and no logic relies on initial values. RAM contents are not
reset, and each RAM word is written before it is read. No host port and no
APB access is accepted while the engine is in reset or clearing its extent
table. A reset in mid-traffic drops the requests in flight. The host link
logic and the memory must be reset with the engine, as AXI requires of both
ends.

RAMs
----

The RAMs sit behind lam_ram_1r1w or lam_ram_1rw. The wrappers hold the
behavioural model for simulation and, with LAM_ASAP7_MACROS defined, tile the
ASAP7 platform macros. An array of 4,096 bits or fewer stays in flops. The
fakeregfile macros are 1R1W with the write mask tied to all ones. Arrays
deeper than 64 words are banked in fakeregfile_64x64 rather than
fakeregfile_128x64, because the router cannot reach the larger macro's pins
without spacing violations (its M4 power shapes start 24 nm from them). The
macro counts below are those of the synthesized netlists.

.. list-table::
   :header-rows: 1
   :widths: 30 14 10 46

   * - Array (per slice)
     - Words x bits
     - Ports
     - ASAP7 macros
   * - Cache data, 16 lanes of 64 bits and the 32-bit touched mask, each
       with 8 check bits
     - 256 x 1192
     - 1R1W
     - 4 banks of 19 fakeregfile_64x64 (76). The 64-line build has one
       bank of 19
   * - Request payload (data, mask and request fields)
     - 256 x 653
     - 1R1W
     - 4 banks of 11 fakeregfile_64x64 (44)
   * - Response payload
     - 256 x 512
     - 1R1W
     - 4 banks of 8 fakeregfile_64x64 (32)
   * - Write data buffer (data, strobes, poison)
     - 34 x 577
     - 1R1W
     - 10 fakeregfile_64x64
   * - Extent table copy, four extents of 9 bits a word
     - 2048 x 36
     - 1RW
     - One fakeram7_2048x39, 3 bits spare

Tags, cache states, lock entries, request-buffer control fields and slot
contexts are in flops.

The 16 request queues of the host ports are in flops too, although each
holds 8 requests of 645 bits (5,160 bits), above the threshold. In macros a
queue would take 15 fakeregfile_32x46 and use a quarter of their words. That
is about 1,530 µm² of macros against about 2,900 µm² of flops and muxes, but
about 6,900 µm² with the placement halo that the slice layout gives its
macros. The macro's synchronous read would also need a head register and a
bypass to keep the one-cycle path from the ingress register to the arbiter.
The flop figure is the difference between one port synthesized with queues
of two and of eight (``make synth SYNTH_TOP=lam_hport``), halved for one
queue and scaled to eight entries.

Trace
-----

Every data-pipeline slot emits one record at D7. The slice registers it and
lam_csr adds one more register before the trace port. The kinds are TR_OP
(a request's slot), TR_FOLD, TR_WRITEBACK (which a fold-and-writeback
slot also uses), TR_FLUSH and TR_POISON_WB. A record carries the host, tag,
opcode, element type, line, sequence number, status, miss bit, poison and
flags.

Records of one slice are in issue order. The two slices serve disjoint
lines, so their streams need no mutual order. The reference model replays
each slice's records in order, and fold records mark where it must round.

Back-invalidation
-----------------

Hosts may keep read-only copies of lines. A host asks for one with READ_S,
and the response's grant bit says whether it may keep the data. Each slice
tracks every granted copy in a snoop filter, and before an operation changes
a line it sends a BI to every holder and waits until each has answered with a
BI_ACK or timed out. Hosts never hold a writable copy, so a BI returns no
data. The feature is build option LAM_BI.

.. code-block:: text

   Intake 1 ── filter row read ──> Intake 2: hit, way, holders, Recalling
                                   reservation for a READ_S (victim choice)
   lam_lock entry: hit, way, holders, reservation, recall wait, BI wait
   owner turn (changing op, holders) ──> lam_bi_trk ──> per-host BI queues
                                              ^            └─> lam_hport BI
   filter victim with holders ──> recall slot ┘  <── BI_ACK by identifier

Units
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Contents
   * - lam_sfilt
     - Snoop filter of one slice. LAM_SFILT_SETS sets (512, or 64 in the
       layout build) of 8 ways, indexed by PA[15:7] (PA[12:7] with 64 sets).
       Each way has its own 1R1W RAM wrapper of one word a set, holding the
       line tag and the 8-bit holder mask, so a mask write is a whole word
       and needs no read. Valid, pinned and Recalling bits of every way and
       a tree pseudo-LRU per set are in flops. The unit also keeps the eight
       recall slots (victim set and way, the reserving lock entry and line)
       and the extent walk.
   * - lam_bi_trk
     - BI tracker of one slice. 136 sources (128 lock entries and 8 recall
       slots), each with a line, an 8-bit to-send mask, an 8-bit pending
       mask, a generation bit and a stored deadline. It picks one BI per
       cycle through a load stage into two-entry host queues toward the
       ports, matches BI_ACKs by identifier, takes one timeout a cycle and
       reports each source done
   * - lam_lock
     - Each entry gains the line's holder state while the line is locked: a
       hit flag and way, the holder mask, a reservation flag, a recall wait
       (with the recall slot) and a BI wait
   * - lam_hport
     - Per host, a BI output register fed from both slices' queues in turn,
       and a BI_ACK input register, held ready outside reset, steered to the
       slice named in the identifier
   * - lam_csr
     - BI_TIMEOUT and BI_UNRESP registers, five new counters per slice and
       two error classes. The unresponsive mask goes to both slices
   * - lam_xtbl
     - For an update that removes hosts, a filter walk in each slice between
       the drain and the RAM write

Filter lookup and reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Intake 1 presents the set of every request to the eight way RAMs, beside the
lock rows and the tag set. Intake 2 compares the eight tags with the line and
takes the hit way and its holder mask, less the hosts marked unresponsive. A
way that is Recalling never hits, and the lookup reports its recall slot
instead. The filter's write queue and its writes of the last two cycles are
compared by set and way with the row, and the newest value wins, so a lookup
sees every write made before it.

When the request allocates a lock entry, the entry copies the lookup: hit
and way (and the way is pinned), or the recall slot to wait for. When it
appends, the entry already holds the line's state and the lookup is unused.

The row is read for the request that will be in Intake 2 in the next cycle.
A request held in Intake 2 by a full lock set reads its row again in every
cycle, so the result it allocates with is one cycle old at most. A line can
be allocated again in the cycle in which its old entry frees, and its lookup
was then read before the old entry's mask went back to the filter. The new
entry therefore takes the old entry's hit, way and mask, and the write-back
and the pin are left out, so the way stays pinned throughout. When the old
entry's mask has already gone back (see Owners and holders), the new entry
copies the lookup instead. The row view clears Recalling for a way whose
recall ends in the cycle of the lookup, so the entry never waits for a
recall that has already ended.

A READ_S whose host is not marked reserves a way at intake if its lock entry
has neither a hit nor a reservation. A reservation that Intake 3 sees taken
or waiting in that cycle counts, and one that was refused does not, so a
READ_S right behind a refused one asks again. The reservation takes an invalid way, or
else the pseudo-LRU victim, among ways that are neither pinned nor Recalling
and, when any of those has room in its write queue, only among those.
A victim without unmarked holders is taken at once. A victim with holders is
marked Recalling and given a recall slot, and the reservation waits for the
slot's end. With every way pinned or Recalling, or a victim that needs a
recall and no recall slot free, or one that needs none and has no room in
its write queue, the READ_S reserves nothing. The reservation, the pin of an allocation and a
lookup in one cycle see each other's changes, because every change to the
flops is made in one stage and the RAM writes go through the bypassed queue.
The pseudo-LRU is the exception. Its touch is written a cycle late, to keep
the decode of the sets off the reservation path, and a lookup of the same
set in that cycle takes the touch from a bypass, so the victims are those of
an immediate write.

Each way has a write queue of four, and a write that can wait (a reservation
taken at once or a recall end) is queued only while its way's queue holds at
most one write. The victim is therefore chosen among the candidate ways whose
queue has room, and among all candidates only when none has room, in which
case a victim without holders is refused. Reservations land on the first
invalid way of their sets, so without this choice a busy queue of way 0
refused READ_S that the specification requires to be granted. At most three
writes are queued per cycle in all, and every queue that holds a write drains
one a cycle, so the queues never hold the sixteen writes that would leave no
way with room. A set whose eight ways are all candidates therefore never
refuses a victim without holders.

Owners and holders
~~~~~~~~~~~~~~~~~~

An owner waits in its lock entry, outside the ready FIFO and the miss queue,
while any of these holds. Every path that makes an owner (allocation at
Intake 3, handoff at D0, release after a write response) checks them in the
cycle it would route the owner, from the entry's flops.

- The entry waits for a recall of its line (any opcode).
- The operation changes the line (WRITE, fetching atomics, CAS, posted
  reductions) and the holder mask, less marked hosts, is not zero. The entry
  then asks lam_bi_trk for one BI per holder, and the done report clears the
  mask. At a handoff at D0 the host of an EVICT whose slot hands over is
  left out, because that slot removes it from the mask at the same clock
  edge. A change right behind the last holder's EVICT therefore goes ahead
  in that cycle.
- The operation is a READ_S whose entry's reservation waits for a recall.

When the wait ends, the owner is routed as it would have been: to the ready
FIFO if its line is cached, else to the miss queue. An owner that needs no
wait is routed in the same cycle as before, so no hit path gains a cycle.

A waiting owner is kept as the entry's next owner, and the entry is marked
parked. At a handoff the lock simply stays with the entry, and a new owner at
Intake 3 moves into the entry's next field as if it had been appended to an
entry without owner. Each entry works out from its own flops whether its
next owner must wait, so a route selects one bit by lock index, in parallel
with the select of the next owner's record. At D0 the select also takes
whether the entry's wait rests on one live holder alone, and which host that
is. The EVICT's host is compared with it after the select, because that host
is read from the request buffer behind the ready head and comes too late for
the entries. Whether the final slot is an EVICT's is known from the ready
head, ahead of the slot choice. Two changes of the same cycle are added
after the select: a READ_S granted by the final slot that hands
over, and a reservation that Intake 3 has just seen start a recall. A parked
entry asks lam_bi_trk for BIs once its recall wait is over, one entry per
cycle by round robin. One parked entry per cycle whose wait has ended goes
back into the release queue, which hands it over after it checks the wait
once more. A wait that turns out to be empty, for instance after a host
marked in the same cycle, costs only that round trip. An owner whose line was Evicting or Filling at Intake 3 keeps that fact
in its entry while it waits, so a WRITE still goes to the miss queue.

READ_S and EVICT are owners like any other. A READ_S slot is a READ slot.
At its D0 it is granted if its host is not marked and the entry has a hit or
a completed reservation, and then its host is added to the entry's mask and
the entry has a hit. A READ_S miss is granted at its read return slot, also
when the return carries an error. EVICT always goes to the ready FIFO, even
when its line is not cached, and its slot (SLOT_DROP) reads nothing, needs no
spacing and makes no fold. It removes its host from the mask at D0 and is
answered ST_OK with zero data. The grant travels with the slot to the
response and the trace record.

The holder mask is written back to the entry's way with the line's tag, and
the way is unpinned, once the mask can no longer change. That is when the
last owner has issued its final slot or had its write response and no
waiter is behind it. Such an entry still waits in the release queue, and a
backlog there would keep the way pinned past the owner's response. One such
entry per cycle therefore writes back, in every cycle in which the free
from the release queue does not write, and the entry then has no hit. The
entry is picked by round robin into a register, and the write is made in the
next cycle, so that neither the arbiter nor a select by its grant drives the
filter's release port. The entry is checked again in that cycle, and a pick
whose entry has since gained a waiter, been freed or left the queue, or
which meets a free that writes, is dropped and picked again later. An entry freed before its turn writes back at the free. A
request appended to an entry whose mask has gone back copies its own
lookup, as an allocation does, and pins the way again. The write compares
no tag. A pinned way
is never retagged, so it still holds the entry's line, and the write is made
only while the way is valid, pinned and not Recalling. An empty mask
invalidates the way.

Recalls
~~~~~~~

A recall slot sends BIs for its victim line from source 128 + slot. When
lam_bi_trk reports it done, the way passes to the reserving line with an
empty mask and stays pinned, the reserving entry's reservation completes,
and every entry waiting for that slot stops waiting.

BI tracking and timeouts
~~~~~~~~~~~~~~~~~~~~~~~~

A BI identifier is the slice, a recall flag, the lock entry or recall slot,
and the source's generation bit, which flips each time the source asks for
BIs. A source asks at most once at a time. Instead of a down-counter per
source, the tracker keeps a free-running 16-bit cycle count and stores, at
the request, the count plus BI_TIMEOUT as the source's deadline, so idle
sources toggle no flops. A busy source whose deadline equals the count is
flagged expired, and a timeout stage takes one expired source a cycle, in
turn, two cycles after the deadline at the earliest. Every host still unsent
or pending on that source, less one answered in that cycle, then times out.
The tracker reports the hosts to lam_csr, which marks them in BI_UNRESP, logs
ERR_BI_TIMEOUT with the lowest host and the line, and counts them.

The tracker of the slice that times a host out treats it as marked at once
and holds that mark until BI_UNRESP shows it. The rest of that slice (intake,
lock table and filter), and the other slice, see the mark with BI_UNRESP, so
for the cycles between they can still grant the host, record it and ask
BIs for it, which the tracker then strips.
A marked host's column is cleared in every to-send and pending mask and its
host queue is emptied. No further BI is sent to it, its bit is dropped from
every holder mask as the mask is read, and its READ_S is not granted and
reserves nothing. A BI_ACK whose identifier names no pending BI of that host
that the port has taken (a late one, a stray one, or one with the old
generation) is dropped, logged as ERR_BI_STRAY and counted. The mark clears
the columns at the end of its first cycle, so a BI_ACK that the port took in
the cycle before, which reaches the slice in that cycle, still answers its
BI.

Each host port takes its host's BI_UNRESP bit as well. While the bit is set
the port presents no BI and loads none from the slices, and a BI waiting in
its output register is dropped, as in reset. Every BI the host has taken was
therefore taken before the mark, and the host's reset, which software must
do before it clears the bit, forgets them all. A late answer to such a BI
cannot arrive after the clear and be taken for a later BI whose source has
come round to the same generation.

Each slice sends at most one BI per cycle. The tracker picks a host in turn
among those whose queue has room, counting the BI in the load stage, and
then a source in turn among those with a BI for that host. A host that stops
taking BIs fills only its own queue, and its pending sources still time out.

A cycle can take BIs from several host queues, time out several hosts and
see several strays, but each event output pulses once a cycle. The tracker
therefore keeps an 8-bit count per event of those not yet pulsed, so the
counters get every event, a few cycles late. Both counts saturate at 255,
which only the stray count can reach in practice.

Extent walk
~~~~~~~~~~~

An extent write that clears host bits starts, after the drain, a walk of each
slice's filter. The walk takes the filter's read port in the cycles that
intake leaves free, one set per cycle, and holds intake while it reads, so
intake holds for LAM_SFILT_SETS cycles and for any wait on a recall slot.
Every valid way that is neither pinned nor Recalling, whose line is in the
extent and whose mask has a removed host, gets a recall of the removed hosts
alone. A one-entry buffer holds the way found until its recall starts, and
the walk then reads that set again. Once every set is read, intake resumes,
and the slice reports the walk done when no recall slot holds a line of the
extent, its own or a reservation's. lam_xtbl then writes the extent.

After the drain a line of the extent can still be locked by a WRITE miss
waiting for its write response or by a READ or READ_S miss waiting for its
poison rewrite. Its way is pinned and its mask lives in the lock entry, so
the walk reads that set again until the entry has freed and written the mask
back, and only then recalls the removed hosts. A line whose reservation
still waits for its recall is in no way yet, and the walk does not wait for
it. That case relies on the drain to have completed the request, which no
test or proof checks.

The read of the next set is issued in the cycle in which a row comes back,
so the next row is already on its way when a row is examined. A row that
has a match (loaded, or dropped because the buffer is full) or a locked
line of the extent sends the walk back to its own set, but never above the
set that the walk already holds. The walk therefore always returns to the
lowest set not yet fully read, and a row that follows a buffer load cannot
move it past the buffer's set. The buffer is dropped when anything changes
its set (a release, a recall end, a pin or a reservation there), and that
set is then read again. The rule costs one compare of two set flops, which
is off the row-view path.

The walk examines a row without the lock table's release of that cycle,
because the path from the release queue through the row view into the
buffer was too long for the clock. A release changes only a pinned way,
and a pinned way holds its entry's line, so only a release of a line of the
extent can change what the walk finds. Such a release in the row's set
sends the walk back to that set instead, and the read after it sees the
release through the write queue.

Reset and build option
~~~~~~~~~~~~~~~~~~~~~~

Reset clears the valid, pinned and Recalling bits, the recall slots, the
tracker and BI_UNRESP. Hosts are reset with the engine and drop every copy.
Without LAM_BI, READ_S and EVICT get a request error, the filter and tracker
are not built, ``bi_valid`` and ``bi_ack_ready`` are held low, and the new
registers read 0.

Two-line atomics
----------------

A two-line operation (a pair) applies one operation to both lines of an
aligned 128-byte block. The slice bit is PA[6], so the two lines always sit
in different slices, and they share PA[40:7], so they have the same lock
rows, cache set and filter set in both slices. Each half is a request of its
own slice with its own request-buffer entry, lock entry and response. A
top-level unit, lam_pair, joins the two halves. Each slice sends it each
half's vote, and it returns the decision. The build option is LAM_PAIR.

.. code-block:: text

   lam_hport ── pair check ──> half 0 in queue 0, half 1 in queue 1
   lam_sarb ── both heads, both slices' holds ──> one grant in each slice
                                                  + pair entry from lam_pair
   slice: lock ──> BI wait ──> probe slot D0..D7 ──> vote ──> lam_pair
   lam_pair: votes ──> decision ──> park unit ──> ready FIFO ──> final slot

Units
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Contents
   * - lam_hport
     - The open-pair check of the first half against the message behind it,
       the per-half request checks, a pair mark and an error mark in each
       queue entry, and a second bit per tag that counts the two responses
       of a pair
   * - lam_sarb
     - The pair request of each host, a round-robin arbiter over the pair
       requests, the turn flop, and the grant of both slices in a pair cycle
   * - lam_pair
     - 32 pair entries in flops, each with a valid bit, the two votes, the
       decision and the two final flags, the free vector, and one decision
       port per slice
   * - lam_pair_park
     - Per slice, the owner of every half that has probed, the queue of
       owners due for their final slots, the vote and decision ports, and
       the withdrawal of parked halves whose set is held
   * - lam_intake, lam_rbuf
     - The pair control of each request-buffer entry (pair, entry, decided,
       applied and the not-applied outcome)
   * - lam_lcache
     - The probe and answer forms of a slot, the vote at D7, the final slot
       that obeys the decision, allocation for WRITE halves, and the way
       wait that ends in a retry vote
   * - lam_resp, lam_csr
     - The ``pair``, ``half`` and ``applied`` fields of the response, BUILD
       bit 5, four counters per slice and the trace's pair fields

The request grows by one bit to 646, the response by three to 534 and the
trace record by seven to 91. The new fields are the most significant ones,
so every existing field keeps its bits.

Port check
~~~~~~~~~~

A message with ``pair`` set and PA[6] = 0 opens a pair. It moves on to queue
0 like any request, and the port loads the open-pair register with its
fields and its place in the queue. The next message is checked in the
ingress register against that register in one cycle. The per-half request
checks (opcode and element type, alignment, poison) use the same decode as
intake.

The first half enters queue 0 with the pair mark, and a matching second half
enters queue 1 with it. Otherwise the port sets the error mark on the first
half's entry, which is the last one written into queue 0 and may already be
its head, and on the second message. The error mark travels as
``pair_err`` in lam_slice_req_t, and intake answers a marked request with
``ST_REQUEST_ERR`` as an intake error. Without LAM_PAIR the port sets the
error mark on every message with ``pair`` set.

A queue head with the pair mark is not offered to the slice's single
arbiter. It waits until its partner is at the head of the other queue. The
port's tag vector keeps the tag outstanding until the pair's second
response.

Admission
~~~~~~~~~

lam_sarb forms, per host, a pair request when both queue heads carry the
pair mark, and ANDs it with the eligibility of each head in its own slice,
the take condition of both slices and lam_pair's free-entry flag. The pair
arbiter is a lam_rr_arb over these eight bits with its own pointer. One flop
records whether the last cycle admitted a pair. A cycle admits a pair when
some pair is grantable, unless that flop is set and some single head is
eligible in either slice. In a pair cycle both slices load their Arbitrate
registers with the two halves and the entry that lam_pair offered, and the
single arbiters' grant enables are held low, so their pointers do not move.

lam_pair offers its lowest free entry from a registered free vector, so the
offer does not depend on the grant. An admission takes the entry in the
grant cycle, and the entry frees in the cycle after both halves report their
final slots.

The holds apply to the pair as a whole, because the pair's eligibility is
the AND of both halves'. The pending-extent hold therefore stops a pair
before admission, in both slices at once. Each slice takes its snapshot for
an extent update once no granted request of the extent waits to be taken in,
so a pair admitted before the update went pending is in both slices'
snapshots, and intake never holds an admitted half for the update.

Intake is in order in each slice and the halves are granted in one cycle, so
every half reaches its line's waiter list in grant order, and two pairs on
one block are ordered the same way in both slices. The grant order is
therefore one order of every request and pair that both lines' lock orders
follow, and a READ pair reads both lines at its point in it without holding
either lock past its read.

A slice can take in its half some cycles after the other slice, while its
intake waits for a lock entry. That wait cannot close a cycle through the
other slice. A request X that waits at intake in slice 1 for a candidate held
by a half of pair Q was granted after Q. For Q's other half to wait behind a
request Y at slice 0's intake, Y was granted before Q, and for Y to wait on a
half of pair R whose partner is behind X, R was granted before Y and after X.
That gives X after Q after Y after R after X, which cannot be. Parked halves
wait only for their partners' votes, and two pairs on one block hold the two
lines in the same order, so parked halves cannot wait on each other in a
cycle either. The last resource that a parked half holds is its cache way,
which the way wait and the withdrawal below release.

Probe, vote and decision
~~~~~~~~~~~~~~~~~~~~~~~~

A READ half is a READ. Its slot carries the pair flag and entry to the trace
and the response, and it reports its final slot to lam_pair, which frees the
entry once both halves have reported.

A WRITE or fetching half has ``pair`` set in its request kind and issues two
slots. Its first slot at its turn is a probe, which is an ordinary slot of
the operation with its result write, its completion and its lock handoff
suppressed. The half therefore stays the owner of its lock entry, and its
cache way stays pinned, with no change to the lock table. The issue unit
records the owner (lock, request-buffer entry, kind and cache entry) in the
slice's park unit under the pair entry.

The probe votes at D7:

- A fetching half votes no if the line is poisoned, also by a double-bit
  error that the probe finds, and for CAS if the compare fails.
- A WRITE or fetching half votes no if its fill failed.
- A half whose way wait ended (below) votes no for a retry, from a probe
  that reads nothing.
- Otherwise the half votes yes.

The park unit sends each vote to lam_pair on a registered port. A no vote
also queues the owner for its final slot at once, with its own outcome. A
yes vote parks the owner until lam_pair returns the decision. lam_pair
decides a pair applied when both votes are yes and not applied at the first
no vote, keeping its class (retry, compare or other). It sends a decision
only to a half that voted yes, once the pair is decided, one per slice per
cycle by round robin. A half that votes no needs no decision, because its
response depends only on its own vote, and the yes voter's response only on
its partner's class.

The park unit pushes queued owners into the ready FIFO, one per cycle on a
port of their own, and writes the decision into the request buffer's pair
control in the same cycle. When the owner reaches D0 again, the issue unit
finds the half decided and issues its final slot, which hands the lock over
as any final slot does.

An admitted half with a decode or access error is answered by its error
slot, which is its final slot and casts a no vote (class other), so a
partner can never wait for ever.

Final slots
~~~~~~~~~~~

After an applied decision the final slot is the normal slot of the
operation, and it always applies. If D2 finds a double-bit error, or the line
is poisoned, the slot still writes its result, the line stays poisoned and
Dirty, and the response has poison 1. A CAS stores its new value whatever
the compare and answers ``match`` 1. That differs from a single operation on
a poisoned line, which makes no update, and it keeps the halves of an
applied pair from differing.

The data pipeline needs no new ALU operation for this. The probe and the
answer of a fetching half run as a CAS whose new value is its own compare
value, which yields the compare result and the old element and leaves the
line as it was, and those of a WRITE half run as a READ. The applied final
slot of a CAS half runs as a swap of its new value.

After a not-applied decision the final slot is an answer, a slot of the
operation that reads the line for the old element and poison, writes only
an ECC correction, keeps the sticky flags, and answers with the status that
its outcome gives. A half whose way wait ended has no line, so its answer
reads nothing, like SLOT_DROP, and answers ``ST_RETRY``.

A probe writes only the fill (when the probe is a read return), the
corrected line after a single-bit ECC error, or the poison and Dirty state
after a double-bit error. It clears no sticky flags and counts as a
single-stage producer for spacing. A fold ahead of the probe, and the fill,
are made as for any owner.

WRITE halves and the way wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A WRITE half that misses goes to the miss queue like an atomic and allocates
a way. Its read return slot is its probe, which installs the line, and its
final slot is a WRITE hit. A memory write error of the line then reaches the
writeback path (reissue with poison, and the ``ST_MEM_ERR`` of a FLUSH that
waits for it) instead of failing one line of the pair as a request write. A
WRITE half reads the line even with a full mask, to keep one path.

Parked halves keep their ways pinned, so halves of pairs in one cache set can
each wait for a way that a parked half of another pair holds, crosswise in
the two slices. lam_lcache_miss counts the wait of each miss for the set
hold. For a half, the end of the count (64 cycles) at an attempt that finds
no way it could take removes the owner from the miss queue and sends it to
the ready FIFO with no line, instead of raising the hold. Its probe then
votes for a retry, the pair fails with no change, and its parked partner's
final slot releases its lock and way (case R16). A half whose set has a free
way but whose attempts meet intake's lookups of the same set raises the hold
like a single miss, which stops those lookups, and takes the way at a later
attempt. If the set fills first, its next attempt leaves as above and drops
the hold (case R23). A half whose pair was decided before its probe still probes, because
its way wait already bounds how long it can hold the miss queue.

While a single miss holds a cache set, the park unit compares the cache set
of each parked half whose pair is undecided with the hold vector, and sends
one withdrawal per cycle, in cycles without a D7 vote. lam_pair turns a
withdrawal of an undecided pair into a not-applied decision of class retry
for every half that voted yes. The withdrawn half then takes its answer slot
and unpins its way, so the miss behind the hold finds it. Without the
withdrawal a single miss could wait for good on ways pinned by parked halves
whose partners wait behind other single misses in the other slice (case R21
of the design review).

Responses, trace and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each response comes from its own slice's request-buffer entry and completion
list, so the host port needs no join buffer and no completion list waits for
the other slice. The request payload carries the message's ``pair`` bit, so
every response echoes it, and ``half`` is PA[6] of the line.

Each slot of a half carries the pair flag and the pair entry to D7, so the
trace record has them and the reference model can apply both halves of a
pair at one point. ``TR_PROBE`` is record kind 5 and is emitted by every
probe.

The four counters (``pair_admitted``, ``pair_applied``, ``pair_failed`` and
``pair_retry``) are appended to lam_slice_evt_t. lam_csr keeps a mask of the
events that the build has, so the BI and pair counters of a build without
their option read as zero.

Latency budget
~~~~~~~~~~~~~~

A pair hit goes through the single hit path. The first half waits at its
queue head, so admission is in the Arbitrate cycle of the second half. With
the second half accepted in cycle a, a READ pair's slots are at D0 in cycle
a + 5 and its responses are valid in cycles a + 15 and a + 16. A WRITE or
fetching half probes from D0 in cycle a + 5 and votes at D7 in cycle a + 12.
The vote port, lam_pair and the decision port add a register each, the park
unit pushes the owner into the ready FIFO, and the final slot then takes the
hit path again. The specification's rules (a + 17 for READ and a + 29 for the
others) leave a cycle or two above this path.

Changes from the first plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first plan of this feature kept a parked owner in the lock table and let
a probe that votes no be the half's final slot. We built a simpler form:

- A READ half does not keep its lock until the decision. Grant order already
  places a READ pair at one point of both lines' lock orders, and the pair
  model checks that such a READ pair is never torn.
- A probe is never a final slot. A half that votes no issues an answer slot
  straight after its probe, which costs one slot on the failure path and
  removes a second lock handoff point from D7.
- A half keeps its lock by not issuing a final slot, so the lock table has no
  pair wait and no map of pair entries. The park unit in each slice holds the
  owner instead.
- A half whose pair was decided before its probe still probes. Its way wait
  bounds the time it can spend in the miss queue.
- A WRITE half whose fill fails votes no, so a WRITE pair never writes a line
  whose old value was lost.

Verification
~~~~~~~~~~~~

The pair protocol orders the two slices against each other, so it was model
checked before its RTL was written. The pair model (``model/lam_pair.m``, ``make model``)
has two slices, two hosts, pairs and single requests on two blocks that share
a cache set of one way, with the admission order, the locks, parking, the
decision, the way wait and an extent update's hold and drain. It checks
deadlock and that no read sees one line of a pair changed and the other not.
Case R21 also needs single misses in the shared set, the set hold and the
withdrawal.

The directed tests are named ``pair_<case>``. The review cases name theirs
in the design review. The others are:

- ``pair_ops``: every opcode and element type with a two-line form, applied
  and not applied, on both builds with and without LAM_CAS128.
- ``pair_port_checks``: a first half followed by each kind of other message,
  a lone second half, and every pair on a build without LAM_PAIR.
- ``pair_order``: pairs and single requests of eight hosts on a few blocks,
  with a READ pair checker of both lines.
- ``pair_fairness``: all ports loaded with pairs and single requests to
  distinct cached lines, with the arbiter's monitor checking both bounds.
- ``pair_latency``, ``pair_throughput`` and ``pair_dcas_one_block``: the
  figures below.
- ``pair_reset``: a reset with pairs in flight and a first half waiting.

Figures
~~~~~~~

No requirement gives a figure for pairs. The tests print the latency of an
uncontended pair hit of each class (``pair_latency``, which also checks the
rules), pairs per cycle to random cached blocks from eight hosts
(``pair_throughput``), and applied pairs per cycle when eight hosts use the
two-line CAS on one block (``pair_dcas_one_block``). The README gives the
figures. The hit latency, hot line and stream targets are also run with
pairs mixed in (``target_*_pairs``).

Open points
~~~~~~~~~~~

- The pair grant is formed in the Arbitrate cycle. Full-engine synthesis
  meets the clock with it, so it is not formed a cycle ahead.
- A FETCH_ADD pair takes two slots in each slice (probe and final), so
  pairs of fetching operations to cached blocks run at about half a pair
  per cycle. We have not found whether 32 pair entries limit any other
  figure.
- A WRITE half with a full mask still reads its line on a miss.
- A pair answered ``ST_RETRY`` has no bound on its retries while single
  traffic keeps its set locked. A half could raise the set hold at its second
  retry, which would need the port to know that a pair is sent again.

Build options
-------------

The options reach the units as parameters from lam_cfg_pkg, with one
configuration per build.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Effect
   * - LAM_COMBINE
     - Accumulating state, touched masks and the fold. Without it FADD_P
       rounds in the storage format at each add
   * - LAM_HALF
     - BF16 and FP16 posted reductions and their widening
   * - LAM_ECC
     - SECDED on the cache data, with its correction in D2
   * - LAM_CAS128
     - CAS.B128 over two lanes
   * - LAM_BI
     - READ_S, EVICT, the snoop filter, the BI tracker and the BI ports
   * - LAM_CACHE_LINES
     - 256 entries per slice, or 64 for the layout run of one slice
   * - LAM_SFILT_SETS
     - 512 filter sets per slice, or 64 for the layout run of one slice
   * - LAM_PAIR
     - Two-line operations: the port's pair checks, the pair admission,
       lam_pair and the park units. Without it every message with ``pair``
       set is a request error

An operation that the build leaves out gets a request error at intake. The
default build has every option on and the minimal build has them all off.
The accuracy target applies where LAM_COMBINE is on.

Decisions
---------

The following decisions shape the design.

- READ, WRITE and posted reductions address a line and ignore addr[5:0].
  Fetching atomics address one element whose offset must be a multiple of its
  size, and they ignore the byte mask. CAS takes the compare value at the
  element's bytes and the new value at byte offset XOR 32. B128 is legal only
  for CAS and only with LAM_CAS128.
- A posted reduction applies to the elements whose bytes are all set in the
  mask. A partly masked element is a request error, and an all-zero mask is a
  legal no-op.
- READ returns the line, fetching atomics return the old element at its bytes
  with zero elsewhere, and other operations return zero data.
- FLUSH carries its byte length in data[63:0] and covers every line that
  overlaps its range.
- Intake checks in the order decode, request, access, and an error has no
  effect on memory. The legal opcode and type pairs are those of the
  Operations section of the interface specification.
- Each slot emits one trace record at D7. Requests see an extent update in
  trace order, which sets the drained condition above.
- Each accumulating entry has a touched-element mask, and the fold returns
  untouched elements unchanged without flags.
- Memory ORs WUSER into a line's poison on a write with partial strobes and
  replaces it on a full-strobe write.
- Write data is kept per write slot and W follows AW order.
- A READ miss with a read error keeps its lock and entry, answers from its
  return slot and rewrites the line poisoned from a second slot before
  ownership passes.
- A writeback that fails twice puts its slice in containment until reset.
- The set hold and the pending extent are applied in lam_sarb, and responses
  flow to the ports against two credits per host per slice.
