.. ============================================================================
.. design_review.rst  Review findings on the plan and their coverage
.. ============================================================================

==========================
Estepona-PMC Design Review
==========================

1 Design Review of the Plan
===========================

The microarchitecture plan was reviewed before design work by reviewers who had
no part in it. Each finding below gives the failing case, its severity, the fix
taken into the design, and the test or run that covers it. Tests are named as
``make test`` runs them, and a run of another target names that target. Top-level
tests of the direct build start with ``direct_`` and those of the switched build
with ``switched_``, and a name that starts with ``*_`` stands for the test of
each build. A finding whose coverage is incomplete says so.

.. table:: Findings on the plan

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Fix                                          Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   DR-01  Write, read, write to one line: the second   Hang        The write-after-read vector records only     ``tracker`` (the sequence directly),
          write waits for a forwarded read that never              reads that will issue a RD. An allocation    ``direct_same_line``, ``direct_model_t3``
          issues                                                   counts a RD of its own cycle as issued,
                                                                   and a bit clears on that RD
   DR-02  A scrub write-back lands after the clear's   Data leak   Any write to the line admitted after the     ``tracker`` (write-back drop),
          zero write of a reassigned extent                        scrub read drops the write-back, and scrub   ``direct_model_t5``,
                                                                   entries carry the drain epoch                ``direct_model_e2``
   DR-03  A write to an uncleared region blocks other  Hang        Queues per host and class, a one-entry hold  ``qos`` (held writes, demand clear,
          hosts and can starve the clear                           per host and class, demand clear above the   minimum clear rate), ``decode_extent``
                                                                   bandwidth class, minimum clear rate          (demanded region first)
   DR-04  A host that takes no responses holds every   Cross-host  Per-port response buffers, read entries      ``host_port_switched``,
          read entry                                   hang        freed when the line moves there, response    ``direct_model_e3``,
                                                                   credits per host                             ``direct_release_stalled``,
                                                                                                                ``direct_tags_all`` and ``switched_tags_all``
                                                                                                                (another host's mean read latency while
                                                                                                                one host withholds 128 responses)
   DR-05  An urgent refresh loses to latency reads     Protocol    Urgent one credit before the limit, blocks   ``sched`` (refresh deadlines checked by
          without bound                                            every ACT to its banks, never cancelled      the DDR5 model with latency reads),
                                                                                                                ``direct_corner_refresh_lat_wait``
   DR-06  A write below the low watermark waits        Hang        Write age cap, and writes drain while a      ``sched`` (forced drain and age cap),
          forever under read load                                  release is pending                           ``direct_corner_sched_age`` (a lone
                                                                                                                write within its age bound),
                                                                                                                ``direct_corner_sched_drain``
   DR-07  In the switched build one host stalls or     Isolation   Request credits per host and class,          ``host_port_switched``, ``qos_switched``,
          starves all 16                                           response credits per host                    ``switched_credits_all``,
                                                                                                                ``switched_tags_all``,
                                                                                                                ``switched_qos_tokens``
   DR-08  Forced all-bank refresh behind tRAS and tWR  Target      The same-bank window follows the current     ``sched`` (same-bank mode with the
          breaks the latency maximum                   miss        rate, urgent same-bank refresh issues        temperature flag toggled)
                                                                   REFsb, a scheduled refresh blocks new
                                                                   bandwidth-class ACT and WR to its banks
   DR-09  Reset of one clock domain corrupts the       Data        Flush request and acknowledge on every       ``common_cdc_fifo``, ``host_port_direct``,
          crossings                                    corruption  crossing, port closed until the acknowledge  ``host_port_switched``,
                                                                   and until old entries are gone, generation   ``direct_reset_core``,
                                                                   bit per tracker entry. A side in reset       ``direct_reset_host``,
                                                                   holds the other side stopped, and raises a   ``make formal`` (``cdc_fifo``, both
                                                                   new flush request only after the old         directions, depth 80),
                                                                   acknowledge has been low for 16 cycles       ``direct_corner_reset_each``,
                                                                                                                ``switched_corner_reset_each``,
                                                                                                                ``direct_corner_reset_extent_host``
   DR-10  Release then Add without the clear flag      Data leak   A released extent is dirty, and an Add of a  ``decode_extent``, ``direct_extent``,
          hands over old data                                      dirty extent clears it                       ``direct_model_e6``
   DR-11  Scrubber and host read one uncorrectable     Minor       The specification states that counters       ``scrub`` (counter and capture rules),
          line and it is counted twice                             count detections and the capture keeps the   ``direct_scrub_collide``
                                                                   first report
   DR-12  The idle closed-bank read took 22 to 25      Target      Checks in parallel with decode stage 1,      ``direct_latency``
          cycles                                       miss        readiness computed at admission, straight
                                                                   path from the ECC stage into an empty FIFO
   DR-13  Refresh alone broke both tail limits         Target      A latency read cancels a scheduled, non-     ``sched`` (latency reads never wait behind
                                                       miss        urgent refresh, and a read that waited gets  a non-urgent refresh),
                                                                   the first ACT its bank allows                ``direct_corner_refresh_lat_wait``,
                                                                                                                ``direct_lat_load_same_bank``,
                                                                                                                ``direct_lat_load_hot``
   DR-14  One-cycle admission could not close at       Timing      Two admission stages on registered queue     ``qos`` (idle path latency). In pre-layout
          600 MHz                                                  head summaries, stage A skipped when empty   synthesis of the direct build
                                                                                                                (``make synth``, the README's synthesis
                                                                                                                table) the QoS unit meets 600 MHz,
                                                                                                                and the tracker misses by 134 ps from
                                                                                                                ``i_adm_req`` to ``o_wb_write``
   DR-15  Selection masked in-flight picks one cycle   Protocol    Pick history that masks banks and moves      ``sched``, ``direct_corner_history_faw``,
          short                                                    earliest slots, four cycles deep (section    ``direct_corner_history_edge_15`` to
                                                                   3)                                           ``_17`` and every top-level test (the DDR5
                                                                                                                model fails on any violation)
   DR-16  One histogram RAM could not count 1.6        Wrong       One histogram RAM per lane                   ``regs_direct``, ``regs_switched``
          reads a cycle                                telemetry
   =====  ===========================================  ==========  ===========================================  ==========================================

