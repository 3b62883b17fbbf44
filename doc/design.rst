=================================
Islander-TSN Microarchitecture
=================================

1 Design
========

The block is built from one receive pipeline per port in its own receive clock
domain, a time base, and a core-clock capture path. The units and the top-level
wiring are in ``rtl/isl_tsn_analyzer.v``. Each port's core-clock units (header
parser, gate mirror, preemption tracker, event builder and record builder) are
wired in ``isl_port_pipe``, and the shared event path after them (trigger
inputs, event lane, FRER, statistics, correlator and trigger sequencers) in
``isl_analysis``. Shared widths, fields and codes are in
``rtl/include/isl_defs.vh``, and every unit takes its field positions from there.

This document states the contract of every internal interface. A unit may be
rebuilt freely behind its contract.

2 Conventions
=============

2.1 Clocks and resets
---------------------

Every flop resets synchronously from the ``rst_n`` of its own domain, which
``isl_reset_sync`` produces. ``rst_n`` is active low. Control state is reset.
Data registers that are qualified by a reset valid flag need no reset.

The five clocks are asynchronous to each other. The constraints give every
path from one clock to another a maximum delay of one period (2,560 ps), with
clock latency ignored, and check no hold on it. The bits of a gray-coded
pointer, a held bus word or a FIFO word therefore reach the far side within
one period of each other. No clock-group cut is set, because it would remove
these bounds.

2.2 Handshakes
--------------

A ``valid``/``ready`` pair transfers one item in every cycle in which both are
high. Once ``valid`` is high it stays high, with its data stable, until the
transfer. A ``valid`` without a ``ready`` is a one-cycle pulse that the receiver
must take.

2.3 Time
--------

``core_time`` is the monotonic time of the current core cycle as
``{ns[63:0], frac[15:0]}``, with the fraction in units of 2^-16 ns. It never
steps. Every time carried between units inside the core domain is monotonic time
in this form. Linear time (PTP time as a nanosecond count) is monotonic time plus
the offset of the epoch, and only the capture packer converts to it, as records
leave for the ring.

2.4 Configuration apply
-----------------------

Run-time configuration reaches the core units as level signals ``cfg_*``,
with a pulse ``cfg_apply`` and a key ``cfg_key`` (monotonic ns). The values
are stable from one ``cfg_apply`` to the next, and two pulses are at least
the settling time of the interface specification (10.7) apart.

The register block numbers the applies with a 2-bit tag (``cfg_tag``), 1 for
the apply after reset and one more for each apply after it, and the tag travels
in every port configuration word. The receiver alone decides which word each
mPacket and line event uses (3.2) and writes that word's tag into the receive
entry. The entries of an mPacket carry the tag of its START.

Every core unit that uses applied values keeps two banks of them, and each
apply fills the bank that the one before it did not (``isl_cfg_bank``). One tag
gate per port (``isl_cfg_tag_gate``), at the FIFO read of the port pipeline,
keeps the tags of the last two applies and turns the tag of each entry into
the bank that holds its apply, in ``ISL_RXE_BANK``. A tag of neither apply is
stale, which only a receive clock cut or a port reset spanning two applies
gives. It takes the current bank, and its START is marked unlocked. No core
unit compares a time with the key.

The header parser, the preemption tracker and the record builder select the
bank of each START and keep it for the rest of the mPacket. The parser selects
in each of its three stages, one, two and three cycles after the take, and
fills the banks of stages two and three one and two cycles after the apply.
The record builder carries the bank beside its delay line and loads the snap
length, the space need and the filter settings of that bank at every START.
After a core reset both banks hold the reset values. The gate mirror has no
shadowed setting.

The latency correlator keeps two banks of its roles, methods and settings as
well. The event builder copies the bank of each mPacket's START into its end
event (``ISL_EV_BANK``), which the event lane passes on unchanged, and the
correlator judges each frame end wholly under that bank. Its operations carry
the bank to the lanes, which take the timeout and histogram settings from it,
and a scrub takes the bank of the last apply.

An entry with a new tag reaches the gate at least nine cycles after the apply
pulse, through the configuration crossing, the receiver and the FIFO, and
every bank is filled two cycles after it, so no item meets a bank before it is
filled. Settling (Interface Specification, section 10.7) keeps an apply from
refilling a bank while an item of its apply is still in a FIFO, a pipeline or
the event lane.

3 Receive side
==============

3.1 Receive entries
-------------------

``isl_rx_port`` writes at most one entry per receive cycle into the receive
FIFO. An entry is ``ISL_RXE_W`` bits wide, with the apply tag (2.4), a type, a
64-bit payload and a 42-bit control field.

The following table lists the entry types.

=========  ===========================================  ======================================
Type       Payload                                      Control
=========  ===========================================  ======================================
START      first-octet time, ns                         fraction, kind, frame and fragment
                                                        numbers, fragment break, bad preamble,
                                                        time unlocked, preemption mode, code
                                                        error among header octets 1 to 7
DATA       up to eight data octets, first in [7:0]      octet count, last flag, the entry's
                                                        own code error and the octet of the
                                                        first one (``ISL_RXD_WCODE``,
                                                        ``ISL_RXD_WCODE_OCT``), and on the last
                                                        entry the check result, code error,
                                                        giant, runt and the mPacket length
LINE       first time of the run, ns                    fraction, line-event kind, ordered-set
                                                        data
=========  ===========================================  ======================================

Every mPacket is one START entry and one or more DATA entries, the final one
flagged last. Every DATA entry but the last carries eight octets. The last may
carry none, for an mPacket that ends with its header. The check octets are the
last four data octets, and the length on the last entry counts them. The time in
START is the compensated first-octet time in port time, which the servo keeps
equal to core monotonic time. A LINE entry is written when a run of errors or
ordered sets starts, between mPackets.

An idle among the data octets ends an mPacket, as a ``/T/`` would, with a code
error. A ``/S/`` found after the end of an mPacket in the older of the two words
that the delineation sees is not searched again in the next cycle, so its
header is kept from the window of that cycle. The delineation then writes its
START in the next cycle, with the time of its own word held back for it, and an
empty last DATA entry with a code error in the cycle after, and discards up to
the next ``/T/`` or ``/S/``. Such an mPacket therefore still takes a sequence
number, one cycle later than a START in the same position would.

Both of those cycles search their own word, beyond the refused start's header,
as a discard does. A ``/S/`` found there cannot have a START slot of its own,
so its header, lane and word time are kept in a one-entry wait register, and it
is written the same way right after, in the next two cycles. Its own two cycles
search on, so a chain of short mPackets is followed one by one. A ``/S/`` found
while the wait register is full is counted instead, with the lane and time of
the first such ``/S/``, and the chain ends with one cycle that writes the count
as an error LINE entry. That cycle searches as well. Writing two entries in
one cycle would need a second write port on the receive FIFO, so the starts
are written one after another instead, at the cost of 74 flops for the wait
register and 161 for each kept time.

3.2 Port configuration
----------------------

``isl_bus_sync`` carries the port's configuration word (``ISL_PCFG_*`` fields)
to the receive domain. ``cfg_valid`` pulses once for every new word. After a
reset of the receive domain alone it pulses in the second cycle after the reset
ends with the last word delivered before it, and once more with the newest word
when the handshake has completed. A core reset clears the kept word, so after
it only the handshake delivers.

The receive domain's copy of the core reset (``kept_rst_n``) also clears the
request synchronizer, and ``cfg_valid`` does not pulse while it is asserted.
The copy asserts at once, even while the receive clock is stopped, so a request
from before the reset is dropped at the first receive edge after the reset, or
after the clock returns, whichever flop it had reached. The core side starts no
handshake until the copy has released, so after a core reset only the newest
word is delivered. Only the valid flop looks at the copy, which keeps that
high-fanout reset net off the enables of the data word.

The receiver holds the word as pending. A port whose enable bit is clear
writes no entry.

The hold stage computes a START's kind, frame and fragment numbers, preamble
check, compensated time and the upper part of the key compare twice, once with
the word in force and once with the pending word. Line events get the time and
the key compare in the same way. The check stage, one cycle later, completes
the key compare and adopts the pending word for a START or line event whose
time under it is at or above the key. A word that arrives between the two
stages replaces the pending word, so the check stage registers its own copy of
the pending word (valid flag, enable, preemption, clamped maximum length,
compensation, code table, tag and the lower 24 bits of the key) alongside the
precomputed fields, and adopts that copy.

Items reach the check stage in time order, so an adoption leaves no later item
short of the key. The one exception is the error line event of discarded
starts, whose time can lie behind STARTs already written. It decides nothing
and takes the word in force. The item right behind an adoption had its fields
under the word in force computed against the old word, so it adopts the same
copy again. A line event does not adopt a copy that was replaced in the cycle
before, because a line event right behind it would then find neither word
among its fields.

Without items the port adopts by its own time. In a hold-stage cycle without an
item the time is taken at lane 0, and the key compare then tells whether the
port time has passed the key. The check stage sets a floor flag on such a
result and adopts three cycles later, by which time every item in flight lies
past the key, because a START that waits for its turn (5.2 of the
specification) trails the port time by at most two words. A new word clears
the flag. The floor adoption can fall inside an mPacket, so the giant threshold
of the delineation and the close of an open preemptable frame follow the word
of the last START, not the word in force.

After a reset of the receive domain the first word that arrives is adopted at
once, whatever its key. A core reset closes the receive FIFO, and on that edge
the receiver returns to its reset word (tag 0, disabled) and drops a pending
word, so it agrees with the core units, whose banks are reset, until the first
apply.

3.3 Receive FIFO
----------------

``isl_async_fifo`` takes both resets. Each reset enters the other domain
through a reset synchronizer, whose immediate assertion catches a pulse of any
width. That output and the side's own reset both assert asynchronously, so the
two are joined and passed through two flops of the side's clock (``wr_clear_n``,
``rd_clear_n``) before they reach any flop outside a synchronizer. The same
clean signal clears the side's pointers and closes its outputs.
``m_src_reset`` is the receive reset alone, through the same two flops.

After its own reset a side also waits until it knows that the other side has
cleared its pointer, because that side clears only on its own clock edges and
a receive clock may be stopped across a core reset. The read side opens
(``rd_open``) once the write side's copy of the read reset has released,
through a synchronizer. That copy falls with the reset even while the write
clock is stopped, and rises only after the write pointer has cleared. An earlier
sign from the write side would not do, because a write clock that returns with
the reset pending runs two edges on its old state and may write. The write side
opens (``wr_open``) once it has seen ``rd_cleared_reg``, which the read side
sets at every edge that clears its pointer. It takes that flag through a
synchronizer at every edge of its own reset (``wr_ready_reg``) and holds it
afterwards. A flag left over from a stopped read clock is harmless there,
because the read side needs two edges to see a write, and this path opens the
write side in time for an mPacket in the first cycle after its reset. Each
pointer synchronizer is held clear while its side is closed, so a side starts
from the other side's pointer as it is when it opens.

