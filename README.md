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
| `doc/interface.rst` | Specification: host messages, ordering, errors, PHY interface, registers, resets, admission and QoS, targets |
| `doc/architecture.rst` | Microarchitecture, units, storage, latency budget |
| `doc/design_review.rst` | Review findings on the plan and on the later changes, and the tests that cover them |
| `doc/protocol_models.rst` | Murphi models of the extent protocol and the tracker pipeline |
| `doc/test_plan.rst` | Cover points of the test plan, formal proofs and their sizes |
| `sw/include/epm_regs.h` | Register header for software |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, packages in `rtl/pkg`, common blocks in `rtl/common`, file lists `rtl/epm_direct.f` and `rtl/epm_switched.f` |
| `dv/` | DDR5 device model (`dv/ddr5`), unit tests (`dv/unit`), shared unit-test package (`dv/common`), top-level environment, testbenches and tests (`dv/env`, `dv/tb`, `dv/tests`), cover points (`dv/cover`, `dv/coverage`), mutant table (`dv/mutants`) |
| `formal/` | SymbiYosys harnesses and properties |
| `model/` | Murphi protocol models |
| `syn/` | OpenROAD flow configuration, constraints and macro models |
| `sw/` | C register header |

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

`.ci/run` runs exactly that after checking its tools. It needs Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, eqy and yices on the path, and Python 3. `make test`
prints one line per test and closes with `N passed, N failed`. A test listed as a known
failure runs and is reported as XFAIL, but does not fail the target. `.ci/run` also
names the targets that still miss their limit (`coverage` and `formal`, see the known
issues): they run and print their result, but their failure alone does not fail the job.

`make model` runs the protocol models with rumur. `make synth` runs unit-by-unit
synthesis and pre-layout timing with the OpenROAD flow in `$FLOW_HOME`. One scheduler
mapped to about 270,000 cells before the pick table, so the whole top was synthesized unit
by unit from one config and SDC, with 30% of the clock period as input and output delay
on every unit port. Neither target runs in CI, and `make pnr` does not exist yet.

## Features

The list below says what is built and what the tests of `make test` exercise at the top
level. Unit tests exist for every unit.

| Feature | State |
|---|---|
| Host ports, both builds | Credits per host and class, 128 tags per host, message checks, gray-coded crossings with flush handshake, response buffer and response credits. Tested at the top level (`direct_tags_all`, `direct_credits_all`, `switched_credits_all`, `direct_malformed`, resets) |
| Switched ingress pool | One free list of 64 slots shared by both lanes, so any spread of hosts over the lanes works. Tested at the top level (`switched_pool_lane0`, `switched_pool_lane1`, `switched_pool_spread`) |
| Address decode | Eight ranges per host, 512 extents, 256-byte interleave, XOR bank hash, two stages. Tested at the top level |
| Extents | Add, Release with epoch drain, Reassign, dirty bit, four clear slots with background and demand clear, zero fill, parked writes to uncleared regions. Tested at the top level (`direct_extent*`, `direct_corner_release_reads`, `direct_release_stalled`, `direct_corner_release_held`, `direct_corner_clear_slots`), with one known failure |
| Ingress QoS | Pools, per-host queues per class, token buckets, cap mode, latency class first, two-stage admission with the empty bypass, reservations, background clear on idle capacity plus a minimum rate, load hints. Tested at the top level (`direct_qos_tokens`, `direct_shadow_commit`, `direct_clear_*`, `direct_held_write_*`) |
| Tracker | 256 entries, write-after-write, read-after-write forwarding, write-after-read vector, stage-B recheck with the host address kept for error capture, one response per entry, port generations |
| Scheduler and timing | Two-cycle selection against a pick table folded one cycle ahead, every listed DDR5 timing including tCCD_L_WR and tREFSBRD, write drain, age caps, adaptive page close. Age caps, drain and page close have known failures at the top level |
| Refresh | All-bank and same-bank modes, postponement, urgency, temperature rate, steering, firmware command queue. Tested at the top level (`direct_corner_refresh_*`, `direct_corner_fwq_traffic`) |
| Data path | Write and read buffers, (40,32) SEC-DED per beat, correction stage, poison, forward copies, each ECC report tied to the read that took the line |
| PHY interface | Slot packing, write-data and read-enable timing from programmed latencies, read alignment |
| Scrub and error log | Patrol walker over owned lines only, scrub detection counters, saturating counters, first-error capture, interrupt causes. Owned-line walk and error log tested at the top level (`direct_scrub_owned`, `switched_scrub_owned`, `direct_corner_error_log`); the scrub collision and DR-02 tests are known failures |
| Registers | APB slave, shadowed ranges and QoS with commit, latency histograms per lane (`direct_histogram`, `switched_histogram`). The register test is a known failure |

## Measured results

The table below gives each target of the specification against the figure measured
on the testbench's DDR5 model, with the test that measured it. Every test runs under
`make test`.

