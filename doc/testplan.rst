===================
Kaduna-L2 Test Plan
===================

1 Verification
==============

Kaduna-L2 is verified by self-checking Verilator testbenches at three levels:
the primitives and single units, the L2 slice, and the whole hierarchy with
eight cores, four slices, AXI4 memory models, a far-atomic end and an APB
master. Every testbench checks its responses against a reference model and
ends with ``TEST PASSED`` only when every check held. Each testbench is built
at full size and, where the unit has parameters, in the ``KD_CFG_FORMAL`` and
``KD_CFG_REDUCED`` configurations, whose small queues and tables fill within a
few hundred cycles.

1.1 Testbenches
---------------

The following table lists the testbenches and the design they hold.

=======================  ===============================  ================================================
Testbench                Design under test                Builds
=======================  ===============================  ================================================
``tb_kd_fifo`` and the   ``kd_fifo``, ``kd_rr_arb``,      One per parameter value
other primitive benches  ``kd_credit``, ``kd_prio_enc``,
                         ``kd_rst_sync``
``tb_kd_ram``            ``kd_ram_sp``, ``kd_ram_1r1w``   Behavioral and ASAP7 tiled
``tb_kd_addr_map``       Address map functions            Full, formal, reduced
``tb_kd_axi``            ``kd_axi``                       Full, formal
``tb_kd_evict``          ``kd_evict``                     Full, formal
``tb_l1d``               ``kd_scope``, ``kd_l1d``         Full, formal
``kd_xbar_tb``           ``kd_xbar``                      Full, formal, reduced
``tb_kd_csr``            ``kd_csr``                       Full, formal
``tb_l2slice_bringup``   ``kd_l2slice``                   Full, formal
``tb_l2slice``           ``kd_l2slice``                   Full, formal
``tb_kd_top``            ``kd_top``                       Full, formal, reduced
=======================  ===============================  ================================================

The L1 and the slice keep no unit build of the reduced configuration. Their
sizes there equal those of the full build or lie between the formal and the
full ones, and the reduced top-level build runs both units, with one core and
one slice, against its reference model and the bound slice checkers.

The tests and their arguments are listed in the test lists under ``dv``, and
``make test`` runs every one of them on fixed seeds. A ``seeds`` line of a
list stands for one test per generated seed of the random test of every
operation, named by its prefix and the seed number, with the plusargs that
``make sweep`` gives the same seed. A fault that one seed in twenty meets is
caught with a probability of 95 % by the sixty seeds of the formal or the
reduced build, and of 64 % by the twenty of the full build, whose runs cost
about five times as much.

1.2 Coverage
------------

Every test build carries Verilator line, branch and user coverage of the
design, and toggle coverage is off. The testbench files are left out, so only
the design under ``rtl`` and the cover points are counted. The builds
``top_full``, ``top_formal`` and ``l2slice_formal`` are marked
``coverage=no`` and carry no counters, because their tests hit no line,
branch or cover point that the other builds miss. Each test writes
its own coverage database, and ``make coverage`` merges them with
``verilator_coverage`` and reports the lines and branches of each design file
and of the whole design, and every cover point as hit or missed. The
following table gives the targets.

==========================  ========================  ==================
Measure                     Target                    Make target
==========================  ========================  ==================
Lines of ``rtl``            At least 90 %             ``make coverage``
Branches of ``rtl``         At least 90 %             ``make coverage``
Cover points of this plan   Every point hit           ``make coverage``
==========================  ========================  ==================

A line counts when a statement on it ran in any instance of its module in any
test. The branches are both arms of every ``if`` and ``?:`` and every item of
every ``case``. A line or branch that no test can reach is excluded on one
line of ``dv/coverage_exclusions.txt`` with its reason, and an exclusion that
matches nothing fails the report. A shortfall that is a known issue is listed
with its reason in ``dv/coverage_known.txt``. ``make coverage`` fails on any
other shortfall, on a test of the lists that left no database or an older one
than its build, on a design file that no build holds, on a line of a database
that it cannot parse, and on a cover point that this plan names and no build
holds or that a build holds and this plan does not name.

Cover points are ``cover property`` statements in bind modules under
``dv/cover``, one file per design module, bound into that module by name so
that they see its internal signals. A cover point is named here by its cover
module and its label, and a name ending in ``*`` stands for every point of a
family (for example ``join_depth_*`` for every target depth).

2 Core Port and L1
==================

The following table lists the features of the core group (Kaduna-L2
Interface Specification, section 5) with their tests and cover points.

==========================================================================  =========================================  ==========================================
Feature                                                                     Tests                                      Cover points
==========================================================================  =========================================  ==========================================
Workgroup loads served by the L1, joins to an open L1 miss                  ``l1d_directed``, ``l1d_random_*``,        ``kd_l1d_cover.join_open``
                                                                            ``top_mix``
L1 miss list full, load joins refused                                       ``l1d_random_*``, ``top_conflict``         ``kd_l1d_cover.join_list_full``
Non-allocating read when the MSHRs are full                                 ``l1d_formal_random``, ``top_mix_bp``      ``kd_l1d_cover.read_without_mshr``
Fill returning after an acquire at the L1                                   ``top_fill_after_acquire``,                ``kd_l1d_cover.fill_after_acquire``
                                                                            ``l1d_random_*``
Flash clear with misses outstanding                                         ``l1d_random_*``, ``top_mix``              ``kd_l1d_cover.clear_with_misses``
Read error reaching the L1                                                  ``top_read_errors``                        ``kd_l1d_cover.fill_error``
Device and system loads, stores and atomics sent through, fences sequenced  ``l1d_directed``, ``top_message``,         Checked by the reference model
                                                                            ``top_litmus_*``