A pointer cleared by a reset jumps to zero in one step, which the other side
must not see while it is open. A side clears its pointer at the edge after its
clear signal falls, at least two of its edges after the reset asserted, and
the other side sees the same reset through flops of the same depth, so it has
closed before the jump can reach its outputs. The peer reset holds a side
until three edges after the other side's reset ends, and the clear signal two
more, so a side restarts only after the other side's pointer is zero. The
margins rely on every reset lasting at least three edges of its own domain,
which the reset synchronizers give.

``wr_open`` falls two write clock edges after either reset is asserted (three
if the first flop misses it). It rises three write clock edges after a receive
reset alone ends, and six after a core reset alone ends. The read side opens
five core clock edges after a core reset alone ends. While the write clock is
stopped after a core reset, the read side stays closed. Entries taken after a
reset is asserted are lost with it. The receiver discards its input while
``wr_open`` is low and resumes at the next ``/S/``. ``m_src_reset`` is high
from two core clock edges after a receive reset is asserted (or three) until
five core clock edges past its end, and ``m_valid`` is low from the same edge.
The record builder closes an open record as truncated when it sees
``m_src_reset``. ``wr_overflow`` pulses for an entry that found the FIFO full,
which the rates never allow.

3.4 Servo crossing
------------------

``isl_port_time`` keeps the port's time in its receive domain. It toggles
``srv_mark`` at each sample instant and holds ``srv_stamp``, the port time of
that instant, until the next. ``isl_time_base`` answers with a correction word
``srv_corr_data``, held stable when ``srv_corr_toggle`` changes. The layout of
the correction word belongs to the time base. Both words cross without
synchronizers because each changes only in the cycle its toggle changes and then
holds far longer (at least 32 receive cycles for a stamp and 12 core cycles
for a correction) than the other side takes to synchronize the toggle and register the
word (at most four of its cycles), so the word is settled whenever it is
sampled.

The servo computes each correction from one sample and relies on its being
applied at the port's next sample instant. The correction must therefore cross
after the mark of the sample it answers and before the next sample instant, and
only one may cross in that window.

A core reset restarts the servo with its toggle low. The port time counter
learns of it through ``core_rst_n``, a copy of the core reset that a reset
synchronizer in the top level makes on the receive clock, so the unit itself
stays on one clock. While that copy is asserted the toggle synchronizer, the
last toggle seen and the pending flag are held clear, and no correction is
taken or applied. The copy asserts at once, even while the receive clock is
stopped, so a correction sent before the reset is never applied after it,
whether it was pending or still crossing. The counter and its increment keep
running, and the servo acquires the port again (section 4.7 of the
specification).

The following table lists the ports of ``isl_port_time``.

=====================  =========  =====================================================
Port                   Direction  Description
=====================  =========  =====================================================
``clk``                in         receive clock of the port
``rst_n``              in         receive reset, from the port's reset synchronizer
``core_rst_n``         in         core reset, synchronized to ``clk`` by
                                  ``isl_reset_sync`` (asynchronous assert)
``time_ns``            out        port time, ns
``time_frac``          out        port time, fraction of a ns (2^-16 ns)
``time_locked``        out        lock flag of the last applied correction
``srv_mark``           out        toggles at every sample instant
``srv_stamp``          out        port time of the last sample instant
``srv_corr_toggle``    in         toggles with every correction word
``srv_corr_data``      in         correction word, stable when the toggle changes
=====================  =========  =====================================================

4 Core capture path
===================

4.1 Register bus
----------------

``isl_regs`` decodes the AXI4-Lite space and passes accesses to the time base
and DMA windows on an internal bus. ``rb_valid`` (one per slave) stays high with
``rb_write``, ``rb_addr`` (byte address) and ``rb_wdata`` until the slave pulses
``rb_ack`` once. Read data is valid on ``rb_rdata`` in the acknowledge cycle.

The bus reaches the port pipes, the stream table and the analysis units
through one ``isl_rb_slice`` each, which registers the request on its way out
and the acknowledge with its read data on the way back. The broadcast address
and data then leave a flop next to each group of units, at the cost of two
cycles per access. A unit still sees ``rb_valid`` drop in the cycle after its
acknowledge, because the slice clears its copy as soon as the acknowledge is
taken and keeps it clear until the register block drops ``rb_valid``.

4.2 Record descriptors
----------------------

A record builder writes each record into its port's record buffer and then hands
a descriptor to the merger. The descriptor gives the record's time, its word
address (8-octet units) in the 32 KiB record buffer, and its length in words.
The record may wrap from the buffer's last word to word 0. Descriptors of one
port are in non-decreasing time. A descriptor that the merger cannot take is
treated as a full buffer.

The time of a frame record is the first-octet time, that of a line-event record
the first time of its run, and that of a drop marker the time of the last record
it counts.

The builder replaces a START or line-event time that runs ahead of core time or
below the port's previous item, as Capture Records, section 6.9 of the
specification gives. The replacement is built from ``core_time`` less a fixed
allowance and ``cfg_latcomp``, the port's compensation as the merger uses it,
and is never below the previous item's time, so descriptors stay in order and
above the merger's bound for an idle port.

The builder holds every receive entry for ``ISL_ANL_LAT - 1`` core cycles
behind its time checks, so that it handles an END in the cycle in which the
parser result of that mPacket arrives. The gate and tracker results are
delayed inside the builder to the same cycle. The frame header, and with it
the filter decision and the descriptor, follow in the next cycle.

4.3 Watermarks
--------------

``wm_time`` is a lower bound on the time of every descriptor that the builder
will still hand over, while ``wm_busy`` is high. The builder raises ``wm_busy``
when it takes a START or line-event entry from the FIFO and holds it until that
mPacket's descriptor, or its drop, has been handed over. It also holds it while
a drop marker is pending. While items wait in its delay line, ``wm_time`` is the
time of the oldest of them. When ``wm_busy`` is low, the merger bounds the port
by ``core_time`` minus the port's lag.

4.4 Record buffer reads
-----------------------

The packer reads a record buffer by 64-octet line. A request (``s_rd_valid``,
``s_rd_ready``, line address) returns its line on ``m_rd_valid`` in request
order, with no backpressure on the return. A release (``s_rel_valid`` with a
length in words) frees that many words from the oldest unreleased record. The
packer releases records in the order their descriptors were issued for that
port.

A request waits while the builder writes a gathered line into the same
single-port memory. Reads go first, except that a line is written ahead of
them while fewer than four of the builder's eight line registers are free, or
while the oldest queued descriptor waits for the line and a second descriptor
is queued behind it. A port whose backlog the packer is reading therefore
still hands over its descriptors, and the packer's reads cannot fill its
four-entry queue.

A dropped record of four words is read before it is released, because it may be
a record builder's drop marker. Its word 0 and word 2 come from one or two
lines, depending on its offset in the line. When it is a builder's marker, the
copier returns its record count less one and its octet count less 32, which the
packer adds to the pending drop marker and to its drop counters.

4.5 Record lane items
---------------------

The merger hands items to the packer in non-decreasing time, with ties broken by
the lower port number. A RECORD item names a port and a record in its buffer. A
STEP item has the pending step's monotonic time and is released after every
record below that time and before every record at or above it. An item that
arrives behind the lane's last released time is released with that time and the
late flag.

The packer presents the head of its trigger notice queue to the merger
(``notice_valid``, ``notice_time``). The merger compares the event time with
its sources and port bounds in the compare stage of the items, and asserts
``notice_passed`` two cycles later when every queue head and the pending step
lie at or after the notice's key and every port without a queued descriptor
has a bound at or above it. The packer takes a pass only for a head that has
stayed at the head for those two cycles, and only while no item is in its
intake stage or on the merger's output, because such an item was released
before the compare. A pass of a notice above the merger's last key also
raises the last key to the notice's key, unless an item that is not late is
released in the same cycle, and makes the next cycle stale. A descriptor that
breaks its bound after the pass is therefore released late at the notice's
time.

4.6 Step hand-over
------------------

The time base presents one pending step at a time (``step_pending``,
``step_time``, ``step_epoch``, ``step_offset``). The packer, on its STEP item,
writes a time-step marker, takes the new epoch and offset, and pulses
``step_ack``. The time base refuses a new step until the acknowledge. The packer
starts at epoch 0 with offset 0.

4.7 Staging
-----------

Staging holds 4,096 lines of 64 octets. Lines between ``stg_free_ptr`` and
``stg_commit_ptr`` (13-bit pointers with a wrap bit) are committed. The DMA
reads a line with ``s_stg_rd_valid``, ``s_stg_rd_ready`` and its index, and the
line returns on ``m_stg_rd_valid`` in request order without backpressure,
three cycles after the request is taken. The DMA advances ``stg_free_ptr`` as
the line's W beat leaves.

The macros take their address, enables and write data from a register beside
them, so every read and write reaches them one cycle after it is decided, in
the order of decision. A write decided in cycle ``w`` is committed in cycle
``w+2``, and the DMA requests only committed lines, so a read always reaches
the macro after the write of its row.

Reads of the macro use the read slots. In a write slot a request is taken only
when its row is the one last read, in flight or held, so the two lines of a row
can leave in consecutive cycles. A write of the held row that reaches the macro
drops the held copy, so a line committed after its row was read is fetched from
the macro again. The DMA reserves a place in its line FIFO for every read it
requests, so the read latency of three cycles needs no further places.

Every host buffer occupies consecutive staging lines from its first line. The
packer presents the buffer's close (``m_buf_*``) no later than it commits the
buffer's last line, and commits no line of the next buffer before the close has
been taken. A close gives the line count modulo 8,192 (a 1 MiB buffer has
16,384 lines, and staging never holds more than 4,096, so the DMA counts the
lines left to send modulo 8,192 exactly), the octets used, the record count and
the first and last record times in linear ns.

4.8 Packer planner
------------------

The planner decides one action per core cycle for the open buffer and the lane
item at the head of the packer's intake: a pad, a close, a marker, a placed
record or a dropped one. Every action other than a dropped marker item becomes
an operation in the copier's queue of four, which the copier carries out in
order, so a close always follows the lines of its buffer. A pending staging
marker is placed in the cases of the interface specification, section 8.4. While
any dropped record of four words is still being read (at most six), no marker
is placed, so the counts of a dropped builder marker always join the marker that
counted it. A record waiting for a marker therefore waits too.

The ledger (``isl_pk_ledger``) keeps, for the open buffer and for each of the 64
closed buffers not yet done, what a DMA error would count: every record as one
record of its octets, every drop marker as the records and octets it counts,
and apart from these the counts of the packer's own markers. The planner gives
each copied record of four words a tag, the ledger index that its buffer's
close will take, and the copier reports what such a record counts once it has
read it, when it is a builder's drop marker. A report for a buffer already
closed adds to that buffer's entry and to the running sums, and a report that
arrives after an error response joins the DMA error marker instead. The DMA
reports a buffer done only after the copier has passed its close, so no report
meets the pop of its own entry. The packer leaves the error state only after
the last report has arrived, and after the copier has carried out every
operation that writes staging. It does not wait for the dropped records queued
behind them, because under steady drops that queue may never run empty. The ledger's three arrays (weighted counts, the
packer's own counts and first times) hold 64 entries of 64 bits each, which
is at the wrappers' 4,096-bit limit, and the weighted array is read and
written at two places a cycle, so they stay as flops.

