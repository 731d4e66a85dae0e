.. ============================================================================
.. interface.rst  Estepona-PMC interface specification
.. ============================================================================

=====================================
Estepona-PMC Interface Specification
=====================================

1 Design
========

Estepona-PMC is a pooled DDR5 memory controller. Up to 16 hosts share 128 GB of
DDR5-4800 on two RDIMM channels, each run as two 40-bit subchannels (32 data bits
and 8 check bits) with BL16 bursts. Capacity is handed out in extents of 256 MB.
Each host sees its memory through up to eight address ranges, and each range maps
onto a run of extents that the host owns.

Two builds are shipped. The direct build (``epm_direct_top``) has four host ports
with one host each, and the host ID of every message is the port number. The
switched build (``epm_switched_top``) has one upstream port with two message lanes
that carry up to 16 hosts, each message tagged with a 4-bit host ID by a fabric
switch. Everything below the ports is shared.

The controller works in three clock domains, each with its own synchronous
active-low reset.

.. table:: Clock domains

   ==================  =========  ==========================================
   Clock               Frequency  Logic
   ==================  =========  ==========================================
   ``i_clk``           600 MHz    Core, APB registers, PHY interface
   ``i_host_clk[p]``   500 MHz    Host side of port ``p`` (direct build)
   ``i_host_clk``      500 MHz    Host side of the switched port
   ==================  =========  ==========================================

One core cycle is four DRAM clocks (DDR5-4800 at 1:4) and carries eight data beats
per subchannel. A host cycle is 1.2 core cycles.

2 Host Message Interface
========================

2.1 Signals
-----------

Each lane has the signals below, all synchronous to the lane's host clock. In the
direct build lane ``p`` is port ``p``. In the switched build the two lanes share
``i_host_clk``, ``i_host_rst_n`` and ``o_port_ready``.

.. table:: Host lane signals

   ========================  ===  ===============  =======================================
   Signal                    Dir  Type             Meaning
   ========================  ===  ===============  =======================================
   ``i_req_valid``           in   1 bit            A request message is present
   ``i_req_msg``             in   epm_req_msg_t    Request message, one beat
   ``o_req_credit_valid``    out  1 bit            One request credit is returned
   ``o_req_credit``          out  epm_credit_t     Host and class of that credit
   ``o_rsp_valid``           out  1 bit            A response message is present
   ``o_rsp_msg``             out  epm_rsp_msg_t    Response message, one beat
   ``i_rsp_credit_valid``    in   1 bit            The host grants one response credit
   ``i_rsp_credit_host``     in   4 bits           Host granting it
   ``o_port_ready``          out  1 bit            Port is usable, see section 2.6
   ========================  ===  ===============  =======================================

There is no ready signal in either direction. Both channels are credit based, and
every message transfers in the cycle its valid is high.

2.2 Request Message
-------------------

The request message carries the fields below. A request is one 64-byte line.

.. table:: Request fields (epm_req_msg_t)

   ==========  =====  ==========================================================
   Field       Bits   Meaning
   ==========  =====  ==========================================================
   ``opcode``  3      1 read, 2 write, every other value undefined
   ``host``    4      Host ID (switched build), ignored in the direct build
   ``tag``     7      Host's transaction tag, one of 128 per host
   ``cls``     1      0 bandwidth class, 1 latency class
   ``addr``    42     Host line address (host byte address bits 47:6)
   ``data``    512    Write data, beat byte ``k`` in bits ``8k+7:8k``
   ==========  =====  ==========================================================

2.3 Response Message
--------------------

Every accepted request gets exactly one response. A message dropped for lack of a
credit (section 2.5) gets none.

.. table:: Response fields (epm_rsp_msg_t)

   ==========  =====  ==========================================================
   Field       Bits   Meaning
   ==========  =====  ==========================================================
   ``opcode``  3      Opcode of the request, as received
   ``host``    4      Host ID (the port number in the direct build)
   ``tag``     7      Tag of the request
   ``status``  2      0 OK, 1 MALFORMED, 2 ACCESS, 3 ABORT (reserved, never sent)
   ``poison``  1      Read data is uncorrectable and must not be consumed
   ``hint``    2      Load hint: 0 light, 1 moderate, 2 heavy, 3 severe
   ``data``    512    Read data for an OK read, zero otherwise
   ==========  =====  ==========================================================

A write response with status OK is the write completion. It is sent once the
write has been admitted into the transaction tracker, at which point every read
admitted later observes it (section 4).

The load hint is computed from the host's own pool occupancy, its token-bucket
state and the occupancy of the shared tracker by the rule of section 12.3.

2.4 Message Checks
------------------

A message is checked in the order below. The first failing check decides the
status, and the message goes no further.

.. table:: Message checks

   ====  =======================================================  ===========
   Step  Condition                                                Status
   ====  =======================================================  ===========
   1     Opcode is not read or write                              MALFORMED
   2     Latency class from a host whose ``LAT_ENABLE`` is 0      MALFORMED
   3     Host ID not below ``HOST_COUNT`` (switched build)        MALFORMED
   4     Tag already in flight for that host                      MALFORMED
   5     Host address outside every valid range of the host       ACCESS
   6     Extent index past 511                                    ACCESS
   7     Extent not Active or Clearing with the host as owner     ACCESS
   ====  =======================================================  ===========

Step 7 is applied twice, once at decode and once again at admission. A request
that passes at decode but fails at admission (the extent was released or
reassigned while the request waited) also gets ACCESS. A malformed message does not
mark its tag in flight, so its error response may carry a tag that is also in
flight for an earlier request of that host.

2.5 Request Credits
-------------------

Request credits are kept per host and class. A host may send a message of class
``c`` only while it holds a credit for ``c``, and each message spends one. After
``o_port_ready`` rises the port advertises ``CREDITS_LAT`` latency-class and
``CREDITS_BW`` bandwidth-class credits for every host of the port (register
``QOS_CREDIT``), by credit returns at up to one per host cycle per lane. Credit
allocation registers are read when the port becomes ready, so a change takes
effect at the next port reset or enable. The credits of one port must not sum to
more than its pool, which holds 32 messages in the direct build and 64 in the
switched build. In the switched build both lanes share the pool, so the fabric
switch may carry any host on either lane and a host may change lanes between
messages. Every credit of the port may be spent on one lane.

A credit comes back when the message leaves the ingress pool at admission, or,
for a message answered by an error response at decode, when that error response
is sent. A message sent without a credit is dropped without a response, sets the
sticky ``PROTOCOL`` bit of ``INT_STATUS`` and does not change any tag state.

2.6 Response Credits and Order
------------------------------

Response credits are kept per host. After ``o_port_ready`` rises, a host grants
one credit for each response it can take (``i_rsp_credit_valid``), and grants one
more each time it has consumed a response. The port sends a response only to a
host holding a credit. Credits granted while ``o_port_ready`` is low are ignored.
A host that stops granting credits holds up only its own responses.

Responses are sent latency class first. Apart from that, the order of responses
is free, and a host matches them by tag. The port sends at most one response per
host cycle per lane. In the switched build a response leaves on the lane its
request arrived on.

When ``o_port_ready`` falls, the host must treat every outstanding tag as
abandoned and its request and response credits as zero. It then waits for
``o_port_ready`` to rise again and for fresh credits.

