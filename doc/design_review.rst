=======================
Kaduna-L2 Design Review
=======================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the timing and throughput budgets. A second pass
later checked the scope, journal, epoch and atomic rules, and a third
checked the change to a pipeline that never stalls. Every fault that
could be shown with a failing case was fixed in the Kaduna-L2 Specification.

The following table lists the faults, the fix and the test or run that covers
each.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - After reset the tag register files hold arbitrary bits. The first load
       can hit on garbage, and a victim read as dirty writes random bytes to
       memory.
     - Data corruption
     - Each slice writes every tag row invalid before it returns its first
       ingress credit. The delay is specified.
     - ``top_reset``, ``l2s_reset_mid_traffic``, ``l2slice_first_access``
   * - 2
     - A system atomic that joined another entry's target list is executed by
       the slice ALU after the fill. A later write-back of the line overwrites
       a host increment.
     - Data corruption
     - A system atomic never executes in the slice. At the head of a list it
       runs the write-back, invalidate and far-atomic sequence before the
       targets behind it.
     - ``top_sys_atomic_host_counter``, ``top_sys_atomic_counter``,
       ``formal_sys_atomic_counter``
   * - 3
     - A dirty line evicted before a system acquire is forwarded from the
       write-back buffer to a system-scope miss after the acquire and installed
       fresh, which hides host data.
     - Data corruption
     - Write-back entries record full, S and a current bit that every epoch
       advance clears. An entry forwards only when it is fresh for the request.
     - ``evict_epochs`` (forward refused for a stale entry),
       ``top_sys_acquire_wb_forward``, ``formal_sys_acquire_wb_forward``,
       ``reduced_sys_acquire_wb_forward``
   * - 4
     - A slow fill allocated at epoch 0 returns after 16 system acquires and
       matches the wrapped epoch, so data from before the acquires is
       installed fresh.
     - Data corruption
     - A current bit per MSHR, set at read issue and cleared by every epoch
       advance, replaces the epoch compare.
     - ``top_epoch_wrap_slow_fill``, ``formal_epoch_wrap_slow_fill``,
       ``l2slice_acquire_fill_sweep``, ``make formal`` (``kd_epoch_fresh``,
       unbounded by 2-induction)
   * - 5
     - A fill with a read error passes the L1 epoch and closed checks and is
       installed, so later hits return garbage without the error bit.
     - Data corruption
     - Error fills are delivered to their targets and never installed.
     - ``top_rresp_error_reload``, ``formal_rresp_error_reload``,
       ``reduced_rresp_error_reload``, ``l1d_directed``
   * - 6
     - The merge mask is frozen at allocation. After a system atomic
       invalidates the line, or when a refetch follows applied target stores,
       the next read merges under a stale mask and loses an acknowledged
       store.
     - Data corruption
     - The merge mask is taken from the line's valid bytes each time the entry
       issues a read.
     - ``top_sys_atomic_then_load``, ``formal_sys_atomic_then_load``,
       ``top_store_join_refetch``, ``formal_store_join_refetch``,
       ``top_refetch_after_join``, ``formal_refetch_after_join``
   * - 7
     - A store held by the set-conflict check joins an MSHR in the cycle its
       list is served and freed. It is never applied or acknowledged, and the
       next release waits forever.
     - Hang, lost write
     - Joins and the close of a list are decided in the same stage (P4).
     - ``top_fill_store_sweep``, ``formal_fill_store_sweep``,
       ``reduced_fill_store_sweep``, ``l2s_fill_store_sweep``
   * - 8
     - With 8 ingress credits held until retirement, the credit loop of about
       10 cycles allows 0.8 requests per cycle per slice, 3.2 for the cluster
       against the 3.6 required.
     - Missed target
     - The ingress frees an entry after P3, the last replay point, and has 16
       entries.
     - ``top_uc1`` (3.83 lines per cycle against 3.6)
   * - 9
     - Two arbiters and the fan-out of a 64-way select of the 711-bit request
       payload do not fit 1,876 ps.
     - Timing
     - Grants are allocated and registered in one stage and the payload moves
       in the next, in both crossbars.
     - ``make synth SYN_DESIGN=kd_xbar``: grant stage +947 ps,
       payload stage +1,204 ps before placement
   * - 10
     - Applying add, add and compare-and-swap from one target list in a single
       fill op needs six or more ALU stages.
     - Timing
     - The fill installs the line and answers the leading loads. Targets from
       the first store or atomic on are re-issued in order through the normal
       ALU path.
     - ``top_atomic_target_chain``, ``formal_atomic_target_chain``
   * - 11
     - A set index fixed at bits 16:8 with bits 7:6 dropped makes lines alias
       when there are fewer than four slices, which breaks the proved build.
     - Data corruption
     - The address map is defined for any slice and set count and stores the
       bits that the slice number does not imply.
     - ``formal_low_bits``, ``reduced_low_bits``, ``l2s_formal_alias_s0``,
       ``l2s_formal_alias_s1``
   * - 12
     - Register-file read, 16-way compare, PLRU over unlocked ways, the victim's
       dirty bit and the replay decision add up to about 2.1 ns in one stage.
     - Timing
     - Compare and victim choice sit in P2, the action in P3 and the writes in
       P4.
     - ``make synth SYN_DESIGN=kd_l2slice``: P2 +690 ps, P3 +624 ps
       before placement
   * - 13
     - A core loads a host-shared word at system scope after a device-scope
       load of the same line refilled its L1 from a non-S L2 line. The L1 hits
       and returns the old host value, and a flag polled at device scope is
       never seen to change.
     - Data corruption, hang
     - Only workgroup-scope loads hit or allocate in the L1. Device- and
       system-scope loads invalidate the L1 copy, close any open L1 MSHR of the
       line and are served by the L2.
     - ``top_stale_copy``, ``formal_stale_copy``, ``formal_stale_copy_bp``,
       ``l1d_directed``, ``make model``
   * - 14
     - A device-scope store leaves a line dirty and non-S, then a system-scope
       load makes it S. Only stores append to the journal, so the next system
       release skips the line, while the overflow walk would write it.
     - Data corruption
     - Any op that leaves a line S and dirty with J clear appends it to the
       journal and sets J.
     - ``make model`` (rule checked in the message model),
       ``top_sys_load_journal_release``, ``formal_sys_load_journal``
   * - 15
     - A system atomic finds the line clean while an earlier write-back of it
       is still on AXI. The far atomic reaches memory first, and the older
       write then overwrites its result.
     - Data corruption
     - Before sending a far atomic, the slice waits until the write-back buffer
       holds no entry for the line, whoever created it.
     - ``make model``, ``top_far_atomic_after_writeback``,
       ``formal_far_atomic_after_writeback``
   * - 16
     - A device atomic and a store wait in an MSHR when a system acquire clears
       its current bit. The fill is installed not full, the re-issued atomic
       misses, rejoins behind the store and executes after it.
     - Data corruption
     - Re-issued targets without a refetch mark treat the entry's line as full
       and fresh whatever the epoch. F is cleared after the last of them, and
       the scrubber and walks leave the locked way alone until then.
     - ``make model``, ``top_acquire_during_fill_targets``,
       ``top_acquire_fill_targets``, ``formal_acquire_fill_targets``,
       ``l2slice_scrub``
   * - 17
     - A non-S line filled at device scope survives a full epoch wrap. A
       system-scope store makes it S with F still set and E equal to the slice
       epoch, so an old clean byte becomes fresh system data.
     - Data corruption
     - A system-scope store or atomic that turns a line from non-S to S clears
       F in the same tag write.
     - ``make model``, ``top_sys_store_epoch_wrap``,
       ``formal_sys_store_epoch_wrap``, ``reduced_sys_store_epoch_wrap``
   * - 18
     - A system-scope load joins, before its read is issued, an MSHR whose fill
       will be forwarded from a non-S write-back entry, and receives a clean
       byte older than the host's write.
     - Data corruption
     - A system-scope request joins plainly only if the fill will be fresh for
       system scope. Otherwise it joins with a refetch mark.
     - ``make model``, ``top_sys_join_forward``, ``formal_sys_join_forward``
   * - 19
     - A delayed epoch advance fires in the same cycle as a dirty S victim at
       P3, or a drain way op, whose credit the victim count does not hold
       yet. The victim's write-back entry is allocated current after the
       advance, and a system load after the acquire is forwarded clean bytes
       from before it.
     - Data corruption
     - The delayed advance is an op of its own that advances at P3 exactly as
       an acquire does, so no other op takes a credit at P3 in its cycle, and
       it advances only when no victim is in flight.
     - ``l2slice_delayed_advance_victim``, ``top_acq_guard_victims``
   * - 20
     - An acquire is parked while other cores stream evicting stores through
       the slice. A victim is always in flight, and the acquire is never
       answered.
     - Hang
     - While an acquire is parked and the guard is open, no core request or
       re-issued target takes a write-back credit and no maintenance op is
       taken, until the victims in flight have drained and the delayed
       advance has passed P3. The longest wait of an acquire is specified.
     - ``l2slice_parked_acquire_stream``,
       ``l2slice_parked_acquire_stream_formal``, ``top_acq_evict_stream``,
       ``top_acq_parked_stream``
   * - 21
     - A fill reads its MSHR current bit as set at P4 in the cycle in which an
       acquire without an advance clears it. The fill installs data from
       before the acquire full and fresh. A stamp flag set at P3 avoids it,
       but a flag set where the stamp is written (P4) would not, and the
       protocol models read E and the current bit in P1.
     - Data corruption
     - Every current clear, an acquire without an advance included, counts as
       earlier than the current bits read at P4 in its cycle, which read as
       clear. The stage ordering is specified, and the models read E and the
       current bit in P4 as the RTL does.
     - ``l2slice_noadvance_fill_sweep``, ``top_acq_noadvance_sweep``,
       ``make model``
   * - 22
     - A load of a line is held by the set-conflict check and joins the
       line's list in P4 as its eighth leading load after the fill's offer
       register was loaded with seven. The fill answers eight loads in D2
       against seven credits, and the response queue takes more writes than
       it has credits.
     - Hang or data corruption
     - The fill carries its count k and answers exactly k loads. A load that
       joins later is served behind the fill as a re-issued target.
     - ``top_flow_late_join`` (formal build)
   * - 23
     - A partial store hits bank 0, and two cycles later a load hit of
       another set in bank 0 reads in D0 in the cycle the store writes in
       D2. Only read-modify-writes were held, and the pipeline can no longer
       stall.
     - Data corruption
     - P0 holds an op that may use a bank in D0 for a cycle while the op in
       P2 may write that bank in D2. Ops that write without reading write in
       D0.
     - ``l2slice_random``, ``l2slice_mix``, ``l2slice_acquire`` and
       ``l2slice_release_random``, which fail with the hold removed
       (``NoBankMeeting_A``, and a wrong load in ``l2slice_acquire`` once the
       bank assertions are removed as well)
   * - 24
     - A stream of hits writes the response queue in every cycle, so a
       release or acquire answer that waits for a free queue write never
       leaves, and the release of use case 3 misses its bound.
     - Hang
     - The answers of ``kd_journal`` and ``kd_epoch`` merge at the slice
       output register, taking turns with the queue.
     - ``top_flow_answer_slot``
   * - 25
     - Under random response backpressure the free credit count moves
       between 0 and 1, and a fill that needs eight credits never gets them
       while other cores stream hits, so the cores in its list never finish
       a fence. Several takers deciding from one count can also overdraw it.
     - Hang
     - Credits are taken at P0 only, and an op waiting for several reserves
       them against lower sources.
     - ``l2slice_fill_reserve``, ``l2slice_fill_reserve_formal``,
       ``top_flow_fill_reserve`` (listed as failing, because its stimulus
       never leaves a fill short of credits)
   * - 26
     - The behavioral ``kd_ram_1r1w`` held its last read data, but the
       register-file macros do not. The head of the slice response queue is
       the read register of its RAM, so a response that waits behind a
       stalled response port is sent with undefined data. A re-issued target
       whose op is formed from the payload read shows undefined data in the
       same way while P0 does not take it.
     - Data corruption
     - The behavioral model drives undefined read data to X. The slice reads
       the queue head row again in every cycle that the head waits, and the
       MSHR registers the target op in the cycle after the payload read.
     - ``l2slice_target_stall``, ``l2slice_target_stall_full``
   * - 27
     - A system acquire has no set, but P1 read the tag row at its address,
       the slice number, which may be the row written by P4 in the same
       cycle. The lookup results of an acquire are unused, but a check on
       them (``MshrLineResident_A``) fired when an MSHR of that line was
       open and the row read was undefined.
     - False alarm of a checker, or a hidden use of undefined data
     - Ops without a set read no tag row, and checks on lookup results cover
       ops with a set only.
     - ``l2slice_acquire_over_mshr``, ``l2slice_acquire_over_mshr_formal``
   * - 28
     - With the clear and advance of ``kd_epoch`` taken from flops, a second
       register on the clear in ``kd_evict`` clears the write-back current
       bits one cycle later than the table of section 5.9.2 of the Kaduna-L2
       Specification allows, so an entry allocated before an acquire can
       still count as current after it.
     - Stale data
     - ``kd_evict`` clears its current bits from the registered clear in its
       own cycle, and an entry placed in that cycle is not current.
     - ``l2slice_acquire_formal``, ``l2slice_clear_window_sweep_formal``
   * - 29
     - A stream of core stores that evict dirty victims takes each
       write-back credit at P3 as it returns. A way op of a drain is offered
       only while the credits exceed every op in P1 to P3, so it is never
       offered, the drain never advances and a system release is never
       answered.
     - Hang
     - A way op at the head of the journal's offer queue reserves the
       credits, so core requests and re-issued targets that need one are
       replayed or sent back. Only ops marked at P0 as possible takers count
       ahead of it, and its credit-short cycles count toward ``MAINT_WAIT``.
     - ``l2slice_wb_credit_starve_formal``
   * - 30
     - A drain or walk op ranks below fills and re-issued targets and waits on
       the set-conflict check, so it waits as long as fills and targets of its
       set keep coming. With a bounded wait, the op becomes urgent and waits
       for its set to empty, but P0 may still take a fill of another set that
       answers several loads, whose data-stage hold delays the op by up to
       the length of a target list, and a partial store of another set in
       its bank delays it by a cycle.
     - Missed bound
     - After ``MAINT_WAIT`` cycles the op is urgent. It ranks below the
       delayed advance only, and P0 issues no other op of its set, no writer
       of its bank and no fill that answers more than one load, so it issues
       within ``URGENT_WAIT`` cycles.
     - ``l2slice_urgent_walk_formal``
   * - 31
     - A system release carries the slice number as its address, so it waited
       on the set-conflict check of set 0 below every internal source. With
       the ways of set 0 held by MSHRs whose fills each answer a load and
       re-issue seven stores, the release waits about 512 cycles at the
       ingress head before its drain starts, and the release bound had no
       term for it.
     - Missed bound
     - A system release has no set at P0, like a system acquire, and reads no
       tag row. The release bound of the Kaduna-L2 Specification, section
       5.7.1, counts its wait below the internal sources and a pass already
       running.
     - ``l2slice_release_behind_fills_formal``
   * - 32
     - With eight streams whose lines meet in one set of one slice at every
       step, each streamed line takes two P0 slots of that set (request and
       fill). A set took one op every four cycles, the ingress head waited
       for its set and held every younger request, and use case 2 reached
       55.2 % read-data busy against 90 %.
     - Missed target
     - An op waits at P0 while an older op of its set is in P1 or P3, or in
       P2 unless both are core loads or stores or fills of different lines
       and the older op writes no bank. Such a follower takes the P4 update
       of the older op in P2, and a fill yields one cycle to a core
       follower. An op four or more cycles behind sees every P4 update in
       its P1 lookup, and write-backs still in the data stage are matched
       there.
     - ``top_uc2_aligned``, ``l2slice_follow_sweep_formal``,
       ``reduced_follow_pairs``