The ledger keeps running sums of the weighted counts over the closed buffers
not yet done and over the open buffer, each in full and less the counts of the
packer's own markers. The oldest closed entry is copied in flops, which follow
every write of that entry and load the next entry on a pop. The counts that an
error loses are then the sums less the copy of a buffer done in the same cycle,
added from flops, and no 64-way read lies between the DMA's done pulse and the
drop counters. A report from the copier never arrives in the cycle of an error
response, because the packer sends such a report to the DMA error marker.

4.9 DMA status
--------------

``dma_running`` is high while the DMA accepts data. ``dma_buf_done`` pulses for
each buffer whose completion has been written. ``dma_error`` pulses once when an
error response stops the DMA. The DMA then frees every committed line without
sending it, and the packer counts the records of every buffer not yet done, and
of every record that arrives until the DMA runs again, as dropped. The first
record after the restart is the drop marker, at the start of a new buffer.

In the other direction, the packer's ``buf_open`` is high while it holds an open
buffer or a close that the DMA has not yet taken (``used_reg`` not 0 or
``close_owed_reg`` set). Its flop is loaded from the next state of those two
registers, so it rises in the cycle after the first record is placed and falls
in the cycle after the close handshake, with no cycle of lag. It leaves the
packer straight from that flop, as the path into the DMA crosses a unit
border. The DMA registers combine it with RUN, and while RUN is 0 STATUS.IDLE
and the stopped state that gates CLEAR and the writes of BUF_SIZE, CMPL_BASE
and CMPL_SIZE wait for it to fall. The DMA's own terms then hold IDLE at 0 from
the close until the buffer's completion is written, so IDLE has no gap between
the two.

5 Wrappers
==========

The following table lists the wrapper modules. Synchronizer flops, RAM arrays,
reset synchronizers and clock inverters appear nowhere else in the RTL.

==================  ==========================================================
Module              Ports and behaviour
==================  ==========================================================
``isl_sync2``       ``clk``, ``rst_n``, ``d``, ``q``; parameter ``WIDTH``; two
                    flops per bit
``isl_reset_sync``  ``clk``, ``rst_in_n`` (asynchronous), ``rst_out_n``;
                    asserts at once and releases after three clock edges
``isl_bus_sync``    see 3.2; parameter ``WIDTH``
``isl_clock_inv``   ``clk_in``, ``clk_out``; the inverted clock, a cell that
                    clock-tree synthesis treats as a clock cell (used by the
                    servo's falling-edge synchronizer)
``isl_async_fifo``  see 3.3; parameters ``WIDTH`` and ``ADDR_W``
``isl_ram_sp``      ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``;
                    parameters ``DEPTH``, ``WIDTH``, ``ADDR_W``; read data in
                    the cycle after a read
``isl_ram_1r1w``    ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``,
                    ``rd_addr``, ``rd_data``; same parameters; read data in the
                    cycle after a read, the old word when both ports meet on
                    one address
==================  ==========================================================

A RAM wrapper over 4,096 bits is built from ASAP7 macros tiled in depth and
width, ``fakeram7_256x256`` (single-port, no write mask) for ``isl_ram_sp`` and
``fakeregfile_128x64`` for ``isl_ram_1r1w``. Smaller arrays are flops inside
the wrapper. The macros' simulation models are in ``dv/models``.

5.1 Flop arrays outside the wrappers
------------------------------------

An array that is read at one place a cycle and written at one place a cycle
belongs behind a wrapper. The largest flop groups of the design are not such
arrays, or are at or under the wrappers' 4,096-bit limit, where a wrapper would
hold the same flops and add a cycle of read latency. The following table lists
them with the flops counted by ``make synth`` over all instances.

=====================  =======  ==========================================================
Module                 Flops    Reason
=====================  =======  ==========================================================
``isl_gate_hist``      17,152   the gate mirror's 32 transition records of 134 bits a port
                                are all compared with two lookup times in each cycle
``isl_record_buffer``  16,384   a line of the record builder's eight 512-bit lines a port
                                is filled word by word while the header of an earlier line
                                is patched in the same cycle, and a port's 4,096 bits are
                                within the flop limit
``isl_cfg_bank``       11,892   the parser's two banks of applied settings are read by every
                                comparator and decoder at once and form no array (four
                                times the count of ``make synth-unit UNIT=isl_port_pipe``)
``isl_frer_events``    10,446   the FRER event queue is read at several places in one cycle
``isl_corr_queue``     10,176   the correlator's lane and histogram queues take up to five
                                writes a cycle, into consecutive slots
``isl_evb_queue``      7,136    the event builder's four 480-bit events a port take two
                                writes a cycle, the first new event passes an empty queue
                                in its own cycle, and 1,920 bits a port are under the flop
                                limit
=====================  =======  ==========================================================

6 Per-port analysis
===================

6.1 Analysis taps
-----------------

The header parser, the gate mirror and the preemption tracker of a port sit
beside its record builder, not in front of it. Each takes the receive entries
exactly as the record builder takes them (``s_rx_valid`` and ``s_rx_entry``
from the receive FIFO, whose ready is always high outside reset), so none of
them can stall the port. Cycle 0 of an entry is the core cycle in which it is
taken from the FIFO. A unit's outputs for an entry appear a fixed number of
cycles later, given by its latency in ``isl_defs.vh``. The END entry of an
mPacket is its DATA entry with the last flag.

The following table lists the latencies.

=================  =====  ===================================================
Constant           Value  Meaning
=================  =====  ===================================================
``ISL_PARSE_LAT``  3      parser per-entry outputs and the early class
``ISL_GATE_LAT``   6      gate mirror per-entry outputs and result
``ISL_PT_LAT``     8      tracker per-entry outputs and result
``ISL_SID_LAT``    8      stream lookup, request to response, at most
``ISL_ANL_LAT``    13     parser result with the stream handle, and the
                          point at which the record builder and the event
                          builder join every result of an mPacket
=================  =====  ===================================================

A per-entry output belongs to the entry taken exactly that many cycles before.
A per-mPacket result is a one-cycle pulse exactly that many cycles after the
mPacket's END entry, once for every mPacket that has one, including runts and
bad-SMD mPackets. A truncated mPacket (port reset or lost receive clock) has no
END entry and gets no result, so its record and its end event carry zero
analysis fields. Consumers align the streams with delay lines of their own.

The record builder joins the results at ``ISL_ANL_LAT`` after the END entry and
takes each one only when its valid is high in that exact cycle. An mPacket
closed as truncated has no END, and its record carries no analysis result.
The time left of the gate result is coded for word 0 in the cycle of
``pg_valid``, ahead of the builder's delay line, so the line carries six bits
instead of 32.

6.2 Octet times
---------------

Data octet ``i = 8k + j`` (``j`` from 0 to 7) of an mPacket, counted from its
first data octet, has the time ``t0 + k x 167,772 + O[j]`` in units of
2^-16 ns, where ``t0`` is the time in its START entry and ``O`` is the lane
table of the specification (``ISL_WORD_STEP`` and ``ISL_OCT_STEPS``). Entry
``k`` of an mPacket holds octets ``8k`` to ``8k + 7``. A decision reported on
a START entry is timed at the first data octet.

6.3 Parser outputs
------------------

``isl_hdr_parser`` gives, for every entry at ``ISL_PARSE_LAT``:

* ``pw_cmp`` (16 bits), the comparators whose match became true in this
  entry, and ``pw_oct`` (3 bits), the octet within the entry of the last of
  those deciding octets.

The class of a frame is settled by the entry that releases octet 15 when
octets 12 and 13 are a TPID, and by the entry that releases octet 13
otherwise. Octets are released as the parser specification defines, one
word behind the receive entries, so that the check octets of a fragment are
never parsed. The parser pulses ``pe_valid`` with ``pe_class`` at
``ISL_PARSE_LAT`` after one entry of every mPacket, as the following table
gives.

==========================================  ================================
mPacket                                     Entry of the ``pe_valid`` pulse
==========================================  ================================
new frame with three or more DATA entries   the third DATA entry
new frame with one or two DATA entries      the END entry
continuation of a frame already settled     the START entry
orphan continuation                         the START entry
continuation of a frame not yet settled     the DATA entry that settles the
                                            class, or the END entry
==========================================  ================================

A new frame is every mPacket but a continuation. ``pe_class`` is the class
that ``pc_class`` gives at the END of the same mPacket: the mapped PCP of the
first tag when the class is settled by a tag, and the default class
otherwise, which includes every orphan and every mPacket that ends before
its class is settled. An mPacket that has no END and is not settled gets no
pulse.

When the entries of an mPacket are taken in consecutive cycles, ``pe_valid``
comes no later than cycle 5 after its first DATA entry, and no later than
cycle 3 after its END entry in every case. Each cycle without an entry
between the first DATA entry and the settling entry delays the pulse by one
cycle. The receive FIFO leaves such a cycle when the core clock runs faster
than the receive clock, at most one in about 5,000 core cycles at the
200 ppm limit. A start fragment shorter than 20 octets with its mCRC can end
before its class is settled, and then carries the default class while the
frame's class comes with the continuation that settles it.

At ``ISL_PARSE_LAT`` after every END entry it pulses ``pc_valid`` with
``pc_class``, the traffic class of the frame. At ``ISL_ANL_LAT`` after every
END entry it pulses ``ph_valid`` with ``ph_data`` (``ISL_PH_*``). For a
fragment of a preemptable frame the fields describe the frame as far as it
has been received, and for the final fragment they describe the whole frame.

Stream lookups use ``sid_req_valid``, ``sid_req_key`` (``ISL_SKEY_W``) per
port and ``sid_rsp_valid``, ``sid_rsp_hit``, ``sid_rsp_handle``. A port
issues at most one request per frame, no later than ``ISL_PARSE_LAT + 1``
cycles after the END entry and never within four cycles of its previous
request. The response comes at most ``ISL_SID_LAT`` cycles after the
request, in request order.

6.4 Gate mirror outputs
-----------------------

``isl_gate_mirror`` takes ``pe_valid`` and ``pe_class`` from the parser. For
every entry at ``ISL_GATE_LAT`` it gives:

* ``gw_open`` (8 bits), the gate state of each class at the entry's first
  octet (on a START entry, at the first data octet), 1 for open.
* ``gw_gap`` (8 bits, START entries only), for each class whether its gate
  was closed at any instant after the last octet of the port's previous
  mPacket and before this mPacket's first octet.
* ``gw_kind`` (``ISL_GK_*``) and ``gw_oct``, the gate decisions made in this
  entry for the class of the mPacket and the octet that decided them.

The mirror keeps the closed-gate and guard-band state of every class for the
open mPacket, and selects the class of the mPacket five cycles after each
entry. An early class that arrives in that cycle or before counts for the
entry. An entry whose fifth cycle comes before the early class of its
mPacket reports no CLOSED and no GUARD. The first DATA entry of the mPacket
that knows the class reports the decisions held back from the entries
before it, with ``gw_oct`` 0, together with its own. With the entries of an
mPacket in consecutive cycles no decision is held back. Otherwise only the
first two DATA entries can be affected, and a decision is reported at most
two entries late, so its event is timed at most 16 octets (5.12 ns) after
the deciding octet.

At ``ISL_GATE_LAT`` after every END entry it pulses ``pg_valid`` with
``pg_data`` (``ISL_PG_*``) for the class of the mPacket. The early class
always arrives by the END entry's fifth cycle, so the result is exact.

6.5 Tracker outputs
-------------------

``isl_preempt_tracker`` takes the gate mirror's outputs. For every entry at
``ISL_PT_LAT`` it gives ``tw_kind`` (``ISL_PK_*``) and ``tw_oct``, the
preemption decisions made in this entry. At ``ISL_PT_LAT`` after every END
entry it pulses ``pt_valid`` with ``pt_data`` (``ISL_PT_*``). For an mPacket
that completes a frame (express, verify, respond, or a final fragment) the
frame-end bit is set and the first time is the first-octet time of the frame's
first mPacket.

The tracker takes the receive FIFO's ``m_src_reset`` as ``s_rx_src_reset``,
delayed with its entries. A port reset closes the preemptable context and
ends the mPacket in progress, which then gives no result.

6.6 Events
----------

The event builder of each port joins the per-entry decisions (parser
comparators, receiver code errors, gate and tracker decisions) into one event
per entry that has any, timed at the last deciding octet in the entry, and one
end event per mPacket, which alone carries the error classes of the END entry
(Islander-TSN Interface Specification, section 18.2.1). It hands
events to the event lane exactly ``ISL_ANL_LAT`` cycles after their entry,
delayed further only by its own queue, so the events of a port leave in time
order. The event format is ``ISL_EV_*``: a common part, and for an end event
the payload with the mPacket's flags and the ``ph``, ``pg`` and tracker
results. A watermark token has ``ISL_EV_WM`` set and carries only a time.
Each builder hands the lane at most one event per cycle. The lane, which takes
``cfg_latcomp`` from the register block like the record lane and adds the
largest value to its release lag, may release two events of one port in a
cycle.

6.7 Unit registers
------------------

Every analysis unit serves its own register window on the internal register
bus (4.1). The windows are ``ISL_WIN_*`` in ``isl_defs.vh``. Settings that
the specification lists as shadowed are held as a shadow copy and two banks
of applied copies by ``isl_cfg_bank``. An apply fills one bank, and each
START selects the bank that its entry names (2.4).

7 Analysis Units
================

The analysis units are specified as they are seen at the block's ports and
registers in the Islander-TSN Interface Specification, sections 14 to 22. This
section gives their internal ports and implementation where other units depend
on them.

7.1 Header parser ports
-----------------------

The following table lists the ports of ``isl_hdr_parser``. Latencies count
core cycles after the cycle in which the entry is taken.

=================  =====  ======  ==============================================
Port               Dir    Width   Description
=================  =====  ======  ==============================================
``PORT``           param  2       port number, selects the register slice
``clk``            in     1       core clock
``rst_n``          in     1       core reset, synchronous, active low
``cfg_apply``      in     1       apply pulse of shadowed settings
``cfg_key``        in     64      activation key of the apply, monotonic ns
``rb_valid``       in     1       register access in window 0x03000-0x03FFF
``rb_write``       in     1       write access
``rb_addr``        in     20      byte address
``rb_wdata``       in     32      write data
``rb_ack``         out    1       access done, one cycle, 0 for other slices
``rb_rdata``       out    32      read data in the ``rb_ack`` cycle, else 0
``s_rx_valid``     in     1       receive entry taken
``s_rx_entry``     in     108     receive entry (``ISL_RXE_*``)
``pw_cmp``         out    16      comparators decided in the entry, at 3
``pw_oct``         out    3       octet of the last deciding octet, at 3
``pc_valid``       out    1       END + 3 pulse
``pc_class``       out    3       traffic class of the frame
``pe_valid``       out    1       early class pulse, settling entry + 3
``pe_class``       out    3       traffic class of the mPacket's frame
``ph_valid``       out    1       END + 13 pulse
``ph_data``        out    152     parser result (``ISL_PH_*``)
``m_sid_valid``    out    1       stream lookup request, one-cycle pulse
``m_sid_key``      out    98      ``{method, key}`` (``ISL_SKEY_W``)
``s_sid_valid``    in     1       lookup response, in request order
``s_sid_hit``      in     1       key found
``s_sid_handle``   in     12      stream handle
=================  =====  ======  ==============================================

7.2 Stream table ports
----------------------

The following table lists the ports. ``P`` is the number of ports (4) and
``ISL_SKEY_W`` is 98.

==================  =========  ===========  ==============================================
Port                Direction  Width        Description
==================  =========  ===========  ==============================================
``clk``             in         1            core clock
``rst_n``           in         1            synchronous reset, active low
``rb_valid``        in         1            register access, held until ``rb_ack``
``rb_write``        in         1            1 for a write
``rb_addr``         in         20           byte address, window 0x04000 to 0x04FFF
``rb_wdata``        in         32           write data
``rb_ack``          out        1            one-cycle acknowledge
``rb_rdata``        out        32           read data, valid with ``rb_ack``
``s_req_valid``     in         P            lookup request of port p, one cycle
``s_req_key``       in         P x 98       ``{method[1:0], key[95:0]}`` of port p
                                            at ``[98p +: 98]``
``m_rsp_valid``     out        P            response of port p, one cycle
``m_rsp_hit``       out        P            1 when a key matched
``m_rsp_handle``    out        P x 12       handle at ``[12p +: 12]``, 0 on a miss
==================  =========  ===========  ==============================================

``m_rsp_hit`` and ``m_rsp_handle`` are valid only with ``m_rsp_valid``. The
method codes are ``ISL_SID_VID`` (0), ``ISL_SID_DMAC_VID`` (1),
``ISL_SID_SMAC_VID`` (2) and ``ISL_SID_IP`` (3). The table treats every method
alike and compares the method bits as part of the key, so the parser owns the
layout of the 96 key bits.

7.3 Stream table implementation
-------------------------------

Each bank is one ``isl_ram_sp`` of 2,560 rows of 452 bits, which maps to
ASAP7 ``fakeram7_256x256`` macros (ten deep, two wide). The memories have no
write mask, so a software write reads the whole row, replaces one way and
writes the row back. Only software commands and the clearing walk write the
table, and commands run one at a time, so no read-modify-write can overlap
another.

The lookup pipeline has these stages: the request register, the hash (two
CRC-16 trees and the row scaling), the slot wait, the table read, a compare of
each way's 100-bit key in four 25-bit chunks, and the match and first-hit
select. Each stage fits the 2,560 ps core cycle.

7.4 Gate mirror per-entry outputs
---------------------------------

Every receive entry gives its outputs ``ISL_GATE_LAT`` (6) cycles after it is
taken. The entry's time is that of its first octet (6.2 of the
microarchitecture). A START entry is timed at the first data octet, a LINE
entry at its run's time, and a last DATA entry without octets at the last
octet of the mPacket (or at the first-octet time when the mPacket has none).

