6 Capture Records
=================

6.1 Record format
-----------------

Every mPacket, every line event and every drop marker becomes one record. A
record is a 32-octet header followed by captured data octets, padded with zero
octets to a multiple of 8 octets. Records are placed at 8-octet alignment. The
header is four 64-bit words in little-endian order, so bit 0 of word ``n`` is bit
0 of octet ``8n``. Data octet ``i`` of the mPacket (the first octet after the SMD
or fragment count is octet 0) is record octet ``32 + i``.

The following table gives header word 0, which every record carries.

=======  ========  ==========================================================
Bits     Field     Description
=======  ========  ==========================================================
15:0     LEN       record length in octets, header and padded data
19:16    TYPE      record type (6.2)
21:20    PORT      receive port
25:22    EPOCH     step epoch of the time in word 1, set by the packer
26       LATE      released behind the lane's last time (section 7)
27       UNLOCKED  port time was not locked to the time base at the START
31:28    SOURCE    drop source, for a drop marker only, else 0
45:32    CAPLEN    captured data octets
47:46    reserved  0
63:48    FRAC      fraction of the record time, in 2^-16 ns
=======  ========  ==========================================================

Word 1 holds the nanoseconds of the record time as a 64-bit count. In the ring
it is linear time (section 4). Word 3 is reserved and zero unless the record
type gives it a use.

6.2 Record types
----------------

The following table lists the record types and the time each one carries.

=====  ===========  =====================================================
TYPE   Record       Record time
=====  ===========  =====================================================
0      FRAME        time of the mPacket's first data octet
1      LINE         time of the first word of the line-event run
2      DROP         time of the last record that the marker counts
3      STEP         step instant (section 8)
4      TRIGGER      section 8
5      STOPPED      section 8
15     PAD          section 8
=====  ===========  =====================================================

The following table lists the drop sources of a DROP record.

======  ==========  ===================================================
SOURCE  Name        Records counted
======  ==========  ===================================================
0       RECBUF      dropped by the record builder of port PORT (6.6)
1       STAGING     dropped for lack of staging space (section 8)
2       DMA_ERROR   lost to an AXI error response (section 9)
3       STOPPED     arriving after a triggered stop (section 8)
======  ==========  ===================================================

6.3 Frame records
-----------------

A FRAME record is written for every mPacket that the record builder keeps,
whatever its kind and errors. CAPLEN is the smaller of the wire length and the
port's snap length (SNAP_LEN, limited to 16,344), and the record carries the
first CAPLEN data octets, check octets included when they fall within it. LEN is
``32 + 8 * ceil(CAPLEN / 8)``.

The following table gives word 2 of a FRAME record.

=======  ==========  ========================================================
Bits     Field       Description
=======  ==========  ========================================================
13:0     WIRELEN     data octets received, check octets included
15:14    CHECK       check result: 0 bad, 1 FCS good, 2 mCRC good, 3 none
18:16    KIND        0 express, 1 start fragment, 2 continuation, 3 verify,
                     4 respond, 5 bad SMD
20:19    FRAME       frame number of a start or continuation fragment
22:21    FRAG        fragment count of a continuation fragment
23       CODE_ERR    control character or ``/E/`` inside the mPacket
24       GIANT       closed at the port's maximum length
25       RUNT        shorter than the minimum for its kind
26       FRAG_BREAK  fragment count out of sequence
27       BAD_PRE     preamble octet other than 0x55
28       TRUNC       closed early (6.7), CHECK is then 3
31:29    reserved    0
63:32    SEQ         mPacket sequence number of the port
=======  ==========  ========================================================

The sequence number counts START entries on the port from 0 after a core reset,
modulo 2^32. Every mPacket takes one, including those that are dropped,
filtered or truncated, so a gap in SEQ between two frame records of a port is
the number of mPackets not written between them.

6.4 Line-event records
----------------------

A LINE record is 32 octets long and has CAPLEN 0. It is written for every run of
errors or ordered sets that the receiver reports between mPackets, and the
capture filter never removes it. Bits 1:0 of word 2 hold the line-event kind (0
error run, 1 local fault, 2 remote fault, 3 other ordered set), and bits 31:8
hold the ordered-set data that the receiver reports for the run (section 5).
Other bits of words 2 and 3 are 0.

6.5 Drop markers of the record builder
--------------------------------------

A drop marker with SOURCE 0 counts records that the record builder of port PORT
could not write. It is 32 octets long, with CAPLEN 0 and UNLOCKED 0.

The following table gives words 2 and 3 of this marker.

=====  =======  ===========================================================
Word   Bits     Description
=====  =======  ===========================================================
2      31:0     records dropped
2      63:32    octets dropped, the sum of the dropped records' WIRELEN
3      31:0     SEQ of the first dropped mPacket, or for a line event the
                SEQ that the next mPacket takes
3      63:32    nanoseconds from the first dropped record's time to the
                last one's, saturating at 2^32 - 1
=====  =======  ===========================================================

6.6 Record buffer and drops
---------------------------

Each port's records wait for the record lane in a record buffer of 4,096 words
of 8 octets. Records are placed one after the other in the order of their START
entries and wrap from the last word to word 0. A record's space is freed when
the capture packer has copied it to staging, and a record that is not kept after
all (filtered, or dropped at its end) gives its space back at once.

