.. ============================================================================
.. architecture.rst  Estepona-PMC microarchitecture
.. ============================================================================

================================
Estepona-PMC Microarchitecture
================================

1 Design
========

Host requests enter through the host ports, are translated by a per-lane address
decoder, wait in the ingress pool of their port, and are admitted by the QoS unit
and the transaction tracker into one of four subchannel partitions. Each
subchannel has its own scheduler, bank and timing tracker, refresh engine, PHY
interface and data path. Read lines return through the data path's ECC check into
the response buffer of the port they came from. The interface seen at the ports
and registers is specified in the interface specification, and this document
describes how the block is built.

Both builds use one core module, ``epm_core``, under two top modules. The direct
top has four host ports with one lane each, and the switched top has one port with
two lanes and 16 hosts. Below the ports every structure is indexed by lane, so the
core takes the number of lanes as a parameter.

.. code-block:: text

   host lanes                 epm_core (600 MHz)
   ----------   +---------+   +--------+   +-----+   +---------+   +-------+   PHY
   500 MHz  ===>| host    |==>| decode |==>| QoS |==>| tracker |==>| sched |==> x4
   request      | port    |   | x lane |   | pool|   | stage B |   | timing|
   response <===| CDC     |<=======================  | moves   |<==| data  |<== x4
                +---------+   +--------+   +-----+   +---------+   | path  |
                      ^           ^                       ^        +-------+
                      |      +---------+             +--------+
                      +------| regs    |-------------| extent |
                             +---------+             | clear  |
                                                     +--------+

2 Units
=======

The units and their files are listed below. Every unit sits in its own folder
under ``rtl``, and common building blocks sit in ``rtl/common``.

.. table:: Units

   ======================  ================================  =========  ==============================
   Unit                    Top module                        Instances  Holds
   ======================  ================================  =========  ==============================
   Host port               ``epm_host_port``                 per port   Crossings, checks, tags,
                                                                        credits, response buffer
   Address decoder         ``epm_addr_decode``               per lane   Range match, extent check,
                                                                        interleave and bank hash
   Extent manager          ``epm_extent_mgr``                one        Extent table, epochs, clear
                                                                        engine with four slots
   Ingress QoS             ``epm_qos``                       one        Pools, per-host queues, token
                                                                        buckets, admission stage A
   Transaction tracker     ``epm_tracker``                   one        256 entries, hazards, stage B,
                                                                        response moves
   Scheduler               ``epm_sched``                     four       Queues, ready vectors, two-
                                                                        cycle selection
   Bank and timing         ``epm_bank_timing``               four       Bank state, timing counters,
                                                                        page-close timers
   Refresh engine          ``epm_refresh``                   four       Refresh credit, REFab and
                                                                        REFsb, firmware queue
   PHY interface           ``epm_phy_if``                    four       Slot packing, write-data and
                                                                        read-enable timing, alignment
   Data path               ``epm_datapath``                  four       Write and read buffers,
                                                                        SEC-DED, forward copies
   Scrub and error log     ``epm_scrub``                     one        Patrol walker, counters,
                                                                        capture, interrupt causes
   Registers               ``epm_regs``                      one        APB slave, shadows,
                                                                        histograms
   ======================  ================================  =========  ==============================

3 Request Path
==============

A request is registered on the host clock and written into the request crossing of
its lane. On the core side it is popped into the decoder's input register. Decoder
stage 1 matches the host address against the host's eight ranges, and in the same
cycle the host port checks the opcode, the class enable, the host ID and the tag.
Stage 2 reads the extent table, applies the interleave and bank hash and either
writes the decoded request into the port's ingress pool or sends an error response
back to the port. The decoder never stalls, because a host may only send while it
holds a request credit and every credit stands for a free pool slot.

The switched pool holds 64 messages in 64 entries shared by both lanes. Each lane
writes its data into a bank of its own with 64 lines, so both lanes can write in
one cycle and either lane can fill the whole pool. Lane 0 takes the lowest free
entry and lane 1 the highest. The slot number seen by admission is the lane and
the entry, which names the bank to read and the lane of the response.

Admission takes two stages. Stage A in the QoS unit grants at most two requests a
cycle, to different subchannels and with at most one write from any pool bank.
Stage B in the tracker rechecks the extent, makes the zero-fill decision against
the live clear map and writes the write data into the subchannel's write buffer.
In the next cycle the tracker compares the line against the 64 entries of its
partition and allocates the entry. A read that reaches a QoS unit that holds no
request, or only zero writes of the background clear waiting for idle capacity,
skips stage A.

