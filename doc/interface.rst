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

A host clock may run slower than 500 MHz, never faster.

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
``c`` only while it holds a credit for ``c``, and each message spends one. A credit
is held from the host cycle after the one in which ``o_req_credit_valid`` presents
it, so a credit presented in the cycle of a message does not count for it. After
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
below. The four 64-byte lines of a 256-byte granule stay in one row of one
subchannel, and granules are interleaved across the four subchannels. The bank
group sits directly above the subchannel, so consecutive granules of one
subchannel rotate over its eight bank groups. The column high bits, the bank and
the rank are placed above the bank group. Bank group and bank are hashed with
low row bits.

.. table:: Device address fields

   ===================  ==================================================
   DRAM field           Device byte address bits
   ===================  ==================================================
   Column (burst)       ``{D[16:13], D[7:6]}``
   Subchannel           ``D[9:8]``
   Bank group           ``D[12:10] ^ D[24:22]``
   Bank                 ``D[18:17] ^ D[21:20]``
   Rank                 ``D[19]``
   Row                  ``D[36:20]`` (17 bits)
   Extent               ``D[36:28]``
   Clear region         ``D[27:16]`` (64 KB, 4,096 per extent)
   ===================  ==================================================

The hash uses the row bits ``D[24:20]``, which lie inside the extent, so every
extent covers whole rows and the map is a bijection from device lines onto the
DRAM. The inverse is found by undoing the two XORs with the row bits of the
command. A 64 KB clear region holds one row in one bank of every bank group of
every subchannel, and half of that row (32 bursts).

3.3 Extent States
-----------------

Each of the 512 extents is Free, Active, Draining or Clearing, has an owner when
Active or Clearing, and carries a dirty bit. A core reset leaves every extent Free
and dirty, because the DRAM keeps the previous owners' data across a reset of the
controller. Firmware changes extent state with the commands of section 6.

A Clearing extent belongs to its new owner and is usable at once. Its 64 KB
regions are zeroed by a background clear, a demanded region first. The
background clear takes the regions of a Clearing extent one at a time in
ascending order and sends the 1,024 zero writes of a region in the order of the
table below before it starts the next one. Regions that have been cleared or
are being cleared on demand are skipped. When several extents are Clearing, the
background clear finishes one extent before it starts another, and then takes
the lowest-numbered clear slot with regions left. A whole extent takes 4,194,304
zero writes, about 7 ms at the full rate of one a cycle. Section 12.2 gives the
capacity the background clear may use.

A read of a region the clear has not passed returns zeros. A write to such a
region is parked (section 4) until that region has been cleared, which the
clear engine does next at demand priority. Up to four demanded regions are
cleared together, taking turns one zero write at a time, and a further demand
waits until one of them has finished. A demand for the region that the
background clear is writing takes that region over from the next unsent write,
and the background clear moves on to the next region. A demand for a region that
is already cleared, being cleared on demand, or whose last zero write has been
sent, starts no second clear of it. Zero writes are admitted in the order the
clear sends them, whichever walk sent them, so a region counts as cleared only
after every one of its 1,024 zero writes has been admitted. Section 4 gives the
order of the requests that follow a parked write. When every region has been
cleared the extent becomes Active and clean.

Write ``k`` of a region (0 to 1,023) goes to the line given below. Consecutive
writes turn over the four subchannels, and consecutive writes to one subchannel
turn over its eight bank groups, so the walk is never held to tCCD_L. No line
of a region is written twice in one clear.

.. table:: Line of zero write k within its region

   ==============================  ====================
   Device byte address bits        Value
   ==============================  ====================
   ``D[15:13]``                    ``k[9:7]``
   ``D[12:10]``                    ``k[4:2]``
   ``D[9:8]`` (subchannel)         ``k[1:0]``
   ``D[7:6]``                      ``k[6:5]``
   ==============================  ====================

A parked write waits for the zero writes of its own region and of the demanded
regions that take turns with it or are ahead of it. The limit below holds while
the other hosts keep every subchannel saturated with bandwidth-class requests
and refresh runs, and counts from the core cycle in which the write reaches the
head of its queue to the cycle of its admission.

.. table:: Longest wait of a parked write

   ==============================================  ===============================
   Other demanded regions when the write parks     Admitted within (core cycles)
   ==============================================  ===============================
   None                                            4,096
   ``n``                                           4,096 × (``n`` + 1)
   ==============================================  ===============================

