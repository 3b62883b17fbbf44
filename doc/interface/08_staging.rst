8 Host Buffers and Markers
==========================

8.1 Packing
-----------

The capture packer takes records from the record lane in lane order (section 7)
and places them one after the other in host buffers. Every host buffer of the
ring has the same size, ``B`` = BUF_SIZE x 4,096 octets (BUF_SIZE 1 to 256,
section 12). Records start at a multiple of 8 octets from the start of the
buffer and follow each other with no gap. A record is never split and never
crosses the end of a buffer. Records are counted in 8-octet words below, and a
64-octet line is 8 words.

As a record is copied, the packer writes three header fields and leaves the
rest of the record as the builder wrote it:

* EPOCH is the packer's current step epoch (8.5).
* LATE is the late flag of the lane item (section 7).
* Word 1 and FRAC hold the record time converted to linear time, which is the
  item's monotonic time plus the current step offset, both as
  ``{ns[63:0], frac[15:0]}`` and added modulo 2^80.

The record time used is the lane item's time, so a late record carries the
raised time that the lane gave it.

The packer also writes records of its own, which are listed in 8.3. Each record
that the packer writes or copies has a time, and the close of a buffer (8.2)
reports the linear nanoseconds of the first and last of them. PAD records have
no time and are not counted as records anywhere.

The packer reads each record from its record buffer by 64-octet line, one line
per core cycle, and writes staging at 64 octets per core cycle. Records of 104
octets are therefore placed at up to 0.4 per core cycle (130 Gb/s), against the
0.375 per cycle that four ports of 65-octet frames with a 128-octet snap need.

8.2 Buffer close
----------------

A buffer is open from its first record until it is closed. It is closed in the
following cases, checked in this order before each record is placed:

1. Capture stops (8.6) while the buffer is open.
2. The close timer expires. The timer starts when the first record is placed in
   the buffer and expires CLOSE_TIMEOUT core cycles later (section 12).
   CLOSE_TIMEOUT 0 disables the timer. The buffer is closed before the next
   record is placed. While no record arrives and the close can be made
   (8.4), the close reaches the DMA between CLOSE_TIMEOUT and
   CLOSE_TIMEOUT + 16 core cycles after the record lane handed over the
   buffer's first record.
3. The buffer is full (exactly ``B`` octets used).
4. The next record to be placed, marker or copied record, does not fit in the
   rest of the buffer.

To close a buffer, the packer writes a PAD record from the end of the last
record to the end of its 64-octet line, unless that record already ends on a
line boundary. The buffer then holds ``n`` whole lines, and its close reports
the values in the following table to the DMA, which writes exactly these ``n``
lines to the host buffer and nothing beyond them. The next buffer starts on the
next staging line, so no host buffer is padded to its end.

==========  ===================================================================
Value       Description
==========  ===================================================================
lines       ``n``, the lines used, 1 to ``B`` / 64
octets      64 x ``n``
records     records in the buffer, PAD records excluded
first       linear time of the first record, ns
last        linear time of the last record, ns
flags       bit 0: closed by the timer, bit 1: closed because capture stopped,
            bits 3:2: 0
==========  ===================================================================

An empty buffer is never closed. A close caused by the timer has flag bit 0
set even when the next record would not have fitted either.

8.3 Records written by the packer
---------------------------------

The packer writes PAD records, staging drop markers, stop and DMA error drop
markers, and time-step markers. Word 0 follows 6.1 with PORT 0, LATE 0,
UNLOCKED 0 and CAPLEN 0. Every marker is 32 octets long.

The following table gives the PAD record.

======  =====================================================================
Word    Content
======  =====================================================================
0       LEN = 8 x the number of words to the end of the line (8 to 56), TYPE
        15, every other bit 0
1 to 6  0, as many words as LEN gives
======  =====================================================================

The following table gives the drop marker written by the packer (TYPE 2). Its
time is the last counted record's time, and EPOCH is that record's epoch.

======  =======  ============================================================
Word    Bits     Content
======  =======  ============================================================
0       31:28    SOURCE: 1 staging, 2 DMA error, 3 stopped
0       63:48    FRAC of the last counted record's linear time
1       63:0     linear time of the last counted record, ns
2       31:0     records counted
2       63:32    octets counted, the sum of the counted records' LEN
3       63:0     linear time of the first counted record, ns
======  =======  ============================================================

The following table gives the time-step marker (TYPE 3). EPOCH is the new
epoch.