2 Budgets Checked
=================

The following table lists the budgets that were recomputed and found within
their targets.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Budget
     - Result
     - Covered by
   * - MSHR lifetime for streaming from memory
     - About 93 cycles, so 48 entries sustain 0.52 lines per cycle per slice
       against 0.45
     - ``top_uc2`` (96.7 % read-data busy on the slowest port against 90 %)
   * - System release after 256 sparse writes
     - About 265 cycles from fence to completion against 400
     - ``top_uc3_sparse_release`` (290 cycles from acceptance to completion)
   * - L1 data port in the L2-resident stream
     - About 90% busy
     - ``l1d_directed`` (one hit per cycle), ``top_uc1``
   * - 48-entry MSHR address match
     - Fits one stage
     - ``make synth SYN_DESIGN=kd_l2slice``: worst slice path +424 ps
       before placement

3 Registered Epoch Clear
========================

The layout of ``kd_epoch`` missed setup from ``acquire_valid_i`` to
``clear_current_o`` and ``advance_o``, which fan out to every MSHR and
write-back entry. Both now leave ``kd_epoch`` from flops, so the current bits
clear one cycle later, at the end of the cycle after the acquire passes P3.
The epoch register and the stamp flag keep their timing. Rows 13 to 21 were
worked through again with the later clear. The sampling rule that came out of
it is given in the Kaduna-L2 Specification, section 5.9.2: the acquire's P3
cycle and the pulse cycle both count as clearing for the current bit that a
fill reads at P4, and ``kd_mshr`` and ``kd_evict`` see only the pulse.

