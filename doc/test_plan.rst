.. ============================================================================
.. test_plan.rst  Cover points, code coverage and formal proofs
.. ============================================================================

==========================
Estepona-PMC Test Plan
==========================

1. Cover points
===============

Every cover point below is a ``cover property`` of the testbench. The host
points sit in ``epm_cover_host``, one instance per host lane of each top. The
reset points of each port sit in ``epm_cover_ports``, which is bound into
both testbench tops. The extent state points sit in ``epm_cover_extent``,
which is bound into ``epm_extent_mgr`` in both tops and in the unit test
``decode_clear_full``, and the other core points in ``epm_cover_core``, which
is bound into ``epm_core``. A point counts as hit when any instance of it was
hit in any test run, unit tests included. Verilator merges the counts of the
instances of a generate loop, so a point that must be hit in every port is
written out once per port under a name of its own. The coverage target
(``make coverage``) fails while any point of these tables is not hit.

The host lane points are listed in the following table.

========================  ================================================================
Point                     Hit when
========================  ================================================================
c_op_read                 a read request is presented
c_op_write                a write request is presented
c_op_other                a request carries an opcode other than read or write
c_class_bw                a bandwidth-class request is presented
c_class_lat               a latency-class request is presented
c_sts_ok                  a response returns status OK
c_sts_malformed           a response returns status MALFORMED
c_sts_access              a response returns status ACCESS
c_rsp_poison              a response carries poisoned data
c_host_first_access       a request is presented in the first cycle after a host reset in
                          which the port can accept it
========================  ================================================================

A port accepts its first message after a reset only once it has advertised a
credit for the message's host and class, so ``c_host_first_access`` is hit by a
request in the host cycle that follows the first credit of its host and class
since the host reset. The direct build ignores the host field, so there the
class alone selects the credit. ``direct_first_access`` hits it.

The reset points of the ports are listed in the following table. A request
counts as in flight from the cycle it is presented until its response, and a
reset of either side of its port abandons it.

==========================  ==============================================================
Point                       Hit when
==========================  ==============================================================
c_port0_reset_inflight      the host reset of direct port 0 is asserted with requests of
                            the port in flight
c_port1_reset_inflight      the same for direct port 1
c_port2_reset_inflight      the same for direct port 2
c_port3_reset_inflight      the same for direct port 3
c_upstream_reset_inflight   the host reset of the switched port is asserted with requests
                            of either lane in flight
c_core_first_access         a request is presented in the first cycle after a core reset in
                            which its port can accept it
c_apb_first_access          an APB transfer starts in the first core cycle after a core
                            reset
==========================  ==============================================================

``c_core_first_access`` uses the rule of ``c_host_first_access``, with the
credits counted from the rise of ``o_port_ready`` after a core reset. A host
reset alone that follows clears the point's record of the core reset.

The extent points are listed in the following table.

========================  ================================================================
Point                     Hit when
========================  ================================================================
c_ext_free                an extent is free
c_ext_active              an extent is active
c_ext_draining            an extent drains
c_ext_clearing            an extent is being cleared
c_cmd_add                 an add command is issued
c_cmd_release             a release command is issued
c_cmd_reassign            a reassign command is issued
c_res_ok                  a command ends with result OK
c_res_invalid             a command ends with result INVALID
c_res_busy                a command ends with result BUSY
c_release_inflight        a release waits on requests of the old epoch in flight
c_reset_extent_update     a core reset is asserted while an extent command runs
========================  ================================================================

A core reset leaves every extent dirty, so an Add makes it Clearing, and it
becomes Active only when its whole clear has finished. That takes about 7 ms at
full rate and is run by no top-level test, so ``c_ext_active`` is hit by the unit
test ``decode_clear_full``.

The extent corner cases of the requirements are hit by core points, which
are listed in the following table.

==========================  ==============================================================
Point                       Hit when
==========================  ==============================================================
c_release_reads_inflight    a release waits while host reads of the old epoch are in the
                            tracker
c_reset_traffic_extent      a core reset is asserted while an extent command runs and every
                            tracker partition holds requests
==========================  ==============================================================

The refresh, data path and hazard points are listed in the following table.

========================  ================================================================
Point                     Hit when
========================  ================================================================
c_ref_all_bank            an all-bank refresh issues
c_ref_same_bank           a same-bank refresh issues
c_ref_urgent              a refresh request is urgent
c_ref_owed_max            a rank owes the programmed maximum of postponed refreshes
c_ref_hot                 a refresh issues while the temperature flag is set
c_ref_lat_wait            a same-bank refresh is due while a latency-class read waits
c_ref_due_on_wait         a rank owes a same-bank refresh and a latency-class read waits
                          on the bank index that comes next in its round
