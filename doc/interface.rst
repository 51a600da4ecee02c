=================================
Kaduna-L2 Interface Specification
=================================

1 Overview
==========

Kaduna-L2 is the cache hierarchy of one GPU shader cluster. Each of eight
cores has a 16 KiB write-through L1 data cache and a fence sequencer. A
crossbar connects the cores to four write-back L2 slices of 512 KiB. Each slice
has its own AXI4 master port to memory and its own far-atomic channel to the
interconnect. An APB4 slave holds the control registers, the error log and the
performance counters.

Every request names one 64-byte line and carries a 64-bit byte enable. Loads,
stores and atomics carry a scope (workgroup, device or system), and fences
order them at a scope. A core's L1 serves its workgroup-scope loads, the home
L2 slice of a line is the point of device coherence, and memory is the point of
system coherence. The memory model is given in section 6.

1.1 Configurations
------------------

The build is selected by a define when the design is compiled, because the
widths of the packed structs follow it. The following table lists the three
builds. Port and field widths in this document are those of the full build.

==============================  ========  =================  ==================
Parameter                       Full      ``KD_CFG_FORMAL``  ``KD_CFG_REDUCED``
==============================  ========  =================  ==================
Cores (``CORES``)               8         2                  1
L2 slices (``SLICES``)          4         2                  1
L1 sets x ways                  64 x 4    4 x 2              64 x 4
L1 MSHRs                        16        2                  16
L2 sets x ways per slice        512 x 16  4 x 2              64 x 16
L2 MSHRs per slice              48        4                  48
Requests held per L2 MSHR       8         4                  8
Write-back entries per slice    32        4                  32
Journal entries per slice       1,024     4                  1,024
Slice epoch width (bits)        4         2                  4
==============================  ========  =================  ==================

The following sizes are the same in every build: a 40-bit byte address, 64-byte
lines, 8-bit request ids, 256-bit AXI data with 6-bit read and 5-bit write ids,
and an APB address of 12 bits with 32-bit data.

2 Ports
=======

All ports are synchronous to ``clk_i``. Ports marked [CORES] or [SLICES] are
unpacked arrays with one element per core or per slice. The payload types are
packed structs of the package ``kd_pkg``. The following table lists every port
of ``kd_top``.

===========================  ===  ========================  =========================================
Port                         Dir  Type (bits)               Description
===========================  ===  ========================  =========================================
``clk_i``                    in   logic                     Clock, 533 MHz
``rst_ni``                   in   logic                     Asynchronous reset, active low
``core_req_valid_i[CORES]``  in   logic                     Core request valid
``core_req_ready_o[CORES]``  out  logic                     Core request ready
``core_req_i[CORES]``        in   ``kd_core_req_t`` (693)   Core request (section 5.2)
``core_rsp_valid_o[CORES]``  out  logic                     Core response valid, no ready
``core_rsp_o[CORES]``        out  ``kd_core_rsp_t`` (523)   Core response (section 5.3)
``axi_aw_valid_o[SLICES]``   out  logic                     AXI write address valid
``axi_aw_ready_i[SLICES]``   in   logic                     AXI write address ready
``axi_aw_o[SLICES]``         out  ``kd_axi_aw_t`` (70)      AXI write address
``axi_w_valid_o[SLICES]``    out  logic                     AXI write data valid
``axi_w_ready_i[SLICES]``    in   logic                     AXI write data ready
``axi_w_o[SLICES]``          out  ``kd_axi_w_t`` (289)      AXI write data
``axi_b_valid_i[SLICES]``    in   logic                     AXI write response valid
``axi_b_ready_o[SLICES]``    out  logic                     AXI write response ready
``axi_b_i[SLICES]``          in   ``kd_axi_b_t`` (7)        AXI write response
``axi_ar_valid_o[SLICES]``   out  logic                     AXI read address valid
``axi_ar_ready_i[SLICES]``   in   logic                     AXI read address ready
``axi_ar_o[SLICES]``         out  ``kd_axi_ar_t`` (71)      AXI read address
``axi_r_valid_i[SLICES]``    in   logic                     AXI read data valid
``axi_r_ready_o[SLICES]``    out  logic                     AXI read data ready
``axi_r_i[SLICES]``          in   ``kd_axi_r_t`` (265)      AXI read data
``far_req_valid_o[SLICES]``  out  logic                     Far-atomic request valid
``far_req_ready_i[SLICES]``  in   logic                     Far-atomic request ready
``far_req_o[SLICES]``        out  ``kd_far_req_t`` (179)    Far-atomic request (section 8)
``far_rsp_valid_i[SLICES]``  in   logic                     Far-atomic response valid
``far_rsp_ready_o[SLICES]``  out  logic                     Far-atomic response ready
``far_rsp_i[SLICES]``        in   ``kd_far_rsp_t`` (71)     Far-atomic response (section 8)
``apb_i``                    in   ``kd_apb_req_t`` (54)     APB4 request (section 9)
``apb_o``                    out  ``kd_apb_rsp_t`` (34)     APB4 response (section 9)
``irq_o``                    out  logic                     Error interrupt, level, active high
===========================  ===  ========================  =========================================

Port ``s`` of the AXI and far-atomic arrays belongs to L2 slice ``s``, which
serves the lines whose home slice is ``s`` (section 4). Struct fields are
listed from the most significant end in the tables of sections 5, 7, 8 and 9.
Data is little-endian throughout, and byte ``i`` of a line or beat is carried
in bits ``8i+7:8i``.