The limits hold with ``RSV_WRITE`` at its reset value of 2, because demanded zero
writes are admitted under the reservation rule of section 12.1.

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
   Host and scrub read one uncorrectable line  Host gets poison, every detection is counted,
                                               nothing is written back and the capture keeps
                                               the first (section 5.6)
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
check bits in bits 39:32. Check bit ``r`` is the even parity of the data bits
whose column has bit ``r`` set, so all-zero data has all-zero check bits. The
syndrome of a beat is its stored check bits XOR the check bits computed from its
stored data. A single flipped data bit ``j`` gives the column of bit ``j`` as its
syndrome, and a single flipped check bit ``r`` gives the syndrome ``1 << r``. A
syndrome of zero is clean, a syndrome equal to a column is corrected, and every
other syndrome is uncorrectable.

The columns of the data bits are given below in hexadecimal. Each is a weight-3
pattern rotated left by the bit's position within its byte, and every check bit
covers exactly twelve data bits.

.. table:: Check matrix columns of data bits 8m to 8m + 7

   ===  ====  ====  ====  ====  ====  ====  ====  ====
   m    +0    +1    +2    +3    +4    +5    +6    +7
   ===  ====  ====  ====  ====  ====  ====  ====  ====
   0    07    0E    1C    38    70    E0    C1    83
   1    0B    16    2C    58    B0    61    C2    85
   2    13    26    4C    98    31    62    C4    89
   3    15    2A    54    A8    51    A2    45    8A
   ===  ====  ====  ====  ====  ====  ====  ====  ====

A line whose beats all decode cleanly is returned as stored, a line with
single-bit errors is corrected, and a line with any uncorrectable beat is
returned with poison set and undefined data.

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

The four data paths are equally deep. A line that finds no other line in the data
path of its subchannel leaves it a fixed number of core cycles after the last read
beat of its burst at the PHY interface, the same on every subchannel, and one more
cycle when it needs correction. A line can otherwise wait behind lines copied from
the write buffer and zero-fill lines of its subchannel, and its delay is then free.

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
               ``SYNDROME`` of the lowest faulty beat
   Access      ``HOST``, and the host line address in ``FIRST_HA_LO`` and
               ``FIRST_HA_HI``. For an error found at admission the ``SC``,
               ``RANK``, ``BG``, ``BANK``, ``ROW`` and ``COL`` fields also hold
               the line.
   ==========  ================================================================

When a host read and a scrub read of one line both make a detection, both are
counted and the capture, if armed, keeps the one whose line left the data path
first. Which one that is depends on the scheduler and is free. The outcome when
both reach an uncorrectable line together is given in section 5.6.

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

The walker has one line open at a time. A line is open from the cycle in which its
scrub read is handed to admission until the read has returned and its write-back,
if any, has been handed to admission. A scrub request is handed to admission in
the cycle in which the walker presents it, because admission keeps a queue for
it. Once the open line has finished, the walker looks for the next owned line,
which takes two core cycles for each line, region or extent it looks up, and then
holds that line until the scrub interval ends. A held line is looked up again every
cycle, and the walker moves on if it stops being owned.

The scrub interval ends ``SCRUB_CTRL.INTERVAL`` core cycles after the cycle in
which the previous scrub read was handed to admission. ``INTERVAL`` 0 acts as 1.
The interval is counted while ``ENABLE`` is 0 as well, and a write of a new
``INTERVAL`` applies to the interval under way from cycle ``c + 2``, where ``c`` is
the access phase of the write. A write that shortens the interval below the cycles
already counted therefore ends it in cycle ``c + 2``. After a core reset the
interval counts as ended. The walker presents its next scrub read in the first
cycle in which all of the following hold:

#. ``ENABLE`` is 1,
#. the previous line has finished,
#. the walker has found the next owned line, and
#. the scrub interval has ended.

The walker looks for lines only while ``ENABLE`` is 1. With the next line owned,
a walker enabled after a core reset, or after a pause in which the interval has
ended, hands its read to admission in cycle ``c + 4``, where ``c`` is the access
phase of the APB write that sets ``ENABLE``. While it stays enabled with every line
owned, each scrub read is handed to admission exactly ``INTERVAL`` cycles after the
one before, provided the previous line finishes at least three cycles before the
interval ends. On an idle block, with no other request in the ingress pools, the
tracker or the scheduler queues and with refresh disabled, the delay from hand-off
to the scrub read's RD at the PHY interface is the same for every scrub read that
finds its bank closed, so consecutive scrub RDs are then also ``INTERVAL`` cycles
apart. Zero writes of a clear that are still queued below the write-drain
watermark make the block not idle.