3 Address Translation
=====================

3.1 Ranges
----------

Each host has eight ranges. Range ``r`` of host ``h`` has a valid bit, a base
``B`` in units of 256 MB (host byte address bits 47:28), a count ``N`` of extents
and a first extent ``E``. A host byte address ``A`` hits the range when
``B <= A[47:28] < B + N``, and its extent index is then ``E + (A[47:28] - B)``.
When several ranges hit, the lowest-numbered one is used. The device line address
is ``{extent[8:0], A[27:6]}``.

3.2 Device Address Map
----------------------

The device byte address ``D`` has 37 bits and is mapped onto the DRAM as shown
below. Consecutive 64-byte lines of a 256-byte granule stay in one row of one
subchannel, and granules are interleaved across the four subchannels. Bank group
and bank are hashed with low row bits.

.. table:: Device address fields

   ===================  ==================================================
   DRAM field           Device byte address bits
   ===================  ==================================================
   Subchannel           ``D[9:8]``
   Column (burst)       ``{D[13:10], D[7:6]}``
   Bank                 ``D[15:14] ^ D[21:20]``
   Bank group           ``D[18:16] ^ D[24:22]``
   Rank                 ``D[19]``
   Row                  ``D[36:20]`` (17 bits)
   Extent               ``D[36:28]``
   Clear region         ``D[27:16]`` (64 KB, 4,096 per extent)
   ===================  ==================================================

3.3 Extent States
-----------------

Each of the 512 extents is Free, Active, Draining or Clearing, has an owner when
Active or Clearing, and carries a dirty bit. A core reset leaves every extent Free
and dirty, because the DRAM keeps the previous owners' data across a reset of the
controller. Firmware changes extent state with the commands of section 6.

A Clearing extent belongs to its new owner and is usable at once. Its 64 KB
regions are zeroed by a background clear, a demanded region first. The
background clear takes the regions in aligned groups of eight, in ascending
group order, and zeroes the regions of a group together, because each region
holds one bank group of every subchannel. Each pass over a group writes eight
lines of every region that is left, in ascending region order. A whole extent
takes 4,194,304 zero writes, about 7 ms at the full rate of one a cycle. A read
of a region the clear has not passed returns zeros. A write to such a region
waits until that region has been cleared, which the clear engine does next at
demand priority. Up to four demanded regions are cleared together, taking
turns one zero write at a time, and a demanded region that the background
clear has started is finished from the line it had reached. Section 4 gives the
order of the requests that follow it. When every region has been cleared the
extent becomes Active and clean.

Whichever walk writes it, write ``k`` of a region (0 to 1,023) goes to the line
given below. Two lines of one row go out together and the subchannel turns
next, so consecutive pairs of writes reach the four subchannels in turn. No line
of a region is written twice in one clear.

A demanded region goes on from its own position in the group's pass. With the
background clear in pass ``p`` of the group (writes ``8p`` to ``8p + 7`` of
each region), the demand continues from write ``8(p + 1)`` for a region the
pass has already written, from the next unsent write for the region the pass is
writing, and from write ``8p`` for a region the pass has not reached. Zero
writes are admitted in the order the clear sends them, whichever walk sent
them, so a region counts as cleared only after every one of its 1,024 zero
writes has been admitted. A demand for a region that is already cleared, being
cleared on demand, or whose last zero write has been sent, starts no second
clear of it.

.. table:: Line of zero write k within its region

   ==============================  ====================
   Device byte address bits        Value
   ==============================  ====================
   ``D[15:10]``                    ``k[9:4]``
   ``D[9:8]`` (subchannel)         ``k[2:1]``
   ``D[7]``                        ``k[3]``
   ``D[6]``                        ``k[0]``
   ==============================  ====================

4 Ordering and Outcomes
=======================

Requests are admitted into the transaction tracker one or two per core cycle.
A request is admitted in the core cycle in which it passes the recheck of
admission stage B (section 12.4). Admission order, the write completion, the
requests that a Release waits for and the drop of a scrub write-back all refer
to that cycle, although the tracker entry is allocated one cycle later.
Within one host, one class and one lane, requests are admitted in arrival order,
with the single exception of a write to an uncleared region below. Nothing else
is ordered, so two requests of different hosts, different classes or different
lanes may be admitted in either order, unless the first one's response reached
the host before the second was sent.

A host write to a region that its clear has not passed is parked while the region
is cleared. Later reads of the same host and class to other lines are admitted
ahead of the parked write, so a latency-class read never waits for the clear of
another line's region. A later read of the parked write's line waits until that
write has been admitted and returns its data. Later writes of the same host and
class wait behind the parked write, and so does every request of the host and
class that arrives behind a waiting read. Each host and class has one park, so a
second write to an uncleared region waits at the head of its queue until the
first has been admitted. The write completion of a parked write is sent when it
is admitted. When the extent of a parked write is released or reassigned before
the region has been cleared, the write goes back to admission stage B, whose
ownership check answers ACCESS, and the requests behind it go on.

A read returns the data of the last write to its line admitted before it, or
zeros if there is none since the extent was last handed out. For a checker this
means that the legal data of a read are the data of the newest write to the line
that completed, or is ordered, before the read, together with the data of every
write to the line that is concurrent with the read. The table below gives the
outcome wherever requests meet on one line or resource.

.. table:: Outcomes where requests meet

   ==========================================  ==================================================
   Situation                                   Outcome
   ==========================================  ==================================================
   Read after write, same line                 Read returns the write's data once the write
                                               completion was sent before the read was admitted
   Write after write, same line                The later-admitted write's data remain
   Write after read, same line                 The read returns the older data
   Read of a write not yet sent to DRAM        Data copied from the write buffer, no ECC event
   Read of an uncleared region                 Zeros, status OK, no DRAM access
   Host write to an uncleared region           Parked until its region has been cleared, then
                                               admitted and completed. Later reads of its line
                                               return its data, and later reads of other lines
                                               may be admitted ahead of it
   Scrub write-back against host or clear      Write-back dropped if any write to the line was
   write                                       admitted after the scrub read (section 5.6)
   Release with requests in flight             Requests admitted before the release complete
                                               normally, later ones get ACCESS, and the extent
                                               becomes Free only after all of them finished
   Reassign of an Active extent or Add while   Result BUSY, no state change
   all clear slots busy
   Shadow commit during traffic                Each request is decoded wholly with the old or
                                               wholly with the new ranges
   Host and scrub read one uncorrectable line  Host gets poison, both detections are counted
                                               and the capture keeps the first (section 5.4)
   Two hosts write one line                    Impossible, since a line belongs to one extent
                                               and an extent to one host
   ==========================================  ==================================================

A request sent before a Release command and still in flight when the command is
written may complete normally or get ACCESS, and the order is free. After the
Release has completed (``EXT_STATUS.BUSY`` reads 0), every access to the extent by
its old owner gets ACCESS, and a later owner reads zeros until it writes.

5 Errors and Patrol Scrub
=========================

5.1 Error Reports
-----------------

The table lists every error the block detects and what it does. Counters,
capture and interrupts are described in the sections that follow.

