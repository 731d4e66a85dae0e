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

`.ci/run` runs these targets after checking its tools, and installs `ccache` from
Debian when it is missing. It starts `make elab` and `make formal` in the background
on a quarter of the cores (one job on two cores) while lint, test and coverage run,
prints their logs after coverage, and runs mutants last. It needs Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys, eqy and yices on the path, and Python 3. Every test binary is built once,
with assertions and with Verilator line and user coverage of the RTL (the testbench
is compiled without line coverage), so each run of `make test` leaves the coverage
data that `make coverage` merges. `make test` prints one line per
test and closes with `N passed, N failed`. A test listed as a known failure runs and is
reported as XFAIL, but does not fail the target, and one that passes is reported as
XPASS. A known failure that does not build or reaches the wall-clock limit is a
failure. `.ci/run` can name targets that still miss their limit, which would run and
print their result without failing the job alone. No target is named at present.

`make model` runs the protocol models with rumur. `make synth` runs unit-by-unit
synthesis and pre-layout timing with the OpenROAD flow in `$FLOW_HOME`. One scheduler
mapped to about 270,000 cells before the pick table, so the whole top was synthesized unit
by unit from one config and SDC, with 30% of the clock period as input and output delay
on every unit port. The extent manager, the tracker and the switched host port are
synthesized hierarchically, because ABC did not finish on their flat netlists, so no
logic of theirs is optimized across module boundaries. Neither target runs in CI, and
`make pnr` does not exist yet.

## Features

The list below says what is built and what the tests of `make test` exercise at the top
level. Unit tests exist for every unit.

| Feature | State |
|---|---|
| Host ports, both builds | Credits per host and class, 128 tags per host, message checks, gray-coded crossings with a flush handshake that holds the other side stopped, response buffer and response credits. Tested at the top level (`direct_tags_all`, `direct_credits_all`, `switched_credits_all`, `direct_malformed`, resets) |
| Switched ingress pool | One free list of 64 slots shared by both lanes, so any spread of hosts over the lanes works. Tested at the top level (`switched_pool_lane0`, `switched_pool_lane1`, `switched_pool_spread`) |
| Address decode | Eight ranges per host, 512 extents, 256-byte interleave, XOR bank hash, two stages. Tested at the top level |
| Extents | Add, Release with epoch drain, Reassign, dirty bit, four clear slots with background and demand clear, zero fill, parked writes to uncleared regions. Tested at the top level (`direct_extent*`, `direct_corner_release_reads`, `direct_release_stalled`, `direct_corner_release_held`, `direct_corner_clear_slots`, `direct_extent_restart`, `direct_held_write_reassign`). After a core reset the Active state is reached only after a whole extent has been cleared, which only the unit test `decode_clear_full` runs |
| Ingress QoS | Pools, per-host queues per class, token buckets, cap mode, latency class first, two-stage admission with the empty bypass, reservations, background clear on idle capacity plus a minimum rate, load hints. Tested at the top level (`direct_qos_tokens`, `direct_shadow_commit`, `direct_qos_commit`, `direct_clear_*`, `direct_held_write_*`), and every response's load hint is checked against bounds taken from the ports |
| Tracker | 256 entries, write-after-write, read-after-write forwarding, write-after-read vector, stage-B recheck of owner and stale mark with the host address kept for error capture, one response per entry, port generations. Tested at the top level through every test's scoreboard (`direct_same_line`, `direct_random_*`, `direct_model_t1` to `t4`) |
| Scheduler and timing | Two-cycle selection against a pick table folded one cycle ahead, every listed DDR5 timing including tCCD_L_WR and tREFSBRD, write drain, age caps, adaptive page close, bank claims for aged, draining and latency-class misses, write hold around latency-class reads. Tested at the top level (`direct_corner_sched_age`, `direct_corner_sched_drain`, `direct_corner_page_close`, `direct_corner_history_*`); the adaptive page timer has no top-level test (see known issues) |
| Refresh | All-bank and same-bank modes, postponement, urgency, temperature rate, steering away from banks with a waiting latency-class read, firmware command queue. Tested at the top level (`direct_corner_refresh_*`, `direct_corner_fwq_traffic`), steering in the unit test `sched` |
| Data path | Write and read buffers, (40,32) SEC-DED per beat, correction stage, poison, forward copies, each ECC report tied to the read that took the line |
| PHY interface | Slot packing, write-data and read-enable timing from programmed latencies, read alignment |
| Scrub and error log | Patrol walker over owned lines only, scrub detection counters, saturating counters, first-error capture, interrupt causes. Tested at the top level (`direct_scrub_owned`, `switched_scrub_owned`, `direct_scrub_collide`, `direct_scrub_host_cycle`, `direct_model_t5`, `direct_model_e2`, `direct_corner_error_log`); saturation in the unit test `err_saturate` |
| Registers | APB slave, shadowed ranges and QoS with commit, latency histograms per lane. Tested at the top level (`direct_regs`, `switched_regs`, `direct_shadow_commit`, `switched_shadow_commit`, `direct_qos_commit`, `direct_histogram`, `switched_histogram`) |