Scrub requests are bandwidth class. ``SCRUB_RATE.MIN_RATE`` is the number of scrub
grants per 1,024 cycles below which a waiting scrub request is raised above the
bandwidth class at admission, and 0 never raises it.

A scrub read that finds only correctable beats is followed by a write-back of the
corrected line. A line with an uncorrectable beat is not written back. The
write-back is dropped at admission if any other write to the line was admitted
after the scrub read, or if the line is no longer owned (its extent is not Active
or Clearing, or its region has not been cleared). A host or clear write admitted
in cycle c therefore drops a write-back that reaches stage B in cycle c + 1 or
later, although the write's entry is allocated only in cycle c + 1. A scrub read
that reaches admission after its line stopped being owned is served by zero
fill, so it makes no DRAM access and no detection. A scrub write therefore never
lands in a Free, Draining or uncleared line.

A host read and the scrubber reach one uncorrectable line together when a host
read of the line is in flight (from its arrival at the host port to its response)
in the cycle in which the scrub read of the line is handed to admission. They may
then be admitted in either order, and the outcome is the same. Every read of the
line that fetches it from the DRAM makes its own UE detection. With ``n`` such host
reads, the outcome is as given below.

.. table:: Host and scrub read of one uncorrectable line

   ===================  ============================================================
   Item                 Outcome
   ===================  ============================================================
   Host response        Status OK and ``poison`` set for every host read, with
                        undefined data
   ``ERR_UE``           Counts ``n + 1``
   ``ERR_SCRUB.UE``     Counts 1
   ``ERR_CE``           Unchanged
   Write-back           None, no WR to the line at the PHY interface
   First-error capture  If armed, takes the detection whose line left the data path
                        first, which is free. ``KIND`` is UE, the DRAM address
                        fields hold the line and ``SYNDROME`` is that of the lowest
                        faulty beat, so only ``SCRUB`` is free
   Interrupt            ``INT_STATUS.UE`` set
   ===================  ============================================================

A host read of the line that is served from the write buffer makes no detection
and is not one of the ``n``.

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
to admission has been admitted. Until then those zero writes rank at 2 (section
12.2), so the flip never waits for idle capacity. Every host write parked on the extent goes back
to admission stage B and gets ACCESS (section 4). Up to four extents can be
Clearing at once. An Add, or a Reassign of an Active extent, that needs a fifth
clear slot ends with result BUSY and changes nothing. A Reassign of a Clearing
extent keeps the extent's clear slot, so it never ends BUSY. It ends OK, and the
clear restarts from an empty region map for the new owner. Every command end sets the
``EXTENT`` interrupt status bit. While a release is draining, every scheduler
drains its queued writes. A request has finished once its response has left the
tracker, so a response waiting at the port for a response credit does not hold up a
Release.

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
``PHYLAT``). ``WR_LAT`` must be at least 12 and ``RD_LAT`` at least 4. With ``WR_LAT``
above CWL the PHY delays every command by at least ``WR_LAT`` - CWL DRAM clocks.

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
   tRTW             RD to WR, either rank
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
or per bank index (same-bank mode), provided ``T_REFI`` is at least the least value
given below. The DRAM's own limits are 4 windows in normal refresh mode and 8 in
fine-granularity mode.

A refresh is urgent once the owed count reaches ``POSTPONE_MAX - 1``, and
``POSTPONE_MAX`` must be at least 1. In same-bank mode one credit is paid by a
round of four REFsb, one per bank index in any order. A latency-class read that
arrives in the cycle a refresh issues waits for that refresh. Refreshes issued by
firmware earn no credit.

The owed limit holds only when every window has room for the refreshes that fall
due in it. The engine requests one refresh at a time for both ranks of its
subchannel and leaves one idle core cycle between two requests. With ``S`` the
longest time in core cycles from a refresh turning urgent to its issue, a window
must be at least ``8 (S + 1)`` core cycles in same-bank mode (two ranks of four
REFsb) and ``2 (S + 1)`` in all-bank mode. The window is ``T_REFI / 2`` DRAM clocks
while the flag is set, so the least ``T_REFI`` for which the owed limit holds is
given below.

.. table:: Least T_REFI for the owed limit

   ==============  ================  ==========================================
   Mode            Least ``T_REFI``  At ``S`` = 4 (refresh proof)
   ==============  ================  ==========================================
   Same-bank       ``64 (S + 1)``    320 DRAM clocks
   All-bank        ``16 (S + 1)``    80 DRAM clocks
   ==============  ================  ==========================================

