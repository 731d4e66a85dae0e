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
extent state points sit in ``epm_cover_extent``, which is bound into
``epm_extent_mgr`` in both tops and in the unit test ``decode_clear_full``,
and the other core points in ``epm_cover_core``, which is bound into
``epm_core``. A point counts as hit when any instance of it was hit in any
test run, unit tests included. The coverage target (``make coverage``) fails
while any point of this table is not hit.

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
c_host_reset_inflight     a host reset is asserted with requests of the lane in flight
c_host_first_access       a request is presented in the first cycle after a host reset in
                          which the port can accept it
========================  ================================================================

A port accepts its first message after a reset only once it has advertised a
credit for the message's host and class, so ``c_host_first_access`` is hit by a
request in the host cycle that follows the first credit of its host and class
since the host reset. The direct build ignores the host field, so there the
class alone selects the credit. ``direct_first_access`` hits it.

The extent points are listed in the following table.

========================  ================================================================
Point                     Hit when
========================  ================================================================
c_ext_free                an extent is free
c_ext_active              an extent is active, which needs its whole clear to have finished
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

An extent becomes Active only when its whole clear has finished, which takes
about 7 ms at full rate and is run by no top-level test, so ``c_ext_active`` is
hit by the unit test ``decode_clear_full``.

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
c_ecc_clean               a line leaves the data path with a zero syndrome
c_ecc_corrected           a line leaves the data path corrected
c_ecc_uncorrectable       a line leaves the data path poisoned
c_scrub_host_ue           the scrubber and a host meet uncorrectable data in one cycle
c_haz_raw_forward         a read is served from a buffered write not yet issued
c_haz_raw_issued          a read follows a write to its line whose WR has issued
c_haz_war                 a write arrives behind a pending read of its line
c_haz_waw                 a write arrives behind a write to its line
c_forward_at_drain        a read is served from a buffered write while writes drain
c_read_uncleared          a read of a line not yet cleared returns zeros
c_core_reset_inflight     a core reset is asserted with traffic in the tracker
========================  ================================================================

Note that ``c_ref_lat_wait`` is hit by a same-bank refresh request while any
latency-class read of the subchannel waits, which is wider than a wait on the
refreshed bank alone.

2. Code coverage
================

Every test binary of ``make test`` is built with assertions on and with
Verilator line and user coverage, and every run writes its coverage data
next to its result. ``make coverage`` first runs the tests that have no
current result, then merges the data of all runs. Lines and branches count
only in ``rtl/``, and a source position counts as covered when any instance
hit it in any run. The target fails when either figure is under 90%, when a
cover point of section 1 was not hit, or when an exclusion matches no
coverage point.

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
assertion. The sizes come from module parameters where the unit has one.

The properties are listed in the following table. The proof column gives
the harness and whether the proof is unbounded or bounded at a stated depth.

============================  ================================================  ======================  ======================
Property                      Statement                                         Proof                   Simulation
============================  ================================================  ======================  ======================
p_pop_fresh                   a pop takes a word pushed after the last pop of   cdc_fifo, 80 steps      common_cdc_fifo, tops
                              its slot, so no word is popped twice
p_pop_data                    a popped word is the one last written to its      cdc_fifo, 80 steps      common_cdc_fifo, tops
                              slot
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
============================  ================================================  ======================  ======================

The clock-crossing FIFO is checked at a width of 2 bits and a depth of 4
words, with each side reset at its first edges and each side's inputs taken
at the falling edge of its clock. A flush may discard words without a pop, so
the properties allow a push onto a word not yet popped. The clocks keep the
ratio of the specification. Between two rising edges of the slower clock the
faster one rises once or twice, and between two rising edges of the faster
clock the slower one rises at most once. The check runs twice, with the write
side on the slower clock (task ``host_to_core``) and on the faster one (task
``core_to_host``). It is a bounded check of 80 solver steps (``abc bmc3``),
in which the faster clock completes at most 40 cycles, and it takes about 8
CPU-minutes for both tasks. An unbounded proof with ``abc pdr`` did not
converge in 10 minutes on a shared machine and is not part of the target.
Order across slots and a bound on the time a pushed word takes to show are
not yet proved.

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
the tracker stamps new requests with the current epoch. The properties on the
decoder (no access outside an owned extent), the tracker partition (one
response per admitted request, a read sees the last admitted write) and the
scheduler and refresh bounds are not yet written.