Reset with L1 misses outstanding                                            ``l1d_reset``, ``top_reset``               ``kd_l1d_cover.reset_with_misses``
L1 response buffer full, crossbar credit held                               ``l1d_formal_random``, ``top_mix``         ``kd_l1_rspbuf_cover.buffer_full``
Response payload passed straight to the core                                ``l1d_directed``, ``top_uc1``              ``kd_l1_rspbuf_cover.payload_bypass``
Target drain of a fill held by a hit response                               ``l1d_formal_random``, ``top_mix``         ``kd_l1_rspbuf_cover.drain_held_by_hit``
Fill answering a full L1 target list                                        ``l1d_formal_random``, ``top_conflict``    ``kd_l1_rspbuf_cover.full_target_list``
Fence acknowledgement with err                                              ``top_release_bresp``,                     ``kd_l1_rspbuf_cover.fence_ack_error``
                                                                            ``top_release_error_rule``
==========================================================================  =========================================  ==========================================

3 Crossbar
==========

The following table lists the crossbar cases.

============================================  =========================================  ==========================================
Case                                          Tests                                      Cover points
============================================  =========================================  ==========================================
Input buffer full, credit held                ``xbar_random_*``, ``xbar_throughput``     ``kd_xbar_inbuf_cover.buffer_full``
Heads of one input bound for several outputs  ``xbar_random_*``                          ``kd_xbar_inbuf_cover.heads_to_several_outputs``
Reset with requests buffered                  ``xbar_reset_*``, ``top_reset``            ``kd_xbar_inbuf_cover.reset_with_requests``
============================================  =========================================  ==========================================

4 L2 Slice
==========

4.1 Misses and Target Lists
---------------------------

Each MSHR keeps an ordered list of up to ``L2_TARGETS`` targets (8 in the full
build, 4 in ``KD_CFG_FORMAL``). The following table lists the cases.

====================================================  =========================================  ==========================================
Case                                                  Tests                                      Cover points
====================================================  =========================================  ==========================================
A join to each target depth                           ``l2s_secondary_lists``,                   ``kd_mshr_cover.join_depth_*``
                                                      ``l2s_formal_targets_full``
Every MSHR busy                                       ``l2s_formal_mshrs_full``,                 ``kd_mshr_cover.all_busy``
                                                      ``l2slice_mshr_full``
A join after the epoch advanced under an issued read  ``top_store_join_refetch``,                ``kd_mshr_cover.join_after_advance``
                                                      ``top_refetch_after_join``
Store to an absent line allocated without a read      ``l2s_store_no_fetch``                     Checked by the reference model
Reset with misses outstanding                         ``l2s_reset_mid_traffic``,                 ``kd_mshr_cover.reset_with_misses``
                                                      ``top_reset``
Re-issued store and queued responses held for 24      ``l2slice_target_stall``,                  Checked by the slice bench
cycles behind a stopped response port                 ``l2slice_target_stall_full``
A fill whose list is read from the target store,      ``l2s_formal_targets_full``,               ``kd_mshr_list_cover.fill_count_read``,
with every slot a leading load                        ``l2s_formal_random``                      ``kd_mshr_list_cover.fill_count_all_targets``
A fill count that waits behind a re-issue or far      ``l2s_atomic_random``,                     ``kd_mshr_list_cover.fill_count_behind_reader``,
read, and a far answer that waits behind a re-issue   ``l2s_formal_atomic_lists``                ``kd_mshr_list_cover.far_answer_read``,
                                                                                                 ``kd_mshr_list_cover.far_answer_behind_reader``
A join in the cycle that the list of a fill is read   ``l2s_fill_store_sweep``,                  ``kd_mshr_list_cover.fill_count_join_clash``
                                                      ``l2s_atomic_random``
A fill held in the count register by a full offer     ``l2s_evictions``,                         ``kd_mshr_list_cover.fill_count_held``
queue or a lost read                                  ``l2s_atomic_random``
====================================================  =========================================  ==========================================

4.2 Write-Back Buffer
---------------------

The following table lists the cases of the write-back and write-combining
buffer.

==================================================  =========================================  ==========================================
Case                                                Tests                                      Cover points
==================================================  =========================================  ==========================================
A write-back combined into an entry not yet issued  ``l2s_write_combining``,                   ``kd_evict_cover.combine``
                                                    ``evict_hot_lines``
A second write-back of a line behind an issued one  ``evict_hot_lines``, ``l2s_evictions``     ``kd_evict_cover.second_writeback``
Every entry busy                                    ``evict_busy``, ``l2s_formal_wb_full``     ``kd_evict_cover.all_busy``
A forward from a write-back entry to a read         ``l2s_writeback_hold``,                    ``kd_evict_cover.forward``,
                                                    ``evict_fwd_older``                        ``kd_mshr_cover.forward_to_read``,
                                                                                               ``kd_mshr_cover.forward_taken``
A forward refused, the read issued later            ``evict_fwd_older``,                       ``kd_evict_cover.forward_refused``,
                                                    ``l2slice_forward_behind_evict``           ``kd_mshr_cover.forward_refused``
An epoch advance with entries held                  ``evict_epochs``,                          ``kd_evict_cover.advance_while_busy``
                                                    ``top_sys_acquire_wb_forward``
A write of one beat                                 ``l2s_evictions``                          ``kd_axi_cover.write_one_beat``
Reset with entries held                             ``l2s_reset_mid_traffic``,                 ``kd_evict_cover.reset_with_entries``
                                                    ``top_reset_drain``