``S`` depends on the DRAM timings and on the banks open when the refresh turns
urgent. The reset ``T_REFI`` of 4,680 clocks leaves room for ``S`` up to 72 core
cycles in same-bank mode. The random runs of the refresh proof harness hold the
limit at both values of the table (``formal_refresh_short`` in ``make test``), and
the same-bank proof of ``make formal`` runs at 320 clocks, bounded at 50 cycles.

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
byte addresses. Every access completes with ``o_pready`` in its access phase, a
write in the first cycle of its access phase and a read in the second. An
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
   0x0120   SCHED0          WR_HIGH       5:0     24        RW, write mode entered at this many free writes
   \                        WR_LOW        13:8    8         RW, write mode left at this many free writes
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
128 cycles after it may be lost, and every later sample is counted. An APB read
never delays or drops a sample, so outside those cycles every sample is counted
whatever the APB traffic. A read returns its bin as it stood in one cycle. It
includes every read whose response entered the response FIFO at least eight core
cycles before the first cycle of the access phase, and none that entered after
that cycle.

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

A port whose host clock does not run stays not ready, and the other ports are
unaffected. ``epm_reset_sync``, provided for the integrator, passes both edges of its
reset input through ``STAGES`` flops (2 by default) of its clock.

When a core reset and the host-side reset of a port overlap, in either order, the
port takes the effect of both. Its ``o_port_ready`` stays low until both resets
have ended and the flush has completed on both sides, no request of the port in
flight when either reset began gets a response, and the block is left as after a
core reset alone. A message sent while either domain of its port is in reset is
dropped without a response and changes no tag state.

Requests and responses cross between the host clock and the core clock through a
FIFO with two synchronizer stages on the reading side. The latency of each
direction is given below in clock edges, with the equivalent interval at the
stated clocks. An edge of the reading clock that falls at the same time as the
writing edge does not count as after it. A checker of the load hint (section 12.3) or of the latency histogram
(section 9.6) uses these figures to place a host-visible event in a core cycle.

.. table:: Crossing latency between the host ports and the core

   =========  ===========================  =========================================  ==================
   Direction  From                         To                                         Interval
   =========  ===========================  =========================================  ==================
   Request    Host edge that samples       Core cycle in which the request is         5.2 to 6.2 core
              ``i_req_valid`` (``H``)      written into the ingress pool, which       cycles after ``H``
                                           begins at the fifth core edge after the
                                           first host edge after ``H``
   Response   Core edge that ends the      Host cycle in which ``o_rsp_valid`` is     2.4 to 3.6 core
              cycle in which the response  high, which begins at the third host edge  cycles after ``E``
              enters the response FIFO     after ``E``
              (``E``)
   Credit     Core edge that ends the      Host cycle in which                        2.4 to 3.6 core
              cycle in which the credit    ``o_req_credit_valid`` is high, which      cycles after ``E``
              enters the return FIFO       begins at the third host edge after ``E``
              (``E``)
   =========  ===========================  =========================================  ==================

The request figure holds for every request, because the core side takes one
request per lane every core cycle. The response figure holds for a response that
finds no earlier response of its lane still in the crossing, and every response
ahead of it adds one host cycle. The same holds for a request credit and the
earlier credits of its lane.

A request credit enters the return FIFO two core cycles after its request's stage B
cycle, which is ``g + 4`` after a grant in cycle ``g``, or three cycles after a read
that skips stage A arrives at the pool, when no other credit of its lane waits to be
returned. Every credit returned ahead of it on the lane adds one core
cycle.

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
block. The idle latency for the latency-class targets is the longest
request-to-response time, over clock phases, of a read to a closed bank on a block
with no other request, refresh or zero write in flight. Bandwidth is measured with
``CLEAR_RATE.MIN_RATE`` at 0, each request's line drawn at random over every bank.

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
``RATE`` tokens every core cycle up to ``DEPTH`` lines. A ``COMMIT`` that lowers
``DEPTH`` below the level cuts the level to ``DEPTH``. Each bandwidth-class
request of an in-profile host spends one line when admission grants it. A request
that a port reset or the stage B recheck drops after its grant keeps that line
spent. A host is in
profile while its bucket holds at least one line after the spending of every
request already admitted. An out-of-profile host is served at rank 5, or not at
all while its ``CAP_MODE`` is set. Latency-class requests neither spend tokens
nor wait for them. A bandwidth-class request or a background write is admitted to
a subchannel only while more than ``RSV_READ`` read entries (for a read) or
``RSV_WRITE`` write entries (for a write) of that subchannel are free, and a
host read only while fewer than ``READ_LIMIT`` reads of the host are in flight
between admission and their response.