3 Clock and Reset
=================

3.1 Clock
---------

The block has one clock, ``clk_i``, at 533 MHz (1,876 ps). There is no clock
domain crossing, so ``rst_ni`` resets the one clock domain and with it the
whole block.

3.2 Reset Sequence
------------------

``rst_ni`` is asserted asynchronously and must be held low across at least one
rising edge of ``clk_i``. Its deassertion is synchronized by two flip-flops,
so the internal reset ends at the second rising edge of ``clk_i`` after
``rst_ni`` rises. While the internal reset is asserted every valid and
ready output is low, including ``axi_b_ready_o`` and ``far_rsp_ready_o``.
``PREADY`` and ``irq_o`` are low as well, so no port offers or accepts a
transfer.

When the internal reset ends, each L2 slice writes every tag row invalid.
``axi_b_ready_o``, ``far_rsp_ready_o`` and ``PREADY`` rise one cycle later, at
the third rising edge of ``clk_i`` after ``rst_ni`` rises, and from then on
the APB slave accepts transfers. An APB access phase that begins earlier is
held with ``PREADY`` low until that edge. ``core_req_ready_o`` stays low until
every slice has finished. It rises no later than ``L2_SETS`` + 64 cycles after
``rst_ni`` rises, which is 576 cycles in the full build, 68 in
``KD_CFG_FORMAL`` and 128 in ``KD_CFG_REDUCED``. ``STATUS.INIT_BUSY`` is 1
until the cycle in which ``core_req_ready_o`` rises, and 0 from that cycle on.

The first request accepted after reset sees an empty hierarchy. Every L1 and L2
line is invalid, so a load returns the contents of memory. Every register takes
its reset value (section 9), and the slice epochs, journals and counters are
cleared.

3.3 Reset During Operation
--------------------------

A reset in mid-traffic abandons every request that the block has accepted. No
response is given for such a request, dirty bytes held in the L2 are lost, and
AXI and far-atomic transactions in progress are dropped. The cores, the memory,
the far end and the APB master must be reset together with the block, and none
of them may present a response after reset to a transaction issued before it.
Memory may or may not hold the data of a write whose B response had not been
received, and a far atomic accepted by the far end before the reset has been
performed at memory.

4 Address Map
=============

The core port carries a 34-bit line address, which is bits 39:6 of the byte
address. With ``SB`` = log2(``SLICES``) and ``SW`` = log2(``L2_SETS``), the
home slice of a line is the XOR of the line address folded ``SB`` bits at a
time. The tag is the line address above its low ``SB + SW`` bits. The set
index is the ``SW`` bits above the low ``SB`` bits, XORed with the tag folded
``SW`` bits at a time, so that buffers aligned on large powers of two spread
over the sets. The low ``SB`` bits are not stored, because they follow from the
slice number and the bits above them, and the set bits are recovered from the
set index and the tag, so no two lines alias in any build. The following table
gives the result in byte-address bits.

================  ==============================  =====================================  ===========
Build             Home slice                      L2 set                                 L1 set
================  ==============================  =====================================  ===========
Full              7:6 ^ 9:8 ^ ... ^ 39:38         16:8 ^ 25:17 ^ 34:26 ^ 39:35           11:6
KD_CFG_FORMAL     XOR of bits 39:6                8:7 ^ 10:9 ^ ... ^ 38:37 ^ 39          7:6
KD_CFG_REDUCED    always 0                        11:6 ^ 17:12 ^ ... ^ 35:30 ^ 39:36     11:6
================  ==============================  =====================================  ===========

All reads, writes and far atomics of a line leave on the ports of its home
slice, and its hits, misses and write-backs are counted there.

5 Core Port
===========

5.1 Handshake
-------------

A request is accepted at a rising edge of ``clk_i`` at which
``core_req_valid_i`` and ``core_req_ready_o`` are both high. Once valid is
raised, the core must hold it and keep ``core_req_i`` stable until the request
is accepted. ``core_req_ready_o`` is driven from registers of the core group
only and never depends on ``core_req_valid_i`` or ``core_req_i`` in the same
cycle, so the core may compute valid from ready. A response is given by raising ``core_rsp_valid_o`` for one cycle.
The core port has no response ready, because the core always takes the
response, and each core receives at most one response per cycle.

5.2 Request
-----------

The following table lists the fields of ``kd_core_req_t``. Fields that an op
does not use are ignored.

=============  ====  ==================================================================
Field          Bits  Description
=============  ====  ==================================================================
``op``         2     ``OP_LOAD`` (0), ``OP_STORE`` (1), ``OP_ATOMIC`` (2), ``OP_FENCE`` (3)
``scope``      2     ``SCOPE_WG`` (0), ``SCOPE_DEV`` (1), ``SCOPE_SYS`` (2), 3 reserved
``fence``      2     Fence kind ``FENCE_ACQ`` (1), ``FENCE_REL`` (2), ``FENCE_ACQREL`` (3),
                     0 reserved
``amo``        4     Atomic operation code (section 5.5)
``size``       1     Atomic word size ``AMO_SIZE_32`` (0) or ``AMO_SIZE_64`` (1)
``id``         8     Returned unchanged in the response
``addr``       34    Line address, byte address bits 39:6
``be``         64    Byte enable, bit ``i`` for byte ``i`` of the line
``data``       512   Store data or atomic operand
``compare``    64    Compare value of ``AMO_CAS``
=============  ====  ==================================================================