==================================================  =========================================  ==========================================

4.3 Journal, Releases and Walks
-------------------------------

The following table lists the release and walk cases (Kaduna-L2 Interface
Specification, sections 6.4, 9.4 and 11).

===========================================  =========================================  ==========================================
Case                                         Tests                                      Cover points
===========================================  =========================================  ==========================================
A release served by a journal drain          ``l2slice_release_drain``,                 ``kd_journal_cover.release_drain``
                                             ``top_uc3_sparse_release``
A release that finds the journal overflowed  ``l2slice_release_overflow``,              ``kd_journal_cover.release_overflowed``,
                                             ``top_uc6_overflow_low``                   ``kd_journal_cover.journal_overflow``
Releases of several cores sharing a pass     ``top_uc3_sparse_release``,                ``kd_journal_cover.releases_share_pass``
                                             ``top_release_counters``
A release arriving during a walk             ``top_flush_traffic``,                     ``kd_journal_cover.release_during_walk``
                                             ``l2slice_release_random``
Walks and drains of several releases under   ``formal_walk_drain_traffic``              ``kd_journal_cover.release_during_walk``,
store traffic, with late write responses                                                ``kd_journal_cover.journal_overflow``
A watermark drain                            ``l2slice_release_watermark``,             ``kd_journal_cover.watermark_drain``
                                             ``top_watermark_drain``
A watermark drain beside a release           ``top_watermark_drain``,                   ``kd_journal_cover.watermark_beside_release``
                                             ``l2slice_overflow_formal``
Flush and invalidate walks                   ``l2slice_flush``, ``l2slice_inval``,      ``kd_journal_cover.flush_walk``,
                                             ``top_inval_traffic``                      ``kd_journal_cover.inval_walk``
A flush waiting beside a release             ``l2slice_release_random``,                ``kd_journal_cover.flush_beside_release``
                                             ``top_flush_traffic``
A flush after a device atomic read a store   ``ref_model_atomics``,                     Checked by the reference model
not yet performed                            ``formal_allops_sweep1_flush``
Commands from the register block             ``csr_command``, ``top_apb``               ``kd_csr_cover.flush_command``,
                                                                                        ``kd_csr_cover.inval_command``,
                                                                                        ``kd_csr_cover.command_while_busy``
Reset in a release pass and in a walk        ``top_reset_drain``,                       ``kd_journal_cover.reset_in_pass``,
                                             ``top_reset_walk``                         ``kd_journal_cover.reset_in_walk``,
                                                                                        ``kd_csr_cover.reset_in_command``
===========================================  =========================================  ==========================================

4.4 Epoch, Scrubber and Acquires
--------------------------------

A system acquire that finds a fill stamp since the last advance advances the
epoch at once when the wrap guard is open and no victim is in flight, and it
is parked otherwise until a delayed advance answers it. An acquire without a
stamp only clears the current bits. The following table lists the acquire
cases (Kaduna-L2 Interface Specification, sections 5.6 and 11).

===============================================  =========================================  ==========================================
Case                                             Tests                                      Cover points
===============================================  =========================================  ==========================================
An advance at an acquire after a fill stamp      ``l2slice_acquire``,                       ``kd_epoch_cover.advance_at_acquire``
                                                 ``top_uc4_host_rewrite``
An acquire with no stamp since the last advance  ``l2slice_acquire_no_advance``,            ``kd_epoch_cover.acquire_without_stamp``
                                                 ``l2slice_noadvance_fill_sweep``
An acquire parked, and one behind it             ``l2slice_acquire_park``,                  ``kd_epoch_cover.acquire_parked``,
                                                 ``l2slice_parked_acquire_stream``          ``kd_epoch_cover.acquire_behind_parked``
A delayed advance that answers parked acquires   ``l2slice_acquire_park``,                  ``kd_epoch_cover.delayed_advance``
                                                 ``l2slice_delayed_advance_victim``
A parked acquire held by the wrap guard          ``l2slice_wrap``, ``top_epoch_wrap_lag``   ``kd_epoch_cover.held_by_wrap_guard``,
                                                                                            ``kd_epoch_cover.urgent_scrub``
A parked acquire held by a victim in flight      ``l2slice_delayed_advance_victim``,        ``kd_epoch_cover.held_by_victim``
                                                 ``top_sys_acquire_wb_forward``
An acquire whose slice number is the line of     ``l2slice_acquire_over_mshr``,             Counted in the test, which fails below
an open MSHR                                     ``l2slice_acquire_over_mshr_formal``       one such acquire per round
A scrub op on a locked way                       ``l2slice_scrub``,                         ``kd_l2tag_cover.scrub_on_locked_way``
                                                 ``l2slice_random_acquire_formal``
A scrub op held by a busy set                    ``l2slice_scrub``                          ``kd_l2tag_cover.scrub_held_by_set``
A fill returning after an acquire at the slice   ``top_fill_after_acquire``,                ``kd_mshr_cover.fill_after_acquire``,
                                                 ``l2slice_acquire_fill_sweep``             ``kd_mshr_cover.acquire_beside_fill``
Fill, forward and MSHR read around a clear       ``l2slice_clear_window_sweep_formal``      Counted by distance in the test, which
                                                                                            fails on any distance not reached. The
                                                                                            sweep is run at two leads of the loads
                                                                                            on the released fill
Reset in a scrub pass or with acquires parked    ``top_reset_mid_scrub``,                   ``kd_epoch_cover.reset_in_scrub``,
                                                 ``top_reset_mid_acquire``                  ``kd_epoch_cover.reset_with_parked``
