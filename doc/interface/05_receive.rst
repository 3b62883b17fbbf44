5 Receive Interface
===================

Each port receives one 64-bit 25GMII word and its eight control bits in every
cycle of its receive clock. Octet lane ``i`` is ``rx_data[8i+7:8i]`` and
``rx_ctrl[i]`` is high when that lane holds a control character. Lane 0 is the
first octet on the wire. The receiver delineates mPackets, classifies them,
checks their CRC, timestamps their first data octet and reports errors and line
events. Nothing on the receive interface can be refused or delayed, and the
receiver keeps up with a word in every cycle.

5.1 Control Characters
----------------------

The following table lists the control characters that the receiver
distinguishes. Any other octet with its control bit set is an unexpected
control character.

==========  ======  ====================================================
Character   Code    Use
==========  ======  ====================================================
``/I/``     0x07    idle
``/S/``     0xFB    start of an mPacket, on any lane
``/T/``     0xFD    end of an mPacket
``/E/``     0xFE    error
``/Q/``     0x9C    first octet of a sequence ordered set, lane 0 or 4
==========  ======  ====================================================

5.2 mPacket Delineation
-----------------------

An mPacket begins with ``/S/`` on any lane. Its header is always eight octets,
the ``/S/`` and the seven octets after it, so that its first data octet is the
eighth octet after the ``/S/``. The data octets run up to the character that
ends the mPacket, which is the first ``/T/`` or ``/S/`` after the header. The
header is not searched for ``/T/`` or ``/S/``. The last four data octets are
the check octets, and the length of an mPacket is its number of data octets,
check octets included.

The header layout depends on the kind of mPacket, as the following table
shows. Octet 0 is the ``/S/``.

===================================  =============  ============  ============
mPacket                              Octets 1 to 5  Octet 6       Octet 7
===================================  =============  ============  ============
express, start, verify, respond      0x55           0x55          SMD
continuation                         0x55           SMD-C         fragment
                                                                  count
===================================  =============  ============  ============

Back-to-back mPackets are received with any gap of one word boundary or more,
that is with the ``/T/`` in one word and the next ``/S/`` in a later word, on
any lanes.

A ``/S/`` that lies in the same word as the end of the preceding mPacket A,
after it, is accepted only when that end is on a lane below the lane of A's own
``/S/``. The end of A is the lane of its ending ``/T/`` or ``/S/``, or for a
giant the lane of the first octet after the cut (5.6). A ``/S/`` that is not
accepted starts nothing, and the receiver is between mPackets from the next
word on. When a ``/S/`` inside an mPacket ends it, that ``/S/`` starts the next
mPacket under the same rule.

5.3 Classification
------------------

The SMD octet (octet 7) and, for a continuation, the SMD-C octet (octet 6) and
the fragment-count octet (octet 7) are classified through the port's code
table of 16 octets. The following table gives its entries and their reset
values, which are the values of IEEE 802.3br.

==========  ========================  ======================
Entry       Meaning                   Reset value
==========  ========================  ======================
0           SMD-E                     0xD5
1 to 4      SMD-S0 to SMD-S3          0xE6, 0x4C, 0x7F, 0xB3
5 to 8      SMD-C0 to SMD-C3          0x61, 0x52, 0x9E, 0x2A
9           SMD-V                     0x07
10          SMD-R                     0x19
11 to 14    fragment count 0 to 3     0xE6, 0x4C, 0x7F, 0xB3
15          unused                    0x00
==========  ========================  ======================

With preemption handling off, an mPacket is express when octet 7 equals entry
0, and bad SMD otherwise.

With preemption handling on, the receiver compares in the following order, and
where several entries of one group match, the lowest entry wins.

#. Octet 6 against entries 5 to 8. On a match the mPacket is a continuation
   with frame number 0 to 3 from the entry. Its fragment count is 0 to 3 from
   the match of octet 7 against entries 11 to 14. A continuation whose octet 7
   matches none of them is bad SMD.
#. Octet 7 against entry 0 (express), entries 1 to 4 (start, frame number 0 to
   3 from the entry), entry 9 (verify) and entry 10 (respond), in that order.
#. Otherwise the mPacket is bad SMD.

