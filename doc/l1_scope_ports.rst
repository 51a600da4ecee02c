=========================
L1 and Scope Unit Ports
=========================

1. Design
=========

Each core owns one kd_scope and one kd_l1d. The core request port enters
kd_scope, which sequences fences and counts the accesses of its core that are
still open. Loads, stores and atomics pass straight through kd_scope to kd_l1d
in the same cycle. kd_l1d drives the core response port and the crossbar
request port, and it receives crossbar responses into its response buffer.
System fence messages from kd_scope are placed on the crossbar request port by
kd_l1d, and their acknowledgements are handed back to kd_scope.

Both modules take the parameter ``CORE_ID`` (the core index), which is sent as
``src`` in every crossbar request.

2. Outer Ports
==============

The ports of the per-core group are split between the two modules as the
following table shows. Their types and meaning are those of the top-level
core, crossbar and register interfaces.

=====================  =========  ====================================
Port                   Module     Note
=====================  =========  ====================================
``clk_i``, ``rst_ni``  both
``enable_i``           kd_scope   Low holds ``core_req_ready_o`` low
``inval_all_i``        kd_scope   Pulse, held pending until served
``core_req_valid_i``   kd_scope
``core_req_ready_o``   kd_scope
``core_req_i``         kd_scope
``core_rsp_valid_o``   kd_l1d     Registered
``core_rsp_o``         kd_l1d     Registered
``xreq_valid_o``       kd_l1d
``xreq_ready_i``       kd_l1d
``xreq_o``             kd_l1d
``xrsp_valid_i``       kd_l1d
``xrsp_i``             kd_l1d
``xrsp_credit_o``      kd_l1d     Registered pulse
``rel_done_o``         kd_scope   Registered pulse
``rel_cycles_o``       kd_scope   32 bits, registered
=====================  =========  ====================================

3. Mutual Ports
===============

The two modules are joined by the signals in the following table. The
direction is given from kd_scope, and each signal has the same name on both
sides apart from the prefix and suffix shown in the last column.

=====================  =========  ==============  ===========================================
kd_scope signal        Direction  Type            kd_l1d port
=====================  =========  ==============  ===========================================
``l1_req_valid_o``     out        logic           ``req_valid_i``
``l1_req_ready_i``     in         logic           ``req_ready_o``
``l1_req_o``           out        kd_core_req_t   ``req_i``
``inval_valid_o``      out        logic           ``inval_valid_i``
``inval_ready_i``      in         logic           ``inval_ready_o``
``msg_valid_o``        out        logic           ``msg_valid_i``
``msg_ready_i``        in         logic           ``msg_ready_o``
``msg_o``              out        kd_xreq_t       ``msg_i``
``ack_valid_i``        in         logic           ``ack_valid_o``
``ack_err_i``          in         logic           ``ack_err_o``
``fence_rsp_valid_o``  out        logic           ``fence_rsp_valid_i``
``fence_rsp_ready_i``  in         logic           ``fence_rsp_ready_o``
``fence_rsp_id_o``     out        req_id_t        ``fence_rsp_id_i``
``fence_rsp_err_o``    out        logic           ``fence_rsp_err_i``
``rsp_valid_i``        in         logic           ``core_rsp_valid_o``
``rsp_kind_i``         in         kd_rsp_kind_e   ``core_rsp_o.kind``
``rsp_slice_i``        in         slice_id_t      ``rsp_slice_o``
=====================  =========  ==============  ===========================================

The meaning of each group is as follows.

================  ===============================================================
Group             Meaning
================  ===============================================================
``l1_req``        Load, store or atomic request. Fences never appear here.
``inval``         Request to flash-clear the valid bits and advance the acquire
                  epoch. It serves both an acquire fence and an invalidate-all
                  command, and one handshake satisfies both.
``msg``           One ``XOP_SYS_REL`` or ``XOP_SYS_ACQ`` message per slice, with
                  the slice number in the low line address bits.
``ack``           An ``XRSP_FENCE`` response has left the response buffer. It is
                  a one-cycle pulse with no ready.
``fence_rsp``     Fence completion, sent as ``RSP_FENCE`` on the core port.
``rsp``           Copy of the core response valid and kind, with the home slice
                  of the access, so that kd_scope can close its counters.
================  ===============================================================

4. Handshake Rules
==================

Every valid and ready pair follows the usual rule that valid and its payload
stay stable until ready is seen. ``l1_req_valid_o`` is a combinational
function of ``core_req_valid_i``, ``core_req_i`` and kd_scope state, and
``core_req_ready_o`` is combinational from ``l1_req_ready_i``. No ready depends
on its own valid.

kd_l1d lowers ``req_ready_o`` in the following cases:

- the crossbar request queue (4 entries) could overflow with the request in
  the lookup stage,
- ``inval_valid_i`` is high, until the flash clear has been done,
- a fill at the head of the response buffer needs a cycle with an empty lookup
  stage to install,
- a buffered response has lost the core response port to a hit and would lose
  it again.

``inval_ready_o`` is high only when the lookup stage is empty and no
outstanding MSHR holds the epoch value that the advance would reach. While it
waits, the core is held off, so an invalidate-all may stall the core until the
oldest stale fill has returned.

``msg_valid_i`` is only raised once every earlier access of the core has
completed, so the crossbar request queue is then empty and the message goes
out at once. The queue keeps priority if it is not.

5. Counting and Completion
==========================

kd_scope counts every accepted load and atomic as an open read, hits
included, and every accepted store and atomic as an open write of its home
slice. A count is closed by the matching response on the core port
(``RSP_LOAD`` and ``RSP_ATOMIC`` close a read, ``RSP_STORE`` and
``RSP_ATOMIC`` close a write of ``rsp_slice_i``). A request whose counter is
at ``SCOPE_CNT_MAX`` (63) is held off.

Requests with a reserved scope, and atomics with a misaligned byte enable or a
reserved operation, are answered by kd_l1d with ``err`` set and zero data.
They send nothing to the crossbar and change no L1 state. A fence with a
reserved kind or scope completes at once with ``err`` set.

The release latency on ``rel_cycles_o`` is the number of cycles from the
acceptance of a system ``FENCE_REL`` or ``FENCE_ACQREL`` to the cycle its
``RSP_FENCE`` is on the core port. ``rel_done_o`` pulses in that same cycle.
The count saturates at 2\ :sup:`32` - 1.

6. Source Tag
=============

The crossbar and the slices return the 24-bit source tag unchanged. Its
layout is private to kd_l1d and may change without notice to other units.
kd_scope sends fence messages with a zero tag, and kd_l1d recognizes their
acknowledgements by ``XRSP_FENCE`` alone.