===============================================  =========================================  ==========================================

Two top-level tests park acquires on the wrap guard while other cores keep
the slices busy. ``top_acq_parked_stream`` serves its stamping reads in 16
cycles (``+stamp_latency``), so that four cores advance the epoch faster than
a pressed scrub pass ends. ``top_acq_guard_victims`` makes 15 stamped
advances from reset, waits for the first pass, which began at epoch 1, to end
in every slice, and makes one more. The epoch is then 0 and the floor 1, so
the guard stays closed until the second pass ends, which takes longer than
loading and storing its 128 lines. Each test counts its parked acquires and
fails below the number it wants.

4.5 Atomics
-----------

Workgroup- and device-scope atomics are performed in the slice ALU, and
system-scope atomics at memory through the far-atomic channel (Kaduna-L2
Interface Specification, sections 5.5 and 8). The following table gives the
cover point of each operation at each word size and place.

============  ====  ==================================  ==================================
Operation     Code  In the slice, 32 and 64 bits        At memory, 32 and 64 bits
============  ====  ==================================  ==================================
``AMO_ADD``   0     ``kd_l2data_cover.near_add_32``,    ``kd_far_cover.far_add_32``,
                    ``kd_l2data_cover.near_add_64``     ``kd_far_cover.far_add_64``
``AMO_AND``   1     ``kd_l2data_cover.near_and_32``,    ``kd_far_cover.far_and_32``,
                    ``kd_l2data_cover.near_and_64``     ``kd_far_cover.far_and_64``
``AMO_OR``    2     ``kd_l2data_cover.near_or_32``,     ``kd_far_cover.far_or_32``,
                    ``kd_l2data_cover.near_or_64``      ``kd_far_cover.far_or_64``
``AMO_XOR``   3     ``kd_l2data_cover.near_xor_32``,    ``kd_far_cover.far_xor_32``,
                    ``kd_l2data_cover.near_xor_64``     ``kd_far_cover.far_xor_64``
``AMO_SMIN``  4     ``kd_l2data_cover.near_smin_32``,   ``kd_far_cover.far_smin_32``,
                    ``kd_l2data_cover.near_smin_64``    ``kd_far_cover.far_smin_64``
``AMO_SMAX``  5     ``kd_l2data_cover.near_smax_32``,   ``kd_far_cover.far_smax_32``,
                    ``kd_l2data_cover.near_smax_64``    ``kd_far_cover.far_smax_64``
``AMO_UMIN``  6     ``kd_l2data_cover.near_umin_32``,   ``kd_far_cover.far_umin_32``,
                    ``kd_l2data_cover.near_umin_64``    ``kd_far_cover.far_umin_64``
``AMO_UMAX``  7     ``kd_l2data_cover.near_umax_32``,   ``kd_far_cover.far_umax_32``,
                    ``kd_l2data_cover.near_umax_64``    ``kd_far_cover.far_umax_64``
``AMO_XCHG``  8     ``kd_l2data_cover.near_xchg_32``,   ``kd_far_cover.far_xchg_32``,
                    ``kd_l2data_cover.near_xchg_64``    ``kd_far_cover.far_xchg_64``
``AMO_CAS``   9     ``kd_l2data_cover.near_cas_32``,    ``kd_far_cover.far_cas_32``,
                    ``kd_l2data_cover.near_cas_64``     ``kd_far_cover.far_cas_64``
============  ====  ==================================  ==================================

The operations are exercised by ``top_atomic_ops``, ``l2s_atomic_random``,
``l2slice_atomic`` and ``top_mix_atomic``. The following table lists the
other atomic cases.

========================================================  =========================================  ==========================================
Case                                                      Tests                                      Cover points
========================================================  =========================================  ==========================================
A far atomic allocating an MSHR                           ``l2s_atomic_random``,                     ``kd_mshr_cover.far_alloc``
                                                          ``top_sys_atomic_counter``
A far atomic while a write-back of its line is in flight  ``l2s_far_writeback``,                     ``kd_mshr_cover.far_behind_writeback``
                                                          ``top_far_atomic_after_writeback``
A far result passing the slice ALU                        ``l2s_atomic_random``                      ``kd_l2data_cover.far_result``
Far request and response held                             ``l2s_far_writeback``,                     ``kd_far_cover.request_held``,
                                                          ``top_mix_atomic_bp``                      ``kd_far_cover.response_held``
Reset with a far request in flight                        ``top_atomic_reset``,                      ``kd_far_cover.reset_with_request``
                                                          ``l2s_formal_atomic_reset``
========================================================  =========================================  ==========================================

4.6 Response Room and Fills Beside Hits
---------------------------------------

A fill answers the leading loads of its list one per cycle, and a release or
acquire answer must find a slot at the slice output while hits stream through
it. These cases run at the top level with seven cores streaming device loads
that hit in one slice and the memory latency at 80 cycles. The following table
lists the cases.

==================================================  =========================================  ==========================================
Case                                                Tests                                      Cover points
==================================================  =========================================  ==========================================
A load of a line issued at each cycle from 24       ``top_flow_late_join`` (formal build),     ``kd_mshr_cover.join_depth_4``,
before to 24 after the first R beat of a fill       ``top_flow_late_join_full``                ``kd_mshr_cover.join_depth_8``, and the
whose list is one short of full or full                                                        loads taken on each side of the first R
                                                                                               beat and those served behind the fill
                                                                                               as re-issued targets, counted in the test