Stage A picks over registered request vectors. Every requester (each host queue,
the clear queue and the scrub queue) has a register holding its valid bit,
subchannel, rank, direction and slot, and the two-grant pick is the only logic
between these registers and the grant. Each term of the valid bit is formed in the
cycle before: the request presented by the park or the queue head, the tracker
room of its subchannel, the host's outstanding reads, its token profile and the
background ranks. Each term is worked out for every outcome of the current
cycle's grant, and the grant only selects one. The pool, the parks and the
background queues each give their head of the next cycle for a pop and for none.
The one-hot subchannel vector of a host queue is formed for each outcome of its
own grant and of its sibling queue's grant, because a latency-class read of the
sibling makes a bandwidth-class read need room for two under the read limit. The
tracker room and read-limit flags of the next cycle are applied last, one
subchannel at a time, so no subchannel index is decoded after the grant. A queue
that a bypassed read leaves presents its next head as if granted.
The room of a subchannel in the next cycle is taken as this cycle's free count
less every grant on its way to stage B, this cycle's grant included. The free
counts fall only by admissions, so no grant is made on a taken entry, and an
entry freed by the tracker is used one cycle later than the count shows it.

The look-ahead registers and the token buckets take the host QoS settings from
the register block's outputs, because they form the values of the next cycle, so a
commit changes every setting of admission in the same cycle. A bucket forms its next
level from the new ``RATE`` and ``DEPTH`` in the cycle in which they arrive, which
makes the cut of a lowered ``DEPTH`` part of that cycle's update. It gives the
profile of the next cycle for one spend and for none. The request stage takes
the one or the other for each outcome of the bandwidth queue's grant, before
the grant is known, and a late spend of a bypassed read counts in both. After the
grant the pool read, the credit return and stage B each take a register stage of
their own. A grant whose port is flushed in the grant cycle or the cycle after is
dropped in the pool read cycle, with no credit and no stage B.

An arriving request takes its pool entry, header and data line and joins its
queue in its own cycle, so a request that waits in the pool reaches stage B three
cycles after it arrives. Whether a queue holds one entry or more is kept in flags
beside its count, so no count add lies before a request vector.

The empty bypass reads only registers of the unit (the room of the current cycle,
the read budget, the token profile, the empty flags and a flag set while the head
of the clear queue ranks on idle capacity) besides the arriving request, so the
idle path keeps one admission cycle. A bypassed read passes its token test in its
arrival cycle and spends its line in its stage B cycle, so the bucket checks that
spend against the profile of the cycle before. A ``COMMIT`` that lowers ``DEPTH``
between the two cuts the level first, and the spend is clamped at zero. The flag is a flop of its own beside the
rank flops of the clear request vector, so the bypass adds no load to the
arbiter's inputs. A zero write on idle capacity does not stop the bypass,
because a host read ranks above it in stage A anyway. A zero write granted in
the cycle before the bypass is in the pool read cycle and would meet the read at
stage B, possibly on its subchannel. Stage B therefore holds the zero writes of
its registers for one cycle while a bypassed read passes, and the zero writes
fetched meanwhile are held in turn, so the clear keeps its order. Stage A grants
nothing in the cycle after a bypass, so the hold empties two cycles later, and
no bypass is taken while it holds a write. Held writes count as busy write
entries of their subchannels. A zero write uses a write entry where the read
uses a read entry, so the grant of neither changes the room of the other. A
zero write behind its minimum rate or lifted by a demand walk ranks above the
bandwidth class and closes the bypass, so the clear keeps its specified rates. The bypass decision drives neither the pool nor the look-ahead
compares. A bypassed read joins its queue like
any other arrival, and leaves it and frees its entry in the next cycle. Every
lane's request is registered as it arrives, and the registered bypass pick
selects one of these registers into stage B. The bypass is counted against its
host's read limit and tokens in its stage B cycle. The room and read-limit
registers of that cycle do not yet show it, so every request vector is cleared
for that cycle and stage A grants nothing in it. No bypass therefore directly
follows another, and a request that arrives in the same cycle as a bypassed read
reaches stage B four cycles after it arrives. The load hint never counts a
bypassed read.

Each queue has one park. A host write to an uncleared region leaves its queue head
for the park, keeping its pool slot, and raises the demand clear of its region. A
read that enters the pool is marked when it goes to the line of the last write of
its queue. While the park is full, the queue head may be granted only if it is an
unmarked read, and the released park is granted ahead of the head. Writes never
pass the park, so a marked read at the head always refers to the parked write.
Each park keeps the extent of its write. A park whose extent is no longer in a
clear slot is released at once, so a Release or Reassign sends every write parked
on the extent back to stage B, which answers ACCESS.

