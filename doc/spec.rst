=======================
Kaduna-L2 Specification
=======================

1 Design
========

Kaduna-L2 is built from per-core groups, one crossbar, a set of L2 slices and
one register block, all on one clock. Each core group (``kd_core_group``)
holds a fence sequencer (``kd_scope``) and a write-through L1 (``kd_l1d``).
The crossbar (``kd_xbar``) carries requests from the cores to the home slices
and responses back. Each L2 slice (``kd_l2slice``) is a write-back cache with
its own MSHRs, write-back buffer, journal, epoch and AXI4 master. The register
block (``kd_csr``) starts the maintenance commands and collects errors and
counters. What is visible at the ports is specified in the Kaduna-L2 Interface
Specification, and this document gives the structure that produces it.

The following table lists the units and their instances in the full build.

=================  ==============  ======================================================
Unit               Instances       Contents
=================  ==============  ======================================================
``kd_top``         1               Reset synchronizer, unit instances, enable to the cores
``kd_core_group``  8               One ``kd_scope`` and one ``kd_l1d``
``kd_scope``       1 per group     Outstanding-request counters, fence sequencing,
                                   release-latency measurement
``kd_l1d``         1 per group     L1 tag and data arrays, valid bits, 16 MSHRs,
                                   crossbar request queue and register
``kd_l1_rspbuf``   1 per group     Response buffer, credits and target drain, inside
                                   ``kd_l1d``
``kd_xbar``        1               8x4 request and 4x8 response crossbars, credits
``kd_l2slice``     4               Unit instances, write-back credit counter, error events
``kd_l2ingress``   1 per slice     Ingress FIFO, issue and replay pointers, request credits
``kd_l2tag``       1 per slice     Tag array, tree PLRU, lookup stages P0 to P4,
                                   set-conflict check
``kd_l2action``    1 per slice     P3 action and replay decision
``kd_l2data``      1 per slice     Data and dirty-mask banks, byte merging, D0 to D2
``kd_l2rspq``      1 per slice     Response queue and output register
``kd_mshr``        1 per slice     48 MSHRs, address match, read issue, entry state,
                                   far-atomic sequence
``kd_mshr_list``   1 per slice     Target store and payload RAM, fill offers, target
                                   re-issue, inside ``kd_mshr``
``kd_far``         1 per slice     Far-atomic request and response channel, inside
                                   ``kd_mshr_list``
``kd_evict``       1 per slice     Write-back and write-combining buffer, forwarding
``kd_axi``         1 per slice     AXI4 master, read-beat collection, write responses
``kd_journal``     1 per slice     Dirty-line journal, release drains, tag walks
``kd_epoch``       1 per slice     Slice epoch, scrubber
``kd_atomic``      1 per slice     Two-stage atomic ALU inside ``kd_l2data``
``kd_csr``         1               APB registers, commands, error log, counters
=================  ==============  ======================================================

The types private to the slice units are defined in ``kd_l2_pkg``.

1.1 Configuration
-----------------

The build is chosen by a define (none for the full build, ``KD_CFG_FORMAL`` or
``KD_CFG_REDUCED``) and not by top-level parameters, because the widths of the
packed structs in ``kd_pkg`` follow it. Every unit must elaborate in all three
builds. The sizes of each build are listed in the Kaduna-L2 Interface
Specification, section 1.1.

The layout of ``kd_mshr`` adds the define ``KD_LAYOUT_MSHRS`` to the reduced
build, which sets ``L2_MSHRS`` to 8, because the unit at 48 entries (about
191,000 cells in the full build) is far past one layout block. The layout of
``kd_evict`` adds ``KD_LAYOUT_WBS``, which sets ``WB_ENTRIES`` to 16, the
largest power of two at which the unit stays below the 40,000 cells of one
block after synthesis. Every entry of either unit is the same logic, so the
block keeps every path of the unit, with a smaller fan-in on the entry
selects and the arbiters. No simulation build sets either define.

1.2 Primitives
--------------

Queues, arbiters and credit counters use the shared primitives ``kd_fifo``,
``kd_rr_arb``, ``kd_prio_enc`` and ``kd_credit``. Every array of more than
4,096 bits sits behind ``kd_ram_sp`` or ``kd_ram_1r1w``, whose behavioral
models are used in simulation and whose ASAP7 versions tile the platform's SRAM
and register-file macros. The reset synchronizer is ``kd_rst_sync``. The RAM
build is chosen by the file list, so the design itself has no mode for it.

Both RAM wrappers return read data in the cycle after the read. A unit must
rely only on the behavior that both builds share, which the following table
gives.

=================  =====================================  =========================================
Wrapper            Read data                              Read and write of one row in one cycle
=================  =====================================  =========================================
``kd_ram_sp``      Held from the cycle after a read       Not possible, one port
                   until the next read
``kd_ram_1r1w``    Valid only in the cycle after          Read data undefined, the unit must bypass
                   ``re_i``
=================  =====================================  =========================================

The register-file macros behind ``kd_ram_1r1w`` leave their output undefined
after a cycle without a read and after a read of the row written in the same
cycle. The behavioral model drives its read data to X in both cases, which
Verilator turns into random values and the proofs into a free value in every
cycle. A unit that needs the data in a later cycle must register it or read
the row again. The SRAM macros behind ``kd_ram_sp`` also leave their output
undefined after a write or an idle cycle, but the ASAP7 ``kd_ram_sp`` keeps
the last read data in a register of its own, so that wrapper holds in both
builds. Neither wrapper resets its contents, and read data is undefined until
the first read.

1.3 Clock and Timing Budgets
----------------------------

Every unit runs on one clock of 1,876 ps (533 MHz). Setup is met at the slow
corner of the ASAP7 library and hold at the fast corner. The units are laid
out as separate blocks, and a path that crosses from one unit into another is
split at one point of the cycle that both blocks' port delays share. The slice
top is not a block, because it holds the units. Its own logic (the error
events, the write-back credit counter and the far response gate) is left to
the layout of ``kd_top``.

Port delays are given against a virtual clock that stands for the clock pins
of the neighbouring units. The clock tree of ``kd_top`` must balance the
clock pins of every unit, so a neighbour's flops are clocked together with the
block's own. The source latency of the virtual clock is therefore the block's
own clock insertion delay at the slow corner, measured on its clock tree
midway between the earliest and the latest sink, and the same figure is the
ideal latency of the block's clock until its tree is built. A block that has
not been routed uses an insertion delay of 140 ps at the slow corner and 75 ps
at the fast corner.

The split point of a signal is the time, as a fraction of the 1,876 ps cycle,
by which the sending unit drives it. The sender's block is checked against an
output delay of the rest of the cycle, and the receiver's block against an
input delay of the split point plus 5 % of the cycle for the wire, so both
sides are checked against the same split and the wire is paid once. The
following table lists the split points that the block constraints use.

==========  ========  ====================================================================
Class       Split     Sender
==========  ========  ====================================================================
reg         15 %      A flop, with at most one gate after it
near        25 %      A few gates after flops, such as a count, a pointer compare or a
                      state decode
lookup      30 %      The address of a lookup, selected after flops, answered by the
                      receiver in the same cycle
mid         35 %      A signal that has crossed one unit boundary already and passes a
                      gate or two in the sender
logic       45 %      Logic on both sides, split about evenly
late        65 %      Deep logic in the sender, registered after a few gates by the
                      receiver
answer      65 %      The answer of a lookup, returning to the asking unit
last        75 %      A late signal passed on through one more gate
ext         70 %      A port of ``kd_top``, where the logic outside keeps 30 % of the cycle
                      on either side, so an input arrives at 30 % with the wire
==========  ========  ====================================================================

The fastest sender is a flop with no logic after it, about 19 ps (1 % of the
cycle) after its clock. Hold is checked against that figure on both sides of
a boundary at both corners. An input may change 19 ps after the neighbour's
clock at that corner, and an output must not change before then. The
neighbour's clock at each corner is the block's own clock midway between its
earliest and latest sink at that corner. Once the tree is built, both minimum
delays are given against the clock pin of one sink, the one whose distance
from midway differs least between the corners, with that distance taken off.
The rest of the difference is taken the safe way at each port, so an input
is checked arriving no later and an output holding no shorter than midway
gives at either corner. This is done before the timing repair of clock-tree
synthesis and again at sign-off on the routed tree. One SDC serves both
corners and its virtual clock has one latency, so until the tree is built
both minimum delays are lowered by the difference between the slow-corner and
fast-corner insertion delays. No hold repair runs before the tree is built.

The sender and the receiver of a signal agree when the receiver's input delay
is no earlier than the sender's split point plus the wire, so a receiver may
take a signal later than its sender drives it, never earlier. Where the slice
top adds a gate between two units, the receiver's input delay must be later
than that, because the gate has no other time. ``make pnr`` first checks this
for every input of a unit in ``kd_l2slice`` and ``kd_core_group`` against
every unit output that drives it. The following table lists the connections
that the check accepts and what it compares for each. It fails on any other
form, on a port without a budget and on a signal driven by two units.

======================================  =============================  ==========================================
Connection                              Example                        Compared with the receiver
======================================  =============================  ==========================================
Signal driven by a unit output          ``core_valid``                 The output
Member or bit select of such a signal   ``rsp.kind``                   The output, with the class of the whole
Concatenation                           ``{a, b}``                     Each part
Gate of the top                         ``x && running_q``             Each operand, and the receiver must be
                                                                       later than its sender
Signal assigned in the top              ``assign x = y && z``          The assigned expression
Constant                                ``'0``, ``ERR_FAR``            Nothing
Port of the top                         ``far_rsp_valid_i``            Nothing
Flop of the top, credit counter         ``running_q``                  Nothing
======================================  =============================  ==========================================

A port of ``kd_l2slice`` or ``kd_core_group`` is not a signal between two units
of the same top, and the logic that drives or reads it outside is timed with
``kd_top``. The flops of the slice top and the count of its credit counter
start a path of their own, so they are not compared either. A gate is one of
``!``, ``~``, ``&``, ``|``, ``^``, ``&&`` and ``||``, and any other operator
fails the check.

2 Address Map
=============

The package functions ``slice_of``, ``set_of`` and ``tag_of`` split a line
address into home slice, set and tag, and ``line_of`` rebuilds it from the
three. The slice is the XOR of the line address folded ``SLICE_BITS`` at a
time. The tag is every bit above the low ``SLICE_BITS + L2_SET_W``. The set is
the ``L2_SET_W`` bits above the low ``SLICE_BITS``, XORed with the tag folded
``L2_SET_W`` bits at a time (``set_fold``). The low ``SLICE_BITS`` are not
stored because ``line_of`` recovers them from the slice number, and it
recovers the set bits by folding the tag again. The resulting bit positions
are listed in the Kaduna-L2 Interface Specification, section 4. The L1 indexes
its sets with the low ``L1_SET_W`` bits of the line address (``l1_set_of``).

Without the fold, streams whose bases are a multiple of the slice and set
span apart (GPU buffers are often aligned so) meet in one set of every slice
at once, and the set-conflict check of ``kd_l2tag`` then holds the ingress
head. The fold costs an XOR of at most four inputs per set bit in the full
build, ahead of the tag RAM address and the set compares.

``xreq_slice`` gives the destination of a crossbar request. It is the home
slice for reads, writes and atomics, and the low address bits for
``XOP_SYS_REL`` and ``XOP_SYS_ACQ``, which ``kd_scope`` sends once to every
slice.

3 Core Group
============

Each core group is one ``kd_core_group`` with the parameter ``CORE_ID``, the
core index, which is sent as ``src`` in every crossbar request. The core
request port enters ``kd_scope``, which runs fences and counts the open
accesses of its core. Loads, stores and atomics pass through ``kd_scope`` to
``kd_l1d`` in the same cycle. ``kd_l1d`` drives the core response port and the
crossbar request port, and it receives crossbar responses into its response
buffer. The system fence messages of ``kd_scope`` are placed on the crossbar
by ``kd_l1d``, which hands their acknowledgements back.

3.1 L1 Organization
-------------------

The L1 holds 64 sets of 4 ways with 64-byte lines. The valid bits are flops,
so every valid bit can be cleared in one cycle. The tags are one
``kd_ram_1r1w`` with a row per set that holds the tags of all four ways. The
data array is one single-port ``kd_ram_sp`` of 256 rows of 512 bits, with the
row given by set and way.

The L1 accepts one request per cycle into a two-stage lookup. The tag row of
the request's set is read in the cycle of acceptance. Stage 1 compares the
tags with the valid bits, matches the open MSHRs and starts the data read
(about 220 ps from clock to data). Stage 2 forms the local response, so the
data read never shares a cycle with the response mux. The core response is
registered, so a hit is answered on the core port in the third cycle after
acceptance.

A fill at the head of the response buffer takes two cycles, which are listed
in the following table. The core ready is a register (section 3.6), so a
fill that arrives while it is high first waits one cycle in which it is
lowered.

=========  ==================================================================
Cycle      Work
=========  ==================================================================
Read       The tag row of the fill's set is read. No request is accepted.
Start      The lookup stage is empty. The MSHR is retired and its targets are
           copied out. An installed fill writes the tag row back with its tag
           in the chosen way, sets the valid bit and writes the data array.
=========  ==================================================================

A request may be accepted in the start cycle. Its tag read then meets the
write of the same row, and the register file leaves that read undefined, so
the written row is kept for one cycle and replaces the read row in stage 1
when the sets are equal. The read cycle never meets a tag write, because the
next fill cannot reach its read cycle before its predecessor has delivered its
targets. A clear is not done in the start cycle and waits for the next one.

The crossbar request queue keeps the control fields of a request in flops and
its byte enables, data and compare value in a payload array of the same depth.
The payload is written at acceptance into the slot that the request will take
if the lookup sends it. That slot is always free, because the core is held off
while the queue and the lookup stage together could fill the queue.

The request at the queue head moves into a request register, which drives
``xreq_valid_o`` and ``xreq_o``. The register is loaded whenever it is empty
or its request is taken by ``xreq_ready_i``, so requests still leave at one
per cycle, one cycle later than from the queue head.

3.2 Scope Rules
---------------

Only workgroup-scope loads may hit in the L1 or allocate in it. The following
table gives the L1 action for each request.

==============================  ===================================================================
Request                         L1 action
==============================  ===================================================================
Workgroup load, hit             Data returned from the L1
Workgroup load, miss            Joins an open MSHR of the line (up to 4 targets) or allocates one.
                                When neither is possible it is sent as a non-allocating read
Device or system load           Invalidates the L1 copy, closes any open MSHR of the line, never
                                joins one, and is sent to the L2. Its data is returned and not
                                installed
Store (any scope)               Written through with no allocation. Invalidates the L1 copy and
                                closes any open MSHR of the line
Atomic (any scope)              As a store
==============================  ===================================================================

A closed MSHR still delivers its fill to its own targets, but the fill is not
installed and later loads do not join it. The non-allocating read exists
because the 8 x 16 L1 MSHRs cannot hold the roughly 180 lines in flight that
streaming from memory needs.

A device- or system-scope load must not hit in the L1. An L1 copy may come from
a workgroup-scope fill answered with clean data that is not fresh for system
scope, such as a forward from a non-S write-back entry, and a system load
that hit on it could return data older than its last system acquire
(Kaduna-L2 Protocol Models, section 7.1).

3.3 Acquire Epoch
-----------------

Every L1 miss carries the L1 acquire epoch (``L1_EPOCH_W`` bits) in its source
tag, and its fill returns it. A device or system acquire clears every valid
bit and advances the epoch. A fill is installed only if its epoch equals the
current epoch, its MSHR was not closed and its ``err`` bit is clear. Otherwise
it is delivered to its targets and dropped. A load joins an open MSHR only if
the MSHR was opened in the current epoch and is not closed, so a load accepted
after an acquire never takes data from a read issued before it.

An acquire that would advance the epoch onto a value still held by an
outstanding MSHR waits until that MSHR has been freed, so the epoch compare
cannot alias.

An ``inval_all_i`` pulse is held pending in ``kd_scope`` and served by the
same clear and epoch advance as an acquire. When both are waiting, one clear
serves both. The clear waits for an empty lookup stage and for the alias rule
above. The core is held off from the second cycle of ``inval_valid_i`` until
the clear is done, so a request accepted in its first cycle is ordered before
the clear, or after it when the clear is done in that cycle. An invalidate-all
can therefore stall the core until the oldest stale fill has returned. A
fence never meets this case, because ``kd_scope`` passes no request while it
sequences a fence.

