# Estepona-PMC

Estepona-PMC is a pooled DDR5 memory controller IP in SystemVerilog. Up to 16 hosts
share 128 GB of DDR5-4800 over four 32-bit subchannels (two RDIMM channels). Capacity
moves between hosts in 256 MB extents while traffic runs, each host is isolated by its
own credits, queues and token bucket, and latency-class hosts are served ahead of the
bandwidth class. The block starts above the serial link, at a 64-byte-per-cycle message
interface, and ends at a 1:4 decoded command and data interface to the PHY.

```
 host ports (500 MHz)            core (600 MHz)                                PHY (1:4)
 +-----------+   +--------+   +--------+   +---------+   +-----------------+
 | host port |==>| decode |==>|  QoS   |==>| tracker |==>| sched / timing  |==> sc0
 | CDC, tags |   | x lane |   | pools  |   | hazards |   | refresh, PHY if |==> sc1
 | credits   |<===========================| moves   |<==| data path, ECC  |==> sc2
 | rsp buf   |                             +---------+   +-----------------+==> sc3
 +-----------+        +------+   +--------------+   +-------------+
                      | regs |   | extent table |   | scrub, logs |
                      +------+   | clear engine |   +-------------+
                                 +--------------+
```

Two builds ship: `epm_direct_top` with four host ports, and `epm_switched_top` with one
upstream port of two lanes carrying up to 16 hosts.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Specification: host messages, ordering, errors, PHY interface, registers, resets, targets |
| `doc/architecture.rst` | Microarchitecture, units, storage, latency budget |
| `doc/design_review.rst` | Review findings on the plan and the tests that cover them |
| `doc/protocol_models.rst` | Murphi models of the extent protocol and the tracker pipeline |
| `sw/include/epm_regs.h` | Register header for software |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, packages in `rtl/pkg`, common blocks in `rtl/common`, file lists `rtl/epm_direct.f` and `rtl/epm_switched.f` |
| `dv/` | DDR5 device model (`dv/ddr5`), unit tests (`dv/unit`), top-level environment, testbenches and tests (`dv/env`, `dv/tb`, `dv/tests`), mutant table (`dv/mutants`) |
| `model/` | Murphi protocol models |
| `syn/` | OpenROAD flow configuration, constraints and macro models |
| `sw/` | C register header |

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