5.3 Response
------------

Every accepted request, fences included, receives exactly one response with
its own ``id``. The block does not interpret the id, so several outstanding
requests may carry the same one. Responses of different requests may be given
in any order, even for two requests of one core to the same line. The
following table lists the fields of ``kd_core_rsp_t``.

=========  ====  ======================================================================
Field      Bits  Description
=========  ====  ======================================================================
``kind``   2     ``RSP_LOAD`` (0), ``RSP_STORE`` (1), ``RSP_ATOMIC`` (2), ``RSP_FENCE`` (3)
``id``     8     The request's ``id``
``err``    1     The request failed (section 10)
``data``   512   The whole line for a load, the old value at the atomic's byte lanes
                 (zero elsewhere) for an atomic, zero for a store or fence
=========  ====  ======================================================================

The response kind follows the request op. The data of a response with ``err``
set is not defined.

5.4 Loads and Stores
--------------------

A load returns all 64 bytes of its line, and its byte enable is ignored. A
workgroup-scope load may be served from the core's own L1, and its miss fills
the L1. A device- or system-scope load is always served by the home slice. It
removes its line from its own core's L1, and its data is not kept there.

A store writes the bytes whose ``be`` bit is set. It is written through to the
home slice at every scope, removes its line from its own core's L1 and is
acknowledged once the home slice has written it. A store with ``be`` zero is
acknowledged and has no effect.

5.5 Atomics
-----------

An atomic operates on one aligned 32-bit or 64-bit little-endian word. Its
``be`` must select exactly one aligned group of 4 bytes (``AMO_SIZE_32``) or 8
bytes (``AMO_SIZE_64``), and the operand is taken from ``data`` at those byte
lanes. The following table lists the operations. Arithmetic wraps at the word
size, and the signed operations compare two's complement values of the word
size.

==============  ====  ================================================
Operation       Code  New value of the word
==============  ====  ================================================
``AMO_ADD``     0     old + operand
``AMO_AND``     1     old AND operand
``AMO_OR``      2     old OR operand
``AMO_XOR``     3     old XOR operand
``AMO_SMIN``    4     signed minimum of old and operand
``AMO_SMAX``    5     signed maximum of old and operand
``AMO_UMIN``    6     unsigned minimum of old and operand
``AMO_UMAX``    7     unsigned maximum of old and operand
``AMO_XCHG``    8     operand
``AMO_CAS``     9     operand if old equals ``compare``, otherwise old
==============  ====  ================================================

``AMO_CAS`` compares with ``compare[31:0]`` for a 32-bit word and with
``compare[63:0]`` for a 64-bit word. The response returns the old value of the
word. Codes 10 to 15 are reserved. Workgroup- and device-scope atomics are
performed in the home slice, and system-scope atomics are performed at memory
through the far-atomic channel (section 8). Every atomic removes its line from
its own core's L1.

5.6 Fences
----------

A fence is a request with ``op`` = ``OP_FENCE``, a fence kind and a scope. Its
``addr``, ``be`` and ``data`` are ignored. From the fence's acceptance until
its response, ``core_req_ready_o`` is low, so no later request of the core is
accepted before the fence completes. The following table gives the work done
before the response.

=========  ================  ===================================================================
Kind       Scope             Work before the response
=========  ================  ===================================================================
Release    workgroup         None
Release    device            Every earlier request of the core has been performed
Release    system            As device, then every slice writes back its system-shareable dirty
                             bytes (section 6.4) and receives their write responses
Acquire    workgroup         None
Acquire    device            Every earlier load and atomic of the core has been performed, then
                             the core's L1 is cleared
Acquire    system            As device, then every slice makes its clean system-shareable lines
                             stale, by an epoch advance when it has filled a system-shareable
                             line, or a line that a system-scope request waits for, since its
                             last advance. Such a fill counts even when its read was issued
                             before that advance. A failed read is no fill, and a fill served
                             from a pending write-back (section 11) may or may not count
=========  ================  ===================================================================

``FENCE_ACQREL`` does the release part and then the acquire part. An error in
any part completes the fence with ``err`` set. After a write of a slice fails,
the next system release of every core completes with ``err``, whoever wrote
the failed bytes (section 10).