The alias rule is checked against a registered copy of the MSHR epochs'
match, computed for the epoch of the next cycle. An MSHR allocated in the
meantime holds the current epoch and cannot match, so the registered rule may
hold a clear one cycle longer but never lets one through early.

Through fences alone the epoch compare never rejects a fill, because an
acquire waits for every earlier read of its core before it clears the L1. It
is kept for invalidate-all, which clears the L1 while fills are in flight.

3.4 Source Tag and Response Buffer
----------------------------------

The L1 puts into the opaque source tag (``SRC_TAG_W`` = 24 bits) everything it
needs to route the response: the request id, the MSHR index, the epoch and the
request kind (allocating, non-allocating, bypassing, store or atomic). The
crossbar and the slices return the tag unchanged. Its layout is private to
``kd_l1d`` and may change without notice to other units. Fence messages carry
a zero tag, and ``kd_l1d`` recognizes their acknowledgements by
``XRSP_FENCE`` alone.

The response buffer and its drain form ``kd_l1_rspbuf`` inside ``kd_l1d``.
The unit offers the fill at its head to ``kd_l1d``, which reads the tag row,
retires the MSHR and hands the target list back at the start cycle. The
responses of the drain go to the core response register of ``kd_l1d``, which
gives its own hits and errors priority.

The response buffer holds ``L1_RSP_DEPTH`` (8) crossbar responses. The kind,
source tag and ``err`` bit of each entry are kept in flops, and its data and
source slice in a ``kd_ram_1r1w`` that reads the slot of the next head in
every cycle. A response written into that slot in the same cycle is taken from
a register of the last written payload instead, so a response reaches the core
port in the same cycle as with a buffer in flops. The class of the head entry
(fill, direct response or fence acknowledgement) and its ``err`` bit are
registered from a copy kept beside the buffer, so the drain decisions and the
outputs to ``kd_scope`` do not wait for the buffer's read mux. Each freed entry returns one
credit pulse on ``xrsp_credit_o``, and after reset the L1 sends its 8 initial
credits as pulses, one per cycle. Hits and buffered
responses share the core port, and the L1 holds the core off as needed so that
no response is dropped. Since the core never back-pressures, the L1 always
drains its buffer, and the response network always makes progress.

3.5 Fence Sequencer
-------------------

``kd_scope`` takes the core request port. It passes loads, stores and atomics
to ``kd_l1d`` and runs fences itself. It counts every accepted load and atomic
as an open read of the core, hits included, and every accepted store and
atomic as an open write of its home slice. The matching response on the core
port closes the count. ``RSP_LOAD`` and ``RSP_ATOMIC`` close a read, and
``RSP_STORE`` and ``RSP_ATOMIC`` close a write of the slice given on
``rsp_slice``. A counter at ``SCOPE_CNT_MAX`` (63) holds off new requests of
its kind.

Malformed requests are answered inside the core group with ``err`` set and
are neither forwarded nor logged. ``kd_scope`` completes a fence with scope 3
or kind 0 at once. ``kd_l1d`` answers other requests with scope 3, and atomics
whose code is reserved (``amo_op_ok``) or whose byte enable is not one aligned
group (``amo_be_ok``), with zero data. Such a request sends nothing to the
crossbar and changes no L1 state.

A fence holds ``core_req_ready_o`` low from its acceptance until it completes.
The steps are listed in the following table.

===========================  ============================================================================
Fence                        Steps
===========================  ============================================================================
Workgroup, any kind          Completes at once
Device release               Waits until the read and write counters are zero
Device acquire               Waits until the read counter is zero, then clears the L1 and advances its
                             epoch
System release               As device release, then sends ``XOP_SYS_REL`` to every slice and waits for
                             an ``XRSP_FENCE`` from each
System acquire               As device acquire, then sends ``XOP_SYS_ACQ`` to every slice and waits for
                             an ``XRSP_FENCE`` from each
``FENCE_ACQREL``             The release steps, then the acquire steps
===========================  ============================================================================

The fence messages use the crossbar request port of the group, so each enters
its slice's stream behind the core's earlier requests. An acknowledgement with
``err`` set completes the fence with ``err``. For every system release
(``FENCE_REL`` or ``FENCE_ACQREL`` at system scope), ``kd_scope`` pulses
``rel_done_o`` in the cycle in which the fence's ``RSP_FENCE`` is on the core
port and gives on ``rel_cycles_o`` the cycles from its acceptance to that
response, saturating at 2^32 - 1.

3.6 Handshakes in the Group
---------------------------

