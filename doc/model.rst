=========================
Kaduna-L2 Protocol Models
=========================

1 Design
========

The release, acquire, journal and epoch protocol of the L2 slice is checked
with two Murphi models, run by the rumur model checker. The message model
(``model/kd_msg.m``) holds the L1s, one slice and memory at the level of
messages and table updates. The pipeline model (``model/kd_pipe.m``) holds one
slice pipeline cycle by cycle. Both are built and run by ``make model``, which
calls ``model/run.sh``. The generated C is compiled with ``cc -O2 -mcx16`` in
``build/model/``.

Each model carries one boolean constant per protocol rule that the models had
to change (``FIX_*``). A constant set to true selects the corrected rule of
section 6, and false selects the rule as it was first written. The
regression runs every model with all constants true and expects every
property to hold. It then runs each constant set to false and expects the
named property to fail, so every check is shown to be able to fail.

2 Message Model
===============

2.1 Contents
------------

Each core has a write-through L1 with a valid bit and a copy of the data per
line, one MSHR with its acquire epoch and closed flag, and a 1-bit acquire
epoch with the wait-on-alias rule. Its fence sequencer counts outstanding
reads and writes and sequences device and system releases and acquires as in
the memory model. Requests and responses travel in per-core FIFOs, so
per-source order into the slice holds as in the crossbar.

The slice holds each line's V, F, S, J and E bits with the dirty mask and
data, one MSHR per line with its ordered target list, current bit, merge mask
and forward flag, the write-back buffer with full, S and current bits, the
journal with its overflow flag, the release drain, the slice epoch, the stamp
flag and the scrubber floor. An acquire advances the epoch only when a fill has
set the stamp flag since the last advance, and otherwise only clears the
current bits of the MSHRs and write-back entries. Only a fill that leaves an S
line full sets the flag. A system request that joins an entry, or refetches
for one, makes the line S at once with F clear. The RTL leaves such a line
non-S until the fill, so in both only a fill leaves an S line full. Memory serves reads, write-backs and far atomics as separate
steps, so a read, a write and a far atomic of one line can be reordered as on
AXI and the far-atomic channel. The host writes memory and publishes the value
at once, which stands for a host release followed by a flag.

Eviction is a free choice for any line with no MSHR, which covers every
replacement decision. A free-running rule fills the journal with entries of
lines outside the model, so an append can overflow and a release can fall back
to the walk.

2.2 Sizes
---------

The following table gives the sizes of the message model.

===========================  =========  ======================================
Item                         Value      Note
===========================  =========  ======================================
Cores                        2          1 in the one-core run
Slices                       1          see below
Lines                        1          of 2 bytes
Data values                  0 to 3     a version number per byte
L1 MSHRs                     1          per core
L1 acquire epoch             1 bit
Outstanding reads, writes    1, 2       per core
Request and response FIFOs   2          per core
L2 MSHR targets              2
Write-back entries           2
Journal entries              1          plus overflow
Slice epoch                  2 bits
Core operations              4          per core, fences not counted
GPU writes, host writes      2, 1       in total
===========================  =========  ======================================

One slice is enough because every line has exactly one home slice, slices
share no state, and a fence completes only after every slice has
acknowledged it. A second slice only adds interleavings of independent steps.
One line is enough because every fault of interest is on one line, and the
journal overflow is reached through the rule of section 2.1.

2.3 Left Out
------------

The model leaves out workgroup-scope stores and fences, set conflicts and the
replacement policy (covered by free eviction and by the pipeline model), the
L1 join of a second load to an open MSHR (sent as a non-allocating read),
MSHR exhaustion, error responses, flush-all, invalidate-all and watermark
drains. The scrubber runs only while an acquire waits on the floor, because a
pass at any other time only retires lines earlier.

The full state space does not finish within the five-minute limit (more than
17 million states at one core). The regression therefore bounds the search
depth, and the directed run restricts the roles of the two cores (core 0
issues device-scope accesses, core 1 issues system loads and acquires).