.. table:: Errors

   ==================================  ===============================  ==========  =========  =============
   Error                               Response                         Counter     Capture    Interrupt
   ==================================  ===============================  ==========  =========  =============
   Malformed message (section 2.4)     MALFORMED                        MALFORM     no         MALFORM
   Message without a credit            None, message dropped            none        no         PROTOCOL
   Access outside ranges or extents    ACCESS                           ACCESS      yes        ACCESS
   Correctable ECC error               Corrected data                   CE          yes        CE
   Uncorrectable ECC error             Data with poison set             UE          yes        UE
   Invalid extent command              ``EXT_STATUS.RESULT`` INVALID    none        no         EXTENT
   Extent command while slots busy     ``EXT_STATUS.RESULT`` BUSY       none        no         EXTENT
   APB access to an unmapped address   PSLVERR                          none        no         none
   ==================================  ===============================  ==========  =========  =============

The ECC code is a (40,32) Hsiao SEC-DED code per beat, with data in bits 31:0 and
check bits in bits 39:32. All-zero data has all-zero check bits. A line whose
beats all decode cleanly is returned as stored, a line with single-bit errors is
corrected, and a line with any uncorrectable beat is returned with poison set and
undefined data.

5.2 ECC Detections
------------------

An ECC detection is made by a read that fetches its line from the DRAM, which is
either a host read or a scrub read. A read served from the write buffer or by zero
fill never makes one. Each read makes at most one detection for its line, however
many beats are faulty. The detection is UE if any beat is uncorrectable and CE
otherwise, and it carries the syndrome of the lowest-numbered faulty beat.

A detection belongs to the request that read the line, and it is made when that
request's line leaves the data path of its subchannel. Two reads of one line each
make their own detection. The data path of a subchannel passes one line a cycle,
so two detections of one line are never made in the same cycle.

5.3 Counters
------------

The error counters are listed below. Every counter is 16 bits wide, counts one per
report and holds at 65,535. Writing 1 to its bit of ``ERR_CLEAR`` sets it to zero.
A report made in the cycles of that write may or may not be counted, and every
later one is counted. A detection by a host read is counted before that read's
response reaches the host.

.. table:: Error counters

   ===================  =============================================================
   Counter              Counts
   ===================  =============================================================
   ``ERR_CE``           CE detections of host reads and scrub reads together
   ``ERR_UE``           UE detections of host reads and scrub reads together
   ``ERR_SCRUB.CE``     CE detections of scrub reads alone
   ``ERR_SCRUB.UE``     UE detections of scrub reads alone
   ``ERR_ACCESS``       Requests answered ACCESS, at decode or at admission
   ``ERR_MALFORM``      Messages answered MALFORMED
   ===================  =============================================================

5.4 First-Error Capture
-----------------------

The capture is armed after a core reset and after a write of 1 to
``ERR_CLEAR.REARM``, which also sets every ``FIRST_*`` register to zero. While
armed it takes the first CE, UE or access report and then holds it until the next
re-arm. A report made in the cycle of the re-arm may be taken. When several
reports are made in one cycle, the capture takes the first in the order below.

#. ECC detections, subchannel 0 to 3
#. Access errors found at decode, lane 0 upwards
#. Access errors found at admission

The fields of each kind are given below. A field not listed for a kind reads
zero.

.. table:: Capture fields by kind

   ==========  ================================================================
   Kind        Fields
   ==========  ================================================================
   CE, UE      ``SCRUB`` (1 for a scrub read, 0 for a host read), ``SC``,
               ``RANK``, ``BG``, ``BANK``, ``ROW`` and ``COL`` of the line,
               ``SYNDROME`` of the lowest faulty beat, ``ENTRY`` (the tracker
               entry of the read within its subchannel, 0 to 31)
   Access      ``HOST``, and the host line address in ``FIRST_HA_LO`` and
               ``FIRST_HA_HI``. For an error found at admission the ``SC``,
               ``RANK``, ``BG``, ``BANK``, ``ROW`` and ``COL`` fields also hold
               the line.
   ==========  ================================================================

When a host read and a scrub read of one line both make a detection, both are
counted and the capture, if armed, keeps the one whose line left the data path
first. Which one that is depends on the scheduler and is free. This holds when
both reach an uncorrectable line in the same cycle: ``ERR_UE`` counts two,
``ERR_SCRUB.UE`` counts one, the host gets poison and the scrubber writes nothing
back.

Host and scrub reads of different lines on different subchannels can make UE
detections in one cycle. Both are counted, and the capture takes the one of the
lower subchannel.

5.5 Interrupts
--------------

A bit of ``INT_STATUS`` is set by every report of its kind, also one that finds
its counter held at 65,535, and stays set until software writes 1 to it. A set and
a clear in the same cycle leave it set. ``o_irq`` is high while any bit of
``INT_STATUS`` is set whose ``INT_MASK`` bit is also set, and it follows a change
of either register one core cycle later.

5.6 Patrol Scrub
----------------

The patrol walker reads the pool line by line in ascending device address,
wrapping from the last line of extent 511 to the first line of extent 0. It starts
at line 0 after a core reset and keeps its place while ``SCRUB_CTRL.ENABLE`` is 0.
It reads only lines whose contents belong to an owner, which are the lines of an
Active extent and the lines of cleared regions of a Clearing extent. It skips a
Free or Draining extent whole, and a region of a Clearing extent that has not been
cleared, without reading them and without spending a scrub interval.

The walker has one line open at a time. It starts looking for its next line once
``SCRUB_CTRL.INTERVAL`` core cycles have passed since it started looking for the
previous one and the previous line has finished. The cycles are counted while
``ENABLE`` is 0 as well and compared with the current ``INTERVAL``, so a walker
enabled after a pause of at least ``INTERVAL`` cycles starts looking in the cycle
after the write to ``SCRUB_CTRL``, and after a core reset it starts as soon as it is
enabled. A line has finished when its
read has returned and its write-back, if any, has been handed to admission. With no
other traffic and every line owned, one scrub read is therefore handed to
admission every ``INTERVAL`` cycles whenever ``INTERVAL`` exceeds the time one line
takes. ``INTERVAL`` 0 acts as 1. Scrub requests are bandwidth class. ``SCRUB_RATE.MIN_RATE`` is the number of
scrub grants per 1,024 cycles below which a waiting scrub request is raised above
the bandwidth class at admission, and 0 never raises it.

A scrub read that finds only correctable beats is followed by a write-back of the
corrected line. A line with an uncorrectable beat is not written back. The
write-back is dropped at admission if any other write to the line was admitted
after the scrub read, or if the line is no longer owned (its extent is not Active
or Clearing, or its region has not been cleared). A host or clear write admitted
in cycle c therefore drops a write-back that reaches stage B in cycle c + 1 or
later, although the write's entry is allocated only in cycle c + 1. A scrub read
that reaches admission after its line stopped being owned is served by zero
fill, so it makes no DRAM access and no detection. A scrub write therefore never lands in a Free,
Draining or uncleared line.

6 Extent Commands
=================

Firmware writes one command at a time to ``EXT_CMD`` and polls ``EXT_STATUS``
until ``BUSY`` is 0. A write to ``EXT_CMD`` while ``BUSY`` is 1 is ignored.