The following table lists the per-entry outputs.

===========  ======  =====================================================
Output       Width   Content
===========  ======  =====================================================
``gw_open``  8       gate state of every class at the entry's time
``gw_gap``   8       START only: the class was closed at an instant after
                     the previous mPacket's last octet and before this
                     first octet (after reset, from monotonic time 0)
``gw_kind``  4       CLOSED: first octet of the mPacket sent while the
                     class's gate was closed; GUARD: that octet closed a
                     gate that was open at the first octet, by the list
                     itself (no step, change or stop in between);
                     LIST_ERR: on START, a list error at the first octet,
                     and on any entry, a lookup with no record
``gw_oct``   3       octet in the entry of the CLOSED and GUARD decision
===========  ======  =====================================================

CLOSED and GUARD are given for the class of the mPacket, which the parser's
early class gives three cycles after the entry that settles it. The mirror
keeps both decisions for every class and selects the class in the fifth
cycle after each entry, where an early class of the same cycle counts. An
entry before that reports neither. The first DATA entry that knows the
class reports the decisions held back from the earlier entries of the
mPacket, at ``gw_oct`` 0. Every END entry knows the class.

7.5 Gate mirror memories
------------------------

Each bank has a list RAM of 1,024 rows of 72 bits (gates, interval and the
start phase written by the build) and a close table of 1,024 rows of 256 bits
(eight 32-bit distances), all single-port. The list rows fit one 256-bit-wide
macro column, so the start phase costs no macro.

7.6 Preemption tracker ports
----------------------------

The following table lists the ports of ``isl_preempt_tracker``. Parameter
``PORT`` selects the port's part of the register window.

==================  ====  =====================  ==================================
Port                Dir   Width                  Description
==================  ====  =====================  ==================================
``clk``             in    1                      core clock
``rst_n``           in    1                      core reset, active low
``cfg_preempt``     in    1                      applied preemption handling bit
``cfg_apply``       in    1                      configuration apply pulse
``cfg_key``         in    64                     apply key, monotonic ns
``rb_valid``        in    1                      register access, held to ``rb_ack``
``rb_write``        in    1                      write access
``rb_addr``         in    20                     byte address
``rb_wdata``        in    32                     write data
``rb_ack``          out   1                      one-cycle acknowledge
``rb_rdata``        out   32                     read data, 0 outside ``rb_ack``
``s_rx_valid``      in    1                      receive entry taken
``s_rx_entry``      in    ``ISL_RXE_W``          receive entry
``s_rx_src_reset``  in    1                      ``m_src_reset`` of the receive FIFO
``pc_valid``        in    1                      parser class, END + ISL_PARSE_LAT
``pc_class``        in    3                      traffic class of the frame
``gw_open``         in    8                      gate states, per entry
``gw_gap``          in    8                      gates closed in the gap, START
``pg_valid``        in    1                      gate result, END + ISL_GATE_LAT
``pg_data``         in    ``ISL_PG_W``           gate result (CLOSED_IN used)
``tw_kind``         out   8                      decisions of the entry
``tw_oct``          out   3                      octet of the decision
``pt_valid``        out   1                      result, END + ISL_PT_LAT
``pt_data``         out   ``ISL_PT_W``           result (1.7)
==================  ====  =====================  ==================================

7.7 Event builder ports
-----------------------

The following table lists the ports of ``isl_event_builder`` beyond those
fixed by the per-port analysis contract.

====================  =========  ======  =========================================
Port                  Direction  Width   Description
====================  =========  ======  =========================================
``s_rx_src_reset``    in         1       ``m_src_reset`` of the receive FIFO
``drop_count``        out        32      events lost at a full queue, wraps
``queue_peak``        out        3       highest queue occupancy since reset
====================  =========  ======  =========================================

The parameter ``PORT`` sets ``ISL_EV_PORT``.

7.8 Trigger sequencer ports
---------------------------

The following table lists the ports. All are on the core clock.