When the drain epoch of a Release or Reassign flips, the pool marks the header of
every request of that extent it holds, and of one arriving in that cycle, as
stale. A parked write with a stale header is released at once even when a Reassign
keeps the extent's clear slot, and stage B answers every stale host request with
ACCESS. The owner check alone would admit a request of a host that gets its own
extent back, and the restarted clear would later zero its write.

The background clear competes at two ranks. Behind its minimum rate it ranks above
the bandwidth class. Otherwise it is granted only to a subchannel with no read in
the tracker or the admission pipeline and fewer than 8 writes, so that it fills
idle capacity without starting a write drain.

The clear engine in the extent manager holds the four clear slots with their
region maps, one background walk and four demand walks, and sends at most one
zero write a cycle. A region holds one row in one bank of every bank group of
every subchannel. Its zero writes turn over the subchannels and then the bank
groups (interface specification, section 3.3), so a single region is written at
one write a cycle without meeting tCCD_L. The background walk therefore takes the
regions of a slot one at a time in ascending order. It reads the map bit of the
region it goes to next a cycle ahead, and passes over a region that is cleared or
held by a demand walk.

Demand walks go ahead of the background walk and take turns write by write, so up
to four demanded regions are cleared at once. A demand for the region the
background walk is writing takes that region over from its next unsent write,
and the background walk moves on. A demand walk keeps its region until the last write has been
admitted, because only then is the map bit set. The QoS unit raises the demand
of one parked write at a time and moves to the next waiting park after four
cycles, and each park is released by the done event of its own region,
whichever demand raised it. The engine registers the demand at its input and
resolves it in the next cycle, so a demand that needs no clear is answered by a
done event two cycles after it is raised, or later while region completions
take the done event. A demand whose region completes in the cycle it is
registered is answered by that completion's done event alone. A demand that
finds every walk busy waits in the engine until a walk is free or the next
demand arrives, and in the second case it comes back on the next turn of its
park.

A demand is checked against the walks of the cycle in which it is resolved and
against the map bits read in the cycle it arrived. It starts a walk only when its
region is uncleared, held by no demand walk, and either being written by the
background walk or not yet reached by it. A demand for a cleared region, or for
an extent with no clear slot, is answered with a done event. A demand for a
region held by a demand walk, or passed by the background walk, is dropped,
because the last write of the walk that holds it will send the region's done
event. The second case covers a region whose last zero write the background walk
has sent but whose admission has not yet been reported.

The engine registers the admission report of each zero write
(``i_clr_admitted``) and acts on it in the next cycle. A region therefore
completes, with its map bit, its done event and any finish of the slot, one
cycle after its last zero write is admitted, and a stopped slot is quiet one
cycle after its last admission. Acted on in its own cycle, the report reached
the update port through the finish and the command sequencer, an input-to-output
path that failed setup at the slow corner.

The extent table and the clear maps are read through registers at every user.
Each read is write-first. The update port of the extent manager (``o_update``)
carries the writes of every cycle (a table entry written by a command, a finished
clear, a drain epoch flip, a slot start that empties a map and a region
completion), and a reader forwards those that match its address into its read
register. The decoders register the extent index of the range match and the
region bits of the host address in stage 1 and read the table and the maps in
stage 2. The tables are registers that change only by the writes of the update
port, so this read returns them as they stood after the writes of the stage 1
cycle, which is the value of a write-first read launched in stage 1, while the
range match and the table read fall in different cycles. A request in stage 1
in the cycle of an epoch flip reaches the pool one cycle after the pool marked
the requests of the extent, so the decoder registers the flip in stage 1 and
marks the request stale itself. The clear engine shares one
read of each map between an arriving demand and the background walk, the demand
first, and a demand carries its map bits while it waits. Without the forwarding,
a demand raised in the cycle its region completes would start a second clear
that zeroes a write admitted after the completion, and a write decoded in the
cycle of a Release would pass as Active.

Parks are released by done events, not by the map bit. A write decoded against
the map of an earlier cycle can reach its queue head after the done event of
its region and enter the park. Its demand then finds the region cleared and is
answered by a new done event, so the park is released within 16 cycles of
being written when no other park waits. The unit test ``decode_clear_race``
measured 5 cycles.