.. table:: Extent commands

   ========  ==  ===================================================================
   Command   OP  Effect
   ========  ==  ===================================================================
   Add       1   Free extent becomes Active for ``HOST``, or Clearing when ``CLEAR``
                 is set or the extent is dirty
   Release   2   Active or Clearing extent of ``HOST`` becomes Draining, then Free
                 and dirty once every request admitted before the command finished
   Reassign  3   Release from its current owner, then Clearing for ``HOST``
   ========  ==  ===================================================================

A command on an extent in the wrong state, a Release naming a host that is not
the owner, or an undefined op ends with result INVALID and changes nothing.
Release and Reassign are accepted on an Active or a Clearing extent. A Clearing
extent stops its clear, and its epoch flips once every zero write already handed
to admission has been admitted. Every host write parked on the extent goes back
to admission stage B and gets ACCESS (section 4). Up to four extents can be
Clearing at once. An Add, or a Reassign of an Active extent, that needs a fifth
clear slot ends with result BUSY and changes nothing. A Reassign of a Clearing
extent keeps the extent's clear slot, so it never ends BUSY. It ends OK, and the
clear restarts from an empty region map for the new owner. Every command end sets the
``EXTENT`` interrupt status bit. While a release is draining, every scheduler
drains its queued writes.

7 PHY Interface
===============

7.1 Signals
-----------

Each subchannel ``s`` has its own command, write-data and read-data signals, all
synchronous to ``i_clk``.

.. table:: PHY signals of subchannel s

   ===============================  ===  =================  ================================
   Signal                           Dir  Type               Meaning
   ===============================  ===  =================  ================================
   ``o_phy_cmd[s]``                 out  epm_phy_slots_t    Four command slots
   ``o_phy_wrdata[s]``              out  8 x 40 bits        Write beats of the cycle
   ``o_phy_wrdata_en[s]``           out  8 bits             One enable per write beat
   ``o_phy_rden[s]``                out  8 bits             One read enable per beat
   ``i_phy_rddata[s]``              in   8 x 40 bits        Read beats of the cycle
   ``i_phy_rddata_valid[s]``        in   8 bits             One valid per read beat
   ``i_temp_hot[c]``                in   1 bit              Temperature flag of channel c
   ===============================  ===  =================  ================================

Subchannels 0 and 1 form channel 0, and subchannels 2 and 3 form channel 1.

7.2 Command Slots
-----------------

Slot ``k`` of core cycle ``n`` is DRAM clock ``4n + k``. A slot holds a decoded
command with the fields below. ACT, RD, WR and MRW take two slots. They are placed
in slots 0 to 2 and the following slot is NOP. Every other command takes one slot.

.. table:: Command slot fields (epm_phy_cmd_t)

   ===========  =====  ===========================================================
   Field        Bits   Meaning
   ===========  =====  ===========================================================
   ``cmd``      4      0 NOP, 1 ACT, 2 RD, 3 WR, 4 PRE, 5 PREab, 6 PREsb, 7 REFab,
                       8 REFsb, 9 MRW, 10 MPC
   ``rank``     1      Rank
   ``bg``       3      Bank group
   ``bank``     2      Bank, or bank index for PREsb and REFsb
   ``row``      17     Row for ACT, and the open row for RD and WR
   ``col``      6      Burst column for RD and WR, 16 beats each
   ``ap``       1      Auto-precharge for RD and WR
   ``mr_addr``  8      Mode register for MRW
   ``mr_data``  8      Data for MRW, opcode for MPC
   ===========  =====  ===========================================================

7.3 Write Data and Read Data
----------------------------

Beat ``b`` of core cycle ``n`` is beat ``8n + b`` of the stream. For a WR in DRAM
clock ``T`` the 16 beats are driven with their enables at beats
``2(T + WR_LAT)`` to ``2(T + WR_LAT) + 15``. For a RD in DRAM clock ``T`` the read
enables are raised at beats ``2(T + RD_LAT)`` to ``2(T + RD_LAT) + 15``, and the
read data must arrive with valid on exactly those beats. Beat ``k`` of a burst
carries line bits ``32k + 31`` to ``32k`` in bits 31:0 and their check bits in
bits 39:32. ``RD_LAT`` and ``WR_LAT`` are programmed in DRAM clocks (register
``PHYLAT``). ``WR_LAT`` must be at least 12 and ``RD_LAT`` at least 4.

7.4 DRAM Timing
---------------

The controller never issues a command that breaks a rule of the table below. All
values are programmable, in DRAM clocks, and a burst occupies the data bus for 8
clocks.

.. table:: Timing rules

   ===============  ===================================================================
   Parameter        Rule
   ===============  ===================================================================
   tRCD             ACT to RD or WR, same bank
   tRAS             ACT to PRE, same bank
   tRP              PRE to ACT, same bank, and precharge of a covered bank to
                    REFab or REFsb
   tRC              ACT to ACT, same bank
   tRRD_S, tRRD_L   ACT to ACT, same rank, different or same bank group
   tFAW             At most four ACTs per rank in any window of tFAW
   tCCD_S, tCCD_L   RD to RD, same rank, different or same bank group
   tCCD_L_WR        WR to WR, same rank, same bank group
   tWTR_S, tWTR_L   End of write data (WR + CWL + 8) to RD, same rank
   tRTW             RD to WR
   tRTRS            Gap between data bursts of different ranks
   tRTP             RD to PRE, same bank
   tWR              End of write data to PRE, same bank
   tRFC             REFab to any command of the rank
   tRFCsb           REFsb to any command of its target banks
   tREFSBRD         REFsb to ACT of another bank of the rank, or to another REFsb
   ===============  ===================================================================

ACT to an open bank, RD or WR to a closed bank or another row, REFab with an open
bank of the rank and REFsb with an open target bank never occur. Auto-precharge
closes the bank at RD + tRTP or at the end of write data + tWR.

8 Refresh
=========

Each rank earns refresh credit every ``T_REFI`` DRAM clocks, or every
``T_REFI / 2`` while its channel's ``i_temp_hot`` is high. A change of the flag
takes effect at the next refresh window. In all-bank mode each credit is paid by a
REFab. In same-bank mode (``SAME_BANK`` = 1), which needs the DRAM in
fine-granularity refresh mode, ``T_REFI`` is programmed with tREFI2 (4,680 clocks
at DDR5-4800) and each of the four bank indices of the rank owes one REFsb per
window. Refresh runs only while ``CTRL.ENABLE`` and ``REF_ENABLE`` are both set.

A refresh may be postponed by up to ``POSTPONE_MAX`` windows. Before it becomes
urgent, a refresh is skipped for a bank index where a latency-class read waits,
and a latency-class read to its banks cancels it. One window before the limit it
becomes urgent, after which it blocks every ACT to its banks and is never
cancelled. Owed refreshes never exceed ``POSTPONE_MAX`` per rank (all-bank mode)
or per bank index (same-bank mode). The DRAM's own limits are 4 windows in normal
refresh mode and 8 in fine-granularity mode.

A refresh is urgent once the owed count reaches ``POSTPONE_MAX - 1``, and
``POSTPONE_MAX`` must be at least 1. In same-bank mode one credit is paid by a
round of four REFsb, one per bank index in any order. A latency-class read that
arrives in the cycle a refresh issues waits for that refresh. Refreshes issued by
firmware earn no credit.