| Target | Limit | Measured | Measured by |
|---|---|---|---|
| Idle controller-added read latency | 22 core cycles | 19.07 cycles direct (27 samples), 19.55 switched (24 samples) | `direct_latency`, `switched_latency` |
| Random-read bandwidth, refresh on | 80% of peak | 77.7% of peak (1.554 lines per cycle) | `direct_bandwidth` (known failure) |
| Two-to-one read-write bandwidth, refresh on | 70% of peak | 76.9% of peak (1.538 lines per cycle) | `direct_bandwidth_mixed` |
| Latency class, 3 noisy ports, same-bank refresh | idle + 80 (99.9th pct.), idle + 200 (max) | +80.4 and +123.6 cycles over an idle 56.4 | `direct_lat_load_same_bank` (known failure) |
| Latency class, 3 noisy ports, same-bank, temperature flag | same | +106.8 and +118.8 over an idle 40.8 | `direct_lat_load_hot` (known failure) |
| Latency class, 3 noisy ports, all-bank refresh | same | +178.8 and +214.8 over an idle 42.0 | `direct_lat_load_all_bank` (known failure) |
| Latency class, 15 noisy hosts, same-bank refresh | same | +63.6 and +70.8 over an idle 56.4 | `switched_lat_load_same_bank` |
| Latency class, 15 noisy hosts, all-bank refresh | same | +82.8 and +97.2 over an idle of 146.4 | `switched_lat_load_all_bank` (known failure, and its idle baseline is suspect) |
| Background clear under saturating reads, minimum rate 0 | no progress | 0 zero writes in 8,192 cycles | `direct_clear_starved` |
| Background clear under saturating reads, minimum rate 128 per 1,024 cycles | within 10% | 1,014 of 1,024 expected | `direct_clear_rate` |
| Core clock | 600 MHz | not met before layout (see known issues) | `make synth` |

Pre-layout synthesis at the slow corner (`make synth`, one run per unit) gave the
figures below. Units not listed did not finish on the shared build machine.

| Unit (build) | Cells | Area (um2) | Worst setup slack | Worst path |
|---|---|---|---|---|
| sched (direct), before the pick table | 272,636 | 27,456 | -360 ps | `i_ref_req[2]` to `o_row_cmd[49]` |
| sched (direct), pick table | 98,246 | 11,544 | -387 ps | `i_ref_req[2]` to `o_row_cmd[51]` |
| bank_timing (direct) | 85,858 | 10,521 | +56 ps | `i_cfg[15]` to `timeout_r[6]` of bank 28 |
| refresh (direct) | 4,362 | 574 | +641 ps | `i_cfg[1]` to `o_ref_req[0]` |
| qos (direct), before its last admission changes | 97,423 | 15,927 | -920 ps | `i_qos_global[32]` to `below_two_r[2]` |
| datapath (direct) | 24,902 | not reported | +686 ps | register to register |
| scrub (direct) | 6,652 | not reported | +700 ps | register to register |
| regs (direct) | 44,716 | not reported | +919 ps | register to register |
| scrub (switched) | 5,716 | not reported | +774 ps | register to register |

Other results of the last runs are below.

| Check | Result |
|---|---|
| `make test` | 126 tests: 108 passed and 18 known failures, 0 failed. 92 CPU-minutes, 23 minutes on 8 cores shared with `make mutants`. The 30 tests that had tripped a start-up false alarm of the new ABORT assertion were rerun on rebuilt binaries after its fix |
| `make elab` | No latch, loop, undriven or multiply driven net in either build |
| `make lint` | Verilator `-Wall` and slang clean on both builds, waivers in `rtl/lint/waivers.vlt` |
| `make coverage` | Not completed yet, see known issues |
| `make formal` | `extent_mgr`: no failure in a bounded check of depth 13. `cdc_fifo`: a counterexample, see known issues |
| `make mutants` | 31 rows, one of them gone (M30, its line was rewritten), 30 live: 25 killed, 5 survive and are listed in `dv/mutants/known.tsv` (M18, M21, M22, M25, M33). 56 CPU-minutes, 15 minutes on 8 cores shared with `make test` |
| `make model` | Not rerun after the four clear slots; the extent model does not yet hold them (design review R3-3) |

## Known issues

Each line below is a missed target, a test that fails, a feature not yet built or a
weakness found while building the block. A release needs every one of them closed.

- Random-read bandwidth misses the specification's 80% target at 77.7% of peak
  (`direct_bandwidth`, refresh on), after two attempts (13.7% after the first).
- The latency-class bounds are missed in the direct build. With same-bank refresh the
  99.9th percentile is 80.4 cycles over idle against the limit of 80
  (`direct_lat_load_same_bank`). With the temperature flag and with all-bank refresh
  it is further out (`direct_lat_load_hot`, `direct_lat_load_all_bank`), and the
  scheduler's own measurement misses in every refresh mode (`sched_latency`). An
  all-bank refresh blocks its rank for tRFC (177 core cycles), which alone is over the
  80-cycle allowance. The cause of the same-bank tail is not yet found.
- `switched_lat_load_all_bank` misses by 2.8 cycles (82.8 over idle), and its idle
  baseline came out at 146.4 cycles against 56.4 in the same-bank run, so the figure
  itself is not sound yet.
