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
rules are those of the Kaduna-L2 Interface Specification, sections 6.1 to 6.3,
for loads and byte-enabled stores at workgroup and device scope with device
fences.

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
Device release answered    Every earlier store of the core still unanswered
                           is known to be performed from this cycle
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
Host write                 Memory is updated and a host record is added
Reset                      Every line restarts from the memory contents
=========================  ===================================================

Workgroup fences have no effect. A system release is treated as a device
release. A store with a zero byte enable adds no record.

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

5 Write Log
===========

A byte written on AXI must equal the data of a store to that byte that was
accepted before the beat and is still dirty. The matching store and every store
that precedes it become clean for that byte. A byte that matches no dirty store
but equals the store written last is reported as written twice for one store.
Any other value is reported as written with no matching dirty store, which
covers clean bytes written with their old contents.

A store that a later one has overwritten may still leave the block in a
write-back buffered before the overwrite. Such a byte stays dirty until 20,000
cycles after the later store is known to be performed.

6 Host Writes and System Acquires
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

7 Reset
=======

A reset abandons every outstanding request and drops the dirty bytes held in
the block. The model then clears every line and every pending load. Each line
restarts from the contents of memory at its next access, which hold only the
writes whose B response was given before the reset.

8 History Pruning
=================

A store byte is removed from the load check once it precedes a store of the
weakest floor of every core. That floor is the one a pending load of the core
with the oldest window would see. A record is deleted when no byte of it is
legal for any core and no byte is dirty.

9 Limits
========

The following constraints are not checked by the model:

* orderings between loads of different cores beyond the floors above, which
  the litmus tests cover;
* atomics, which are not yet built;
* the memory contents that a system release must leave, which the release
  tests check;
* outstanding requests that share an id, because the agents never issue them.