The firmware command queue of each subchannel holds up to 16 commands (MRW, MPC,
PREab, REFab and a timed wait) and runs them in order. A command leaves the queue
when it starts, so a running command holds no place. While it is not empty, and
while its last command runs, no new host command is started on that subchannel,
although page-close precharges and refreshes continue. MRW, MPC and REFab wait for
an idle rank and close its open banks with a PREab first. A wait of ``n`` cycles
leaves at least ``n`` cycles before the next command, and an undefined op is
dropped.

9 Registers
===========

9.1 Access
----------

The registers are reached over a 32-bit APB slave on the core clock, with 16-bit
byte addresses. Every access completes with ``o_pready`` in its access phase. An
access to an address not listed gets PSLVERR, reads zero and changes nothing. Bits
not listed read zero and ignore writes. Access types are RW (read and write), RO
(read only, writes ignored), WO (write only, reads zero), W1C (write 1 to clear)
and RS (shadowed: writes go to a shadow copy, reads return the shadow copy, and
``COMMIT`` copies every shadow to the live settings at once).

9.2 Global and Timing Registers
-------------------------------

The registers below control the block and hold the DRAM timings. Reset values are
those of DDR5-4800B with 16 Gb x4 devices in same-bank refresh mode.

.. table:: Global and timing registers

   =======  ==============  ============  ======  ========  ===========================================
   Address  Register        Field         Bits    Reset     Access, meaning
   =======  ==============  ============  ======  ========  ===========================================
   0x0000   ID              ID            31:0    45504D01  RO, block identifier
   0x0004   CTRL            ENABLE        0       0         RW, core enabled, ports may become ready
   0x0008   STATUS          ENABLED       0       0         RO, copy of CTRL.ENABLE
   \                        LANE_READY    7:4     0         RO, lane not flushing
   \                        FWQ_IDLE      11:8    F         RO, firmware queue idle, per subchannel
   \                        CLEARING      15:12   0         RO, clear slot busy, per slot
   0x000C   COMMIT          COMMIT        0       0         WO, write 1 to apply every shadow register
   0x0010   HOSTS           HOST_COUNT    4:0     16 / 4    RW switched, RO direct (reads 4)
   0x0100   TIM0            T_RCD         7:0     39        RW
   \                        T_RP          15:8    39        RW
   \                        T_RAS         23:16   77        RW
   \                        T_RC          31:24   116       RW
   0x0104   TIM1            T_RRD_S       7:0     8         RW
   \                        T_RRD_L       15:8    12        RW
   \                        T_FAW         23:16   32        RW
   \                        T_RTP         31:24   18        RW
   0x0108   TIM2            T_CCD_S       7:0     8         RW
   \                        T_CCD_L       15:8    12        RW
   \                        T_CCD_L_WR    23:16   48        RW
   \                        T_WR          31:24   72        RW
   0x010C   TIM3            T_WTR_S       7:0     6         RW
   \                        T_WTR_L       15:8    24        RW
   \                        T_RTW         23:16   14        RW
   \                        T_RTRS        31:24   2         RW
   0x0110   TIM4            CL            7:0     40        RW
   \                        CWL           15:8    38        RW
   \                        T_REFSBRD     23:16   72        RW
   0x0114   TIM5            T_RFC         11:0    708       RW
   \                        T_RFCSB       27:16   312       RW
   0x0118   PHYLAT          RD_LAT        7:0     40        RW, RD to first read beat at the interface
   \                        WR_LAT        15:8    38        RW, WR to first write beat at the interface
   0x011C   REFCTL          T_REFI        15:0    4680      RW
   \                        POSTPONE_MAX  19:16   4         RW
   \                        SAME_BANK     24      1         RW
   \                        REF_ENABLE    25      1         RW
   0x0120   SCHED0          WR_HIGH       5:0     24        RW, write drain starts at this many writes
   \                        WR_LOW        13:8    8         RW, write drain stops at this many writes
   0x0124   SCHED1          RD_AGE_CAP    11:0    256       RW, cycles
   \                        WR_AGE_CAP    27:16   1024      RW, cycles
   0x0128   PAGE            PAGE_MIN      7:0     8         RW, cycles
   \                        PAGE_MAX      15:8    64        RW, cycles
   \                        ADAPTIVE      16      1         RW
   0x012C   TEMP            HOT           1:0     0         RO, synchronized ``i_temp_hot``
   =======  ==============  ============  ======  ========  ===========================================

Timing registers must be written while ``CTRL.ENABLE`` is 0.

9.3 QoS, Extent, Scrub and Error Registers
------------------------------------------

.. table:: QoS, extent, scrub and error registers

   =======  ==============  ===========  ======  ========  ===========================================
   Address  Register        Field        Bits    Reset     Access, meaning
   =======  ==============  ===========  ======  ========  ===========================================
   0x0300   QOS_RSV         RSV_READ     4:0     4         RW, read entries per subchannel kept for
                                                           the latency class
   \                        RSV_WRITE    12:8    2         RW, write entries kept likewise
   0x0304   CLEAR_RATE      MIN_RATE     15:0    16        RW, background zero writes per 1,024 cycles
                                                           guaranteed under load (section 12.2)
   0x0308   SCRUB_RATE      MIN_RATE     15:0    0         RW, scrub grants per 1,024 cycles below
                                                           which scrub outranks bandwidth (section 5.6)
   0x0400   EXT_CMD         EXTENT       8:0     0         WO, writing starts a command
   \                        HOST         19:16   0         WO
   \                        OP           26:24   0         WO, 1 Add, 2 Release, 3 Reassign
   \                        CLEAR        28      0         WO, force a clear on Add
   0x0404   EXT_STATUS      BUSY         0       0         RO
   \                        RESULT       7:4     0         RO, 0 OK, 1 INVALID, 2 BUSY, 15 pending
   0x0408   EXT_SEL         INDEX        8:0     0         RW, extent shown by EXT_INFO
   0x040C   EXT_INFO        STATE        1:0     0         RO, 0 Free, 1 Active, 2 Draining,
                                                           3 Clearing
   \                        OWNER        7:4     0         RO
   \                        DIRTY        8       1         RO
   0x0500   SCRUB_CTRL      ENABLE       0       0         RW
   \                        INTERVAL     31:8    65536     RW, core cycles between scrub reads
                                                           (section 5.6)
   0x0510   ERR_CE          COUNT        15:0    0         RO
   0x0514   ERR_UE          COUNT        15:0    0         RO
   0x0518   ERR_ACCESS      COUNT        15:0    0         RO
   0x051C   ERR_MALFORM     COUNT        15:0    0         RO
   0x0520   ERR_CLEAR       CE           0       0         WO, clear counter
   \                        UE           1       0         WO, clear counter
   \                        ACCESS       2       0         WO, clear counter
   \                        MALFORM      3       0         WO, clear counter
   \                        REARM        4       0         WO, re-arm the first-error capture
   \                        SCRUB        5       0         WO, clear both ERR_SCRUB counters
   0x0524   ERR_SCRUB       CE           15:0    0         RO, scrub CE detections
   \                        UE           31:16   0         RO, scrub UE detections
   0x0530   FIRST_INFO      VALID        0       0         RO
   \                        KIND         2:1     0         RO, 0 CE, 1 UE, 2 access
   \                        SCRUB        3       0         RO
   \                        SC           5:4     0         RO, subchannel
   \                        RANK         6       0         RO
   \                        BG           10:8    0         RO
   \                        BANK         13:12   0         RO
   \                        HOST         19:16   0         RO
   \                        SYNDROME     31:24   0         RO
   0x0534   FIRST_RC        ROW          16:0    0         RO
   \                        ENTRY        21:17   0         RO, tracker entry of an ECC detection
   \                        COL          29:24   0         RO
   0x0538   FIRST_HA_LO     ADDR         31:0    0         RO, host line address bits 31:0 (access)
   0x053C   FIRST_HA_HI     ADDR         9:0     0         RO, host line address bits 41:32
   0x0540   INT_STATUS      CE           0       0         W1C
   \                        UE           1       0         W1C
   \                        ACCESS       2       0         W1C
   \                        MALFORM      3       0         W1C
   \                        PROTOCOL     4       0         W1C
   \                        EXTENT       5       0         W1C, extent command ended
   \                        FWQ          6       0         W1C, a firmware queue became idle
   0x0544   INT_MASK        MASK         6:0     0         RW, ``o_irq`` = OR of status AND mask
   0x0700   HIST_CTRL       SHIFT        3:0     3         RW, histogram bin width is 2^SHIFT cycles
   0x0704   HIST_CLEAR      CLEAR        0       0         WO, clear every histogram
   =======  ==============  ===========  ======  ========  ===========================================