The following table gives the effect on each row.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - Row
     - Effect of the later clear
     - Covered by
   * - 13 to 15, 17
     - None. The L1 scope rules, the journal append and the far-atomic wait
       read no current bit, and a store reads the epoch register, whose
       timing is unchanged.
     - ``top_stale_copy``, ``formal_stale_copy``, ``formal_stale_copy_bp``,
       ``l1d_directed``, ``top_sys_load_journal_release``,
       ``formal_sys_load_journal``, ``top_far_atomic_after_writeback``,
       ``formal_far_atomic_after_writeback``, ``top_sys_store_epoch_wrap``,
       ``formal_sys_store_epoch_wrap``, ``reduced_sys_store_epoch_wrap``,
       ``make model``
   * - 16
     - A target that joins at P4 in the acquire's P3 cycle is the op ahead of
       the acquire and may join plainly, as before. One that joins in the
       pulse cycle gets a refetch mark. The fill still installs not full
       once the bit is cleared, and the re-issued targets still treat the
       line as full and fresh.
     - ``l2slice_clear_window_sweep_formal``, ``top_acquire_fill_targets``
   * - 18
     - A forward chosen in the acquire's P3 cycle from a current S entry
       hands the MSHR data from before the acquire, but the pulse clears the
       MSHR's bit before its fill reaches P4, and a system request that joins
       from the pulse on gets a refetch mark. A forward checked in the pulse
       cycle is refused for an S entry.
     - ``l2slice_clear_window_sweep_formal``, ``top_sys_join_forward``
   * - 19
     - None. The delayed advance still waits for no victim in flight at P3,
       the victims after it are judged against the new epoch, and an entry
       allocated in the acquire's P3 cycle loses its current bit to the
       pulse.
     - ``l2slice_delayed_advance_victim``
   * - 20
     - The hold is unchanged. The answer of a parked acquire is offered one
       cycle later, after the pulse, so the longest wait grows by one cycle.
     - ``l2slice_parked_acquire_stream``, ``top_acq_parked_stream``
   * - 21
     - The pulse of a no-advance acquire comes when the acquire is in P4, one
       cycle after the fill ahead of it has read its bit. ``kd_l2tag`` reads
       that bit as clear from its own view of the acquire in P3, and the
       stamp flag set at P3 makes that acquire advance in any case. The
       protocol models show that the pulse alone, with the flag set at P4,
       would install the fill full and fresh.
     - ``l2slice_noadvance_fill_sweep``, ``l2slice_clear_window_sweep_formal``,
       ``make model`` (``pipe_clear_late``)

Row 24 was worked through with the later clear as well. The answers of
parked acquires still merge at the slice output register, but they are
offered from the second cycle after the advance rather than the first. Each
answer may wait one cycle for the queue side, so the last of ``CORES``
answers is taken at most 2 x ``CORES`` + 1 cycles after the advance
(Kaduna-L2 Specification, section 5.9.3).