c_ecc_clean               a line leaves the data path with a zero syndrome
c_ecc_corrected           a line leaves the data path corrected
c_ecc_uncorrectable       a line leaves the data path poisoned
c_scrub_host_ue           the scrubber and a host meet uncorrectable data in one cycle
c_haz_raw_forward         a read is served from a buffered write not yet issued
c_haz_raw_issued          a read follows a write to its line whose WR has issued
c_haz_war                 a write arrives behind a pending read of its line
c_haz_waw                 a write arrives behind a write to its line
c_forward_at_drain        a read is served from a buffered write while writes drain
c_forward_at_watermark    a read is served from a buffered write while the write queue of
                          its subchannel holds at least the high watermark
c_read_uncleared          a read of a line not yet cleared returns zeros
c_core_reset_inflight     a core reset is asserted with requests in the tracker
========================  ================================================================

Note that ``c_ref_lat_wait`` is hit by a same-bank refresh request while any
latency-class read of the subchannel waits, which is wider than a wait on the
refreshed bank alone. ``c_ref_due_on_wait`` is the case of the requirements,
in which the refresh engine must steer to another bank index or, when the
rank is urgent, refresh the waited-on bank.

2. Code coverage
================

Every test binary of ``make test`` is built with assertions on and with
Verilator line and user coverage, and every run writes its coverage data next
to its result. ``make coverage`` first runs the tests that have no current
result, then merges the data of every passing run. Lines and branches count
only in ``rtl/``, and a source position counts as covered when any instance
hit it in any run. The target fails when either figure is under 90%, when a
cover point of section 1 was not hit, or when an exclusion matches no coverage
point.

A coverage point may be excluded only for one of the reasons in the
following table. A feature that lacks a test is never a reason. Each
exclusion is a row of ``dv/coverage/exclusions.tsv`` with its file, line,
kind and reason.

==============================  ================================================
Reason                          Applies to
==============================  ================================================
assertion support               logic under ``ifndef SYNTHESIS`` that only
                                feeds assertions
unreachable default             a ``default`` or final ``else`` of a fully
                                decoded selection, where an assertion covers
                                the case
parameter not built             a branch on a parameter value that neither
                                shipped build uses
==============================  ================================================

3. Formal properties
====================

Each property below is proved by SymbiYosys (``make formal``) on a harness
under ``formal``, and the same property file is bound into the simulation
builds named in the table, so that Verilator checks it as a concurrent
assertion. The sizes come from module parameters where the unit has one. A
cycle bound that rests on an assumption of its harness is not bound into the
design. It runs in simulation on the harness itself, in a unit test that
drives the harness at random within its assumptions, which Verilator checks
as assertions, so a draw that breaks one fails the test.

Every proof task has a wall-clock limit of 1,800 seconds in its ``.sby``
file. The target fails when a task is disproved, ends undecided
(``UNKNOWN``), reaches its limit (``TIMEOUT``) or ends in an error, and it
prints each proof's mode, depth, result, wall-clock time and CPU time. The CPU
times below are those of the last run of ``make formal``.

The properties are listed in the following table. The proof column gives
the harness and whether the proof is unbounded or bounded at a stated depth.

============================  ================================================  ======================  ======================
Property                      Statement                                         Proof                   Simulation
============================  ================================================  ======================  ======================
p_no_overwrite                a push never lands on a word not yet popped,      cdc_fifo, 80 steps      common_cdc_fifo, tops
                              unless a flush has discarded it
p_pop_held                    a pop takes a word pushed and not discarded       cdc_fifo, 80 steps      common_cdc_fifo, tops
p_pop_data                    a popped word carries the data pushed             cdc_fifo, 80 steps      common_cdc_fifo, tops
p_pop_oldest                  a pop takes the oldest word held                  cdc_fifo, 80 steps      common_cdc_fifo, tops
p_shows_word                  a held word shows at the running read side        cdc_fifo, 80 steps      common_cdc_fifo, tops
                              within six read cycles
p_flip_onto_idle              the epoch flips only onto an idle epoch           extent_mgr, 13 cycles   tops
p_one_done                    a command ends exactly once                       extent_mgr, 13 cycles   tops
p_done_open                   a command end belongs to an open command          extent_mgr, 13 cycles   tops
p_owner_kept                  an owned extent keeps its owner until it has      extent_mgr, 13 cycles   tops
                              drained
p_owned_from_free_or_drain    an extent becomes owned only from free or         extent_mgr, 13 cycles   tops
                              draining
p_drain_waits                 a draining extent leaves only after the old       extent_mgr, 13 cycles   tops
                              epoch settled three cycles and went idle
