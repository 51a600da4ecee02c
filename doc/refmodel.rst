=============================
Kaduna-L2 Reference Model
=============================

1 Function
==========

The reference model gives, for every byte of every load response, the set of
values that the block may legally return. It sees only what crosses the top
level ports: each request's acceptance and response at the core ports, with
their cycle numbers, the byte writes on the AXI ports and the writes of the
host agent. It does not model caches, queues or timing inside the block. The
rules are those of the Kaduna-L2 Interface Specification, sections 6.1 to 6.4,
for loads and byte-enabled stores at every scope with device and system
fences, and for atomics of every scope.

The same store history serves a second check, the write log, which decides
whether each byte written to memory carries a store that is still dirty.

2 Events
========

The model is driven by the following events.

=========================  ===================================================
Event                      Effect on the model
=========================  ===================================================
Store accepted             A store record is added to its line
Store answered             The store is known to be performed from this cycle
Store answered with err    The record is removed with its effect on the
                           core's floors
Release answered           Every earlier store of the core still unanswered
                           is known to be performed from this cycle (device
                           or system scope)
Device acquire answered    Later loads of the core open their window at the
                           acquire's acceptance
System acquire answered    As a device acquire, and later system-scope loads
                           of the core must see the host writes made before
                           the acquire's acceptance
Load accepted              The load is pending, with the core's current
                           acquire window
Load answered              Every byte is checked, and a device-scope load
                           records what it observed
AXI write beat accepted    Every strobed byte is checked against the dirty
                           stores of its line
Failed write response      A record of memory's old bytes is added
System release answered    Confirmed system stores are checked in memory
Host write                 Memory is updated and a host record is added
Atomic accepted            A record with an unknown result is added, and the
                           atomic is pending as a device-scope load
Far atomic accepted        The far end updates memory and keeps the old value
                           and the result for the atomic's response
Atomic answered            The old value is checked and the record takes the
                           result
Reset                      Every line restarts from the memory contents
=========================  ===================================================

Workgroup fences have no effect. A system release acts as a device release
as well. A store with a zero byte enable adds no record.

3 Store Records
===============

A record holds the source (a core or the host), the acceptance cycle, the
cycle from which the store is known to be performed, the byte enable and the
data. A store is known to be performed at the earlier of its own response and
the response of the next device release of its core. The first access to a
line creates a record that holds the memory contents, with its source the host
and both cycles before the start of the test.

Store A precedes store B when both have the same source and A was accepted
first, or when A was known to be performed before B was accepted. Longer
chains of these steps are not followed, which only makes the model accept
more values.

4 Load Check
============

4.1 Window
----------

The window of a load opens at its acceptance for device scope. For workgroup
scope it opens at the acceptance of the latest device acquire of its core that
was answered before the load was accepted, or at the end of reset.

4.2 Floor
---------

The floor of a load is a set of stores that the value must not be older than.
It contains the following stores:

* every store to the byte known to be performed before the window opened;
* every store of the load's own core accepted before the load;
* for a device-scope load, every store observed by an earlier device-scope
  load of the same core that was answered before this load was accepted.

Observations of workgroup-scope loads enter no floor, because a workgroup-scope
load may be served from a copy read at any instant of its window.

A store of the load's own core enters the floor only while it is not answered
with ``err``. A store that waits for a fill of its line fails with that read
and has no effect (Kaduna-L2 Interface Specification, section 10), so a later
load of its core may return the older bytes. The model therefore keeps each
store's own entry apart until the store's response, even when other loads are
checked in the meantime, and removes it at an ``err`` response.

4.3 Legal Values
----------------

A store is a legal source of the byte unless one of the following holds:

* it was accepted at or after the load's response;
* it comes from the load's core and was accepted after the load;
* it precedes a store of the floor.

The byte passes if it equals the data of a legal store. Test data is random,
so two legal stores can carry the same byte value. The observation recorded for
such a byte then uses the earliest acceptance among them, and a source only if
they all share it.