The clear queue of the QoS unit admits zero writes in the order the engine
sends them, so a region's last zero write, which sets its map bit, is admitted
after every other write of the region. A demand walk's writes can therefore
wait behind background writes sent before the demand, which wait for idle
capacity and may wait without end at ``MIN_RATE`` 0. The engine raises
``o_clr_demand_busy``, registered, while any demand walk holds a region, and
the QoS unit then admits the head of the clear queue at rank 2 whatever walk
sent it.

3.1 Host Port Credits
---------------------

The host side of each port counts per host and class the request credits that the
host holds, which are the credits shown on ``o_req_credit_valid`` less the messages
taken with a credit. The core side keeps per host and class the credits to return,
which wait for a slot in the credit return crossing, and per host the response
credits.

A message taken in host cycle ``n`` is checked in cycle ``n + 1`` against the
credits shown before cycle ``n``. A credit shown in the message's own cycle had
not reached the host when it sent, so it does not count for that message, and the
credits shown are added to the count one cycle late to match. A message that finds
its host and class holding no credit is an overrun. It still crosses, marked as an
overrun, and the core side drops it before the decoder and raises ``PROTOCOL``. It
marks no tag and brings no credit back. The count is held at zero while
``o_port_ready`` is low and restarts with the next advertisement. The check and the
count read only host-side registers.

Every core-side counter registers the events of a cycle per host and class, and
adds them to the count in the next cycle. The current value of a counter is the
count plus its registered events. The views used by the credit return are
registered, and each is chosen by the number of returns of the cycle from compares
prepared for zero, one and two, so no late pick reaches an adder. The response
views keep all three compares in registers, and the registered number of responses
taken in the cycle selects one of them in the next cycle, so the response pick ends
at that count.

A credit freed by admission in cycle ``n`` is pushed into the return crossing from
cycle ``n + 2``. A credit freed by an error response taken in cycle ``n`` is
counted in cycle ``n + 1`` and pushed from cycle ``n + 3``, to keep the response
pick out of the counter update. The host sees the credit one host cycle after the
crossing delivers it.

A response credit granted by the host in the core cycle in which it leaves the
grant crossing can be used by the response pick two core cycles later. A response
taken in cycle ``n`` is subtracted from the views of cycle ``n + 1``.

In the switched build both lanes draw on the same counters. The lanes take turns
as primary lane every core cycle, and the view of each lane is registered with the
role it has in the next cycle. The primary lane may use a counter that holds one
credit, and the other lane only one that holds two or more. A host with exactly one
response credit is therefore served on one lane only in a cycle, and a single
credit to return is pushed on one lane only. The host-side count checks the two
lanes in order, so lane 1 sees the credit spent by lane 0 in the same cycle.

The following table gives what the port flush clears. The flush starts when any
crossing of the port is not ready, as after a reset of either side, or when
``CTRL.ENABLE`` is 0, and ``o_port_ready`` is low while it lasts.

.. table:: Credit state at a port flush

   =========================  ==========================================================
   State                      At the flush
   =========================  ==========================================================
   Credits held by the host   cleared while ``o_port_ready`` is low
   Credits to return          cleared, and set to the allocation in the flush's last
                              cycle, when the allocation registers are read
   Response credits           cleared
   Error response count       an error response taken in the cycle before the flush
                              is not counted
   Credit events              events of the port are ignored while the flush lasts
   =========================  ==========================================================

In the switched build hosts at or past ``HOSTS`` get no credits to return at the
open. The credit unit keeps the credits in use, which stand for messages popped
with a credit and not yet freed, for its assertions alone. It asserts that the
credits in use, to return and held by the host never exceed the allocation
together, that the host never holds more than its allocation, that no more
credits are returned in a cycle than are waiting, that the lane views and the
responses taken in a cycle never exceed a host's response credits, and that no
counter wraps.

3.2 Host Port Responses
-----------------------

Each lane takes at most one response a cycle from three categories: lines from
the response buffer, short responses (write completions and admission rejects)
held as pending bits in the tag table, and decoder errors. Latency-class
candidates of every category go first, and the categories take turns within a
class. A line that arrives while its lane has nothing queued goes straight into
the response crossing.

In the switched build the host of a short response is chosen one cycle ahead,
from the pending bits of the current cycle and the credit view that the lane
will have in the next cycle, and the choice is registered. The tag pick then
starts from that register, and the host's own credit view is checked again in
the cycle of the pick. A short response whose host holds a credit can be taken in
the cycle after its pending bit is set, and one cycle later when the credit
itself has just arrived. While a latency-class short response with a credit waits for the
host choice, the lane takes no bandwidth-class response and no bypass line, so
the class order holds.