3 Pipeline Model
================

The pipeline model holds stages P0 to P4 and one data stage (D0) for one set
with one line of two bytes. A clock rule moves every stage in one step. P1
reads the tags, the MSHR and the write-back buffer at the start of the cycle,
P3 decides the action and any replay, P4 writes the tags, the MSHR, the
journal and the write-back buffer, and D0 reads and writes data and mask. The
set-conflict check holds P0 while an older op that writes the set is in P1 to
P4. A core request that cannot complete at P3 is cancelled with every younger
core request, and the ingress issues them again from its head. Fills take
priority over core requests, and joins and the close of a target list are
decided in P4. A fill serves its target list in D0 in order up to the first
target that joined with a refetch mark, and the entry then reads the line
again once no write-back of it is pending. The release engine sends a
write-back op when the line is journaled. A memory read, the arrival of its
data, a write response and a host write are events between clock edges, so a
host write and an acquire can fall between the read and its fill.

A system acquire is a core op. It enters the ingress once the core's loads
are performed, the core sends nothing until it is answered, and at P3 it
clears the current bits (stamp flag clear), advances the epoch (flag set,
guard open) or is parked. A parked acquire is answered by a delayed advance op,
which has the first priority and passes the set-conflict check. The epoch and
the stamp flag change at the end of the cycle in which the acquire or the
delayed advance is in P3. The current clear reaches the MSHR as a registered
pulse in the next cycle, as in the RTL, and the MSHR current bit is cleared at
the end of that cycle, when the acquires served by a delayed advance are also
answered. The stamp flag is set by a fill at P3, and the fill reads E and its
current bit at P4. It reads the bit as clear in a cycle in which an acquire or
a delayed advance is in P3 and in the cycle of the pulse. A join at P4 sees
only the pulse, as ``kd_mshr`` does. The wrap
guard closes at most once at a free moment and opens when a free scrub-pass
event fires, which covers every timing of the scrubber. A second core sends
one system load, which keeps a fill in flight while the first core acquires,
and never acquires itself. Acquires write no line, so they pass the
set-conflict check, as they do in the RTL when their set differs from the
line's.

The following table gives the sizes of the pipeline model.

===========================  =========  ======================================
Item                         Value      Note
===========================  =========  ======================================
Stages                       6          P0 to P4 and D0
Ingress                      2          entries
MSHR targets                 2
Write-back entries           1
Core operations              3          loads and stores, of which at most one
                                        is the second core's system load
System acquires              2          first core
Guard closures               1
Host writes                  1
===========================  =========  ======================================

The pipeline model leaves out atomics, acquires of more than one core, the
bank conflicts of the data stage and the re-issue of targets as internal ops,
which the message model covers. It also leaves out write-back forwarding and
the count of victims in flight, so parking beside a victim and the write-back
hold appear only as the hold of maintenance ops. Review rows 19 and 20 are
covered by the slice bring-up bench instead. Without the second core's load,
the single source would have no fill in flight while it acquires.

4 Properties
============

A load is legal when each byte it returns is at least as new as the byte's
floor for the load's scope. Every write takes the next version number of its
byte at its perform point (the slice for stores and device atomics, memory for
host writes and far atomics). A core's device floor is raised by its own
stores and, when an acquire starts, to every value published by device or
system releases. Its system floor is raised by system acquires to every value
published by system releases and by the host. Workgroup- and device-scope
loads are held to the device floor only, because a device-scope access is not
promised the host's values. The host may write a byte only when no core has
stored to it at device scope and every system-scope store to it has been
released.

The following table lists the properties and where they are checked.

==========================================  ===============  ===================================================================
Property                                    Model            Check
==========================================  ===============  ===================================================================
Load returns a legal value                  both             every load, L1 hit and atomic old value against its floor
No dirty byte lost                          both             latest unwritten dirty version is in the line or a write-back entry
No byte written twice or out of order       both             every memory write of a byte carries a version newer than memory
Host sees every released byte               message          memory is never older than the published system values
Fresh system line newer than last acquire   both             clean bytes of a full, fresh S line are at least the values
                                                             published before the last epoch advance
