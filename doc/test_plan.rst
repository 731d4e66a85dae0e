==========================
Estepona-PMC Test Plan
==========================

1. Cover points
===============

Every cover point below is a ``cover property`` of the testbench. The host
points sit in ``epm_cover_host``, one instance per host lane of each top, and
the core points in ``epm_cover_core``, which is bound into ``epm_core``. A
point counts as hit when any instance of it was hit in any test run. The
coverage target (``make coverage``) fails while any point of this table is
not hit.

The host lane points are listed in the following table.

=========================  ==========================================================
Point                      Hit when
=========================  ==========================================================
c_op_read                  a read request is presented
c_op_write                 a write request is presented
c_op_other                 a request carries an opcode other than read or write
c_class_bw                 a bandwidth-class request is presented
c_class_lat                a latency-class request is presented
c_sts_ok                   a response returns status OK
c_sts_malformed            a response returns status MALFORMED
c_sts_access               a response returns status ACCESS
c_sts_abort                a response returns status ABORT
c_rsp_poison               a response carries poisoned data
c_host_reset_inflight      a host reset is asserted with requests of the lane in flight
c_host_first_access        a request is presented in the first cycle after a host reset
=========================  ==========================================================

The extent points are listed in the following table.

=========================  ==========================================================
Point                      Hit when
=========================  ==========================================================
c_ext_free                 an extent is free
c_ext_active               an extent is active
c_ext_draining             an extent drains
c_ext_clearing             an extent is being cleared
c_cmd_add                  an add command is issued
c_cmd_release              a release command is issued
c_cmd_reassign             a reassign command is issued
c_res_ok                   a command ends with result OK
c_res_invalid              a command ends with result INVALID
c_res_busy                 a command ends with result BUSY
c_release_inflight         a release waits on requests of the old epoch in flight
c_reset_extent_update      a core reset is asserted while an extent command runs
=========================  ==========================================================

The refresh, data path and hazard points are listed in the following table.

=========================  ==========================================================
Point                      Hit when
=========================  ==========================================================
c_ref_all_bank             an all-bank refresh issues
c_ref_same_bank            a same-bank refresh issues
c_ref_urgent               a refresh request is urgent
c_ref_owed_max             a rank owes the programmed maximum of postponed refreshes
c_ref_hot                  a refresh issues while the temperature flag is set
c_ref_lat_wait             a same-bank refresh is due while a latency-class read waits
c_ecc_clean                a line leaves the data path with a zero syndrome
c_ecc_corrected            a line leaves the data path corrected
c_ecc_uncorrectable        a line leaves the data path poisoned
c_scrub_host_ue            the scrubber and a host meet uncorrectable data in one cycle
c_haz_raw_forward          a read is served from a buffered write not yet issued
c_haz_raw_issued           a read follows a write to its line whose WR has issued
c_haz_war                  a write arrives behind a pending read of its line
c_haz_waw                  a write arrives behind a write to its line
c_forward_at_drain         a read is served from a buffered write while writes drain
c_read_uncleared           a read of a line not yet cleared returns zeros
c_core_reset_inflight      a core reset is asserted with traffic in the tracker
=========================  ==========================================================

Note that ``c_ref_lat_wait`` is hit by a same-bank refresh request while any
latency-class read of the subchannel waits, which is wider than a wait on the
refreshed bank alone.

2. Formal properties
====================

Each property below is proved by SymbiYosys (``make formal``) on a harness
under ``formal``, and the same property file is bound into the simulation
builds named in the table, so that Verilator checks it as a concurrent
assertion. The sizes come from module parameters where the unit has one.

The proved properties are listed in the following table.

===================  ===============================================  ====================  =====================
Property             Statement                                        Proof                 Simulation
===================  ===============================================  ====================  =====================
p_no_overwrite       a push never lands on a word not yet popped      cdc_fifo, unbounded   common_cdc_fifo, tops
p_pop_held           a pop always takes a pushed, undiscarded word    cdc_fifo, unbounded   common_cdc_fifo, tops
p_pop_data           a popped word carries the data pushed            cdc_fifo, unbounded   common_cdc_fifo, tops
p_pop_oldest         a pop takes the oldest word held                 cdc_fifo, unbounded   common_cdc_fifo, tops
p_shows_word         a held word shows within six read cycles         cdc_fifo, unbounded   common_cdc_fifo, tops
===================  ===============================================  ====================  =====================

The clock-crossing FIFO is proved at a width of 2 bits and a depth of 4
words, with both clocks free and each side reset at its first edges. A flush
on either side discards the words held, as the flush handshake of the
architecture describes.