=====================  =====  ===========  ==============================================
Port                   Dir    Width        Description
=====================  =====  ===========  ==============================================
``clk``, ``rst_n``     in     1            core clock, synchronous active-low reset
``core_time``          in     80           monotonic time of the current cycle
``cfg_apply``          in     1            apply pulse of the shadowed settings
``cfg_key``            in     64           activation key, monotonic ns
``rb_*``               --     --           register bus (section 6)
``s_ev_valid``         in     5            one bit per slot, slot 0 earliest
``s_ev_data``          in     5 x 480      events, ``ISL_EV_*`` format
``s_wm_valid``         in     1            watermark token after the batch
``s_wm_time``          in     80           token time
``s_vd_valid``         in     5            FRER verdict of slot k given, two cycles
                                           after the batch
``s_vd_kinds``         in     5 x 4        FRER verdict of slot k
``trig_out``           out    4            trigger outputs
``m_fire_valid``       out    1            fire notice, a one-cycle pulse
``m_fire_seq``         out    2            sequencer of the notice
``m_fire_event_time``  out    80           time of the deciding event
``m_fire_time``        out    80           fire time
``m_fire_late``        out    1            the firing was late (3.5)
``m_fire_stop``        out    1            the sequencer's stop enable
``cfg_post_count``     out    32           POST_COUNT, to the capture packer
=====================  =====  ===========  ==============================================

A slot whose event has ``ISL_EV_WM`` set carries a time only. It matches no
stage, takes no part in the configuration apply, and expires windows like an
event of that time. The token port carries the time of the event lane's
watermark (bits 79:0 of its common part).

7.9 FRER ports
--------------

The ports of ``isl_frer`` that connect it to the lane, the ports and the
sequencers are listed in section 8.12. The following table lists the others.

=================  =========  ===============  ==================================================
Port               Direction  Width            Description
=================  =========  ===============  ==================================================
``clk``            in         1                core clock
``rst_n``          in         1                synchronous reset, active low
``core_time``      in         80               core monotonic time (not used, see 4.1)
``rb_valid``       in         1                register access, held until ``rb_ack``
``rb_write``       in         1                1 for a write
``rb_addr``        in         20               byte address, window 0x07000 to 0x07FFF
``rb_wdata``       in         32               write data
``rb_ack``         out        1                one-cycle acknowledge
``rb_rdata``       out        32               read data, valid with ``rb_ack``
=================  =========  ===============  ==================================================

7.10 FRER memories
------------------

The following table lists the memories. Both are ``isl_ram_sp`` wrappers over
``fakeram7_256x256`` macros, each with its own address and enable.

==============  =============  =========  =========  ============  ======================
Memory          Rows x bits    Bits used  Macros     Macro bits    Row layout
==============  =============  =========  =========  ============  ======================
state           4,096 x 249    1.02 M     16 (1x16)  1.05 M        ``ISL_FRER_ST_*``
counters        4,096 x 1,088  4.46 M     80 (5x16)  5.24 M        ``ISL_FRER_CT_*``
==============  =============  =========  =========  ============  ======================

A counter row is eight live counters (bits [511:0], counter ``k`` at
``[64k +: 64]``), their snapshot copies (bits [1023:512]) and UPDATED (bits
[1087:1024]). The wrapper pads the row to the 1,280 bits of five macro
columns. Each row is written whole, as the macros have no write mask. The
state memory is read when a row enters the row table and written from the
state write-back buffer (8.3), and the counter memory belongs to the counter
pipeline (8.6).

After reset each memory is cleared by its own walk, which writes a cleared row
(TAKE_ANY set, everything else zero) to every stream, one per cycle, for 4,096
cycles. STATUS.INIT is set meanwhile. Frame ends with a handle that arrive in
the lane during the walk are neither counted nor analyzed and are counted in
SKIPPED, and CMD writes are refused.

7.11 Statistics ports
---------------------

The following table lists the ports of ``isl_stats``. All are on the core
clock.

========================  =====  ===  =================================================
Port                      Width  Dir  Description
========================  =====  ===  =================================================
``clk``, ``rst_n``        1      in   core clock, synchronous reset, active low
``core_time``             80     in   monotonic time of the cycle
``rb_valid``              1      in   register bus (design section 4.1)
``rb_write``              1      in
``rb_addr``               20     in
``rb_wdata``              32     in
``rb_ack``                1      out
``rb_rdata``              32     out
``s_ev_valid``            5      in   one bit a slot, slot 0 earliest
``s_ev_data``             2,400  in   five events of ``ISL_EV_W`` bits
``s_wm_valid``            1      in   event lane watermark token
``s_wm_time``             80     in   time of the token
``rec_release_time``      80     in   record lane, every item below it has left
``bld_counters``          640    in   ``ISL_BLD_CNT_*`` of each port, port 0 lowest
``pk_counters``           128    in   ``ISL_PK_CNT_*``
``merge_late_count``      32     in   record lane late items
``event_late_count``      32     in   event lane late events
``step_pending``          1      in   step hand-over (interface section 4.2)
``step_time``             80     in
``step_epoch``            4      in
``step_offset``           80     in
``snap_valid``            1      out  one-cycle pulse with a new snapshot key
``snap_key``              64     out  snapshot key, monotonic ns, to the FRER analyzer
========================  =====  ===  =================================================

The unit has no ready output and takes every input in every cycle.

7.12 Latency correlator ports
-----------------------------

The following table lists the ports of ``isl_lat_corr``.

==================  =========  =====================  ========================================
Port                Direction  Width                  Description
==================  =========  =====================  ========================================
``clk``             in         1                      core clock
``rst_n``           in         1                      synchronous reset, active low
``core_time``       in         80                     monotonic time, not used
``rb_*``            in, out    see design 4.1         register bus of window 0x09000-0x09FFF
``s_ev_valid``      in         5                      events after FRER, slot 0 earliest
``s_ev_data``       in         5 x ``ISL_EV_W``       events
``s_wm_valid``      in         1                      watermark token
``s_wm_time``       in         80                     watermark time
``cfg_role``        in         8                      port roles, 2 bits per port
``cfg_pair``        in         4                      pair of each port
``cfg_pair_valid``  in         2                      valid pairs
``cfg_apply``       in         1                      apply pulse
``cfg_key``         in         64                     apply key, monotonic ns
``snap_valid``      in         1                      snapshot pulse
``snap_key``        in         64                     snapshot key, monotonic ns
==================  =========  =====================  ========================================

The register bus acknowledges every access in the window in the cycle after it is
presented, except a read of HIST_DATA, which is acknowledged when the bin has
been read. Every offset acknowledges, and an offset without a register reads 0.


8 Event Path After the Lane
===========================

8.1 Design
----------

This chapter describes the FRER analyzer beside the event lane, which removes
the FRER event queue from the event path. Its verdict stages V1, V2, C1 and C2
(``isl_frer_verdict`` with ``isl_frer_terms``, ``isl_frer_chain``,
``isl_frer_rowbuild`` and ``isl_frer_loss``), its counter pipeline
(``isl_frer_counts``, 8.6), the row table with the read queue, the state memory
and its write-back buffer (``isl_frer_rows``), the side array with the row-ready
flags (``isl_frer_lanes``), stage G (``isl_frer_take``), the registers
(``isl_frer_csr``) and the top ``isl_frer`` with the ports of 8.12 are
built and tested as one unit (``make test-unit-frer``). The lane's
arrival and release registers and its row hold (8.4) and the sequencers' input
register, difference stage and verdict join (8.2) are built, and
``isl_analysis`` wires the three units together as 8.2 gives. The FRER
analyzer with its event queue of chapter 7 is removed.
Figures of this chapter that no make target measured are figures of the plan.
Section 8.13 lists the changes to the specification, which describes the new
unit in chapter 20.

In the plan, the event lane's output register feeds the trigger sequencers, the statistics
unit and the latency correlator directly. ``isl_frer`` no longer lies in the
event path and holds no events. It reads the state of every stream that an
analyzed frame end will need while the frame end still waits in the lane,
decides the verdicts of a whole lane batch in two cycles after the batch is
presented, and hands the sequencers a verdict bus one cycle after their own
input register has taken the batch. Counters are updated later, in lane order,
by a separate pipeline on a separate memory.

The lane, FRER and the sequencers meet only at flops. The following table
lists the paths between the units and the flop that drives each one.

======================================  ===================================  ======================
Path                                    Driven by                            Used in the same cycle
======================================  ===================================  ======================
lane batch to sequencers, stats, corr.  lane output register                 input register only
lane batch to FRER stage V1             lane output register                 verdict logic
lane arrivals and releases to FRER      lane arrival and release registers   side array, row fetch
FRER row-ready bits to lane             FRER ``row_ok`` flops                release select
parser result to FRER hints             parser ``ph`` result register        hint register only
stream table responses to FRER hints    stream table response register       hint register only
FRER verdicts to sequencers             FRER verdict register                match stage select
======================================  ===================================  ======================

The sequencers' watermark compare (``isl_trg_diff``) reads the sequencers'
own input register, so the path from the FRER event queue that missed the
2,560 ps period no longer exists. That alone does not meet the clock: a
synthesis estimate of the whole design with the FRER output behind one flop,
which stands for the input register, still missed 2,560 ps by 212 ps inside
the sequencers, from ``c_time_reg`` through the cross differences of
``isl_trg_diff`` to ``c_cross_reg``. That stage is split in two, which costs one cycle (8.2).

8.2 Cycles of one batch
-----------------------

Cycle ``d`` is the lane's release cycle of a batch and ``p = d + 2`` the cycle
in which the lane presents it. The following table gives the work of every
unit per cycle.

=======  ==========================  ==============================  ===========================
Cycle    Event lane                  FRER                            Trigger sequencers
=======  ==========================  ==============================  ===========================
``d``    release select, release     --                              --
         positions registered
``d+1``  gather of the batch         G: row index of every released  --
                                     analyzed frame end from the
                                     side array, row fetched from
                                     the row table and registered
``p``    batch in output register    V1: per-slot and per-pair       input register takes the
                                     terms (8.5)                     batch and the token
``p+1``  --                          V2: chain, verdicts, new rows   difference stage D
                                     into the row table, verdict
                                     register
``p+2``  --                          C1: lost-count masks            match stage, joins the
                                                                     verdict register
``p+3``  --                          C2: popcounts, count requests   chain stage
``p+4``  --                          --                              fire time
``p+5``  --                          --                              decision cycle
=======  ==========================  ==============================  ===========================

Every event is decided in cycle ``p + 5``, the fifth cycle after the lane
presents it, and FRER adds no cycle of its own. The verdict register holds, for
every slot of the batch, the four bits of ``ISL_EV_FRER`` and a valid bit.

The difference stage D forms every time difference that the window and timer
compares need, and does nothing else. It subtracts the low 48 bits (ns below
2^32 with the 16-bit fraction) of every later slot of the batch from every
earlier one (10 pairs), of every slot of the batch from every slot of the batch
one cycle ahead (25 cross pairs) and of the token from every slot of both
batches (10). Beside each 49-bit difference it registers three flags of the
upper 32 bits (equal, one above and below), which are compares formed in
parallel with the subtraction. The slot times, ports, class fields and the
watermark flags are carried into the next stage unchanged.