L1 installs nothing older than an acquire   message          L1 fill against the core's device floor
Every S and dirty line is journaled         message          J set, or the line is in the running walk
Same-address order per source               both             perform order per core and line equals issue order
No join to a closed list                    pipeline         assertion in P4
Pipeline drains, every acquire answered      pipeline         liveness
==========================================  ===============  ===================================================================

5 Results
=========

The following table gives the results of ``make model`` with two checker
threads. A depth of 0 means the full state space. Each run with an earlier
rule must end in the named property failing, and it is reported as passing
when it does. State counts of bounded and failing runs vary slightly from run
to run, because the two threads visit states in a different order, and a
failing run may report a different trace of the same fault.

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 12 8 36

   * - Run
     - Configuration
     - Depth
     - States
     - Time (s)
     - Result
   * - kd_pipe
     - all rules
     - 0
     - 8,694,515
     - 259
     - every property held
   * - pipe_stamp_p4_only
     - rule 13 off
     - 0
     - 8,554,188
     - 235
     - every property held
   * - pipe_no_p4_clear
     - rule 14 off
     - 0
     - 8,602,595
     - 285
     - every property held
   * - kd_msg_one_core
     - one core
     - 17
     - 7,971,278
     - 158
     - every property held
   * - kd_msg_two_core
     - two cores
     - 9
     - 11,143,879
     - 249
     - every property held
   * - kd_msg_directed
     - two cores, roles
     - 18
     - 2,891,886
     - 69
     - every property held
   * - pipe_load_no_hold
     - rule 10 off
     - 0
     - 11,153
     - 0
     - same-address order per source fails
   * - pipe_fill_epoch_p4
     - rule 9 off
     - 0
     - 47,613
     - 1
     - fresh system line newer than last acquire fails
   * - pipe_stamp_at_p4
     - rules 13 and 14 off
     - 0
     - 451,524
     - 4
     - fresh system line newer than last acquire fails
   * - pipe_answer_early
     - rule 15 off
     - 0
     - 401,821
     - 6
     - fresh system line newer than last acquire fails
   * - pipe_clear_late
     - rules 13 and 16 off
     - 0
     - 46,647
     - 0
     - fresh system line newer than last acquire fails
   * - msg_l1_hit_scoped
     - rule 1 off, one core
     - 0
     - 3,951,141
     - 63
     - load returned a value older than allowed
   * - msg_journal_dirty
     - rule 2 off
     - 0
     - 13,429
     - 1
     - every S and dirty line is journaled fails
   * - msg_far_overtakes
     - rule 3 off, one core
     - 0
     - 2,972
     - 0
     - atomic returned a value older than allowed
   * - msg_target_rejoin
     - rule 4 off, roles
     - 0
     - 19,956
     - 0
     - same-address order per source fails
   * - msg_store_keeps_f
     - rule 5 off, one core
     - 0
     - 899,954
     - 14
     - fresh system line newer than last acquire fails
   * - msg_forward_join
     - rule 6 off, roles
     - 0
     - 3,532,874
     - 82
     - fresh system line newer than last acquire fails

These results are of the pipeline model with the registered clear of
section 3. The full pipeline runs took from 235 to 285 seconds with a load of
about 15 on the eight cores, close to the five-minute limit of
``model/run.sh``, so none of them was cut down. A run that reaches the limit
is reported as failing. The message model holds no pipeline timing and was
run unchanged.

The liveness properties of the message model have not been checked, because
their check did not complete within the limit on any configuration that
reaches the faults above. The bounded runs show no state without an enabled
rule, and the pipeline model shows that the pipeline always drains.

6 Rules for the Specification
=============================

The following rules were decided while the models were written. Each holds
in every passing run of section 5.

1. Device- and system-scope loads are always sent to the L2. They invalidate
   the L1 line and close an open L1 MSHR of the line, as an atomic does, and
   their data is not installed. Only workgroup-scope loads hit in the L1.