p_drain_not_active            a drained extent never becomes active directly    extent_mgr, 13 cycles   tops
p_free_to_clearing            a free extent never becomes active directly       extent_mgr, 13 cycles   tops
p_read_entry                  an admitted read finds a free read entry          tracker, 13 cycles      tops
p_write_entry                 an admitted write finds a free write entry        tracker, 13 cycles      tops
p_read_entry_free             a read entry in flight is not allocated again     tracker, 13 cycles      tops
p_write_entry_free            a write entry in flight is not allocated again    tracker, 13 cycles      tops
p_free_read_count             the free read count equals the free entries       tracker, 13 cycles      tops
p_free_write_count            the free write count equals the free entries      tracker, 13 cycles      tops
p_read_live                   a read entry stays live until its line is freed   tracker, 13 cycles      tops
p_line_identity               a freed line carries the lane, host and tag of    tracker, 13 cycles      tops
                              the read that took the entry
p_pinned_kept                 a write is not freed while a forward copy still   tracker, 13 cycles      tops
                              reads its slot
p_forward_source_live         a forward copy reads a live write entry           tracker, 13 cycles      tops
p_raw_forward                 a read behind the youngest write to its line,     tracker, 13 cycles      tops
                              whose WR has not issued, copies that write
p_raw_dram                    a read behind the youngest write to its line,     tracker, 13 cycles      tops
                              whose WR has issued, goes to DRAM
p_waw_blocked                 a later write to a line is held until the         tracker, 13 cycles      tops
                              earlier write's WR issued
p_war_blocked                 a later write to a line is held until the         tracker, 13 cycles      tops
                              earlier read's RD issued
p_one_oldest                  the age matrix picks at most one entry            age_matrix, unbounded   tops
p_oldest_eligible             the pick is an eligible entry                     age_matrix, unbounded   tops
p_pick_when_eligible          some entry is picked while any is eligible        age_matrix, unbounded   tops
p_no_younger                  nothing younger than an eligible entry is         age_matrix, unbounded   tops
                              picked
p_no_overtake                 an entry is not picked while an older one is      age_matrix, unbounded   tops
                              eligible
p_issue_bound                 an entry issues within 7 cycles of its allocate   age_matrix, unbounded   formal_age_matrix
p_aged_on_time                a queued entry that has waited more than its age  sched_queue, 12 cycles  tops
                              cap is marked aged
p_aged_not_early              a queued entry is not marked aged before it has   sched_queue, 12 cycles  tops
                              waited more than its age cap
p_no_free_write               the bus is not in write mode in the cycle after   sched_dir, unbounded    sched, tops
                              one with no free write
p_lat_at_once                 the bus is in read mode in the cycle after a      sched_dir, unbounded    sched, tops
                              latency-class read waited with no urgent write
p_read_bound                  an urgent read sees write mode for at most 17     sched_dir, unbounded    sched, tops
                              cycles in a row
p_write_bound                 an urgent write sees read mode for at most 17     sched_dir, unbounded    sched, tops
                              cycles in a row
p_urgent_presented            an urgent rank sees an urgent request within      refresh, all-bank       tops
                              two cycles                                        unbounded, same-bank
                                                                                50 cycles
p_owed_limit                  owed refreshes never exceed ``POSTPONE_MAX``      refresh, all-bank       tops
                                                                                unbounded, same-bank
                                                                                50 cycles
p_urgent_turns                while a rank is urgent, the other rank finishes   refresh, all-bank       tops
                              at most 1 (all-bank) or 8 (same-bank)             unbounded, same-bank
                              refreshes ahead of it                             50 cycles
p_urgent_bound                an urgent rank finishes a refresh within 10       refresh, all-bank       formal_refresh,
                              cycles (all-bank) or 61 cycles (same-bank)        unbounded, same-bank    formal_refresh_short
                                                                                50 cycles
============================  ================================================  ======================  ======================

The clock-crossing FIFO is checked at a width of 2 bits and a depth of 4
words, with each side reset at its first edges and each side's inputs taken
at the falling edge of its clock. A shadow store beside the FIFO marks a slot
held from its push until its pop, and at each push it records which slots
were already held, which gives the order of pops. Every flush clears the
write pointer, whichever side asked for it, and the shadow store drops every
held word at that clear. That is the only way a word may leave without a
pop. The clocks keep the ratio of the specification. Between two rising
edges of the slower clock the faster one rises once or twice, and between
two rising edges of the faster clock the slower one rises at most once. The
check runs twice, with the write side on the slower clock (task
``host_to_core``) and on the faster one (task ``core_to_host``). It is a
bounded check of 80 solver steps (``abc bmc3``). A clock cycle takes at
least two steps, so each clock completes at most 40 cycles within the depth.
An unbounded proof with ``abc pdr`` did not converge in 10 minutes on a
shared machine and is not part of the target.