The free space ``F`` counts the words from the next free word up to the start of
the 8-word line that holds the oldest word not yet freed. With ``H`` the
position of the next free word and ``T`` the position of the oldest word not yet
freed, both counted in words since the core reset, ``F = 4096 - (H - T) - (T mod
8)``, or 0 when that is negative. With ``S`` the snap length in effect (at most
16,344), a record of the current snap length needs at most ``N = 4 + ceil(S /
8)`` words.

The builder keeps or drops each item by the following rules.

* An mPacket is kept at its START entry when no drop marker is pending and
  ``F >= N + 4``. The 4 words are the space kept free for a drop marker.
* A line event is kept when no drop marker is pending, the descriptor queue
  has room and ``F >= 8``.
* A kept mPacket is dropped at its end if the descriptor queue is full then.
  The queue holds four descriptors that wait for their lines to be written or
  for the record lane.
* A dropped record is counted into the pending drop marker, which collects the
  number of records, their WIRELEN, the first SEQ and the first and last
  record times. WIRELEN of an mPacket dropped at its START is added when the
  mPacket ends.

The pending marker is written when ``F >= N + 8`` and the descriptor queue has
room, in a core cycle that either has no mPacket in progress and no entry, or
ends a dropped mPacket (whose WIRELEN the marker then includes). It is not
written earlier than the third core cycle after the last drop. Its time is the
last dropped record's time, so it falls in time order among the port's records.
While a marker is pending, every new mPacket and line event is dropped.

6.7 Truncation, filter and configuration
----------------------------------------

An mPacket is closed as truncated, with TRUNC set and CHECK 3, when its port is
reset while it is in progress, or when 2,305 core cycles pass without an entry
of it (16,384 octets at 8 octets per cycle plus a margin). Its record carries
the octets received until then, so it still appears exactly once. CODE_ERR,
GIANT and RUNT are 0 in a truncated record.

When the port's filter is enabled (FILTER_EN), an mPacket is kept only if it has
at least one error class set in FILTER_MASK, and otherwise it is counted as
filtered and its space is reused. Line events are never filtered. The
following table gives the error classes.

=====  ===========  ===============================================
Bit    Class        Condition
=====  ===========  ===============================================
0      CHK_BAD      CHECK is 0
1      CODE_ERR     CODE_ERR set
2      GIANT        GIANT set
3      RUNT         RUNT set
4      FRAG_BREAK   FRAG_BREAK set
5      BAD_PRE      BAD_PRE set
6      TRUNC        TRUNC set
7      BAD_SMD      KIND is 5
=====  ===========  ===============================================

The filter acts after the space decision, so an mPacket dropped for space is
counted as dropped even when the filter would have removed it.

The snap length, FILTER_EN and FILTER_MASK of a port are applied as section 10
describes. The builder adopts newly applied values at the first START whose
time in ns is at or above the apply key, and uses them for that mPacket. A START
that arrives in the core cycle of the apply, or earlier, uses the previous
values. After a core reset the values present during the reset are in effect
until the first START, which adopts the values then applied.

6.8 Builder counters
--------------------

Each port's record builder keeps the counters below, 32 bits wide and wrapping.

==============  ==========================================================
Counter         Counts
==============  ==========================================================
BLD_RECORDS     records handed to the record lane, drop markers included
BLD_DROPS       records dropped by the builder
BLD_DROP_OCT    WIRELEN of the dropped records, summed
BLD_FILTERED    mPackets removed by the filter
BLD_TRUNCATED   mPackets closed as truncated, kept or not
==============  ==========================================================

Every mPacket and line event that reaches the builder is exactly one of the
following: a record handed to the lane, a dropped record, or a filtered
mPacket.

6.9 Replaced record times
-------------------------

The record builder checks the time of every START and line-event entry of its
port. The time is replaced when either of the following holds:

* Its nanoseconds exceed those of ``T`` by more than the lead bound. This
  happens when the port time has not been acquired since a core reset
  (section 3.4).
* It is below ``P``, comparing all 80 bits. This happens when the port time
  restarted after a port reset, or when a raised LATCOMP moves the stamps of
  later mPackets back.

``P`` is the time that the port's previous START or line event took in the
builder after this rule, whether its record was kept or dropped, and 0 after a
core reset. ``T`` is ``core_time`` in the core cycle before the one in which the
builder takes the entry from the receive FIFO. The replacement time is

``R = max(P, T - A - C)``

where ``T - A - C`` counts as 0 when it is negative. ``C`` is the port's
latency compensation as given to the record lane (section 10.7), as it was two
core cycles before the cycle in which the entry is taken. A replaced START sets
UNLOCKED in its record. The replaced time is used for the record, for a drop
marker that counts it and for the port's bound (section 7).

The following table gives the constants of the rule.

==============  =========  ===================================================
Constant        Value      Reason
==============  =========  ===================================================
Lead bound      1,024 ns   larger than any servo error of an acquired port
``A``           32 ns      above the receive latency from the first octet at
                           the pins to the builder, measured at 18.2 to
                           23.0 ns with LATCOMP 0
==============  =========  ===================================================

A model at the pins can bound ``R`` without the FIFO timing. For an mPacket
whose first data octet is at the pins at core monotonic time ``t``, ``T - A -
C`` lies between ``t - C - 18.9 ns`` and ``t - C - 14.1 ns``, with core time
advancing 2.56 ns per cycle. A replaced time is therefore below the time of
every later mPacket of the port, so an mPacket whose stamp is correct is never
replaced because of an earlier replacement, and the first one after the port
time is acquired again carries its own time. ``R`` is also above the bound of
section 7 for an idle port, so a replaced item is never late.