A system release after sparse system stores, then   ``top_flow_answer_slot``                   ``kd_epoch_cover.acquire_parked``,
stamped system acquires of the same core until                                                 ``kd_epoch_cover.held_by_wrap_guard``,
one is parked at the streamed slice                                                            ``kd_epoch_cover.urgent_scrub``,
                                                                                               ``kd_epoch_cover.delayed_advance``, and
                                                                                               the parks and answers of core 0 at the
                                                                                               streamed slice, counted in the test
A full list of leading loads and a device fence     ``top_flow_fill_reserve``                  ``kd_l2tag_cover.fill_short_of_credits``,
of one core while half of the streamed loads are                                               ``kd_l2tag_cover.core_behind_reserved_fill``,
served by the L1 of their core                                                                 also counted in the test
A full list of leading loads filled while the       ``l2slice_fill_reserve``,                  ``kd_l2tag_cover.fill_short_of_credits``,
slice response port is held, with hits of other     ``l2slice_fill_reserve_formal``            ``kd_l2tag_cover.core_behind_reserved_fill``,
lines queued behind the fill                                                                   also counted in the test
==================================================  =========================================  ==========================================

The following table gives the checks of each test and the design fault that
each is meant to catch.

===============================  ==========================================  ==========================================
Test                             Checks                                      Fails when
===============================  ==========================================  ==========================================
``top_flow_late_join``           Exactly one answer per load with the        A fill answers the loads that joined
                                 memory value, one read of the line, and     after its count, or a late load is lost
                                 the slice assertions on the ingress and     or answered twice
                                 response queue
``top_flow_answer_slot``         Release within 400 cycles, parked acquire   An answer waits for a free queue write,
                                 within the acquire bound, each answer       the queue side always wins the output
                                 taken at the output register within one     register, or the pressed scrub pass or
                                 cycle plus the cycles the crossbar held     the parked acquire starves the hits
                                 it, hits at 0.4 of their free rate and no
                                 gap above 64 cycles while parked
``top_flow_fill_reserve``        Every load answered with the memory value   A fill short of credits is passed by
                                 and the fence answered within 400 cycles,   single-credit hits without end, or
                                 one read of the line, hits at one per two   credits are overdrawn
                                 cycles
``l2slice_fill_reserve``         Every load answered once with its value,    A core hit takes a credit that the
                                 the fill offered short of credits with a    waiting fill needs, or credits are
                                 core hit held behind it, the fill issued    overdrawn
                                 by the pop that makes up its credits, and
                                 the credit count within the queue depth
===============================  ==========================================  ==========================================

The bound of a fill with a full list is the memory latency plus ``CORES`` x
``L2_TARGETS`` cycles of ingress share plus 256 cycles of pipeline, crossbar
and fence margin (400 cycles in the full build). The stamping reads of
``top_flow_answer_slot`` are served in 8 cycles, so the acquires of one core
advance the epoch faster than a pressed pass of the streamed slice ends and
the wrap guard closes. The core port has no ready, so the testbench cannot
hold responses back. The L1 hits of ``top_flow_fill_reserve`` share each core
port with the slice responses instead, which delays the response credits that
the L1s return. Before each list the streaming cores send only slice loads for
100 cycles and then only L1 hits for 150 cycles (``+feed``, ``+hold``), and
their loads also go to 512 resident lines of each other slice (``+spread``), so
that the other slices compete for each core's crossbar output. At least 8
credits stay free in the listed test, and at least 9 stayed free in every
variant tried with a credit loop one cycle shorter, so
``top_flow_fill_reserve`` fails on its reach count and is listed as a known
failure.

``l2slice_fill_reserve`` reaches the case in the slice bring-up bench instead.
The response port is held while hits bring the free credits below
``L2_TARGETS`` / 2, and a read held back lets every load of the line join its
entry first. Once the fill is offered, hits of other lines are streamed and
the port is opened for one cycle in every eight (``+step``). A credit comes
back with each response popped, so with c credits left at the first step the
fill must issue after at most ``L2_TARGETS`` - c pops and within
(``L2_TARGETS`` - c) x 8 cycles of that step. With the reservation removed the
hits take every returned credit and the fill waits for the end of the stream.

4.7 Same-Set Follow, Maintenance Wait and Release Bound
-------------------------------------------------------

An op may enter P0 while the older op of its set is in P4, or in P2 as the
younger op of a follow pair, a way op of a drain or walk reserves the
write-back credits, a maintenance op that has waited ``MAINT_WAIT`` cycles
becomes urgent, and a system release has no set at P0 (Kaduna-L2 Specification, sections 5.2.3, 5.2.4 and 5.7.1). The slice
cases run in the bring-up bench of the formal build, which watches the op
source ports of ``kd_l2tag`` (section 9.4) and logs the cycle in which each op
is first offered and the cycle in which it is taken into P1. The following
table lists the cases.

=====================================================  ==========================================  ==========================================
Case                                                   Tests                                       Reached when
=====================================================  ==========================================  ==========================================
One core journals two lines and releases while the     ``l2slice_wb_credit_starve_formal``         In every round the release is open while
other streams partial stores that evict dirty lines                                                no write-back credit is held, a core op
of the other two banks                                                                             takes a credit at P3, and at least two
                                                                                                   drain ops pass P0
A walk of an overflowed journal whose scan of set 3    ``l2slice_urgent_walk_formal``              A maintenance op waits ``MAINT_WAIT``
waits behind the fills and re-issued stores of two                                                 cycles or more with a fill of more than
full target lists, with a fill of ``L2_TARGETS``                                                   one load of another set and a writer of
loads of set 1 and a partial store to bank 3 offered                                               its bank offered behind it
behind it
A system release sent 0 to 23 cycles after the reads   ``l2slice_release_behind_fills_formal``     In at least half the rounds the release
of two set 0 misses are let go, each miss holding one                                              waits between the ingress and P0 while a
load and ``L2_TARGETS`` - 1 stores                                                                 set 0 fill or target is offered or in
                                                                                                   P1 to P3, and in at least one cycle the
                                                                                                   release is offered at P0 with an op of
                                                                                                   set 0 in P1 to P3 and no rule to refuse
                                                                                                   it