A taken response is registered and clears its tag in the tag table one cycle
later. In that cycle the lane's pending view masks the tag out, and the
in-flight bit stays set. This is safe because the host cannot reuse a tag before
its response has crossed. The tag table asserts that no tag is taken twice.

The arrival time of every read is stored per host and tag in a register-file
macro for the latency histograms. The RAM wrapper registers the write of such a
folded macro, with its bit mask decoded per row and slot, and serves a read of
the word written in the cycle before from that register.

4 Tracker and Hazards
=====================

The tracker holds 256 entries in four partitions of 32 reads and 32 writes. The
entry index is shared with the scheduler queue and the data-buffer slot, so nothing
else is allocated after admission. A write entry lives until its data has been read
out to the PHY and no forward copy still needs it. A read entry lives until its line
has moved into the port's response buffer.

Hazards are resolved per line within the partition. The youngest write to a line
holds a tail bit, and a new write takes it and waits until the older write has
issued. A read that hits a tail write whose WR has not issued copies the write's
buffer slot and never goes to the DRAM. A new write records the older reads to its
line that will issue a RD and waits until they have. Commands that have issued are
ordered by the DRAM.

A request is admitted in its stage B cycle and allocated in the next one, from a
request register per partition. The same-line compare of the allocation cycle
reads registered entry fields, and a RD or WR issued in that same cycle counts as
issued. A write allocated in the cycle an older read of its line issues its RD
therefore records no wait on it, and a write-after-read bit is cleared only by the
RD of its read. A read is never freed before its RD, so no bit can outlive its
read. One request per partition passes stage B a cycle, so the request in the
register is never on the line of the request in stage B.

Stage B reads the extent entry of each request into a register, and the recheck
uses it in the allocation cycle. Table writes made in the cycle of the read (an
entry written by a command, a finished clear, a map started or a region
completed) are forwarded into the read, so the recheck sees the table as it
stands at the end of stage B. A host request whose read falls in the cycle of
its extent's drain epoch flip is rejected as stale, like the requests already in
the pool.

The zero-fill decision is also made in stage B and registered, against the clear
slots as they stand after that cycle. A clear slot changes in four ways, and
each is visible in stage B:

- A map start makes its slot active on the extent that the same cycle writes as
  Clearing, so the slot's extent is taken from that entry write.
- A finish sets the last bit of the map, and its extent is never zero filled
  from that cycle on.
- A stop or a reserve writes the slot's extent out of Clearing, so the recheck
  drops the host request or the scrub write-back, and serves a scrub read by
  zero fill in any case.

The recheck therefore reads no clear slot, and a simulation assertion compares
the registered decision with the clear slots of the allocation cycle for every
request whose extent is Active or Clearing.

The free counts seen by stage A are taken in stage B, a cycle ahead of the
allocation. A request that the recheck drops (ACCESS, a stale header, or a
dropped scrub write-back) takes no entry. Its read entry is given back in the
allocation cycle. A dropped write still writes its data into the free slot
picked in stage B, and that slot stays free. Freed and dropped write entries are
given back to the write count one cycle later, from registered terms (the number
of writes free of data and pins, the one of them pinned in that cycle, and the
drop), so the adder of the write count sees no recheck result. The write count
can therefore be lower than the free entries for a cycle but never higher, and
the slot pick reads the entries themselves, so a write entry is never allocated
twice. Write completions, rejects, the retire of a rejected read and the access
error report leave in the allocation cycle.

A line leaves the tracker in the cycle the data path offers it. The data path
sends the entry index of its next line a cycle ahead, from registers, and the
tracker looks the read entry up when the data path output is free for that line
(empty, or its line taken in that cycle). The looked-up fields (route, host, tag,
class, device address, scrub bit and lane generation) are registered and held
until the next lookup. In the line's cycle the tracker compares the generation
with a register of the lane's, which follows a port's flip by one cycle. A port
takes no line from the cycle of its flip until its flush ends, so an old line is
offered but not taken in the cycle of the flip, and dropped in the next. An
assertion checks that no lane takes a line in the cycle its generation flips. The tracker then arbitrates the lanes and
selects the line. A line that needs correction comes two cycles after its index
instead of one, and the data path offers no index in between, so the fields stay
held for it.

Every entry records the drain epoch of its admission and the generation of its
lane. Both are sampled in stage B and travel with the request register, which
counts toward its epoch and lane like an entry. A request in stage B also counts
toward the current epoch in that cycle, whether it is accepted or not. A release
flips the epoch and waits until no entry of the old epoch is left. A port reset
flips the lane's generation, and the port stays closed until no entry of the old
generation is left.