Each side waits 16 of its cycles after reset before it asks for a flush, so
the flush that follows reset takes up most of the depth. The task ``cover``
runs both sides on one clock and reaches a push, a pop, a full FIFO and the
flush after reset within the 80 steps, and in its traces neither side is
ready before step 66. A reset in mid-traffic starts another 16-cycle wait of
at least 32 steps, so no flush within the depth can discard a stored word.
The flush exception of ``p_no_overwrite`` and ``p_pop_held``, and every
property after a flush that discards words, are therefore checked in
simulation only. The read side carries traffic in only the last few of its
cycles within the depth, so ``p_shows_word`` is checked only for words
pushed in those cycles. The task ``flush_cover`` looks for a flush that
discards a word, and a pop after it, within 160 steps. It is not part of
``make formal``, and no proof runs to its depth. A run of over 40 minutes on
a shared machine did not decide it. The two directions and the cover task
took 691 CPU-seconds together.

Before the current flush handshake the check failed at step 40 of
``core_to_host``. Both sides left a flush, the core side was reset for one
cycle while the acknowledge of that flush was still on its way back, took
it as the acknowledge of its new request, started and pushed a word, and
then stopped and cleared its pointer when the host side answered the new
request late. The host side started with the pushed pointer still in its
synchronizer and popped the word and then slots never written. The
specification sets no shortest reset, so the FIFO was changed. A side in
reset or flushing now raises a stop bit of its own, and it raises its flush
request only after the acknowledge has been low for 16 of its cycles. The
host port resets the core side of its crossings for at least two core
cycles, and whether a reset that long could reach the old order was not
checked.

The extent manager has no parameter for the table size, so the harness keeps
all 512 entries and lets commands name only extents 0 to 3, and the
properties are checked on those four. The clear engine runs at 2 regions
(``CLEAR_REGIONS``), demand clears are left out, and the epoch idle flags are
free inputs, except that the epoch not in use stays idle once drained, as
the tracker stamps new requests with the current epoch.

The tracker partition has no parameter for its size, so it is checked at its
full 32 read and 32 write entries, on two lines that differ in one column
bit, in a bounded check of 13 cycles (``abc bmc3``). The depth is one cycle
more than the 12 used while entries were allocated in stage B itself, so that
the check still covers as many allocations. Admission is free but for the rule
of stage A that a request needs a free entry of its kind by the partition's
own count, and stage B accepts only a request that stage A granted. The scheduler and data path are free inputs held to
the rules that the partition itself asserts: an RD only for a queued read, a
WR only for a queued write that is not blocked, write data done once after
its WR, a forward copy done only after its local read, and a line freed only
after its RD or local read. The properties watch one read and one write at a
time, chosen by the solver at admission, and the first later write to the
same line, so that they hold for every such pair. The target also runs a
cover task of 8 cycles (``btor btormc``) with one cover statement per watched
case: a forward, a read to DRAM, a line freed, a write behind a write, a write
behind a read, and a write allocated in the cycle in which the watched read of
its line issues its RD. Each is reached by cycle 6, counting the reset cycle as
0, so the bounded check is not vacuous. The check and the cover task took 179
CPU-seconds together. Depth 13 reaches at most 12 entries of
either kind, so a full table and the order of the port generations and
epochs are not covered, and the lane, host and tag lookup is checked only at
the moment the line is freed. In simulation the properties watch the next
request as soon as the previous watch ended. The line free that ends a read
is an input of the partition, so that it names a live entry is an
assumption here, which the tracker asserts in simulation. Write completions
and rejects are answered in the tracker outside the partitions and are not
covered by this check.

A second check of the partition (``tracker_fill``) runs one partition at 4
entries of each kind, with the lane generations and epochs free and the same
properties bound in, so that its tables fill within the depth. The bounded
check of 16 cycles (``abc bmc3``) passes, and the cover task of 16 cycles
(``btor btormc``) reaches a full read table, a full write table, a write entry
freed after its WR and its data, a recheck drop and the six hazard covers of
the full-size task, each by cycle 7. Both tasks took 30 CPU-seconds
together.

The scheduler queues pick their column and row commands with an age matrix
of 32 entries after masking for latency class first and aged entries next.
The age matrix has a size parameter, so it is proved unbounded (``abc
pdr``) at 4 entries, in 2 CPU-seconds. In that harness the picked
entry issues in its own cycle and allocates are free, and the fairness
assumption stands for the bank timing: every live entry requests at least
once in every two cycles. Under it every entry issues within 7 cycles of its
allocate (``p_issue_bound``), which is the entry count times the request
interval less one, and a bound of 6 fails. The same argument gives
32 times the request interval less one at the full size, but only the size
of 4 was proved. A proof at 8 entries did not finish within 10 minutes and
is not part of the target. Entries of the latency class are picked ahead of
aged entries by design, so this bound holds for an aged bandwidth-class
entry only while no latency-class entry requests. The bound depends on the
harness, so ``p_issue_bound`` runs in simulation on the harness alone, in the
unit test ``formal_age_matrix`` (200,000 cycles at 4 entries, with a reset
about every 20,000 cycles). The longest wait it reached was 6 cycles, over
96,721 issues.

