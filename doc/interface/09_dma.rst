9 Host Ring, Descriptors and Completions
========================================

9.1 Buffers and descriptors
---------------------------

Records reach host memory in buffers. Every buffer of the ring has the size set
in BUF_SIZE (section 12), a multiple of 4 KiB from 4 KiB to 1 MiB. The capture
packer decides where each buffer ends, and the DMA writes exactly the 64-octet
lines that the packer filled for it, from the start of the buffer. A buffer that
closes early (close timer, capture stop, or a record that does not fit) is
therefore written only up to its last line used, and the rest of the host
buffer is left as it was.

Software posts buffers through an on-chip ring of 256 descriptors. A descriptor
holds the 64-bit host address of one buffer, which must be 4 KiB aligned.
Descriptors are written through the indirect window of section 12 and posted by
advancing the producer index DESC_PROD. The DMA takes descriptors in ring order
and advances the consumer index DESC_CONS by one as it takes each. Both indices
count modulo 512, and the ring index is the value modulo 256, so 256 posted
descriptors can be told from none. The number of posted descriptors not yet
taken is (DESC_PROD - DESC_CONS) mod 512, and it must never exceed 256.

A descriptor is taken when the first data burst of a buffer is issued, so the
buffer's data waits in staging until a descriptor is posted. While data waits,
the packer keeps filling staging and drops records when staging is full. A
descriptor should be written before it is posted. A write to a posted descriptor
that has not been taken yet gives the DMA either the old or the new address.

With OVERWRITE set in CTRL, the DMA ignores DESC_PROD and takes the descriptors
in ring order from DESC_CONS without waiting for software, wrapping from index
255 to index 0. Software must therefore write all 256 entries before it sets
OVERWRITE (entries may repeat an address). OVERWRITE is sampled each time a
descriptor is taken, and it also lets completions overwrite entries that
software has not consumed (9.4).

9.2 Data transfer
-----------------

Every write of the DMA is an INCR burst of 64-octet beats (``awsize`` 6) with
``awcache`` 4'b0011, ``awprot`` 0 and ``awlock`` 0. Data bursts use ``awid`` 0
and completion bursts ``awid`` 1.

Line ``k`` of a buffer (counting from 0) is written at the descriptor address
plus 64 x ``k``, with every strobe bit set (for beats after an error response,
see 9.6). A data burst covers one 4 KiB page of
the buffer, lines 64 x ``j`` to 64 x ``j`` + 63, so it never crosses a 4 KiB
boundary. The last burst of a buffer is shorter when the buffer ends inside a
page. A burst is issued when its whole page is committed in staging, or, for
the last page, when the buffer's close is known and its last line is committed.
At most 16 data bursts are outstanding (address issued, response not yet
received). Because every data burst uses one ID, their responses return in
order.

W beats follow the order of the write addresses. The DMA may present a burst's
W beats before the slave accepts its address, and it presents one beat in every
cycle in which the slave asserts ``wready`` while data is at hand.

9.3 Completions
---------------

When every data burst of a buffer has received an OKAY or EXOKAY response, the
buffer is complete, and a 32-octet completion entry is written for it to the
completion ring in host memory. The ring starts at CMPL_BASE (64-octet aligned)
and holds CMPL_SIZE entries, a power of two from 2 to 32,768. Entry ``i`` is at
CMPL_BASE + 32 x ``i``.

The following table gives the layout of one entry. Offsets are in octets, and
multi-octet fields are little endian.

======  =====  ========  ==========================================================
Offset  Bits   Field     Description
======  =====  ========  ==========================================================
0       20:0   OCTETS    octets used in the buffer, from the packer's close
4       31:0   RECORDS   records in the buffer, from the packer's close
8       63:0   FIRST     linear time of the first record, ns
16      63:0   LAST      linear time of the last record, ns
24      7:0    DESC      ring index of the buffer's descriptor
24      8      ERROR     the buffer was stopped by an error response (9.6)
24      9      TIMER     the buffer was closed by the close timer (section 8.2)
24      12:10  CLOSE     close flags 3 to 1 of section 8.2 (bit 10: capture stopped)
24      31     PHASE     1 on the first pass of the ring, toggling on each pass
28      31:0   --        0
======  =====  ========  ==========================================================

Bits not listed are written as 0. TIMER and CLOSE copy the four close flags of
the buffer as section 8.2 gives them.

Completion entries are written in the order in which the buffers were taken,
which is descriptor order. One completion burst carries every complete buffer
whose entry was not yet written, up to 16 entries, and it is split where the
ring wraps and at a 4 KiB boundary. A beat that holds only one entry of the
burst has the strobes of the other half low. At most four completion bursts are
outstanding.

9.4 Completion ring indices
---------------------------

CMPL_PROD and CMPL_CONS count entries modulo 2 x CMPL_SIZE, and the entry index
is the count modulo CMPL_SIZE. The entry written at count ``c`` has PHASE = 1
when ``c`` < CMPL_SIZE and PHASE = 0 otherwise. Software clears the ring memory
to zero before it starts the DMA, and then expects PHASE = 1 for the first pass.