5 Scheduling and Timing
=======================

Each scheduler holds views of the 32 read and 32 write entries of its partition.
The bank and timing tracker computes, one cycle ahead, which command each bank can
take and the earliest DRAM-clock slot for it. Selection runs over two cycles and
picks at most one column command and one row command a cycle. The bank and timing
tracker registers the commands before it updates its counters, and drives the ready
vector from registered state only, so the vector lags the picks by four cycles.

The scheduler covers those four cycles with its own picks. The picks of two to four
cycles back are folded, one cycle ahead of the final stage, into a table indexed by
bank, bank group, bank index and rank. The final stage reads one table entry per
candidate and compares it with the picks of the last cycle only. Banks that took an
ACT, a PRE or an auto-precharge in the last two cycles are held out of the first
stage.

Each entry reads its bank's bits from the ready vector (column ready, ACT ready,
PRE ready, the PRE permissions and the two claims below), and the slots are read for
the picked entries only. An entry does not compare its row with the open row. It keeps
an open-row hit bit, set from the allocate lookup and again when the ready vector
first shows an ACT to its bank.

Reads go first-ready first-come, with latency-class reads ahead of every other
request and reads past their age cap ahead of row hits. Rows close on an adaptive
timer or by auto-precharge when no queued entry hits the row.

Each subchannel bus has one direction at a time, held in a small mode unit
(``epm_sched_dir``). In read mode only RDs issue and in write mode only WRs, while
ACTs and PREs of both kinds go in either mode, so a turnaround is paid once per
batch and never between single commands. The unit reads five summaries folded
from the queue entries a cycle earlier: the count of writes not held by a hazard,
whether one of them is aged, and whether any read, a latency-class read or an aged
read is queued. The Release drain input and the watermarks are registered first.
The mode changes on the rules of the specification, and a batch (four column
commands or 16 cycles) bounds the time that a waiting latency-class or aged
request of the other direction can be kept. Writes held by a hazard are left out
of the count, so writes that wait for reads of their lines never hold the bus.

The mode takes the place of several separate holds of the earlier design (a write
hold around latency-class ACTs, a hold ahead of a latency-class read waiting out a
REFsb, and a read hold behind an aged write hit). Each of them covered one case of
the same fault, a steady stream of one direction renewing tWTR or tRTW ahead of a
waiting request of the other, and they did not cover an aged read beside
non-aged writes to other bank groups.

The page timer offers the PRE of one expired bank a cycle, picked by bank number.
The expiry in the ready vector trails a command to the bank by four cycles, so the
pick leaves out every bank that took a command in the last three cycles and every
bank of a candidate in the final stage. A bank that has just been closed or used is
therefore never offered, where its PRE would fail against the history and take
the cycle of another bank's timer PRE.

A miss that must not wait behind row hits claims its bank. Claims are folded from
the queue entries into two bank vectors a cycle after the entries change, and are
read by the readiness stage with the other bank bits. The table below gives the
two claim ranks and the column hits that stop on a claimed bank. A hit of the
claim's own rank still goes, so two claims on one bank never hold each other off.

.. table:: Bank claims

   ==========  ===============================================  =======================================
   Claim       Raised by a miss that is                         Column hits held back
   ==========  ===============================================  =======================================
   Latency     a latency-class read                             every hit but a latency-class read
   Aged        a read past ``RD_AGE_CAP``, a write past         bandwidth-class reads not past their
               ``WR_AGE_CAP``, or any write not blocked by a    age cap, and writes not past theirs
               hazard in write mode                             in read mode
   ==========  ===============================================  =======================================

A miss may precharge a row kept by queued hits only when it outranks all of them,
so an aged miss, or a write miss in write mode, never closes a row that a
latency-class read has just opened.

A first-stage pick is masked out of the next pick of its kind, so that it is not
offered twice. A latency-class pick is exempt and is offered again at once when it
missed its slot, as at the end of tRFCsb, where the ACTs of a whole bank index
compete. A pick of an aged entry is exempt too. Masked, it would be offered only
every other cycle. A RD stream at tCCD_S takes the slots that an ACT needs in
exactly those cycles, and a RD stream at tCCD_L to one bank group takes the
cycles in which an aged RD of that group would fit, so an aged row hit could wait
for as long as the stream lasts. A second ACT or PRE of a pick that did issue
fails against the history, and a column pick that did issue is offered in the
next cycle, in which no column command may issue.