The frame number and fragment count are reported as 0 where the kind does not
define them. Octets 1 to 6 of every mPacket that is not a continuation, and
octets 1 to 5 of a continuation, must be 0x55, or the mPacket is flagged bad
preamble. It is still delivered. A header octet with its control bit set is
classified by its code and also sets the code error flag (5.6).

5.4 Check Octets and CRC
------------------------

The CRC is CRC-32 of IEEE 802.3, reflected, with an initial value of all ones
and a final inversion, so that ``crc(x)`` equals zlib's ``crc32(x)``. The check
octets are read as a little-endian 32-bit number ``C`` (the first check octet
is bits 7:0). With ``X`` the covered octets, the check result of an mPacket is
as follows.

==========  =============================================================
Result      Condition
==========  =============================================================
FCS         ``C == crc(X)``
mCRC        ``C == crc(X) ^ 0x0000FFFF``
bad         neither
none        fewer than four data octets (no check possible)
==========  =============================================================

For an express, verify, respond or bad-SMD mPacket, ``X`` is its own data
octets without the check octets. For a preemptable frame, ``X`` is every data
octet of the frame so far, that is the data octets of its start fragment and of
each continuation, without the check octets of any of them. The receiver keeps
one open preemptable frame with its frame number, its expected fragment count
and its running CRC, and updates it at the end of every start and continuation
mPacket, as follows.

* A start or continuation that ends with result mCRC leaves its frame open,
  with its own frame number. The expected fragment count becomes 0 after a
  start and ``(count + 1) mod 4`` after a continuation.
* Any other result closes the open frame.
* A start always begins a new frame, so a frame that was open is abandoned.

A continuation resumes the open frame when one is open, its frame number
matches and its fragment count equals the expected count. Otherwise it is
flagged fragment break, and its ``X`` is its own data octets alone. Express,
verify, respond and bad-SMD mPackets between fragments leave the open frame as
it is. An mPacket that adopts a configuration with preemption handling off
closes the open frame.

5.5 Timestamps
--------------

The timestamp of an mPacket is the time of its first data octet in port time,
as an 80-bit value of 64-bit nanoseconds and a 16-bit fraction in units of
2^-16 ns. With ``T`` the port time (``time_ns``, ``time_frac``) present in the
receive cycle in which the word holding the ``/S/`` is at the pins, ``L`` the
``/S/`` lane and ``K`` the latency compensation, it is as follows.

``timestamp = T + O[L + 8] - K``

``O[p]`` is ``p x 0.32 ns`` rounded to the nearest 2^-16 ns, as the following
table lists. The arithmetic is exact on 80 bits, modulo 2^80.

===  =======  ===  =======  ===  =======  ===  =======
p    O[p]     p    O[p]     p    O[p]     p    O[p]
===  =======  ===  =======  ===  =======  ===  =======
0    0        4    83886    8    167772   12   251658
1    20972    5    104858   9    188744   13   272630
2    41943    6    125829   10   209715   14   293601
3    62915    7    146801   11   230687   15   314573
===  =======  ===  =======  ===  =======  ===  =======

The mPacket is flagged time unlocked when ``time_locked`` is low in the cycle
in which its ``/S/`` word is at the pins.

5.6 Errors
----------

The following table lists the flags reported at the end of every mPacket. They
are independent of each other and of the check result.

================  ==============================================================
Flag              Condition
================  ==============================================================
runt              length below 64
giant             more data octets than the maximum length
code error        a control character among header octets 1 to 7 or among the
                  delivered data octets, including ``/E/``, or the mPacket
                  ended with a ``/S/``
bad SMD           kind bad SMD (5.3)
bad preamble      a preamble octet other than 0x55 (5.3)
fragment break    a continuation that does not resume the open frame (5.4)
================  ==============================================================

A giant is cut at exactly the maximum length, which is then its length. Its
last four delivered octets are its check octets. The receiver discards the
rest of it up to the next ``/T/`` or ``/S/``, and that ``/S/`` starts a new
mPacket. A ``/T/`` or ``/S/`` after the cut does not set the code error flag.
The maximum length takes values from 64 to 16,383, and a programmed value
below 64 acts as 64.

5.7 Line Events
---------------

