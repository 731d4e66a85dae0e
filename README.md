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

`.ci/run` runs exactly that after checking its tools, and installs `ccache` from
Debian when it is missing. It needs Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, eqy and yices on the path, and Python 3. Every test binary is built once,
with assertions and with Verilator line and user coverage, so each run of `make test`
leaves the coverage data that `make coverage` merges. `make test` prints one line per
test and closes with `N passed, N failed`. A test listed as a known failure runs and is
reported as XFAIL, but does not fail the target, and one that passes is reported as
XPASS. `.ci/run` also names the targets that still miss their limit (`coverage`, see the
known issues): they run and print their result, but their failure alone does not fail
the job.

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
| Host ports, both builds | Credits per host and class, 128 tags per host, message checks, gray-coded crossings with a flush handshake that holds the other side stopped, response buffer and response credits. Tested at the top level (`direct_tags_all`, `direct_credits_all`, `switched_credits_all`, `direct_malformed`, resets) |
| Switched ingress pool | One free list of 64 slots shared by both lanes, so any spread of hosts over the lanes works. Tested at the top level (`switched_pool_lane0`, `switched_pool_lane1`, `switched_pool_spread`) |
| Address decode | Eight ranges per host, 512 extents, 256-byte interleave, XOR bank hash, two stages. Tested at the top level |
| Extents | Add, Release with epoch drain, Reassign, dirty bit, four clear slots with background and demand clear, zero fill, parked writes to uncleared regions. Tested at the top level (`direct_extent*`, `direct_corner_release_reads`, `direct_release_stalled`, `direct_corner_release_held`, `direct_corner_clear_slots`, `direct_extent_restart`). The Active state is reached only after a whole extent has been cleared, which only the unit test `decode_clear_full` runs |
| Ingress QoS | Pools, per-host queues per class, token buckets, cap mode, latency class first, two-stage admission with the empty bypass, reservations, background clear on idle capacity plus a minimum rate, load hints. Tested at the top level (`direct_qos_tokens`, `direct_shadow_commit`, `direct_clear_*`, `direct_held_write_*`), and every response's load hint is checked against bounds taken from the ports |
| Tracker | 256 entries, write-after-write, read-after-write forwarding, write-after-read vector, stage-B recheck with the host address kept for error capture, one response per entry, port generations |
| Scheduler and timing | Two-cycle selection against a pick table folded one cycle ahead, every listed DDR5 timing including tCCD_L_WR and tREFSBRD, write drain, age caps, adaptive page close, bank claims for aged, draining and latency-class misses, write hold around latency-class reads. The age-cap, drain and page-close tests are known failures at the top level |
| Refresh | All-bank and same-bank modes, postponement, urgency, temperature rate, steering away from banks with a waiting latency-class read, firmware command queue. Tested at the top level (`direct_corner_refresh_*`, `direct_corner_fwq_traffic`), steering in the unit test `sched` |
| Data path | Write and read buffers, (40,32) SEC-DED per beat, correction stage, poison, forward copies, each ECC report tied to the read that took the line |
| PHY interface | Slot packing, write-data and read-enable timing from programmed latencies, read alignment |
| Scrub and error log | Patrol walker over owned lines only, scrub detection counters, saturating counters, first-error capture, interrupt causes. Tested at the top level (`direct_scrub_owned`, `switched_scrub_owned`, `direct_scrub_collide`, `direct_model_t5`, `direct_model_e2`, `direct_corner_error_log`); saturation in the unit test `err_saturate` |
| Registers | APB slave, shadowed ranges and QoS with commit, latency histograms per lane. Tested at the top level (`direct_regs`, `switched_regs`, `direct_histogram`, `switched_histogram`) |

## Measured results

The table below gives each target of the specification against the figure measured
on the testbench's DDR5 model, with the test that measured it. Every test runs under
`make test`. Latency-class figures are core cycles over the idle figure of the same run.

| Target | Limit | Measured | Measured by |
|---|---|---|---|
| Idle controller-added read latency | 22 core cycles | 19.42 cycles direct (26 samples), 19.55 switched (25 samples); samples with a refresh of their bank ahead of the data are left out | `direct_latency`, `switched_latency` |
| Random-read bandwidth, refresh on | 80% of peak | 77.9% of peak (1.557 lines per cycle) | `direct_bandwidth` (known failure) |
| Two-to-one read-write bandwidth, refresh on | 70% of peak | 75.7% of peak (1.514 lines per cycle) | `direct_bandwidth_mixed` |
| Latency class, 3 noisy ports, same-bank refresh | idle + 80 (99.9th pct.), idle + 200 (max) | +76.8 and +81.6 over an idle 40.8 | `direct_lat_load_same_bank` |
| Latency class, 3 noisy ports, same-bank, temperature flag | same | +76.8 and +78.0 over an idle 40.8 | `direct_lat_load_hot` |
| Latency class, 3 noisy ports, all-bank refresh | same | +170.4 and +174.0 over an idle 40.8 | `direct_lat_load_all_bank` (known failure) |
| Latency class, 15 noisy hosts, same-bank refresh | same | +76.8 and +81.6 over an idle 40.8 | `switched_lat_load_same_bank` |
| Latency class, 15 noisy hosts, all-bank refresh | same | +176.4 and +178.8 over an idle 40.8 | `switched_lat_load_all_bank` (known failure) |
| Background clear under saturating reads, minimum rate 0 | no progress | 1 zero write in 4,096 cycles | `direct_clear_starved` (known failure) |
| Background clear under saturating reads, minimum rate 128 per 1,024 cycles | within 10% | 510 of 512 expected | `direct_clear_rate` |
| Core clock | 600 MHz | not met before layout (see known issues) | `make synth` |