4.4 Atomics
-----------

An atomic is checked as a device-scope load of its word followed by a store of
its result. Its window opens at its acceptance, and its own record is never a
candidate for its old value. The old value must pass the test of section 4.3
on every byte of the word, and the bytes outside the word must be zero. The
model then computes the result from the old value, the operand and the compare
value with its own ALU and stores it in the record, which is known to be
performed from the response on.

The old value is unknown until the response, while a load of another core or
a write-back may carry the result first. Until then the record's bytes may
take the values that the model can name. For each byte of the word, the
model takes the values that a device-scope load of the word by the atomic's
core, accepted with the atomic and answered at the cycle of the check, may
return under section 4.3, and applies the operation to each of them. The
following table gives the result byte for an old byte ``v`` and the operand's
byte ``o`` at the same lane.

======================================  ==============================================
Operation                               Result bytes
======================================  ==============================================
``AMO_ADD``                             ``v + o``, and ``v + o + 1`` above the lowest
                                        byte of the word (the carry)
``AMO_AND``, ``AMO_OR``, ``AMO_XOR``    ``v`` combined with ``o``
``AMO_XCHG``                            ``o``
Minimum, maximum, ``AMO_CAS``           ``v`` or ``o``
======================================  ==============================================

Taking the bytes apart can only admit more values than the exact words
would. When a legal source is itself an unanswered atomic, its own result
bytes are used, computed in the same way without the atomics already on that
chain, since those follow it. The chain is followed four atomics deep and
through at most 64 of them per check, and any value is accepted beyond
that. The sets serve the load check, the write log and the release check,
and they are recomputed in every cycle in which a check asks for them.

A system atomic is performed at memory, so its record is never dirty. The
far-atomic responder (section 8) keeps the old value and the result of every
far atomic it performs. The old value returned to the core must match one such
far atomic with the same word address, operation, size and operand, and for a
compare-and-swap the same compare value. Each far atomic answers one core
response. An atomic answered with
``err`` is removed together with its effect on the core's floors.

Malformed atomics (Kaduna-L2 Interface Specification, section 10) must be
answered with ``err`` and add nothing to the model. A load or store answered
with ``err`` after a read error has no effect, so its record and its entries
in the core's floors are removed as well.

5 Write Log
===========

A byte written on AXI must equal the data of a store to that byte that was
accepted before the beat and is still dirty. The matching store and every store
that precedes it become clean for that byte. Stores of different cores may
carry the same value, and then the model cannot tell which one was written.
Such a write cleans only the stores that precede every store carrying its
value, and the stores carrying it stay dirty. A store of one core that precedes
only some of them may still be written later, because writes of different cores
to a byte are performed in any order (Kaduna-L2 Interface Specification,
section 6.1). A byte that matches no dirty store but equals the store written
last is reported as written twice for one store. Any other value is reported as
written with no matching dirty store, which covers clean bytes written with
their old contents.

A store that a later one has overwritten may still leave the block in a
write-back buffered before the overwrite. Such a byte stays dirty until 20,000
cycles after the later store is known to be performed.

A system atomic answered without ``err`` makes every store that precedes it
clean for the bytes of its word. The slice writes the line back before it
sends the far request, and the far write then replaces the word in memory.
The atomic's own record is never dirty, so pruning may delete it, and an older
store whose write-back matched a second store of the same value would
otherwise stay dirty with no record left to explain the value in memory.

6 Releases and Failed Writes
============================

6.1 Release Check
-----------------

A system-scope store is kept in a list until a system release confirms it.
At the response of a system release of core ``c`` accepted at cycle ``a``,
every listed store that was either accepted by ``c`` before ``a`` or known to
be performed before ``a`` is checked against memory. Each of its bytes must
hold the store's value or the value of a write that is not known to precede
it. A store that passes leaves the list, and the other stores wait for a
later release. This is the rule of the Kaduna-L2 Interface Specification,
section 6.4. Memory is the image that the AXI memory updates at each
``OKAY`` write response.