The match stage saturates the differences from the flags, compares the
in-batch and token differences with the stage times under each slot's view of
the configuration, and registers the 25 cross differences and the 5 token
cross differences for the chain stage. It also forms every stage match, and it
is the stage in which the event's ``ISL_EV_FRER`` field was used before, so the
verdict register joins here: a stage of CLASS FRER matches when
``(verdict & MASK[3:0]) != 0``, its port is set in the port mask and the slot is
an event. The field in the lane event is ignored. The chain stage keeps its
function.

The subtraction alone lies in D, and the 32-bit compare and the saturating
select in the match stage. In the stage as first built the subtraction, the
saturation and the fan-out of ``c_time_reg`` to the chain stage shared one
cycle. The order of the upper 32 bits in D and every time compare of the chain
stage are built as trees of bit pairs, and the subtraction of D, the window
limit and the fire times as parallel prefixes, because synthesis otherwise
built ripple chains there. The output register rises when the fire time is
at or below ``core_time_next``, the time base's own ``core_time`` of the next
cycle, which it holds in a register a cycle ahead. The edge therefore lands in
the first cycle at or after the fire time under any increment or slew, and the
compare meets a register of the time base rather than an adder. LAT_MAX is
formed from a registered copy of ``core_time``.

The configuration apply and the commands keep their place in lane order.
``cfg_apply`` and its key are delayed by two cycles, so the view of every slot
is formed in the match stage, with the same rule as before, from the slot's
time. The token's time is compared with the key in the same stage, and a token
at or above it also makes a pending apply active at the end of its chain cycle,
so an apply becomes active on an idle lane. The applied copy is taken from the
shadow copy in the cycle of the delayed pulse, and a register write that
arrives in the cycle of ``cfg_apply`` or in the cycle after it is executed up
to two cycles later, so that it never reaches the applied copy of that apply.
ARM and DISARM are delayed by two cycles and so still apply to the events
presented in the cycle in which the command is written and later.

The chain stage decides every firing in its own cycle, and the choice of a
stage's new remaining count waits for the next cycle. At the end of the chain
cycle the sequencer registers whether the run entered a stage, together with a
one-hot select of the entered stage and the view of its entry slot (16 bits).
In every cycle it also copies the threshold (0 taken as 1), the time and the
mode of all eight stages of both views into registers. In the next cycle the
remaining count is the selected threshold copy after an entry and the base
register otherwise, and the base register takes that count less the hits of
the batch before. The reach compare therefore sees the same count as when the
base register took the entry threshold in the entry cycle, and every stage is
reached at the same slot. The select reads the copies rather than the views,
because an adoption or a delayed apply at the end of the entry cycle can change
either view before the select.

The window or timer limit of a stage entered at a slot is read only in the
next cycle (``REF_PREV``), so its limit and mode are selected from the same
copies, and the reference time register is loaded in every cycle. The firing
values are likewise read only in the cycle after a firing and are loaded
without an enable. The threshold, limit and mode selects therefore no longer
follow the outcome in the chain stage, whose latest paths ran from the slot
valid flags through the outcome into the base and limit registers. The copies
take 800 flops per sequencer.

``make synth-unit UNIT=isl_trigger_seq`` (slow corner, with the unit port
delays of Islander-TSN Verification, section 3.4) gives 177,852 cells and
21,818 flops. The estimate meets 2,560 ps with 56 ps to spare. The path
report, with longer wires and less repair, misses by 40 ps at the window
limit register, on the add of the reference time and the selected limit, and
by 31 ps at the reference time register. Before the change the estimate met
with 114 ps to spare and the path report missed by 309 ps at the limit
register, from the slot valid flags through the outcome.

8.3 Prefetch hints and the row table
------------------------------------

The row table is 32 entries of flops. Each entry holds a stream handle, the
state row (``ISL_FRER_ST_*``, 249 bits), a dirty bit, a ready bit and a hint
deadline. It is the newest copy of the state of every stream it holds. A row is
looked for first in the table, then in the state write-back buffer, then in the
memory.

Every port gives two hints per frame. The first is the stream table's response
with a hit (``s_sid_*``), which comes no later than cycle 12 after the END
entry. The second is the parser result at ``ISL_ANL_LAT`` after the END entry
when ``ph_valid``, ``ISL_PH_HIT`` and ``ISL_CKEY_RTAG`` are set. It renews the
entry, or fetches the row again when the entry was given up, which happens
after a long frame whose key completed early. Neither hint knows the frame-end
bit or the FCS check, so some hints are wasted, which costs only a read.

The hints (up to eight) and the lane arrivals of analyzed frame ends (up to
four, each with its handle) are registered, and in the next cycle all of them
are looked up in one step, against the table and against each other. One
handle gets one entry, however many hints and arrivals of that cycle carry it.
A handle that misses takes a free entry if there is one, else an unpinned
entry, clean entries first and among them one not recently used. As built,
the victims are chosen a cycle ahead from flops alone, one candidate from each
group of eight entries, leaving out the candidates of that cycle, and each
candidate is checked again against the pins and hits of the lookup cycle, so
at most four entries are taken in one cycle. Every entry that
a hint, an arrival, stage G or the command hits in that cycle counts as pinned
before the victims are chosen. A dirty victim is taken only while the state write-back
buffer has a free place for it after the evictions of higher priority in the
same cycle. A hint that finds no entry it may take is dropped, and an arrival
that finds none is handled as 8.4 gives.

A new entry takes its row from the state write-back buffer when the buffer
holds the handle, which removes it from the buffer, and otherwise queues a
read. The read queue holds the entry index and the handle of every read.
Arrival reads go first, then hint reads in port order, then the command's
fetch. As built, every read is queued and issues at the earliest in the cycle
after its lookup, because a read issued in its lookup cycle put the whole
lookup in front of the memory's address pins. A read always goes ahead of a
buffer drain. Read data reach the table two cycles
after issue and are written only into an entry that still holds that handle
and waits for the read. Any other read data are discarded. A row never waits
in the buffer while its stream is in the table, so no write can overtake a
read of it.

An entry is pinned while its ready bit is clear (its read is queued or in
flight), until eight cycles after its last hint, while a lane queue entry
refers to it, and while a frame end or command of its stream is in stages G
to V2 or its row is in V2's row register. C1 and C2 use the row that G took,
so they hold no entry. Pinned entries are never victims, so read data always find the entry
that asked for them.

8.4 Lane interface
------------------

The lane registers, for every source, the queue index, the handle
(``ISL_PH_HANDLE``) and the ``need_row`` bit of the event it accepts
(``m_arr_*``), and for every output slot the source and queue index of the
event it releases (``m_rel_*``). FRER keeps a side array of 160 entries (five
sources of 32) that mirrors the lane queues. For every event it holds the
index of the row-table entry and a code: analyzed with a row, not analyzed,
skipped (arrived during the walk) or overflow (no entry). Stage G decides from
the code, not from the event fields, whether a slot is analyzed or counted in
SKIPPED or OVERFLOW.

The lane marks an arriving event ``need_row`` when it is an analyzed frame end
(section 20.2.1 of the specification). In the cycle after it sees the arrival,
FRER looks the handle up (8.3) and sets the ``row_ok`` flop of that lane entry
when the row is in the table or its read issues in that cycle, and otherwise
in the cycle in which the read issues. It also sets ``row_ok`` at once when the
lookup gives the code overflow, and for every arrival while the walk runs, so
that no frame end waits for a row that will not come. When one lane queue
entry is released and refilled in the same cycle, FRER sees the release and
the arrival together, and the set for the arrival wins over the clear for the
release.

A release candidate with ``need_row`` set is held while its ``row_ok`` is clear
or while it arrived less than two cycles before, and no event with a higher key
leaves in that cycle. The lane keeps an age bit per queue entry for the second
condition, so the ``row_ok`` that a refilled entry's previous event left is
never taken for the new one. An analyzed frame end therefore leaves no earlier
than two cycles after its arrival, and its row is in the table no later than
cycle ``d + 1``.

As built, FRER looks an arrival up in the cycle in which it sees it, together
with the hints registered in the cycle before, so the ``row_ok`` of an
arrival in cycle ``b`` is seen in ``b + 2`` at the earliest. Because a read
issues at the earliest in the cycle after its lookup (8.3), the reads of four
hints of one cycle issue in ``r + 2`` to ``r + 5``, which leaves no cycle of
slack in the next paragraph, and an arrival read ahead of them costs a cycle
of lane wait. With the unit wired beside the lane, ``make test-anl-frer-trig``
measures the worst FRER decision at 90.95 ns with the frame ends of four ports
bunched, within the 91.04 ns of a decision without lane wait, so no wait was
seen there. No test forces the case of an arrival read ahead of four hints.

The hint precedes the frame end's arrival. At LATCOMP 0 the stream table's
response to a 64-octet frame's lookup comes in a cycle ``r`` at most 56.82 ns
after its deciding octet, one cycle ahead of the parser result (59.38 ns, the
budget of the specification without the two cycles of backlog). The frame end
is first due in the cycle ``c`` whose ``core_time`` is 68 ns after the octet,
so ``c`` is at least ``r + 5``. Four hints of cycle ``r`` are looked up in
``r + 1`` and issue their reads in ``r + 1`` to ``r + 4``. The fourth
``row_ok`` is seen in ``r + 5``, and the frame end can first leave in
``c + 1``, at least ``r + 6``. The one cycle of slack takes one arrival read
ahead of the hints. A command fetch never takes it, because it comes last.

Each lane queue keeps the keys of its first three entries in flops, so that
the release decision starts without a read of the queue's key array. At the
end of each cycle the three are taken from the next five places after the
pops, where places 3 and 4 are read from the array and the entry written in
the same cycle replaces its place's copy. The queue's peak occupancy follows
the count one cycle late, and a write of EVL_PEAKn takes the count of the
next cycle, which is the occupancy after the change of the write's cycle.

8.5 Verdict stages
------------------

Slot ``j`` of a batch is decided as though the frame ends and commands before
it in lane order were applied one by one to the row taken in stage G. The
predecessors that G's row does not yet hold are the earlier slots of the same
batch and the slots of the batch one cycle ahead, which is in V2 while this
batch is in V1. With the command slot that makes up to ten predecessors. Every
older batch has written its rows into the table at the end of its V2 cycle,
and G takes a row that V2 writes in the same cycle from V2's output.

A base ``b`` is ``R`` or the sequence number of a predecessor of the same
handle, the value that ``R`` can hold when the slot is reached. An origin
``o`` is ``R``, or the sequence number of a predecessor that the chain may
take by take-any. Stage V1 computes, from the row ``(R, HISTORY, FILL,
TAKE_ANY, LAST, TIMEOUT)``, the slot's sequence number ``s`` and time ``t``
and its predecessors, the following terms.

* ``s - b`` modulo 2^16, as a signed number, for every base, and ``s = s_i``
  for every predecessor ``i``.