9.4 Firmware Command Queues
---------------------------

Subchannel ``s`` has three registers at ``0x0600 + 0x10 s``. Writing ``FWQ_PUSH``
appends a command built from its fields and the current ``FWQ_DATA``. A push to a
full queue is dropped and sets ``OVERFLOW``.

.. table:: Firmware command queue registers

   ======  ==========  ============  ======  =====  ==========================================
   Offset  Register    Field         Bits    Reset  Access, meaning
   ======  ==========  ============  ======  =====  ==========================================
   0x0     FWQ_DATA    MR_ADDR       7:0     0      RW
   \                   MR_DATA       15:8    0      RW, MRW data or MPC opcode
   \                   WAIT_CYCLES   27:16   0      RW, length of a wait command
   0x4     FWQ_PUSH    OP            2:0     0      WO, 0 MRW, 1 MPC, 2 PREab, 3 REFab, 4 wait
   \                   RANK          4       0      WO
   0x8     FWQ_STATUS  COUNT         4:0     0      RO
   \                   IDLE          8       1      RO
   \                   OVERFLOW      9       0      W1C
   ======  ==========  ============  ======  =====  ==========================================

9.5 Ranges and QoS per Host
---------------------------

Range ``r`` of host ``h`` has two shadowed registers at
``0x1000 + 0x40 h + 8 r``. Host ``h`` has four shadowed QoS registers at
``0x2000 + 0x20 h``. In the direct build the registers of hosts 4 to 15 are
unmapped.

.. table:: Range and QoS registers

   =========  ==========  ===========  ======  =========  =========================================
   Address    Register    Field        Bits    Reset      Access, meaning
   =========  ==========  ===========  ======  =========  =========================================
   +0x0       RANGE_BASE  BASE         19:0    0          RS, host address bits 47:28
   \                      VALID        31      0          RS
   +0x4       RANGE_MAP   COUNT        9:0     0          RS, extents in the range
   \                      EXTENT       24:16   0          RS, first extent
   QoS +0x0   QOS_CTRL    LAT_ENABLE   0       0          RS, host may use the latency class
   \                      CAP_MODE     1       0          RS, out-of-profile host waits for tokens
   QoS +0x4   QOS_TOKEN   RATE         15:0    256        RS, tokens per cycle in 1/256 line
   \                      DEPTH        31:16   64         RS, bucket depth in lines
   QoS +0x8   QOS_LIMIT   READ_LIMIT   8:0     128 / 16   RS, outstanding reads, direct / switched
   QoS +0xC   QOS_CREDIT  CREDITS_LAT  5:0     8 / 1      RS, latency-class request credits
   \                      CREDITS_BW   13:8    24 / 3     RS, bandwidth-class request credits
   =========  ==========  ===========  ======  =========  =========================================

In the switched build the outstanding-read limits of all hosts must sum to at most
256 so that the port's response buffer never overflows.

9.6 Latency Histograms
----------------------

Lane ``l`` keeps a read-latency histogram of 16 bins per host at
``0x4000 + 0x400 l + 0x40 h + 4 b`` (RO, 32-bit, saturating). A read's latency is
counted in core cycles from its arrival at the core side of the port to its
response entering the port's response FIFO. Bin ``b`` counts latencies in
``[b * 2^SHIFT, (b + 1) * 2^SHIFT)``, and bin 15 also counts every longer one.
In the direct build lane ``l`` holds only host ``l``, and the other host blocks of
the lane read zero. Lanes past the last one of the build are unmapped. After a core
reset or a write to ``HIST_CLEAR`` the bins are zeroed two per cycle (8 cycles in
the direct build, 128 in the switched build). From then on every bin counts only
samples that arrive after the cycle of the write. Samples that arrive in the 8 or
128 cycles after it may be lost, and every later sample is counted. An APB read of
a lane's histogram holds that lane's samples for one cycle in a queue of four, and
a sample that finds the queue full is lost.

10 Clocks and Resets
====================

Every reset is synchronous and active low, and each domain may be reset alone. No
port accepts a transfer while the logic behind it is in reset.

.. table:: Reset behaviour

   =============================  =============================================================
   Reset                          Effect
   =============================  =============================================================
   Host side of a port alone      Every crossing of the port is flushed. ``o_port_ready`` is
                                  low until the flush has completed on both sides and every
                                  tracker entry admitted from the port before the reset has
                                  finished. The core drops the port's pooled requests and
                                  buffered responses, and responses of its earlier requests are
                                  discarded.
   Core alone                     Every transaction is aborted and every port's crossings are
                                  flushed, so each host sees ``o_port_ready`` fall and abandons
                                  its tags. Every extent becomes Free and dirty, every register
                                  takes its reset value, and firmware must reprogram the block
                                  and reinitialize the DRAM through the firmware queues.
   APB                            APB runs on the core clock and resets with the core.
   =============================  =============================================================

After a reset ends and ``CTRL.ENABLE`` is 1, ``o_port_ready`` rises once the
crossings have been flushed, and the credit advertisement starts in the same host
cycle. A message sent in the first host cycle after the host receives its first
credit is accepted. An APB access in the first core cycle after the core reset ends
is served normally.

When a core reset and the host-side reset of a port overlap, in either order, the
port takes the effect of both. Its ``o_port_ready`` stays low until both resets
have ended and the flush has completed on both sides, no request of the port in
flight when either reset began gets a response, and the block is left as after a
core reset alone. A message sent while either domain of its port is in reset is
dropped without a response and changes no tag state.

11 Measured Targets
===================

Each target is measured on the testbench's DRAM model by the test named in the
README. Times are taken in picoseconds and converted to core cycles of 1,666.7 ps.