The refresh engine earns credit per rank and issues same-bank refreshes one bank
index at a time, choosing an index where no latency-class read waits. While a
refresh is requested, its banks take no bandwidth-class ACT and no write. A
same-bank refresh also holds back bandwidth-class reads to its eight banks, so a
row-hit stream cannot keep an index open until the refresh turns urgent. A
latency-class read that arrives just after a REFsb to its index waits out tRFCsb.
Another REFsb of the rank in that time would add tREFSBRD before its ACT, so until
tRFCsb plus tRCD have passed since a REFsb, a refresh that is not urgent neither
starts nor stays requested while a latency-class read waits on that REFsb's index.
This postpones the refresh within its programmed count. Once urgent, a refresh
holds back every ACT and column command to its banks. The firmware queue of each
subchannel runs mode-register writes, MPC commands, precharges, refreshes and waits
in order while host traffic on that subchannel is paused.

The final stage reads the refresh and firmware requests only through its own
registers, so no request input reaches a command or a done output in the same
cycle. A firmware command stays offered until it is done. A refresh request that is
not urgent can be withdrawn in any cycle, so the refresh engine also drives a keep
flag, set when the request will still stand in the next cycle. A refresh step issues
only when the registered flag is set, and a picked step whose flag is clear leaves
the row port idle in that cycle.

The ACT window of tFAW is not taken from the pick history. The final stage keeps,
per rank, the remaining tFAW clocks of the last four ACTs it issued, loaded in the
cycle after each ACT with tFAW plus its slot and reduced by four clocks a cycle.
An ACT candidate may take only a slot at or past the remaining clocks of the
fourth ACT back, which is exact however far back that ACT lies. The bank and timing
tracker keeps the same window from the commands it has registered and applies it
to ``act_ok``, so its term lags the picks like the rest of the ready vector. It
only removes first-stage candidates early, and a candidate that passes it but not
the final stage's window waits. The four-cycle pick history therefore carries
tRRD_S and tRRD_L for ACTs, and never tFAW.

6 Data Path
===========

Write data is encoded with a (40,32) SEC-DED code per beat on its way to the PHY.
The PHY interface registers each command of the scheduler before it packs the
slots, so a command given by the scheduler in core cycle ``n`` is driven on
``o_phy_cmd`` in cycle ``n + 2``. Its write-data fetch and read-data capture are
timed from the registered command. Read data is checked eight beats a cycle. A clean line is forwarded in the same
stage. A line with a syndrome goes through one correction stage, and the stream
stays on the delayed path until the next idle cycle, so lines never collide. An
uncorrectable beat poisons the whole line.

The output register is shared by DRAM lines, forward copies and zero fills. The
PHY interface names every read burst (its entry index) one cycle before it presents
the burst. The name is taken from the beat count and the queue of burst names,
because the beats of a burst never pause once its head has arrived. The data path
registers the name and picks the output source from registers only, before the
syndrome is known. The entry index of the next line is therefore offered to the
tracker from registers in the cycle the line is picked (a DRAM line in the cycle
its burst arrives). A DRAM line picked with a non-zero syndrome
leaves the output empty for one cycle and is loaded from the correction stage in
the next one, with no index offered in that cycle. Bursts of one subchannel are
at least two cycles apart, so that cycle never meets another burst. A faulty line
that is not picked at once goes through the read buffer queue.

The error of a faulty line (its kind, DRAM address and the syndrome of the lowest
faulty beat) travels with the line through the read buffer queue, and the data path
reports it in the cycle after the tracker takes the line. The report is therefore
tied to the tracker entry that read the line and carries that entry's index. The
zero-syndrome path is unchanged by this and still forwards a clean line in the
stage of its last beat.

7 Patrol Scrub and Error Log
============================

The patrol walker holds a device line address and has one line open at a time.
Once the previous line has finished, the walker presents the next line's extent
and region to the extent manager, which answers one cycle later from its
registered table and clear maps. A line of a Free or Draining extent moves the
walker to the next extent, and an uncleared region of a Clearing extent moves it
to the next region, so each lookup costs two cycles and a full pass over an empty
pool takes about 1,000 cycles. An owned line is held, and looked up again every
cycle, until the scrub interval ends. A counter of the cycles since the last scrub
read was handed to admission saturates at its top, starts there after reset and
is compared with the live ``INTERVAL`` one cycle ahead, so the read is presented
in the cycle the interval ends and the look-up time never shortens or lengthens
the gap. A read that returns with only correctable beats is followed by a
write-back of the corrected data.