- The background clear makes 0.298 zero writes per cycle on an idle block
  (`direct_clear_idle`), under 90% of its full rate, because one 64 KB region lies in
  one bank group of each subchannel and consecutive zero writes wait for tCCD_L_WR. A
  walk over eight regions at once, one per bank group, reached 0.578 but raised the
  idle read latency to 27.6 cycles, so it was taken out. A demand clear takes about
  3,000 cycles per region.
- A write of host 0 in `direct_extent_traffic_garnet` completed about 39,000 cycles
  after it was sent while its extent was released and reassigned, which suggests that
  a demanded region is lost when a clear restarts. The same test read old data from a
  reassigned line before the fix of design review R3-1 and passes after it, and the
  failing case was not analysed further.
- Register access (`direct_regs`, `switched_regs`): writes to read-only registers (ID,
  STATUS, TEMP, ERR_UE, FIRST_INFO, histogram bins) are answered with PSLVERR, which the
  specification reserves for unlisted addresses, and CLEAR_STAT (0x0410) is in the
  register package and header but not in the specification.
- Scrub and host on one line (`direct_scrub_collide`, `switched_scrub_collide`, design
  review DR-11 and the requirements' corner case): the scrub read of the planted line
  did not arrive within 18,000 cycles while four clears ran, so the collision is not
  yet exercised at the top level.
- Scrub write-back dropped by a later write (design review DR-02) has no passing
  top-level test. `direct_model_t5` and `direct_model_e2` saw no scrub read in 6,400
  cycles with `SCRUB_CTRL.INTERVAL` 64, where about 100 are expected.
- Scheduler policy at the top level: a row-miss read behind a row-hit stream took 385
  cycles against an age cap of 128 (`direct_corner_sched_age`) and 2,819 cycles with
  refresh on (`direct_corner_sched_age_refresh`), writes stayed above the high
  watermark without draining (`direct_corner_sched_drain`), and six zero writes of a
  demand-cleared region were not yet in the DRAM 2,000 cycles after the traffic ended
  (`direct_extent_clear`). The page-close test (`direct_corner_page_close`) cannot
  queue its row hit within `PAGE_MAX` while clear writes run, which is a fault of the
  test or of the design, not yet decided.
- Timing at 600 MHz is not closed before layout (`make synth`). QoS misses by 920 ps
  into registers and 588 ps between registers (`i_qos_global[32]` and
  `o_adm_req[124]` to `below_two_r[2]`), after two attempts. The scheduler with
  the pick table misses by 387 ps input to output, 203 ps into registers and 105 ps
  register to output, and meets 600 MHz between registers (+195 ps). A change that
  registered the refresh targets for these paths raised the idle read latency and was
  taken out. The tracker, host port, extent manager, decoder and PHY interface did not
  finish synthesis (runs stopped for memory or after 50 minutes in ABC).
- `make pnr` does not exist yet, and the gate-level check of the synthesized netlist
  has not been run.
- `make coverage` has not completed a run on this code, so its line, branch and cover
  point figures are not known yet. It reruns every test on builds of its own, because
  coverage builds change how Verilator settles the loops it flags as UNOPTFLAT in
  `epm_pick_first` and `epm_phy_if`. `.ci/run` lists it as a known failure.
- `make formal`: `cdc_fifo` finds a counterexample. Both sides leave a flush, the
  write side pushes one word and then clears its pointer again, and the read side,
  still holding the old pointer in its synchronizer, pops that word and then slots
  never written. Whether the 500 and 600 MHz clocks and the reset rules allow this
  order is not yet settled. `extent_mgr` is a bounded check of depth 13 only. The
  proofs for the tracker, hazard ordering and the progress of the scheduler and
  refresh are not written. `.ci/run` lists the target as a known failure.
- Mutants M21, M22 and M25 (loop bounds) survive: eqy could not decide M21, crashed
  partitioning `epm_sched` for M22, and stopped on conflicting matches for M25. M18
  (loop bound of the pick-table fold) and M33 (same-bank refresh steering inverted)
  survive the scheduler test, so the steering away from banks where a latency-class
  read waits has no test yet (`dv/mutants/known.tsv`).
- CI is projected at 150 to 170 minutes on a 2-core machine, over the 120-minute limit,
  mostly because coverage rebuilds and reruns every test.
- The extent model does not yet hold four clear slots or a Release of a Clearing
  extent (design review R3-3). A two-extent version with both passes, but the
  one-extent configuration runs past five minutes and is not committed.
- The microarchitecture does not yet say how the ready vector and the pick history
  together apply tFAW when the fourth ACT back is older than the history (design review
  R3-5). `direct_corner_history_faw` finds no violation.
- The testbench's `wait_quiet` can return before queued requests are sent, so a test
  that reads counters straight after it may check too early. The load hint is checked
  only where the ports decide it. Counter saturation at 65,535 is not tested. The
  protocol-models document answers a second extent command with BUSY, and the
  specification ignores it.
- The unit tests of the data path, decoder, host port, QoS, registers, scheduler and
  tracker still carry their own random-number class and watchdog instead of the shared
  unit-test package.