Pre-layout synthesis at the slow corner (`make synth`, one run per unit) gave the
figures below. Core-clock inputs of a unit carry their 30% budget as a maximum and
minimum delay from the port, which before layout equals an input delay and keeps the
timing search of units with wide table inputs short. The extent manager, tracker and
host port are mapped with ABC's area script, because its speed script ran past 40
minutes on them. The extent manager and the tracker did not finish within 40 minutes.

| Unit (build) | Cells | Area (um2) | Worst setup slack | Worst path |
|---|---|---|---|---|
| sched (direct), pick table | 98,246 | 11,544 | -387 ps | `i_ref_req[2]` to `o_row_cmd[51]` |
| bank_timing (direct) | 85,858 | 10,521 | +56 ps | `i_cfg[15]` to `timeout_r[6]` of bank 28 |
| refresh (direct) | 4,362 | 574 | +641 ps | `i_cfg[1]` to `o_ref_req[0]` |
| qos (direct) | 97,423 | 15,927 | -920 ps | `i_qos_global[32]` to `below_two_r[2]` |
| decode (direct) | 45,985 | 4,242 | +260 ps | `i_ranges[259]` to `s1_extent_r[7]` |
| decode (switched) | 59,522 | 5,399 | +41 ps | `i_msg[562]` to `s1_extent_r[5]` |
| phy_if (direct) | 26,680 | 3,578 | +562 ps | `i_timing[29]` to `u_wr_queue.slot_r[25][9]` |
| host_port (direct), area-mapped | 94,245 | 15,052 | -120 ps | `i_line[515]` to `u_rsp_buf.free_r[15]` |
| datapath (direct) | 24,902 | not reported | +686 ps | register to register |
| scrub (direct) | 6,652 | not reported | +700 ps | register to register |
| regs (direct) | 44,716 | not reported | +919 ps | register to register |
| scrub (switched) | 5,716 | not reported | +774 ps | register to register |

The sched, bank_timing, refresh, qos, datapath, scrub and regs rows come from earlier
runs and were not repeated after the latest scheduler and scrub changes.

Other results of the last run of `.ci/run` on this tree (8 cores) are below.

| Check | Result |
|---|---|
| `make lint` | Verilator `-Wall` and slang clean on both builds, waivers in `rtl/lint/waivers.vlt`. 81 s |
| `make test` | 129 tests: 116 passed and 13 known failures, 0 failed. 106 CPU-minutes of runs and 39 of builds, 1,464 s |
| `make elab` | No latch, loop, undriven or multiply driven net in either build. 313 s |
| `make coverage` | Verilator line and branch points of `rtl/`, each counted once per source position, from the data of every passing run of `make test`: lines 673 of 678 (99.3%), branches 969 of 976 (99.3%), no exclusions. Cover points: 37 of 40 hit, so the target fails (see known issues) |
| `make formal` | Both proofs pass as bounded checks: `cdc_fifo` in both directions at the specified 500 and 600 MHz clock ratio, depth 80 (the faster clock completes at most 40 cycles), and `extent_mgr` at depth 13. 307 s |
| `make mutants` | 31 rows, one gone (M30, its line was rewritten), 30 live: 25 killed, 3 proved equivalent (M18 by a Yosys equivalence proof of the two pick-table functions, M22 by an identical netlist, M25 by a Yosys equivalence proof of `epm_qos_pool`), 1 waived (M21, `dv/mutants/waived.tsv`), 1 survivor listed in `dv/mutants/known.tsv` (M31). The mutant copies are built without coverage and through ccache. 41 CPU-minutes, 366 s |
| `make model` | `extent` (1,052,466 states, 90 s), `extent_pair` (1,519,764 states, 237 s) and `extent_slots` (334,936 states, 41 s) find no error. The tracker models were not rerun |

## Known issues

Each line below is a missed target, a test that fails, a feature not yet built or a
weakness found while building the block. A release needs every one of them closed.

- Random-read bandwidth misses the specification's 80% target at 77.9% of peak
  (`direct_bandwidth`, refresh on), after two attempts.