2 Second Review of the Plan
===========================

A second reading of the plan against the requirements found the cases below.
Each was checked against the design as built.

.. table:: Findings of the second review

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Outcome                                      Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   R2-1   A stalled host's pooled read keeps the old   Hang        Fixed. Epochs are counted from admission     ``tracker`` (stage B reject),
          epoch busy, so no release completes                      stage B, and stage B rechecks extent state   ``decode_extent`` (release drain),
                                                                   and owner and answers ACCESS                 ``direct_release_stalled``,
                                                                                                                ``switched_release_stalled``
   R2-2   No write-to-write limit within a bank group  Data        Fixed. tCCD_L_WR and tREFSBRD are            ``ddr5_model``, ``sched``, top-level
          for x4 devices, and no REFsb to ACT gap      corruption  programmable, enforced and checked by the    tests
                                                                   device model
   R2-3   Same-bank refresh at half the DDR5 rate      Data loss   Fixed. In same-bank mode the interval is     ``ddr5_model`` (deadline per bank index),
                                                                   programmed with tREFI2 (4,680 clocks) and    ``sched``
                                                                   the device model checks each bank index
   R2-4   After a core reset a new owner reads the     Data leak   Fixed. A core reset leaves every extent      ``decode_extent``, ``direct_reset_core``,
          previous owner's data                                    Free and dirty                               ``direct_corner_reset_extent_core``
   R2-5   Two port resets close together let an old    Data        Fixed. The port stays closed until no        ``tracker`` (old-generation drop and busy
          read answer a new request                    corruption  tracker entry of the old generation is left  flag), ``direct_corner_reset_twice``,
                                                                                                                ``switched_corner_reset_twice``

   R2-6   A write to an uncleared region delays a      Target      Fixed. The write is parked while its region  ``direct_held_write_lat``,
          latency-class read of the same host by over  miss        is cleared, reads of other lines pass it,    ``direct_held_write_bw``, ``qos``
          500 cycles                                               and a read of its line waits and takes its
                                                                   data
   =====  ===========================================  ==========  ===========================================  ==========================================

3 Review of the Two Changes
===========================