The QoS settings changed by one ``COMMIT`` all take effect for admission in the
same core cycle. With ``c`` the access phase of the ``COMMIT`` write (the core
cycle in which ``PSEL`` and ``PENABLE`` are both high), requests written into the
ingress pool from cycle ``c + 3`` are decoded with the new ranges and checked
against the new ``LAT_ENABLE``, and admission stage A grants from cycle ``c + 2``
under the new QoS settings, the token buckets included. A read that skips stage A
in cycle ``c + 2`` or later is admitted under the new settings.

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
idle capacity, and with ``WR_HIGH`` above 8 it never brings the bus into write
mode by the count (section 12.4). On an idle block every cycle is idle capacity, so the clear runs at
its full rate of one zero write per core cycle. Zero writes demanded by a held
host write (rank 2) are not limited by these conditions. While a demanded
region is being cleared, every zero write waiting for admission ranks at 2,
because the demanded writes are admitted behind it. The same holds while a clear
stopped by a Release or Reassign (section 6) still has zero writes waiting for
admission.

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

A read can meet a zero write of the background clear on its bank, which then has
another row open or is in write recovery. Write mode entered for zero writes ends
as soon as a read is queued (section 12.4), so only zero writes issued by then
stand in the way, and the last of them issues at most one core cycle after the
read's ACT would have issued on an idle block. The bank then needs the write
latency, the burst, ``tWR`` and ``tRP`` before the read's own ACT. With no refresh
of the rank in between, the controller-added latency of such a read (section 11)
is at most

  ``T_ZW = 22 + ceil((CWL + 8 + tWR) / 4) + ceil(tRP / 4) + 2``

core cycles, which is 64 cycles at the reset timings. The last term covers that
one cycle and the pick of the precharge.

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
rejects, and a dropped scrub write-back, take no entry. A read entry counts as free
again from the cycle after the one in which it is freed or its request is dropped,
and a write entry from one cycle later still.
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

A host read skips stage A and enters stage B in the core cycle after the one in
which it arrives at the pool, when it meets the free-entry, read-limit, tokens and
port conditions above and the following all hold in its arrival cycle:

* the ingress pools hold no other request and no write is parked,
* no patrol scrub request waits for admission,
* every zero write of the background clear that waits for admission ranks at 6
  (section 12.2),
* stage A granted nothing in the cycle before, apart from a zero write,
* no read skipped stage A in the cycle before, and no zero write waits to
  enter stage B behind a read that skipped it.

At most one read a cycle skips stage A, a latency-class read ahead of a
bandwidth-class one and otherwise the lowest lane. A read does not skip stage A
when a lower lane delivers a request of its host and class in the same cycle. A
zero write granted in the cycle before a read arrives that skips stage A enters
stage B one cycle late, in the cycle after the read, and a zero write granted in
the read's arrival cycle then enters stage B one cycle late as well. Stage A
grants nothing in the cycle after a read skips it.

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
   5     Writes while the bus is in write mode
   6     Reads
   7     Writes
   8     Precharges of the page timer
   ====  =================================================================

Rank 3 holds for row commands only. Column commands are further limited by the
bus direction described below, so a RD issues only in read mode and a WR only in
write mode, whatever their ranks. A requested refresh holds back every
bandwidth-class ACT and every write to its banks, and a same-bank refresh also
holds back the bandwidth-class reads of its bank index.

The data bus of each subchannel is in read mode or write mode, and is in read
mode after a core reset. ACT and PRE issue in either mode. The mode is decided
in each core cycle from the terms below, which describe the queues one core cycle
earlier.

.. table:: Terms of the bus direction

   ==============  ==============================================================
   Term            Meaning
   ==============  ==============================================================
   Free write      A queued write that is not held by an older access to its
                   line (section 4)
   ``F``           The number of free writes of the subchannel, which covers
                   host writes whose completion has been made, zero writes and
                   scrub write-backs
   Urgent write    An aged free write, or any free write while a Release or
                   Reassign drains (section 6)
   Urgent read     A latency-class read, or an aged read
   Batch           Done once 4 column commands of the mode's kind have issued
                   since the mode was entered, or 16 core cycles have passed
                   since then, whichever comes first
   ==============  ==============================================================