2. The slice appends a line to the journal whenever any op (load, store,
   atomic, join or fill) leaves it valid, S and dirty with J clear.
3. A far atomic is sent only when the write-back buffer holds no entry for
   its line, issued or not.
4. Targets that joined without a refetch mark are served from their entry's
   fill as if the line were full and fresh, whatever the epoch. The line keeps
   F only if the entry's current bit was still set when the fill was
   installed.
5. A store that finds a line not fresh for its scope clears F and sets E to
   the slice epoch. A system store also sets S. This covers a system store to
   a non-S line and any store to a stale S line.
6. A system-scope request joins with a refetch mark when the entry's fill is
   forwarded from a non-S write-back entry. Such a fill is installed not full
   when the line has become S.
7. When a new write-back combines into an entry not yet issued, the entry
   keeps its current bit only if the new data is current and either covers
   all 64 bytes or the entry was already current.
8. The scrubber clears F on a stale S line whose way is locked by an MSHR,
   and invalidates a stale clean S line only when no MSHR holds its way.
9. A fill op samples the MSHR current bit and the slice epoch in the same
   cycle (P4, where the RTL reads them) and installs E from that sample.
10. The set-conflict check counts a load as a writer of its set until P4 has
    decided that it hit. This holds a second op to the set for up to three
    cycles behind a load. Its cost to use case 1 has not been measured.
11. A release walk clears J on every way it visits.
12. After a system atomic, the entry re-arms its way as an S line with no
    valid bytes and issues the read with an empty merge mask.
13. An acquire advances the epoch only when a fill has passed P3 since the
    last advance. Otherwise it clears the current bits and nothing else. The
    stamp flag is set at P3, one stage ahead of the fill's tag write.
14. A current clear, with or without an advance, counts as earlier than the
    current bit that a fill reads at P4, both in the cycle in which the
    acquire or delayed advance is in P3 and in the cycle of the registered
    clear pulse after it. Rules 13 and 14 each close the case of section 7.9
    alone, and both are kept.
15. A parked acquire is answered only after the advance that serves it, from
    the cycle of its clear pulse on.
16. With the clear registered, the reader of the fill's current bit must see
    the acquire in P3 itself (the first half of rule 14). The pulse alone
    leaves the case of section 7.11 open whenever rule 13 is off.

The L1 epoch compare cannot fail through fences alone, because an acquire
waits for every earlier read before it clears the L1. It is kept for
invalidate-all, which clears the L1s with fills in flight.

7 Counterexamples
=================

Each trace below is the checker's, shortened to the steps that matter. Lines
are called A and bytes 0 and 1. Values are version numbers.

7.1 L1 Serves a System Load From a Non-S Copy
---------------------------------------------

The earlier rule lets every load hit in the L1 (msg_l1_hit_scoped).

1. Core 0 makes a device atomic to byte 0 of A. A is evicted into a non-S
   full write-back entry with byte 1 at 0.
2. The host writes byte 1 to 1, and core 0 makes a system acquire.
3. A workgroup load misses in the L1 and is answered from the non-S entry
   with byte 1 at 0, which is legal at that scope. The L1 installs the line.
4. A system load hits the L1 and returns byte 1 at 0 against a floor of 1.

Fix: rule 1.

7.2 Dirty Line Made S by a Load Is Not Journaled
------------------------------------------------

The earlier rule appends when a store or atomic makes an S line dirty
(msg_journal_dirty).

1. Core 1 stores byte 0 at device scope, and A is allocated dirty and non-S.
2. A system load misses on A and makes it S with J clear.
3. A later system store to A finds it dirty already and does not append, so
   the next system release skips A.

Fix: rule 2.

7.3 Far Atomic Overtakes a Write-back
-------------------------------------

The earlier rule waits only for the atomic's own write-back (msg_far_overtakes, one
core).

