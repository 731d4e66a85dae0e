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
| `doc/signoff.rst` | Gate-level check: netlist, targets and runs |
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

`.ci/run` runs these targets after checking its tools, and installs `make`,
`coreutils`, `openssl`, `python3` and `ccache` from Debian when they are missing. It starts `make elab` and `make formal` in the background
on a quarter of the cores (one job on two cores) while lint, test and coverage run,
prints their logs after coverage, and runs mutants last. Its log gives the wall-clock
and CPU time of every build, test, lint and elaboration job, proof and mutant, and of
the whole run. It needs Verilator (5.052 is the version used), slang, Yosys with `read_slang`, SymbiYosys,
eqy, yices and btormc on the path, and Python 3. Every test binary is built once,
with assertions and with Verilator line and user coverage (the testbench under
`dv/` is compiled without line coverage, and the report counts `rtl/` alone), so each run of `make test` leaves the coverage
data that `make coverage` merges. Mutants are built with the same flags and object
cache as the unit tests, each generated C++ file compiled on its own, so a mutant
recompiles only the files that its line changes. Once a binary is linked, the other files of its
build folder are deleted (`KEEP_OBJECTS=1` keeps them), and each mutant's copy of the
tree is deleted once its row has its result, so a run keeps little on disk.
`make test` prints one line per test and closes with `N passed, N failed`. A test
listed as a known failure runs and is reported as XFAIL, but does not fail the
target, and one that passes is reported as XPASS. A known failure that does not
build or reaches the wall-clock limit is a failure.