* The HISTORY bit of ``s`` within the window of ``R``.
* For every base, the lost-any term. It is the OR of the clear HISTORY bits
  at the sequence numbers ``q`` from ``b - 127`` to ``s - 128`` that lie in
  the window of ``R`` below FILL, with the positions of every predecessor
  masked. A masked number is always received while the origin is ``R``: a
  predecessor that did not pass was a duplicate of a received number, or
  rogue and outside the range. So the mask needs no correction for
  predecessors that did not pass.
* For every base and origin, the length of the range from
  ``max(o + 1, b - 127)`` to ``s - 128``, which is
  ``min(s - o - 128, s - b)`` when positive, and for every predecessor whether
  its sequence number lies in the range. A number in this range lies beyond
  the window of ``o`` and counts as received only when a passed predecessor
  carries it.
* The timeout compares ``t >= LAST + T x 1,024`` and ``t >= t_i + T x 1,024``
  for every predecessor, where ``T`` is the row's effective timeout (TIMEOUT,
  or GLOBAL_TMO for 0), which stage G forms. When the batch ahead holds a
  SET_TIMEOUT of the handle, the same compares are also formed with its
  argument (or GLOBAL_TMO for 0). Each compare sums three operands and forms
  only the carry out, so no 64-bit difference is built.

Stage V2 runs the narrow chain in slot order over the batch. After each
position it carries the base, the origin, FILL, TAKE_ANY, the last passed
time, TIMEOUT and whether the position passed. A frame
taken by take-any, after a reset by the timeout or after a CLEAR, becomes the
origin. For each slot V2 selects the terms of its base and origin and gives
the case of section 20.3.3. A frame that advances the window counts a loss
when one of the following holds.

* The origin is ``R`` and the lost-any term of its base is set.
* The range beyond the origin is longer than the number of passed
  predecessors since the origin that lie in it.

Once the origin has moved to a predecessor, G's HISTORY is not used, because
the numbers behind the origin lie at or above FILL and are never lost. A
SET_TIMEOUT in the chain switches the later slots to the compares with its
argument. V2 then builds the row after the batch for every handle it touched,
shifting HISTORY once by the total advance, or starting it empty at a take-any
frame, and setting the bits of the passed frames. It writes the rows into the
table at the end of the cycle. The chain carries sequence numbers, FILL and
select bits, and selects times without arithmetic, so its serial part is
narrow. The row build after it is one 128-bit shift. V2, together with G's
forward mux that takes V2's rows in the same cycle, is the longest path of
the unit and is the first to be checked in synthesis. The timeout compares of
V1 are checked with it.

As built, no output of V2's chain feeds the table or stage G in the same
cycle. V2's rows are registered with their effective timeouts, formed with
GLOBAL_TMO of V2's cycle by the selects that build the rows, and are written
into the table from that register one cycle later.
A batch whose G cycle is the V2 cycle of a batch two ahead takes that batch's
rows in V1 from the register, with a one-hot select that G forms from the
entry indexes. A batch whose G cycle is the write cycle takes them in G from
the same register. Both forwards start from flops, and the one in V1 puts a
seven-way select in front of V1's terms. Every table row, and every row in the
state write-back buffer, carries a flag for a zero TIMEOUT, so G selects the
effective timeout with no zero test behind its row select.

``make synth-unit UNIT=isl_frer`` (slow corner, with the unit port delays of
Islander-TSN Verification, section 3.4) gives 364,621 cells and 43,304
flops with 96 macros. The estimate meets 2,560 ps with 80 ps to spare, and
its latest path runs from stage G's registers into a V1 timeout compare. The
path report, with longer wires and less repair, still misses by 407 ps, and
all of its 100 worst endpoints are in V2's row register, on paths from the
carried chain state through the six positions and the row build. Before the
chain state was carried, the same target missed by 261 ps in the estimate
and by 578 ps in the path report, both in V2. V2 therefore still needs a
shorter chain or row build, or a split over two cycles, for the path report
to meet the period.

The timeout compares start from flops with their operands ready. Stage G
forms the effective timeout of every slot's row (and of the command's row)
while it takes the row, and the effective argument of the command that is in
V1 in the same cycle, which is the command of the batch ahead when the batch
reaches V1. No zero test or select then lies in front of the add. The state
row keeps its 249 bits. G forms the effective timeout of a row that it takes
from V2's output like any other field, by choosing among the effective values
of the row's TIMEOUT and the two command arguments with the same selects that
build the row, so no zero test follows V2's chain. The deadline itself
(``LAST + T x 1,024``) is not formed in G, because G does not hold the frames'
times, and a LAST forwarded from V2 would put a 64-bit add behind V2's chain.

The batch ahead is not run through the chain again. In its own V2 cycle the
chain state after each of its positions (TAKE_ANY, the CLEAR flag, the base,
origin and last passed pointers, the timeout select and whether the position
passed) is registered, and in the next cycle it stands for positions 0 to 5.
The register is written in every cycle, so it always holds the batch that V1
presents as the batch ahead. Position ``6 + n`` of a batch becomes position
``n`` of the next. A pointer to ``R`` or to the batch before becomes a pointer
to ``R``, because the next batch's row already holds that batch's rows, and a
SET_TIMEOUT of the batch becomes the command ahead. The serial part of V2 then
spans the six positions of the batch instead of twelve, and no cycle is
added.

Every effective timeout of a batch is formed with GLOBAL_TMO of the batch's
G cycle, and every frame is judged once, in its own V2 cycle, so a write of
GLOBAL_TMO applies to the batches that pass G from the next cycle on. V1
forms no timeout compare for the positions of the batch ahead, because their
outcome is taken from the carried chain state.

V1 forms its pair terms for every pair whatever the handles and uses them only
where the handles match. A batch holds at most five slots and the batch ahead
five frame ends and a command, so V1 forms 10 pair terms within the batch and
25 against the frame ends of the batch ahead. A command slot has no sequence
number and forms no pair term. Every modular compare of the chain is done on
the 16-bit difference, so a window that straddles the wrap of the sequence
number needs no special case.

8.6 Counter pipeline
--------------------

Stage C1 builds, for every analyzed slot, the mask of the sequence numbers
that leave the window at that slot and were never received, from G's row, the
base and origin that V2 chose and the sequence numbers of the passed
predecessors. It uses the same three conditions as the verdict, so the count is
not 0 exactly when LOST is set. C2 counts the mask, giving LOST for that slot.

The counter side is built as ``isl_frer_counts`` with ``isl_frer_cnt_queue``,
``isl_frer_cnt_wb`` and ``isl_frer_cnt_add``, and is tested alone
(``unit/frer_counts``). No top instantiates it yet. It has one request queue
of 32 entries, a counter pipeline on the counter memory, an eight-row
write-back buffer and the clearing walk of that memory.

The stage that admits a batch (G) claims one place for every counted frame
end of the batch and one for its command, and admits the batch only when the
claim is no more than the room ``m_room``. The room is a counter of the
places not yet promised. It starts at 32, loses every claim in the cycle of
the claim and gains one place for every request issued. Requests still in
C1 and C2, and those in the intake register, therefore all hold places, and
the room stays exact for any number of cycles between the claim and the
queue. A batch that does not fit passes as section 20.6.2 of the
specification gives.

In the cycle in which C2's lost counts are valid, the requests of the batch
are presented in six slots, the frame ends in slot order and the command in
slot 5. The following table lists the fields of a request
(``ISL_FRER_CQ_*``).

============  =====  ========================================================
Field         Bits   Meaning
============  =====  ========================================================
OP            2      0 counted frame end, or the CMD code of the command
HANDLE        12     stream
TIME          64     frame time in ns
LEN           14     WIRELEN
PASSED        1      the frame passed
DUP           1      the frame is a duplicate
OOO           1      the frame passed out of order
ROGUE         1      the frame is rogue
RESET         1      the frame reset the stream by the timeout
LOST          8      lost count of the slot from C2
SNAP          1      READ of the snapshot view (CMD.SNAP)
============  =====  ========================================================

A counted frame end that is not analyzed has every verdict bit and LOST
zero. The slots are registered and written into the queue in the next cycle,
so the write offsets and the entry decode start from flops. A cycle whose
requests do not fit would drop all of them, which the claim rules out and
the unit's checker asserts.

The following table gives the stages of one request. A request is issued
when the queue holds one, the walk is over, and the buffer's rows plus the
writing requests in stages R, C and W number fewer than eight.

=====  =====  =============================================================
Cycle  Stage  Work
=====  =====  =============================================================
0      I      issue, counter row read for a counted frame end or a READ
1      R      row from stage W when it holds the stream, else from the
              buffer, else from the memory
2      C      row from stage W when it holds the stream (the request issued
              one cycle before), counts added, snapshot copy, READ view
3      W      finished row in the stage register, into the buffer at the
              end of the cycle. DONE and the READ result are valid
=====  =====  =============================================================

Counted frame ends and CLEAR write back, and READ and SET_TIMEOUT do not.
CLEAR needs no read, because its row is all zero. The buffer keeps one row
per stream by merging a new row into a waiting one, except into the head
while it drains. It drains its oldest row in every cycle with no issue, and
a row stays visible to the lookup until the end of that cycle. The following
table gives where a request B takes the update of an earlier request A of
the same stream that writes back, by the cycles between their issues.

=======  ===================================
Spacing  Where B takes A's update
=======  ===================================
1        B's stage C, A in W
2        B's stage R, A in W
3+       B's stage R, buffer or memory
=======  ===================================

The forward select of stage C is formed in stage R and registered, so stage C
starts from flops with a 2:1 select in front of the eight 64-bit adds. The
snapshot copy compares UPDATED and the frame time with the key held in the
unit (``m_key``), which a ``snap_valid`` pulse sets for the requests that
reach stage C from the next cycle on.

After reset the unit writes a zero row to every stream, one per cycle, for
4,096 cycles, and ``m_init`` is set meanwhile. The state memory has a walk of
its own of the same length from the same reset. No request may be claimed or
presented while ``m_init`` is set.

The following table lists the outputs of the unit. Every output is a flop.

===================  =====  ===================================================
Port                 Width  Description
===================  =====  ===================================================
``m_room``           6      places not yet claimed
``m_key_valid``      1      a snapshot key has been received since reset
``m_key``            64     snapshot key, monotonic ns
``m_done``           1      a command's request has passed stage C
``m_read_valid``     1      with ``m_done``, for a READ
``m_read_updated``   64     UPDATED as the READ found it
``m_read_counters``  512    live counters, or the snapshot view for SNAP
``m_init``           1      the clearing walk runs
``m_queue_used``     6      requests in the queue
``m_wb_used``        4      rows in the write-back buffer
===================  =====  ===================================================

With four ports of 64-octet frames (four counted frame ends of different
streams every 10.5 cycles and a READ every 37 cycles), the queue held at most
5 requests and the buffer at most 5 rows, and no batch was refused
(``make test-unit-frer_counts``, seeds 1 to 3). With batches of five
beyond what the pipeline sustains, the same test measures 0.500 requests
issued a cycle for spread streams, whose rows alternate issue and drain, and
1.000 for one stream, whose rows merge in the buffer.