1. Core 0 stores byte 0 to 1 at device scope.
2. A is evicted, and its write-back entry is not yet written to memory.
3. A system atomic to byte 0 finds A absent, sends the far atomic at once,
   and returns 0 from memory, older than the core's own store.
4. The write-back then lands over the atomic's result.

Fix: rule 3.

7.4 Re-issued Targets Rejoin Out of Order
-----------------------------------------

The earlier rule sends re-issued targets through the normal lookup
(msg_target_rejoin, directed).

1. A device atomic from core 0 misses on A, and a store from core 0 joins
   behind it.
2. Core 1 makes a system acquire before the fill, so the entry's current bit
   is cleared and the fill installs A not full.
3. The re-issued atomic misses on A and rejoins at the tail with a refetch
   mark, and the store behind it executes first.

Fix: rule 4.

7.5 System Store Promotes Old Clean Bytes
-----------------------------------------

The earlier rule makes the line S and leaves F (msg_store_keeps_f, one core).

1. A far atomic writes byte 0 of A to 1 in memory. A workgroup load fills A
   non-S and full at epoch 0.
2. Four system acquires and one scrubber pass bring the slice epoch back to
   0. The host writes byte 0 to 2 before the last acquire.
3. A system store to byte 1 makes A S and leaves F set. A is now a fresh S
   line at epoch 0 that holds byte 0 at 1.

The checker also reaches this state without a wrap, when a workgroup fill is
forwarded from a non-S write-back entry after the acquire and then promoted
by a system store. Fix: rule 5.

7.6 System Load Joins a Forward From a Non-S Entry
--------------------------------------------------

The earlier rule joins the system load plainly because the current bit is set
(msg_forward_join, directed).

1. A device atomic from core 0 leaves A non-S, full and dirty in byte 0.
2. A is evicted into a non-S full write-back entry, and the host writes byte
   1 to 1. Core 1 makes a system acquire.
3. A device load from core 0 misses, and its fill is forwarded from the
   entry with byte 1 at 0.
4. A system load from core 1 joins plainly and makes A S, and the fill
   installs A full and fresh with byte 1 at 0.

Fix: rule 6.

7.7 Store Overtakes a Load Miss
-------------------------------

With loads not counted as set writers (pipe_load_no_hold), a system load and
then a store to A enter the pipeline on consecutive cycles. The store reads no
MSHR in P1, because the load allocates only in P4, so the store is applied in
D0 while the load waits for its fill. The load is answered after the store,
and the fill's merge mask, taken at allocation, does not protect the stored
byte. Fix: rule 10.

7.8 Fill Installed Under the New Epoch
--------------------------------------

With the current bit read in P1 and E taken from the live epoch in P4
(pipe_fill_epoch_p4), a second core's system load reads memory, the host
writes the line and the first core acquires. The fill reads a set current
bit in P1, the acquire clears it or advances the epoch before the fill
reaches P4, and the fill installs its pre-acquire data full and fresh. Fix:
rule 9.

7.9 Fill Beside an Acquire Without an Advance
---------------------------------------------

With the stamp flag set where the fill writes its tag (P4) and no clear of
the current bit read at P4 (pipe_stamp_at_p4), a second core's system load
reads memory, the host writes the line and the first core acquires right
behind the fill. The acquire is in P3 while the fill is in P4. The flag is
still clear, so the acquire only clears the current bits, but the fill has
already read its bit as set and installs the line full and fresh under the
unchanged epoch. Fix: rules 13 and 14 (review row 21).

7.10 Parked Acquire Answered Before Its Advance
-----------------------------------------------

With a parked acquire answered as it parks (pipe_answer_early), the guard
closes after a fill has set the stamp flag, the host writes the line and the
first core acquires. The acquire is parked and answered at once, and the
fresh line from before the host write still holds the epoch until the
delayed advance. Fix: rule 15.

7.11 Fill Beside an Acquire Before the Registered Clear
-------------------------------------------------------