A failed write makes the next system release of every core complete with
``err``. The testbench therefore requires ``err`` when a write failed between
the core's previous release response and this release's acceptance. It
accepts ``err`` only when a write failed after the previous release of the
core was accepted, less 16 cycles, because a slice may acknowledge that
release before a failure that comes while it still runs elsewhere.

6.2 Failed Writes
-----------------

A write whose B response is not ``OKAY`` leaves memory unchanged. The L2 has
already cleaned the bytes, so a later load that reads memory may return the
older value. The model therefore adds a record that holds memory's bytes
under the write's strobes at the cycle of the failed response. The record is
a legal source for loads like any other write, with both of its cycles set
to that cycle, so it is excluded once a store accepted after the failure is
known to be performed before a load's window. It never enters a floor, not
even through a system acquire, because the L2 may still return the value that
failed to reach memory. For the same reason a load that returns the record's
value records no observation for that byte, as for a host write (section 7).
The record is never dirty, and it is never a later write in the release check.

Each byte covered by a failed write after a store was accepted is excused
from that store's release check.

6.3 Flush Check
---------------

When ``STATUS`` clears after a flush-all or invalidate-all, every store
answered before the ``CTRL`` write is checked as in section 6.1, except for
stores that no core can read any more and that are clean, because later
writes have replaced them.

6.4 Testbench Checks
--------------------

The release tests also keep their own expected value per line, and the AXI
memory counts every byte written at its W beat. A line written by one core
has one expected value, the bytes of its stores in acceptance order. After a
release with no other traffic, the tests check the following for every line:

* each byte stored since the last check in a system-shareable line was
  written exactly once, with its last stored value;
* no other byte was written;
* memory holds the last stored value, except for bytes of failed writes.

After a flush-all, the same holds for every line. Tests that run random
traffic check that no byte was written more often than it was stored and
that each stored byte was written at least once after the final flush.

The AXI memory checks on its port that no write of a line is accepted on AW
while another write of that line waits for its B response. A write counts as
waiting from its AW handshake to its B handshake.

A read of a line may meet a waiting write of the line in either order
(Kaduna-L2 Interface Specification, section 11.1). The memory reads its image
at the AR handshake and, for every beat, mixes in the bytes of each write of
the line that waited at some time since that handshake and whose W beats it
has taken. Each such byte is given the write's value or the value read at
random, from a stream seeded by the test seed and kept apart from the other
draws of the memory, so that the stimulus of a seed does not change with the
number of such bytes. The block must not use these bytes. A fill that keeps
one returns an old value where a load must see the write's store, which the
load check of section 4 rejects. The end of each top-level test prints the
number of reads that met a write, and how many of the bytes at stake were
returned with the new value.

7 Host Writes and System Acquires
=================================

The host writes memory directly, through the same memory image that the AXI
ports read. A host write adds a host record with the cycle of the write as its
acceptance, and it is never written back, so an AXI write of one of its bytes
is reported. A host record is never known to be performed for device- and
workgroup-scope loads, which may therefore still return the earlier contents.

For a system-scope load, each core keeps the acceptance cycle of its latest
system acquire that was answered before the load was accepted. A host record
accepted before that cycle is known to be performed before the load's window,
so it enters the floor of the load. It then excludes every store of its bytes
known to be performed before the host write, and every earlier host record
with the memory contents. This is the rule of the Kaduna-L2 Interface
Specification, section 6.3, and it holds only when the host keeps the rule of
section 6.4. The tests keep it by writing only bytes that no core writes. A
host write may fall while a read of its line is in flight, and that read
returns the memory contents at its address handshake.