## Measured results

The table below gives each target of the specification against the figure measured
on the testbench's DDR5 model, with the test that measured it. Every test runs under
`make test`. Latency-class figures are core cycles over the idle figure of the same run.

| Target | Limit | Measured | Measured by |
|---|---|---|---|
| Idle controller-added read latency | 22 core cycles | 19.42 cycles direct (26 samples), 19.55 switched (25 samples); samples with a refresh of their bank ahead of the data are left out | `direct_latency`, `switched_latency` |
| Random-read bandwidth, refresh on | 80% of peak | 76.9% of peak (1.538 lines per cycle) over 24,000 cycles | `direct_bandwidth` (known failure) |
| Two-to-one read-write bandwidth, refresh on | 70% of peak | 74.8% of peak (1.496 lines per cycle) over 24,000 cycles | `direct_bandwidth_mixed` |
| Latency class, 3 noisy ports, same-bank refresh | idle + 80 (99.9th pct.), idle + 200 (max) | +75.6 and +79.2 over an idle 40.8 | `direct_lat_load_same_bank` |
| Latency class, 3 noisy ports, same-bank, temperature flag | same | +78.0 and +80.4 over an idle 40.8 | `direct_lat_load_hot` |
| Latency class, 3 noisy ports, all-bank refresh | same | +174.0 and +176.4 over an idle 40.8 | `direct_lat_load_all_bank` (known failure) |
| Latency class, 15 noisy hosts, same-bank refresh | same | +74.4 and +79.2 over an idle 40.8 | `switched_lat_load_same_bank` |
| Latency class, 15 noisy hosts, all-bank refresh | same | +171.6 and +174.0 over an idle 40.8 | `switched_lat_load_all_bank` (known failure) |
| Background clear under saturating reads, minimum rate 0 | no progress | 0 zero writes in 4,096 cycles, each host reading one subchannel | `direct_clear_starved` |
| Background clear under saturating reads, minimum rate 128 per 1,024 cycles | within 10% | 489 of 512 expected | `direct_clear_rate` |
| Row-miss read behind a row-hit stream, refresh off (section 12.4 of the specification) | RD within 224 cycles of the message (15 to enter the queue, `RD_AGE_CAP` 128, `T_AGE` 81) | 217.9 cycles | `direct_corner_sched_age` |
| Core clock | 600 MHz | not met before layout (see known issues) | `make synth` |

Pre-layout synthesis at the slow corner (`make synth`, one run per unit) gave the
figures below. Core-clock inputs of a unit carry their 30% budget as a maximum and
minimum delay from the port, which before layout equals an input delay and keeps the
timing search of units with wide table inputs short. The extent manager, tracker and
host port are mapped with ABC's area script, because its speed script ran past 40
minutes on them, and the extent manager and the tracker are mapped module by module.
The switched host port did not finish flat synthesis within 45 minutes and the switched
QoS unit was stopped after 15 minutes in Yosys's resource sharing, so neither has a row.