======  =======  ============================================================
Word    Bits     Content
======  =======  ============================================================
0       63:48    FRAC of the step instant in linear time of the new epoch
1       63:0     step instant in linear time of the new epoch, ns (the STEP
                 item's monotonic time plus the new offset)
2       63:0     offset change, new offset minus old offset, in signed ns
                 (bits 79:16 of the 80-bit difference)
3       63:0     0
======  =======  ============================================================

TRIGGER (4) and STOPPED (5) records are not written in this release, because
the trigger sequencers are not built.

8.4 Staging, closes and drops
-----------------------------

Staging holds 4,096 lines. The DMA frees lines as it writes them. With ``U``
the staging lines from the DMA's free pointer up to and including the line that
holds the last word placed, a record of ``L`` words is admitted to staging when

    ``U + ceil(L / 8) + 1 + m <= 4,095``

where ``m`` is 1 while a drop marker is pending and 0 otherwise. The term 1
keeps one line for a drop marker, so a marker never waits for space. ``U`` is
taken with the DMA's free pointer as it stood one core cycle before the
decision.

The packer keeps the record count, octets and first time of every buffer that
is closed and whose completion has not been written, so that a DMA error can
count them (8.6). This close table holds 64 buffers. At most one close is on
its way to the DMA, so a close can be made only when the close table has room
and the DMA has taken the previous close. A close that cannot be made is
blocked when the close table holds 64 buffers, or when the previous close was
made more than 512 core cycles before the decision and the DMA has still not
taken it.

A record needs a close when the open buffer must be closed before the record
is placed (8.2). This is the case when capture has stopped, the close timer
has expired or the buffer is full, and when the record does not fit in the
rest of the buffer, counting the 4 words of a pending staging marker that
would be written ahead of it.

A record is dropped whole when any of the following holds at its decision:

* The record is longer than ``B``.
* Staging does not admit it.
* It needs a close and the close is blocked.
* Capture has stopped or the DMA has reported an error (8.6).

A record that needs a close which cannot be made, but is not blocked, waits in
the record lane, at the latest until 513 core cycles after the previous close
was made. A buffer that is due to close is closed at the first
decision at which the close can be made, whether or not a record is waiting.
A record is never dropped for lack of a posted host buffer, because buffers
are posted and written after their data is in staging.

A dropped record has its record buffer space freed in order as if it had been
copied, and is counted into the pending drop marker, which collects the count,
the octets, the time of the first and of the last dropped record and a source.
Every drop in this section counts with SOURCE 1 unless capture has stopped or
the DMA has reported an error. A pending staging marker (SOURCE 1) is written
just before the next record that is neither dropped nor waiting, and only
then. It is placed under the rules of 8.1 and 8.2, so it may close the current
buffer. A time-step marker is admitted, waits and is dropped like a copied
record of 4 words.

8.5 Time steps
--------------

A STEP item from the record lane makes the packer take the new epoch and offset
from the time base and acknowledge the step once. Every record after the STEP
item in lane order carries the new epoch and is converted with the new offset.
The time-step marker is placed in lane order, after every record below the step
instant and before every record at or above it.

8.6 Capture stop and DMA errors
-------------------------------

Capture runs while the capture enable (CAPTURE_CTRL bit 0, section 10) is set
and the DMA is running (section 9). When
it stops, the open buffer is closed with flag bit 1, and every record that
arrives is dropped into the pending marker with SOURCE 3. When that close
cannot be made at once (8.4), records that arrive meanwhile are dropped in
the same way, and the close is made as soon as it can be. A pending staging
marker is merged into this marker. When capture runs again, the marker is
written at once as the first record of the next buffer, before any later
record.

A stop that ends before the close could be made (for example while the
packer's operation queue is full) still closes the open buffer with flag bit 1,
and nothing more is placed in that buffer. A marker with SOURCE 2 or 3 is
therefore always the first record of its buffer and never closes one.

An AXI error response (section 9) stops the DMA. The packer then counts every
record of every buffer whose completion has not been written, and every record
of the open buffer, as dropped with SOURCE 2. It stops committing lines, takes
no more records into staging, and drops every arriving record into the same
marker. Once the DMA has freed every committed line, staging restarts at the
first line after them with no buffer open. When capture runs again, the marker
is written as the first record of the new buffer. A merged marker carries
SOURCE 2 if any of its records was lost to an error, else 3 if any was dropped
while stopped, else 1.

8.7 Modes
---------

The following table gives the capture modes (CAPTURE_CTRL bits 5:4, section
10).

=====  ==================  ==============================================
MODE   Name                Behaviour in this release
=====  ==================  ==============================================
0      continuous ring     as described in this section
1      triggered stop      as continuous, because the trigger sequencers
                           are not built
2      filtered            as continuous, the record builders filter
3      reserved            as continuous
=====  ==================  ==============================================

8.8 Counters
------------

The packer keeps the 32-bit wrapping counters in the following table. They are
read at the offsets given in section 10.

=================  ============================================================
Counter            Counts
=================  ============================================================
PK_RECORDS         records placed in staging, copied and markers, PAD excluded,
                   including those later lost to a DMA error
PK_DROPS           records dropped (8.4, 8.6), DMA error losses included
PK_DROP_OCTETS     LEN of the dropped records
PK_MARKERS         drop and time-step markers placed
=================  ============================================================

8.9 Order where events meet
---------------------------

Lane items are handled one at a time in lane order. Before each item, the
packer first closes the open buffer if capture has stopped or the timer has
expired or the buffer is full, then writes a pending stop or DMA error marker,
then decides on the item. When a due close cannot be made, the item is dropped
if the close is blocked and waits otherwise (8.4). A close, a pad and a marker
take one decision each, so they are placed in that order ahead of the item. A
change of the capture enable, BUF_SIZE or CLOSE_TIMEOUT takes effect at the
next decision, and BUF_SIZE must only be changed while capture is stopped and
no buffer is open.

8.10 Reset
----------

A core reset empties staging and discards every pending marker, count and
buffer close. The packer then starts at epoch 0 and offset 0 with no buffer
open, and its counters read 0. It takes no lane item while in reset, and takes
one in the first core cycle after the reset ends. The receive resets do not
reach the packer.