.. table:: Targets

   ==============================  ==============================================  ============
   Target                          Definition                                      Limit
   ==============================  ==============================================  ============
   Idle controller-added latency   Read to a closed bank on an idle block: time    22 cycles
                                   from the request at the host port to the ACT
                                   at the PHY interface, plus time from the first
                                   read beat at the PHY interface to the response
                                   at the host port, worst over clock phases
   Latency class under load        Reads of one latency-class host while every     80 cycles
                                   other host saturates and refresh runs: 99.9th   over idle
                                   percentile of request-to-response time
   Latency class maximum           Same traffic, longest read                      200 cycles
                                                                                   over idle
   Random-read bandwidth           Lines returned per cycle on random 64-byte      80% of peak
                                   reads across all banks, divided by 2
   Mixed bandwidth                 Same with two reads to one write                70% of peak
   ==============================  ==============================================  ============

Peak bandwidth is one line per subchannel every two core cycles, 76.8 GB/s for the
block. The idle latency for the latency-class targets is the request-to-response
time of a read to a closed bank on an idle block.

12 Admission and Quality of Service
===================================

12.1 Classes and Token Buckets
------------------------------

Every host has one queue per class in the ingress pool of its port. Admission
grants at most two requests per core cycle, to different subchannels, and takes
the head of a queue only. Within one subchannel it ranks the requests below from
first to last, and requests of one rank share the subchannel round robin.

.. table:: Admission ranks

   ====  ===================================================================
   Rank  Requests
   ====  ===================================================================
   1     Latency-class requests
   2     Zero writes of a demanded clear region (section 3.3)
   3     Background clear or scrub behind its minimum rate (section 12.2)
   4     Bandwidth-class requests of a host in profile
   5     Bandwidth-class requests of a host out of profile
   6     Background clear on idle capacity (section 12.2)
   7     Patrol scrub
   ====  ===================================================================

Each host has a token bucket that holds tokens in units of 1/256 line. It gains
``RATE`` tokens every core cycle up to ``DEPTH`` lines, and each admitted
bandwidth-class request of an in-profile host spends one line. A host is in
profile while its bucket holds at least one line after the spending of every
request already admitted. An out-of-profile host is served at rank 5, or not at
all while its ``CAP_MODE`` is set. Latency-class requests neither spend tokens
nor wait for them. A bandwidth-class request or a background write is admitted to
a subchannel only while more than ``RSV_READ`` read entries (for a read) or
``RSV_WRITE`` write entries (for a write) of that subchannel are free, and a
host read only while fewer than ``READ_LIMIT`` reads of the host are in flight
between admission and their response.

The QoS settings changed by one ``COMMIT`` all take effect for admission in the
same core cycle.

12.2 Background Clear
---------------------

The background clear of section 3.3 takes only the DRAM capacity that host
traffic leaves idle, plus a programmed minimum rate. A zero write of the
background clear is admitted on idle capacity (rank 6) to subchannel ``s`` only
when all of the conditions below hold in that core cycle:

* no host request is admitted to ``s``,
* no read of ``s`` (host or scrub) is in the tracker, in stage B or in the
  cycle between the grant and stage B,
* fewer than 8 writes of ``s`` are in the tracker, in stage B or in the cycle
  between the grant and stage B.

The clear therefore never holds more than 8 write entries of a subchannel on
idle capacity, and with ``WR_HIGH`` above 8 it never starts a write drain by
itself. On an idle block every cycle is idle capacity, so the clear runs at
its full rate of one zero write per core cycle. Zero writes demanded by a held
host write (rank 2) are not limited by these conditions. While a demanded
region is being cleared, every zero write waiting for admission ranks at 2,
because the demanded writes are admitted behind it.

The minimum rate ``MIN_RATE`` of register ``CLEAR_RATE`` is given in zero writes
per 1,024 core cycles. An accumulator, zero at reset, gains ``MIN_RATE`` in every
core cycle in which a background zero write is ready for admission, and loses
1,024 in every cycle in which one is admitted, at any rank. It is held between 0
and 2,048. While it holds 1,024 or more, the ready zero write ranks at 3 and is
admitted under the reservation rule of section 12.1 alone. With
every subchannel saturated by host reads the clear therefore advances by
``MIN_RATE`` zero writes per 1,024 core cycles, up to one per cycle, and with
``MIN_RATE`` at 0 it does not advance. Each zero write is one WR command at the
PHY interface. The patrol scrub uses the same accumulator rule with the
``MIN_RATE`` of register ``SCRUB_RATE``.

12.3 Load Hint
--------------

Each host has a load hint that is refreshed every core cycle. A response carries
the hint of its host in the core cycle in which the response enters the port's
response FIFO, which is the cycle that ends its latency sample (section 9.6). The
hint of host ``h`` in core cycle ``n`` is computed from the quantities below, each
taken in core cycle ``n - 2``.

.. table:: Load hint inputs

   ========  ====================================================================
   Quantity  Meaning
   ========  ====================================================================
   ``Q``     Requests of host ``h`` in the ingress pool, both classes, parked
             writes included. A request is counted from the cycle after it is
             written into the pool up to and including the cycle in which
             admission grants it. A read that skips stage A is never counted.
   ``C``     ``CREDITS_LAT + CREDITS_BW`` of host ``h``
   ``B``     1 when host ``h`` has a bandwidth-class request in the pool and is
             out of profile (section 12.1), else 0
   ``K``     ``CAP_MODE`` of host ``h``
   ``F``     Free tracker entries over all eight partitions, as reported to
             admission (0 to 256)
   ========  ====================================================================

The hint is the highest of the three levels below, with light as 0, moderate as
1, heavy as 2 and severe as 3.

.. table:: Load hint levels

   =========  ================================================================
   Level      Value
   =========  ================================================================
   Pool       Severe when ``Q > 0`` and ``4Q >= 3C``, else heavy when
              ``Q > 0`` and ``4Q >= 2C``, else moderate when ``Q > 0`` and
              ``4Q >= C``, else light
   Tokens     Heavy when ``B = 1`` and ``K = 1``, moderate when ``B = 1`` and
              ``K = 0``, else light
   Tracker    Heavy when ``F < 16``, moderate when ``F < 64``, else light
   =========  ================================================================

After a core reset the hint of every host is light until the rule gives another
value.

12.4 Scheduling
---------------

Each subchannel schedules the requests of its tracker partition, up to 32 reads
and 32 writes. A request enters its subchannel queue one core cycle after
admission stage B, in the cycle in which its tracker entry is allocated, and the
write completion of a host write leaves admission in that same cycle. A read served from a buffered write or by zero
fill never enters the queue. A request leaves the queue when its RD or WR issues.
An entry counts as taken from the request's stage B cycle. A request that stage B
rejects, and a dropped scrub write-back, take no entry and leave the free counts
of the condition below unchanged.
Zero writes of the clear and scrub requests are queued like host requests of the
bandwidth class.

Admission stage A grants a host request only when every condition below holds in
that core cycle. The other requesters of its subchannel are ranked as in section
12.1.

.. table:: Conditions for a grant

   =================  ============================================================
   Condition          Holds when
   =================  ============================================================
   Queue head         Every earlier request of its host and class has been
                      granted, apart from a parked write (section 4)
   Free entries       More than ``RSV_READ`` read entries (bandwidth-class read)
                      or ``RSV_WRITE`` write entries (bandwidth-class write) of
                      the subchannel are free, or at least one for the latency
                      class, after the grants still on their way to stage B
   Read limit         For a read, fewer than ``READ_LIMIT`` reads of its host
                      are in flight
   Tokens             For the bandwidth class, its host is in profile or its
                      ``CAP_MODE`` is 0
   Port               Its port is not being reset
   Rank               No requester of a higher rank asks for the subchannel, and
                      round robin among the requesters of its own rank reaches it
   =================  ============================================================