- The latency-class bounds are missed with all-bank refresh, in both builds
  (`direct_lat_load_all_bank` +170.4, `switched_lat_load_all_bank` +176.4 at the 99.9th
  percentile), after two attempts. An all-bank refresh blocks its rank for tRFC (177
  core cycles), which alone is over the 80-cycle allowance, and about 7% of
  latency-class reads arrive during one. The scheduler's own measurement
  (`sched_latency`) misses in the all-bank modes as well.
- The background clear makes 0.298 zero writes per cycle on an idle block
  (`direct_clear_idle`), under 90% of its full rate, after two attempts. One 64 KB region
  lies in one bank group of each subchannel, so consecutive zero writes wait for
  tCCD_L_WR. A walk over four regions at once reached only 0.301 and raised the idle
  read latency to 53.97 cycles, so it was not kept. Demanded regions are cleared one at
  a time, about 3,000 cycles each, so a host with several parked writes can wait tens of
  thousands of cycles (45,301 in `direct_extent_traffic_garnet`).
- With MIN_RATE 0 and saturating reads, one zero write reached the PHY in the
  4,096-cycle window of `direct_clear_starved`, which passed before the scheduler's
  write hold around latency-class reads. The cause is not analysed.
- Scheduler policy at the top level: a row-miss read behind a row-hit stream took 283.2
  cycles against an age cap of 128 (`direct_corner_sched_age`) and 385.2 with refresh
  on (`direct_corner_sched_age_refresh`). About 120 of those cycles are spent ahead of
  the scheduler queue, and the specification does not say from which point the age cap
  counts. `direct_corner_sched_drain` sends 64 writes to one bank, so tCCD_L_WR allows
  one drain write per 12 cycles and no scheduler meets its 150-cycle limit (567 cycles
  seen). `direct_corner_page_close` reads a bank that the background clear also
  writes, so the page cannot stay open. The last two are faults of the tests.
- The load-hint check finds hint 0 where its bounds give 1 to 3 in the responses that
  follow a reset (`direct_reset_core`, `direct_corner_reset_extent_core`,
  `direct_corner_reset_extent_host`). Whether the check's view of the pool after a reset
  or the design is wrong is not decided. The check leaves out what the ports cannot
  show: the lower side of the tracker and token levels, the pool during a credit
  advertisement or a commit, and responses over about 16,000 cycles. The specification
  gives no crossing latency, so the check assumes 24 core cycles each way.
- A write held in its QoS queue across a Reassign of its extent to its own host, or a
  Release and Add back to it, passes the stage-B owner check and is admitted as OK into
  a region whose clear has restarted, so the clear later zeroes it. Stage B checks the
  owner but not the drain epoch. This was found by reasoning and is not yet tested.
- Timing at 600 MHz is not closed before layout (`make synth`). QoS misses by 920 ps
  into registers and 588 ps between registers, the scheduler by 387 ps input to output,
  203 ps into registers and 105 ps register to output, each after two attempts. The host
  port misses by 120 ps (`i_line.tag` through `line_drop` and the bypass to the
  128-slot `free_r` of the response buffer). The extent manager and the tracker do not
  finish synthesis within 40 minutes, and the host port, QoS, registers and tracker of
  the switched build were not synthesized. The scheduler was not resynthesized after
  its bank claims and write holds were added.
- `make pnr` does not exist yet, and the gate-level check of the synthesized netlist
  has not been run.
- `make coverage` fails on three cover points. `c_ext_active` needs an extent whose
  whole clear has finished, about 7 ms of simulated time, which no top-level test runs.
  `c_host_first_access` looks for a request in the first host cycle after a port reset,
  but a port accepts its first message only after the credit advertisement, so the
  point needs restating. `c_scrub_host_ue` asks for a host and a scrub uncorrectable
  report in the same cycle, while `direct_scrub_collide` and `switched_scrub_collide`
  bring both reads of the line into flight together and pass without reaching that
  cycle. `.ci/run` lists the target as a known failure.
- `make formal` holds bounded checks only (`cdc_fifo` at depth 80, `extent_mgr` at
  depth 13). The proofs of one response per request and hazard ordering in the
  tracker, and of scheduler and refresh progress, are not written.
- CI on a 2-core machine is projected at about 115 minutes, over the aim of well inside
  120. The last `.ci/run` used about 229 CPU-minutes (42 minutes on 8 cores), most of it in `make test`
  (106 CPU-minutes of simulation and 39 of builds, which carry coverage counters) and
  `make mutants` (41).
- Mutant M31 (the write hold after a latency-class ACT disabled) survives its test,
  `sched`, which does not measure latency tails. It is listed in `dv/mutants/known.tsv`.
- eqy was not used for the equivalent mutants. It crashed on these modules, so M18 and
  M25 are proved with Yosys's own equivalence commands instead.
- The QoS settings of a shadow commit (a rate change and LAT_ENABLE under traffic) and
  the switched build's shadow commit have no top-level test.
- The unit tests of QoS, registers and the tracker still carry their own random-number
  class and watchdog instead of the shared unit-test package, because switching would
  change their random streams.