CMPL_PROD advances by the number of entries of a completion burst when the
burst's OKAY response is received. Software advances CMPL_CONS as it consumes
entries. Without OVERWRITE, the DMA writes no entry at a count ``c`` for which
``c`` - CMPL_CONS (mod 2 x CMPL_SIZE) is CMPL_SIZE or more, so complete buffers
wait until software consumes entries. With OVERWRITE set, CMPL_CONS is ignored
and the ring is overwritten in order.

A buffer holds one of 32 places in the DMA from its close or its first burst,
whichever comes first, until its entry has been sent. While all 32 are in use,
no further close is taken, so new data waits in staging.

9.5 Ordering guarantees
-----------------------

Data responses and completion responses may interleave in any order. Software
can rely on the following:

- A completion burst is issued only after the responses of every data burst of
  every buffer it carries have been received, so a buffer's data is in host
  memory when its entry is visible.
- Entries are written in ring order, and each entry lies in one beat, so an
  entry whose PHASE matches the pass is complete.
- Every entry below CMPL_PROD has been acknowledged by the slave. An entry
  beyond CMPL_PROD may already be visible by its PHASE.
- ``dma_buf_done`` and the completion count of the moderation (12.6) follow the
  completion burst's response, never its issue.
- Data of a later buffer may reach host memory before the entry of an earlier
  buffer is written.

9.6 Errors
----------

A data burst whose response is SLVERR or DECERR stops the DMA. In the cycle
after the response, STATUS.ERROR and IRQ_STATUS.ERROR are set, STATUS.ERROR_RESP
holds the response code, and ``dma_running`` is low. The cycle in which the
response is taken is called the error cycle below. No further data burst is issued. The W beats
still owed for bursts already issued are sent. A data beat first presented
after the error cycle carries ``wstrb`` 0, while a beat already presented keeps
its payload until it is accepted. Every outstanding response is awaited.

The buffer of the failed burst is called the failed buffer. Buffers before it
are complete and get their normal entries. The failed buffer gets one entry with
ERROR set, DESC as usual, OCTETS = 4,096 x the number of its data bursts that
preceded the failed burst (whole pages, all acknowledged with OKAY), and every
other field 0. This holds whether or not the failed buffer's close had been
taken. Buffers after the failed buffer get no
entry. A buffer with ERROR set counts as not done. The packer counts every
record of it, and of every later buffer, as dropped, and the drop marker that
follows the restart covers them. Software must therefore take no record from a
buffer whose entry has ERROR set, and OCTETS only shows how much of it reached
host memory.

A completion burst whose response is an error also stops the DMA, with
STATUS.ERROR_CMPL set. No further completion burst is issued, CMPL_PROD stops,
and the responses of bursts still outstanding are awaited and ignored. Entries
at and after CMPL_PROD are not valid even where their PHASE matches, so
software must clear the ring memory and issue CLEAR before it restarts.

Once every response has been received, every owed W beat sent, every entry up
to the failed buffer written (or completions stopped by a completion error) and
every ``dma_buf_done`` pulse given, the DMA pulses ``dma_error`` once.
STATUS.HALTED is set in the next cycle. DESC_CONS is then set back to
the descriptor after the last buffer whose entry was acknowledged, so every
descriptor below DESC_CONS has exactly one acknowledged entry. While HALTED is set, the
DMA frees every committed staging line without writing it and takes and
discards every buffer close. A later error response
leaves ERROR_RESP and ERROR_CMPL as they are. A data burst that fails after the
first error changes nothing, and a completion burst that fails then is not
acknowledged and stops further completion bursts.

RESTART (CTRL bit 8) is obeyed only while HALTED is set. It clears ERROR,
ERROR_CMPL and HALTED, and ``dma_running`` rises again in the next cycle if RUN
is set. The next buffer takes the descriptor at DESC_CONS.

9.7 Stopping
------------

Clearing RUN lowers ``dma_running`` in the next cycle, and the packer closes its
open buffer (section 8.2). The DMA keeps writing every committed line and every
buffer close it receives, as long as descriptors are posted, so no committed
record is lost. STATUS.IDLE is set when staging holds no committed line, no
buffer is in progress, no burst or entry is outstanding and no ``dma_buf_done``
pulse is owed.

9.8 Reset
---------

A core reset clears every register of section 12 to its reset value and
abandons every burst in flight. The AXI interconnect shares the core reset.
From the first clock edge with reset asserted until reset ends,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, the staging read request
and the register acknowledge are low, and no buffer close is taken. The
descriptor ring memory is not cleared, and its entries must be written again. A
register access or a buffer close presented in the first cycle after reset ends
is served.

9.9 Throughput
--------------

The DMA presents one W beat in every cycle in which ``wready`` is high while
staging data is at hand, and it issues the next data burst without waiting for
earlier responses, up to the limit of 16. Completion bursts take a few W beats
between data bursts.

The following table gives the figures measured by the unit testbench on seeds
1 to 3, with 4 KiB buffers filled to the end, a slave that accepts 80% of
address and data beats, and every write response returned 2 us after the
burst's last beat.

================================================  ====================
Measurement                                       Result
================================================  ====================
data written, staging offering a line per cycle   157.6 to 158.8 Gb/s
buffers completed                                 4.80 to 4.83 M/s
data bursts outstanding, highest                  16
staging-full cycles at 114 Gb/s offered           0
================================================  ====================
