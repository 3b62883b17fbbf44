# Islander-TSN

Islander-TSN is a four-port 25 Gb/s TSN analyzer block in Verilog-2005 for
ASAP7 at 390.625 MHz. It receives four 64-bit 25GMII-style interfaces,
timestamps every mPacket at its first data octet with 0.32 ns resolution, and
writes one record per mPacket, line event or drop into a ring in host memory,
in timestamp order across the four ports, through a 512-bit AXI4 write master.
Software configures it through an AXI4-Lite slave.

## Block diagram

```
  rx_clk[p], one of four ports            core_clk
 +--------------------+  async  +--------------------+   +--------------------+
 | isl_rx_port        |--FIFO-->| isl_record_builder |-->| isl_event_merger   |
 |  delineation       |         |  32 KiB record     |   |  record lane:      |
 |  code table, SMD   |         |  buffer, drops,    |   |  watermarks, D_rec,|
 |  CRC-32 x64, mCRC  |         |  watermark         |   |  port tie order    |
 |  timestamps        |         +--------------------+   +--------------------+
 +--------------------+                   ^ line reads            | items
 | isl_port_time      |<--+               |                       v
 +--------------------+   | servo  +------+-------------------------------+
                          |        | isl_capture_packer                    |
 pps_in --> +---------------+      |  monotonic to linear time and epoch   |
 pps_out <--| isl_time_base |----->|  markers, host-buffer boundaries      |
            +---------------+ step |  256 KiB staging                      |
                                   +---------------------------------------+
                                                   | lines, buffer closes
 s_axil_* <--> isl_regs (shadowed configuration)   v
                                           isl_dma --> m_axi_* (512-bit AXI4)
```

## Features

- Four receivers: `/S/` on any lane, 802.3br SMD and fragment-count octets
  classified through a 16-entry code table that software loads, FCS and mCRC
  checked by a 64-bit parallel CRC-32 with the open preemptable frame's CRC
  resumed across fragments, runts, giants, code errors, bad SMD, bad preamble,
  fragment-count breaks, and line events for error runs and fault ordered sets.
- Timestamps of the first data octet from per-port time counters that a servo
  keeps on core monotonic time across the clock crossing, with per-port latency
  compensation.
- Time base with PTP time (48-bit seconds, 32-bit ns, 32-bit fractional
  increment), set, scheduled steps with epochs, slew, 1PPS capture and
  generation, and activation keys for shadowed configuration.
- Records in the host ring in non-decreasing time with port-number tie order,
  time-step markers, drop markers for the record buffers, staging, a stopped
  capture and AXI errors, and host buffers closed by the packer at a record
  boundary.
- DMA with a 256-entry descriptor ring, 4 KiB bursts with up to 16 outstanding,
  coalesced completions on their own AXI ID, overwrite mode and interrupt
  moderation.

The header parser, stream identification, gate mirror, preemption tracker,
event lane, trigger sequencers, FRER analyzer, latency correlator and
statistics are not built. The trigger outputs rest low, the trigger inputs are
unused, and the triggered-stop capture mode behaves as the continuous ring.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, record and ring formats, behaviour |
| `doc/design.rst` | unit contracts and wrappers |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/verification.rst` | test plan and results |
| `sw/isl_tsn_regs.h` | register header for software |
| `tools/README.rst` | tool versions and which tool runs each step |

## Build and test

The test command is `make ci`. It runs `make lint` (Verilator and slang),
`make elab` (the whole design read by synthesis with no latch, loop, undriven
or multiply driven net), `make test` (unit, integration and top-level tests)
and `make mutants` (deliberate one-line faults in copies of the RTL, table in
`dv/mutants/table.csv`). `.ci/run` installs the packages the tests use and
calls it. A test listed in `dv/known_issues.txt` runs but does not fail the
check. `make synth` runs outside CI. Layout (`make pnr`) is not set up yet.

## Measured results

The following table lists the figures measured so far and the make target
that measured each.

| Figure | Result | Target |
| --- | --- | --- |
| Synthesis, slow corner, 2,560 ps, whole design | 389,539 cells (91,652 flops), 49 `fakeram7_256x256` and 64 `fakeregfile_128x64` macros, 209,702 um2; met with 89 ps to spare by the synthesis estimate before layout | `make synth` |
| Four ports at line rate, 65-octet frames, snap 128, AXI 80% acceptance and responses within 2 us, 40 us | 147.0 M records/s offered, 147.1 to 147.3 M written, no drop | `make test-integ-smoke` |
| Pins to the record's last AXI beat, low load, 64 and 1,500-octet frames | 169 to 175 ns and 98 to 107 ns | `make test-integ-smoke` |
| Record time against the pin time, locked ports at +/-100, +40, -30 ppm | within 0.038 ns | `make test-integ-smoke` |
| DMA alone, 4 KiB buffers, 80% acceptance, 2 us responses | 157.6 to 158.8 Gb/s, 4.8 M buffers/s | `make test-unit-dma` |
| Servo error per port at +/-100, +/-50, +/-25 ppm | at most 0.035 ns | `make test-unit-time_base` |
| Servo error per port at 10 ppm and below | up to 0.644 ns | `make test-unit-time_base` |
| Receiver, pins to FIFO write | 6 receive cycles | `make test-unit-rx_port` |
| Top level, worst-case traffic (65-octet and preempted frames), 80% acceptance, 2 us responses, 60 us | 124.0 M mPackets/s, no drop | `make test-top-throughput` |
| Same frame on two ports, +100/-100, +50/+25 ppm, after 100 us | within 0.016 ns | `make test-top-timing` |
| Same frame on two ports, +10/0 and 0/-10 ppm, after 100 us | 1.25 ns and 1.15 ns, over the 1.0 ns target | `make test-top-timing-sweep` |
| Mutants | 28 of 30 killed, 2 waived as equivalent (`dv/mutants/waivers.txt`) | `make mutants` |

## Known issues

- Below about 25 ppm of port clock offset the servo cannot observe a static
  sub-cycle phase within 100 us, so two ports can disagree by up to 1.25 ns,
  over the 1.0 ns target (`test-top-timing-sweep`, listed in
  `dv/known_issues.txt`). Such ports also stay time-unlocked for up to 335 us.
- Record times lie 2.53 ns, one core cycle, below the exact first-octet time
  counted from the zero point of monotonic time. The specification does not yet
  fix which clock edge stands for a word at the receive pins.
- After a core reset alone, a port's time runs ahead until the servo acquires
  it again, and after a port reset it restarts from 0. The record builder
  replaces such first-octet times by a time on the first-octet scale and marks
  the records time-unlocked (specification 6.9).
- In the cycle in which one side of the receive FIFO sees the other side's
  reset, the pointer flops can go metastable, and no simulation shows the
  outcome.
- The record builder's top module holds 640 lines, a little over the
  600-line guide.
- Layout, gate-level simulation, equivalence of the synthesized design,
  coverage and formal proofs are not run yet. The top-level testbench also
  builds in Verilator, in about 40 minutes, outside CI.
- The analysis units listed under Features are not built.