The age cap is checked on the queue itself (``sched_queue``), read and write,
at the full 32 entries in a bounded check of 12 cycles (``abc bmc3``). The two
tasks took 32 CPU-seconds together. The harness holds the cap from reset at 8
cycles or less, so that a watched entry can pass its cap within the depth, and
leaves every readiness input free. An entry is marked aged in the cycle after
it has waited its cap, and not before. An unbounded proof did not finish
within 3 minutes. Together with the age matrix this gives, by argument rather
than by one proof, a bound of the age cap plus one cycle plus the wait behind
older aged entries for a bandwidth-class entry while no latency-class entry
requests. The full scheduler with its bank timing, the final stage between the
read and write queues and the row commands are not proved.

The bus direction unit (``epm_sched_dir``) is proved alone and unbounded
(``abc pdr``), in 1 CPU-second. Its inputs are free, the watermarks
included, except that a latency-class or aged read is a queued read, an aged
write is a free write, at most 32 writes are queued, and only the column
command of the current mode issues. An urgent read is a latency-class or aged
read, and an urgent write is a free write that is aged or belongs to a
Release drain. The bound of 17 cycles is one batch of 16 cycles and the cycle
of the decision. The same properties are bound into the scheduler unit tests
and both tops, where the summaries come from the queues themselves.

The issue bound of the specification, section 12.4, has an unbounded proof
attempt on the full scheduler with its bank timing (``formal/sched_bound``,
``abc pdr``). Requests reach one read and one write entry, rank 0, bank 0 of
one bank group and two rows, which is the least that holds a row conflict
and an aged request of each kind waiting at once, so ``A`` is 0 or 1. The
timings are small and both age caps are 0, so every request is aged when it
enters, and one bound term ``T_AGE + T_DIR`` is 58 cycles, so no bound is
longer than 116 cycles. Before the proof, Yosys simulates the reset cycle,
keeps the resulting state as the initial state and removes every register
that it proves constant from there, which takes out the other 31 entries of
each queue and the banks of rank 1. The proof then carries 1,154 register
bits, 352 of them the ACT timers of the 31 unused banks of rank 0, which
were not removed. On the scheduler with the column pick fix of section 12.4 (aged and
latency-class entries stay eligible beside their own column pick), a run
reached frame 57 in 30 minutes without closing and was stopped, so the check
has no result and fails. It is not part of ``make formal`` and runs alone
through ``make formal-sched_bound``, with a limit of 30 minutes. On the scheduler
before that fix, ``make formal-sched_bound`` ended in a segmentation fault
of Yosys 0.69 in its ``opt_dff -sat`` pass after 150 s, so it fails there
without reaching the proof. The cause was not found. No
strengthening invariant was written and the bank timing was not abstracted.
The same properties are bound into the scheduler in the unit test
``sched_issue_bound``.

The refresh engine is checked alone, with the settings held from reset, the
firmware queue idle, and the temperature flag, the latency-class waits and the
timing set free. ``T_REFI`` is 256 DRAM clocks in all-bank mode and 320 in
same-bank mode, so a window lasts 64 or 80 core cycles, and half of that with
the temperature flag. ``POSTPONE_MAX`` runs from 1 to 3. The scheduler is a
free input held to two rules: a refresh finishes only while it is requested,
and an urgent request finishes within 4 cycles, which stands for the bank
timing. The properties that need no service time (``p_urgent_presented``,
``p_owed_limit`` and ``p_urgent_turns``) also run in simulation. The cycle
bound ``p_urgent_bound`` rests on the service assumption, so it runs in
simulation on the harness alone, in the unit tests ``formal_refresh`` and
``formal_refresh_short``. Each runs both modes at each ``POSTPONE_MAX`` from 1
to 3 for 200,000 cycles, with the temperature flag toggled at random.
``formal_refresh`` runs at a ``T_REFI`` of 512 clocks, and
``formal_refresh_short`` at the least ``T_REFI`` that the interface
specification, section 8, gives for the owed limit at a service time of 4
cycles, which is 320 clocks in same-bank mode and 80 in all-bank mode.

In all-bank mode (task ``all_bank``) the proof is unbounded (``abc pdr``). An
urgent rank then finishes a refresh within 10 cycles of turning urgent, so
``p_urgent_bound`` holds at 9 and fails at 8, and the other rank finishes at
most one refresh ahead of it. In same-bank mode (task ``same_bank``) the
unbounded proof did not finish within 10 minutes, so it is a bounded check
of 50 cycles (``abc bmc3``). It allows 8 refreshes of the other rank ahead
of an urgent rank, because a rank that owes more keeps the refresh slot and
may earn a new credit during its round, and a cycle bound of 61. Whether 4
refreshes ahead would hold was not decided. Both tasks took 102 CPU-seconds
together.

The simulation of the harness shows what lies past that depth. Every
property holds in both unit tests, and in each of them the longest urgent
wait was 9 cycles in all-bank mode and 24 in same-bank mode.