A system acquire that waits at a slice does not stop the requests of other
cores there, which keep at least every other slot of the slice's lookup
pipeline. Several acquires that wait at one slice are served by one epoch
advance. In the full build a slice makes the advance that serves an acquire at
most 1,035 cycles (520 when no other request waits at the slice) after the
acquire has passed the last stage of its lookup pipeline at which requests are
replayed, plus one cycle for each fill, re-issued target, far-atomic result and
maintenance operation taken in that time and each cycle in which a fill keeps
its data stage (Kaduna-L2 Specification, section 5.9.3). The wait before that
stage (the core's earlier loads and atomics, the crossbar and the ingress) is
not bounded. The answer follows within 2 x ``CORES`` + 1 cycles unless release
acknowledgements go first or the slice's response port is held.

6 Memory Model
==============

6.1 Performing
--------------

Every store, atomic and device- or system-scope load is performed at one
instant in the home slice of its line. That instant lies between the
request's acceptance and its response. For each byte, the stores and atomics
that write it are performed one at a time, and their order is the byte's
write order, which starts from the contents of memory at reset. The following
rules hold:

1. The requests of one core to one line that are performed in the home slice
   are performed in the order in which they were accepted.
2. A device- or system-scope load returns, for each byte, the value of the last
   write to it performed before the load.
3. An atomic reads the value of the write just before it in the byte's write
   order and writes its result as the next write.
4. A device- or system-scope release is not completed before every earlier
   request of its core has been performed, and an acquire is not completed
   before every earlier load and atomic of its core has been performed.

The order in which requests of different cores to one byte are performed is
not specified beyond these rules.

6.2 Workgroup Scope
-------------------

A workgroup-scope load returns, for each byte, the value that the byte held
in the home slice at some instant between the acceptance of the core's latest
device- or system-scope acquire (or the end of reset) and the load's response.
The value is never older than a write of the same core accepted before the
load, and never comes from a write of the same core accepted after it.
Workgroup-scope fences are accepted and answered, and they order nothing,
because all requests of one core already observe each other.

6.3 Checking One Load
---------------------

A scoreboard that checks each load by itself can use the following test,
which follows from sections 6.1 and 6.2. It does not capture the constraints
between loads of different cores, which the litmus tests check separately.

A write W to a byte is known to be performed at the earlier of its own
response and the response of the next device- or system-scope release of its
core. Write W is known to precede write W2 when both come from one core and W
was accepted first, or when W was known to be performed before W2 was
accepted, or through a chain of such steps. The window of a load L starts at
its acceptance at device and system scope, and at the acceptance of its core's
latest device- or system-scope acquire at workgroup scope. Load L may return
the value of write W (or the memory contents at reset) unless one of these
holds:

* W was accepted after the response of L, or W comes from the core of L and
  was accepted after L.
* Another write W2 known to follow W was known to be performed before the
  window of L started.
* Another write W2 of the same core as L, known to follow W, was accepted
  before L.

A host write counts in this test as a write known to follow every GPU write
to the byte that reached memory before it. It counts as known to be performed
before the window of a system-scope load whose core made a system acquire
after the host write and before the load, and it is never known to be
performed for loads of other scopes.

An atomic's old value must be exactly the value written by the write just
before it, so the old values returned by atomics on one word, together with
the stores to it, form one chain.

6.4 System Scope and the Host
-----------------------------

A line becomes system-shareable when a system-scope request to it is performed
in its home slice, and it stays so while the line is held in the L2. A system
release of a core completes only when memory holds, for every byte written by
a system-scope store or atomic that was either accepted by that core before
the release or known to be performed before the release was accepted, the
value of that write or of a later one. Bytes that are written at device or
workgroup scope reach memory when their line is evicted, by a flush-all
command, or by a system release if the line is system-shareable when that
release's write-back runs. Software must not rely on the last of these.

The host writes memory directly. After a system acquire of a core, a
system-scope load of that core returns, for each byte written by the host
before the acquire was accepted, the host's value or the value of a later GPU
write. Device- and workgroup-scope loads are not promised to see host writes,
because they may be served from a copy read before the host write.

These guarantees hold when the host and the GPU do not race on a byte. The host
must write a byte only after every GPU write to it has reached memory (through
a completed system release or flush-all that followed the write), and no GPU
write to the byte may be accepted between the host write and the system
acquire that follows it. Without this discipline each load still returns a
value that some write gave the byte, and memory ends with such a value.

A system-scope atomic is performed at memory at the instant the far end
accepts its request. Before sending it, the home slice writes back the line's
dirty bytes, removes its copy of the line and waits until memory has
acknowledged every write of that line. The atomic is therefore ordered with
all GPU writes of the word and with the host's atomics that the far end
performs.

The block writes a byte to memory only when a core has written it since it was
last written to memory, and at most once in that interval. Clean bytes are
never written.

7 Memory Port (AXI4)
====================

Each slice has one AXI4 master port with 256-bit data. A line is read as one
burst of two beats, and it is written as a burst of one or two beats that
carries only its dirty bytes. The following table gives the address channel
fields.

=========  ====  ===========================  ========================================
Field      Bits  Read (``kd_axi_ar_t``)        Write (``kd_axi_aw_t``)
=========  ====  ===========================  ========================================
``id``     6/5   L2 MSHR index (0 to 47)       Write-back entry index (0 to 31)
``addr``   40    Line base address            Line base address, or line base + 32 for
                                              a single beat of the upper half
``len``    8     1 (two beats)                 1, or 0 when one half has no dirty byte
``size``   3     5 (32 bytes)                  5 (32 bytes)
``burst``  2     INCR (1)                      INCR (1)
``lock``   1     0                             0
``cache``  4     4'b0011                       4'b0011
``prot``   3     0                             0
``qos``    4     0                             0
=========  ====  ===========================  ========================================

``AxCACHE`` = 4'b0011 marks every access as normal, non-cacheable and
bufferable. Beat 0 of a two-beat burst carries bytes 0 to 31 of the line, and
beat 1 carries bytes 32 to 63. ``WSTRB`` is the dirty mask of the beat's 32
bytes, and a beat with no strobe set is never sent. Data of bytes whose strobe
is clear is not defined. W beats follow the order of their AW transfers, and a
W beat may be presented before, with or after its AW transfer.

At most one read is outstanding per read id and at most one write per write
id, so up to 48 reads and 32 writes can be outstanding on a port. Read data of
different ids may be returned in any order and its beats may interleave, while
the two beats of one read must come in order. ``axi_b_ready_o`` is high at all
times after reset. ``axi_r_ready_o`` may be low for any number of cycles.

A response other than ``OKAY`` in ``RRESP`` or ``BRESP`` is an error (section
10). The block does not use exclusive access, so ``EXOKAY`` is also treated as
an error.

8 Far-Atomic Channel
====================

A system-scope atomic leaves its home slice as one request on the far-atomic
channel of that slice. The far end performs the operation on memory at the
instant it accepts the request, atomically with respect to every other access
to that memory, and answers with the word's old value. Both directions use a
valid/ready handshake, and the sender holds valid and the payload stable until
the transfer. The slice's request valid and payload come from registers. The
following table lists the request fields of ``kd_far_req_t``.

=============  ====  ================================================================
Field          Bits  Description
=============  ====  ================================================================
``id``         6     MSHR index of the atomic in its home slice
``addr``       40    Byte address of the word, aligned to its size
``amo``        4     Operation code (section 5.5), never a reserved code
``size``       1     ``AMO_SIZE_32`` (0) or ``AMO_SIZE_64`` (1)
``operand``    64    Operand, in bits 31:0 for a 32-bit word
``compare``    64    ``AMO_CAS`` compare value, in bits 31:0 for a 32-bit word. Sent
                     for every code and ignored by the far end unless the code is
                     ``AMO_CAS``
=============  ====  ================================================================

The following table lists the response fields of ``kd_far_rsp_t``.

==========  ====  ================================================================
Field       Bits  Description
==========  ====  ================================================================
``id``      6     The request's ``id``
``data``    64    Old value of the word, in bits 31:0 for a 32-bit word
``err``     1     The far end could not perform the operation
==========  ====  ================================================================

Unused upper bits of a 32-bit operand, compare value and old value are zero in
requests and ignored in responses. The far end computes the new value as
section 5.5 defines it.

8.1 Ordering
------------

Each id has at most one request outstanding, and since a line has at most one
MSHR in its slice, each line has at most one far request outstanding. A slice
may have far requests for different lines outstanding up to ``L2_MSHRS`` (48)
at once. Responses may return in any order and after any delay. The slice
sends a far request for a line only when no write of that line waits for its
B response on the slice's AXI port, and it issues no AXI read or write of the
line from the far request until it has taken the far response. Later requests
of any core to the line are served from a new read issued after the response.

``far_rsp_ready_o`` is low in reset (section 3.2) and otherwise high while the
slice's two-entry response queue has room, so the far end must hold a response
that is not taken.

8.2 Errors and Reset
--------------------

A response with ``err`` set completes the atomic with ``err`` and sets
``ERR_STATUS.FAR`` with the address of the line (section 9.5). Its ``data`` is
ignored. The slice makes no assumption about the word after an error and reads
the line from memory again before it serves the requests behind the atomic.
A reset drops every far request and response in flight (section 3.3).

9 Registers
===========

9.1 Access
----------

The register block is an APB4 slave with a 12-bit address and 32-bit data. It
has no wait states, so ``PREADY`` is high in every access phase from the third
rising edge of ``clk_i`` after ``rst_ni`` rises (section 3.2). A read returns
the register as it stood in the cycle before the last cycle of its access
phase, which is its setup phase when the access phase has one cycle. A write
takes effect at the end of its access phase. ``PRDATA`` leaves a flop, so
``PSLVERR`` is the only output that follows ``PSEL`` and ``PENABLE`` in the
same cycle. ``PSTRB`` and ``PPROT`` are ignored, so every write writes the
whole register. An access to an address that holds no register, including any
address with ``PADDR[1:0]`` not zero, ends with ``PSLVERR`` high, reads as zero
and has no effect. A write to a read-only register or field is ignored without
an error, and reserved bits read as zero.

The following table defines the access types.

======  ==============================================================================
Type    Behaviour
======  ==============================================================================
RO      Read only
RW      Read and write
W1C     Writing 1 clears the bit and writing 0 has no effect
CMD     Writing 1 starts a command, and the bit reads as zero
CNT     Low word of a counter. A read returns bits 31:0 and copies bits 47:32 into the
        counter's high word, both in the cycle given above, and any write clears the
        whole counter
CNTH    High word of a counter. A read returns in bits 15:0 the copy of bits 47:32
        taken by the last read of the low word
======  ==============================================================================

9.2 Register Map
----------------

The following table lists the registers. ``s`` is the slice number, from 0 to
``SLICES`` - 1. Every other address is unmapped, including every slice block
at or above ``SLICES``.

==================  ==================  ===============================  ======  ===========
Offset              Name                Description                      Access  Reset
==================  ==================  ===============================  ======  ===========
0x000               ID                  Block identifier                 RO      0x4B440100
0x004               CTRL                Commands                         CMD     0x00000000
0x008               STATUS              Busy flags                       RO      0x00000004
0x010               JOURNAL_LIMIT       Journal limit                    RW      0x00000400
0x014               JOURNAL_WATERMARK   Early drain level                RW      0x00000000
0x020               ERR_STATUS          Error flags                      W1C     0x00000000
0x024               ERR_ADDR_LO         First error address, low word    RO      0x00000000
0x028               ERR_ADDR_HI         First error address, high word   RO      0x00000000
0x02C               IRQ_ENABLE          Interrupt enables                RW      0x00000000
0x040               REL_COUNT_LO        System releases                  CNT     0x00000000
0x044               REL_COUNT_HI                                         CNTH    0x00000000
0x048               REL_TOTAL_LO        Release cycles, total            CNT     0x00000000
0x04C               REL_TOTAL_HI                                         CNTH    0x00000000
0x050               REL_MAX_LO          Release cycles, maximum          CNT     0x00000000
0x054               REL_MAX_HI                                           CNTH    0x00000000
0x100 + 0x20 s      HITS_LO(s)          Slice hits                       CNT     0x00000000
0x104 + 0x20 s      HITS_HI(s)                                           CNTH    0x00000000
0x108 + 0x20 s      MISSES_LO(s)        Slice misses                     CNT     0x00000000
0x10C + 0x20 s      MISSES_HI(s)                                         CNTH    0x00000000
0x110 + 0x20 s      WRITEBACKS_LO(s)    Slice write-backs                CNT     0x00000000
0x114 + 0x20 s      WRITEBACKS_HI(s)                                     CNTH    0x00000000
0x118 + 0x20 s      ADVANCES_LO(s)      Slice epoch advances             CNT     0x00000000
0x11C + 0x20 s      ADVANCES_HI(s)                                       CNTH    0x00000000
==================  ==================  ===============================  ======  ===========

Each counter is 48 bits wide and occupies two words, the low word and 4 bytes
above it the high word.

9.3 Register Fields
-------------------

The following table lists the fields. The reset value of ``STATUS`` is the
value read after the internal reset ends, while tag initialization is still
running.

=================  =====  ============  ======  ======  ================================================
Register           Bits   Field         Access  Reset   Description
=================  =====  ============  ======  ======  ================================================
ID                 31:16  DESIGN        RO      0x4B44  Design code ("KD")
ID                 15:8   MAJOR         RO      0x01    Major version
ID                 7:0    MINOR         RO      0x00    Minor version
CTRL               0      FLUSH         CMD     0       Start a flush-all
CTRL               1      INVAL         CMD     0       Start an invalidate-all
STATUS             0      FLUSH_BUSY    RO      0       A flush-all is running
STATUS             1      INVAL_BUSY    RO      0       An invalidate-all is running
STATUS             2      INIT_BUSY     RO      1       Tag initialization after reset is running
JOURNAL_LIMIT      10:0   LIMIT         RW      1024    Journal entries per slice before a release
                                                        falls back to a tag walk
JOURNAL_WATERMARK  10:0   WATERMARK     RW      0       Journal entries per slice that start a drain
                                                        without a release (0 disables it)
ERR_STATUS         0      RRESP         W1C     0       A read returned an error response
ERR_STATUS         1      BRESP         W1C     0       A write returned an error response
ERR_STATUS         2      FAR           W1C     0       A far atomic returned an error
ERR_STATUS         3      REQUEST       W1C     0       A slice could not perform a request
ERR_ADDR_LO        31:0   ADDR          RO      0       Byte address bits 31:0 of the first error
ERR_ADDR_HI        7:0    ADDR          RO      0       Byte address bits 39:32 of the first error
ERR_ADDR_HI        10:8   KIND          RO      0       ERR_STATUS bit number of the first error
IRQ_ENABLE         3:0    ENABLE        RW      0       Interrupt enable, one bit per ERR_STATUS bit
=================  =====  ============  ======  ======  ================================================

A write whose 32-bit data exceeds the journal depth (1,024) stores the depth in
``LIMIT`` or ``WATERMARK``. In the other builds the fields have
``log2(JOURNAL_DEPTH) + 1`` bits, and the reset value and the bound of
``LIMIT`` are ``JOURNAL_DEPTH``. A ``LIMIT`` of 0 makes every system release
fall back to the tag walk.

9.4 Commands
------------

Writing 1 to ``CTRL.FLUSH`` starts a flush-all. Every slice walks its tags and
writes back every dirty byte, whether its line is system-shareable or not.
``STATUS.FLUSH_BUSY`` is set by the write and is cleared when every slice has
finished its walk and has received the write responses of the walk. From then
on, memory holds, for every byte written by a store or atomic acknowledged
before the ``CTRL`` write, the value of that write or of a later one.

Writing 1 to ``CTRL.INVAL`` starts an invalidate-all. It writes back every
dirty byte as a flush-all does, invalidates the L2 lines and then clears every
L1. ``STATUS.INVAL_BUSY`` is set by the write and is cleared once every slice
has finished and every L1 has been told to clear. An L1 may finish its clear
later, because the clear can wait for a fill of its core that is still in
flight, but no request of that core is accepted between the fall of
``INVAL_BUSY`` and the end of the clear. Consider a line that no core accessed
while the command ran. A load of any scope accepted after ``INVAL_BUSY`` falls
returns, for each byte of that line written by the host before the ``CTRL``
write, the host's value or the value of a later GPU write, provided that the
host kept the rule of section 6.4.

Requests from the cores are served normally while a command runs, and a byte
written after the ``CTRL`` write may or may not be written back by it. A write
that sets both bits starts an invalidate-all only. A command bit written while
any ``STATUS`` bit is set is ignored.

9.5 Error Log and Interrupt
---------------------------

Every error that section 10 gives an ``ERR_STATUS`` bit sets that bit no later
than 8 cycles after the AXI response, far-atomic response or core response that
reports it. A read error is reported by the first beat of the read that fails.
Its later beat is not a new error, even when it also fails or arrives after a
clear, so it neither sets a bit nor loads ``ERR_ADDR_LO`` and ``ERR_ADDR_HI``.
An error that arrives while every ``ERR_STATUS`` bit is clear, after
any clear written in the same cycle, also loads ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
with the byte address of its line (bits 5:0 zero) and its kind. When errors of
one kind from several slices, and no error of another kind, arrive in the same
cycle, the lowest-numbered slice's error is recorded. Which error is recorded
when errors of different kinds arrive together is free. A clear written in the
same cycle as a new error of the same kind leaves the bit set. ``ERR_ADDR_LO``
and ``ERR_ADDR_HI`` keep their values until the next error is recorded.

``irq_o`` is high while any ``ERR_STATUS`` bit is set whose ``IRQ_ENABLE`` bit is
set. It follows a change of either register one cycle later.

9.6 Counters
------------

Every counter counts up by one per event, or by the event's cycles for
``REL_TOTAL``, and wraps to zero after 2^48 - 1. ``REL_MAX`` holds the largest
release latency seen. Any write to a counter's low word clears all 48 bits and
its high-word copy. Writes to the high word are ignored. The following table
defines the events.

=============  ===================================================================================
Counter        Event
=============  ===================================================================================
REL_COUNT      A system-scope ``FENCE_REL`` or ``FENCE_ACQREL`` of any core is answered, with or
               without ``err``
REL_TOTAL      The same, adding the number of rising edges after the one that accepts the fence,
               up to and including the one that ends its response cycle
REL_MAX        The same, keeping the largest such count
HITS(s)        A load, store or atomic from a core is performed in slice ``s`` on a line that was
               present with the bytes it needs
MISSES(s)      A load, store or atomic from a core in slice ``s`` needs a memory read, waits for
               one, or allocates its line (a system-scope atomic always counts here)
WRITEBACKS(s)  A write burst of slice ``s`` receives its B response, with or without an error
ADVANCES(s)    The epoch of slice ``s`` advances
=============  ===================================================================================

A load or atomic needs the line full and fresh (Kaduna-L2 Specification,
section 5.1), and a store needs only the line to be present. Each core
request that reaches a slice counts once, as a hit or a miss, however often it
is retried inside the slice. A store with ``be`` zero counts as any store
does. Requests answered with ``err`` because their read or their far atomic
failed are counted, and the other requests that section 10 answers with
``err`` are not. A release latency above 2^32 - 1 cycles counts as 2^32 - 1.

A counter includes an event no later than 4 cycles after the response that
ends it, which is the core response for hits, misses and releases and the B
response for write-backs. An advance is included no later than 4 cycles after
it is made, which is before the answer of any acquire that it serves reaches
its core. A system acquire that finds no such fill since the slice's last
advance (section 5.6) is served without one and is not counted. An event
within 4 cycles of a clear may or may not be counted.

10 Errors
=========

The following table lists every error, what the requesting core sees and
which ``ERR_STATUS`` bit is set.

===================================  ===========================================  ===========
Cause                                Effect                                       ERR_STATUS
===================================  ===========================================  ===========
Request with scope 3                 Response with ``err``, no other effect       none
Fence with kind 0                    Response with ``err``, no other effect       none
Atomic with a reserved code, or a    Response with ``err``, no other effect       none
``be`` that is not one aligned
group of the size
Request that a slice cannot perform  Response with ``err``, no other effect       REQUEST
Read error (``RRESP`` not ``OKAY``   Every request waiting on the read gets       RRESP
on either beat)                      ``err`` and has no effect, and so may a
                                     request to the line accepted before the
                                     last of those responses. Nothing from the
                                     read is kept in the L1 or the L2
Write error (``BRESP`` not           The write counts as done and its bytes may   BRESP
``OKAY``)                            be missing from memory. The next
                                     acknowledgement that the slice gives to a
                                     system release of each core carries
                                     ``err``, whether or not the failed write
                                     held bytes of that core, so that release
                                     completes with ``err``. The release after
                                     it completes without ``err`` unless
                                     another write has failed
Far-atomic error                     The atomic's response has ``err``            FAR
APB access to an unmapped address    ``PSLVERR``                                  none
===================================  ===========================================  ===========

A slice does not know whose bytes a failed write carried, so it tells every
core, in its next release acknowledgement to that core. Several failures
before that acknowledgement give one ``err``. A release that covers bytes of
the failed write waits for its response and is always told. A write that
fails after a release of a core was accepted is reported to that release, to
the next release of the core, or to both, because the slice may have
acknowledged the first one before the failure. An error response does not
stop the block. Later requests are served normally, and a load of a line whose
read failed, accepted after the last response to that read, reads memory
again.

11 Concurrent Requests
======================

The following table gives the outcome wherever requests meet on one address
or resource. Where it says that the order is free, every order is legal and
each request still obeys section 6.

===============================================  ====================================================
Case                                             Outcome
===============================================  ====================================================
Two requests of one core to one line             Performed in acceptance order at every scope.
                                                 Their responses may come in either order
Requests of several cores to one line            The order is free. Each request is performed at
                                                 one instant in the home slice
A store reaches the home slice while a load of   The store waits behind the load. The load returns
its line waits for memory                        the line without the store, and the store is
                                                 performed and acknowledged after the fill
A store to a line that is absent from the L2     The line is allocated without a memory read and the
                                                 store is acknowledged. A later read of the line
                                                 keeps the stored bytes
A fill meets a write-back of the same line       Each dirty byte is written to memory once by the
(release, eviction or walk)                      write-back, and the fill keeps every byte written by
                                                 the cores. The AXI read and write may meet on the
                                                 port in any order (section 11.1)
A read of a line that has a write-back pending   No AXI read of the line is issued until the write
                                                 has its B response. A read whose request may use
                                                 the pending data is served from it without a read
Two write-backs of one line                      At most one AXI write of a line is outstanding. A
                                                 later write-back that finds the earlier one not yet
                                                 issued is merged into it, with the newer bytes
                                                 winning
A system atomic meets loads and stores to its    Requests that reach the home slice before it are
line                                             performed first. Later ones wait for the far
                                                 response and are then served from a new memory
                                                 read
A system atomic meets a write of its line        The far request waits until the write has its B
                                                 response
A system acquire meets a fill in flight          A fill whose read was issued before the epoch
                                                 advance serves only the requests that were waiting
                                                 for it before the advance. Requests that arrive
                                                 after the advance are served from a new read
A system release meets stores of other cores     Writes known to be performed before the release was
                                                 accepted are covered. Later ones may or may not be
System releases of several cores                 Each release is answered after a slice write-back
                                                 pass that started after it arrived. Several
                                                 releases may share one pass
A system acquire meets a system release          The order is free
A command meets core traffic                     See section 9.4
A queue or table of a slice is full              The request waits inside the block. Only latency
                                                 changes, and per-core order is kept
Reset in mid-traffic                             See section 3.3
===============================================  ====================================================

11.1 Reads and Writes of One Line on the Port
---------------------------------------------

A slice may issue an AXI read of a line while a write of that line waits for
its B response, and it may issue the write while a read of the line is still
being answered. This happens only for a read that the slice issued before the
write-back of the line was buffered, for example a read still held on AR when a
release drains the line. The line then holds every byte that the write
carries, and the fill merges the read data under a mask that covers those
bytes (Kaduna-L2 Specification, section 5.5). A read that the slice issues
after the write-back was buffered waits for the B response, as the table
above states.

Memory may therefore answer such a read with the old or the new value of each
byte that the write carries, in any mix and for either beat, and the block
must give the same results whichever it returns. Bytes that the write does
not carry must be read as usual. A write of a line is never issued while
another write of that line waits for its B response, whatever the reads of
the line.

12 Performance
==============

The following table gives the targets that the block must meet in the full
build. The memory used for them answers 80 cycles after the address handshake
with the first read beat, and 80 cycles after the last write beat with the B
response.

=====================================  ==================================================  ==============================
Case                                   Stimulus                                            Target
=====================================  ==================================================  ==============================
L2-resident stream                     Eight cores issue uniformly hashed 64-byte loads    At least 3.6 lines per cycle
                                       that hit in the L2, over 20,000 cycles              returned by the slices
Stream from memory                     Streaming misses, AXI ready always high             At least 90% of R beat cycles
                                                                                           busy on every port
System release after sparse writes     256 partially written lines, 64 per slice, then     Release answered within 400
                                       one system release                                  cycles of its acceptance
=====================================  ==================================================  ==============================

13 Crossbar Messages
====================

The crossbar messages are internal and are given here for reference. A load
becomes ``XOP_READ``, a store ``XOP_WRITE`` and an atomic ``XOP_ATOMIC``. A
system release or acquire sends one ``XOP_SYS_REL`` or ``XOP_SYS_ACQ`` to every
slice, and device and workgroup fences send nothing. A slice does not promise
to answer the requests it accepts in the order in which it performs them, so
the responses of one slice may be reordered. The order of their effects is the
perform order of section 6.1. The following table lists the fields of
``kd_xreq_t``.

=============  ====  ==============================================================
Field          Bits  Description
=============  ====  ==============================================================
``op``         3     ``XOP_READ`` (0), ``XOP_WRITE`` (1), ``XOP_ATOMIC`` (2),
                     ``XOP_SYS_REL`` (3), ``XOP_SYS_ACQ`` (4)
``scope``      2     Request scope
``amo``        4     Atomic operation code
``size``       1     Atomic word size
``src``        3     Source core
``tag``        24    Source tag, returned unchanged
``addr``       34    Line address, or the slice number for a system fence
``be``         64    Byte enable
``data``       512   Store data or atomic operand
``compare``    64    ``AMO_CAS`` compare value
=============  ====  ==============================================================

The following table lists the fields of ``kd_xrsp_t``.

=============  ====  ==============================================================
Field          Bits  Description
=============  ====  ==============================================================
``kind``       2     ``XRSP_DATA`` (0) for reads and atomics, ``XRSP_ACK`` (1) for
                     writes, ``XRSP_FENCE`` (2) for system fences
``dst``        3     Destination core
``src``        2     Answering slice
``tag``        24    Source tag of the request
``err``        1     Error
``data``       512   Line for a read, old value at the word's lanes for an atomic
=============  ====  ==============================================================