The mode changes as the table below gives. A refresh, a firmware command or a
page-timer precharge never changes it.

.. table:: Mode changes

   ==================  ===========================================================
   Change              Takes place when
   ==================  ===========================================================
   Read to write       ``F`` is above 0, and either no urgent read is queued and
                       ``F`` has reached ``WR_HIGH`` or no read is queued, or an
                       urgent write is queued and either no urgent read is queued
                       or the read batch is done
   Write to read       ``F`` is 0, or no urgent write is queued and either a read
                       is queued with ``F`` at ``WR_LOW`` or below, a read is
                       queued and write mode was entered with neither ``F`` at
                       ``WR_HIGH`` nor an urgent write queued and has met
                       neither since, or a latency-class read is queued, or an
                       urgent read is queued and the write batch is done
   ==================  ===========================================================

A request that enters its queue in core cycle c is seen by the mode decision of
cycle c + 2, and the new mode governs the column commands from cycle c + 3 on.
The same delay applies to a request that leaves its queue. So in read mode no
WR issues while a read is queued, and a write held by a hazard never keeps the
bus in write mode, because it does not count in ``F``. ``WR_LOW`` must be below
``WR_HIGH``, and a ``WR_HIGH`` above 32 never enters write mode by the count.
While the bus is in write mode, every free write counts as aged for the claim on
its bank described below.

The batch rule gives each direction a bounded share. A latency-class read that
enters its queue in write mode finds the bus in read mode within ``T_DIR`` core
cycles, where

  ``T_DIR = ceil((CWL + 8 + tWTR_L) / 4) + 20``

is 38 cycles at the reset timings and covers one write batch, the delay of the
decision and the write-to-read turnaround. When no urgent write is queued the
change is decided at once, and only the delay and the turnaround remain. An
aged write, or a write of a Release drain, likewise gets one write batch within
``T_DIR`` core cycles while a latency-class read stream keeps the subchannel
busy, so neither direction starves the other.

A read is aged once ``RD_AGE_CAP`` core cycles have passed since it entered its
queue, and a write once ``WR_AGE_CAP`` cycles have passed. A cap of 0 makes
every request aged when it enters. An aged request that misses the open row of
its bank claims the bank from the next core cycle on, until no aged request
misses the row. Column commands to a claimed bank stop for bandwidth-class reads
that are not aged and, in read mode, for writes that are not aged. A
bandwidth-class request that becomes aged while its bank is claimed, and hits the
open row at that time, issues no column command to the bank and does not activate
that row again until the claim ends or another row of the bank opens, even if it
entered its queue before the claiming request. A latency-class read is never held
by a claim of an aged request. The claiming request precharges the row once no
latency-class read, and no other aged request that may still issue to the bank,
hits it. A write held by an older access to its line never holds the row.

Among the aged requests of one queue whose next command the bank and its timings
allow, the one that entered the queue first goes first. While the age caps are not
changed, this is also the one that became aged first. When the read queue and
the write queue both offer an ACT or PRE for an aged request that the bank and its
timings allow, the two take turns. Their RD and WR follow the bus direction. Only
latency-class reads, refresh, firmware commands, aged requests of its own queue
that entered it earlier, aged requests of the other queue in turn, and a batch of
the other direction go ahead of an aged request.

An aged request is served within a bound when, while it waits, no
latency-class read of its subchannel is queued, no Release or Reassign drains,
refresh is not enabled and the firmware queue is empty. Aged requests of both
kinds may wait at the same time. Its RD or WR then issues at most
``(A + 1) * (T_AGE + T_DIR)`` core cycles after it became aged, where

  ``T_AGE = ceil((max(tRAS, tRTP, CWL + 8 + tWR) + tRP + tRCD + tFAW) / 4) + 24``

is 81 cycles at the reset timings, and ``A`` is the number of requests of the
subchannel, reads and writes, that became aged before it or in the same cycle
and were still queued at that time. At the reset timings one term
``T_AGE + T_DIR`` is 119 cycles. Several requests become aged in one cycle when
an age cap is lowered, and each of them counts the others in its ``A``. When it
is the only aged request, ``A`` is 0. The same bound holds for an aged write
while latency-class reads to other banks of its subchannel are queued. No bound
is given for other cases.

A row is closed in one of three ways:

* A RD or WR carries auto-precharge unless its row is kept open as described
  below.
* A queued request that misses the open row precharges it once it outranks
  every queued request that hits the row. A queued write counts as hitting the
  row only while the bus is in write mode.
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