A load that returns a host value records no observation for that byte, because
a later device-scope load of the same core need not see the host value. A host
write to a line that the model does not yet hold only changes memory, and the
line starts from the new contents at its first access. This suits only lines
that no cache holds and no load reads at the time. The acquire tests enter
every line into the model before the host writes it.

8 Far-Atomic Responder
======================

One responder per slice port performs each far atomic on the memory image
that the AXI memory model and the host share, in the cycle it accepts the
request. It answers after a random latency, picks at random among the due
responses, so they overtake each other, and puts random bits in the unused
upper half of a 32-bit old value. The following table lists its settings.

===================  =======  ==================================================
Setting              Default  Effect
===================  =======  ==================================================
``+far_latency``     40       Cycles from acceptance to the earliest response,
                              plus up to 40 more at random
``+far_ready``       100      Percentage of cycles with the request ready high
Error percentage     0        Requests that fail, leave memory unchanged and
                              return random data with ``err``
Hold                 off      No response is offered while it is set
===================  =======  ==================================================

The responder fails the test when a request breaks a rule of the Kaduna-L2
Interface Specification, section 8. It checks that the address is aligned to
the size and belongs to the port's slice, that the upper halves of a 32-bit
operand and compare value are zero, that the code is not reserved, that the id
is an MSHR index with no request outstanding, and that no AXI write of the
line is waiting for its B response. A write is counted as waiting from its AW
handshake to its B handshake. Far atomics accepted before a reset stay
performed at memory, and their responses are dropped.

9 Reset
=======

A reset abandons every outstanding request and drops the dirty bytes held in
the block. The model then clears every line and every pending load. Each line
restarts from the contents of memory at its next access, which hold only the
writes whose B response was given before the reset.

10 History Pruning
==================

A store byte is removed from the load check once it precedes a store of the
weakest floor of every core. That floor is the one a pending load of the core
with the oldest window would see. A record is deleted when no byte of it is
legal for any core, no byte is dirty and no release check waits for it.

A record is kept past these conditions while it covers a byte that is legal
or dirty in another store, unless it is known to precede that store. The
release and flush checks (section 6) need it as the later write that explains
the value in memory. A device atomic accepted before a store of another core is
performed can read that store, and its write-back cleans only the atomic,
because the store is not known to precede it (section 5). Once a newer store
hides both from every core, the older store is still dirty while memory holds
the atomic's result.

11 Litmus Outcomes
==================

The litmus tests of use case 5 run each program many times on fixed seeds,
with random start offsets and gaps, on distinct cores, and fail on the
forbidden outcome. Every access is at device scope and every fence is a device
fence. A read counts as 1 when it sees the value written in its iteration and
as 0 when it sees the value before it. Any other value fails the test.

The forbidden outcomes follow from the Kaduna-L2 Interface Specification,
section 6.1. Each access is performed at one instant in its home slice, a
release completes only after every earlier access of its core is performed,
and an acquire completes only after every earlier load and atomic of its core
is performed. The following table lists the programs.

=====  ===============================================  ========================
Test   Threads                                          Forbidden
=====  ===============================================  ========================
MP     write x, release, write flag                     flag 1, x 0
       read flag, acquire, read x
SB     write x, acquire-release, read y                 both 0
       write y, acquire-release, read x
IRIW   write x                                          x 1, y 0 and y 1, x 0
       write y
       read x, acquire, read y
       read y, acquire, read x
=====  ===============================================  ========================

In the atomic variants the flag of MP and the writes of IRIW are exchange
atomics, and each other access is an exchange or OR-with-zero atomic or a
plain store or load, chosen at random. The plain variants use stores and loads
only.

12 Limits
=========

The following constraints are not checked by the model:

* orderings between loads of different cores beyond the floors above, which
  the litmus tests cover;
* the chain of atomics on one word beyond the legal value of each old value,
  which the counter tests check exactly, and the result of an unanswered
  atomic beyond the byte sets of section 4.4;
* outstanding requests that share an id, because the agents never issue them.