| Unit (build) | Cells | Area (um2) | Worst setup slack | Worst path |
|---|---|---|---|---|
| sched (direct), pick table | 117,334 | 13,893 | -323 ps | `i_drain_writes` to `o_row_cmd[56]` (into registers -184 ps, register to output -135 ps) |
| bank_timing (direct) | 85,858 | 10,521 | +56 ps | `i_cfg[15]` to `timeout_r[6]` of bank 28 |
| refresh (direct) | 4,362 | 574 | +641 ps | `i_cfg[1]` to `o_ref_req[0]` |
| qos (direct) | 97,423 | 15,927 | -920 ps | `i_qos_global[32]` to `below_two_r[2]` |
| decode (direct) | 45,985 | 4,242 | +260 ps | `i_ranges[259]` to `s1_extent_r[7]` |
| decode (switched) | 59,522 | 5,399 | +41 ps | `i_msg[562]` to `s1_extent_r[5]` |
| phy_if (direct) | 26,680 | 3,578 | +562 ps | `i_timing[29]` to `u_wr_queue.slot_r[25][9]` |
| host_port (direct), area-mapped | 94,335 | 14,963 | +39 ps | `u_rsp_buf.free_r[0]` to `u_rsp_buf.lat_r[81]` |
| extent_mgr (direct), by module, area-mapped | 188,703 | 23,075 | +53 ps | `i_demand[5]` to `u_clear.next_region_r` of slot 3 |
| tracker (direct), by module, area-mapped | 213,849 | 24,699 | -393 ps | `i_adm_req[0].extent` to `o_sched_alloc[0].index` (into registers -317 ps) |
| tracker (switched), by module, area-mapped | 206,285 | 23,892 | -426 ps | `i_adm_req[0].region` to `o_sched_alloc[3].index` (into registers -303 ps) |
| regs (switched) | 79,265 | 10,933 | -410 ps | `g_hist[1].u_hist.clearing_r` to the write mask of its RAM macro |
| datapath (direct) | 24,902 | not reported | +686 ps | register to register |
| scrub (direct) | 6,652 | not reported | +700 ps | register to register |
| regs (direct) | 44,716 | not reported | +919 ps | register to register |
| scrub (switched) | 5,716 | not reported | +774 ps | register to register |

The bank_timing, refresh, qos, datapath, scrub and regs (direct) rows come from
earlier runs and were not repeated after the latest scheduler, QoS and scrub changes.

Other results of the last run of `.ci/run` on this tree (8 cores, 25 minutes, 164
CPU-minutes, in a fresh clone with an empty HOME) are below. Elaboration and the
proofs ran beside the tests.

| Check | Result |
|---|---|
| `make lint` | Verilator `-Wall` and slang clean on both builds, waivers in `rtl/lint/waivers.vlt`. 59 s |
| `make test` | 133 tests: 128 passed and 5 known failures, 0 failed. 69 CPU-minutes of runs and 52 of builds, 1,151 s |
| `make elab` | No latch, loop, undriven or multiply driven net in either build. 312 s |
| `make coverage` | Verilator line and branch points of `rtl/`, each counted once per source position, from the data of every passing run of `make test`: lines 676 of 679 (99.6%), branches 979 of 984 (99.5%), no exclusions. Cover points: 40 of 40 hit (`c_ext_active` in the unit test `decode_clear_full`, see the test plan) |
| `make formal` | Six proofs pass. Unbounded: `age_matrix` (4 entries) and `refresh` in all-bank mode. Bounded: `refresh` in same-bank mode at depth 50, `tracker` (one partition at full size, two lines) at depth 12, `sched_queue` (age-cap marking, 32 entries) at depth 12, `cdc_fifo` in both directions at the specified 500 and 600 MHz clock ratio at depth 80, and `extent_mgr` at depth 13. The test plan gives each property and its assumptions. 547 s |
| `make mutants` | 31 rows, one gone (M30, its line was rewritten), 30 live: 26 killed, 3 proved equivalent (M18 by a Yosys equivalence proof of the two pick-table functions, M22 by an identical netlist, M25 by a Yosys equivalence proof of `epm_qos_pool`), 1 waived (M21, `dv/mutants/waived.tsv`), no survivor. M19 is caught by `sched_latency_same_bank`, since the scheduler test no longer catches it. The mutant copies are built without coverage and through ccache. 22 CPU-minutes, 299 s |
| `make model` | `extent` (1,052,466 states, 90 s), `extent_pair` (1,519,764 states, 237 s) and `extent_slots` (334,936 states, 41 s) find no error in an earlier run. The models were not rerun after the stale mark of pooled requests was added, and the tracker models were not rerun |

A 2-core machine is projected at about 85 minutes for `.ci/run`, from its CPU time.
This was not measured.

## Known issues

Each line below is a missed target, a test that fails, a feature not yet built or a
weakness found while building the block. A release needs every one of them closed.

- Random-read bandwidth misses the specification's 80% target at 76.9% of peak
  (`direct_bandwidth`, refresh on, 24,000-cycle window), after two attempts.
- The latency-class bounds are missed with all-bank refresh, in both builds
  (`direct_lat_load_all_bank` +174.0, `switched_lat_load_all_bank` +171.6 at the 99.9th
  percentile), after two attempts. An all-bank refresh blocks its rank for tRFC (177
  core cycles), which alone is over the 80-cycle allowance, and about 7% of
  latency-class reads arrive during one. The scheduler's own measurement
  (`sched_latency`) misses in the all-bank modes as well.