`make model` runs the protocol models with rumur. `make synth` runs unit-by-unit
synthesis and pre-layout timing with the OpenROAD flow in `$FLOW_HOME`, from one
config (`syn/config.mk`) and one SDC (`syn/constraints.sdc`), with separate minimum
and maximum delays on every port and a one-core-period data-path limit on the
paths into a synchronizer's first stage and out of a crossing FIFO slot in place of
an asynchronous clock group. `make pnr` lays out each unit that meets timing in
`make synth` (by default the direct build's refresh, scrub, data path and PHY
interface and the switched build's scrub, each at full size) with the stock flow from the same config and SDC, and
`syn/scripts/pnr_check.py` fails it on a missing report or figure, an unparsed line,
an unrouted net, a router DRC violation or negative setup or hold slack at the WC
or BC corner. `make gate-control`, `make gate-netlist`, `make gate-sim` and `make gate-reset`
are the gate-level check at the reduced sizes (`doc/signoff.rst`), and `make formal-sched_bound`
runs the scheduler's issue-bound check alone. None of these targets runs in CI.

## Features

The list below says what is built and what the tests of `make test` exercise at the top
level. Unit tests exist for every unit.

| Feature | State |
|---|---|
| Host ports, both builds | Credits per host and class, each counter adding its events in the cycle after they occur, a count of the credits each host holds kept on the host clock so that a message sent without a credit is dropped, 128 tags per host, message checks, gray-coded crossings with a flush handshake that holds the other side stopped (stores over 4,096 bits in a dual-clock RAM wrapper), response buffer and response credits. Tested at the top level (`direct_tags_all`, `switched_tags_all`, `direct_credits_all`, `switched_credits_all`, `direct_credit_overrun`, `switched_credit_overrun`, `direct_credit_same_cycle`, `switched_credit_same_cycle`, `direct_malformed`, `switched_malformed_*`) |
| Switched ingress pool | One free list of 64 slots shared by both lanes. Tested at the top level (`switched_pool_lane0`, `switched_pool_lane1`, `switched_pool_spread`) |
| Address decode | Eight ranges per host, 512 extents, 256-byte interleave, the bank group directly above the subchannel bits with an XOR hash on row bits, two stages, with the range match in stage 1 and the extent entry and clear-map bits read in stage 2 from registered stage-1 fields. Tested at the top level, and the testbench takes every DRAM field from the specification's map function |
| Extents | Add, Release with epoch drain, Reassign, dirty bit, four clear slots, a background clear that walks one region at a time in ascending order, four demand walks, zero fill, parked writes to uncleared regions with a specified longest wait, an update port that forwards table writes to every registered reader, and a stale mark for a request read in the cycle of an epoch flip, and the zero writes of a clear stopped by a Release or Reassign ranked at 2 until admitted. Tested at the top level (`direct_extent*`, `switched_extent_clear`, `switched_extent_traffic_jade`, `*_corner_release_reads`, `*_release_stalled`, `direct_corner_release_held`, `*_corner_clear_slots`, `direct_extent_restart`, `direct_held_write_*`, `direct_clear_demand_starved`, `*_sched_park_wait*`). Same-cycle races are tested in the unit tests `decode_clear_race` and `decode_release_race` |
| Ingress QoS | Pools, per-host queues per class, token buckets, cap mode, latency class first, admission stage A over registered request vectors with every eligibility term computed a cycle ahead, a pool-read stage and stage B of their own, the empty bypass, reservations, background clear on idle capacity plus a minimum rate, load hints. Tested at the top level (`direct_qos_tokens`, `switched_qos_tokens`, `direct_qos_token_drop` (the token level against a reference bucket across a port reset and a Release), `direct_qos_commit`, `switched_qos_commit`, `*_qos_commit_depth_cut` and `*_qos_commit_same_cycle` (token settings against the cycle of the `COMMIT`), `*_commit_sparse_*` (random commits beside idle arrivals), `*_shadow_commit`, `direct_clear_*`, `*_load_hint`, `*_load_hint_tracker`), and every response's load hint is checked against bounds taken from the ports and the specification's crossing figures |
| Tracker | 256 entries, a request register between admission stage B and allocation, write-after-write, read-after-write forwarding, write-after-read vector, stage-B recheck of owner and stale mark through registered table reads, a read return looked up a cycle ahead from the data path's early entry index, one response per entry, port generations. Tested at the top level through every test's scoreboard (`direct_same_line`, `direct_random_*`, `direct_model_t1` to `t7`), and in the unit tests `tracker` and `datapath_late_line` |
| Scheduler and timing | Two-cycle selection against a pick table folded one cycle ahead, registered policy inputs and a command register ahead of the PHY slot packing, every listed DDR5 timing, one bus direction per subchannel (read mode and write mode, hazard-held writes out of the watermark count, batches for urgent requests of the other direction), age caps, a learned page timeout with a timer PRE. Tested at the top level (`*_sched_aged_read`, `*_sched_aged_write`, `*_rank_turnaround`, `*_sched_hazard_writes`, `*_sched_lat_release`, `*_sched_release_write_mode`, `*_sched_reassign_write_mode`, `direct_sched_move_same_line`, `direct_corner_sched_age*`, `direct_corner_sched_drain`, `direct_corner_page_close`, `direct_page_*`, `direct_corner_history_*`), in the unit tests `sched`, `sched_rank_turnaround`, `sched_latency_hot`, `sched_aged_turnaround`, `sched_direction_hazard`, `sched_direction_lat_stream`, `sched_write_rate`, `sched_queue_aged` and `sched_issue_bound` (the issue bound of section 12.4 as assertions), and the bound on each mode is proved in `make formal` (`sched_dir`) |
| Refresh | All-bank and same-bank modes, postponement, urgency, temperature rate, steering away from banks with a waiting latency-class read, firmware command queue, and a least `T_REFI` for the owed limit given in the specification. Tested at the top level (`direct_corner_refresh_*`, `direct_corner_fwq_traffic`, `direct_fwq_queue`) |
| Data path | Write and read buffers, (40,32) SEC-DED per beat with the columns given in the specification, correction stage, poison, forward copies, an early entry index taken from registers a cycle ahead of each burst and a late-line flag, each ECC report tied to the read that took the line. Unit tests `datapath`, `datapath_late_line`, `secded` (every single-bit syndrome against the specification's table) |
| Scrub and error log | Patrol walker over owned lines only with the interval counted from each read's hand-off, scrub detection counters, saturating counters, first-error capture, interrupt causes, and a specified outcome when the scrubber and a host reach one uncorrectable line together. Tested at the top level (`*_scrub_owned`, `*_scrub_collide`, `direct_scrub_host_cycle`, `direct_model_t5`, `direct_model_e2`, `direct_corner_error_log`, `direct_errlog_clear`, `*_errlog_syndrome`, `direct_errlog_saturate`, `*_access_admission`, `direct_scrub_interval`) and in the unit test `scrub_walk` |
| Registers | APB slave, shadowed ranges and QoS with commit, latency histograms per lane with two bins a RAM line and a second copy that APB reads, so no sample is lost to a register read. Tested at the top level (`direct_regs`, `switched_regs`, `*_regs_unlisted_bits` (every register's unlisted bits and APB wait states), `*_shadow_commit`, `direct_qos_commit`, `direct_histogram`, `switched_histogram`, `*_hist_stream`) |
| Resets | Core reset and each host-port reset alone in mid-traffic, each followed by an access in the first cycle after it ends, two resets of one port close together, resets during an extent command, and a core reset overlapping a host-port reset. Tested at the top level in both builds (`*_corner_reset_each`, `*_corner_reset_twice`, `*_corner_reset_extent_core`, `*_corner_reset_extent_host`, `*_corner_reset_overlap`, `direct_reset_core`, `switched_corner_reset_core`), and mixed with extent commands, scrub and the temperature flag under random traffic in the stress tests `direct_stress_flint` and `switched_stress_slate` |

## Measured results

The table below gives each target of the specification against the figure measured
on the testbench's DDR5 model, with the test that measured it. Every test runs under
`make test`, and the figures are from the last run of `.ci/run` described below.
Latency-class figures are core cycles over the idle figure of the same run, taken by
the rule of section 11 of the specification as the longest request-to-response time
over clock phases of a closed-bank read on a quiet rank, 40.80 cycles in every run.

| Target | Limit | Measured | Measured by |
|---|---|---|---|
| Idle controller-added read latency | 22 core cycles | Worst 19.42 cycles direct and 19.55 switched over 32 samples each, every sample sent to a rank and closed bank that nothing else touched for 150 cycles (0 and 1 attempts taken again after meeting a write or an open bank, 4 and 6 after a refresh) | `direct_latency`, `switched_latency` |
| Random-read bandwidth, same-bank refresh on | 80% of peak | 76.2% of peak (1.524 lines per cycle). Hosts 0 to 3, hosts 0 and 2 on regions 0 to 7 and hosts 1 and 3 on regions 8 to 15 of their own extents, `MIN_RATE` 0, 24,000 cycles after 3,000 cycles of warm-up | `direct_bandwidth` (known failure) |
| Two-to-one read-write bandwidth, same-bank refresh on | 70% of peak | 70.6% of peak (1.411 lines per cycle), same hosts, regions and window | `direct_bandwidth_mixed` |
| Latency class, 3 noisy ports, same-bank refresh | idle + 80 (99.9th pct.), idle + 200 (max) | +75.6 and +76.8 over 2,007 reads | `direct_lat_load_same_bank` |
| Latency class, 3 noisy ports, same-bank, temperature flag | same | +78.0 and +79.2 over 2,005 reads | `direct_lat_load_hot` |
| Latency class, 3 noisy ports, same-bank, temperature flag, every host on bank index 0 of both ranks | same | +93.6 and +108.0 over idle are the second-longest and longest of 1,141 reads | `direct_lat_hot_garnet` (known failure) |
| Latency class, 3 noisy ports, all-bank refresh | same | +174.0 and +176.4 over 2,007 reads | `direct_lat_load_all_bank` (known failure) |
| Latency class, 15 noisy hosts, same-bank refresh | same | +76.8 and +78.0 over 2,003 reads | `switched_lat_load_same_bank` |
| Latency class, 15 noisy hosts, same-bank, temperature flag, every host on bank index 0 of both ranks | same | +75.6 and +79.2 over 1,120 reads | `switched_lat_hot_quartz` |
| Latency class, 15 noisy hosts, all-bank refresh | same | +172.8 and +174.0 over 2,003 reads | `switched_lat_load_all_bank` (known failure) |
| Background clear on an idle block | 90% of one zero write a cycle | 0.880 a cycle | `direct_clear_idle` (known failure) |
| Background clear under saturating reads, minimum rate 0 | no progress | 0 zero writes in 4,096 cycles | `direct_clear_starved` |
| Background clear under saturating reads, minimum rate 128 per 1,024 cycles | within 10% | 511 of 512 expected | `direct_clear_rate` |
| Aged read against a write stream to other bank groups (section 12.4) | `16 + RD_AGE_CAP + T_AGE + T_DIR`, 199 cycles here | RD at most 92.8 cycles after the message direct, 91.9 switched | `*_sched_aged_read` |
| Aged write against a read stream | same, 199 cycles | WR at most 83.9 cycles after the message direct, 91.1 switched | `*_sched_aged_write` |
| Row-miss read behind a row-hit stream, refresh off | 263 cycles | 179.9 cycles | `direct_corner_sched_age` |
| Read meeting a background zero write to its bank (section 12.2) | `T_ZW`, 64 cycles at the reset timings | 58.07 cycles direct and 57.95 switched over 16 samples each | `direct_latency_zero_write`, `switched_latency_zero_write` |
| Parked write on an uncleared region while three hosts load the block (section 3.3) | 4,134 cycles from the message | 2,204 cycles at 51.9% of peak | `direct_sched_park_wait` |

The specification sets no target for sequential reads, so the figures below are
printed only. The host lanes carry at most 0.83 lines a cycle each.

| Stream | Measured | Measured by |
|---|---|---|
| One host, direct | 0.829 lines a cycle, 41.5% of peak | `direct_seq_bandwidth_one` |
| Four hosts, direct | 1.198 lines a cycle, 59.9% of peak | `direct_seq_bandwidth_all` |
| One host, switched | 0.598 lines a cycle, 29.9% of peak | `switched_seq_bandwidth_one` |
| Four hosts, switched | 1.179 lines a cycle, 59.0% of peak | `switched_seq_bandwidth_all` |

Pre-layout synthesis at the slow corner (`make synth`, one run per unit, through
`make -f syn/syn.mk synth/<build>/<unit>`) gave the figures below. Every core-clock
port of a unit carries an arrival time, a share of the core period set per module
and port in `syn/constraints.sdc`. The driving unit must deliver the signal by its
arrival and the receiving unit has the rest of the period, so the two sides of a
port between units sum to one period and a path through a unit gets the difference
of its output and input arrivals. Outputs taken straight from a register arrive at
20%, the APB and PHY ports keep 30% for the logic outside the block, and the ports
of a few through paths have arrivals of their own. Every row was synthesized in
full, with `syn/scripts/synth.sh` and no reuse of an earlier netlist, on the RTL of
this tree.

| Unit (build) | Cells | Area (um2) | Worst setup slack | Worst path |
|---|---|---|---|---|
| host_port (direct) | 53,422 (33 macros) | 11,097 | core -510 ps, host +1,100 ps | `i_line[514]` to the response crossing's write pointer; `o_line_ready` misses its 20% arrival by 156 ps from the response buffer's free slots. Host-clock hold misses by 2 ps before layout |
| host_port (switched), by module | 330,397 (74 macros) | 49,139 | core -727 ps, host +1,126 ps | `i_line_valid[1]` to `o_line_ready[0]`, with a budget of -35% of the period. Also `i_line` to the stamp RAM's read stage -376 ps and the response credit loop -224 ps. Hold misses by 2 ps before layout |
| decode (direct) | 45,880 | 4,233 | +193 ps | `o_req[23]`, register to port |
| decode (switched) | 59,760 | 5,439 | +193 ps | `o_err_report[42]`, register to port |
| extent_mgr (direct), by module | 159,920 | 20,846 | +149 ps | a clear slot state register to `o_clear_active[1]` |
| qos (direct) | 132,213 (48 macros) | 20,002 | +90 ps | `i_qos_host[39]` to a token bucket's level. Register to register +122 ps, the request stage's rank through the arbiter to its next ask |
| qos (switched), by module | 371,262 (16 macros) | 42,054 | -1,008 ps | the request stage's rank through the arbiter and budget unit to its next request, register to register. Inputs -61 ps, `i_clear_done[3]` to the hold unit's demand register |
| tracker (direct), by module | 222,231 | 25,493 | -796 ps | `i_col_issue[20]` to `o_sched_alloc[110]` through the unit. Also `i_col_issue[7]` to a partition's write pins -249 ps, a partition's read valid to `o_sched_alloc[33]` -99 ps |
| tracker (switched), by module | 212,710 | 24,447 | -814 ps | `i_col_issue[24]` to `o_sched_alloc[147]` through the unit. Also `i_col_issue` to a partition's write pins -250 ps, `i_dp_line_valid` to `o_dp_line_ready` -201 ps, `i_adm_valid` to `o_wb_write` -147 ps |
| sched (direct) | 144,030 | 16,060 | -195 ps | `i_alloc[24]` to the read queue's ACT-ready register; `o_ref_done` -13 ps |
| bank_timing (direct) | 99,966 | 12,491 | +37 ps | `i_timing[56]` to the derived RD-to-WR gap of the other rank |
| refresh (direct) | 4,434 | 587 | +128 ps | `i_ref_done` to the owed count |
| phy_if (direct) | 27,030 | 3,652 | +203 ps | `i_col_cmd[0]` to the column command register |
| datapath (direct) | 24,360 (24 macros) | 5,416 | +192 ps | `o_fwd_done[5]`, register to port |
| scrub (direct) | 6,964 | 890 | +137 ps | a state register to `o_scrub_valid` |
| scrub (switched) | 6,136 | 812 | +141 ps | a state register to `o_scrub_valid` |
| regs (direct) | 49,826 | 6,266 | +194 ps | `i_paddr[13]` to `o_pslverr` |
| regs (switched) | 79,179 (4 macros) | 11,492 | +162 ps | `i_paddr[6]` to `o_pslverr`. Hold misses by 2 ps before layout at the histogram RAM macros |

Hold is not repaired before layout, so the 2 ps hold misses at register-file macro
pins are left to the layout's repair.

Other results of the last run of `.ci/run` are below. It ran in a fresh clone with
an empty HOME on commit 6da128d, confined to four cores with `taskset` (six from the
middle of its test runs on) while other work used the rest, and passed in 5,521 s
(92 minutes, 19,906 CPU-s). The commits after it change the README alone.

| Check | Result |
|---|---|
| `make lint` | Verilator `-Wall` and slang clean on both builds, waivers in `rtl/lint/waivers.vlt`. 103 s |
| `make test` | 236 tests: 229 passed, 7 known failures (`sched_latency`, `sched_latency_hot`, `direct_bandwidth`, `direct_lat_load_all_bank`, `switched_lat_load_all_bank`, `direct_lat_hot_garnet`, `direct_clear_idle`), none failed. 4,419 s and 14,906 CPU-s |
| `make elab` | No latch, loop, undriven or multiply driven net in either build. 375 s |
| `make coverage` | Verilator line and branch points of `rtl/`, from the data of every passing run of `make test`: lines 768 of 771 (99.6%), branches 1,200 of 1,208 (99.3%), no exclusions. Cover points: 50 of 50 hit. 23 s |
| `make formal` | Eight proofs pass, and a time-out or undecided proof fails the target. Unbounded: `age_matrix` (4 entries), `sched_dir` and `refresh` in all-bank mode. Bounded: `refresh` in same-bank mode at depth 50, `tracker` (one partition at full size, two lines) at depth 13 with a cover task, `tracker_fill` (one partition at 4 entries) at depth 16 with a cover task, `sched_queue` at depth 12, `cdc_fifo` in both directions at depth 80 with a cover task (no flush that drops stored words is reached, see the known issues), and `extent_mgr` at depth 13. 1,579 s and 1,409 CPU-s, of which `cdc_fifo` took 1,059 s and 908 CPU-s |
| `make mutants` | 33 rows, 30 live (M05, M16 and M30 lost their lines in rewrites). 25 killed, 3 proved equivalent (M18, M22, M25), M19 and M21 survived and are waived, none else survived. 975 s, 50.0 CPU-minutes |
| `make model` | All five checks pass (`make model`, run outside CI on this tree's decoder RTL), with the extent model holding the stage B registered reads and the clear engine's demand register |

## Place and route

`make pnr` (ASAP7, stock OpenROAD flow, one config and SDC) gave the layouts below
under the port arrivals above, each at full size on the named commit, whose RTL,
config and SDC for that unit are those of this tree. These are the five designs of
the default `PNR_DESIGNS`, and `syn/scripts/pnr_check.py` passed each of them. The
scrubber's 2,724 pins do not fit along the edge of a die at 40% utilization, so its
core is drawn at 18% in both builds, and the PHY interface's core is drawn at 30%.

| Unit (build), size | Commit | Cells | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Routed nets | DRC | Flow time |
|---|---|---|---|---|---|---|---|---|---|---|---|
| refresh (direct), full size | 9f27eed | 4,592 | 598 | 41% | +72.8 ps | +102.5 ps | +255.9 ps | +41.3 ps | 4,292 of 4,292 | 0 | 12 min |
| scrub (direct), full size | 9f27eed | 9,935 | 1,104 | 22% | +56.3 ps | +87.2 ps | +230.5 ps | +41.6 ps | 10,969 of 10,969 | 0 | 24 min |
| scrub (switched), full size | d320080 | 8,831 | 1,005 | 22% | +60.7 ps | +90.9 ps | +233.8 ps | +42.2 ps | 9,526 of 9,526 | 0 | 27 min |
| phy_if (direct), full size | 8a68763 | 29,043 | 3,864 | 32% | +179.5 ps | +73.0 ps | +217.0 ps | +36.9 ps | 28,272 of 28,272 | 0 | 75 min |
| datapath (direct), full size, 24 macros | 8a68763 | 28,759 | 6,246 | 42% | +58.5 ps | +51.5 ps | +236.3 ps | +17.0 ps | 29,464 of 29,464 | 0 | 66 min |

## Known issues

Each line below is a missed target, a test that fails, a feature not yet built or a
weakness found while building the block. A release needs every one of them closed.

- The scheduler's issue bound of section 12.4 holds in simulation but is not proved.
  The unit test `sched_issue_bound` now passes: its failure came from the column pick,
  which masked its last pick whenever a column command could issue, so an aged row
  hit in phase with a stream of younger hits was offered only in cycles that could
  not take a RD. The SymbiYosys check at a small size (`make formal-sched_bound`,
  outside CI) has no result after two attempts: a bounded check passed frames 0 to
  59 and was stopped in frame 60 after 25 minutes, and an unbounded PDR proof at one
  read and one write entry, one bank group, two rows and age caps of 0 reached frame
  57 in 30 minutes without closing or finding a counterexample. On the scheduler
  before the column-pick fix, Yosys 0.69 crashed in `opt_dff -sat` on the harness.
- Under a latency-class stream of eight reads in flight to bank index 0 of one rank,
  with same-bank refresh running, bandwidth-class reads took up to 19,289 core cycles
  from request to response (1,816 on average) in `direct_corner_refresh_steer`, and
  subchannel 0 issued 1,884 RDs and 1,745 WRs in 26,824 cycles. The latency-class
  reads of that test took up to 271.2 cycles (the scoreboard's figure, which counts
  to the monitor's sample a host cycle after the response), about 229 over the idle
  of 40.8 and past the maximum of section 11, with all eight reads waiting on one
  bank index. The test does not check the section 11 bounds. Aged writes held by the
  postponed refresh count as urgent, so each batch of latency-class reads is followed
  by a write batch in which they cannot issue. Section 12.4 gives no bound for this
  case. Three changes were tried in the scheduler unit. Two that kept such writes out
  of the urgent term, and a third that leaves write mode once no urgent write can
  issue, raised the latency-class 99.9th percentile of `sched_latency_same_bank` over
  its limit of 80 (89, 95 and 82 cycles). A fourth, which enters write mode after a
  read batch only for an urgent write that no refresh holds, kept 79 and 78 in the
  unit tests but was not run at the top level and conflicts with the direction
  property that an urgent write waits at most one read batch, so it was not taken.
- Random-read bandwidth misses the specification's 80% target at 76.2% of peak
  (`direct_bandwidth`, known failure), after two attempts. The probe's table in the
  test's log gives the idle column slots: about 10% of cycles to the pick pipeline
  (a candidate not issued) and 10% to 13% to tRCD of a queued row hit on each
  subchannel, every other cause under 1.3%. Neither cause was fixed, and queues per
  host, class and subchannel were not built. The scheduler unit alone reaches 82.1%
  with same-bank refresh (`sched_bandwidth`).
- `direct_lat_hot_garnet` (known failure) fails its check of the latency-class 99.9th
  percentile with same-bank refresh at the doubled rate of the temperature flag and
  every host on bank index 0 of both ranks. Its 93.6 and 108.0 cycles over an idle of
  40.8 are the second-longest and longest of 1,141 reads. Over so few reads the
  nearest-rank 99.9th percentile is the second-longest read, so the run cannot show
  whether more than 0.1% of reads exceed the limit of 80. The scheduler unit's
  `sched_latency_hot` (known failure) gives 97 and a longest of 102 over its idle.
  Its slow reads and those of the top-level test have one cause. A REFsb of the read's
  bank index issues just after the read arrives, the read's ACT follows tRFCsb
  later, and by then the read batch has expired, so writes hold the bus and the RD
  waits for the write-to-read turnaround. A read batch can also fill with RDs of the
  other rank while the latency read waits out tWTR, and the refresh engine tracks
  only the latest REFsb of a rank. The figure was 80.4 before the tRTW mend, which
  lengthened read-to-write turnarounds across ranks. Four changes were tried in the
  scheduler and refresh engine. The best, which counts tRFCsb + tRCD per rank and
  ends a read or write batch ahead of the RD, gave 76 to 77 in `sched_latency_hot`
  and passed the top-level latency tests, but raised `sched_latency_same_bank` with
  the flag from 77 to 83 and changed the mode rules of section 12.4, so it was not
  taken. `switched_lat_hot_quartz` passes (75.6 and 79.2 over 1,120 reads).
- `sched_latency_same_bank` depends on its seed: with the flag it gives 77, 78, 86
  and 77 cycles over idle on seeds 1, 2, 3 and 6, and 99 on seed 4, set by two
  latency reads to one bank behind a REFsb, the second of which waits tRC. With four
  latency-class reads in flight on one subchannel, bank index 0 is always waited on,
  its refresh becomes urgent and reads reach about 170 cycles over idle. The
  specification does not bound the number of latency-class reads in flight for its
  targets. Both were seen in scheduler unit runs outside `make test`.
- The idle figure of the latency-class tests is taken from reads to a rank that no
  zero write or other request has reached for 150 cycles, because the clear of the
  test's extents runs for millions of cycles, so a block with no zero write in flight
  anywhere is not reached in the test's time.
- The bandwidth tests (`direct_bandwidth`, `direct_bandwidth_mixed`) draw each host's
  lines at random over its own regions, hosts 0 and 2 over regions 0 to 7 (rank 0)
  and hosts 1 and 3 over regions 8 to 15 (rank 1), so only the four hosts together
  reach every bank, where section 11 draws each request's line over every bank.
- `RSV_READ`, `RSV_WRITE` and the minimum rates are plain RW registers, not
  shadowed, and take effect two and three cycles after their write.
- The crossing FIFO proof (`cdc_fifo`) holds no-overwrite, pop order, held words,
  pop data and a stored word shown within six read cycles, at depth 80 in each
  direction, and a cover task reaches a push, a pop, a full FIFO and a flush. At
  that depth neither side is ready before step 66 in the cover traces, so each side
  carries traffic for only a few of its cycles after the flush that follows reset, and the proof never reaches a flush that drops stored words,
  which is the one exception of no-overwrite. That case and everything after it are
  checked only by the concurrent forms in simulation. A cover of such a flush at 160
  steps had no result after 42 minutes, and deeper bounded checks are not
  affordable, since step 79 alone takes 14 s. The proof runs at 2 bits and 4 words,
  and the RAM-backed variant is checked only in simulation.
- The DDR5 model follows refresh from the testbench's setting, not from
  `CTRL.ENABLE`, so a test that holds the block disabled past about 9,360 core
  cycles must tell the model that refresh is off.
- `*_credit_same_cycle` sends a message in the host cycle of a credit only for the
  first credit after a hold, on an idle block with the other hosts quiet, on one
  seed per build, and that message is always a write. In the switched build the
  credit came on the other lane in 3 of its 8 rounds. The message is driven from
  the middle of the host cycle once the testbench has seen the credit, and no test
  predicts the credit's cycle from the crossing figures of the specification.
- slang reports two names of `dv/tests/epm_tests_perf_pkg.sv` used before their
  declaration, which Verilator accepts, and Verible cannot parse that file. `make
  lint` checks the RTL alone.
- The latency-class bounds are missed with all-bank refresh, in both builds
  (+174.0 direct and +172.8 switched at the 99.9th percentile, `direct_lat_load_all_bank`
  and `switched_lat_load_all_bank`, known failures), after two attempts. An all-bank
  refresh blocks its rank for tRFC (177 core cycles), which alone is over the
  80-cycle allowance. `sched_latency` misses in the all-bank modes as well.
- The background clear makes 0.880 zero writes a cycle on an idle block
  (`direct_clear_idle`, known failure), under its 90% target, after two attempts.
  The clear engine alone clears a region in exactly 1,024 cycles (`decode_clear_full`),
  so the limit is either the 16 zero writes it lets wait for their admission report
  or the QoS rule of fewer than 8 writes of a subchannel on idle capacity. Which one
  was not measured.
- Timing at 600 MHz is not closed before layout in four units, six designs of the
  table above (both builds of the tracker and host port, the switched QoS unit and
  the scheduler), under port budgets that sum to one core period (`make synth`).
  - The tracker misses by 796 ps direct and 814 ps switched on the chain from the
    scheduler's column issue through the tracker to the scheduler's allocation
    input. In the direct build it takes about 946, 463 and 955 ps in the three units
    (2,364 ps in all), so no split of the period fits it and it must be registered.
    The tracker's `o_dp_line_ready` (-257 ps direct, -201 ps switched) and
    `o_wb_write` (-134 ps, -147 ps) misses could be met by moving their arrivals,
    which was not done. `o_sched_alloc` and `o_adm_valid` sit at the default
    arrival of 50% without a measured reason.
  - The host port misses by 510 ps direct and 727 ps switched. The response line
    runs from the data path (106 ps) through the tracker's lane pick (532 ps) to the
    host port's response crossing (1,277 ps), about 1,915 ps, and the response ready
    from the host port (573 ps) through the tracker (215 ps) into the data path's
    read buffer queue (949 ps), 1,737 ps, so both chains need a register. In the
    switched host port `o_line_ready` depends on the other lane's `i_line_valid` in
    the same cycle, and the arrivals are set per module for both builds, so that
    path gets a budget of -35% of the period. Both host ports miss hold by 2 ps
    before layout at the register-file macro pins, with no hold repair.
  - The switched QoS misses by 1,008 ps inside the unit, on the single-cycle loop
    from the request stage's rank through the arbiter of 16 hosts and the budget
    unit to the next request. The arbiter of 34 requesters alone takes about
    1.7 ns, and the read count, budget and request stage about 950 ps after it.
    Its inputs miss by 61 ps (`i_clear_done[3]` to the hold unit's demand
    register). Closing these needs the arbitration split over two cycles.
  - The scheduler misses by 195 ps from its allocation input to the read queue's
    ACT-ready register, and by 13 ps and 7 ps to `o_ref_done` and `o_fw_done`.
  - The switched host port also misses by 224 ps on its response credit loop,
    which needs the line candidate picked a cycle ahead or a two-cycle credit loop,
    and by 288 ps from the tag take to the response buffer's arbiter mask.
  - Two earlier changes that registered the scheduler's refresh request for the
    queue masks raised the 99.9th percentile of `sched_latency_same_bank` with the
    temperature flag to 82 and 88 cycles over idle, so neither was kept.
- The RAM wrapper's write stage for folded macro RAMs is exercised only by
  `ram_macros`, whose reads never aim at the word written in the cycle before, and
  its flops are not reset (they follow the write enable every cycle).
- The SDC leaves the unit's own clock insertion delay out of its core-clock input
  and output checks, because the register at the other end sits on the same core
  clock tree. That assumes a balanced tree at the top level, and it applies to the
  APB and PHY ports of the block as well.
- A read takes the empty bypass beside the background clear, with the clear's zero
  writes held one cycle behind it at stage B. A bypass costs the running clear the
  grant of the next cycle and can delay up to two zero writes by a cycle each. Held
  zero writes are not counted toward the drain epoch, as a grant in the pool-read
  cycle is not, which was reasoned through and not tested. The queue entry of a
  request that arrives beside a bypassed read measured 14.79 cycles against 15 in
  `switched_edge_bypass_entry` (14.57 direct), so its margin is small.
- The extent manager's drain end of a Release or Reassign takes `i_epoch_idle` to
  `o_update` within one cycle, through 12 cells. It meets timing by 408 ps in
  `make synth`, but the path is not registered.
- Before layout, the switched register block and both host ports miss hold by 2 ps
  at register-file macro pins (`make synth`, no hold repair before layout).
- The data path's early entry index leads a clean line by one cycle and a corrected
  line by two, so the tracker's lookup for a clean line has one cycle. In the direct tracker's
  netlist the one-cycle chain from the ready input to the lookup registers closed
  with +648 ps at the unit's input budget (an OpenSTA query outside `make synth`, on
  the tracker before its last change). The switched build, where the host port's
  ready depends on the other lane in the same cycle, was not checked.
- The gate-level check has not simulated a netlist. A reduced size set
  (`EPM_SIZE_REDUCED`: 32 tags, response buffers of 32 and 64, 8 entries per tracker
  partition and scheduler queue) builds and passes the control test in RTL
  (`make gate-control`), and `make gate-netlist` writes a netlist of 2,138,390 generic
  cells at those sizes (974 s, 7.3 GB). Verilator was stopped at 9.0 GB while
  elaborating it and Icarus twice at 5.5 and 6.1 GB, each for lack of memory on the
  shared machine, so `make gate-sim` and `make gate-reset` have no result. The timing
  state of the 256 banks is over a quarter of the cells and is fixed by the DRAM
  geometry. At the reduced sizes the control run's bandwidth-class reads took 2,383
  core cycles on average and at most 43,898, for a reason not measured.
- `make pnr` passes for the refresh, scrub (both builds), PHY interface and data path
  units. The other units are over 40,000 cells without reduced sizes for layout, or
  miss timing, so the block does not pass `make pnr` as a whole. The direct address
  decoder meets timing in `make synth`, but its layout stops at pin placement: its
  26,475 pins need a die perimeter of 2,542 um, and a core at 40% utilization gives
  420 um. The direct register block stops there too, with 10,395 pins against a
  perimeter of 509 um that needs 998 um. A trial of it at 9% utilization, outside
  the tree's config, passed pin placement, placement, clock tree synthesis and global
  routing, and the machine stopped its detailed routing for lack of memory at
  12.6 GB, so it has no result.
- `.ci/run` misses its aims of ten minutes and of half an hour on eight cores. On
  two cores it passed in 4,324 s (72 minutes, 8,334 CPU-s, on 442a482), and in
  4,713 s on commit 8a68763, both confined with `taskset` while other work ran on the
  other six cores. On all eight cores it passed in 2,660 s (44 minutes, 12,785 CPU-s,
  on 18d9ee3), and in 3,619 s (60 minutes) on 4f67498 while a layout held four of
  the cores. On four to six cores it passed in 5,521 s on 6da128d (table above). The
  six tests added since 442a482 took 292 CPU-s of runs on 4f67498 and need no new
  build. A two-core run with them was started on 192e9ca and stopped after 92
  minutes in `make test`, because memory pressure from other work had stretched its
  direct top-level build to 2,029 s, so no two-core figure with them exists. On two cores (442a482) `make test` took 3,406 s, of which the 38 test
  builds took 2,170 CPU-s (the direct and switched top-level builds 667 and 598) and
  the runs 3,726 CPU-s, and `make mutants` took 811 s after it. The longest runs
  are `decode_clear_full` (the only full-size clear, 175 CPU-s), `direct_stress_flint`
  (137 CPU-s) and `direct_errlog_saturate` (65,535 reports per counter, which the
  registers cannot preset, 69 CPU-s), none of them shortened.
- Mutant M13 is killed only at the scheduler queue's level (`sched_queue_aged`),
  because the column pick's aged bit that it changes is read nowhere in the
  scheduler. M19 still survives `sched_write_rate` and stays waived. The text of
  M22 and M31 matches several lines, so their rows name the line they were drawn on.
- The token level is checked in `direct_qos_token_drop` only within about 2.7 lines:
  the reference bucket runs that far ahead of the design's, so a token given back
  for up to two dropped lines would pass unseen (a refund of the test's 16 dropped
  reads would not). A grant dropped by a port reset returns no credit, so a token
  given back for it cannot be seen at the ports at all.
- The stress tests (`direct_stress_flint`, `switched_stress_slate`) plant correctable
  and uncorrectable faults through the DDR5 model, but the patrol scrub reached a
  planted line in only one event (one uncorrectable line in the direct run), so the
  scrub write-back of a corrected line is not exercised on these seeds. The token
  level is not checked in them, because every host runs at the reset token rate, and
  access errors are kept out of the ECC events, so the first-error capture never
  meets an access error competing with an ECC report.
- The tracker's stage-B zero-fill decision is registered from the clear slots as
  they will stand after that cycle, which holds only while the extent manager changes
  a clear slot through a map start, a finish, a stop or a reserve. An assertion
  (`a_zero_fill_current`) checks it in the top-level tests; the tracker unit test
  holds the clear slots fixed.
- `make formal` holds bounded checks where an unbounded proof did not close. The
  tracker partition is checked at full size on two lines to depth 13, and at 4
  entries to depth 16 where its tables fill. The same-bank refresh check is bounded
  at 50 cycles, and the least `T_REFI` of the owed limit is proved against the
  harness's four-cycle urgent service only.
- The extent models (`make model`) hold the stage B registered reads, the clear
  engine's demand register and the stale mark of an epoch flip, but leave out the
  reply register, the background walk's early map read, the QoS turns and more than
  one demand walk per region (protocol models document, section 2.4). The two
  configurations with two extents run without demand clears, which took them past
  300 s. The model's counterexamples E7 and E8 are run at the top level
  (`direct_model_e7`, `direct_model_e8`), and the stale mark of an epoch flip in
  `*_edge_stale_flip`, which sweep the flip across the request stream one core cycle
  a step, so the exact cycle of a message is inferred from the ports, not seen.
- eqy was not used for the equivalent mutants. It crashed on these modules, so M18,
  M22 and M25 are proved with Yosys's own equivalence commands instead.