A load, store, atomic or fill of the same line or      ``l2slice_follow_sweep_formal``             Every pair of kinds, line and distance
another line of the set, offered 1 to 5 cycles after                                               from 1 to 5 is counted at least once
an older op of the set is taken, behind a load miss,                                               (see below)
a store miss without fetch, a store hit, a dirty
victim eviction, a fill, a re-issued target, a drain
or walk op and a scrub op. Behind a dirty victim
eviction, a load, store or atomic of the victim line
is sent as well
A system release of core 0 after sparse stores to 4    ``top_release_under_stream``                At least ``WB_ENTRIES`` (32) write-backs
lines of set 9 of slice 0, while the seven other                                                   of the filled sets reach AXI while each
cores stream partial stores to new lines of sets 16                                                release is open
to 23 of slice 0, whose ways they first filled with
dirty lines
Eight cores stream device-scope load misses to         ``top_uc2_aligned``                         The eight lines of every step issued have
consecutive lines from bases that differ only in                                                   one home slice and one L2 set under the
bits whose slice and tag folds are zero                                                            testbench's address map
One core leaves a dirty line as the PLRU victim of a   ``reduced_follow_pairs``                    Every cover point of the table below is
set and sends a load miss of the set with a load of                                                hit
the victim right behind it, then streams device
loads, stores with an empty byte enable and partial
stores over 96 lines of four sets
=====================================================  ==========================================  ==========================================

The following table gives the checks of each test and the design fault that
each is meant to catch.

=========================================  ==========================================  ==========================================
Test                                       Checks                                      Fails when
=========================================  ==========================================  ==========================================
``l2slice_wb_credit_starve_formal``        Release within 17,134 cycles, the bench's   Core stores take every returned credit
                                           data and write checks, the slice release    and the way op is never offered
                                           checker (4,032 cycles), and no refusal of
                                           the release at P0 without a reason listed
                                           below
``l2slice_urgent_walk_formal``             Every maintenance op taken within 11        An urgent op waits behind another set's
                                           cycles of its first offer, no op of its     fill or a writer of its bank, or the
                                           set, writer of its bank or fill of more     release waits on the walk
                                           than one load taken while it is urgent,
                                           release within 17,134 cycles, and no
                                           refusal of the release at P0 without a
                                           reason listed below
``l2slice_release_behind_fills_formal``    Release within 17,134 cycles, the bench's   The release waits on set 0 behind the
                                           data checks, and the release taken at P0    internal ops, or the set-conflict check
                                           in every cycle in which it is offered and   holds it at all
                                           none of the reasons listed below applies
``l2slice_follow_sweep_formal``            The reference model, the write log and      A follower misses the P4 update of the
                                           the slice checkers, no two ops of one set   older op, a follower of the victim line
                                           taken less than 4 cycles apart unless 2     misses the write-back forward and reads
                                           apart as a follow pair, and a follower      stale memory, or P0 lets two ops of one
                                           taken 2 cycles behind the eviction of its   set closer than the rule allows
                                           line
``top_release_under_stream``               Each release within 912,388 cycles, and     Core stores take every returned credit
                                           answered within 913,388 cycles of its       and the drain's way op is never offered
                                           issue at the core, at least 32
                                           write-backs of the filled sets and one
                                           new evicting store while it is open, and
                                           the environment's release and data
                                           checks
``top_uc2_aligned``                        At least 90 % of cycles with an R beat on   Ops of one set are let into the tag
                                           every port over 10,000 cycles after 2,000   pipeline too far apart to keep the R
                                           of warm-up, every step in one slice and     channels busy
                                           set, and every load checked
``reduced_follow_pairs``                   Every load checked by the reference         A follower misses the P4 update of the
                                           model, then a release and a read of every   older op, or a follower of the victim
                                           line at both scopes                         line misses its write-back and reads
                                                                                       stale memory
=========================================  ==========================================  ==========================================

The release is a setless op that uses no bank, so P0 may refuse it only in a
cycle in which it takes an op of another source, no response credit is left,
a fill offered at P0 needs more credits than are left, the data hold of a
fill of k loads applies (k - 1 cycles), or an urgent way op is offered
(Kaduna-L2 Specification, sections 5.2.1, 5.2.2 and 5.2.4). Any other
refusal fails ``l2slice_release_behind_fills_formal``,
``l2slice_wb_credit_starve_formal`` and ``l2slice_urgent_walk_formal``.

The bounds are those of the formal and the full build, with write responses
80 cycles after the last W beat and every ready high. The held reads of the
urgent walk and the release behind fills are answered at once when they are
let go. ``top_release_under_stream`` measures from the release at the core
port, which adds the L1 and the crossbar to the slice's count. While fewer
stores than the journal limit (1,024 at reset) have reached slice 0, no append
can have been dropped and every pass is a drain, so those rounds are also held
to 95,714 cycles (the first row of the release bound with a drain of the full
journal in place of the walk, twice, and the answer). At least one round must
qualify.

