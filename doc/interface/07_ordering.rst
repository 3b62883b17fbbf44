7 Record Ordering
=================

7.1 Order of the ring
---------------------

Records from the four ports enter the ring in order of their key. The key of a
record is its monotonic time (section 4) followed by its port number, so records
never decrease in monotonic time and records with equal times are placed in
ascending port order. Within one step epoch the linear time written in the
record header differs from the monotonic time by a constant, so the ring is also
non-decreasing in linear time between two time-step markers.

A time-step marker has the key of the step instant in monotonic time, placed
ahead of port 0. It therefore follows every record whose monotonic time is below
the step instant and precedes every record at or above it. Exactly one marker is
written for each step.

The order is fixed by the keys alone, with the one exception of late items
(7.5). Two records of one port can have equal times (a drop marker takes the
time of the last record it counts), and they keep the order in which the port
delivered them.

7.2 Release rule
----------------

The record lane keeps one descriptor queue per port, in arrival order. The
descriptors of one port arrive in non-decreasing time. At each decision the lane
takes the item with the lowest key among the queue heads and the pending step,
and releases it once both of the following hold:

1. The delayed core time is at or after the item's time plus ``D_rec``.
2. Every port without a queued descriptor has a bound above the item's key. A
   bound ``B`` is above the key ``(t, p)`` when ``B > t``, or when ``B = t`` and
   the port's number is above ``p``. A step is ahead of every port, so for a
   step ``B >= t`` is enough.

A port's bound is a strict lower bound on the time of every descriptor the port
will still deliver. While the port is receiving an mPacket, or holds a record
not yet handed over, the bound is the first-octet time of that mPacket. When the
port is idle, the bound is the delayed core time minus the port's lag. A
descriptor that is handed over reaches the head of its queue in the next cycle,
unless older descriptors are queued ahead of it.

The delayed core time is ``core_time`` as it was five core cycles before the
cycle in which the item is presented. It is monotonic, because ``core_time``
never steps. The lag of port ``p`` is its latency compensation (unsigned 16.16
ns) plus ``L_pipe`` and ``L_servo``. The latency compensation is the port's
applied LATCOMP, except while an apply settles, when it is the larger of the old
and the new LATCOMP (section 10.7). The bound therefore stays below every
mPacket that the port stamped with the old value.

The following table gives the constants of the release rule.

==============  ============  ================================================
Constant        Value         Reason
==============  ============  ================================================
``D_rec``       128 ns        event lane latency to the packer (87 ns with
                              LATCOMP at zero) with margin, so trigger and
                              marker notices reach the packer first
``L_pipe``      64 ns         receive pins to the record builder (18 core
                              cycles, 46.08 ns) with margin
``L_servo``     16 ns         port time error against core time, locked or
                              not yet locked
Core delay      5 cycles      delayed core time behind ``core_time``
Queue depth     1,024         descriptors per port, plus two at the head
Rate            1 per 2       items per core cycle, sustained
==============  ============  ================================================

``D_rec`` covers the event lane only while LATCOMP stays below 41 ns, because
the compensation moves an event's time back from its arrival at the pins.

The queue holds as many descriptors as the smallest possible records (32
octets) fill in the 32 KiB record buffer, so it fills no earlier than the
buffer. A record that finds the queue full is dropped and counted in the port's
BLD_DROPS (section 10), like a record that finds the buffer full.

7.3 Wait
--------

The wait of an item is the time from its own time to the first cycle in which
it is presented to the capture packer. An item waits at least ``D_rec``. It waits longer only while
another port is receiving an mPacket that started before it, until that
mPacket's descriptor is handed over, or while an idle port's bound is below it,
which lasts at most that port's lag.

With the packer ready and no backlog in the lane, the wait is at most
``D_rec`` + ``T_max`` + ``L_max`` + 8 core cycles. ``T_max`` is the duration of
one maximum-length mPacket (9,216 octets, 2,949.12 ns from first to last octet)
and ``L_max`` is the largest lag of the four ports. A silent port never holds
the lane for longer than its lag. With LATCOMP at zero its lag (80 ns) is below
``D_rec``, so it adds no wait at all.

7.4 Steps
---------

For every step that the time base applies (section 4), the lane inserts one
STEP item whose time is the step instant in monotonic time. The packer writes
the time-step marker when it takes the item. The item is released by the rule
of 7.2 with the key of 7.1. A step scheduled after its own instant has passed
can find its key already below the lane's last key (7.5). Its STEP item is then
released at once as a late item, and the marker follows records at or above the
step instant.

7.5 Late items
--------------

The lane's last key is the key of the last item released that was not late. It
is zero after reset. An item whose key is below the last key is late. A late
item is released at once, ahead of the checks of 7.2, with its time raised to
the time of the last key and the late flag of its record header (section 6)
set. The last key is not changed by a late item, and the ring stays
non-decreasing in time.

A descriptor is late only when its port broke its bound, for example while its
time servo is not yet locked. An apply that lowers or raises LATCOMP makes no
descriptor late. The late counter MERGE_LATE (section 10) counts every late item, records and steps
alike. It is 32 bits wide, wraps, and is cleared by the core reset. In normal
operation it stays at zero.

7.6 Reset
---------

A core reset empties every queue and clears the last key and the late counter.
The records waiting in the lane at that moment are lost together with the
record buffers and the counters, and a STEP item not yet released is dropped.
The lane accepts no descriptor during the reset and accepts one in the first
cycle after it.