`.ci/run` runs exactly that after checking its tools. It needs Verilator 5.052 with
`verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys, eqy and Yices on the path,
and Python 3 for the coverage report and the mutant runner. `make coverage` reruns every
test on builds of its own with line, branch and user coverage and assertions on, merges the
data with `verilator_coverage` and checks it against the 90% targets and the test plan's
cover points. It does not share the test builds, because coverage counters change how
Verilator settles combinational loops (the datapath test fails a one-hot assertion in
`epm_pick_first` under coverage). `make test` prints
one line per test and closes with `N passed, N failed`. A test listed as a known failure
below runs and is reported as XFAIL, but does not fail the target. `make model` runs the
protocol models with rumur and `make synth` runs unit-by-unit synthesis and pre-layout
timing with the OpenROAD flow in `$FLOW_HOME`. Neither runs in CI.

## Features

The list below says what is built and exercised by the tests of `make test`.

| Feature | State |
|---|---|
| Host ports, both builds | Credits per host and class, 128 tags per host, message checks, gray-coded crossings with flush handshake, response buffer and response credits |
| Address decode | Eight ranges per host, 512 extents, 256-byte interleave, XOR bank hash, two stages |
| Extents | Add, Release with epoch drain, Reassign, dirty bit, four clear slots with background and demand clear, zero fill |
| Ingress QoS | Pools, per-host queues per class, token buckets, cap mode, latency class first, two-stage admission with the empty bypass, reservations, outstanding-read limits, load hints |
| Tracker | 256 entries, write-after-write, read-after-write forwarding, write-after-read vector, stage-B recheck, one response per entry, port generations |
| Scheduler and timing | Two-cycle selection with pick history, every listed DDR5 timing including tCCD_L_WR and tREFSBRD, write drain, age caps, adaptive page close |
| Refresh | All-bank and same-bank modes, postponement, urgency, temperature rate, steering, firmware command queue |
| Data path | Write and read buffers, (40,32) SEC-DED per beat, correction stage, poison, forward copies |
| PHY interface | Slot packing, write-data and read-enable timing from programmed latencies, read alignment |
| Scrub and error log | Patrol walker, saturating counters, first-error capture, interrupt causes |
| Registers | APB slave, shadowed ranges and QoS with commit, latency histograms per lane |

## Measured results

The table below gives each target of the specification against the figure measured
on the testbench's DDR5 model, with the target and test that measured it.

| Target | Limit | Measured | Measured by |
|---|---|---|---|
| Idle controller-added read latency | 22 core cycles | 19.4 cycles, worst of 17 samples | `make test` (`direct_latency`) |
| Random-read bandwidth | 80% of peak | 13.7% of peak | `make test` (`direct_bandwidth`, known failure) |
| Two-to-one read-write bandwidth | 70% of peak | not measured at the top level | none yet |
| Latency class, 99.9th percentile | idle + 80 cycles | not measured | none yet |
| Latency class, maximum | idle + 200 cycles | not measured | none yet |
| Core clock | 600 MHz | not met before layout (see known issues) | `make synth` |

Other results of the last full run are below.

| Check | Result |
|---|---|
| `make test` | 42 passed and 3 failed, the 3 being the known failures `direct_bandwidth`, `switched_access` and `switched_malformed` (run before they were marked as known failures) |
| `make mutants` | 30 live rows after three rows were drawn for M06 and M20, whose lines the scrub and tracker rewrites removed. Not rerun in full since. M22 and M25 go to eqy (`dv/mutants/equivalent.tsv`); the M21 proof returned unknown and eqy partitioning failed for M22 (crash) and M25 (conflicting matches), so M07, M13, M19, M21, M22 and M25 stay listed survivors in `dv/mutants/known.tsv` |
| `make formal` | `extent_mgr`: no failure in 13 cycles (bounded). `cdc_fifo`: fails (test plan, section 2) |
| `make coverage` | not completed, no figure measured; the datapath test fails on its coverage build |
| `make model` | Both protocol models pass in four configurations, each under five minutes |
| `make elab` | No latch, loop, undriven or multiply driven net in either build |
| `make lint` | Verilator `-Wall` and slang clean on both builds, waivers in `rtl/lint/waivers.vlt` |

`make test` took 31 minutes on a loaded 8-core machine, most of it the two top-level
builds and the full-size clear test (`decode_clear_full`), which is longer than the ten
minutes aimed at.

## Known issues

Each line below is a missed target, a test that fails, a feature not yet built or a
weakness found while building the block. A release needs every one of them closed.

- Random-read bandwidth misses the specification's 80% target. `direct_bandwidth`
  measures 13.7% of peak and is listed as a known failure. Background clear
  writes of freshly added extents compete with the reads, and reads wait several hundred
  cycles under load.
- `switched_access` fails: after an access error by host 10 in the switched build, the
  first-error capture holds host 0 instead of host 10. It is listed as a known failure.
- `switched_malformed` fails: in the switched build the MALFORMED counter read 2 after 7
  malformed messages. It is listed as a known failure.
- The 70% target for a two-to-one read-write mix has no top-level test yet. The scheduler's
  unit test prints 71% to 73% with refresh off, which leaves little margin.
- The latency-class targets under load (99.9th percentile within 80 cycles of idle, no
  read more than 200 cycles over idle) have no test yet.
- A latency-class read still waits behind a held write of the same host and class to an
  uncleared region, which can take over 500 cycles (second review, case R2-6).
- In the switched build each lane writes its own 32-slot pool bank, but credits are kept
  per host and class, so more than 32 messages pooled from one lane overflow its bank. The
  RTL asserts against it and the testbench keeps each lane within 32.
- An access error found again at admission reports a host address of zero in the
  first-error capture.
- A scrub detection is recognised by its address, so a host read of the same line while
  the scrub read is open is also marked as a scrub detection.
- The patrol walker reads every line, including extents that are Free or never written,
  and reports errors there. Scrub should be enabled only once every extent has been
  cleared.
- Timing at 600 MHz is not closed. `make synth` (pre-layout, data pins only, slow corner)
  reports negative setup slack in the QoS unit (-910 ps into registers, -555 ps between
  registers) and the extent manager (-152 ps), and the scheduler's final pick stage is
  estimated at about twice the depth that fits. The tracker, host port and data path did
  not finish synthesis in this round.
- `make pnr` does not exist yet, and the gate-level check of the synthesized netlist has
  not been run.
- The coverage target has not completed a full run, so no line or branch figure is
  measured yet. Cover points whose signals were not found are missing from the test plan
  (drain watermark and latency-class wait on the refreshed bank are approximated, see the
  test plan, section 1).
- Formal proofs cover the clock-crossing FIFO and the extent manager only. The decoder,
  tracker partition, scheduler and refresh properties are not written (test plan,
  section 2).
- The clear engine with four slots and the four-deep pick history depart from the
  reviewed plan and have not been reviewed (design review, section 3).
- Six mutants survive their unit's test (`dv/mutants/known.tsv`): M07, M13, M19 and the
  loop-bound mutants M21, M22 and M25, none proved equivalent yet (eqy returned unknown for
  M21 and failed in partitioning for M22 and M25). The three rows drawn last (M31, M32, M33)
  have not been run.
- The clock-crossing FIFO proof fails (`make formal`, test plan, section 2). The
  counterexample has the read side pop never-written slots after a second write-side
  pointer clear, with the clock ratio left free. Reachability at 500 and 600 MHz is open.
- Top-level tests for DR-02, DR-04, DR-11, R2-1 and R2-5 and the counterexample tests of
  the protocol models are not written yet.