``top_release_under_stream`` does not reach the credit starvation. The seven
streams are held at the core ports in most cycles, yet slice 0 writes back
only about one line every 4 to 5 cycles, below the rate at which 32 credits
return with 80-cycle responses. On the design before the reservation rule,
with 1 to 32 filled sets, 1 to 32 release lines and up to 6,000 cycles of
streaming before the first release, every release was answered in 196 to 355
cycles. The starvation is shown by ``l2slice_wb_credit_starve_formal`` only.

The bases of ``top_uc2_aligned`` are line 0x0_0010_0000 XORed, for each set
bit b of the core number, with line-address bits 20 + b, 21 + b, 29 + b and
30 + b. Each core offers a load in every cycle in which its ready is high,
memory answers 80 cycles after the AR handshake, and every ready is high.
Each core of ``top_uc2_aligned`` keeps at most 200 loads outstanding
(``+outstanding``).
``top_uc2`` streams workgroup-scope loads from line 0x1_0000_0000 with bases
0x1000_0040 lines apart, which the set fold spreads over the slices and sets.

The following table gives the figures measured on this release.

=========================================  =====================================================
Test                                       Measured
=========================================  =====================================================
``l2slice_wb_credit_starve_formal``        Release in 394 to 571 cycles
``l2slice_urgent_walk_formal``             Longest maintenance wait 10 cycles, 39 ops urgent,
                                           release in at most 141 cycles
``l2slice_release_behind_fills_formal``    Release in 113 to 117 cycles. The release was offered
                                           at P0 in 29 cycles, 24 of them with an op of set 0 in
                                           P1 to P3 and no rule to refuse it, and was taken in
                                           all 24
``l2slice_follow_sweep_formal``            Every bin reached, each victim-line bin 6 times, ops
                                           of one set at least 4 cycles apart except 2,506
                                           follow pairs 2 apart, 24 of them on the older op's
                                           victim line
``top_release_under_stream``               Release in 180 to 193 cycles, 54 to 55 write-backs of
                                           the filled sets during each, 4 of 6 rounds held to
                                           95,714 cycles
=========================================  =====================================================

The follow pairs and the fill yield are counted by cover points of
``kd_l2tag``, which watch its op source ports and the events of P3 and P4 in
the builds with coverage. A pair counts when two ops of one set are taken at
P0 two cycles apart, each a core load, a core store or a fill, their lines
differ, the older op carries no ``bank_write``, and both pass P4 (a core op
with its hit or miss count). A store is a writer of its bank unless its byte
enable is empty (Kaduna-L2 Specification, section 5.2), so only such stores
lead a pair. A yield counts when a fill is refused in the cycle in which a
core follower of another set is taken while no other source offers an op, no
op of the fill's set and no op without a set is in P1 to P3, and the same
fill is taken in the next cycle. The following table lists the cover points.

=====================================================  ==========================================  =============================================
Case                                                   Tests                                       Cover points
=====================================================  ==========================================  =============================================
A core load, core store or fill taken two cycles       ``reduced_follow_pairs``                    ``kd_l2tag_cover.follow_load_*``,
behind a core load, core store or fill of its set,                                                 ``kd_l2tag_cover.follow_store_*``,
each of the nine pairs of kinds                                                                    ``kd_l2tag_cover.follow_fill_*``
A follower whose older op allocated an MSHR            ``reduced_follow_pairs``                    ``kd_l2tag_cover.follow_behind_allocation``
A follower whose older op evicted a dirty victim       ``reduced_follow_pairs``                    ``kd_l2tag_cover.follow_behind_dirty_victim``
A follower of the line that its older op evicted       ``reduced_follow_pairs``                    ``kd_l2tag_cover.follow_on_victim_line``
A fill that yields one cycle to a core follower        ``reduced_follow_pairs``                    ``kd_l2tag_cover.fill_yield``
=====================================================  ==========================================  =============================================

The follow sweep classifies the older op from the events of its P3 and P4
cycles (a credit taken, a hit or a miss, an MSHR allocated) and takes its
line from the tag row for a way op. The victim line of an eviction is taken
from the eviction address that the op carries to the data stage. A distance
d means that the follower was first offered d cycles after the older op was
taken, so d = 4 offers it while the older op is in P4. The older misses find
clean victims, except in the dirty victim eviction, whose victim is the first
of two partial stores to the set and so the older way in the tree PLRU. The
read of a fill follower is let go from 6 cycles before the older op is made
to 31 after. A far completion is not made, because the bring-up bench has no far
end, a fill of the same line cannot follow any of these ops within five
cycles, and a scrub op has no line, so only the other-line pairs of a scrub
op are counted.

5 Errors
========

The following table lists every error of the Kaduna-L2 Interface
Specification, section 10, with its tests and cover points. ``RRESP`` and
``BRESP`` take the codes EXOKAY (1), SLVERR (2) and DECERR (3), and a read
error can come on either beat.

=========================================================  =========================================  ==========================================
Error                                                      Tests                                      Cover points
=========================================================  =========================================  ==========================================
Request with scope 3, fence with kind 0, malformed atomic  ``l1d_directed``,                          Checked by the reference model
                                                           ``top_atomic_malformed``
Read error on each beat with each code                     ``axi_errors``, ``l2s_rresp_errors``,      ``kd_axi_cover.read_beat0_*``,
                                                           ``top_read_errors``                        ``kd_axi_cover.read_beat1_*``,
                                                                                                      ``kd_mshr_cover.fill_error``
Store failed by a read error, then a load of its core      ``formal_failed_store_floor``,             Checked by the reference model
                                                           ``ref_model_atomics``
Failed store, then a load of its core at the slice         ``formal_store_read_error``                ``LoadSeesStore_A`` of the slice
                                                                                                      order checker