- The background clear makes 0.298 zero writes per cycle on an idle block
  (`direct_clear_idle`), under 90% of its full rate, after two attempts. The walk stays
  in one 64 KB region at a time, whose bank group is fixed by device address bits 18
  to 16, so the zero writes of each subchannel go WR to WR in one bank group and
  tCCD_L_WR (12 core cycles) caps the clear at 0.333 per cycle. The clear queue of the
  QoS unit is in order, so it also stalls every subchannel while the subchannel at its
  head holds its eight idle-capacity writes. Demanded regions are cleared one at a time,
  about 3,000 cycles each, so a host with several parked writes can wait tens of
  thousands of cycles (45,301 in `direct_extent_traffic_garnet`), and most of the
  simulated time of the latency-class, QoS and histogram tests is spent waiting for
  demand clears.
- The adaptive page timer (`PAGE_MIN`, `PAGE_MAX`, `ADAPTIVE`) has no top-level test. A
  lone request closes its row by auto-precharge (specification, section 12.4), so host
  streams rarely reach the timer, and a serial row-hit stream with one read in flight
  never finds its row open.
- An aged request that misses the open row cannot precharge it while aged requests hit
  the row, even younger ones, so a row-hit stream whose own entries reach `RD_AGE_CAP`
  can hold an aged miss without bound. The specification's age bound (section 12.4)
  excludes this case, and gives no bound with refresh enabled, so
  `direct_corner_sched_age_refresh` measures its aged read (217.9 cycles from message
  to RD) without a limit. Found by reasoning, not measured.
- The load-hint check of the scoreboard leaves out what the ports cannot show: the
  lower side of the tracker and token levels, the pool during a credit advertisement
  or a commit, and responses over about 16,000 cycles. The specification gives no
  crossing latency, so the check assumes 24 core cycles each way.
- Timing at 600 MHz is not closed before layout (`make synth`). QoS misses by 920 ps
  into registers and 588 ps between registers, and the scheduler by 323 ps input to
  output, 184 ps into registers and 135 ps register to output, each after two attempts.
  The tracker misses by 393 ps (direct) and 426 ps (switched) input to output and about
  310 ps into registers: the stage-B rechecks against the extent table and clear maps
  reach `o_sched_alloc` and `o_wb_write` without a register, and a data-path line index
  reaches `o_wr_blocked` through the lane arbitration, so a register stage between stage
  B and the scheduler queues is needed. The switched registers miss by 410 ps on a
  five-cell path whose last two gates drive 32 write-mask pins of a histogram RAM macro
  without buffers (placement's repair was not run). The switched host port did not
  finish synthesis within 45 minutes and the switched QoS unit was not synthesized.
- `make pnr` does not exist yet, and the gate-level check of the synthesized netlist
  has not been run.
- `make formal` holds bounded checks where an unbounded proof did not close. The
  tracker partition is checked at full size on two lines to depth 12, which never
  fills an entry table, with lane generations and epochs held constant, and write
  completions and rejects (answered outside the partition) are not covered. The
  scheduler's issue bound is proved only on the age matrix at 4 entries under a
  fairness assumption; the 32-entry queues are checked for age-cap marking to depth
  12, and the scheduler with its bank timing is not proved. The same-bank refresh check
  is bounded at 50 cycles, too short to reach an urgent rank waiting behind the other
  rank's round, and its limit of eight other-rank refreshes ahead was taken from the
  RTL.
- `make test` takes 19 minutes on 8 cores (1,151 s in the last `.ci/run`), against the
  aim of about ten. Most of the simulated time of the latency-class, QoS and histogram
  tests waits for demand clears (see the background clear above), and every top-level
  test waits 4,000 cycles after its traffic ends. The 2-core time of `.ci/run` is a
  projection from CPU time and has not been measured.
- No test overlaps a core reset with a host-port reset. All-bank refresh postponed up
  to a `POSTPONE_MAX` above 1 and then turning urgent has no top-level check (the
  refresh tests run `POSTPONE_MAX` 1; same-bank postponement is checked by
  `direct_corner_refresh_lat_wait`).
- `direct_scrub_host_cycle` finds the same-cycle detections by watching the PHY
  interface, so it assumes the four subchannel data paths are equally deep.
- eqy was not used for the equivalent mutants. It crashed on these modules, so M18 and
  M25 are proved with Yosys's own equivalence commands instead.
- The unit test of QoS still draws with `$urandom` and carries its own checks and
  watchdog instead of the shared unit-test package.