A request that meets every condition from its arrival and meets no other
requester of its subchannel enters its subchannel queue at most 15 core cycles
after its request message at the host port. When other queues of its rank ask for
the same subchannel, it is granted no later than the grant to that subchannel
that follows one grant to each of them.

Within each queue the first-ready first-come rule applies. Among the requests
whose next command the bank and its timings allow, the oldest goes first, after
the ranks below. Column commands (RD, WR) and row commands (ACT, PRE) are picked
separately, and at most one of each issues in a core cycle.

.. table:: Scheduling ranks

   ====  =================================================================
   Rank  Requests
   ====  =================================================================
   1     Urgent refresh and firmware commands (section 8)
   2     Latency-class reads
   3     Refresh that is not urgent
   4     Aged reads and aged writes, taking turns when both are ready
   5     Writes while the write drain runs
   6     Reads
   7     Writes
   8     Precharges of the page timer
   ====  =================================================================

Rank 3 holds for row commands only. A requested refresh holds back every
bandwidth-class ACT and every write to its banks, and a same-bank refresh also
holds back the bandwidth-class reads of its bank index.

The write drain is controlled by the count of queued writes of the subchannel,
which covers host writes whose completion has been made, zero writes and scrub
write-backs, until their WR issues. The drain starts two core cycles after the
write that brings the count to ``WR_HIGH`` enters its queue, and stops two core
cycles after the WR that brings the count to ``WR_LOW`` or below issues. It also runs while a Release or Reassign drains
(section 6). While it runs, a RD of a bandwidth-class read that is not aged issues
only in a cycle in which no queued write offers a WR that its bank allows, and
every write that is not held by an older access to its line counts as aged for
the claim on its bank described below. ``WR_LOW`` must be below ``WR_HIGH``, and
a ``WR_HIGH`` above 32 never starts a drain.

A read is aged once ``RD_AGE_CAP`` core cycles have passed since it entered its
queue, and a write once ``WR_AGE_CAP`` cycles have passed. A cap of 0 makes
every request aged when it enters. An aged request that misses the open row of
its bank claims the bank from the next core cycle on, until no aged request
misses the row. Column commands to a claimed bank stop for bandwidth-class reads
that are not aged and, while no drain runs, for writes that are not aged. A
bandwidth-class request that becomes aged while its bank is claimed, and hits the
open row at that time, issues no column command to the bank and does not activate
that row again until the claim ends or another row of the bank opens, even if it
entered its queue before the claiming request. A latency-class read is never held
by a claim of an aged request. The claiming request precharges the row once no
latency-class read, and no other aged request that may still issue to the bank,
hits it. A write held by an older access to its line never holds the row.

While an aged write that is not held by an older access to its line hits the open
row of its bank, no bandwidth-class read of the subchannel that is not aged issues
its RD. Without this hold a steady stream of reads would renew tRTW ahead of the
write for as long as it lasts.

Among the aged requests of one queue whose next command the bank and its timings
allow, the one that entered the queue first goes first. While the age caps are not
changed, this is also the one that became aged first. When the read queue and the write queue both offer an aged request whose
next command the bank and its timings allow, a RD and a WR take turns, and an ACT
or PRE for an aged read and one for an aged write take turns separately. Only
latency-class reads, refresh, firmware commands, aged requests of its own queue
that entered it earlier, and aged requests of the other queue in turn go ahead of
an aged request.

An aged request is served within a bound when, while it waits, no latency-class
read to its DRAM rank is queued, no write drain runs, refresh is not enabled, the
firmware queue is empty, and every other aged request of its subchannel is of its
own kind (all reads or all writes). Its RD or WR then issues at most
``(A + 1) * T_AGE`` core cycles after it became aged, where

  ``T_AGE = ceil((max(tRAS, tRTP, CWL + 8 + tWR) + tRP + tRCD + tFAW) / 4) + 24``

is 81 cycles at the reset timings, and ``A`` is the number of requests of the
subchannel that became aged before it or in the same cycle and were still queued
at that time. Several requests become aged in one cycle when an age cap is
lowered, and each of them counts the others in its ``A``. When it is the only
aged request, ``A`` is 0 and the bound is ``T_AGE``. No bound is given for other
cases.

A row is closed in one of three ways:

* A RD or WR carries auto-precharge unless its row is kept open as described
  below.
* A queued request that misses the open row precharges it once it outranks
  every queued request that hits the row.
* The page timer precharges a row that no queued request hits once the bank has
  taken no ACT, RD or WR for more than the bank's timeout ``T``.

A RD or WR issued in core cycle c keeps its row open when either of the
conditions below holds. Otherwise it carries auto-precharge.

* Another request of the subchannel that entered its queue before cycle c, and
  is still queued in cycle c, hits the row.
* ``T`` is above ``PAGE_MIN``, and no request that entered its queue in cycle
  c - 3 or earlier and is still queued in cycle c - 2 misses the row of the bank.
  ``T`` is taken as the commands issued up to cycle c - 4 have left it.

The first condition serves queued hits. The second keeps a row open for the next
request of a stream when the bank's recent commands hit, and closes it at once
for random traffic, whose misses bring ``T`` down to ``PAGE_MIN``.

With ``ADAPTIVE`` at 0, ``T`` is ``PAGE_MAX``, so every lone RD or WR keeps its
row open for the timer when ``PAGE_MAX`` is above ``PAGE_MIN``, and carries
auto-precharge when the two are equal. With ``ADAPTIVE`` at 1 each bank keeps its
own ``T``, which is ``PAGE_MIN`` after a core reset and stays between
``PAGE_MIN`` and ``PAGE_MAX``. The commands of the bank change it as the table
below gives. To grow, ``T`` is set to ``2T + 1``, or to ``PAGE_MAX`` once ``T``
has reached half of it. To halve, ``T`` is set to ``T / 2``, or to ``PAGE_MIN``
when that is not above it.

.. table:: Page timeout updates with ADAPTIVE at 1

   ==========  ==============================================================
   ``T``       Command to the bank
   ==========  ==============================================================
   Grows       RD or WR after the first column command since the ACT of its
               row
   Grows       ACT to the row that the bank's previous close shut, when that
               close was an auto-precharge or a timer precharge
   Halves      PRE issued at most ``T`` core cycles after the bank's last
               ACT, RD or WR
   ==========  ==============================================================

Other commands leave ``T`` unchanged. A PRE issued more than ``T`` cycles after
the bank's last ACT, RD or WR counts as a timer precharge, whatever its source.
After any other close (a PRE within ``T``, a PREab or a PREsb) the next ACT does
not grow ``T``. The page timer's PRE issues ``T + 5`` core cycles after the
bank's last ACT, RD or WR, or in the first later cycle in which tRAS, tRTP and
the write recovery (``CWL + 8 + tWR`` after a WR) allow a PRE to the bank, when
the subchannel issues no other command in that cycle. Otherwise it can issue in a
later cycle.
