14 Rules for Units Not Yet Built
================================

The analysis units are not built in this release. The rules below bind them
when they are, and their tests are listed in the verification plan.

14.1 Event timing
-----------------

The record and event builder emits an event for every received word in which a
comparator, gate or error result is decided, not only at the header and at the
end of the mPacket. An event's time is the time of the octet that decided it. The
event lane and the trigger sequencers accept up to one event per port per core
cycle, so a trigger on a decision in the middle of a 9,216-octet frame fires at
the decision time plus the programmed delay.

14.2 Gate state after a step or list change
-------------------------------------------

The gate mirror computes the list phase, the entry index and the time left in
that entry for the instant of every scheduled step or configuration change
before that instant, and loads them at the instant. A step or change whose time
leaves less than the precomputation time is refused with busy status. No
mPacket after a step or change is annotated from a stale phase.

14.3 Stream table size
----------------------

The stream table holds 16,384 keys with spare slots (two hashed banks of 2,560
four-way rows), so that 4,096 streams can each be identified on all four ports.
A key that finds both buckets full is refused at insertion with an error status,
never later in traffic.