The same-bank depth exercises little of the urgent case. Probes run at a
``T_REFI`` of 256 clocks found that a cycle bound of 8 first failed at step
60, so within 50 cycles no urgent rank waits even 9 cycles, and a rank
behind a whole round of the other rank is not reached. A longer probe found
no failure in 59 cycles but was stopped after 5 minutes. Neither probe is
part of the target.

The windows of the proof are far shorter than the reset ``T_REFI`` of 4,680
DRAM clocks, and no ``T_REFI`` below the least value of the interface
specification is checked. Refreshes issued by firmware and changes of mode or
settings under traffic are not covered.

4. Randomized stress
====================

The stress tests ``direct_stress_flint`` and ``switched_stress_slate``
(``+test=stress``) run random traffic of every memory host through either
build, reads and writes of both classes with about 1% malformed. Each host
aims its requests at the extents it holds at the time (its own extent, or the
free or foreign one that an event has handed to it), with 3% to 8% aimed at
foreign, free and unmapped ranges and, while its own extent is away, 10% at
that extent. A host reads a region only after it has written one line of it
and that write has completed, so the demand clear of the region is over and
its reads reach the DRAM. This holds after bring-up and after every Add and
Reassign. The refresh mode is drawn once per run, same-bank in 70% of runs.
While the traffic runs, the test takes the events of the table below one at a
time, each twice and in an order drawn for each pass, and before an event it
may redraw the temperature flag of each channel. An Add that ends BUSY,
because every clear slot is still taken, is written again 100 cycles later, as
firmware would do. The scoreboard checks every response against the reference
model (status, data, poison, order and the load hint) and the DRAM image at
the end, and the testbench's cycle watchdog and its watch for a stalled
response are the hang checks. The token level is not checked, because every
host runs at the reset rate of one line a cycle and its bucket never limits
it.

The events of the stress test are listed in the following table.

====================  ================================================================
Event                 Steps
====================  ================================================================
Move                  Reassign of the next owner's extent to the host, then back
Release and Add       Release of the host's own extent, then Add with ``CLEAR`` drawn
Free extent           Release of the own extent, Add and Release of the host's free
                      extent, Add of the own extent
Port reset            Host-side reset of the host's port, with a request placed in the
                      first host cycle in which the port takes one
Reset in a Release    Release of the own extent with a host-side port reset started
                      0 to 8 cycles after the command, then Add
Scrub                 Patrol scrub switched off, or on with ``INTERVAL`` of 8 to 128
                      and ``SCRUB_RATE`` of 0 to 128
ECC                   Eight lines of the host's first traffic region written, then
                      given one fault each through the DRAM model's back door, read
                      by the random traffic for 1,500 to 3,000 cycles and written
                      again. The first ECC event and every other one after it go to
                      the lowest owned extent with ``INTERVAL`` 8, where the walker
                      is most likely
====================  ================================================================

The faults of an ECC event are a single data bit, a single check bit, single
data bits in two beats (all CE), two data bits, a data and a check bit, two
check bits, a CE beat below a UE beat and a UE beat below a CE beat (all UE).
Before the flips the stored burst of each line must decode clean. The kind of
each line and the syndrome of its lowest faulty beat are computed from the
stored burst with the code of the specification (section 5.1), and the DDR5
models classify every burst they return for a RD in the same way. Access
errors are held off for the event, and the capture is re-armed before it.
The checks of an event are the following:

* ``ERR_CE`` and ``ERR_UE`` grow by exactly the CE and UE bursts the DRAM
  returned,
* every OK read of a UE line is poisoned, and ``ERR_UE`` less
  ``ERR_SCRUB.UE`` equals the number of those reads,
* ``ERR_SCRUB.CE`` grows by at most the number of CE lines, and without a
  scrub CE the host CE detections equal the OK reads of CE lines,
* the capture holds a planted line with its kind and syndrome, and its
  ``SCRUB`` bit is 1 only if a scrub detection was counted and 0 only if a
  host detection was,
* ``INT_STATUS.CE`` and ``UE`` are set exactly when a detection of their kind
  was made, ``o_irq`` follows them with ``INT_MASK`` on both, and both clear.

Before every other event and at the end of the run, the counters must still
equal the DRAM's faulty bursts and both causes must be clear, so a detection
that no faulty burst explains is an error anywhere in the run.

Each build runs the test on one named seed. Other seeds are run with
``+verilator+seed``. The switched build gives each of its four memory hosts 3
latency-class and 10 bandwidth-class credits and 40 outstanding reads, and
each of the other twelve hosts one bandwidth-class credit and 8 reads, for the
64 messages of the pool and the 256 reads of section 9.5. The twelve send only
stray requests, answered ACCESS, on both lanes.

The figures of the last run of ``make test`` are given in the following table.