Store failed by a read error, then a system release        ``formal_release_refused_store``           ``ReleaseWrites_A`` of the dirty
                                                                                                      byte checker
First beat of a read failed, second beat held back         ``formal_error_log_held_beat``             Checked against the 8-cycle bound
                                                                                                      of the error log
Failed read ending after a clear, then a far-atomic error  ``formal_error_log_beat_after_clear``      Checked against the first error after
                                                                                                      the clear
Read checked before its line's write-back is placed        ``formal_read_behind_drain``               Written bytes returned old or new by
                                                                                                      the AXI memory, load checked
System atomic after two stores of one value                ``formal_far_atomic_twin_stores``          Checked by the reference model
Write error with each code                                 ``axi_errors``, ``l2s_bresp_errors``,      ``kd_axi_cover.write_*``,
                                                           ``top_release_bresp``                      ``kd_evict_cover.write_error``
A release completing with ``err`` after a write error      ``top_release_bresp``,                     ``kd_journal_cover.release_error``
                                                           ``l2slice_release_errors``
Far-atomic error                                           ``l2s_far_errors``, ``top_far_errors``     ``kd_mshr_cover.far_error``
Error log and interrupt                                    ``csr_errlog``, ``top_apb``                ``kd_csr_cover.interrupt``
=========================================================  =========================================  ==========================================

6 Resets
========

A reset in mid-traffic abandons every accepted request (Kaduna-L2 Interface
Specification, section 3.3). Each of the following cover points sees the
reset fall while its unit holds work, and the tests check that the first
requests after the reset see an empty hierarchy.

=============================  =========================================  ==========================================
Reset during                   Tests                                      Cover points
=============================  =========================================  ==========================================
L1 misses                      ``l1d_reset``, ``top_reset``               ``kd_l1d_cover.reset_with_misses``
Buffered crossbar requests     ``xbar_reset_*``                           ``kd_xbar_inbuf_cover.reset_with_requests``
Slice misses                   ``l2s_reset_mid_traffic``                  ``kd_mshr_cover.reset_with_misses``
AXI reads and writes           ``l2s_reset_mid_traffic``,                 ``kd_axi_cover.reset_with_reads``,
                               ``axi_random``                             ``kd_axi_cover.reset_with_writes``
Write-back entries             ``top_reset_drain``                        ``kd_evict_cover.reset_with_entries``
A release pass and a walk      ``top_reset_drain``, ``top_reset_walk``    ``kd_journal_cover.reset_in_pass``,
                                                                          ``kd_journal_cover.reset_in_walk``
A scrub pass                   ``top_reset_mid_scrub``                    ``kd_epoch_cover.reset_in_scrub``
A far request                  ``top_atomic_reset``                       ``kd_far_cover.reset_with_request``
A flush or invalidate command  ``csr_midreset``                           ``kd_csr_cover.reset_in_command``
=============================  =========================================  ==========================================

7 Concurrent Requests
=====================

The following table maps every case of the Kaduna-L2 Interface
Specification, section 11, to its tests and cover points.

==============================================  =========================================  ==========================================
Case                                            Tests                                      Cover points
==============================================  =========================================  ==========================================
Two requests of one core to one line            ``top_load_store_adjacent``,               ``kd_mshr_cover.join_depth_*``
                                                ``l2s_secondary_lists``
Requests of several cores to one line           ``top_conflict``, ``top_litmus_*``         ``kd_mshr_cover.join_depth_*``
A store behind a load waiting for memory        ``l2s_fill_store_sweep``,                  ``kd_mshr_cover.join_depth_*``
                                                ``top_fill_store_sweep``
A store to a line absent from the L2            ``l2s_store_no_fetch``                     Checked by the reference model
A fill meeting a write-back of its line         ``top_release_fill_store``,                ``kd_evict_cover.second_writeback``
                                                ``top_release_evict_race``
A read of a line with a write-back pending      ``l2s_writeback_hold``                     ``kd_evict_cover.forward``,
                                                                                           ``kd_evict_cover.forward_refused``
Two write-backs of one line                     ``l2s_write_combining``                    ``kd_evict_cover.combine``,
                                                                                           ``kd_evict_cover.second_writeback``
A system atomic meeting loads and stores        ``l2s_atomic_lists``,                      ``kd_mshr_cover.far_alloc``
                                                ``top_atomic_target_chain``
A system atomic meeting a write of its line
                                                ``l2s_far_writeback``                      ``kd_mshr_cover.far_behind_writeback``
A system acquire meeting a fill in flight       ``top_acquire_fill_targets``,              ``kd_mshr_cover.fill_after_acquire``,
                                                ``l2slice_acquire_fill_sweep``             ``kd_mshr_cover.join_after_advance``
A system release meeting stores of other cores  ``top_release_fill_store``,                ``kd_journal_cover.release_drain``
                                                ``l2slice_release_random``
System releases of several cores                ``top_uc3_sparse_release``                 ``kd_journal_cover.releases_share_pass``
A system acquire meeting a system release       ``top_uc4_host_rewrite``                   Not covered, no slice test sends both
A command meeting core traffic                  ``top_flush_traffic``,                     ``kd_journal_cover.release_during_walk``,
                                                ``top_inval_traffic``                      ``kd_journal_cover.flush_beside_release``
A queue or table of a slice full                ``l2s_formal_mshrs_full``,                 ``kd_mshr_cover.all_busy``,
                                                ``l2s_formal_wb_full``                     ``kd_evict_cover.all_busy``
Reset in mid-traffic                                                                       Section 6                                  Section 6
==============================================  =========================================  ==========================================