Every valid and ready pair inside the group keeps valid and its payload stable
until ready is seen, and no ready depends on its own valid.
``l1_req_valid_o`` is a combinational function of ``core_req_valid_i``,
``core_req_i`` and the state of ``kd_scope``. ``core_req_ready_o`` depends on
registered state only: it is high when ``enable_i`` is high, ``kd_scope`` is
idle, no outstanding counter (the read count or any slice's write count) is at
``SCOPE_CNT_MAX`` and ``l1_req_ready_i`` is high. ``l1_req_ready_i`` is a
register of ``kd_l1d``. A counter at its limit therefore holds every op,
fences included, and not only the ops it counts, until a response lowers it.

``req_ready_o`` of ``kd_l1d`` is set from the state of the cycle before, and
it is high after reset. It is low in the cycle after any of the following:

- the crossbar request queue (4 entries) and the lookup stage hold 3 or more
  requests together, counted as if the queue were not popped,
- ``inval_valid_i`` is high and the clear is not done,
- ready is high and a fill at the head of the response buffer waits for its
  tag read, which then follows in the cycle of low ready,
- ready is high, a buffered response waits and the lookup stage holds a hit
  or an error that will take the core response port.

The last two cases lower ready for one cycle at a time, so a stream of hits
is accepted at one per cycle while no fill or buffered response waits.

``inval_ready_o`` is high only when the lookup stage is empty, no fill is in
its start cycle and the registered alias rule of section 3.3 allows the
advance. ``msg_ready_o`` is high when the crossbar request queue and the
request register are both empty, and an accepted message enters the request
register. For a release, ``msg_valid_i`` is raised only once every earlier
access of the core has completed, so the message is taken at once. An acquire
waits only for the core's reads, so its message may find earlier stores in the
lookup stage, the queue or the register. The queue keeps priority, and the
message leaves behind them.

3.7 L1 Port Timing
------------------

``kd_l1d`` drives its requests to the crossbar and its ready to the core from
flops, and an input from another unit passes at most a compare or a small mux
before its first flop. The following table gives the timing of each port at
the unit boundary.

========================  ===  ===============================================================
Port                      Dir  Timing
========================  ===  ===============================================================
``req_ready_o``           out  Register
``xreq_valid_o``          out  Register
``xreq_o``                out  Register
``xrsp_credit_o``         out  Register
``core_rsp_valid_o``      out  Register
``core_rsp_o``            out  Register
``rsp_slice_o``           out  Register
``inval_ready_o``         out  Decoded from registers
``msg_ready_o``           out  Decoded from registers
``fence_rsp_ready_o``     out  Decoded from registers
``ack_valid_o``           out  Decoded from registers
``ack_err_o``             out  Register
``req_valid_i``           in   Gates the lookup stage and payload registers and the tag read
``req_i``                 in   Registered in the lookup stage, the payload array and the tag
                               read address, with the atomic byte-enable compare
``inval_valid_i``         in   Gates the clear of the valid bits, the epoch advance, the
                               MSHR epoch guard and the next ready
``msg_valid_i``           in   Loads the request register
``msg_i``                 in   Selected into the request register
``fence_rsp_valid_i``     in   Selected into the core response register
``fence_rsp_id_i``        in   Selected into the core response register
``fence_rsp_err_i``       in   Selected into the core response register
``xreq_ready_i``          in   Loads the request register and pops the request queue
``xrsp_valid_i``          in   Writes the response buffer
``xrsp_i``                in   Written into the response buffer, with the class compare
========================  ===  ===============================================================

Against the design without the request register, a request reaches the
crossbar one cycle later, and a fill that arrives while the core ready is high
starts one cycle later. The hit latency at the core port does not change.

4 Crossbar
==========

Each direction is a buffered crossbar. Every input has a shared buffer of
``XBAR_IN_DEPTH`` (8) entries, and entries for one output leave an input in
arrival order. Shared input buffers avoid the head-of-line blocking of a plain
FIFO input, which would cap a slice near 0.8 requests per cycle under uniform
traffic.

A separable round-robin allocator matches inputs to outputs every cycle in two
passes. In the first pass each output offers its grant to one input that holds
an entry for it, and each input accepts the first offer in its own round-robin
order. An output pointer moves only when its offer is taken, which keeps the
pointers of different outputs apart under load. In the second pass, in the
same cycle, the outputs left unmatched offer again among the inputs left
unmatched, with round-robin pointers of their own. Each input still accepts
one grant per cycle. A single pass leaves uniform traffic near 0.90 transfers
per output per cycle, because outputs that pick the same input lose the cycle.

The switch has two stages. The allocator registers its grants and takes the
output credit in one cycle, and the payload (711 bits on the request side)
moves through the selected mux in the next. Arbitration and the fan-out of a
wide select do not fit one 1,876 ps cycle together. Outputs are registered.

Each input buffer (``kd_xbar_inbuf``) keeps its payloads in a ``kd_ram_1r1w``
register file of ``XBAR_IN_DEPTH`` rows. Only the control of the buffer is in
flops: the free slots, and one FIFO of slot numbers per output, which holds
the destination implicitly. The payload is read in the grant cycle at the
slot that the allocator has just picked, so it leaves the read register in
the payload stage. The allocator therefore ends at the read address of the
register file (about 50 ps of setup) as well as at the grant registers. A
slot is freed on the clock edge that ends the cycle of its read, so a new
entry is written into it only after the read. An entry written in one cycle
is offered to the allocator in the next, so a row is never read and written
in one cycle.

The request side has 8 inputs and 4 outputs. Each output holds credits for its
slice's ingress FIFO of ``INGRESS_DEPTH`` (16) entries. The counter resets to
zero and the slice returns its 16 credits once its tags are initialized. The
response side has 4 inputs, fed from the slice response queues with a
valid/ready handshake, and 8 outputs, each holding credits for one L1 response
buffer.

The throughput target is at least 0.92 transfers per cycle at every slice port
under uniform random saturated traffic, in both directions. On the request
side this is the rate of each output, and on the response side the rate of
each input. The target is set per slice port because four slices can deliver
at most 0.5 responses per cycle to each of the eight core ports.

Because per-source order to each slice is FIFO and each line has one home
slice, per-source same-address order holds across the crossbar. The two
networks are independent. The L1 always drains its responses, so the response
network always drains, the slices always make progress and the request network
drains in turn.

5 L2 Slice
==========

The slice top (``kd_l2slice``) joins the slice units and holds the
write-back credit counter and the error event registers. The ingress FIFO and
its request credits are in ``kd_l2ingress``, and the response queue and the
slice output register are in ``kd_l2rspq``. The lookup stages P0 to P4 are in
``kd_l2tag``, which places the P3 decision in a combinational unit of its own
(``kd_l2action``). The data stages D0 to D2
are in ``kd_l2data``, and the MSHRs with their target lists are in
``kd_mshr``. Ops are of three kinds (``kd_l2_source_e``): core requests from
the ingress, fills from memory or from a write-back forward, and MSHR targets
handed back after a fill.

5.1 Line State and Freshness
----------------------------

Each way has a tag entry (``kd_l2_tag_entry_t``, 32 bits in the full build) and
a 64-bit dirty byte mask, which sits in the mask array beside the data. The
following table lists the tag entry fields.

=============  ====  ==============================================================
Field          Bits  Meaning
=============  ====  ==============================================================
``tag``        23    Tag
``valid``      1     V, the way holds a line
``full``       1     F, all 64 bytes were valid when the line was filled
``sys``        1     S, a system-scope request has touched the line
``dirty``      1     D, the mask has a bit set
``journaled``  1     J, the line has a journal entry
``epoch``      4     E, slice epoch when the line was filled or last lost F
=============  ====  ==============================================================

A line is fresh for a request when it is not S and the request is not at
system scope, or when it is S and E equals the slice epoch. The valid bytes of
a line are all 64 when F is set and the line is fresh, and otherwise only its
dirty bytes. A system-scope request that finds a non-S line treats it as not
fresh and makes it S, so clean data filled before the last system acquire is
never promoted to fresh S data. A line allocated or filled for a system-scope
request is installed S.

A store that finds its line not fresh for its scope clears F and sets E to the
slice epoch in the same tag write, and a system-scope store also sets S. Only
its dirty bytes then stay valid. This covers a system store to a non-S line
and any store to a stale S line. Without it, an old clean byte could become
fresh S data, either when E matches the slice epoch again after a wrap or when
a non-S line filled after an acquire is made S (Kaduna-L2 Protocol Models,
section 7.5). A store to a fresh line leaves F and E as they were. The
pipeline stage in which each of these rules reads the slice epoch is given in
section 5.9.

The following table lists the action for each request at P3.

=================  ==================================================  ================================================
Request            Line present and holding the needed bytes           Otherwise
=================  ==================================================  ================================================
Load               Hit, line returned                                  MSHR allocated or joined, fill merged under
                                                                       the mask
Store              Bytes merged, D set, acknowledged                   Line allocated without a read (V = 1, F = 0),
                                                                       bytes written, acknowledged
Device atomic      Performed in the slice, old value returned          MSHR, performed after the fill
(and workgroup)
System atomic      Dirty bytes written back, line invalidated, far     The same without the write-back
                   atomic sent
=================  ==================================================  ================================================

A load or atomic needs the line full and fresh, and a store needs only the line
to be present. A load or atomic always fetches when the line is not full and
fresh, even if the bytes it needs happen to be dirty, so the lookup needs only
the summary bit D.

5.2 Pipeline
------------

Every operation on slice state passes through one in-order pipeline at one
operation per cycle. The following table lists the op sources in priority
order.

========  ============================================  ====================================
Priority  Source                                        Note
========  ============================================  ====================================
1         Delayed epoch advance (section 5.9.3)
2         Fills (from ``kd_axi`` or forwarded)          Yield one cycle to a core follower
                                                        (section 5.2.3)
3         Re-issued MSHR targets, far-atomic results
4         Release drain and walk operations             Held under the write-back hold.
                                                        Second while urgent (section 5.2.4)
5         Core requests from the ingress FIFO
6         Scrubber                                      Takes turns with core requests while
                                                        urgent (section 5.9.5)
========  ============================================  ====================================

The following table lists the stages.

=======  ===================================================================================
Stage    Work
=======  ===================================================================================
P0       Arbitration, set index, set-conflict check
P1       Tag read (1R1W register file), PLRU read (flops), MSHR and write-back address match
P2       Tag compare, freshness, victim choice, MSHR choice for an allocation
P3       Action and replay decision, write-back credit
P4       Tag and PLRU write, MSHR allocate or join, journal append, write-back allocation
D0-D2    Data and mask bank access, merge, atomic ALU, data write, response
=======  ===================================================================================

The compare and victim choice after a register-file read, and the action that
depends on the victim, do not fit one cycle together (about 2.1 ns), so they
sit in P2 and P3. The tag array is a 1R1W register file, so a tag write in P4
never blocks a read in P1.

The pipeline never stalls. An op that leaves P0 moves one stage per cycle to
the end of D2, and a replay cancels ops but never holds them. P0 therefore
issues an op only when what the op needs downstream is already reserved, and
it decides from registers only: the offered ops, the stage registers and the
credit counters. Every op that another unit offers to P0 leaves that unit from
a register, with its set index already formed (``set`` in ``kd_l2_op_t``). A
source uses its ready only to move its own state, and never passes it on to a
third unit in the same cycle.

The set-conflict check holds an op in P0 while an older op that may write the
same set is in P1 or P3, or in P2 unless the two ops form a follow pair
(section 5.2.3). An op in P4 does not hold it, because every update that P4
makes is seen by the P1 lookup of the next cycle or forwarded to a follower in
P2. Two ops of one set therefore issue two cycles apart as a follow pair, or
four or more cycles apart, never one or three. A load counts as a writer until P4 has decided that it hit, because a load that
misses allocates its MSHR only in P4. A store to the line that followed it
closely would otherwise find no MSHR, be applied before the fill and be
answered before the load (Kaduna-L2 Protocol Models, section 7.7).
``kd_l2tag`` counts every op in P1 to P3 as a writer, which meets this rule.

A system acquire, a system release and the delayed advance of section 5.9.3
read and write no set, so they neither wait on the check nor count as
writers. They do not read the tag row either, because no lookup result of
theirs is used. The address of an acquire or a release is the slice number,
which can also be a line address with an open MSHR, so the MSHR lookup may
hit for it while no way matches. Every check on lookup results therefore
covers only ops that have a set.

The victim is the first invalid way, or else the tree-PLRU choice among the
unlocked ways. A way is locked while an MSHR holds it or a write-back read of
it is pending, and a locked way is never chosen.

The data and mask arrays are single-port without a write mask, so they are
split into four banks by the low set bits. An op that writes a bank without
reading it (a full-line store hit, a store that allocates over a clean or
invalid victim, a fill with an empty merge mask) writes in D0. An op that
reads the bank before it writes it, a read-modify-write, reads in D0 and
writes in D2. Because the pipeline does not stall, the op in D0 and the op
issued two cycles earlier, then in D2, would meet in one bank. P0 therefore
holds, for one cycle, an op that may use a bank in D0 while the op in P2 may
write the same bank in D2. The following ops count as such writers at P0:

- a core store with a nonzero byte enable (a partial store, or a full-line
  store that may evict a dirty victim),
- a core atomic below system scope,
- a re-issued store or atomic,
- a fill with a nonzero merge mask.

A load is never a writer, so the all-load stream of use case 1 is never held.
Every op that may follow two cycles behind uses a bank, so a writer holds its
follower at P0 while in P2 and then in P3, and the pair issues four cycles
apart. An older op four or more cycles ahead writes its bank in D2 no later
than the cycle before the younger op reaches D0. The older op of a follow pair
is no writer and accesses its row only in D0, two cycles before the younger op
does. The early write of a write-only op therefore never passes an older
access to its row.

The slice holds a ``kd_credit`` counter for the write-back buffer
(``WB_ENTRIES`` credits), and an op that allocates a write-back takes one
credit at P3. A core request that finds no credit is replayed, and a
re-issued target that finds none goes back to its entry (``MSHR_RETRY``).
Section 5.2.4 gives the cases in which a core request or a re-issued target
finds no credit even when one is left.

5.2.1 Response Credits
~~~~~~~~~~~~~~~~~~~~~~

Every response of the data stage is written into the response queue (section
5.3) without a ready, so room for it is reserved at P0. ``kd_l2tag`` holds a
counter of response credits, which starts at the queue depth. An op takes at
P0 one credit for every response that it may produce in D2, as the following
table lists, and P0 issues it only when that many credits are left. Credits
are taken nowhere else.

=============================================  ======================================
Op                                             Credits taken at P0
=============================================  ======================================
Core request, of any kind                      1
Fill                                           k, its leading loads (section 5.2.2)
Re-issued target                               1
Far result                                     1
Drain, walk and scan op                        0
Scrub op, delayed advance                      0
=============================================  ======================================

An op returns at P3 every credit that it took and will not use, once its
action is known. That is all of them for an op replayed at P3 or left without
a data op (a miss, a parked acquire), and its credits less its responses
otherwise (a system release, a victim read, a refetch). A core op in P1 or P2
that a replay cancels returns its credit in the cycle of the replay. A credit
also returns in the cycle after a response leaves the queue side for the slice
output register. The counter is never negative and never exceeds the free
places of the queue.

An op that needs more credits than are left reserves them. While it waits, P0
issues no op of a lower source that takes a credit, so a fill with a long
target list is never starved by a stream of single-credit hits, and only one
place decides from the count. Ops that take no credit may still pass it.

5.2.2 Fills in D2
~~~~~~~~~~~~~~~~~

A fill carries the number k of leading loads that it answers (``credits`` in
``kd_l2_op_t``) and the requesters of those loads (``dest``). ``kd_mshr_list``
counts k from the target store as it writes the fill into its two-entry fill
offer queue (section 5.4.1), and the fill answers exactly those k loads,
whatever joins the list later. A load that joins after the count, behind the
k, is served after the fill as a re-issued target, so the credits taken at P0
and the responses in D2 always agree.

A fill answers its loads one per cycle, so it holds D2 for k cycles. In the k
minus 1 cycles after a fill, P0 issues no op that may use the data stage, an
acquire answered at once included. Only scrub ops and the delayed advance pass
P0 in those cycles. A read-modify-write fill writes its bank in its first D2
cycle.

5.2.3 Same-Set Follow
~~~~~~~~~~~~~~~~~~~~~

Two ops of one set form a follow pair when each is a core load or store
(``XOP_READ`` or ``XOP_WRITE``) or a fill, their lines differ, and the older
op is no writer of its bank (section 5.2). The younger op of a pair may enter
P0 while the older op is in P2, two cycles behind it. Any other op enters P0 at
the earliest while the older op of its set is in P4, four cycles behind it. No
op enters while the older op is in P1 or P3: three cycles behind, its P1 read
of the 1R1W tag register file would meet the P4 write of the same row. A
follower may itself lead a pair, so a chain takes one op of a set every two
cycles. A streamed line needs two ops of its set (the miss and the fill), and
the fills of one set arrive one every two cycles.

A core op that may enter P0 only as a follower is held for the next two
cycles if it does not enter. A fill offered beside it yields the cycle to it
when the fill could enter in the next cycle as well: its set differs from the
core op's, no older op of its set is in P2, the op in P1 writes no bank of its
set in D2, and more response credits are left than it takes. It never yields
twice in a row, nor while a delayed advance, an urgent maintenance op, a
re-issued target, a far result, a maintenance op or a scrub op is offered, so
it enters in the next cycle. The yield does not wait on the replay decision
of P3, so a replay in its cycle leaves the cycle empty. Without the yield, a
fill that takes the slot of a chain of core ops pushes it two cycles, and with
eight streams aligned on one set of one slice 9 % of P0 cycles were left
empty.

An op four or more cycles behind reads the tag row in P1 after P4 has written
it, and every unit that the lookup reads shows the P4 update of the older op
from that cycle on. A follower two cycles behind is in P1 while the older op
is in P3 and in P2 while it is in P4, and takes the P4 update in P2. The
following table lists each P4 update and where the follower sees it.

=================================  ====================  ====================================================
P4 update                          Unit                  Seen by the follower
=================================  ====================  ====================================================
Tag row and PLRU                   ``kd_l2tag``          Written at the end of P4, read by the P1 of the next
                                                         cycle. A follower two cycles behind takes the row
                                                         and PLRU that P4 writes (``tag_wdata``,
                                                         ``plru_wdata``, with F and E of a fill) in P2 in
                                                         place of its read data. The register file never
                                                         sees the read and the write of one row in the same
                                                         cycle
J bit                              ``kd_l2tag``          Part of the tag row
MSHR allocate, join, fill close    ``kd_mshr``           Entry registers written at the end of P4. The address
and pop                                                  match and the lock vector of P1 and the entry view of
                                                         P2 are formed from them. The lines of a follow pair
                                                         differ, so the older op changes neither the hit nor
                                                         the entry of the follower
Way locks                          ``kd_mshr``           Formed from the entry registers, as above. A follower
                                                         two cycles behind adds in P2 the way of an MSHR that
                                                         P4 allocates, and sees a way freed by a fill in P4
                                                         as still locked
Free vector                        ``kd_mshr``           Formed from the entry registers and encoded in P2,
                                                         leaving out the entries that the ops in P3 and P4
                                                         may allocate (section 5.4)
Write-back credit                  ``kd_l2slice``        Taken at P3, so the counter is already updated
Journal append                     ``kd_journal``        Not read by the lookup. The J bit in the row is
Write-back entry                   ``kd_evict``          Forwarded (see below)
=================================  ====================  ====================================================

A write-back is decided at P3 and reaches ``kd_evict`` only from D2, and
``kd_evict`` places it in the first of its allocation stages, so the entry
becomes visible to the lookup four cycles after P4. The data stage forwards
the write-backs in flight instead. It compares the line of the op in P1 with
the eviction address of the ops in D0, D1 and D2 (``wb_pending_i``), and a
hit counts as a write-back entry that cannot forward (section 5.5, rule 4).
An older op four or more cycles ahead is in D0 to D2 when its follower is in
P1, or its entry is visible. The older op of a follow pair is still in P3
then, so the follower compares its line in P2 with the eviction address of
the op in P4, and a hit counts the same way. That entry is visible from the
cycle after the older op's D2, the first cycle in which ``kd_mshr`` can check
the line of an MSHR that the follower allocates (section 5.4). The lookup
therefore sees the write-back in every cycle, and no op has to wait for P4 to
empty.

5.2.4 Write-Back Credits and the Maintenance Wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A way op of a drain or walk (``MAINT_DRAIN``, ``MAINT_FLUSH`` or
``MAINT_INVAL``) is never replayed, so ``kd_journal`` offers it only when the
credits held exceed the ops ahead of it that may still take one. P0 marks
each op that it issues as a possible taker. The mark is set for a way op, and
for a core request or re-issued target when no way op is reserved (see
below). ``ops_ahead_o`` counts the marked ops in P1 to P3. An unmarked op
finds no credit at P3.

The credits held less the marked ops in P1 to P3 fall by at most one per
cycle, because P0 marks at most one op per cycle and a marked op that takes
a credit at P3 leaves P3 in the same cycle. Returned credits and cancelled
ops only raise the difference. ``kd_journal`` therefore registers the
compare with a margin of one credit. A way op is offered in a cycle only if,
in the cycle before, the credits exceeded the marked ops by at least two.
The credits then still exceed the marked ops when the op is offered, and
neither count has a path to ``maint_valid_o``. The margin costs one credit
that a way op cannot use while it waits, and one cycle after the credit
returns.

A way op reserves the write-back credits from the cycle in which it reaches
the head of the offer queue of ``kd_journal`` until P0 takes it
(``wb_reserve_o``). While it is reserved, a core request or re-issued target
finds no credit at P3, whether it was marked or not, so credits that return
with write responses reach the way op. A core request or re-issued target
also finds no credit under the write-back hold of section 5.9.3.

A maintenance op at the head of the offer queue counts the cycles in which it
is not taken, including the cycles in which it lacks a credit and is not
offered. After ``MAINT_WAIT`` (8) such cycles it becomes urgent
(``maint_urgent_o``), and it stays urgent until P0 takes it. While an urgent
op is offered, it ranks below the delayed advance only, and P0 issues none of
the following ops:

- an op of its set,
- a writer of its bank, as listed in section 5.2,
- a fill that answers more than one load.

The set is then free of older ops after at most 3 cycles and its bank after at
most 2. A fill that issued before the op became urgent keeps the data stage
for at most ``L2_TARGETS`` minus 1 cycles. An urgent op that is offered is
therefore taken within ``URGENT_WAIT`` = max(3, ``L2_TARGETS`` - 1) cycles.
Fills held meanwhile wait in the fill offer queue of ``kd_mshr``, which holds
the AXI R channel. A scrub op of its set is held too.

A maintenance op is not taken while the write-back hold of a parked acquire
is on (section 5.9.3). Those cycles do not count, and an urgent op held that
way holds nothing, because the scrubber must still pass every set to end the
hold. The following table gives the resulting longest waits, counted from the
cycle in which the op reaches the head of the offer queue, with the credit
condition of a way op met and no hold.

===============================================  ==========================  ============  ==========
Wait                                             Rule                        Formal build  Full build
===============================================  ==========================  ============  ==========
Urgent op, offered, to P0                        ``URGENT_WAIT``             3             7
Maintenance op at the head to P0                 ``MAINT_WAIT`` +            11            15
                                                 ``URGENT_WAIT``
===============================================  ==========================  ============  ==========

A way op that lacks a credit becomes urgent in the same way. While it is
reserved, no op ahead of it is marked, so the difference of credits and
marked ops does not fall. It is taken at most ``URGENT_WAIT`` + 1 cycles after
the credits first exceed the marked ops by two, or ``MAINT_WAIT`` plus
``URGENT_WAIT`` cycles after it reached the head, whichever is later.

5.3 Ingress and Replay
----------------------

Core requests wait in the ingress FIFO (``INGRESS_DEPTH``, 16 entries) and
retire in arrival order. A core request that cannot complete at P3 is
replayed. It and every younger core request in the pipeline are cancelled, and
the ingress re-issues them from its head. The causes are MSHRs full, target
list full, write-back credits short (or held or reserved, section 5.2.4) and
every way of the set locked. A system acquire is never replayed. Internal ops are never
cancelled, so fills keep freeing MSHRs while core requests wait.

The ingress keeps an entry until its request passes P3, the last replay point,
then frees it and returns its credit. The credit loop (grant, payload, output
register, ingress write, payload read, P0 to P3, credit return) is about 11
cycles, and the L2-resident stream needs 0.9 requests per cycle per slice,
hence 16 entries.

The fields that P0 decides on and the fields read at the oldest entry are
kept in flops. The rest of the request is kept in a ``kd_ram_1r1w`` register
file of ``INGRESS_DEPTH`` rows, which only the issue pointer reads. The
following table lists where each part of an entry is kept.

===============================================  ==============  ==========================
Field                                            Kept in         Read by
===============================================  ==============  ==========================
Set index (``set``)                              Flops           Issue
Writer mark (``bank_write``, section 5.2)        Flops           Issue
Line address (``addr``)                          Flops           Issue and oldest entry
Malformed-atomic flag                            Flops           Oldest entry
``op``, ``scope``, ``amo``, ``size``, ``src``,   Register file   Issue
``tag``, ``be``, ``data``, ``compare``
===============================================  ==============  ==========================

The set index, the writer mark and the malformed-atomic flag are formed as a
request is written. The register file is read in every cycle at the slot that
the issue pointer will hold in the next cycle (after the grant of P0 or a
replay), so its read register holds the offered request and is never stale
while the request waits. Only entries written before the current cycle are
read, which keeps the read away from the row being written. The issue valid
(``core_valid_o``) is registered with that read, so a request that finds the
queue empty is offered two cycles after it is written. A stream of requests
is offered one per cycle.

Responses leave through the response queue and the slice output register,
which drives ``rsp_valid_o`` and ``rsp_o``. The queue holds 16 responses. A
response from D2 goes straight to the output register when the queue is empty
and the register is free or being emptied, and otherwise waits in the queue.
The queue is a ``kd_ram_1r1w`` whose read register holds the queue head, and
the next entry is read in the cycle the head leaves. A response written in a
cycle is read at the earliest in the next one.

The credit of a response that leaves the queue side is returned to
``kd_l2tag`` from a flop in the next cycle (``rsp_credit_o``). The output
select depends on the D2 response and the crossbar ready, which arrive too
late in the cycle to reach the counter of ``kd_l2tag`` through it. The credit
loop (P0 to D2, the registered return, then the counter) is therefore 9
cycles, so 9 credits keep one response per cycle. When a fill issues, the
credits still held are those of the responses that leave D2 from the cycle
before its issue up to its own first response, at most 8 because D2 passes
one response per cycle. The 16 places therefore also cover a fill with the
largest target list (``L2_TARGETS``, 8) beside a stream of hits.

The answers of ``kd_journal`` (release acknowledgements) and ``kd_epoch``
(answers to parked acquires) take no credit. Each unit's answer is taken into
a one-entry answer register of its own whenever that register is empty, so
``ack_ready_o`` and ``acq_ack_ready_o`` come from flops. The answers merge at
the output register, taking turns with the queue side, and the journal's
answer goes before the epoch's. An answer that has the turn in the cycle it is
taken goes on to the output register in that cycle. Otherwise it waits in its
register, which takes no further answer until it has left. An answer therefore
reaches the output register in the first cycle in which it has the turn, and
it waits behind at most one response however long a stream of hits is.

A hit can be answered before an older miss, and a system
atomic, which is performed when the far end accepts it, is answered only after
its far response. Responses therefore follow neither the acceptance order nor
the perform order (Kaduna-L2 Interface Specification, section 13).

5.4 MSHRs and Target Lists
--------------------------

A slice has ``L2_MSHRS`` (48) entries with an address match in flops and
ordered target lists of ``L2_TARGETS`` (8). ``kd_mshr`` keeps the state, line,
way, flags and merge mask of every entry in flops, with the head and tail of
its list, because several selects read them. The targets are kept in
``kd_mshr_list``, in a target store of one ``kd_ram_1r1w`` bank per list slot
addressed by the entry, and their store data, byte enables and compare values
are kept in a payload RAM addressed by entry and slot. The refetch marks
change after a join, so they are kept in flops beside the store. The MSHR
index is the AXI read id.

A load or atomic miss allocates an entry and reserves its way in P4. The
store data, byte enable and compare value of the first target are written to
the payload RAM as for a join, because an allocating atomic is later
re-issued or sent far from there. The victim
is evicted then, through ``kd_evict`` if it is dirty. A store that misses with
no entry for its line allocates the line without a read. Every later request to
a line with an entry joins its target list, whatever its op, and stores that
join are applied and acknowledged only when their turn comes. This keeps
per-source same-address order, and a release, which starts only after the
core's stores are acknowledged, never misses a store held in a list. Joins and
the close of a list are decided in the same stage (P4), so a request either
joins or sees the installed line.

The P4 command that ``kd_l2tag`` sends to ``kd_mshr`` (``kd_mshr_cmd_e``) has
the effects given in the following table.

=================  ==================================================================
Command            Effect
=================  ==================================================================
``MSHR_ALLOC``     The entry takes the line, its way and its first target
``MSHR_JOIN``      The target is appended to the list, with a refetch mark when the
                   rules below require one
``MSHR_FILL``      The k leading loads counted at the offer are removed from the
                   list, and the entry is freed if the list is then empty
``MSHR_POP``       The head target is removed, and the entry is freed if the list is
                   then empty
``MSHR_REFETCH``   The head target loses its refetch mark, and the entry reads the
                   line again
``MSHR_FAR``       The system atomic at the head starts its far sequence
                   (section 5.10)
``MSHR_FAR_DONE``  The head atomic is removed after its far response, and the entry
                   reads the line again, or is freed if the list is then empty
``MSHR_RETRY``     The head target is handed back unchanged and re-issued later
=================  ==================================================================

Each time an entry issues a read, it takes the line's valid bytes at that
moment as its merge mask. The mask is empty for an absent or invalidated line
and is the dirty mask, with any applied target stores, for a partial or stale
line. A read is issued only when ``kd_evict`` holds no entry for the line
(``check_hit_o`` low), or it is served by a forward (section 5.5).

Read issue is a three-stage pipeline that overlaps entries. A round-robin
arbiter picks one waiting entry per cycle into a register, the picked line is
checked against ``kd_evict`` in the next cycle, and the resulting read or
forward request is then held on its channel until it is accepted. An entry in
either of the last two stages is not offered to the arbiter again. An entry
that may neither read nor forward is dropped at the check and waits for its
next turn. A slice can therefore issue one read per cycle, while only one
forward is outstanding at a time.

Each entry has a current bit. It is set when the entry issues its read and is
cleared by every current clear (section 5.9.6). A request joins plainly while the read is
not yet issued or the bit is set, and otherwise joins with a refetch mark. A
system-scope request joins plainly only if the entry's fill will be fresh for
system scope. The read must have been issued since the last current clear or
not be issued yet, and the fill must not come from a non-S or non-current
write-back entry. Otherwise the request joins with a refetch mark, and a fill
forwarded from a non-S entry is installed not full when the line has become S
(Kaduna-L2 Protocol Models, section 7.6). The entry issues a new read for a
refetch-marked target once the targets ahead of it are served.

The fill op merges memory data under the merge mask (a plain write when the
mask is empty) and answers its k leading loads from the merged line (section
5.2.2). It installs
F only if the entry's current bit is still set when the fill is installed. The
slice epoch that the fill installs as E must be sampled no later than the
current bit that decides F. If the epoch were sampled later, an advance
between the two samples would install data read before the acquire as full and
fresh under the new epoch (Kaduna-L2 Protocol Models, section 7.8).
``kd_l2tag`` reads both at the P4 tag write, and the models read both in P4.

The targets from the first store or atomic on are re-issued in order as
internal ops through the normal pipeline and ALU. A chain of atomics in one
fill op would need six or more ALU stages, which is why they are re-issued.
Targets that joined without a refetch mark are served from their entry's line
as if it were full and fresh, whatever its F and E. A system-scope target store
that makes a non-S line S still clears F and sets E to the slice epoch, as
the store rule of section 5.1 requires. Otherwise a line filled non-S before
an advance would become S with its old E, which a scrub pass that had already
visited the set would leave for the epoch to wrap onto. A re-issued target must
never miss and rejoin the list behind later targets (Kaduna-L2 Protocol
Models, section 7.4). The entry keeps its way locked until its list is empty
and keeps taking joins until then. An invalidate walk leaves a locked way
alone, and the scrubber only clears its F (section 5.9). Drains and walks
still write back its dirty bytes (section 5.7).

The lifetime of an entry outside the memory latency (allocation to AR
handshake, last R beat to free, free to reallocation) is budgeted at 13
cycles. At 80 cycles of latency, 48 entries then sustain 0.51 lines per cycle
per slice against the 0.45 that streaming from memory needs.

The entry for an allocation is chosen in P2 from the free vector of
``kd_mshr`` and registered, so no output of P3 waits on the 48-entry priority
encoder. The choice leaves out the entry that P4 allocates in that cycle and
the entry already chosen for the op in P3, whether that op allocates or not.
An entry freed at P4 is therefore chosen at the earliest for the op that
reaches P4 three cycles later.

5.4.1 Target Store Reads
~~~~~~~~~~~~~~~~~~~~~~~~

The target store has one read port, which reads the same entry in every
bank. A reader names its entry in one cycle and takes the data in the next,
when it is valid (section 1.2). The following table lists the readers in
order of priority.

================  ==========================================  ==========================================
Reader            Entry read                                  Data used for
================  ==========================================  ==========================================
Target re-issue   Entry picked by the re-issue arbiter        Head target, beside its payload
Far request       Entry in ``ENTRY_FAR_SEND``                 Operation and size of the head atomic,
                                                              beside its payload
Far response      Entry of the response at the head of the    Requester and fields of the far op
                  ``kd_far`` queue
Fill count        Entry of the fill taken into the count      k and the requesters of the k leading
                  register, or held there                     loads
================  ==========================================  ==========================================

The re-issue and far-request reads share the payload port and never overlap.
A fill from ``kd_axi`` or the forward buffer is taken into a count register
while its list is read, and is written into the offer queue in the next
cycle, so fills can be taken in consecutive cycles. A fill that stays in the
count register, because the queue is full or its read lost the port, reads
its list again. The tail is sampled with the read, because a join in that
cycle writes the slot at the tail, whose read data is then undefined. A join
never writes the head slot, so the other readers are not disturbed.

The tag pipeline sees of an entry only what P2 and P3 decide on
(``kd_mshr_info_t``): the way, S, the freshness, the merge mask and the head
and tail of the list. ``kd_l2action`` reads no target, because a fill carries
the requesters of its k loads (section 5.2.2).

5.5 Write-Back Buffer
---------------------

All writes to memory pass through ``kd_evict``: evictions, release drains,
flush and invalidate walks, and the write-back before a system atomic. It has
``WB_ENTRIES`` (32) entries. An entry holds the line address, 64 bytes of data,
the strobes (the dirty mask) and the flags full, sys and current. The current
bit is set at allocation, unless the pulse of a current clear (section 5.9.6)
is in the same cycle, and is cleared by every pulse. The entry index is the AXI write id,
and the entry is freed by its write response. The data (32 x 512 bits) sits in
a RAM wrapper. The following rules keep memory order, since AXI orders nothing
between different ids.

1. A write-back to a line whose entry has not yet been sent to ``kd_axi``
   combines into it. The new bytes replace the old and the strobes are ORed.
   The entry stays current only if the new data is current and either covers
   all 64 bytes or the entry was already current. A new line with all 64 bytes
   also replaces the entry's full and sys flags, and a partial one leaves them
   as they were.
2. A write-back to a line whose entry has been sent takes a new entry, which is
   held until the older one retires. One write per line is on AXI at a time.
3. Entries are sent oldest first among those not held.
4. A read of a line with an entry waits for the entry's write response, unless
   the entry can forward. A forward needs the entry to hold the line with all
   64 bytes valid, and either a non-S entry and a request below system scope,
   or an S entry with its current bit set. ``kd_evict`` checks this again when
   the forward happens and refuses it otherwise, and a clear pulse in the
   same cycle counts as earlier. A refused MSHR waits for the write response
   and reads memory. A victim reaches ``kd_evict`` only from D2, so a miss
   whose line is still being evicted in D0 to D2 is never forwarded and
   waits for the write response.
5. A fill whose read was issued before a write-back of its own line is still
   correct, because it merges under the merge mask, which covers every byte the
   write-back carries.

An allocation passes three stages. A combining write-back reads the entry's
old line in the second and merges the new bytes in the third, which writes
the line. The data RAM has one read port, taken by the combining write-back
first, then by a forward, then by the oldest entry that may be sent. The
winner is picked one cycle before its read, so the RAM address comes from
flops. A forward is answered two cycles after it is accepted, and an entry
reaches the write queue to ``kd_axi`` two cycles after it is picked. A forward
or a send is not picked for an entry that the first or second stage will
still write. Back-to-back combines into one entry merge with the previous
result, because the second read misses the first write.

Allocations are never refused, because the slice takes a credit first.
``alloc_credit_o`` pulses once per freed entry and once per allocation that
combined into an existing entry, and ``WB_ENTRIES`` times after reset.

5.6 AXI Master
--------------

``kd_axi`` reads a line as an INCR burst of two 32-byte beats with the MSHR
index as ARID. Beats of different ids may interleave, so the first beat of
each read is kept in a 64 x 256-bit 1R1W RAM indexed by id until the second
arrives. The fill carries ``err`` if either beat had a response other than
``OKAY``. The first failing beat of a read is also reported with its id in
the next cycle, and ``kd_mshr`` names the line of that entry for the error
log, so the log does not wait for a second beat that memory may hold back.
Fills leave through a three-place queue, and ``RREADY`` is lowered only when
that queue is full, counting the line being joined. The third place lets two
lines complete in consecutive cycles without a gap in ``RREADY``. A joined
line is written into its place from registered state only, and the head is
selected by a one-hot read pointer held in flops, so ``fill_ready_i`` moves
only the pointer and the place flags.

A write sends AW and the W beats as independent handshakes. A line with strobes
in both halves is a two-beat burst at the line address. A line with strobes in
one half only is a one-beat burst at that half's address. ``BREADY`` is high
from the end of reset, and each B response gives one ``wr_rsp`` pulse with
``err`` set for a response other than ``OKAY``. The port's field values are
listed in the Kaduna-L2 Interface Specification, section 7.

Every AXI output of ``kd_axi`` leaves from a flop, and an input from another
unit passes at most a compare or a small mux before its first flop. AR, AW
and W each leave from an output register with a one-entry queue behind it. A
request that finds the queue empty is loaded into the register directly, so
it is on the channel in the cycle after it is accepted and each channel still
holds two requests. The W register holds one beat, and the upper half of a
two-beat line waits in a second register until the lower half is accepted.
``RREADY`` is registered from the number of places that will be held in the
next cycle, so it has the value that the count of held places gives in that
cycle.

5.7 Journal and Release
-----------------------

The journal (``kd_journal``) holds up to ``JOURNAL_DEPTH`` (1,024) set and way
pairs per slice in a ``kd_ram_1r1w``. Whenever any op (load, store, atomic,
join, fill or re-issued target) leaves a line valid, S and dirty with J clear,
P4 sets J and appends the line. A device-scope store followed by a
system-scope load of the same line is therefore journaled too, and the journal
and the tag walk agree on what a release writes (Kaduna-L2 Protocol Models,
section 7.2).

When the journal holds ``JOURNAL_LIMIT`` entries, an append sets the overflow
flag instead, and later appends are dropped until the next walk. A
``JOURNAL_LIMIT`` above ``JOURNAL_DEPTH`` counts as ``JOURNAL_DEPTH``. A line
whose append is dropped still gets J, and the walk clears it. When the
journal holds ``JOURNAL_WATERMARK`` entries (0 disables this), the slice
starts a drain with no release waiting, so that lines reach memory early and
fewer releases fall back to the walk.

A system release (``XOP_SYS_REL``) passes the ingress and P0 to P3 like any
core request, with no state change, and goes down the data stage as an op
with no bank access and no response. It has no set at P0 (section 5.2), so it
waits on no set-conflict check. At D2 it is handed to ``kd_journal`` with
its core and tag. Because the data stage is in order, the write-back of every
older op has reached ``kd_evict`` by then. A core has at most one release open
at a slice (section 3.5), so ``kd_journal`` keeps one waiting bit and one tag
per core.

The slice runs one pass at a time. A pass starts when none is running and a
release waits, the watermark is reached or a command is pending (section
5.8). It is a drain of the journal, or a full tag walk when the overflow flag
is set or a command is pending. Every release waiting when a pass starts is
served by that pass, and releases that arrive later wait for the next one.

A drain takes a snapshot of the journal tail and reads the entries up to it,
one per cycle, into a three-entry offer queue. A read starts only when its
entry is sure of a place in the queue, so the RAM data is never held. Each
entry becomes one way op (``MAINT_DRAIN``) with the set in its address and the
way in ``way``. The following table gives what a way op does at P3 to the
named way, with the tag row read in P1.

========================  ==========================================================
Way                       Action
========================  ==========================================================
Valid, dirty and S, or    Data and mask are read in D0 and sent to ``kd_evict`` from
dirty at all for          D2 (one write-back credit). D and J are cleared in the tag
``MAINT_FLUSH`` and       write of the same op, so a store to the line cannot fall
``MAINT_INVAL``           between the read and the clear. V is cleared too when no
                          MSHR holds the way and the line is not full or the op is
                          ``MAINT_INVAL``
Valid and clean           J is cleared. ``MAINT_INVAL`` also clears V when no MSHR
                          holds the way
Invalid                   Nothing
========================  ==========================================================

A way whose line has changed since it was journaled is still correct to write
back. The mask row is not cleared, because no unit reads the mask of a line
whose D is clear. A partial line has no valid bytes left after its
write-back, so it is invalidated, unless an MSHR holds it. An entry that holds
the way takes the drained bytes from the data array at its fill under its
merge mask, as before, but the fill installs them dirty only when D is still
set. Otherwise memory would receive them a second time with the next
write-back of the line.

A walk sends one scan op per set (``MAINT_SCAN_SYS``, ``MAINT_SCAN_FLUSH`` or
``MAINT_SCAN_INVAL``), so each tag row is read once. The scan clears J on
every way of the row, clears V on every clean way that no MSHR holds when the
walk is an invalidate, and returns from P4 the ways that need a write-back:
valid, dirty and S for a release walk, valid and dirty otherwise.
``kd_journal`` keeps up to four scan results and sends one way op
(``MAINT_DRAIN``, ``MAINT_FLUSH`` or ``MAINT_INVAL``) for each returned way.
A scan is started only while its result is sure of a place among the four.
The walk clears the journal and the overflow flag when it starts, and drops
an append in that cycle, so lines dirtied behind it are journaled again and
every line journaled before it is visited. A store between the scan of a set
and its way op only causes a second journal entry, which finds the line clean.

Every maintenance op leaves D2 as an empty data op, and ``kd_journal`` counts
the ops between P0 and D2. When the last op of a pass has left D2, every
write-back of the pass and of every older op is in ``kd_evict``. The pass then
takes a snapshot of the occupied entries (``busy_o``) and is complete when all
of them have retired (``done_valid_o``). The releases that the pass serves are
then acknowledged with ``XRSP_FENCE``, one per cycle at most. The
acknowledgements take turns with the response queue at the slice output
register (section 5.3).

A maintenance op has priority 4 (section 5.2) and passes the set-conflict
check like any op. It is not taken while the write-back hold of a parked
acquire is on (section 5.9.3), which delays a pass by at most the 11 cycles
of that hold for each delayed advance. ``kd_journal`` forms each op into a
two-entry offer queue and counts it as in flight from the cycle it enters.
The head of the queue is a register, so the op reaches P0 from flops. A way
op at the head reserves the write-back credits and is offered only when, in
the cycle before, the credits held exceeded the marked ops in P1 to P3
(``ops_ahead_o``) by at least two (section 5.2.4). Scan ops need no credit.
An op that waits at the head becomes urgent after ``MAINT_WAIT`` cycles
(section 5.2.4). In the cycle after
``kd_l2tag`` takes a maintenance op, ``kd_journal`` offers nothing if a core
request waits at the ingress, so core requests keep at least every other
pipeline slot during a pass that is not urgent.

The budget for 64 lines per slice is about 10 cycles to reach the slices, one
pipeline op and one or two W beats per line, 32 write ids at 80 cycles of
response latency, and the last response, which comes to about 280 cycles
against the 400 required. In the slice bring-up bench, 64 partially written
lines with 80 cycles of write latency and ready always high are released in
252 cycles from the release entering the slice to its acknowledgement.

5.7.1 Release Bound
~~~~~~~~~~~~~~~~~~~

The bound of a system release under free traffic is the sum of the parts that
the following table lists. It is counted from the cycle in which the release
is written into the ingress to the cycle in which its acknowledgement is on
``rsp_valid_o``. It assumes that no system acquire is parked and no flush or
invalidate is commanded during the release, that every memory response comes
L = 80 cycles after its request handshake (the AR handshake, or
the last W beat of a write), and that every AXI ready and the response port
ready are held high. Every other request and the journal contents are free.
The formulas use ``URGENT_WAIT`` and the maintenance wait M = ``MAINT_WAIT`` +
``URGENT_WAIT`` of section 5.2.4, and these terms:

- T_wb = 2 ``WB_ENTRIES`` + 2 (L + 8), in which every entry
  occupied in ``kd_evict`` at a given cycle has retired. Two W beats per
  entry are sent one per cycle, and an entry held behind another of its line
  waits for that one's response first.
- T_head = T_wb + L + 2 ``L2_TARGETS`` + 20, the longest wait
  of a core request at the head of the ingress for an MSHR, a target place,
  an unlocked way or a write-back credit. Each of them is freed by an entry
  whose read may wait for a write-back, whose fill takes one memory latency
  and whose targets are re-issued behind it. The replay loop and the
  response credits add at most 20 cycles.
- T_pass(N, W, S) = N (M + 5) + ceil((W + 2 N + S (M + 5)) /
  (``WB_ENTRIES`` - 1)) (T_wb + 1) + 8 + T_wb, for a pass of N maintenance
  ops, W of them way ops and S of them scans. Each op waits at most M cycles at the head,
  and the next op reaches the head at most 5 cycles after one is taken,
  because a way op of a walk is formed from the scan result of its set,
  which passes P4 four cycles after the scan leaves P0. The credit term
  covers the way ops and the core requests that may take a credit while no
  way op is at the head. A way op waits for one credit beyond the marked ops
  ahead and sees it one cycle late (section 5.2.4), so each T_wb serves
  ``WB_ENTRIES`` - 1 takers and takes one cycle more. The last op reaches D2
  in 8 cycles, and the entries of the snapshot retire within T_wb.

A drain of the full journal has N = W = ``JOURNAL_DEPTH`` and S = 0. A walk has
S = ``L2_SETS`` and W = ``L2_SETS`` x ``L2_WAYS``, N = S + W. The larger of
the two is the pass bound. The following table gives the parts.

====================================  ==============================================  ============  ==========
Part                                  Rule                                            Formal build  Full build
====================================  ==============================================  ============  ==========
Wait at the ingress and P0            (``INGRESS_DEPTH`` - 1) T_head +                4,521         6,041
                                      (``L2_MSHRS`` + ``INGRESS_DEPTH`` - 1)
                                      (``L2_TARGETS`` + 3) + 8
Pass already running                  Pass bound                                      6,304         453,165
Journal pass or tag walk              Pass bound                                      6,304         453,165
Answer                                2 ``CORES`` + 1                                 5             17
Release bound                         Sum                                             17,134        912,388
====================================  ==============================================  ============  ==========

The internal ops that rank above the release are bounded by the MSHRs that
may be open while it waits, each with one fill, one far result, one refetch
and its targets, which gives the second term of the first row. In the formal
build a walk (12 ops) is the larger pass, and in the full build a walk (8,704
ops) is too. A drain of the full journal of the full build has a pass bound
of 44,828 cycles.

The answer is counted from the cycle in which the last entry of the pass's
snapshot retires. ``kd_journal`` offers the releases that the pass served
from the next cycle, up to ``CORES`` of them and one at a time. Behind a
stream of hits, an answer is taken into the answer register of
``kd_journal`` while the queue side has the turn and reaches the output
register in the next cycle. The register takes no answer in that cycle
(section 5.3), so each answer takes two cycles, and the last of ``CORES`` is
on ``rsp_valid_o`` 2 ``CORES`` + 1 cycles after the last retirement. The
proof of ``kd_answer_bound`` checks this term for both builds (Kaduna-L2
Formal Proofs, section 2).

A release into an idle slice of the formal build is answered within 16
cycles, which the proof of ``kd_release_bound`` checks (Kaduna-L2 Formal
Proofs, section 3). Under the maintenance wait of section 5.2.4 and with
prompt memory, a pass of the formal build is proved to end within 238 cycles
of its start (Kaduna-L2 Formal Proofs, section 3.1), well inside its pass
bound. The figures are bounds built from the parts, and no test drives a
release to them.

5.8 Flush and Invalidate Walks
------------------------------

``kd_journal`` registers each ``flush_req_i`` or ``inval_req_i`` pulse and
holds it pending until the running pass has finished. A walk therefore
starts as if the command had come one cycle later. A flush walk writes back
every dirty way, whether S or not. An invalidate walk writes back every
dirty way and invalidates every way that no MSHR holds. A pending invalidate takes
precedence over a pending flush and serves it too. Both walks clear the
journal as a release walk does, and they also serve the releases waiting when
they start.

The ``inval_req_i`` pulse also clears the current bit of every MSHR and
write-back entry, as an epoch advance does, without changing the epoch
(section 5.9.6). The clear pulse comes two cycles after the command, and the
current bits that P4 reads are forced to zero in the cycle of that pulse, so
a fill installed then is not full either. A way held by an MSHR is left to
its entry, which installs its fill not full. Its dirty bytes are still
written back.

``walk_busy_o`` is high from the cycle after the pulse until the walk has
finished and every ``kd_evict`` entry occupied at its end has retired.

Core requests are served during a walk. They share the pipeline with the
walk ops as section 5.7 describes, and they may also wait on the set-conflict
check behind a scan. A line written after the walk has visited its set may
stay dirty after a flush, and a line filled after that may stay valid after an
invalidate.

5.9 Epoch and Scrubber
----------------------

The slice epoch (``EPOCH_W`` bits) is held in ``kd_epoch``. A clean S line is
fresh only while its E equals the slice epoch, so one increment of the epoch
makes every clean S line stale at once. A system acquire (``XOP_SYS_ACQ``)
passes the ingress and P0 to P3 like a core request, without the
set-conflict check, and always passes P3. It
is never replayed, so the requests behind it go on. At P3 ``kd_epoch`` serves
it in one of the three ways that the following table gives, checked in
order.

==============================================  ==============================================
Condition at P3                                 Action
==============================================  ==============================================
No acquire is parked and the stamp flag is      No-advance acquire. The current bits are
clear                                           cleared, and the acquire is answered from D2
No acquire is parked, the stamp flag is set,    The epoch advances, and the acquire is
the guard is open and no victim is in flight    answered from D2
Otherwise                                       The acquire is parked and answered after the
                                                delayed advance (section 5.9.3)
==============================================  ==============================================

A current clear (``clear_current_o``) clears the current bits of every MSHR
and every write-back entry. An advance increments the epoch, clears the stamp
flag and gives a current clear. The epoch and the stamp flag change at the
end of the cycle in which the acquire is in P3. The clear leaves ``kd_epoch``
from a flop, because it fans out to every entry of ``kd_mshr`` and
``kd_evict``, so it pulses in the next cycle, while the acquire is in P4, and
the current bits are clear from the cycle after that. Section 5.9.2 gives how
each reader treats the two cycles. An acquire answered at once goes on
through P4 and D0 to D2 as an op without a data access and is answered there
with ``XRSP_FENCE`` through the response queue, so its response always
follows its advance or clear. A parked acquire leaves the pipeline without a data op. An
acquire is never counted as a hit or a miss and logs no error. No request of
the acquiring core is in the pipeline, because ``kd_scope`` sends the message
only after the core's reads have completed and accepts nothing more until
every slice has answered.

5.9.1 Stamp Flag
~~~~~~~~~~~~~~~~

Clean data read from memory before an acquire can be fresh for system scope
after it only in an S line with F set and E equal to the slice epoch, or
through an MSHR or write-back entry whose current bit is set. Only a fill sets
F, and it writes E in the same tag write. The stamp flag of ``kd_epoch``
records that such a line may exist. It is set by every fill op that passes P3
and installs an S line that may be full (``stamp_o`` of ``kd_l2tag``), which
is a fill without ``err`` for an entry that is S and whose fill is fresh for
system scope (section 5.4). The current bit that finally decides F is read
only at P4 and is not waited for. The flag is cleared by every advance. An
acquire and a fill are never in P3 together, so the set and the clear never
meet.

While the flag is clear, no S line with F set holds the slice epoch. The fills
of every earlier advance cycle took E from an epoch that has since advanced,
and the wrap guard keeps the epoch from returning to the E of a line that a
scrub pass has not visited. A current clear without an advance is then enough:
every clean S line is already stale, and the current bits are all that could
make an older read look fresh. Stores, atomics, far results, scrub ops and
misses that allocate write E from the slice epoch only together with F clear,
so they do not set the flag. A fill of a non-S line does not set it either,
because a non-S line becomes S only through a system request, which clears F
(section 5.1) or joins the entry first, and the set-conflict check keeps such
a request and the fill of its line apart. A victim is written back full and S
only when its line is full and fresh (section 5.5), which needs a fill since
the last advance, so a write-back entry never needs a flag of its own.

The flag is set at P3 and not at P4, where the fill writes its tag, so that an
acquire right behind a fill sees it. The fill that samples its current bit one
cycle ahead of the acquire is the case to check. That fill is in P4 while the
acquire is in P3. It passed P3 one cycle earlier and set the flag, so the
acquire advances, and the fill installs E from the epoch before the advance,
so the line is stale from the next cycle on. A flag set at P4 would reach the
acquire one cycle late, and the acquire would clear the current bits without
an advance after the fill had sampled its bit as set. The fill would then
install data read before the acquire full and fresh. The rule of section
5.9.2 closes that case a second time.

5.9.2 Stage Ordering
~~~~~~~~~~~~~~~~~~~~

Every use of the epoch reads the register in its own stage. The following
table gives the stage of each use.

=========================================================  =====
Use of the slice epoch                                     Stage
=========================================================  =====
Freshness compare of every op                              P2
E written by a store to a line that is not fresh, by a     P3
miss that allocates, and by a system request that makes
a line S
Scrub compare, and E of a way that the scrubber keeps      P3
Stamp flag set by a fill, and the flag read by an acquire  P3
E of a fill, read with the MSHR current bit that decides   P4
F
=========================================================  =====

Call T the cycle in which an acquire or the delayed advance passes P3. The
epoch is new from T + 1, the clear pulse (``clear_current_o``) is high in
T + 1, and every current bit is clear at the start of T + 2. A current bit
that is read in T or T + 1 may therefore still be set by a read issued before
the acquire. The following table gives how each reader of a current bit
treats these cycles.

=======================================  =====================  ====================  ================
Reader of a current bit                  Cycle T                Cycle T + 1 (pulse)   From T + 2
=======================================  =====================  ====================  ================
Fill at P4 (``kd_l2tag``), F of the      Reads clear            Reads clear           Reads the bit
tag write
Join at P4, refetch mark (``kd_mshr``)   Reads the bit          Reads clear           Reads the bit
Read issue or forward choice             Sets the bit, which    Bit ends clear        Sets the bit
(``kd_mshr``)                            the pulse clears
Forward check of an S entry              Reads the bit          Refused               Reads the bit
(``kd_evict``)
Allocation of an entry (``kd_evict``)    Sets the bit, which    Not current           Sets the bit
                                         the pulse clears
=======================================  =====================  ====================  ================

``kd_l2tag`` reads the fill's bit as clear in T from its own acquire or
delayed advance in P3, parked or not, and in T + 1 from ``clear_current_i``.
``kd_mshr`` and ``kd_evict`` see only the pulse. They need no view of T,
because no op that reads a current bit there can make stale data fresh. A
join at P4 in T is the op one stage ahead of the acquire and is older than
it. A read issued or a forward chosen in T, and an entry allocated in T, lose
the bit at the end of T + 1. A forward in T of a current S entry hands data
from before the acquire to an MSHR whose bit the pulse clears, and its fill
reaches P4 in T + 2 at the earliest, so it installs not full. P4 holds the
acquire or the delayed advance in T + 1, so no fill reaches P4 there. The
acquiring core has no request in the slice, and its answer leaves D2 in T + 3
or, when parked, is offered from T + 2 (section 5.9.3), so its next request
finds every bit clear. The fill in P4 in T is also covered by the stamp flag
alone (section 5.9.1). The Kaduna-L2 Protocol Models check each of the two
rules alone, and show that the pulse without either of them is not enough.

The forward check of ``kd_evict`` in T + 1 still reads the entry's bit as
set, because the pulse clears it only at the end of that cycle. The pulse is
registered with the forward instead, and the answer two cycles later refuses
a forward of an S entry that carries it. A checker must therefore judge such a
forward by its answer and not by the check.

An op that is older than the acquire (in P4 when it passes P3) sees the old
epoch in every stage, and an op in P1 or P0 sees the new one. An op in P2
sees the old epoch in its freshness compare and writes E from the new one.
This is safe because only a fill sets F, E decides nothing for a line with F
clear, and the fill reads E and its current bit in the same cycle. A fill of
a read issued before the clear that reaches P4 later installs not full.

5.9.3 Parked Acquires
~~~~~~~~~~~~~~~~~~~~~

``kd_epoch`` holds one park bit and one source tag per core. A core has at most
one acquire at a slice at a time, so the bits cannot overflow. An acquire is
parked when it must advance and the guard of section 5.9.5 is closed or a
victim is in flight, and also whenever another acquire is already parked, so
that one advance answers them all. While any acquire is parked the stamp flag
stays set, because only an advance clears it.

Victims in flight are the dirty victims and way ops that took a write-back
credit at P3 and have not yet been allocated in ``kd_evict`` at D2. A victim's
full flag is decided against the epoch at P3, and ``kd_evict`` sets the
entry's current bit at allocation, so an advance in between would leave data
from before the acquire current and forwardable to a system-scope miss.
``kd_epoch`` counts them from the write-back credits taken at P3 and the
allocations (``flight_q``).

While an acquire is parked and the guard is open, ``wb_hold_o`` is high.
Under the hold a core request that would take a write-back credit at P3 is
replayed as if no credit were left, a re-issued target that would take one
returns to its entry (``MSHR_RETRY``), and no maintenance op is taken into P1.
Other ops go on. Without the hold, a stream of evicting stores from other
cores could keep a victim in flight in every cycle and the acquire would
never be answered. The victims already past P0 drain within the four stages
from P3 to D2.

Once the hold is on and no victim is in flight, ``kd_epoch`` offers the
delayed advance, an op of its own (``SOURCE_EPOCH``) with the first priority
of the pipeline. It has no tag, data or MSHR effect. When it passes P3 and the
guard is still open and no victim is in flight, the epoch advances there
exactly as for an acquire, with the stamp flag cleared and a current clear,
and every parked acquire moves to the answer queue. Otherwise it passes
without effect and is offered again. The advance at P3 cannot meet a credit
taken at P3 in the same cycle, because the delayed advance is the only op in
P3.

The answers leave ``kd_epoch`` one per cycle, lowest core first, as
``XRSP_FENCE`` responses with the parked tag (``ack_valid_o``). They take
turns with the response queue at the slice output register, behind release
acknowledgements of ``kd_journal`` (section 5.3). The acquires served by an
advance join the answers in the cycle of its clear pulse and are offered from
the cycle after, when every current bit is clear, in the way ``kd_journal``
answers releases after their pass.

The following table gives the longest wait of an acquire, from the cycle in
which it passes P3 to the advance that serves it. A parked
acquire with the guard closed also waits one cycle for each op of a source
above the scrubber (fills, targets, far results, maintenance ops) that is
taken during the pass. Its answer then reaches the output register at most
2 x ``CORES`` + 1 cycles after the advance, plus two cycles for each release
acknowledgement sent first and each cycle in which the output register is
held by the crossbar. The answers are offered from the second cycle after the
advance, and each may wait one cycle for the queue side.

=======================================================  =======================  =============
Acquire at P3 to the advance that serves it              Cycles                   Full build
=======================================================  =======================  =============
Answered at once (no-advance or advance)                 0                        0
Parked with the guard open                               11                       11
Parked with the guard closed, no core request waiting    ``L2_SETS`` + 8          520
Parked with the guard closed, core requests waiting      2 x ``L2_SETS`` + 11     1,035
=======================================================  =======================  =============

A reset drops every parked acquire together with the rest of the slice state.

5.9.4 Scrubber
~~~~~~~~~~~~~~

The scrubber walks the sets in passes of one op per set (``SOURCE_SCRUB``,
with the set in the line address and a zero tag). A pass begins when no pass
is running and the epoch differs from the floor, and it records the epoch of
that cycle as its start. Scrub ops have the lowest priority of the pipeline
unless the scrubber is urgent (section 5.9.5), and they are never replayed. At P3 a scrub op compares the E of every valid S way of its
set with the slice epoch, and at P4 it writes back the whole row. The
following table gives the action for a valid S way whose E differs from the
slice epoch. Other ways, non-S lines included, are left as they are.

===================================  ========================================
Stale S way                          Action
===================================  ========================================
Clean, and no MSHR holds the way     Invalidated
Dirty                                F cleared, E set to the slice epoch
Held by an MSHR                      F cleared, E set to the slice epoch
===================================  ========================================

A locked way must still lose F, because a skipped line would look fresh again
after a wrap. The targets of its entry are still served as if the line were
full and fresh (section 5.4). E is set when F is cleared, so the next pass
leaves the way as it is.

5.9.5 Wrap Guard
~~~~~~~~~~~~~~~~

The floor is the start epoch of the last complete pass. It is updated when
the last scrub op of a pass leaves P4 (``scrub_done_o`` with the last set).
Counted in advances, every S line with F set then has an E between the floor
and the epoch, so E equals the epoch only for a line filled since the last
advance. The guard is closed when an advance would make the epoch equal to
the floor (modulo 2\ :sup:`EPOCH_W`). An acquire that must advance while the
guard is closed is parked. The scrubber is urgent (``scrub_urgent_o``) while
an acquire is parked and the guard is closed, and also while a pass runs and
the epoch is at least 2\ :sup:`EPOCH_W - 1` advances (8 in the full build)
ahead of the floor, so passes keep up with frequent advances and the guard
seldom closes. While the scrubber is urgent, a scrub op goes above core
requests in every cycle after one in which no scrub op was taken. Scrub ops and core
requests then take turns, so the requests behind a parked acquire keep at
least every other pipeline slot and the pass still ends. A pass that is
running always began above the floor, so its end opens the guard. A
no-advance acquire does not look at the guard.

After reset the epoch and the floor are both 0, so 2\ :sup:`EPOCH_W` - 1
advances (15 in the full build, 3 in the formal build) can be made back to
back before the first pass ends. A pass takes ``L2_SETS`` + 5 cycles (517 in
the full build) from its beginning to the floor update when no op of a higher
source comes between its ops and no fill holds P0.

5.9.6 Shared Clear
~~~~~~~~~~~~~~~~~~

``clear_current_o`` drives the ``epoch_adv_i`` inputs of ``kd_mshr`` and
``kd_evict`` and masks the current bits that ``kd_l2tag`` reads at P4. It is
registered and pulses in the cycle after every advance, every no-advance
acquire and every ``clear_current_i`` pulse. ``mshr_clear_o`` of
``kd_journal`` gives that pulse for the invalidate walk of section 5.8 from a
register, in the cycle after ``inval_req_i``, so the walk's clear comes two
cycles after the command. The walk and its clear then run as if the command
had come one cycle later, and no walk op can reach P4 before the pulse.
Only an advance changes the epoch or the stamp flag, and none of them
changes the floor. ``advance_o`` is registered as well
and pulses once, in the cycle after every advance. It drives the
``ADVANCES`` counter of the slice (Kaduna-L2 Interface Specification, section
9.6).

5.9.7 Epoch Width
~~~~~~~~~~~~~~~~~

``EPOCH_W`` stays at 4 bits in the full build. Widening was allowed only if use
case 4 still waited on the guard once acquires no longer replayed and advanced
only after a stamp. With both changes, a burst of acquires from all eight cores
at a kernel boundary costs at most one advance per slice, because the acquires
after the first find the stamp flag clear unless an S line was filled between
them, and acquires that meet a closed guard share one advance. A wait on the
guard holds only the acquiring cores, while the requests of other cores keep
at least every other pipeline slot.

In use case 4 every line is S after the system copies, so nearly every fill
stamps and nearly every acquire advances. The guard then closes when scrub
passes, which run in idle slots, fall behind the advances. A wider epoch would
only postpone that, so a pass that falls half the span behind is pressed
instead (section 5.9.5). The following table gives the acquire latency of use
case 4 as the core sees it, from the fence's acceptance to its response, which
includes the wait for the core's earlier loads.

=====================================================  ===================  ==============
Design                                                 Mean (cycles)        Longest
=====================================================  ===================  ==============
Acquire replayed at the ingress head, every acquire    631                  not recorded
advances
Parked acquires, stamp rule, pressed passes            394                  1,210
=====================================================  ===================  ==============

Both are 303 system acquires of ``top_uc4_host_rewrite`` (``make test``). With
the new design 103 acquires took longer than 512 cycles. How much of that is
the guard and how much the core's own loads has not been measured per slice.
Each added epoch bit would cost 8,192 tag bits per slice in the full build, a
wider E compare in P2, and a change of the tag entry type that every slice
unit carries, which is why the width was kept.

5.10 Atomics
------------

Workgroup- and device-scope atomics are performed in the home slice, and
system-scope atomics are performed at memory through the far-atomic channel.
``kd_atomic`` implements the operations of the Kaduna-L2 Interface
Specification, section 5.5. The slice checks the code and the byte enable
again and answers a malformed atomic with ``err`` and no state change, and it
logs ``ERR_REQUEST``, although the L1 never sends one.

5.10.1 Atomics in the Slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An atomic that finds its line full and fresh, with no MSHR for the line, is
one pipeline op. Its data op reads the bank in D0 like a partial store. In D1
``kd_atomic`` selects the old word and the operand at the atomic's byte lanes
and registers them with the result of the ``AMO_CAS`` compare, and in D2 it
forms the result, which is written with the atomic's bytes of the dirty mask
in the same bank write. The ALU takes two stages because a 64-bit add with
its result mux does not fit one cycle after the bank read. Synthesized alone for the slow corner before placement,
``kd_atomic`` has 2,914 cells, and its second stage meets the 30 % output
budget with 526 ps of slack (``make synth SYN_DESIGN=kd_atomic`` with
``SYN_FILE_LISTS`` set to the primitive, ASAP7 RAM and L2 file lists). The response
carries the old word at the atomic's byte lanes and zero elsewhere. The tag write sets D, so an atomic that makes an S line
dirty with J clear also appends it to the journal (section 5.7).

An atomic that finds the line absent, partial or stale allocates an MSHR with
a read, as a load does, and one that finds an MSHR for its line joins the
list. Its target is re-issued when its turn comes and is performed on the
entry's line in the same way. An atomic never follows two cycles behind
(section 5.2.3) and waits in P0 while an older op of its set is in P1 to P3,
so atomics to one line from different cores are taken, and answered, one
every 4 cycles (section 5.11).

5.10.2 System Atomics
~~~~~~~~~~~~~~~~~~~~~

A system atomic never executes in the slice, wherever it sits. When it reaches
the head of a target list, or finds no entry for its line, the entry runs the
following sequence.

1. Write back the line's dirty bytes through ``kd_evict`` and leave the way as
   an S line with no valid bytes (F and D clear). The entry keeps the way, so
   later requests to the line join its list. An absent line is allocated in
   this state without a write-back.
2. Wait until ``kd_evict`` holds no entry for the line (``check_hit_o`` low),
   whether or not this sequence created it. A far atomic that overtook an
   earlier write of the line would be overwritten at memory by it (Kaduna-L2
   Protocol Models, section 7.3).
3. Send the far request with the MSHR index as id, the word's byte address and
   the operand and compare value moved to the low bits.
4. On the far response, send a far op down the pipeline (``SOURCE_FAR``). It
   answers the core with the old value placed at the atomic's byte lanes, with
   ``err`` set if the response has ``err``. Such a response logs ``ERR_FAR``
   when the channel hands it over.
5. In the same op, re-arm the way as an S line with no valid bytes and have the
   entry issue a new read with an empty merge mask. Its fill serves the
   targets behind the atomic. When no target is left, the line is invalidated
   and the entry is freed instead.

The following table lists the entry states of the sequence.

=====================  ==============================================================
State                  The entry waits for
=====================  ==============================================================
``ENTRY_FAR_EVICT``    Its own write-back to leave D2, reported like a merge mask
``ENTRY_FAR_CHECK``    A turn in the read-issue pipeline with ``check_hit_o`` low
``ENTRY_FAR_SEND``     The payload read and the far request handshake
``ENTRY_FAR``          The far op to pass P4
=====================  ==============================================================

The check shares the read-issue pipeline of section 5.4 and its port of
``kd_evict``, so a write-back that is still in D0 to D2 is never missed. The
operation, operand and compare value come from the target store and the
payload RAM, read in a cycle in which no target re-issue uses them.
``kd_far`` forms one far request at a time per slice, and far responses wait
for the pipeline in its two-entry queue. While the offer register is empty,
the head target of the queue head is read from the target store (section
5.4.1), and the op is formed into the register in the next cycle.
A far op has the priority of re-issued targets and comes after them.

Internal ops are never replayed. A re-issued system atomic that must write
back dirty bytes and finds no write-back credit therefore returns to its entry
unchanged (``MSHR_RETRY``) and is re-issued later.

5.11 Latencies
--------------

The following table gives the slice latencies that a testbench can check. A
count assumes no op held at P0 and ready asserted on every AXI channel and
on the response port. The initial credits are counted in rising edges from the first edge
that samples ``rst_ni`` high, and in the full build the last of them is seen
at edge 529.

============================================  ==================================
Interval                                      Cycles
============================================  ==================================
Reset release to last initial ingress credit  ``L2_SETS`` + ``INGRESS_DEPTH`` + 1
MSHR allocation (P4) to AR handshake          4
Last R beat to MSHR free (fill at P4)         6
MSHR free to reallocation                     3
Core request taken in P0 to ``rsp_valid_o``   8 for a hit
Atomics to one line, response to response     4
Ops of one set, P0 to P0                      4 at least
Urgent maintenance op offered to P0           ``URGENT_WAIT`` at most
Maintenance op at the offer head to P0        ``MAINT_WAIT`` + ``URGENT_WAIT``
                                              at most, with a credit free
============================================  ==================================

6 Register Block
================

``kd_csr`` implements the register map of the Kaduna-L2 Interface
Specification, section 9. A write of ``CTRL.FLUSH`` or ``CTRL.INVAL`` pulses
``flush_req_i`` or ``inval_req_i`` of every slice and sets the matching busy
bit. The busy bit clears when every slice's ``walk_busy_o`` has fallen, and
``walk_busy_o`` is sampled from the second cycle after the pulse. For an
invalidate-all, ``kd_csr`` then pulses ``inval_all_i`` of every L1 and clears
``INVAL_BUSY`` two cycles later. The L1 clear itself may come later (section
3.3), but every core is held off from the cycle after the pulse until it is
done. ``INIT_BUSY`` is the inverse of the registered AND of the slices'
``init_done_o``.

The counters take one-cycle pulses: ``stat_hit_o``, ``stat_miss_o``,
``stat_wb_o`` and ``stat_advance_o`` from each slice, and ``rel_done_o`` with ``rel_cycles_o`` from
each ``kd_scope``. Up to ``CORES`` releases can complete in one cycle, so the
release sum is pipelined over at most 4 cycles. Each slice reports errors on
``err_valid_o``, ``err_kind_o`` and ``err_addr_o``, one per cycle. It keeps one
pending event per kind and drops a later event of a kind already pending,
which loses nothing that the log records.

7 Errors
========

The following table lists where each error is detected and how it travels.

===========================  ======================  ====================================================
Error                        Detected in             Handling
===========================  ======================  ====================================================
Scope 3, fence kind 0,       ``kd_scope``,           Answered at once with ``err``, not forwarded,
reserved atomic code,        ``kd_l1d``              not logged
misaligned atomic
Malformed atomic at a slice  Home slice              ``XRSP_DATA`` with ``err``, no state change,
                                                     ``ERR_REQUEST``
Read error                   ``kd_axi``              The fill carries ``err``. The line is not merged,
                                                     every target of the entry is answered with ``err``
                                                     and no effect, and the entry is freed. The L1
                                                     delivers such a response but never installs it.
                                                     ``ERR_RRESP``
Write error                  ``kd_axi``              The entry retires as done with ``err``. The next
                                                     release acknowledgement of every core at that
                                                     slice carries ``err``. ``ERR_BRESP``
Far-atomic error             Far end, ``kd_mshr``    The atomic is answered with ``err``, and the
                                                     requests behind it are served from a new read.
                                                     ``ERR_FAR``
===========================  ======================  ====================================================

A store answered with ``err`` is never performed. This holds for a store that
joined the target list of an entry whose read fails, even though the store
itself needs no read, so a later load of the same core returns the bytes that
the line held before the store, and no release or walk owes memory any byte
of it.

Malformed requests never reach a slice from the L1, so they are answered in
the core group and are not logged. A malformed atomic that reaches a slice all
the same is logged as ``ERR_REQUEST`` when it passes P3 at the ingress head
(section 5.10). ``kd_mshr`` logs ``ERR_FAR`` with the line address when it
takes a far response with ``err`` from the channel. ``ERR_RRESP`` is logged
one cycle after the first failing R beat of a read, with the line that
``kd_mshr`` holds for its id (section 5.6), and does not wait for the fill.

A slice cannot tell which core's bytes a failed write carried, so
``kd_journal`` marks every core when an entry of ``kd_evict`` retires with
``err``. The next ``XRSP_FENCE`` that it sends to a marked core carries
``err`` and clears the mark. A release whose own write-backs fail is always
told, because its pass waits for them, and a release may also be told of a
failure of another core's line.

8 Reset
=======

``rst_ni`` enters ``kd_top`` through ``kd_rst_sync``, whose two flops release
the internal reset on the second clock edge after ``rst_ni`` rises. Every unit
uses the synchronized reset, and every control flop is reset. RAM contents are
not reset. A ready that is otherwise always high, such as ``BREADY``, must still
be low during reset, and so must the far-response ready, which rises after
reset and falls only while its response queue is full (Kaduna-L2 Interface
Specification, sections 3.2 and 8.1).

After reset each slice writes every tag row invalid, one row per cycle, before
it returns its ingress credits and raises ``init_done_o``. ``kd_top`` registers
the AND of all ``init_done_o`` and drives it to ``enable_i`` of every core group,
which holds ``core_req_ready_o`` low until it rises. Synchronizer, ``L2_SETS``
rows, the credit pulses and the registers together stay within ``L2_SETS`` + 64
cycles. Until a slice returns its credits, the crossbar holds its requests, so
no request sees the power-up contents of the arrays.

Every allocation writes the whole mask row of its way, and the data of a byte
is read only while its line is valid with that byte valid. The power-up
contents of the data, mask, journal and target RAMs are therefore never used.

9 Unit Interfaces
=================

Types are those of ``kd_pkg`` and, inside the slice, ``kd_l2_pkg``. Every unit
also has ``clk_i`` and ``rst_ni``.

9.1 Core Group
--------------

The following table lists the ports of ``kd_core_group`` and the unit that
serves each. The core ports are those of ``kd_top``.

=======================  ===  ===================  ============  ======================================================
Port                     Dir  Type                 Unit          Description
=======================  ===  ===================  ============  ======================================================
``enable_i``             in   logic                ``kd_scope``  Low until every slice has initialized its tags, holds
                                                                 ``core_req_ready_o`` low
``inval_all_i``          in   logic                ``kd_scope``  Pulse, clear the L1 and close its MSHRs, held pending
                                                                 until served
``core_req_valid_i``     in   logic                ``kd_scope``  Core request valid
``core_req_ready_o``     out  logic                ``kd_scope``  Core request ready
``core_req_i``           in   ``kd_core_req_t``    ``kd_scope``  Core request
``core_rsp_valid_o``     out  logic                ``kd_l1d``    Core response valid, registered
``core_rsp_o``           out  ``kd_core_rsp_t``    ``kd_l1d``    Core response, registered
``xreq_valid_o``         out  logic                ``kd_l1d``    Crossbar request valid, registered, into the crossbar
                                                                 input buffer
``xreq_ready_i``         in   logic                ``kd_l1d``    Crossbar request ready
``xreq_o``               out  ``kd_xreq_t``        ``kd_l1d``    Request, registered, ``src`` = ``CORE_ID``, fence
                                                                 messages included
``xrsp_valid_i``         in   logic                ``kd_l1d``    Crossbar response valid
``xrsp_i``               in   ``kd_xrsp_t``        ``kd_l1d``    Response
``xrsp_credit_o``        out  logic                ``kd_l1d``    Registered pulse per freed response-buffer entry,
                                                                 8 after reset
``rel_done_o``           out  logic                ``kd_scope``  Registered pulse, a system release was answered
``rel_cycles_o``         out  32 bits              ``kd_scope``  Registered, cycles from that release's acceptance to
                                                                 its response
=======================  ===  ===================  ============  ======================================================

The two units are joined by the signals in the following table. The direction
is given from ``kd_scope``.

=====================  ===  =================  ========================  ==============================================
``kd_scope`` port      Dir  Type               ``kd_l1d`` port           Description
=====================  ===  =================  ========================  ==============================================
``l1_req_valid_o``     out  logic              ``req_valid_i``           Load, store or atomic valid, never a fence
``l1_req_ready_i``     in   logic              ``req_ready_o``           Request ready, registered
``l1_req_o``           out  ``kd_core_req_t``  ``req_i``                 Request
``inval_valid_o``      out  logic              ``inval_valid_i``         Clear the valid bits and advance the epoch,
                                                                         for an acquire or an invalidate-all
``inval_ready_i``      in   logic              ``inval_ready_o``         Clear done this cycle
``msg_valid_o``        out  logic              ``msg_valid_i``           ``XOP_SYS_REL`` or ``XOP_SYS_ACQ`` message
                                                                         valid, one per slice
``msg_ready_i``        in   logic              ``msg_ready_o``           Message ready, high when the L1 request
                                                                         queue and register are empty
``msg_o``              out  ``kd_xreq_t``      ``msg_i``                 Message, slice number in the low address bits
``ack_valid_i``        in   logic              ``ack_valid_o``           Pulse, an ``XRSP_FENCE`` left the response
                                                                         buffer, no ready
``ack_err_i``          in   logic              ``ack_err_o``             That acknowledgement carried ``err``
``fence_rsp_valid_o``  out  logic              ``fence_rsp_valid_i``     Fence completion, sent as ``RSP_FENCE``
``fence_rsp_ready_i``  in   logic              ``fence_rsp_ready_o``     Fence completion taken by the core port
``fence_rsp_id_o``     out  ``req_id_t``       ``fence_rsp_id_i``        Fence request id
``fence_rsp_err_o``    out  logic              ``fence_rsp_err_i``       Fence completed with ``err``
``rsp_valid_i``        in   logic              ``core_rsp_valid_o``      Copy of the core response valid
``rsp_kind_i``         in   ``kd_rsp_kind_e``  ``core_rsp_o.kind``       Copy of the core response kind
``rsp_slice_i``        in   ``slice_id_t``     ``rsp_slice_o``           Home slice of the answered access
=====================  ===  =================  ========================  ==============================================

9.2 Crossbar
------------

The following table lists the ports of ``kd_xbar``. Its sizes come from the
package (``CORES``, ``SLICES``, ``XBAR_IN_DEPTH``, ``INGRESS_DEPTH``,
``L1_RSP_DEPTH``).

==========================================  ===  ==============  ==============================================
Port                                        Dir  Type            Description
==========================================  ===  ==============  ==============================================
``req_valid_i``, ``req_ready_o`` [CORES]    in   logic           Handshake into the input buffer
``req_i`` [CORES]                           in   ``kd_xreq_t``   Request, routed by ``xreq_slice``
``slv_req_valid_o`` [SLICES]                out  logic           Registered request to the slice ingress
``slv_req_o`` [SLICES]                      out  ``kd_xreq_t``   Request
``slv_req_credit_i`` [SLICES]               in   logic           One pulse per freed ingress entry
``slv_rsp_valid_i``, ``slv_rsp_ready_o``    in   logic           Handshake from the slice response queue
[SLICES]
``slv_rsp_i`` [SLICES]                      in   ``kd_xrsp_t``   Response, routed by ``dst``
``rsp_valid_o`` [CORES]                     out  logic           Registered response to the L1 buffer
``rsp_o`` [CORES]                           out  ``kd_xrsp_t``   Response
``rsp_credit_i`` [CORES]                    in   logic           One pulse per freed L1 response-buffer entry
==========================================  ===  ==============  ==============================================

Both credit counters reset to zero and are filled by the receivers' initial
pulses.

9.3 L2 Slice
------------

The following table lists the ports of ``kd_l2slice``.

========================================================  =======  ==================================================
Port                                                      Dir      Description
========================================================  =======  ==================================================
``slice_id_i``                                            in       ``slice_id_t``, constant per instance
``req_valid_i``, ``req_i``                                in       Request from the crossbar (``kd_xreq_t``)
``req_credit_o``                                          out      Pulse per freed ingress entry, 16 after
                                                                   initialization
``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``               out/in   Response to the crossbar (``kd_xrsp_t``),
                                                                   from the output register
``m_axi_*``                                               both     AXI4 master, the five channels with the
                                                                   package structs
``far_req_valid_o``, ``far_req_ready_i``, ``far_req_o``   out/in   Far-atomic request (``kd_far_req_t``)
``far_rsp_valid_i``, ``far_rsp_ready_o``, ``far_rsp_i``   in/out   Far-atomic response (``kd_far_rsp_t``)
``init_done_o``                                           out      Tag initialization finished
``journal_limit_i``, ``journal_watermark_i``              in       ``journal_count_t`` from ``kd_csr``
``flush_req_i``, ``inval_req_i``                          in       Pulse, start a flush or invalidate walk
``walk_busy_o``                                           out      A walk or its write responses are pending
``stat_hit_o``, ``stat_miss_o``, ``stat_wb_o``,           out      Counter pulses, at most one each per cycle
``stat_advance_o``
``err_valid_o``, ``err_kind_o``, ``err_addr_o``           out      Error event (``kd_err_e``, ``paddr_t``)
========================================================  =======  ==================================================

The ingress FIFO is a unit of its own (``kd_l2ingress``). Its issue pointer
picks the request offered to P0, and its oldest entry is the one that the next
pass of P3 frees. The following table lists its ports.

=====================  ===  ===============  ====================================================
Port                   Dir  Type             Description
=====================  ===  ===============  ====================================================
``init_done_i``        in   logic            Tag initialization finished, the first
                                             ``INGRESS_DEPTH`` credits are returned
``req_valid_i``        in   logic            Request from the crossbar, never refused
``req_i``              in   ``kd_xreq_t``    Request
``req_credit_o``       out  logic            Pulse per freed entry, the slice's
                                             ``req_credit_o``
``core_valid_o``       out  logic            An unissued request waits and has been read,
                                             to ``kd_l2tag`` and ``kd_journal``
``core_ready_i``       in   logic            Request taken into P1
``core_op_o``          out  ``kd_l2_op_t``   Request at the issue pointer, with its slot,
                                             from flops and the payload read register
``replay_i``           in   logic            Move the issue pointer back to the oldest entry
``core_pass_i``        in   logic            The oldest entry has passed P3 and is freed
``core_pass_slot_i``   in   ``slot_t``       Slot of that op, checked against the oldest entry
``pass_addr_o``        out  ``line_addr_t``  Line of the oldest entry
``pass_amo_bad_o``     out  logic            The oldest entry is a malformed atomic, logged as
                                             ``ERR_REQUEST`` when it passes
=====================  ===  ===============  ====================================================

The response queue, the two answer registers and the slice output register
form ``kd_l2rspq``. The answers of ``kd_journal`` and ``kd_epoch`` take turns
with the queue side at the output register, and a ``kd_journal`` answer goes
ahead of a ``kd_epoch`` answer (section 5.3). The following table lists its
ports.

=====================  ===  ===============  ====================================================
Port                   Dir  Type             Description
=====================  ===  ===============  ====================================================
``data_rsp_valid_i``   in   logic            Response of ``kd_l2data``, never refused
``data_rsp_i``         in   ``kd_xrsp_t``    Response
``ack_valid_i``        in   logic            An answer of ``kd_journal`` is offered
``ack_ready_o``        out  logic            The answer register of ``kd_journal`` is empty,
                                             registered
``ack_i``              in   ``kd_xrsp_t``    Answer of ``kd_journal``, without data
``acq_ack_valid_i``    in   logic            An answer of ``kd_epoch`` is offered
``acq_ack_ready_o``    out  logic            The answer register of ``kd_epoch`` is empty,
                                             registered
``acq_ack_i``          in   ``kd_xrsp_t``    Answer of ``kd_epoch``, without data
``rsp_credit_o``       out  logic            A response left the queue side for the output
                                             register in the last cycle, to ``kd_l2tag``,
                                             registered
``rsp_credits_i``      in   ``rsp_count_t``  Response credits held by ``kd_l2tag``, for the
                                             room check of the queue
``rsp_valid_o``        out  logic            Output register valid, the slice's ``rsp_valid_o``
``rsp_ready_i``        in   logic            Response taken by the crossbar
``rsp_o``              out  ``kd_xrsp_t``    Output register
=====================  ===  ===============  ====================================================

9.4 Slice Lookup Pipeline
-------------------------

``kd_l2tag`` takes one op per cycle into P1 from the sources of section 5.2 in
their priority order. An op is taken in the cycle its ready is asserted. Every
offered op (``kd_l2_op_t``) comes from a register of its source and carries the
fields that P0 decides on, formed before that register: ``set``, the set index
of its line, ``credits``, the response credits that it takes (section 5.2.1),
and ``bank_write``, set when it may write its bank in D2 (section 5.2). Its
``slice_id_i`` (``slice_id_t``, constant per instance) is passed to
``kd_l2action``, which rebuilds the line address of a victim or of a
maintenance way from it, the set and the stored tag. The following table lists
the op source ports.

===================  ===  ================  ==============================================
Port                 Dir  Type              Description
===================  ===  ================  ==============================================
``epoch_i``          in   ``epoch_t``       Slice epoch
``fill_valid_i``     in   logic             A fill is offered by ``kd_mshr``
``fill_ready_o``     out  logic             Fill taken into P1
``fill_op_i``        in   ``kd_l2_op_t``    Fill data, error, MSHR index and k
``target_valid_i``   in   logic             A re-issued target is offered by ``kd_mshr``
``target_ready_o``   out  logic             Target taken into P1
``target_op_i``      in   ``kd_l2_op_t``    Target fields, payload and MSHR index
``far_valid_i``      in   logic             A far response is offered by ``kd_mshr``
``far_ready_o``      out  logic             Far op taken into P1
``far_op_i``         in   ``kd_l2_op_t``    Atomic fields, old value at every lane of
                                            its size, ``err`` and MSHR index
``maint_valid_i``    in   logic             A drain or walk op is offered by ``kd_journal``
``maint_ready_o``    out  logic             Maintenance op taken into P1
``maint_op_i``       in   ``kd_l2_op_t``    Kind (``maint``), set in ``addr``, and ``way``
``maint_urgent_i``   in   logic             The offered maintenance op is urgent
                                            (section 5.2.4)
``core_valid_i``     in   logic             The ingress holds an unissued request
``core_ready_o``     out  logic             Request taken into P1
``core_op_i``        in   ``kd_l2_op_t``    Request with its ingress slot
``delayed_valid_i``  in   logic             The delayed advance is offered by ``kd_epoch``
``delayed_ready_o``  out  logic             Delayed advance taken into P1
``delayed_op_i``     in   ``kd_l2_op_t``    Delayed advance op (``SOURCE_EPOCH``)
===================  ===  ================  ==============================================

The ingress (``kd_l2ingress``) is controlled by the ports in the following
table. A replay rewinds the issue pointer to the oldest entry.

======================  ===  ==========  ==============================================
Port                    Dir  Type        Description
======================  ===  ==========  ==============================================
``replay_o``            out  logic       The core op in P3 and every younger core op
                                         are cancelled
``core_pass_o``         out  logic       The core op in P3 has passed the last replay
                                         point, its entry and credit are freed
``core_pass_slot_o``    out  ``slot_t``  Ingress slot of that op, always the oldest
``init_done_o``         out  logic       Every tag row has been written invalid
======================  ===  ==========  ==============================================

The MSHR lookup is combinational in P1, the view of one entry is combinational
in P2, and a command is applied at the end of P4. The following table lists the
ports to ``kd_mshr``.

======================  ===  ==================  ==============================================
Port                    Dir  Type                Description
======================  ===  ==================  ==============================================
``mshr_lookup_addr_o``  out  ``line_addr_t``     Line of the op in P1
``mshr_lookup_hit_i``   in   logic               An active entry holds the line
``mshr_lookup_id_i``    in   ``mshr_id_t``       Index of that entry
``mshr_locked_i``       in   ``way_vec_t``       Ways of the P1 set held by an entry
``mshr_info_id_o``      out  ``mshr_id_t``       Entry viewed in P2
``mshr_info_i``         in   ``kd_mshr_info_t``  Way, S, freshness, merge mask, head and tail
                                                 of that entry
``mshr_free_i``         in   ``mshr_vec_t``      Entries free for allocation
``mshr_current_i``      in   ``mshr_vec_t``      Current bit of every entry, read at P4
``mshr_cmd_valid_o``    out  logic               A command is applied this cycle
``mshr_cmd_o``          out  ``kd_mshr_cmd_t``   Command, entry and payload
======================  ===  ==================  ==============================================

The write-back side is reached through the ports in the following table. A
credit is taken at P3 by every op that evicts a dirty victim.

=======================  ===  =================  ==============================================
Port                     Dir  Type               Description
=======================  ===  =================  ==============================================
``wb_lookup_addr_o``     out  ``line_addr_t``    Line of the op in P1
``wb_lookup_hit_i``      in   logic              ``kd_evict`` holds the line
``wb_lookup_i``          in   ``kd_wb_match_t``  Youngest entry for the line
``wb_pending_i``         in   logic              An eviction of the line is in D0 to D2
``wb_credit_avail_i``    in   logic              At least one write-back credit is held
``wb_credit_take_o``     out  logic              One credit is spent this cycle
``wb_reserve_i``         in   logic              A way op reserves the credits, core requests
                                                 and targets find none (section 5.2.4)
=======================  ===  =================  ==============================================

The remaining outputs of ``kd_l2tag`` feed the data stage, the journal and the
slice events, as the following table shows. Every core load, store or atomic
is counted once, at P4. System acquires and system releases are never
counted, and a malformed atomic, which the slice answers with ``ERR_REQUEST``,
is not counted
(section 7).

======================  ===  =================  ==============================================
Port                    Dir  Type               Description
======================  ===  =================  ==============================================
``rsp_credit_i``        in   logic              A response left the queue side for the
                                                output register in the last cycle, one
                                                credit returns
``rsp_credits_o``       out  ``rsp_count_t``    Response credits held, registered
``dop_valid_o``         out  logic              P4 holds a data op
``dop_o``               out  ``kd_l2_dop_t``    Data op
``journal_valid_o``     out  logic              An op left a line S and dirty with J clear,
                                                and J was set
``journal_set_o``       out  ``l2_set_t``       Set of that line
``journal_way_o``       out  ``l2_way_t``       Way of that line
``stat_hit_o``          out  logic              A core load, store or atomic found its line
                                                present with the bytes it needs
``stat_miss_o``         out  logic              A core load, store or atomic allocated or
                                                joined an MSHR, or found its line absent
``scan_valid_o``        out  logic              A scan op has passed P4
``scan_set_o``          out  ``l2_set_t``       Set of that scan
``scan_ways_o``         out  ``way_vec_t``      Ways of the set that need a way op
``ops_ahead_o``         out  ``ops_ahead_t``    Ops in P1 to P3 marked as possible
                                                write-back credit takers
======================  ===  =================  ==============================================

9.5 Slice Data Stage
--------------------

A data op leaves P4 and enters D0 in the next cycle, and nothing in
``kd_l2data`` holds it. A fill answers its k leading loads from D2, one per
cycle, while D1 is empty behind it (section 5.2.2). A response is written into
the response queue without a ready, because its credit was taken at P0. Its
data is selected in D1 and registered with its valid and requester, so
``rsp_valid_o`` and ``rsp_o`` leave D2 from flops. An atomic data op carries
its code, size and compare value, and ``kd_l2data`` holds the ``kd_atomic``
instance. The following table lists the ports of
``kd_l2data``.

==================  ===  ==================  ==============================================
Port                Dir  Type                Description
==================  ===  ==================  ==============================================
``slice_id_i``      in   ``slice_id_t``      Constant per instance
``dop_valid_i``     in   logic               P4 holds a data op
``dop_i``           in   ``kd_l2_dop_t``     Bank, row, merge mode, data and responses
``probe_addr_i``    in   ``line_addr_t``     Line of the op in P1
``probe_hit_o``     out  logic               An eviction of that line is in D0 to D2
``rsp_valid_o``     out  logic               Response to the response queue
``rsp_o``           out  ``kd_xrsp_t``       Response
``wb_valid_o``      out  logic               Write-back of a dirty victim to ``kd_evict``
``wb_o``            out  ``kd_wb_alloc_t``   Victim line, data and dirty mask
``mask_valid_o``    out  logic               Merge mask for an entry waiting on it
``mask_id_o``       out  ``mshr_id_t``       That entry
``mask_o``          out  ``byte_mask_t``     Dirty mask of the line
``maint_done_o``    out  logic               A maintenance op has left D2
``rel_valid_o``     out  logic               A system release has left D2
``rel_src_o``       out  ``core_id_t``       Core of that release
``rel_tag_o``       out  ``src_tag_t``       Source tag of that release
==================  ===  ==================  ==============================================

9.6 Write-Back Buffer
---------------------

The following table lists the ports of ``kd_evict``.

=========================================================  ====  ========================================================
Port                                                       Dir   Description
=========================================================  ====  ========================================================
``alloc_valid_i``, ``alloc_i``                             in    Write-back from the data stage (``kd_wb_alloc_t``),
                                                                 never refused
``alloc_credit_o``                                         out   Pulse per freed entry and per combined allocation,
                                                                 ``WB_ENTRIES`` after reset
``lookup_addr_i``                                          in    Line address from P1
``lookup_hit_o``, ``lookup_o``                             out   Combinational, an entry holds the line, and the state
                                                                 of the youngest such entry (``kd_wb_match_t``)
``check_addr_i``                                           in    Second lookup, for MSHR read issue and system atomics
``check_hit_o``                                            out   Combinational, any entry holds the line, sent or not
``fwd_req_valid_i``, ``fwd_req_ready_o``, ``fwd_req_i``    in    Forward request (``kd_fwd_req_t``, with ``sys`` set
                                                                 for a system-scope requester)
``fwd_rsp_valid_o``, ``fwd_rsp_o``, ``fwd_rsp_ok_o``       out   The line as a fill (``kd_fill_t``), or a refusal when
                                                                 ``ok`` is low
``epoch_adv_i``                                            in    Registered clear pulse, clear every current bit
``wr_req_valid_o``, ``wr_req_ready_i``, ``wr_req_o``       out   Write to ``kd_axi`` (``kd_wr_req_t``)
``wr_rsp_valid_i``, ``wr_rsp_i``                           in    Write response from ``kd_axi`` (``kd_wr_rsp_t``)
``busy_o`` [WB_ENTRIES]                                    out   Occupied entries, for the drain snapshot
``done_valid_o``, ``done_o``, ``done_addr_o``              out   Entry retired by its write response
=========================================================  ====  ========================================================

9.7 AXI Master
--------------

The following table lists the ports of ``kd_axi``.

=========================================================  ====  ========================================================
Port                                                       Dir   Description
=========================================================  ====  ========================================================
``rd_req_valid_i``, ``rd_req_ready_o``, ``rd_req_i``       in    Read a line (``kd_rd_req_t``), id = MSHR index = ARID
``fill_valid_o``, ``fill_ready_i``, ``fill_o``             out   Whole line with both beats collected (``kd_fill_t``)
``rd_err_valid_o``, ``rd_err_id_o``                        out   A read had its first failing beat in the last cycle,
                                                                 and its MSHR index
``wr_req_valid_i``, ``wr_req_ready_o``, ``wr_req_i``       in    Write a line with strobes (``kd_wr_req_t``)
``wr_rsp_valid_o``, ``wr_rsp_o``                           out   One pulse per B response (``kd_wr_rsp_t``)
``m_axi_*``                                                both  AXI4 master channels
=========================================================  ====  ========================================================

9.8 Journal
-----------

The following table lists the ports of ``kd_journal``.

=======================================================  ====  ======================================================
Port                                                     Dir   Description
=======================================================  ====  ======================================================
``slice_id_i``                                           in    ``slice_id_t``, for the addresses of maintenance ops
``journal_limit_i``, ``journal_watermark_i``             in    ``journal_count_t`` from ``kd_csr``
``flush_req_i``, ``inval_req_i``                         in    Pulse, start a flush or invalidate walk
``walk_busy_o``                                          out   A command is pending or its walk is running
``mshr_clear_o``                                         out   Clear every MSHR and write-back current bit
                                                               through ``kd_epoch``, registered, in the
                                                               cycle after ``inval_req_i``
``append_valid_i``, ``append_set_i``, ``append_way_i``   in    Journal append from P4 (``journal_valid_o``)
``release_valid_i``, ``release_src_i``,                  in    System release from D2 (``rel_valid_o``)
``release_tag_i``
``maint_valid_o``, ``maint_ready_i``, ``maint_op_o``     out   Maintenance op to ``kd_l2tag``, from the
                                                               head register of the offer queue
``core_waiting_i``                                       in    The ingress holds an unissued request
``ops_ahead_i``                                          in    Marked ops in P1 to P3 (section 5.2.4)
``wb_hold_i``                                            in    Write-back hold of a parked acquire
``wb_reserve_o``                                         out   A way op at the head of the offer queue
                                                               reserves the write-back credits
``maint_urgent_o``                                       out   Registered, the op at the head has waited
                                                               ``MAINT_WAIT`` cycles
``wb_credits_i``                                         in    Write-back credits held
``scan_valid_i``, ``scan_set_i``, ``scan_ways_i``        in    Scan result from P4
``maint_done_i``                                         in    A maintenance op has left D2
``wb_busy_i`` [WB_ENTRIES]                               in    Occupied ``kd_evict`` entries
``wb_done_valid_i``, ``wb_done_i``                       in    Entry retired, with ``err``
``ack_valid_o``, ``ack_ready_i``, ``ack_o``              out   ``XRSP_FENCE`` to the slice output register
=======================================================  ====  ======================================================

9.9 Slice Epoch
---------------

The following table lists the ports of ``kd_epoch``.

=====================  ===  ===============  ====================================================
Port                   Dir  Type             Description
=====================  ===  ===============  ====================================================
``slice_id_i``         in   ``slice_id_t``   Constant per instance, for op addresses and
                                             answers
``acquire_valid_i``    in   logic            A system acquire is in P3
``acquire_src_i``      in   ``core_id_t``    Core of that acquire
``acquire_tag_i``      in   ``src_tag_t``    Source tag of that acquire
``acquire_park_o``     out  logic            Combinational, the acquire is parked and gets no
                                             data op
``stamp_i``            in   logic            A fill op that may install S and F is in P3
``delayed_valid_o``    out  logic            The delayed advance is offered
``delayed_ready_i``    in   logic            Delayed advance taken into P1
``delayed_op_o``       out  ``kd_l2_op_t``   Delayed advance op
``delayed_pass_i``     in   logic            The delayed advance is in P3
``wb_hold_o``          out  logic            An acquire is parked and the guard is open, so
                                             no new op may take a write-back credit
``writeback_take_i``   in   logic            A write-back credit was taken at P3
``writeback_alloc_i``  in   logic            ``kd_evict`` allocated a write-back
``clear_current_i``    in   logic            Pulse from ``kd_journal``, clear every current bit
                                             without an advance
``epoch_o``            out  ``epoch_t``      Slice epoch, registered, new from the cycle after
                                             the acquire's P3 cycle
``clear_current_o``    out  logic            Registered pulse in the cycle after a clear or
                                             advance, clear every MSHR and write-back current
                                             bit at the end of this cycle
``advance_o``          out  logic            Registered pulse in the cycle after an advance
``ack_valid_o``        out  logic            An answer to a parked acquire is offered
``ack_ready_i``        in   logic            The slice output register takes it
``ack_o``              out  ``kd_xrsp_t``    ``XRSP_FENCE`` to the parked core with its tag
``scrub_valid_o``      out  logic            A scrub op is offered
``scrub_urgent_o``     out  logic            An acquire is parked on the closed guard, or a
                                             running pass is half the epoch span behind
``scrub_ready_i``      in   logic            Scrub op taken into P1
``scrub_op_o``         out  ``kd_l2_op_t``   Scrub op, set in the line address
``scrub_done_i``       in   logic            A scrub op left P4
``scrub_done_set_i``   in   ``l2_set_t``     Set of that op
=====================  ===  ===============  ====================================================

The matching ports of ``kd_l2tag`` are ``acquire_valid_o``,
``acquire_src_o``, ``acquire_tag_o``, ``acquire_park_i``, ``stamp_o``,
``delayed_valid_i``, ``delayed_ready_o``, ``delayed_op_i``,
``delayed_pass_o``, ``wb_hold_i``, ``clear_current_i``, ``scrub_valid_i``,
``scrub_urgent_i``, ``scrub_ready_o``, ``scrub_op_i``, ``scrub_done_o`` and
``scrub_done_set_o``. Its ``epoch_i`` takes ``epoch_o``, and its
``clear_current_i`` takes ``clear_current_o``. ``kd_l2tag`` reads every MSHR
current bit as clear at P4 in the cycle of that pulse and in every cycle of
its own ``acquire_valid_o`` or ``delayed_pass_o`` (section 5.9.2). The epoch,
the clear and the advance each reach their first flop in the reading unit
through at most a compare or a small mux. ``kd_l2action`` takes
``acquire_park_i`` and ``wb_hold_i`` from ``kd_l2tag``. ``advance_o`` is the
slice's ``stat_advance_o``.

9.10 Atomic ALU
---------------

``kd_atomic`` is instanced in ``kd_l2data``. Its first stage registers the
words and the compare result in the cycle that the data op moves from D1 to
D2, and its second stage is combinational in D2. The following table lists
its ports.

===============  ===  =================  =====================================================
Port             Dir  Type               Description
===============  ===  =================  =====================================================
``advance_i``    in   logic              An atomic moves from D1 to D2 this cycle
``line_i``       in   ``line_data_t``    Line read from the bank, or the far result in every
                                         lane of its size
``operand_i``    in   ``line_data_t``    Operand at the atomic's byte lanes
``be_i``         in   ``byte_mask_t``    Byte enable, one aligned word
``amo_i``        in   ``kd_amo_e``       Operation code
``size_i``       in   ``kd_amo_size_e``  Word size
``compare_i``    in   ``amo_data_t``     ``AMO_CAS`` compare value
``result_o``     out  ``amo_data_t``     New word in the low bits, upper half zero for a
                                         32-bit word
===============  ===  =================  =====================================================

The far-atomic channel of the slice is driven by ``kd_far``, which
``kd_mshr_list`` instances inside ``kd_mshr`` and whose channel ports both
pass through. The
following table lists the ports of ``kd_mshr`` for the channel and for the
read error log, and ``kd_l2slice`` holds ``far_rsp_ready_o`` low in reset.

=====================  ===  =================  =====================================================
Port                   Dir  Type               Description
=====================  ===  =================  =====================================================
``far_req_valid_o``    out  logic              Far request valid, registered
``far_req_ready_i``    in   logic              Far request ready
``far_req_o``          out  ``kd_far_req_t``   Far request, registered
``far_rsp_valid_i``    in   logic              Far response valid
``far_rsp_ready_o``    out  logic              The two-entry response queue of ``kd_far`` has
                                               room
``far_rsp_i``          in   ``kd_far_rsp_t``   Far response
``far_valid_o``        out  logic              Far op offered to ``kd_l2tag``, registered
``far_ready_i``        in   logic              Far op taken into P1
``far_op_o``           out  ``kd_l2_op_t``     Far op, registered
``far_err_valid_o``    out  logic              A far response with ``err`` was taken
``far_err_addr_o``     out  ``line_addr_t``    Line of that response
``rd_err_valid_i``     in   logic              A read error from ``kd_axi``
``rd_err_id_i``        in   ``mshr_id_t``      MSHR index of that read
``rd_err_addr_o``      out  ``line_addr_t``    Line of that entry
=====================  ===  =================  =====================================================

``kd_mshr`` keeps its entries and read issue and instances ``kd_mshr_list``
for the target store, the fill offers and the target re-issue. The entry
fields arrive as packed vectors with one element per entry, and the list
unit selects from them by its own entry numbers. The fill, target and far
ports not listed below have the names, types and timing of the ``kd_mshr``
ports that they drive. The following table lists the other ports of
``kd_mshr_list``.

=====================  ===  =====================  =================================================
Port                   Dir  Type                   Description
=====================  ===  =====================  =================================================
``entry_addr_i``       in   ``line_addr_t`` each   Line of every entry
``entry_set_i``        in   ``l2_set_t`` each      Set of every entry
``entry_head_i``       in   ``target_idx_t`` each  List head of every entry
``entry_tail_i``       in   ``target_count_t``     List length of every entry, counted from slot 0
                            each
``entry_lane_i``       in   ``amo_lane_t`` each    Lane of the far atomic of every entry
``entry_err_i``        in   ``mshr_vec_t``         The last fill of the entry had ``err``
``entry_merge_i``      in   ``mshr_vec_t``         The merge mask of the entry is not empty
``reissue_wait_i``     in   ``mshr_vec_t``         The entry has a head target to re-issue
``cmd_valid_i``        in   logic                  P4 command, applied at the end of the cycle
``cmd_i``              in   ``kd_mshr_cmd_t``      Command, entry, target and payload
``join_refetch_i``     in   logic                  A join in this cycle takes a refetch mark
``fill_in_valid_i``    in   logic                  A fill is offered to the count register
``fill_in_ready_o``    out  logic                  The count register takes it, from flops alone
``fill_in_i``          in   ``kd_fill_t``          Entry, data and error of the fill
``reissue_start_o``    out  logic                  A target re-issue starts, its entry is busy
``reissue_id_o``       out  ``mshr_id_t``          Entry of that re-issue
``far_start_i``        in   logic                  The far request of an entry starts
``far_start_id_i``     in   ``mshr_id_t``          Entry of that request
``far_free_o``         out  logic                  No far request is being formed
``far_load_o``         out  logic                  The lane of the far atomic is known
``far_id_o``           out  ``mshr_id_t``          Entry of the far request being formed
``far_lane_o``         out  ``amo_lane_t``         Lane of that atomic
``far_sent_o``         out  logic                  The far request was accepted
=====================  ===  =====================  =================================================

9.11 Paths Through Units
------------------------

Most unit outputs leave from a flop or from a decode of flops, and most unit
inputs reach a flop after a compare or a small mux. The paths that still run
from an input of a layout block to one of its outputs without a flop are
listed in the table below. Each port has a split point (section 1.3), the
fraction of the cycle by which its sender drives it. A path from an input to
an output has the time between the input's split point, plus 5 % of the cycle
for the wire, and the output's split point. Its budget is that time at
1,876 ps.

The table is generated from the RTL of the reduced build and the block
constraints by ``make boundary-paths``, and ``make elab`` fails when the RTL
has a path that the table does not hold, a path without a split point at either
end, or a path without time.

.. include:: boundary_paths.rst