Two changes were made to the architecture after the reviews above. The clear
engine holds four clearing extents at once instead of one, each with its own
region map, so that several hosts can receive memory after a core reset without
waiting for one whole clear each. The pick history of the scheduler is four
cycles deep instead of two, because the bank and timing tracker registers the
scheduler's commands before it updates its counters and drives its ready vector
from registered state only, so the ready vector lags the picks by four cycles.

Both changes were reviewed against the requirements, the microarchitecture and
the interface specification, without the RTL, by working the cases below
through the documented rules. Each finding gives the failing case, its
severity, the fix or the reason for none, and the test that covers it.

.. table:: Findings on the two changes

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Fix                                          Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   R3-1   Host 0 writes to region 4,000 of its         Hang        Fixed. A write parked on an extent that      ``direct_corner_release_held``, ``qos``
          Clearing extent E, and the write is held                 leaves its clear slot (Release, or Reassign
          while the demanded region is cleared.                    while the slot is reserved) goes back to
          Firmware releases E before the region's                  stage B, whose recheck answers ACCESS, and
          1,024 zero writes are admitted. The clear                the requests behind it go on (interface
          stops, so the region is never cleared, the               specification, sections 4 and 6)
          held write is never rechecked, and every
          later request of host 0 in that class waits
          behind it. After a Reassign the held write
          waits for the new owner's clear instead,
          up to 7 ms
   R3-2   Four extents are Clearing and firmware       Minor       Fixed in the specification. A Reassign of    ``direct_corner_clear_slots``,
          reassigns one of them to another host. The               a Clearing extent keeps its slot and ends    ``decode_extent``,
          specification refuses an Add or Reassign                 OK, and the clear restarts for the new       ``switched_corner_clear_slots``,
          that needs a fifth slot, and the protocol                owner (interface specification, section 6)   ``switched_extent_clear``
          models reserve the slot when a Reassign is
          accepted, so whether the command ends OK or
          BUSY is not defined
   R3-3   The extent model still has one clear         Unchecked   Fixed in the model. It holds the clear       ``make model`` (``extent``,
          engine (its invariant allows one Clearing                slots, Release and Reassign of a Clearing    ``extent_pair``, ``extent_slots``),
          extent) and accepts Release and Reassign                 extent, and the wait for zero writes in      ``direct_extent_restart``
          only for an Active extent, so neither the                flight before the flip (protocol models
          four slots nor the stopped clear of a                    document, sections 2.1 and 2.4)
          Release is model checked
   R3-4   A row-hit read stream to one bank. The       Bandwidth   The claim is removed from this document.     ``direct_corner_history_row_hit``
          change assumes every same-bank constraint                The design issues row-hit RDs to one bank
          exceeds 16 DRAM clocks, but RD to RD of one              12 clocks apart, so its column picks do not
          bank is bounded by tCCD_L (12 clocks) and                mask their bank
          RD to WR by tRTW (14). If a column pick
          masks its bank for the four history cycles,
          the stream issues one RD per 16 clocks
          instead of 12. The 64 lines of a row sit in
          one bank, so a sequential stream loses a
          quarter of its rate
   R3-5   tRRD_S 8 and tFAW 40 (both programmable).    Protocol    Documented. tFAW is not taken from the       ``direct_corner_history_faw``, ``sched``
          ACTs to five banks of one rank are picked                history. The final stage keeps the           (stretched-timing and history-edge
          in cycles 0, 2, 4, 6 and 8. At the fifth                 remaining window of the last four ACTs of    phases)
          pick the registered state holds only the                 each rank itself (microarchitecture,
          first two or three ACTs and the history the              section 5)
          rest. The fifth ACT must wait for clock 40,
          the first ACT plus tFAW, but a single
          earliest slot per rank moved by the history
          gives clock 32, the fourth ACT plus tRRD_S
   =====  ===========================================  ==========  ===========================================  ==========================================

A constraint of exactly 16 DRAM clocks between a pick and the pick four cycles
later could be missed if the pick at the history's edge were in neither the
history nor the registered state. The documents do not say which of the two
holds it, so no fault could be shown. ``direct_corner_history_edge_15``,
``direct_corner_history_edge_16`` and ``direct_corner_history_edge_17`` program
tCCD_L, tRRD_L, tCCD_L_WR and tRTP to 15, 16 and 17 clocks under random row
misses, and the DDR5 model finds no violation.

