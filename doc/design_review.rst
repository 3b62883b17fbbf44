=====================================
Islander-TSN Design Review Findings
=====================================

1 Findings
==========

The architecture was reviewed before design work, and a second review of the
plan followed. Each finding below is a case that failed on the plan, with its
severity, the fix or the reason for none, and the test or run that covers it.
A test named ``unit/X`` is ``make test-unit-X``, ``integ/X`` is
``make test-integ-X``, and ``top/X`` is ``make test-top-X``. Where a unit is not
built yet, the rule stands in the specification and the test in the
verification plan.

The following table lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A record reaches the packer before the trigger marker of an earlier event
     - serious
     - The record lane releases a head only after delayed core time passes its time plus D_rec
     - ``unit/event_merger`` checks the release bound on every item. The triggered-stop test waits for the trigger sequencers
   * - DR-02
     - A stage window expires while its event is still in FRER
     - serious
     - The event-lane watermark travels as a token through FRER
     - Not built (event lane, FRER, sequencers)
   * - DR-03
     - One unmatched frame blocks the correlator's age FIFO
     - serious
     - No age FIFO. Entries keep their insertion time and a scrubber retires them
     - Not built (correlator)
   * - DR-04
     - Packer and DMA disagree on buffer boundaries
     - serious
     - The packer owns buffer boundaries and closes a buffer at a line end
     - ``unit/capture_packer`` (every remainder at a buffer end, timer close), ``top/bufends``, ``top/timer``
   * - DR-05
     - A preempted frame is inserted twice in the correlator
     - serious
     - Frame-end events carry the frame's own start time, and analysis acts on frame ends only
     - Not built (correlator, frame ends)
   * - DR-06
     - A tie against a watermark breaks port order
     - moderate
     - Watermarks are strict bounds, and ties go to the lower port number
     - ``unit/event_merger`` (tie phase), ``top/tie``
   * - DR-07
     - An AXI error loses records already sent
     - serious
     - Every record of a buffer without a written completion counts as dropped, and a marker is the first record after the restart
     - ``unit/dma``, ``unit/capture_packer`` (error rounds), ``top/axierr``
   * - DR-08
     - State that outlives the lanes is compared across a step
     - serious
     - Lanes and held state use monotonic time, and the packer converts to linear time and the epoch
     - ``unit/time_base`` (steps), ``unit/capture_packer`` (step markers), ``top/step``
   * - DR-09
     - FRER forwarding misses non-adjacent updates and software writes
     - serious
     - Every read compares against every update up to its write-back
     - Not built (FRER)
   * - DR-10
     - A one-sided reset of the receive FIFO replays stale words
     - serious
     - The FIFO takes both resets, each carried to the other side by a reset synchronizer, so both pointers are zero before either side restarts
     - ``unit/async_fifo`` (each reset alone in traffic), ``integ/smoke``, ``top/reset-port``, ``top/reset-core``
   * - DR-11
     - FRER overloads with bunched events
     - serious
     - Reads on demand every cycle with a write-back buffer
     - Not built (FRER)
   * - DR-12
     - Time sync misses 1.0 ns at small frequency offsets
     - serious
     - Both clock edges are sampled. A static sub-cycle phase cannot be observed, so the figure at small offsets is reported and listed
     - ``unit/time_base`` (servo sweep), ``top/timing``, ``top/timing-sweep``
   * - DR-13
     - DMA slots run out with completion writes
     - serious
     - Completions use their own ID and are coalesced, and descriptors are 4 KiB aligned
     - ``unit/dma`` (throughput), ``integ/smoke``, ``top/throughput``
   * - DR-14
     - FRER memory undersized
     - moderate
     - State and counters are sized apart
     - Not built (FRER)
   * - DR-15
     - Gate close table too narrow
     - moderate
     - 32 bits per class
     - Not built (gate mirror)

The following table lists the findings of the second review.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A decision in mid-frame reaches the triggers only at the frame's end
     - serious
     - An event is emitted for every word that decides a comparator, gate or error result
     - Not built (event lane). Rule in the specification, section 14.1
   * - R2-2
     - Gate state is unknown for microseconds after a step or list change
     - serious
     - Phase, entry and time left are computed before the instant, and late requests are refused
     - Not built (gate mirror). Rule in the specification, section 14.2
   * - R2-3
     - Padding an early-closed buffer to its end loses records at line rate
     - serious
     - A buffer closes at the end of its last line with a short pad record
     - ``unit/capture_packer`` (1 MiB buffer after a timer close), ``top/timer``
   * - R2-4
     - The stream table cannot hold 4,096 replicated streams
     - serious
     - 16,384 keys in two banks of 2,560 four-way rows
     - Not built (stream identification). Rule in the specification, section 14.3
   * - R2-5
     - A step inside a frame gives its end event an old key
     - serious
     - Lanes order by monotonic time, and each octet's epoch follows from its own time
     - ``unit/capture_packer`` (steps), ``top/step``
   * - R2-6
     - After an AXI error the ring resumes in the middle of an uncounted record
     - serious
     - Staging is discarded, and the packer restarts at a new buffer with the drop marker first
     - ``unit/capture_packer`` (DMA error), ``top/axierr``