Synthesized alone at 2,560 ps (``make synth-unit UNIT=isl_frer_counts``), the
unit has 93,115 cells, 15,932 of them flops, and the 80 macros of the counter
memory. It meets the clock by 13 ps in the estimate of the layout, with the
latest path from the forward select of stage C through the counter adds into
the row register of stage W. Synthesis trades spare time for area on this
path and estimates that a build for speed would have about 820 ps to spare.
The static timing report of the same netlist without the layout estimate
puts the path 108 ps short. Laid out alone under the block's constraints
(``make pnr-unit UNIT=isl_frer_counts``), the unit has every net routed, no
routing violation, a worst setup slack of 304.9 ps (WC) and a worst hold
slack of 4.0 ps (BC), and the routed netlist is proved equal to the RTL.

8.7 Commands
------------

A command that software writes into CMD is accepted into a command register
and first fetches its row like a hint. It enters V1 as a sixth slot behind the
batch of the first cycle after its row is ready, with no lane batch when the
lane presents none, and is a predecessor of the next batch like any slot. CLEAR acts in the chain as a reset of the row, and
SET_TIMEOUT as a change of TIMEOUT, for every later slot. READ takes the state
from V2's row after the batch. Every command then passes C1 and C2 as a count
request behind the batch's frame ends, where CLEAR clears the counters and
READ takes them. STATUS.DONE is set when the counter part is final.

As built, the command register moves through four states: fetch, in which the
command is looked up with the hints each cycle until it has an entry, wait,
in which its entry is pinned until its row is ready, the cycle in V1, and run,
until the counter pipeline reports the command done. A command whose batch is
not admitted in V1 (8.6) returns to wait and enters V1 again. The command
takes TIMEOUT_ARG in the cycle of its CMD write.

8.8 What is in flight
---------------------

The following table lists where the state of one stream can be at the start
of a cycle, newest first, and which reader takes it from there.

========================  =========================================  ===================
Place                     Written                                    Taken by
========================  =========================================  ===================
V2 output                 end of the batch's V2 cycle                G (forwarded),
                                                                     V1 pair terms
row table                 V2, read data, hint allocation             G, V1
state write-back buffer   freed dirty rows                           read data merge
state memory              buffer drain in cycles with no read        read data
========================  =========================================  ===================

The state memory is single-port. A read is issued in every cycle in which one
is queued, and the buffer drains its oldest row in the other cycles. A victim
enters the buffer only when it has a free place (8.3), so the buffer never
overflows and a read never waits for it.

8.9 Reset
---------

A core reset empties the row table, the side array, the read queue, stages G to
C2, the request queue, both write-back buffers and the command register, and
clears ``row_ok``. Updates in flight are lost, and the walk writes a cleared
row to every stream of both memories. While the walk runs, hints are ignored,
and every arrival gets the code skipped with its ``row_ok`` set at once, so the
lane holds nothing. A frame end that arrived during the walk is given a zero
verdict and counted in SKIPPED however late it is released, and one that
arrives after the walk is handled normally. No signal other than ``row_ok``
passes from FRER to the lane.

8.10 Cases
----------

The following table works cases through the stages. Cycles are numbered from
the release ``d`` of the first batch involved.

=========================================  ========================================================
Case                                       Outcome
=========================================  ========================================================
replicas A (port 0) and A' (port 1) of     both in one batch, slots 0 and 1. One hint entry
one stream, ``s`` = 9, ``R`` = 8, in one   serves both. V1 of A': ``s - s_A = 0``. V2: A
cycle                                      advances by 1 and passes, A' is a duplicate. Both
                                           verdicts in ``d + 4``, row with ``R`` = 9 in the
                                           table at the end of ``d + 3``
A released in ``d``, A' in ``d + 1``       A' is in V1 while A is in V2. A is a predecessor of
                                           A' through the batch ahead, so A' is a duplicate
                                           with no wait
CLEAR accepted while A is in V2            CLEAR enters V1 behind the next batch. A's row
                                           reaches the table first, CLEAR resets it, a later
                                           frame end is taken by take-any
``R`` = 0xFFFE, HISTORY bits 0 to 3,       ``s - R`` = 5. Positions 123 to 127 (0xFF83 down
``s`` = 0x0003                             to 0xFF7F) leave, LOST counts those below FILL, the
                                           new row has ``R`` = 3 and bit 5 set for 0xFFFE
``R`` = 100, FILL 128, HISTORY full but    90 is out of order and passes. 218 advances by 118,
bit 10 (90). Batch N holds 90 (port 0),    and 0xFFE5 to 90 leave. 90 is masked in the
batch N+1 holds 218 (port 1)               lost-any term and carried by a passed predecessor,
                                           so 218 has a zero verdict and LOST + 0
``R`` = 100, FILL 128, HISTORY full.       200 advances with nothing lost, 173 and 174 are out
Batch N holds 200, 173, 174 (ports 0,      of order. 300 leaves 101 to 172 unreceived: LOST,
0, 1), batch N+1 holds 300 and 302         LOST + 72. For 302 the base is 300 and the range is
(ports 0, 1)                               173 to 174, both carried by passed predecessors, so
                                           its verdict is zero
core reset with rows in V2 and the         stages, table, queues and buffers emptied. The walk
buffer                                     clears both memories. No row is written late
token with a batch holding an analyzed     token and batch are taken by the sequencers' input
frame end                                  register together, and the verdict joins them in the
                                           match stage, so a window is judged as without FRER
window of ``r + T`` ending 2 ns after an   the event, the token and the verdict are judged in
event whose FRER verdict completes the     one chain cycle in slot order, so the event is seen
stage                                      inside the window and the token after it
=========================================  ========================================================

8.11 Latency budget
-------------------

The following table compares the decision latency of this design, hop by hop,
with the 34 cycles (87.04 ns) allocated to the block, at LATCOMP 0 and with no
lane wait. The design's cycles are those of section 18.5.1 of the
specification up to the lane, and those of 8.2 after it.

=============================================  ==========  ====================
Hop                                            Allocated   This design
=============================================  ==========  ====================
receiver, pins to FIFO write                   6 receive   6 receive
receive FIFO                                   4           3
entry to event (parser to event builder)       8           13, and 2 of backlog
event lane, quantization and output            8           4
FRER                                           5           0
trigger sequencer                              3           5
octet to end of entry, port time, lag margin   --          6.56 ns
total                                          87.04 ns    91.04 ns
=============================================  ==========  ====================

The design exceeds the allocation by 4.00 ns, because the path from the entry
to its event takes 13 cycles and not 8, and the sequencers take 5 and not 3
(the input register and the difference stage of 8.2). Every event class,
analyzed frame ends included, is decided at ``68 + 2.56 x (9 + W)`` ns after
its deciding octet with a lane wait of ``W`` cycles. That is 91.04 ns without a
wait, 93.60 ns with one cycle and 96.16 ns with two, so the target of a
decision below 100 ns with four ports of 64-octet frames at line rate and frame
ends bunched holds for a lane wait of up to three cycles (98.72 ns). The wait
with the lane's hold for rows (8.4) is not yet measured. Recovering the
allocation needs a shorter path from the entry to the event, which this design
does not change.

8.12 Ports and memories
-----------------------

The following table lists the ports of ``isl_frer``. ``S`` is 5, the number
of event slots. The register bus, ``clk``, ``rst_n``
and ``core_time`` stay as in section 7.9, and the event and token ports of
that section go away.

=================  =========  ===============  ==================================================
Port               Direction  Width            Description
=================  =========  ===============  ==================================================
``s_sid_valid``    in         4                stream table response of port p
``s_sid_hit``      in         4                the response found a key
``s_sid_handle``   in         4 x 12           handle of the response
``s_ph_valid``     in         4                parser result of port p, ``ph_valid``
``s_ph_data``      in         4 x 152          parser result of port p, ``ph_data``
``s_arr_valid``    in         5                lane accepted an event from source k
``s_arr_index``    in         5 x 5            queue index of that event
``s_arr_row``      in         5                the event is an analyzed frame end
``s_arr_handle``   in         5 x 12           ``ISL_PH_HANDLE`` of that event
``s_rel_valid``    in         S                lane released an event into slot k
``s_rel_source``   in         S x 3            source of slot k
``s_rel_index``    in         S x 5            queue index of slot k
``m_row_ok``       out        5 x 32           row read issued for the lane entry
``s_ev_valid``     in         S                lane batch, slot k valid
``s_ev_data``      in         S x 480          lane batch, event of slot k
``m_vd_valid``     out        S                verdict of slot k, two cycles after the batch
``m_vd_kinds``     out        S x 4            verdict bits of slot k
``snap_valid``     in         1                snapshot key pulse
``snap_key``       in         64               snapshot key, monotonic ns
=================  =========  ===============  ==================================================

The arrival and release ports come from the lane's registers of cycle ``b``
and ``d`` and are seen one cycle later. The stream table responses are those
that the ports' parsers receive, taken in the same cycle. Every output is a
flop. The unit never applies backpressure and holds no events. The
trigger sequencers gain ``s_vd_valid`` (5) and ``s_vd_kinds`` (5 x 4), which
carry FRER's verdict register into their match stage, and they register the
lane's events and token at their input.

The state and counter memories keep the sizes of section 7.10, but each gets
its own address and enable. An analyzed frame end reads 249 state bits when
its row enters the row table, and a changed row writes them when it leaves. A
counted frame end reads and writes 1,088 counter bits. The row table (32 rows
of 249 bits with handles), the side array (160 entries of 7 bits), the read
queue (32 entries of an entry index and a handle), the request queue (32
entries) and the two write-back buffers (8 state rows and 8 counter rows with
their handles) are flops, because every row of the table and the buffers is
compared in every cycle and the table is read for five slots at once.

8.13 Changes to the specification
---------------------------------

Chapter 20 of the specification describes the new unit. The following table
lists the other sections that changed when it was wired in, and how.

===============  ==================================================================
Section          Change
===============  ==================================================================
18.1, 18.4.5     the lane feeds the sequencers, the statistics unit and the latency
                 correlator directly, and ``ISL_EV_FRER`` is 0 in every lane event
18.4.2, 18.4.3   an analyzed frame end is held until FRER has issued its row read,
                 and in the cycle after its arrival. A late one is presented in
                 cycle ``b + 4`` or later
18.5.2           decision at ``L_evt + LATCOMP + 2.56 x (9 + W)`` ns for every
                 event class, FRER verdicts included (91.04 ns without a wait)
18.6             13 cycles plus the wait to the packer, limit 100.9 ns for a wait
                 of up to one cycle
19.2.1, 19.2.4   the FRER field is FRER's verdict for the slot, given two cycles
                 after the batch, and the decision cycle is the fifth after the
                 lane presents the event
19.2.5, 19.2.6,  no late firing at DELAY 100 ns while LATCOMP stays at or below
19.6.2           8.9 ns without a lane wait and 6.4 ns with one cycle, and a
                 notice six cycles after the lane presents the event
19.2.7, 19.3     ARM, DISARM and ``cfg_apply`` keep their place in lane order, and
                 a write that arrives in the cycle of ``cfg_apply`` or in the
                 cycle after it is executed up to two cycles later
===============  ==================================================================