Two further cases were worked and found sound. A demand clear for a fifth extent
cannot occur, because a write is held only for a region of a Clearing extent,
and every Clearing extent holds a slot. A core reset with four slots busy aborts
every zero write and leaves every extent Free, so no slot survives the reset.
A timing register may only be written while ``CTRL.ENABLE`` is 0, and the
specification does not say whether a firmware-queue command issued before the
write is timed with the old or the new value, which is left to firmware.

4 Findings during Implementation
================================

The cases below were found by reasoning about the design while it was built, not
by a separate review. Each gives the failing case, its severity, the outcome and
the test that covers it.

.. table:: Findings during implementation

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Outcome                                      Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   R4-1   A capped host's write waits in its QoS       Data loss   Fixed. When the drain epoch flips, the       ``qos`` (stale requests),
          queue with an empty bucket while firmware                pool marks the extent's pooled requests      ``direct_held_write_reassign``
          reassigns its extent to the same host. The               stale, a stale parked write leaves its
          stage-B owner check passes, the write is                 park at once, and stage B answers a
          admitted OK after the command has ended,                 stale host request with ACCESS
          and the restarted clear zeroes the line
   R4-2   A row-hit read stream to one bank whose      Target      Fixed. A request that ages while its bank    ``direct_corner_sched_age_hits``,
          own entries reach ``RD_AGE_CAP``, and an     miss        is claimed by an aged miss and hits the      ``sched``
          aged read that misses the row. Aged hits                 open row issues nothing to the bank until
          outrank the aged miss, even younger ones,                the claim ends, and aged requests of a
          so the miss cannot precharge the row while               bank go in the order they aged. The bound
          aged hits keep arriving                                  of section 12.4 holds when every aged
                                                                   request of the bank is of one kind
   R4-3   A lone read to a row that the next read of   Bandwidth   Fixed. A lone RD or WR keeps its row while   ``direct_page_fixed``,
          its host will hit. The read carries                      the bank's page timeout is above             ``direct_page_adaptive``,
          auto-precharge because no other queued                   ``PAGE_MIN`` and no queued request misses    ``direct_page_adaptive_floor``,
          request hits the row, so a serial row-hit                it, and the timeout grows on hits and on     ``direct_page_closed``,
          stream never finds its row open                          an ACT that reopens the last closed row      ``direct_corner_page_close``
   R4-4   Two banks' page timers fall due within four  Spec        Fixed. The close pick leaves out banks with  ``sched`` (lone reads to two banks),
          cycles. The first bank is offered again two  deviation   a command in the last three cycles and the   ``direct_page_fixed_late``
          and four cycles after its timer PRE, which               banks of every final-stage candidate
          the pick history blocks, and each offer
          takes the cycle's timer slot, so the second
          bank's PRE slips to T + 6
   R4-5   Pre-layout timing of the extent manager      Timing      Fixed. The demand is registered at the       ``decode_extent`` (one-cycle demands and
          failed on the path from the demand input to              clear engine's input, and a demand whose     demands raised as their region completes).
          the clear engine's next region                           region completes as it is registered is      The direct extent manager has +149 ps of
                                                                   answered by that completion's done event     slack in pre-layout synthesis
                                                                                                                (``make synth``, the README's synthesis
                                                                                                                table)
   R4-6   Same-bank refresh with the temperature flag  Spec gap    Fixed in the specification. The interface    ``formal_refresh_short`` (320 and 80
          set at a T_REFI of 256 DRAM clocks: two                  specification, section 8, gives the least    clocks, S = 4), ``make formal``
          rounds of four REFsb do not fit the window,              T_REFI for the owed limit, 64 (S + 1) DRAM   (``refresh``, same-bank task at 320
          so a rank owes more than ``POSTPONE_MAX``                clocks in same-bank mode and 16 (S + 1) in   clocks)
                                                                   all-bank mode, where S is the longest wait
                                                                   of an urgent refresh in core cycles
   =====  ===========================================  ==========  ===========================================  ==========================================

5 Review of the Later Changes
=============================

Four changes made after the plan were reviewed by a reviewer who had no part in
them and got only the requirements, the specification and the microarchitecture:
allocation of tracker entries one cycle after admission stage B, the page policy
with a learned timeout and the order of aged requests, the group walk and four
demand walks of the background clear, and the host port's credit counters with
the histogram's two bins per RAM line. The credit counters were reviewed only in
part, because the documents did not describe them at the time. Each finding was
then checked against the design, by a directed test that drives its case where
the table names one.

.. table:: Findings of the review of the later changes

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Outcome                                      Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   R5-1   A write allocated in the cycle in which its  Hang        No fault. The allocation compare counts a    ``tracker`` (RD one cycle before, in, and
          older same-line read issues its RD. If the               RD of its own cycle as issued, and the bit   one and two cycles after the allocation),
          new entry misses the clear of the issue and              clears on that RD                            ``make model`` (``tracker`` with the
          the bit is not cleared on the read's free,                                                            request register), ``make formal``
          the write never issues                                                                                (tracker cover task)
   R5-2   A scrub write-back in stage B one cycle      Data        No fault. The drop is decided in stage B     ``tracker`` (write-backs one to three
          after a host write to its line, with the     corruption  from a watch that the write sets in its own  cycles after the write, 50 rejects then 64
          cancel set only at the write's allocation,               stage B, and a request rejected in stage B   admissions), ``make model``
          and rejects in stage B that leak free                    takes no entry. The interface
          entries                                                  specification, sections 4, 5.6 and 12.4,
                                                                   now names stage B as the admission cycle
   R5-3   A latency-class read ages while an aged      Spec gap    No fault. The claim hold applies to          ``sched_aged_lat_hit``
          bandwidth-class miss claims its bank and                 bandwidth-class requests only, and the
          hits the open row. If the claim hold                     interface specification, section 12.4, now
          applied to it, neither request would issue               says so
   R5-4   An aged read on one bank group while         Bound       Fixed. Each subchannel bus has one           ``sched_aged_turnaround`` (aged read
          non-aged writes to the other bank groups of  missed      direction at a time, and a batch of four     beside write hits every 8 and 10 cycles,
          its rank keep renewing tWTR, and the mirror              column commands or 16 cycles bounds the      aged write beside read hits every 2 and 4,
          case of an aged write behind row-hit reads               wait of an aged request of the other         each within its cap plus T_AGE and T_DIR),
          at tCCD_S                                                direction, in both cases                     ``*_sched_aged_read``, ``make formal``
                                                                   (microarchitecture, section 5)               (``sched_dir``)
   R5-5   The rank table and the text of section 12.4  Spec gap    Fixed in the specification. Within a queue   None. The tie case was read from the
          disagree on the order of aged reads and                  the first in among the ready requests goes,  design, not run
          aged writes, and requests that age in the                the two queues take turns, and same-cycle
          same cycle are not counted                               ties count in A
   R5-6   A lone WR at T = 17 leaves the page timer's  Spec gap    Fixed in the specification. The timer's PRE  ``sched_page_recovery``
          PRE at T + 5, which tWR forbids                          issues at T + 5 or in the first later cycle
                                                                   that tRAS, tRTP and tWR allow
   R5-7   A demand for a region raised around the      Data        No fault. A demand is checked against the    ``decode_clear_race``
          admission of its last zero write with four   corruption  maps and walks of the cycle it is resolved
          walks busy, and a duplicate demand for a                 in, and a walk keeps its region until its
          region a walk holds                                      last write is admitted. Rule stated in the
                                                                   microarchitecture, section 3
   R5-8   A write parked around its region's done      Hang        No fault. A demand for a cleared region is   ``decode_clear_race``
          event waits until the whole extent is                    answered with a done event, so the late
          cleared                                                  park is released (at most 5 cycles seen,
                                                                   limit 16)
   R5-9   Demands for regions before, at and after     Spec gap    No fault in the design, which keeps the      ``decode_clear_race`` (all 64 positions of
          the group walk's position within a pass                  restart line per region. The interface       a pass)
          need different restart lines                             specification, section 3.3, now states it
   R5-10  A histogram sample read before the clear's   Minor       The first case cannot occur, because the     ``regs_direct``, ``regs_switched`` (clear
          write of its line and written after it                   update in flight is dropped and no sample    under a sample stream)
          restores the counts of both bins, and                    is read during the clear walk. The second
          samples queued before ``HIST_CLEAR`` are                 was real and is fixed by emptying the
          counted after it                                         sample queue during the walk. Section 9.6
                                                                   of the interface specification states what
                                                                   a bin holds after the clear
   R5-11  The host port's shortened credit counters    Spec gap    No fault found. The counters are described   ``host_port_direct``,
          are not described and carry no conservation              in the microarchitecture, section 3.1, and   ``host_port_switched``,
          check                                                    the credit module asserts that credits in    ``direct_credits_all``,
                                                                   use plus credits owed never exceed the       ``switched_credits_all``
                                                                   limit, and that no response leaves at zero
                                                                   response credits
   R5-12  A demand between the group walk's hand-off   Data        No fault. A region that the group walk has   ``decode_clear_race`` (admission delayed
          of a region's last zero write and its        corruption  passed and dropped from its mask starts no   12 cycles)
          admission starts a second clear of the                   walk
          region
   R5-13  Background zero writes fill the in-order     Hang        Fixed. While a demand walk holds a region    ``decode_clear_race`` (the flag),
          clear queue at the idle-capacity rank with               the clear engine raises a flag, and the QoS  ``direct_clear_demand_starved``
          MIN_RATE 0 while host reads saturate the                 unit admits its whole clear queue at the
          subchannel, so a demand walk's writes                    demand rank
          cannot be sent and the parked write waits
          as long as the reads last
   R5-14  The tracker model and the tracker proof's    Minor       The tracker model has the request register   ``make model`` (``tracker``), ``make
          cover run predate the allocation register,               and was rerun, and the tracker proof has a   formal`` (tracker cover task)
          and the extent model leaves out the demand               cover task. The extent models were not
          register, several lines per region and zero              extended, and the protocol models document,
          writes in flight                                         section 2.4, lists what they leave out
   =====  ===========================================  ==========  ===========================================  ==========================================

6 Review of the Changes for Timing and Bandwidth Closure
========================================================

The plan's changes for timing and bandwidth closure (one bus direction per
subchannel, the bank group above the subchannel in the address map, stage A over
registered request vectors, registered scheduler inputs and commands, an early
entry index for the read return, and registered table reads) were reviewed by a
reviewer with no part in them, who read the requirements, the plan and the
specification and worked cases through the changes. Each finding below was fixed
in the plan before the RTL was changed.

.. table:: Findings on the changes for timing and bandwidth closure

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Outcome                                      Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   R6-1   Twenty-four reads to rows of one bank, then  Hang        Fixed. Writes held by a hazard are left out  ``sched_direction_hazard``,
          writes to the same lines. The write count                of the watermark count, and the bus leaves   ``direct_sched_hazard_writes``,
          reaches the high watermark, the bus enters               write mode when no queued write can issue    ``switched_sched_hazard_writes``,
          write mode, every write waits for its                                                                 ``*_sched_release_write_mode``,
          read's RD and no exit rule fires                                                                      ``*_sched_reassign_write_mode``
   R6-2   A latency-class read always waits, so the    Hang        Fixed. An aged write or a release drain      ``sched_direction_lat_stream``,
          bus leaves write mode at once, writes                    gets one batch ahead of a waiting            ``direct_sched_lat_release``,
          never issue and a Release never drains its               latency-class read, inside the latency       ``switched_sched_lat_release``
          old epoch                                                class maximum. A Release of a Clearing
                                                                   extent also waited without end for a
                                                                   zero write on idle capacity, so the
                                                                   stopped clear's zero writes now rank at 2
                                                                   until admitted (specification, section 6)
   R6-3   A demand raised in the cycle its region      Data        Fixed. The extent-table and clear-map reads  ``decode_clear_race`` (demands at offsets
          completes starts a second clear that         corruption  are write-first with forwarding of state,    -3 to +2 of a completion),
          zeroes an admitted write, and a write whose              epoch and map writes, and a request whose    ``decode_release_race``, ``tracker``
          table read launched in the cycle of a                    read launched in the flip cycle is marked    (forwarded epoch flips and region
          Release passes as Active                                 stale                                        completions)
   R6-4   A corrected line comes a cycle after its     Lost        Fixed. The data path flags a late line and   ``datapath_late_line``, ``datapath``,
          early index, so the tracker takes no line    response    the tracker holds the looked-up fields for   ``tracker``
          or another line for the entry                            its extra cycle
   R6-5   The idle budget reaches 23 cycles at the     Target      Fixed. The decoder reads the extent table    ``direct_latency``, ``switched_latency``
          worst clock phase, because a stage was       miss        in stage 2 from registered stage-1 fields,   (budget in the microarchitecture,
          added to a measured figure                               the empty-bypass path leaves the extent      section 9)
                                                                   check to the stage B recheck, and the
                                                                   budget is kept as a worst-phase table that
                                                                   sums to 22 cycles. On the stage A path the
                                                                   table sums to 24. The idle samples measure
                                                                   at most 19.42 cycles (``direct_latency``)
                                                                   and 19.55 (``switched_latency``)
   =====  ===========================================  ==========  ===========================================  ==========================================

7 Review of the Departures from the Plan
========================================

Where the RTL departs from the plan's changes for timing and bandwidth closure, a
reviewer with no part in the changes worked cases through the RTL by hand, cycle
by cycle (a grant and a retire in one cycle, a commit in the cycle of a grant, a
full pool, a port flush, a reset in mid-operation). The departures are: QoS frees
tracker room, lifts the clear rank and applies settings one cycle later, and drops
a grant made in the cycle of its port's flush at the pool read; the data path's
early index leads a clean line by one cycle and a corrected line by two; the host
port adds credit events a cycle late and keeps crossing stores over 4,096 bits in
a dual-clock RAM; the decoder launches its extent read from stage 1. Nothing was
simulated for this review, and timing was not assessed. The QoS hint and queue
modules, most of the host port and the scheduler were not read for it.

.. table:: Findings on the departures from the plan

   =====  ===========================================  ==========  ===========================================  ==========================================
   ID     Failing case                                 Severity    Outcome                                      Covered by
   =====  ===========================================  ==========  ===========================================  ==========================================
   R7-1   A capped host's read is granted in the       Spec gap    The specification, section 12.1, now says    Not tested at the top level. The
          first cycle of its port's flush. The bucket              that a request spends its line at the        scoreboard does not model the token
          spends a line at the grant and the read is               grant, and that a request dropped after      level
          dropped at the pool read, so the host stays              its grant keeps the line spent
          out of profile for up to 256 cycles after
          the port reopens
   R7-2   Tracker room counted across a grant, a       None        Sound. Each grant is counted once as busy    ``qos``, ``qos_switched``
          killed grant, a bypass, a reject and a                   until stage B reserves its entry
          reset
   R7-3   Clear lift one cycle late at the start and   None        Sound. At most one background zero write     ``decode_clear_race``,
          end of a demand walk                                     goes at demand rank                          ``direct_clear_demand_starved``
   R7-4   A flush in the grant, pool-read or stage B   None        Sound apart from R7-1. No slot, credit or    ``qos`` (lane flush phase),
          cycle, and a parked-write grant in the                   retire is lost or doubled                    ``*_corner_reset_each``
          flush cycle
   R7-5   A commit in cycle C and a grant in C+1       None        Sound. Every setting applies to the grants   ``qos``, ``direct_qos_commit``,
                                                                   of C+2                                       ``switched_qos_commit``
   R7-6   A corrected line behind its index, back-     None        Sound. The held fields match the line, and   ``datapath_late_line``, ``tracker``
          pressure, a flush in the held cycle, and a               a flip or slot start in the check cycle is
          flip in the stage B and check cycles                     rejected or waited for
   R7-7   Credit reuse around the one-cycle late       None        Sound. No credit returns before the          ``host_port_direct``,
          add, and the RAM-backed crossing FIFO's                  overflow check counts it free, and the head  ``host_port_switched``,
          head                                                     data is loaded before the pointer shows it   ``common_cdc_fifo_ram``
   R7-8   A Release against the stage-1 extent read,   None        Sound. A read before the Draining write      ``decode_release_race``,
          and a demand on the region of the                        reaches the pool by the flip and is marked   ``decode_clear_race``
          background cursor                                        stale, and a takeover leaves no gap or
                                                                   duplicate write
   =====  ===========================================  ==========  ===========================================  ==========================================