========================  ========================  ========================
Figure                    ``direct_stress_flint``   ``switched_stress_slate``
========================  ========================  ========================
Refresh mode              same-bank                 all-bank
Requests, responses       105,394, 105,261          33,327, 33,092
OK, ACCESS, MALFORMED     91,512, 12,737, 1,012     28,529, 4,226, 337
RD per subchannel         13,299 to 14,245          4,497 to 5,234
WR per subchannel         15,837 to 16,888          10,576 to 11,016
Lines planted, CE and UE  6 and 10                  6 and 10
Detections, CE and UE     28 and 53                 11 and 17
Scrub detections          1 UE                      none
Poisoned responses        52                        17
Run                       165 CPU-s                 84 CPU-s
========================  ========================  ========================

The scrubber reached a planted line in one event of the direct run only, so
the write-back of a corrected line is not exercised by these seeds.

5. Token level
==============

The scoreboard's load-hint check allows for every token the bucket may hold,
so it does not check the level itself. ``direct_qos_token_drop`` does, for one
capped host whose requests are dropped after their grant. It keeps the host's
bandwidth credits in use with reads, resets the host's port in mid-stream, and
releases its extent with the pool full of reads that passed decode, which the
stage B recheck answers with ACCESS. A reference bucket of section 12.1 spends
one line for every credit that returns after the port's advertisement, because
a credit comes back only at a grant. The reads of the pool were sent 60 cycles
or more before the Release, so none of them is refused at decode, where a
credit also comes back. A grant is placed between 10 and 6 core cycles before
its credit arrives, 2.2 cycles earlier for each credit that may have queued
ahead of it, and the bucket is kept at the highest level that this allows.
Every grant must find the bucket at one line or more, the lines granted over
the run must not exceed the bucket's allowance from a full bucket, and over a
steady window of 800 cycles the grants must reach the programmed rate less two
lines.

A grant that a port reset drops in its grant cycle returns no credit, so the
reference bucket does not spend it and reads a level above the true one. The
test therefore shows that a line spent by a request dropped at the stage B
recheck stays spent, but it would not see a line given back for a request
dropped by a port reset. The placement of the grants of the first burst from a
full bucket also lets the reference bucket run ahead of the true level. In the
last run of ``make test`` its lowest level at a grant was 694 tokens, so a
give-back of up to two lines would pass unseen, while the 16 reads dropped by
the recheck would not.

6. Settings applied by COMMIT
=============================

Three top-level tests place requests and a ``COMMIT`` against each other in
core cycles. They take the access phase ``c`` from the APB signals and each
request's pool-write cycle from the request figure of section 10, and refuse to
place a request within 2 ps of a host edge. They run in both builds.

``*_qos_commit_depth_cut`` gives a capped host a full bucket, then lowers its
``RATE`` and ``DEPTH`` to 0 with one ``COMMIT`` while a bandwidth-class read of
the host is written into the idle pool in one of the cycles ``c - 1`` to
``c + 3``, three rounds each. A read written from ``c + 2`` on must not be
answered within 200 cycles, and a later ``COMMIT`` that refills the bucket must
release it. Every read must get exactly one correct response. In the last run
the reads of ``c - 1`` to ``c + 1`` were answered at once and those of ``c + 2``
and ``c + 3`` were held, in both builds.

``*_qos_commit_same_cycle`` holds a capped write with no tokens in the pool and
releases it with one ``COMMIT`` that clears ``CAP_MODE``, raises ``RATE`` from 0
to 256 or raises ``DEPTH`` from 0 to 64. At each of six phases of the ``COMMIT``
against the host clock, the credit must reach the host in the same host cycle for
all three, and in the host cycle that a grant in ``c + 2`` gives by section 10.

``direct_commit_sparse_opal`` and ``switched_commit_sparse_jasper``
(``+test=commit_sparse``) run sparse traffic of two to four hosts, so requests
often find the controller empty, with 736 and 757 ``COMMIT`` writes that
raise and lower ``DEPTH`` and ``RATE`` (0 and 1 line included), set and clear
``CAP_MODE`` and change ``READ_LIMIT``. Half of them are timed so that a planned
bandwidth-class request of the host whose ``DEPTH`` they lower reaches the pool
one to three cycles after the access phase. Besides the scoreboard, the test
checks that a bandwidth-class request written into the pool while its host is
capped with ``DEPTH`` 0, or a read while ``READ_LIMIT`` is 0, is not answered
before a later ``COMMIT`` lifts that setting, and that the final drain ends. The
RTL assertions of the token bucket check every spend against the profile of the
cycle of its grant. The unit test ``qos`` and ``qos_switched`` repeat the
depth-cut and release cases at the ports of the QoS unit, with the release
checked at the cycle of stage B.

7. Edge cases
=============