A word is examined for line events when the receiver is between mPackets at
its first lane and the word holds no ``/S/``. Every other word ends a run. An
examined word is classified as follows, lanes 0 to 3 and lanes 4 to 7 being
its two halves.

* A half is an ordered set when its first lane holds ``/Q/`` and its other
  three lanes hold data octets.
* The word is an error word when it holds a control character other than
  ``/I/``, ``/T/`` or the ``/Q/`` of an ordered set. The event lane is the
  lowest such lane.
* Otherwise, when it holds an ordered set, its kind follows from the first one
  (lane 0 before lane 4). The ordered-set data is lane 1 in bits 7:0, lane 2
  in bits 15:8 and lane 3 in bits 23:16, counted from the ``/Q/``. Data
  0x010000 is a local fault, 0x020000 a remote fault, and any other data is
  another ordered set. The event lane is the lane of the ``/Q/``.
* Otherwise the word is neutral, and it ends a run.

A run starts at an error or ordered-set word whose kind and data differ from
those of the run in progress, if any. The receiver reports one line event at
the start of every run, with its kind, the ordered-set data (zero for an error
run) and the time ``T + O[lane] - K`` of its word and event lane. Words of the
same kind and data continue the run silently.

5.8 Port Configuration
----------------------

The following table lists the fields of the port configuration that the
receiver uses.

=======================  ======================================================
Field                    Use
=======================  ======================================================
enable                   when clear, the port reports nothing
preemption               preemption handling (5.3)
maximum length           giant threshold in octets (5.6)
latency compensation     ``K``, unsigned 16.16 ns
code table               16 octets, entry 0 in the lowest octet (5.3)
key                      activation time, ns
=======================  ======================================================

A port whose enable bit is clear reports nothing but still receives, so its
open preemptable frame, its line-event runs and the adoption of new words go on
as described here.

A new configuration word is delivered to the receive domain with a pulse. The
receiver holds it as pending and adopts it for the first mPacket whose
timestamp in ns, computed with the pending word's own latency compensation, is
at or above the key (key 0 adopts it at the next mPacket). That mPacket and
every later one use the whole new word, and the pending word is then cleared.

A new word replaces a pending word that has not been adopted. The receiver
judges each mPacket against the pending word four cycles after its ``/S/``
word was at the pins. For a word delivered in cycle ``r``, an mPacket whose
``/S/`` word is at the pins in cycle ``r - 3`` or later is judged against the
new word, one at ``r - 5`` or earlier against the word it replaced, and one at
``r - 4`` adopts neither.

A line event is compensated with the latency compensation in use by the last
mPacket received before its word, or by the reset values when there is none.

After a reset of the receive domain the port is disabled, with preemption off,
a maximum length of 9,216, no latency compensation and the code table at its
reset values, until an mPacket adopts the first configuration word. The first
word after the reset is adopted by the next mPacket whatever its key, because
the port time restarts from 0 and is not related to the core time until the
servo acquires it. After a reset of the receive domain alone, the last word
delivered before the reset is delivered again in the second receive cycle after
it ends (``r`` = 1), so an mPacket in the first cycle after the reset is received
with the configuration that was in use. The newest word follows when the
crossing has completed, and is adopted by its key. After a core reset the
crossing delivers only the newest word, which carries the register reset values
(section 10.4), so the port is then disabled until software applies its
configuration again.

5.9 Resets and Flushes
----------------------

A reset of the receive domain abandons the mPacket in progress, closes the open
preemptable frame and ends any line-event run. An mPacket whose ``/S/`` word is
at the pins in the first cycle after the reset ends is received normally.

While the receive FIFO is closed (during a reset of either domain, section 3.3),
the receiver writes nothing. An mPacket that was not whole when the
FIFO closed delivers nothing more, and the core side closes it as truncated.
An mPacket that started while the FIFO was closed is not delivered at all, and
reception resumes with the next mPacket. The receiver keeps its own state
(configuration, open preemptable frame) through a flush.

5.10 Latency
------------

The receiver hands the start of an mPacket to the core side six receive cycles
after its ``/S/`` word is at the pins, and the end of an mPacket, with its
check result and flags, at most six receive cycles after the word that holds
its last octet or its ending character. A line event follows its word by six
receive cycles.