Admission stage B rechecks every scrub request against the live table. A scrub
read whose line is no longer owned is served by zero fill, and a scrub write-back
is dropped if its line is no longer owned or if a write to the line was admitted
after the scrub read. Scrub entries carry the drain epoch, so a release also
waits for them.

The drop is decided in stage B and does not use the allocation compare. The
tracker keeps the line of the last scrub read admitted and a hit bit, set at the
end of the stage B cycle of any host or clear write to that line. A write-back
in stage B one cycle after such a write, while the write is still in the request
register, already sees the bit. A write-back to a line other than the one kept
is dropped as well.

A scrub detection is recognised by where its line went. The tracker hands a
scrub line to the walker in the cycle it takes the line from the data path, and
the data path reports the line's error one cycle later, so the walker marks the
report of a subchannel as a scrub detection when that subchannel's line went to
the walker in the cycle before. A host read of the same line is a different
entry, leaves the data path in another cycle and is never marked.

Reports are registered as one bit per source and counter, counted with a
population count in the next cycle and added to the saturating counters in the
same cycle. The first-error capture picks the lowest-numbered report of the cycle
directly from the inputs.

8 Storage
=========

The large storage elements are listed below. Each sits behind ``epm_ram_1r1w``,
except the crossing stores, which sit behind the dual-clock ``epm_ram_dual_clock``
and are read through a register loaded on every read clock.

.. table:: Storage

   ==================  ===================  ==============================
   Storage             Shape                Count
   ==================  ===================  ==============================
   Write buffer        32 x 512             4
   Read buffer         32 x 512             4
   Response buffer     128 x 512            one per direct port
                       256 x 512            switched port, two banks
   Ingress pool data   32 x 512             one per direct port
                       64 x 512             switched port, one per lane
   Histograms          8 x 64 or 128 x 64   two per lane, two bins a line
   Request crossing    8 x request message  one per lane
   Response crossing   8 x response         one per lane
   ==================  ===================  ==============================

Both histogram copies of a lane take every write. The updates read one and APB
reads the other, so that a lane sending a sample every cycle never loses one to a
register read.

9 Latency Budget
================

The idle closed-bank read is budgeted below in core cycles, stage by stage, with a
host cycle counted as 1.2 core cycles. Each clock crossing is counted at its worst
phase, which is a wait of one whole cycle of the receiving clock before the first
synchronizer flop samples. The time from the activate to the first beat of read
data belongs to the DRAM and is not counted. The limit is the specification's 22
cycles.

.. table:: Idle read budget at the worst clock phase

   =====================================================  ======
   Stage                                                  Cycles
   =====================================================  ======
   Host register, crossing write, synchronizer            5.2
   Decoder stage 1, range match                           1
   Decoder stage 2, table read and message checks         1
   QoS arrival with the empty bypass                      1
   Tracker allocation                                     1
   Two-cycle selection                                    2
   PHY interface command register                         1
   PHY interface output register                          1
   Second half of the burst and alignment                 2
   ECC check with zero syndrome                           1
   Response FIFO write                                    1
   Synchronizer and host output register                  4.8
   Total                                                  22
   =====================================================  ======

The decoder reads the extent table in stage 2 from the index registered in
stage 1, so the decoder keeps its two cycles, and a request that takes the empty
bypass has its extent checked by the stage B recheck alone. The budget is met exactly at the worst
phase, so any further register on this path must be paid for by another stage.

The admission row holds for a read that finds no host request in the unit, where
the clear queue and the pool-read stage hold at most zero writes of the background
clear on idle capacity. Such zero writes are held one cycle behind the bypassed read
at stage B (section 3). The table below gives
the QoS stages of each path a read can take, from the cycle in which the decoder
delivers it to the cycle of its stage B.

.. table:: QoS stages of a read

   ======================================================  ======
   Path                                                    Cycles
   ======================================================  ======
   Empty bypass                                            1
   Stage A, grant and pool read                            3
   Stage A beside a read that takes the empty bypass       4
   ======================================================  ======

A read that finds a host request, a raised clear or a demand walk in the unit takes
stage A, and on that path the table sums to 24 cycles at the worst phase. With the
bypass taken beside the background clear, the samples of ``direct_latency``
measured 12.51 to 13.41 cycles from the request to the activate, against 13.2 in the
table, and 6.01 from the first beat to the response in the worst sample, against
8.8. The measured figures of ``direct_latency`` and ``switched_latency`` are given
in the README.