The tests of ``dv/tests/edge.mk`` reach corners that the other top-level tests
leave out. Each is black-box and takes its expected values from the
specification and the reference model. Where the cycle of an internal event
cannot be seen at the ports, the test sweeps its stimulus over consecutive
core cycles and checks at the ports that the sweep straddled the event.

The tests are listed in the following table.

============================  ==================================================================
Test                          Stimulus and check
============================  ==================================================================
``*_edge_stale_flip``         A host sends a stream of reads and writes of both classes to
                              its own extent (32 messages direct, 20 switched) while its read
                              limit is 0 and every write goes to an uncleared region, so no
                              message is admitted before the flip. A Release, followed 100
                              cycles later by an Add to the same host, or a Reassign to the
                              same host, is written 0 to 23 core cycles after the first
                              message. The first read answered ACCESS before the limit is
                              lifted marks the flip in the stream. Every message ahead of it,
                              and after a Release every message, must end with ACCESS
                              (section 2.4). At least half of the 48 rounds must place the flip
                              inside the stream
``direct_model_e7``           Counterexample E7. A read of a line whose region is not cleared,
                              and whose DRAM holds data of an earlier tenure, meets a Release
                              written 0 to 15 cycles after its message, in each class. Each read
                              returns zeros or ends with ACCESS, both outcomes occur in each
                              class, and no RD to the line reaches the PHY
``direct_model_e8``           Counterexample E8, in 14 rounds of two tenures each begun by a
                              Reassign to the same host. Write A parks on region 0 and write B
                              waits behind it, so B parks after its region was cleared. The
                              next Reassign is aimed between the admissions of A and B. In the
                              next tenure D1 is written to B's line. The DRAM line must keep
                              D1 once it holds it until the walk has passed region 0, and a
                              read after the clear returns D1. At least one round must end with
                              A admitted and B refused
``*_edge_bypass_entry``       Pairs of reads of two hosts on different subchannels, to closed
                              banks of quiet ranks, sent in one host cycle or in two
                              consecutive ones, with refresh off.
                              Each read must reach its ACT within 15 + 2 core cycles of its
                              message (section 12.4 and the two-cycle pick). A first read with
                              a request-to-ACT time under 14 cycles counts as bypassed, and at
                              least one pair must have one
``*_edge_drain_low``,         As ``direct_corner_drain_hit``, with ``WR_HIGH`` 1 and ``WR_LOW`` 0,
``*_edge_drain_high``         or ``WR_HIGH`` 32 and ``WR_LOW`` 31, set before the block is
                              enabled. The write that reaches ``WR_HIGH`` is followed by a
                              second write to its line and a read, which must return the second
                              write's data. Reads of both classes are checked against the model,
                              and every line must end with its last write in the DRAM
``direct_edge_reset_table``   Under random traffic that does not run out, a core reset is
                              driven 2 to 9 core cycles after the setup phase of an Add, one
                              round each, and twice in the cycle after a poll first reads the
                              end of a Release drain. After each reset ``EXT_STATUS`` is idle,
                              the extents are Free and dirty, and a read sent with the first
                              credit and an APB read in the first cycle after the reset are
                              served
============================  ==================================================================

The results of the last run of ``make test`` are given in the following table.

================================  ==============================================================
Test                              Result
================================  ==============================================================
``direct_edge_stale_flip``        Pass. Flip inside the stream in 44 of 48 rounds, on messages 1
                                  to 18 of 32
``switched_edge_stale_flip``      Pass. Flip inside the stream in 44 of 48 rounds, on messages 1
                                  to 18 of 20
``direct_model_e7``               Pass. Latency class 11 zeros and 5 ACCESS, bandwidth class 11
                                  zeros and 5 ACCESS
``direct_model_e8``               Pass. B refused after A was admitted in 2 of 14 rounds
``direct_edge_bypass_entry``      Pass. First read bypassed in 42 of 48 pairs, worst second read
                                  beside it 16.57 cycles to the ACT (entry 14.57, limit 15).
                                  Worst first read 14.92 cycles to the ACT
``switched_edge_bypass_entry``    Pass. First read bypassed in all 48 pairs, worst second read
                                  beside it 16.79 cycles to the ACT (entry 14.79, limit 15).
                                  Worst first read 13.38 cycles to the ACT
``direct_edge_drain_low``         Pass
``direct_edge_drain_high``        Pass
``switched_edge_drain_low``       Pass
``switched_edge_drain_high``      Pass
``direct_edge_reset_table``       Pass, 106 to 119 requests in flight at each reset
================================  ==============================================================

A first read counts as bypassed by its request-to-ACT time alone, because the
bypass cannot be seen at the ports. The tests cannot tell which message of a
stream was decoded in the exact cycle of a flip, nor whether a reset fell in
the exact cycle of a table write. They rest on sweeps of one core cycle a
step, and the reset sweep covers a table write made 1 to 8 cycles after the
access phase of the command. ``*_edge_drain_high`` does not show that the
free-write count reached 32.