With the stamp flag set at P4 and the fill's current bit read as clear only
in the cycle of the registered pulse (pipe_clear_late), a second core's
system load reads memory, the host writes the line and the first core
acquires right behind the fill. The acquire is in P3 while the fill is in P4,
and the flag is still clear, so the acquire clears without an advance. Its
pulse comes one cycle later, when the fill has already read its bit as set,
and the fill installs data from before the acquire full and fresh under the
unchanged epoch. Fix: rule 16, or rule 13 alone.

8 Tests From Counterexamples
============================

The following table gives one directed top-level test for each
counterexample. Every test runs on the formal build with the reference
model's legal-value check enabled.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Case
     - Stimulus
     - Expected outcome
   * - 7.1
     - Core 0 makes a device atomic to word 0 of A. A is evicted with its write response held. The host writes byte 8 of A. Core 0 makes a system acquire, loads A at workgroup scope, then loads A at system scope.
     - The system load returns the host's byte 8. The L1 never answers a device- or system-scope load.
   * - 7.2
     - Core 1 stores byte 0 of A at device scope. Core 0 loads A at system scope, stores byte 8 at system scope and makes a system release.
     - When the release completes, memory holds both stored bytes, each written once.
   * - 7.3
     - Core 0 stores word 0 of A at device scope. A is evicted with its write response held. Core 0 sends a system atomic add to word 0.
     - The atomic returns core 0's stored value, and memory ends with the atomic's result.
   * - 7.4
     - Core 0 sends a device atomic add to word 0 of A with the read data held, then a store to word 0. Core 1 makes a system acquire, and the read data is released.
     - The atomic executes before the store, and the final word equals the stored value.
   * - 7.5
     - Core 0 loads A at workgroup scope. Core 0 makes 15 system acquires with the scrubber held off, the host writes byte 8 of A, and core 0 makes one more. Core 0 stores byte 0 at system scope, then loads A at system scope.
     - The system load returns the host's byte 8.
   * - 7.6
     - Core 0 makes a device atomic to A, and A is evicted with its write response held. The host writes byte 8 of A, and core 1 makes a system acquire. Core 0 loads A at device scope, and core 1 loads A at system scope one cycle later.
     - Core 1's load, and every later system load of A, returns the host's byte 8.
   * - 7.7
     - One core sends a load and then a store to A on consecutive cycles with A absent.
     - The load returns the old value, and the stored byte survives the fill.
   * - 7.8
     - Core 0 loads A at system scope with the read data held. The host writes A. Core 1 makes a system acquire timed so that the epoch advances while the fill is in P2 or P3. Core 0 then loads A at system scope again.
     - The second load misses and returns the host's value.
   * - 7.9
     - With no fill at the slice since its last advance, core 0 loads A at system scope with the read data held. The host writes A. Core 1 makes a system acquire timed so that it passes P3 while the fill is in each of P1 to P4. Core 1 then loads A at system scope.
     - No advance is made while the fill is in P1 or P2, one is made while it is in P4, and core 1's load returns the host's value. At slice level: ``l2slice_noadvance_fill_sweep``.
   * - 7.10
     - A fill stamps the slice, then 15 advances close the guard. The host writes A, which is full and fresh in the slice, and core 1 makes a system acquire, which is parked. Core 1 then loads A at system scope.
     - The acquire is answered only after the scrub pass and the delayed advance, and the load returns the host's value. At slice level: ``l2slice_acquire_park``.
   * - 7.11
     - At slice level, on the formal build: a system line is evicted dirty into a write-back entry whose write response is slow, a second line waits on a held read, and the host rewrites the clean bytes of both and of an absent third line. The read is released, and system loads of the evicted and the absent line are sent, at distances from an acquire swept from -12 to 12 cycles, with and without the stamp flag set.
     - Fills are written at P4 one cycle before and in the acquire's P3 cycle, and forwards and MSHR reads happen in each cycle from one before to two after it. No fill in the P3 or pulse cycle installs full, no S entry is forwarded from the pulse on, every current bit is clear two cycles after P3, and every system load after the answer returns the host's bytes: ``l2slice_clear_window_sweep_formal``.
