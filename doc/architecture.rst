Lehira-DMC architecture
=======================

The block is one clock and reset domain. Four AXI ports (``lh_axi``) split
bursts into 64-byte line requests, map them (``lh_map``) and queue them per
subchannel. Each subchannel back end (``lh_subch``) inserts line requests into
its scheduler (``lh_sched``), which issues DRAM commands under the bank timers
(``lh_bank``) and the refresh engine (``lh_ref``). Write data is encoded by
``lh_ecc`` and leaves through ``lh_phy``. Read bursts come back through
``lh_phy``, are decoded by ``lh_ecc`` and are written into the reorder buffer
of the port that asked for them. ``lh_csr`` holds the registers.

::

   s_axi0..3 -> lh_axi x4 --line--> lh_map x4 --decoded--> VOQ (per subchannel)
                  ^  ROB/WDB                                  |
                  |                                            v
                  |          lh_subch[s]:  insert -> lh_sched <-> lh_bank
                  |                                   |   ^         lh_ref
                  |                          cmd0/cmd1|   |merge
                  |                                   v   |
                  +---- ret <--- lh_ecc decode <--- lh_phy ---> m_phyS_*
                                 lh_ecc encode  ---^
   s_apb -> lh_csr (shadow, apply, lock, counters, irq)

Units
-----

==============  =====  ======================================================
unit            count  contents
==============  =====  ======================================================
lh_top          1      instances and the enable and quiescence glue
lh_axi          4      AXI slave, burst splitter, ROB, WDB, VOQs, B and R
lh_map          4      two-stage address decode
lh_csr          1      APB registers, shadows, apply, lock, counters, irq
lh_subch        2      one subchannel back end
lh_sched        2      insertion, queues, ordering, pickers, issue register
lh_bank         2      bank, bank-group and rank timers, readiness vectors
lh_ref          2      refresh credits, requests and urgency
lh_phy          2      command output, write data delay, read tag pipe
lh_ecc          2      RS(10,8) encoder, erasure decoder, read address pipe
lh_scrub        2      patrol scrub, one line outstanding
lh_rh           2      Rowhammer tracker, one word per sub-bank
lh_mit          2      mitigation queues and their row commands
lh_csr_rh       1      tracker registers, fail-closed, telemetry, metering
lh_csr_ras      1      marks, automatic marking, error log, scrub registers
lh_pm           2      power states, power commands, clock-gate enables
lh_csr_pm       1      power registers and counters
lh_ram_1r1w     many   RAM wrapper (behavioural, or ASAP7 register files)
lh_clock_gate   many   latch-based clock gate with test enable
lh_sync         1      two-flop synchronizer
==============  =====  ======================================================

Records
-------

The records below are packed vectors whose field offsets are defined in
``rtl/lh_defs.vh``.

Decoded address (31 bits): col 6:0, row 22:7, sub-bank 24:23, bank 26:25,
bank group 29:27, rank 30. The subchannel travels beside it, because it only
selects the queue.

Read line request (38 bits): class 1:0, ROB slot 6:2, decoded address 37:7.
The port is added by the insertion stage.

Write line request (39 bits): class 1:0, partial 2, write tag 7:3, decoded
address 38:8. The write tag is the port's write transaction index and comes
back with the completion of a partial write.

Read tag (10 bits): slot 5:0, port 7:6, kind 9:8. The kind is demand (0),
merge (1) or scrub (2). For a demand read the slot is the ROB slot in the
port's bank of that subchannel, and for a merge read it is the write queue
index. Both use the low five bits of the slot field, and the sixth is zero.
A scrub read has slot and port zero.

ECC event record (39 bits): type 1:0, source 3:2, device 7:4, decoded address
38:8. Type and source are coded as in the error log of the interface
specification (type 0 is never sent). The sub-bank field of the address is zero.

Port and subchannel interface
-----------------------------

Each ``lh_axi`` has, per subchannel s, the ports below. Vectors are packed with
subchannel s in the s-th slice.

====================  =====  ==================================================
signal                dir    meaning
====================  =====  ==================================================
rd_voq_valid[s]       out    read VOQ head valid
rd_voq_req[s]         out    read line request record
rd_voq_ready[s]       in     insertion takes the head this cycle
wr_voq_valid[s]       out    write VOQ head valid and WDB grant held
wr_voq_req[s]         out    write line request record
wr_voq_ready[s]       in     insertion takes the head this cycle
wr_data_valid[s]      out    WDB line of the write taken last cycle
wr_data[s]            out    512 data bits
wr_strb[s]            out    64 byte strobes
ret_valid[s]          in     a read line returns
ret_port[s]           in     its port (a port ignores other ports' returns)
ret_slot[s]           in     its ROB slot
ret_data[s]           in     512 data bits, corrected
ret_err[s]            in     uncorrectable
wdone_valid[s]        in     a partial write has completed
wdone_port[s]         in     its port
wdone_tag[s]          in     its write tag
wdone_err[s]          in     its merge read was uncorrectable (write dropped)
====================  =====  ==================================================

A port's WDB has one read port, so a port offers a write VOQ head to one
subchannel per cycle. When both of its write VOQs have a head, the offer
alternates between them each cycle. When only one has a head, it is offered
every cycle. The WDB line and strobes of the write taken in cycle n are on
``wr_data`` in cycle n+1. The slot is released in cycle n, because the read has
already been issued. The splitter can describe a new line in it in cycle n+1,
and a W beat writes it in cycle n+2 at the earliest.

A read line request is placed in a VOQ only with a ROB slot of that
subchannel's bank. A full-line write counts as complete for B when the
insertion takes it. A partial write counts as complete when its ``wdone``
arrives.

Other ``lh_axi`` inputs: ``port_enable`` (accept AR and AW), ``cfg_qos_map``,
``throttle`` and ``cfg_throttle_interval``. Outputs: ``idle`` (no transaction
outstanding) and the map requests of the read and write lanes (``map_valid``,
``map_line``), whose decoded results (``map_rsp_valid``, ``map_rsp_sub``,
``map_rsp_addr``, ``map_rsp_decerr``) come back from the lane's ``lh_map``
exactly two cycles later. The
port keeps credits so that every map response has a place when it returns. A
write line has room in its write VOQ, and a read line has room in the port's
read wait queue.

Back end interfaces
-------------------

``lh_sched`` takes the four ports' VOQ heads and data, and issues one command
word per slot per cycle. The issue register drives ``m_phyS_cmd0`` and
``m_phyS_cmd1`` directly, and ``lh_phy`` watches the same words. With every RD or RDA, ``lh_sched`` gives ``lh_phy`` the read
tag. For a WR or WRA issued in cycle n, ``lh_sched`` presents the merged
512-bit line in cycle n+2, ``lh_ecc`` encodes it by cycle n+3, and ``lh_phy``
holds it until cycle n+WL, which is why WL must be at least 4.

``lh_phy`` presents each read burst with its tag and a PHY error flag to
``lh_ecc``, which decodes it in two stages. A demand return goes to the ports
on ``ret_*``. A merge return goes to the scheduler's merge buffer with its
write queue index and uncorrectable flag. A scrub return goes to ``lh_scrub``
with its outcome.

``lh_ref`` gives the scheduler, per rank, a due request, an urgent flag (the
postponement bound is reached), whether the next refresh is REFSB and its bank
index, and whether a pull-in is allowed. The scheduler tells ``lh_ref`` when it
issues a refresh.

Port (lh_axi)
-------------

Each port holds a read transaction table of 64 entries, a ROB of 64 lines in
two banks of 32 (one bank per subchannel), a write transaction table of 32
entries and a WDB of 32 lines with strobes. The AR and AW channels each take one
burst per cycle into the tables. A splitter turns the oldest unsplit burst of
each direction into one line request per cycle, which goes through
``lh_map``. A read line leaves the map into a wait queue of four entries and
takes a slot of its own subchannel's ROB bank when that bank has a free slot and
the subchannel's read VOQ has room. Only the head of the wait queue can take a
slot, or the map response itself when the queue is empty, so ROB slots are
taken in AR order within each bank, and a line is never issued without a place
for its data. A full bank holds back only the lines queued behind one of its
own lines, and reads to the other subchannel go on while the head of the queue
is not for the full bank. The map credit of the read lane is the free space in
the wait queue. R reads the ROB. It starts a burst
only when every line of the burst holds a ROB slot, except the port's oldest
undelivered burst, whose missing lines are next in slot order. This avoids the
deadlock in which a younger burst holds the last slots of a bank while an older
burst of the same ID waits for them.

A read burst takes its table entry from a free list at AR, and the entry goes
back to the list in the cycle after R reads the last beat of the burst from
the ROB. Entries are freed in the order their bursts complete, so a burst held
long in one bank keeps only its own entry and those of its same-ID successors,
and the port accepts a new AR for every other burst that completes. The free
list and an order queue, which holds the entry indices in AR order for the
splitter, are 64 words of 6 bits in flops, each with a read and a write
pointer. Because bursts are split in AR order, a burst whose first line has
returned but whose last line holds no slot yet is the oldest undelivered
burst when no other burst in the table holds all its slots. R uses that OR
over the table in place of an age order of the entries.

R takes a waiting burst from a candidate register, which is loaded with the
first eligible entry at or above a rotating base, wrapping at 63, and is kept
until R takes it. The base moves to the entry after each candidate that R
takes, so an eligible burst waits for at most 63 other candidates. A burst is
eligible when its first line has returned, its same-ID predecessor has
completed and it holds all its slots or is the oldest undelivered burst.
Same-ID order holds because a burst is never eligible before its predecessor
completes.

The write splitter takes the oldest write burst that is not yet split and
describes one line per cycle. Each line gets the lowest free WDB slot, and its
descriptor (line address, transaction, class and slot) is placed in a slot
queue of 32 entries, one per WDB line. The line count and wrap mask of a burst
are computed at AW, as for reads. W fills the line at the fill pointer of the
queue, so WREADY is high only while a described line waits for data, and W
never holds data for a burst whose AW has not been accepted. When a beat closes
its line, the line's partial flag is written beside its descriptor and the fill
pointer moves on. The map takes filled lines from the head of the queue. The
queue is as deep as the WDB, so every WDB line can hold data while insertion is
held back, and the map credit, which covers only the write VOQs, never holds W
off. The WDB is read when the line is inserted. B responses are queued in AW
order and leave when every line of the burst is complete.

The record of a read burst (ID, address, length, size, burst type, class, line
count and wrap mask, 76 bits) is written at AR into three copies of
``lh_ram_1r1w`` of 64 words, one for each index that is read in a cycle:

==============  ==========================================  =====================
copy            read address                                used by
==============  ==========================================  =====================
walk table      the splitter's next burst                   splitter load
pick table      the candidate index about to be registered  candidate for R
next table      the same-ID successor of the burst that R   successor start
                holds in the next cycle
==============  ==========================================  =====================

Each copy is read one cycle ahead of its use, so the candidate's record is the
read data of the pick table, which is not read again while the candidate is
kept. R holds a burst it takes as its youngest from the next cycle, so the next
table is read at the successor of the burst being taken, or of the burst held
when none is taken. A successor link made by an AR in the same cycle is
included. A copy returns the old word when it is read in the cycle of its
write, and that word is then taken from a register of the accepted record. The
ID, which every AR searches, the successor links and the first ROB slot of each
burst, which is written when the slot is allocated, stay in flops.

Each write burst counts its lines that are pushed and not yet complete. The
pushed line and the completions of a cycle are summed into one delta of -4 to
+1 per burst, so the count has a single adder.

The R output FIFO has three entries. A beat takes its place at its ROB read,
and one beat per cycle with ``rready`` high needs three places: the beat
leaving, the beat pushed and the beat being read. ``rready`` does not enter
the count because it would lengthen the path from R into the burst pick.

Bank timers (lh_bank)
---------------------

Every constraint is a down-counter that the issue register loads with the
register value as it is. The scheduler picks one cycle ahead of the issue
register and the issue-register masks cover the cycle of the load, so a
counter is ready at a count of 2 or less and a constraint of N cycles is met
after N - 2 counts. The sums of the activate timer (tRAS + tRP, tRTP + tRP,
tWR + tRP) and the load of each command are formed once and shared by the
banks.

A timer with one load value (tRCD, tFAW and the rank and bank-group timers)
takes every load. The activate and precharge timers of a bank and the refresh
timer of a rank have several load values and keep the longer of the running
count and the new load. Note that after an apply that shortens a value, a
timer with one load value takes the shorter count at its next load, so a
command after the apply is timed from its predecessor by the new value only.
Timers are 8 bits wide, and 10 bits where a refresh time or a sum is loaded.

``timers_running`` is registered from the OR of every bank, bank-group and rank
timer whose count is not zero, so it is high in the cycle after such a count
and low one cycle after the last count reaches zero. The clock gate of the
scheduler group uses it (see `Clock-gate groups`_).

Scheduler (lh_sched)
--------------------

Insertion
~~~~~~~~~

The insertion stage takes at most one read and one write per cycle from the
four ports' VOQ heads. It chooses round robin within the highest waiting class.
A VOQ head that has waited ``INS_AGE_CAP`` cycles wins whatever its class. A
port with ``PORT_CAP`` entries of a queue gets no more until one leaves. The
write insertion of a cycle is ordered before its read insertion.

Each arbiter orders every pair of ports from the aged bits, the classes and the
round-robin pointer, none of which depends on whether a port is blocked. The
blocked bits, which carry the bank-limit lookup and the queue-full flags, then
pass through a single AND-OR to the grant. The grant is one-hot, so the chosen
request and port are formed by AND-OR instead of a priority mux.

A waiting scrub request holds the port insertions of its kind back, so that
``scrub_rd_ready`` and ``scrub_wr_ready`` depend only on the registered queue
occupancy (and for the write-back on its drop compares), not on the arbiters.
The scrub has at most one line outstanding, so this costs the ports one
insertion cycle per scrub read and per write-back.

A read is also held back while its port has four entries of its bank in the
read queue. ``lh_sched_ins`` keeps a 3-bit count per port and bank (256 counts
in the full build, 32 in the reduced), raised by the port's read insertion and
lowered by its read CAS pick, so the check is a lookup of one bank and needs no
compare across the queue. Scrub reads are not counted.

A VOQ head held back this way moves to one of four hold slots of its port, in
the cycle in which it is found at the limit, and the port's next VOQ entry
becomes its head. The slots are flops kept in age order, every slot is older
than the head, and the port offers the first open slot, or else its head, to
the arbiter. Reads of one bank share one count, so they still enter in VOQ
order. A move into a slot and an insertion can pop several VOQs in one cycle,
but there is still at most one read insertion per cycle. The slots cost 4 x 38
bits and a 3-bit fill count per port, 620 flops per subchannel (1,240 in the
full build), and 16 more count lookups per subchannel. The lookups of the slots
start from local flops and run in parallel with the VOQ head's lookup, so the
path from the head to the grant gains only the choice between the first open
slot and the head (a 2:1 select on the class and the request). A port whose four
slots are taken holds its VOQ head at the limit as before. The subchannel's
queue group stays clocked while a slot is taken, because the slots count
against ``idle``.

The write map credit of a port is the smaller room of its two write VOQs, so
a port whose write VOQ to one subchannel is full stops sending write lines to
the other one too. Read lines have the same head-of-line effect one stage
later, when the head of the read wait queue waits for room in its own
subchannel. It is not removed, because the subchannel of a line is known only
after the map and lines take ROB slots in AR order, and with the hold slots a
port reaches it only with four queue entries, four held requests and four VOQ
entries in one bank. The throttle holds only its own port and has no bank
condition.
Four entries keep a bank busy with row misses and cover the turnaround from a
CAS to the next insertion for row hits. A port's miss to one bank then waits
for at most three older misses of its own, about 48 cycles at ``T_RC`` of 16
cycles (more while mitigation ACTs share the bank), which is well under the
reset ``AGE_CAP`` of 256. Another port's read to the bank waits behind at most
four of them instead of a queue share of aged entries.

The read ACT picker has a fourth prefer level, below the class, that is set for
an entry whose port holds fewer than four entries of its bank, so the other
port's read waits only for the row cycle in progress. Each entry keeps the
inverse as a flop (``capped_reg`` in ``lh_sched_rq``). ``lh_sched_ins``
registers a fill event when an insertion brings a port's count at a bank to four
and a free event when a CAS pick lowers it from four, and in the next cycle
every valid port entry of that port and bank is set or cleared. The update is a
9-bit compare per entry and event, and the prefer bit stays a register at the
picker. An insertion happens only below four, so a fill and a free event of one
cycle are always of different banks or ports, and a new entry starts clear
because its own fill event, if any, arrives in the next cycle.

Ordering rules
~~~~~~~~~~~~~~

1. A write is visible to every request inserted after it in the subchannel.
2. A read that matches an older queued write to its line waits until that
   write leaves the queue, by its CAS or by being dropped. The read records the
   index of the youngest matching write. That write becomes urgent, and so does
   every older write to the same line that it waits behind, because otherwise
   the urgent write could wait for the age cap. A dropped write releases its
   dependents and its urgency as its CAS would.
3. Writes to one line issue in insertion order.
4. A partial write issues its merge read once no older write to the line
   remains. The corrected line is held in one of four merge buffer lines, and
   the WR merges the port's bytes over it. Younger requests to the line wait
   behind it under rules 2 and 3. Until its merge data has returned, the
   urgency of a partial write applies to its merge read and holds the
   scheduler in read mode for it. Only then can it force write mode. A
   partial write that has become the oldest write in the queue presses for
   its merge read in the same way without being urgent, because write mode
   cannot drain it and a stream of full-line writes would otherwise keep
   write mode until the age cap. A pressing merge read is preferred by the
   merge and activate picks, and its activate goes ahead of read activates.
5. A read and a write to one line that are both outstanding complete in either
   order.
6. Reads to one line issue in insertion order. An older read that holds back a
   younger one of a higher class takes its class.
7. A scrub write-back is dropped if a port write to its line issues between
   the scrub read and the scrub write.

Column pick and write mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

Column priority is: entries past the age cap, urgent writes, the higher class,
row hits to a bank group other than the last CAS's, row hits, oldest. Write
mode starts at the high watermark, when no queued read is free to issue (none is
queued, or every one waits on a write), for an urgent write, or while a write
past the age cap needs it (see below). It ends at the low watermark, when no
queued write has been ready for 16 cycles while a read is ready, or when a read
has passed the age cap. Write mode that started while no read was free to
issue ends as soon as one is, unless an aged or urgent write holds it or the
write queue has reached the high watermark since. In write mode a demand read may take the column slot
in a cycle in which no eligible write has its row open, because the writes then wait for row commands
and the bus would otherwise idle. Its readiness includes the write-to-read
turnaround, and the next write waits only ``T_RTW``.
When a read and a write are both past the age cap, the modes alternate in runs
of at most ``RANK_RUN`` CAS commands. The column picker stays on one rank while
it has ready CAS commands, and switches after ``RANK_RUN`` commands.

An aged write forces write mode only for the steps that need it, so that a port
writing one bank row after row does not hold every other bank of the
subchannel in write mode while its bank precharges. The write queue forms five
OR reductions of per-entry terms for ``lh_sched_col``:

=====================  =======================================================
signal                 true when
=====================  =======================================================
``defer_any``          an aged free write miss defers its ACT to a read miss
``aged_miss_force``    an aged free write miss has its bank open with a row
                       not claimed for reads, or its bank can take an ACT and
                       it does not defer, or it has yielded and its bank is
                       closed and not reserved
``aged_hit_any``       an aged free write hit is queued
``aged_cas_any``       an aged write is a write CAS candidate
``run_live``           a snapshot write is a hit whose bank is not blocked
=====================  =======================================================

A free write waits on no other write and has its data. A bank is blocked for
``run_live`` by its closing bit, mitigation work or a rank close or CAS block,
and reserved by a mitigation hold, mitigation work, a rank block or refresh at
its bound. An aged free miss sets its ``yield_reg`` bit when a read or
merge-read ACT of its bank is in ``cmd0``, or when its bank can take an ACT in
read mode and it does not defer. It defers while ``read_miss_reg`` of
``lh_sched`` (the registered per-bank OR of the queued read misses) shows a read
miss at the bank, until ``defer_wait_reg`` of ``lh_sched_col`` reaches 16. A
write ACT of the bank (``cmd0`` holding an ACT picked in write mode from the
write queue, ``cmd0_mit`` low) clears the bits of the bank. ``owed_reg`` is
the registered OR of the yielded aged free misses per bank. It masks the read
queue's ACT candidates and the merge-read ACT candidates of its banks, so an
aged write miss lets at most one read ACT of its bank pass per write ACT of
that bank.

The run itself is kept in ``lh_sched_col``. ``run_start`` fires when write mode
is chosen with ``aged_cas_any`` and no run is active, and loads the write
queue's ``snapshot_reg`` with the write CAS candidates of that cycle. The run
stays active while ``run_live`` holds and fewer than ``RANK_RUN`` writes have
been taken in it. ``run_hold`` keeps the snapshot while write mode continues
the run, and a taken write leaves it. ``forced_reg`` marks write mode that was
entered for an aged write or while no read was free to issue, and the
watermark hysteresis does not keep such a write mode. A turn at the high
watermark clears it. ``hit_wait_reg`` counts the cycles in which an aged write hit is
not a CAS candidate and forces write mode at 16, because a steady read stream
in read mode keeps ``T_RTW`` open and the hit would not otherwise become ready.

==================  ========  ================================================
register            width     content
==================  ========  ================================================
``yield_reg``       WQ depth  the aged miss has left its bank's ACT to reads
``snapshot_reg``    WQ depth  the write belongs to the current run
``owed_reg``        BANKS     the bank takes no read or merge-read ACT
``act_write_reg``   1         the last row pick was a write queue ACT in write
                              mode (copy of the row picker's)
``run_reg``         1         a forced write run is in progress
``run_count_reg``   8         writes taken in the run
``forced_reg``      1         write mode was entered for an aged write or
                              while no read was free to issue
``hit_wait_reg``    5         cycles an aged write hit has not been ready
``defer_wait_reg``  5         cycles an aged write miss has deferred its ACT
``read_miss_reg``   BANKS     a read miss is queued at the bank
==================  ========  ================================================

The run state costs 65 flops in ``lh_sched_wq`` and 20 in ``lh_sched_col``, and
``owed_reg`` and ``read_miss_reg`` take 128 in the full build and 16 in the
reduced build, 213 and 101 per subchannel in all. Every new term is an OR over
the queue of a per-entry bank lookup, the same shape as the ACT found bit, and
the snapshot load is the CAS candidate vector behind one multiplexer.

Every picker (read CAS, read ACT, write CAS, merge read, write ACT) chooses in
one cycle from the registered queue state to the issue register. The
priority levels above are prefer bits of each entry, and the winner is the
oldest of the candidates with the highest prefer vector, compared level by
level. The first level is the age cap, and between two entries past it age
alone decides, so an aged entry is never passed by a younger one, whatever
their class, rank or bank group. ``lh_sched_pick`` orders every pair of entries from their prefer bits
and the age matrix, which are registered or formed from registers, and an
entry wins when it is a candidate and no other candidate is ahead of it. The
candidate bits carry the bank readiness of ``lh_bank`` with the closing bits,
mitigation and rank masks, so the late inputs pass only one AND and one
OR across the queue before the winner's fields are selected.

Row pick
~~~~~~~~

Row priority is: refresh at its postponement bound, the precharge-all for a
refresh, precharges of the banks that a REFSB at its bound closes,
precharges of banks with mitigation work, mitigation activates, precharges
and activates for demand entries in column priority order, refresh pull-in
when idle. The power command
of ``lh_pm`` goes after the mitigation activates and ahead of demand precharges
(see `Power manager (lh_pm)`_). Readiness vectors are registered, so readiness is ANDed with masks
decoded from the issue register. A bank is closed in two steps: a registered
closing bit masks CAS readiness to the bank first, and the PRE issues no
earlier than the next cycle. A bank with mitigation work skips the closing bit
and is precharged as soon as ``pre_ok`` allows, because ``bank_busy`` already
masks its CAS readiness.

The banks that a REFSB at its bound closes are those of its index, one in
each bank group of the rank, so their precharge is picked by a small encoder
per rank over the bank groups (lowest group first, then lowest rank). Its
candidates are the closing bits ANDed with ``pre_ok``, ``ref_urgent``,
``ref_sb`` and the bank selected by ``ref_sb_bank``, all formed in the cycle
of the pick. Without this level, mitigation precharges and activates could
hold the row slot for as long as mitigation work lasts, and the REFSB would
have no bound.

The interval rule of a timing apply is split over two cycles to keep its
compares and adders off the path from the APB inputs to the active registers.
In every cycle the larger of the active and the shadow value of each timing
term (``T_RAS``, ``T_WR``, ``T_RTP``, ``T_RP``, ``T_RFC1``, ``T_RFCSB``) is
registered, together with the new intervals and refresh mode, the same-bank
mode in force, and the power timing that ``lh_csr_pm`` will hold in the next
cycle (``power_down_next``, ``power_xp_next`` and ``t_xs_next``). The shadow
values are taken with the write applied whose setup or access phase is in that
cycle. The check cycle forms the sums of the rule from these registers and
compares them with the intervals. APB holds the address and data from the
setup phase into the access phase, and writes are at least three cycles apart,
so the registers always match the values that the check takes.

``lh_csr`` instantiates ``lh_csr_ras``, which decodes the offsets 0x200 to
0x27F by itself, and ``lh_csr_pm`` beside ``lh_csr_rh``, which answer for the
offsets that ``lh_csr`` does not decode. Their hit, read-only and lockable
flags and their read data, each qualified by its own hit, are ORed into those
of ``lh_csr``, and both take the qualified write strobe, so the lock and
PSLVERR rules are applied once in ``lh_csr``. The power ports of ``lh_csr``
are ``pm_state``, ``pm_ev_pd_entry``, ``pm_ev_sr_entry`` and
``pm_gate_enable`` (the inputs of ``lh_csr_pm``) and the ``cfg_`` outputs of
``lh_csr_pm``. Its read data is ORed into the APB read data, and its mapped
and write-error flags into those of ``lh_csr``. Its four interrupt pulses set
``IRQ_STATUS`` bits 12 to 15.

lh_csr_ras
~~~~~~~~~~

=====================  =====  ============  =======================================
port                   dir    width         meaning
=====================  =====  ============  =======================================
clk, rst_n             in     1
apb_access             in     1             access cycle of an APB access
apb_write              in     1             PWRITE
apb_addr               in     12            word address
apb_wdata              in     32
apb_strb_all           in     1             every strobe set
lock                   in     1             ``LOCK``
read_data              out    32            zero outside its range
mapped                 out    1             the offset is one of its registers
write_error            out    1             a write to it is refused
ecc_event_valid        in     SUB
ecc_event              in     SUB x 39
scrub_pass_event       in     SUB
irq_set                out    4             ECC_EC, MARK_AUTO, LOG_OVERFLOW,
                                            SCRUB_PASS
mark_valid             out    SUB x RANKS
mark_device            out    SUB x RANKS   4 bits each
cfg_scrub_enable       out    1
cfg_scrub_interval     out    24
=====================  =====  ============  =======================================

lh_axi
~~~~~~

Parameter ``PORT`` (0 to 3) is the port's own index. Ports: ``clk``, ``rst_n``,
the AXI slave signals with the prefix ``s_axi_`` and the widths of the
interface specification, and:

=======================  =====  =============  =====================================
port                     dir    width          meaning
=======================  =====  =============  =====================================
port_enable              in     1              accept AR and AW
cfg_qos_map              in     32
throttle                 in     1              admit one line per interval
cfg_throttle_interval    in     16
map_valid                out    2              per lane, 0 read, 1 write
map_line                 out    2 x 34
map_rsp_valid            in     2              two cycles after map_valid
map_rsp_sub              in     2
map_rsp_addr             in     2 x 31
map_rsp_decerr           in     2
rd_voq_valid             out    SUB
rd_voq_req               out    SUB x 38
rd_voq_ready             in     SUB
wr_voq_valid             out    SUB
wr_voq_req               out    SUB x 39
wr_voq_ready             in     SUB
wr_data_valid            out    SUB
wr_data                  out    SUB x 512
wr_strb                  out    SUB x 64
ret_valid                in     SUB
ret_port                 in     SUB x 2
ret_slot                 in     SUB x 5
ret_data                 in     SUB x 512
ret_err                  in     SUB
wdone_valid              in     SUB
wdone_port               in     SUB x 2
wdone_tag                in     SUB x 5
wdone_err                in     SUB
idle                     out    1              nothing outstanding
=======================  =====  =============  =====================================

``rd_voq_ready`` and ``wr_voq_ready`` may depend combinationally on the valid
and record of the same cycle. Valid never depends on ready. A port ignores
``ret_*`` and ``wdone_*`` whose port field is not its own. A return arrives
only for a slot that holds an issued line, and at most once per issue.

lh_subch
~~~~~~~~

One subchannel back end. It has ``clk``, ``rst_n``, the active timing,
refresh, latency, scheduler, page and port-cap configuration (the ``cfg_*``
outputs of ``lh_csr`` by the same names), ``rate`` (the synchronized
``temp_rate``), and:

=======================  =====  ==========  ========================================
port                     dir    width       meaning
=======================  =====  ==========  ========================================
rd_voq_valid             in     4           one per port
rd_voq_req               in     4 x 38
rd_voq_ready             out    4
wr_voq_valid             in     4
wr_voq_req               in     4 x 39
wr_voq_ready             out    4
wr_data_valid            in     4           the cycle after a write is taken
wr_data                  in     4 x 512
wr_strb                  in     4 x 64
ret_valid                out    1           demand read return to the ports
ret_port                 out    2
ret_slot                 out    5
ret_data                 out    512
ret_err                  out    1
wdone_valid              out    1           partial write complete
wdone_port               out    2
wdone_tag                out    5
wdone_err                out    1
m_phy_cmd0, m_phy_cmd1   out    36          to the top-level PHY ports
m_phy_wdata_valid        out    1
m_phy_wdata              out    640
m_phy_rdata_valid        in     1
m_phy_rdata              in     640
m_phy_init_done          in     1
init_done                out    1           registered init done
idle                     out    1           both queues, the merge path, the scrub
                                            and every written burst up to the PHY
                                            are empty
ecc_ce_event             out    1
ecc_ue_event             out    1
phy_err_event            out    1
ecc_mark_valid           in     RANKS       marks of this subchannel
ecc_mark_device          in     RANKS x 4
ecc_event_valid          out    1           ECC event record
ecc_event                out    39
scrub_run                in     1           the scrub may request lines
cfg_scrub_enable         in     1
cfg_scrub_interval       in     24
cfg_map_two_ranks        in     1           active map
scrub_pass_event         out    1           a scrub pass completed
cg_test_en               in     1           opens the four clock gates
cfg_pd_en .. t_xs_dll    in     -           power configuration, as ``lh_pm``
rank_state               out    2 x RANKS   ``rank_state`` of ``lh_pm``
ev_pd_entry              out    1           a PDE is on ``m_phy_cmd0``
ev_sr_entry              out    1           an SRE is on ``m_phy_cmd0``
gate_enable              out    4           enables of the four groups
=======================  =====  ==========  ========================================

The command words on ``m_phy_cmd0`` and ``m_phy_cmd1`` come straight from the
issue register, so cycle n of the PHY timing rules is the cycle in which the
issue register holds the command. ``idle`` counts every WR and WRA from the
issue register until its burst leaves on ``m_phy_wdata``, and every RD and RDA
until ``lh_phy`` completes it, because the queues free an entry at its column
command and an apply must not change WL or RL under a command in flight.

lh_ref
~~~~~~

=====================  =====  ==========  ===========================================
port                   dir    width       meaning
=====================  =====  ==========  ===========================================
clk, rst_n             in     1
run                    in     1           init done (intervals count from it)
rate                   in     2           synchronized ``temp_rate``
cfg_t_refi, _refi2     in     16
cfg_ref_fgr, _sb_en    in     1
cfg_ref_postpone       in     4
cfg_ref_pullin         in     4
cfg_timing_epoch       in     1           toggles at every valid timing copy (checker)
ref_due                out    RANKS       a refresh is owed (D - R at least 1, or the rest of a kept set)
ref_urgent             out    RANKS       D - R has reached POSTPONE
ref_pull_ok            out    RANKS       a pull-in is allowed (R - D below PULLIN)
ref_sb                 out    RANKS       the next refresh command is REFSB
ref_sb_bank            out    RANKS x 2   its bank index
ref_issue              in     RANKS       the scheduler issued that rank's command
ref_stop               in     RANKS       the rank is in self-refresh
window_tick            out    RANKS       one pulse per full refresh sweep
=====================  =====  ==========  ===========================================

A REFSB issue advances the bank index, and the fourth of a set counts as one
refresh. Each rank has its own interval timer. While ``ref_stop`` of a rank is
high, its timer, balance, bank index and window count are held at zero, and
they start again in the cycle in which it falls, as they do at ``run``. The scheduler issues a refresh when ``ref_due`` is set and the banks
are ready, takes it ahead of demand when ``ref_urgent`` is set, and may issue
one when only ``ref_pull_ok`` is set and the rank has no queued work.

Each rank keeps the FGR and same-bank mode of the previous cycle, because the
command on the pins was chosen a cycle earlier and is counted under that mode.
A timing apply does not touch the bank index, so a set in progress goes on
across it. The rank's own mode is the configured one, except that a rank whose
index is not 0 after counting the command on the pins stays in fine-granularity
same-bank mode. After an apply that leaves same-bank refresh such a rank keeps
fine-granularity intervals, balance units and REFSB until the REFSB of index 3
is on the pins, and in that cycle the balance is counted and then converted.
Each interval takes its length at its start, from the ``T_REFI2`` then active,
so the interval in progress at that REFSB ends at its old length.

The count takes the command on the pins at once, but the mode shown to the
scheduler (``ref_sb`` and the units of the flags) comes from flops only,
because ``ref_urgent`` feeds the ACT picks. In the cycle in which a REFSB on
the pins opens or closes a set, the flags therefore still show the mode of the
cycle before. A REFSB of index 0 on the pins in the first cycle of an apply
that leaves same-bank refresh shows the new mode for that cycle, but no
refresh of the rank can be chosen then, because ``lh_bank`` masks the refresh
readiness of a rank while a row command to it other than an ACT or PRE is in
the issue register. While the rank keeps the old mode, ``ref_due`` is set
whenever ``ref_pull_ok`` is, so the rest of the set issues at once and wakes
the rank from power-down.

The apply is not held back until no set is in progress instead, because the
picker can still choose a REFSB of index 0 in cycle q or q + 1 of the apply
under the old values, which no term of quiescence can see.
``cfg_timing_epoch`` is not used by the logic and stays on the port for the
bound checker. A refused apply changes no active value and so leaves the
refresh state unchanged.

lh_phy
~~~~~~

=====================  =====  =====  ===============================================
port                   dir    width  meaning
=====================  =====  =====  ===============================================
clk, rst_n             in     1
cfg_lat_rl, _wl        in     6
cmd0, cmd1             in     36     issue register (also the top-level ports)
rd_tag                 in     10     tag of the RD or RDA in ``cmd1``
enc_valid, enc_burst   in     641    encoded write burst, cycle n+3 after its WR
m_phy_wdata_valid      out    1
m_phy_wdata            out    640
m_phy_rdata_valid      in     1
m_phy_rdata            in     640
m_phy_init_done        in     1
init_done              out    1
rd_valid               out    1      a read completes
rd_burst               out    640
rd_tag_out             out    10
rd_phy_err             out    1      completed by a PHY read error (data unused)
rd_phy_err_late        out    1      the read completed in the previous cycle
                                     failed too (early burst of the next read)
rd_block               out    1      the scheduler must not issue RD or RDA
phy_err_event          out    1
=====================  =====  =====  ===============================================

Every PHY input is registered at the block's boundary, and ``m_phy_wdata`` and
``m_phy_wdata_valid`` leave from flops. The read side works on the registered
``m_phy_rdata_valid``, ``m_phy_rdata``, read issue and read tag, so it runs
one cycle behind the pins, and a read still completes in cycle n + RL + 1
because the input register takes the place of the former output register.
An early burst of the next read is only seen as the missing burst of that read
in the cycle after the completion, so it is passed to ``lh_ecc`` as
``rd_phy_err_late`` and taken in the decoder's second stage. ``rd_block`` and
``phy_err_event`` rise one cycle later than a check at the pins would raise
them. A write burst takes the WL of the cycle in which the encoder delivers it.
It is written to the delay RAM slot that the time reaches in cycle n + WL - 2,
read there and registered into the output, and its bit in the pending pipe
drops out as it leaves. WL of 4 registers the encoder's burst and WL of 5 goes
through a hold register, because the RAM cannot return a slot in the cycle
after its write. The read tag pipe takes RL with the registered read issue, and
the error recovery counts down from the RL of the last read or error.

lh_ecc
~~~~~~

=====================  =====  =====  ===============================================
port                   dir    width  meaning
=====================  =====  =====  ===============================================
clk, rst_n             in     1
cfg_lat_rl             in     6
cmd1                   in     36     column slot of the issue register
bank_row               in     -      open row of every bank of every rank,
                                     16 bits each (``lh_bank``)
mark_valid             in     RANKS  marks of this subchannel
mark_device            in     -      4 bits per rank
wr_line_valid          in     1      merged write line, cycle n+2 after its WR
wr_line                in     512
enc_valid              out    1      one cycle later
enc_burst              out    640
rd_valid               in     1      from ``lh_phy``
rd_burst               in     640
rd_tag                 in     10
rd_phy_err             in     1
rd_phy_err_late        in     1      the read of the previous cycle failed too
ret_*                  out    -      demand returns (as ``lh_subch``), two cycles
merge_valid            out    1      merge read returns, two cycles
merge_slot             out    5      write queue index
merge_data             out    512    corrected line
merge_err              out    1      uncorrectable
scrub_valid            out    1      scrub read returns, two cycles
scrub_data             out    512    corrected line
scrub_outcome          out    2      event type, 0 clean, 3 for a PHY read error
ce_event, ue_event     out    1      one pulse per corrected (not erasure-corrected)
                                     or uncorrectable read
event_valid            out    1      ECC event record, with the return
event                  out    39
=====================  =====  =====  ===============================================

Rowhammer tracker (lh_rh)
-------------------------

Word layout
~~~~~~~~~~~

Each sub-bank owns one word of a 256-word (32 in the reduced build) 1R1W RAM,
addressed by {rank, bank group, bank, sub-bank}. The word is 688 bits.

==============  ======================================================
bits            field
==============  ======================================================
28i+13:28i      entry i tag (i = 0 to 23), the row's low 14 bits
28i+26:28i+14   entry i count (13 bits)
28i+27          entry i parity (even parity over tag and count)
684:672         S (13 bits)
686:685         mode (0 LIGHT, 1 HEAVY, 2 OVERLAP, 3 illegal)
687             header parity (even parity over S and mode)
==============  ======================================================

A word read with any parity error or the illegal mode is a parity error.
Beside the RAM, flops hold for every sub-bank a state (WORD, FRESH_LIGHT or
FRESH_HEAVY) and a two-bit age. WORD means the RAM word is current.
FRESH_LIGHT and FRESH_HEAVY mean the word is to be read as an empty table of
that mode with S = 0. Reset sets every state to FRESH_LIGHT and every age to
0, so the RAM needs no initialization. A window tick of a rank increments the
age of each of its sub-banks, saturating at 2.

Pipeline
~~~~~~~~

The tracker taps the issue register, so an ACT on ``m_phyS_cmd0`` in cycle n
is in stage A in cycle n. It takes one ACT per cycle and never stalls.

=====  =====  ==========================================================
stage  cycle  work
=====  =====  ==========================================================
A      n      RAM read of the sub-bank's word
B      n+1    RAM data, or a forwarded word, into the stage B register
C      n+2    state and age applied, parity check, table update, trigger
              and sample decision, LFSR advance
D      n+3    RAM write of the new word, trigger to ``lh_mit``
=====  =====  ==========================================================

A word updated in stage C is written in stage D, so an ACT can read a word
that is older than an update still in flight. Three forwarding paths cover
this and no others exist:

* D to C: the stage D word goes straight to stage C when both hold the same
  sub-bank (ACTs one cycle apart).
* D to B: the stage D word replaces the RAM data entering stage B when both
  hold the same sub-bank (two cycles apart, the read happened before the
  write).
* E to B: stage E, a copy of the word written in the previous cycle, replaces
  the RAM data entering stage B (three cycles apart, the read and the write
  were in the same cycle and the RAM returns the old word).

D to B has priority over E to B. A forwarded word was checked when it was
made, so only RAM data goes through the parity check.

The state and age flops of a sub-bank are read in stage C and written at the
end of the same cycle: the state becomes WORD and the age becomes 1 if a tick
of the rank arrives in that cycle and 0 otherwise. A clear event in that
cycle (a fresh HEAVY request) wins over the update and leaves FRESH_HEAVY.
The age and state that stage C reads therefore always describe the newest
word, whether it comes from the RAM or a forwarding path.

The spill vote of every sub-bank (a port and a 3-bit lead) sits in flops
beside its state and age flops, 1,280 flops in each copy of the full build
and 160 in the reduced build. Stage C reads the vote of its sub-bank, and a
demand ACT that misses a full table (``full_miss`` of ``lh_rh_update``)
applies its port to it. The vote is written back at the end of the cycle,
where ``clear_all`` wins and sets the lead to 0, as it wins over the state
and age. The port given with the trigger (``trig_port``) is chosen in stage C
from the updated vote: the vote's port for a sampled trigger that is not a
count trigger while the updated lead is above 0, and the ACT's own port
otherwise. No forwarding path is needed, because the next ACT to the
sub-bank reads the flops in a later cycle.

The LFSR advances in stage C, once per ACT, through a fixed 32-step XOR
matrix, which is the single-step update written out 32 times.

Update rules
~~~~~~~~~~~~

Stage C applies the rules of the interface specification in this order:

1. A parity error replaces the word by a fresh HEAVY table and the age is
   taken as 0, so no window rule applies and no window event is raised.
   Otherwise, with an age of 1 or more, the table is reset and the mode
   changes by age.
2. If S is above L, S is set to L and the mode becomes HEAVY.
3. The row hits, takes the lowest free entry, or decrements every count. On a
   full-table miss in LIGHT or OVERLAP mode S increments, and if S is then L
   or more, S is set to L and the mode becomes HEAVY. In HEAVY mode a
   full-table miss leaves S unchanged.
4. The estimate is compared with T, and a row that reaches it frees its entry.
5. The sample decision uses the mode after step 3.

A mode change to HEAVY in step 2 or 3 raises ``ev_to_heavy``.
``ev_heavy_window`` is raised when the mode before step 1 is HEAVY and the age
is 1 or more, and ``ev_to_light`` when that mode is HEAVY or OVERLAP and step 1
makes it LIGHT. Every event of an ACT pulses in cycle n+3, together with its
trigger, also when ``clear_all`` discards its update. A ``clear_all`` in the
cycle of a window tick leaves the age at 0.

In the cycle in which ``lfsr_load`` is high, an ACT in stage C finds the seed
as the LFSR state, and the LFSR then advances from it. The first cycle after
reset acts as a load, so ``lfsr_load`` must be high in the first cycle in which
``cfg_rh_seed`` shows a new seed.

``inject_parity`` inverts the header parity of the RAM copy of the first word
written after the cycle of the pulse. The forwarded copies are not corrupted,
so an ACT to that sub-bank issued one to three cycles after the ACT that made
the word finds no error, and its own write-back is correct.

Ports
~~~~~

========================  =====  ===========  ==================================
port                      dir    width        meaning
========================  =====  ===========  ==================================
clk, rst_n                in     1
cfg_row_bits              in     5            active ``MAP_CFG.ROW_BITS``
cfg_rh_t                  in     13           active T
cfg_rh_l                  in     13           active L
cfg_rh_prob               in     16           active PROB
cfg_rh_seed               in     32           seed of this subchannel
lfsr_load                 in     1            load the seed (accepted apply)
fail_closed               in     1            sample every demand ACT
clear_all                 in     1            every sub-bank fresh HEAVY
window_tick               in     RANKS        from ``lh_ref``
inject_parity             in     1            next written header parity wrong
act_valid                 in     1            ACT in the issue register
act_addr                  in     31           decoded address record (col 0)
act_mit                   in     1            the ACT is a mitigation ACT
act_port                  in     2            port of a demand ACT's request
trig_valid                out    1            cycle n+3 for the ACT of cycle n
trig_bank                 out    BANK_IDX_W   {rank, bank group, bank}
trig_row                  out    16           aggressor row
trig_widen                out    1            raised by a mitigation ACT
trig_sample               out    1            cause: 1 sample, 0 count
trig_port                 out    2            port to charge (see above)
ev_to_heavy               out    1            event pulses for the counters
ev_heavy_window           out    1
ev_to_light               out    1
ev_parity_err             out    1
idle                      out    1            no ACT in stages A to D
========================  =====  ===========  ==================================

The trigger latency is exactly three cycles, which ``lh_mit`` relies on for
its hold rule.

Mitigation (lh_mit)
-------------------

Each bank has a queue of four entries in flops, with the head in entry 0 and
later entries shifting down when it retires. An entry holds the aggressor row
and the port to charge. The head alone has a victim range: the next victim
row (the low end of its range), the high end and the skip flag. The range is
formed from the aggressor row when the entry becomes the head, that is, at a
push into an empty queue or at the retirement of the entry ahead of it, from
the trigger's row or from entry 1. It starts at the lowest victim, stepping
over the aggressor when it is row 0. One range calculation per bank (a
subtraction, an addition and their clips) replaces the stored ranges of the
three entries behind the head. Each mitigation ACT of the head moves its low
end to the next row, stepping over the aggressor while the skip flag is set.
A widening trigger lowers the low end and raises the high end to cover the
new row's victims, and clears the skip flag when they include the aggressor.
The range is exhausted when its low end passes its high end.

The progress of a bank follows from its readiness. While the head has a
victim left, the bank is offered for ACT whenever ``act_allowed`` is set,
which needs the bank closed and its timers met. ``bank_busy`` is one of the
closing logic's reasons to close a bank. The bank that a victim ACT opened,
or that was open when the entry arrived, is precharged as soon as ``pre_ok``
allows, ahead of every mitigation ACT, so no other bank delays it by more than
one PRE each. The head retires when its
range is exhausted, the bank is closed and none of its own ACTs is in the
issue register or the two stages after it, and no trigger of its own arrives
in that cycle.

``lh_mit`` keeps its own record of the demand and mitigation ACTs whose
triggers have not yet reached its queue (the issue register and the three
cycles before it), by bank. A bank is held for demand ACT when its queue is
not empty or when its free entries are fewer than its demand ACTs in the
record plus one. A bank whose queue is not empty also masks demand column
commands and asks the closing logic to close it.

Every cycle ``lh_mit`` offers at most one ACT, for the bank that is first in
request order among those whose head has a victim left and whose
``act_allowed`` is set. A bank joins the back of the request order when its
empty queue takes an entry and again when its mitigation ACT reaches the issue
register. The order is kept as one flop per pair of banks (2,016 for 64
banks), with banks that join together ordered by index. A bank is not offered in the cycle in which a widening
trigger of its own arrives, because the widening moves the low end at the end
of that cycle and the offer would name the old row. The offer is made from
the queue flops and the registered readiness. The row picker takes it after a
refresh at its bound, the precharge-all for it, the PREs that close the banks
of a REFSB at its bound and the PREs of banks with mitigation work, and ahead
of every demand command. The port of
an issued mitigation ACT is the port of the offer that the picker took, which
``lh_mit`` keeps for one cycle.

========================  =====  ===========  ==================================
port                      dir    width        meaning
========================  =====  ===========  ==================================
clk, rst_n                in     1
cfg_row_bits              in     5
cfg_radius                in     2
trig_*                    in     -            from ``lh_rh``
cmd0                      in     36           issue register, row slot
cmd0_mit                  in     1            the row command came from here
bank_open                 in     BANKS        from ``lh_bank``
act_allowed               in     BANKS        ACT readiness with refresh block
bank_work                 in     BANKS        the bank has queued demand work
mit_valid                 out    1            an ACT is offered
mit_cmd                   out    36           its command word
mit_port                  out    2            port charged (for ``act_port``)
bank_hold                 out    BANKS        no demand ACT
bank_busy                 out    BANKS        no demand CAS, close if open
charge_valid              out    1            a mitigation ACT issued
charge_port               out    2
ev_mit_count              out    1            a count trigger, widening included
ev_mit_sample             out    1            a sample trigger
ev_stall                  out    1            a held bank had demand work
idle                      out    1            every queue empty
========================  =====  ===========  ==================================

Metering and the tracker registers
----------------------------------

``lh_csr_rh`` holds the tracker group's shadows and active copies, the
validity check, the configuration parity and the fail-closed flag, the
telemetry counters, ``RH_INJECT`` and the metering counters. It decodes its
own offsets (0x140 to 0x1BF) behind ``lh_csr``, which passes it its qualified
write strobe and the APPLY.TRACKER bit and ORs in its read data, access
errors and interrupt bits. Metering adds the charges of both subchannels per
port and drives each port's ``throttle`` input together with
``THROTTLE.FORCE``.

The validity of the shadows is registered every cycle, because the PROB · T
check is a multiply. The apply uses it in the cycle after the write to
``APPLY``, so that the new configuration, ``lfsr_load`` and any ``clear_all``
appear together in the second cycle after the write. ``clear_all`` is one
cycle long. It is raised by a refused apply, by an accepted apply that lowers
T, raises RADIUS or changes REFS, by the first cycle of a configuration parity
error, by an accepted map apply that changes ``MAP_CFG.ROW_BITS`` or
``MAP_CFG.TWO_RANKS`` (``map_geometry_changed`` from ``lh_csr``, compared
against the active copy), and by an accepted timing apply that changes
``REF_CTRL.FGR``, in each case in the cycle in which the new state first shows.
A map apply that changes only the XOR masks or ``COL_LOW`` keeps every tracker
word.
The second subchannel receives ``RH_SEED`` rotated by 16 bits.

Scheduler additions
~~~~~~~~~~~~~~~~~~~

The issue register carries two side bits beside ``cmd0``: whether the row
command came from ``lh_mit`` (``cmd0_mit``) and the port charged for an ACT
(the port of the demand entry that won the activate, or ``mit_port``). The row
picker takes ``mit_cmd`` after a refresh at its bound, its precharge-all and
the precharges of a REFSB at its bound.
The demand activates see ``act_allowed`` without the held banks, and the
scheduler exports ``act_allowed`` and its per-bank view of queued work to
``lh_mit``. ``bank_hold`` removes a
bank from demand ACT, and ``bank_busy`` masks demand CAS readiness of the bank
and makes the row picker precharge the bank, ahead of mitigation ACTs and
without a closing bit. ``lh_ref`` takes
``cfg_rh_window`` (``RH_WINDOW.REFS``) and ends a window of a rank after that
many refreshes in normal mode and twice as many in fine-granularity mode.

Power manager (lh_pm)
---------------------

One ``lh_pm`` per subchannel, placed in ``lh_subch``, holds the power state
of each rank, the idle counts and the timers of the power commands. It asks the row picker for PDE,
PDX, SRE and SRX like a further requester, and it forms the clock-gate enables
of the subchannel. ``lh_csr_pm`` holds the power registers and counters.

State
~~~~~

Each rank has a state (ACTIVE, PD or SR), a hold timer and a column hold timer
of 12 bits, and an idle count of 16 bits. The subchannel has a self-refresh
idle count of 24 bits. Reset sets every state to ACTIVE and every timer and
count to zero. The DRAM is reinitialized by the PHY after reset, so no exit
command is issued for a rank that was asleep.

The terms below are formed in every cycle from the registered state and the
inputs of that cycle.

===============  ==============================================================
term             definition
===============  ==============================================================
wake[r]          ``rank_work[r]`` or ``mit_work[r]`` or ``ref_due[r]``
work_any         ``rank_work`` or ``mit_work`` of any rank
rank_cmd[r]      ``cmd0`` or ``cmd1`` holds a command (not NOP) for rank r
sr_goal          ``run``, ``cfg_sr_en``, not work_any, and the self-refresh
                 idle count at least ``cfg_sr_idle``
pd_goal[r]       ``run``, ``cfg_pd_en`` and the idle count of r at least
                 ``cfg_pd_idle``
enter_ok[r]      ``run``, ACTIVE, hold timer zero, ``rank_ready[r]``, not
                 wake[r] and not rank_cmd[r]
===============  ==============================================================

Each rank asks for at most one command:

=======  ============================================================
command  asked when
=======  ============================================================
SRE      enter_ok[r] and sr_goal
PDE      enter_ok[r], pd_goal[r] and not sr_goal
PDX      PD, hold timer zero, and wake[r] or sr_goal or not ``cfg_pd_en``
SRX      SR, hold timer zero, and not sr_goal
=======  ============================================================

``pm_valid`` and ``pm_cmd`` carry one of these, the exits first and then the
entries, each by the lowest rank. The row picker answers with ``pm_take`` in
the same cycle, so the command is in the issue register in the next cycle.
``lh_pm`` updates the rank at the end of the cycle of ``pm_take``:

=======  ========  =====================================================
command  state     timers loaded (a value of 0 acts as 1)
=======  ========  =====================================================
PDE      PD        hold = max(T_PD, T_CPDED) - 1
PDX      ACTIVE    hold = T_XP - 1
SRE      SR        hold = max(T_CSL, T_CPDED) - 1
SRX      ACTIVE    hold = T_XS - 1, column hold = T_XS_DLL - 1
=======  ========  =====================================================

The two idle comparisons are registered, so each compares the count of the
cycle with ``cfg_pd_idle`` or ``cfg_sr_idle`` as it stood one cycle earlier.
A timer that is not loaded counts down to zero. A command taken in cycle n is
on ``cmd0`` in cycle n + 1, and a timer loaded with N - 1 reaches zero in cycle
n + N, so the next command of the rank is on ``cmd0`` at cycle n + 1 + N at the
earliest. The idle count of a rank is zero in the cycle after a cycle with
wake[r] or without ``run`` and otherwise counts up, saturating. The
self-refresh idle count is zero in the cycle after a cycle with work_any or
without ``run``.

Outputs
~~~~~~~

``rank_block``, ``rank_cas_block``, ``ref_stop``, ``scrub_pause``,
``tracker_lost``, ``rank_state`` and the event pulses come from registers.

==================  ==============================================================
output              high in a cycle in which
==================  ==============================================================
rank_block[r]       r is not ACTIVE or its hold timer is not zero
rank_cas_block[r]   rank_block[r] or the column hold timer of r is not zero
rank_close[r]       r is ACTIVE, not wake[r], and pd_goal[r] or sr_goal
ref_stop[r]         r is SR
scrub_pause         no rank is ACTIVE
tracker_lost        an SRX is on ``cmd0`` (taken in the previous cycle)
ev_pd_entry         a PDE is on ``cmd0``
ev_sr_entry         an SRE is on ``cmd0``
==================  ==============================================================

Clock-gate groups
~~~~~~~~~~~~~~~~~

Each subchannel has four groups, each behind its own ``lh_clock_gate`` in
``lh_subch`` with ``cg_test_en`` as the test enable. The enable of group g is

``gate_enable[g] = group_busy[g] | group_input[g] | ~rst_n``

where ``group_busy`` is the group's registered busy state and ``group_input``
is the OR of every input that the group can take in the same cycle. ``lh_pm``
adds ``pm_valid`` to the scheduler group's inputs and ``tracker_lost`` to the
tracker group's. The enable is combinational, because the latch of the gate
samples it before the edge that takes the input, and an input that finds its
group gated would be lost.

==========  ==========================  ==========================  ==========================
group       contents                    busy                        inputs
==========  ==========================  ==========================  ==========================
queue       insertion, read and write   any queue entry, merge      a VOQ head or write data
            queues, write data RAM,     line or write line held     of any port, a scrub
            merge buffer                                            request, a merge return
scheduler   pickers, issue register,    a command in the issue      a trigger, ``ref_due`` or
            ``lh_bank``, ``lh_mit``     register, an open bank, a   ``ref_pull_ok`` of a rank
                                        bank or rank timer          not in ``rank_block``,
                                        running, a mitigation       ``pm_valid``
                                        entry or ACT in flight, a
                                        queue entry
tracker     ``lh_rh`` and its RAM       an ACT in stages A to D     an ACT in the issue
                                                                    register, a clear, a seed
                                                                    load, a window tick, a
                                                                    parity injection
ECC         ``lh_ecc``,                 an encoded burst or a       a merged write line, an
            ``lh_ecc_addr``, data       read in flight              RD or RDA in ``cmd1``, a
            paths of ``lh_phy``                                     burst on ``m_phy_rdata``
==========  ==========================  ==========================  ==========================

``lh_ref``, ``lh_pm``, the register blocks and the synchronizers are never
gated. The refresh interval counts must run in every state, and the registers
must answer APB in every state.

The busy terms are formed in ``lh_subch`` from signals that the units already
export, as follows.

==========  ==================================================================
group       busy in ``lh_subch``
==========  ==================================================================
queue       ``idle`` of ``lh_sched`` is low (either queue holds an entry)
scheduler   a command in ``cmd0`` or ``cmd1``, an open bank,
            ``timers_running`` of ``lh_bank``, ``lh_mit`` not idle, or a
            queue entry
tracker     ``idle`` of ``lh_rh`` is low
ECC         RL + 8 cycles after an RD or RDA in ``cmd1``, 8 cycles after any
            other input of the group
==========  ==================================================================

Each group stays enabled for 8 cycles after its last cycle with a busy or
input term. This clears the registered pulses at the group's outputs, the
stage E copy of the tracker, the three ACT stages of ``lh_mit`` and the
readiness registers of ``lh_bank``, which outlive the busy terms by up to three
cycles. The scheduler group is therefore gated 9 cycles after the last of its
bank, bank-group and rank timers has reached zero at the earliest, with every readiness output
of ``lh_bank`` at its resting value (each bank ready for the command its
open state allows).

Nothing else in the scheduler group needs the clock while it is idle. The
refresh credits and postponement counts are in ``lh_ref`` and the power states
and their timers in ``lh_pm``, and neither unit is gated. A refresh request
(``ref_due`` or ``ref_pull_ok`` of a rank not in ``rank_block``), a power
command request (``pm_valid``) and a trigger are inputs of the group, so each
enables it in the cycle in which the group takes it. Queued mitigation
work keeps ``lh_mit`` busy. The remaining registers of the group (write mode,
mode and rank run counts, the read hold after a stalled write mode, the page
predictors) only steer the choice among queued entries. A gated group keeps
them at values they can also reach while clocked.

``lh_phy`` is not gated. Its write data delay and read tag pipe sit in the
same module as the registered init done and the PHY read error rule, which
must see every cycle, and splitting the module is not done yet.

The power manager's ``rank_work`` is ``bank_work`` ORed over the banks of the
rank. Its ``mit_work`` is ``bank_busy`` ORed over the same banks, together
with an ACT of the rank in ``cmd0`` and in each of the three cycles after it,
in which the tracker can still raise a trigger for it. ``rank_ready`` is
``refab_ok`` of ``lh_bank``. ``lh_rh`` takes ``tracker_lost`` ORed into its
``clear_all``, and ``lh_scrub`` takes ``scrub_pause`` as ``pause``.

The scheduler removes ranks in ``rank_block`` from every row command other
than the power command by masking ``act_ok``, ``pre_ok``, ``preab_ok``,
``refab_ok`` and ``refsb_ok`` of those ranks before the row picker, so the
mitigation offer, which follows ``act_allowed``, is held back as well. Ranks
in ``rank_cas_block`` are removed from the column readiness of both queues.
``rank_close`` joins the reasons for which the row picker sets the closing
bit of an open bank, under every page policy.

Reset of a gated subchannel
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``~rst_n`` is in every enable, so the first reset cycle opens every gate and
every flop of the subchannel sees the synchronous reset, whatever the group
was doing. The 16-cycle minimum of the interface specification leaves margin
for reset distribution. A subchannel that was idle and gated when reset came is
therefore in the same state after reset as one that was busy.

Ports
~~~~~

``lh_pm`` has the parameter ``RANKS``.

=================  =====  ==========  ==============================================
port               dir    width       meaning
=================  =====  ==========  ==============================================
clk, rst_n         in     1
run                in     1           init done of the subchannel
cfg_pd_en          in     1           ``PM_CTRL.PD_EN``
cfg_sr_en          in     1           ``PM_CTRL.SR_EN``
cfg_pd_idle        in     16
cfg_sr_idle        in     24
cfg_t_pd           in     8
cfg_t_xp           in     8
cfg_t_cpded        in     8
cfg_t_csl          in     8
cfg_t_xs           in     10
cfg_t_xs_dll       in     12
rank_work          in     RANKS       queued demand work of the rank
mit_work           in     RANKS       queued mitigation or mitigation ACT in flight
ref_due            in     RANKS       from ``lh_ref``
rank_ready         in     RANKS       ``refab_ok`` of ``lh_bank``
cmd0, cmd1         in     36          issue register
pm_take            in     1           the row picker took the request
group_busy         in     4           queue, scheduler, tracker, ECC
group_input        in     4
pm_valid           out    1           a power command is asked for
pm_cmd             out    36          its command word
rank_block         out    RANKS       no command to the rank
rank_cas_block     out    RANKS       no column command to the rank
rank_close         out    RANKS       close the open banks of the rank
ref_stop           out    RANKS       hold the refresh accounting of the rank
scrub_pause        out    1
tracker_lost       out    1           every sub-bank fresh HEAVY
gate_enable        out    4
rank_state         out    2 x RANKS   0 ACTIVE, 1 PD, 2 SR
ev_pd_entry        out    1
ev_sr_entry        out    1
=================  =====  ==========  ==============================================

lh_csr_pm
~~~~~~~~~

``lh_csr_pm`` decodes the offsets 0x280 to 0x2FF with the register interface
of ``lh_csr_rh`` (``reg_addr``, ``reg_write``, ``reg_wdata``, ``reg_hit``,
``reg_read_only``, ``reg_lockable``, ``reg_rdata``). Its other inputs are
``pm_state`` (``rank_state`` of every subchannel, subchannel major),
``ev_pd_entry``, ``ev_sr_entry`` (one bit per subchannel) and ``gate_enable``
(four bits per subchannel). Its outputs are the ``cfg_`` ports of ``lh_pm`` by
the same names. It holds no interrupt.

RAM tiles
---------

The ASAP7 build of ``lh_ram_1r1w`` (define ``LH_ASAP7_RAM``) places every
array of more than 4,096 bits in register-file tiles, which are 1R1W macros
with a bit write mask and a registered read. Arrays of up to 32 words use
32x46 tiles, arrays of up to 64 words use 64x64 tiles, and deeper arrays use
rows of 128x64 tiles selected by the upper address bits. The row of the last
read is registered with the read, because a tile holds its read data until
the next read. Smaller arrays stay in flops. A read of the word written in the
same cycle returns the old word in both builds. The tile models in
``dv/models`` follow the same rules.

==========================  ============  ==========  ==================  ======
array                       unit          words x     tiles per copy      copies,
                                          bits                            full build
==========================  ============  ==========  ==================  ======
write data buffer           lh_axi_wr     32 x 576    13 of 32x46         4
reorder buffer bank         lh_axi_rob    32 x 512    12 of 32x46         8
read transaction record     lh_axi_ar     64 x 76     2 of 64x64          12
write queue data            lh_sched_wq   32 x 576    13 of 32x46         2
write data delay            lh_phy        16 x 640    14 of 32x46         2
tracker words               lh_rh         256 x 688   22 of 128x64        2
==========================  ============  ==========  ==================  ======

The full build therefore contains 202 tiles of 32x46, 24 of 64x64 and 44 of
128x64. In the reduced build the tracker has 32 words and uses 15 tiles of
32x46, and the ports have the same 24 tiles of 64x64.

Synthesis cost
--------------

The table gives the cells and area of one copy of each unit that has been
synthesized alone with ``make synth-unit UNIT=...`` (ASAP7, the flow of
``syn/config.mk``, full build). Area is in square micrometres and includes
the register-file tiles.

=========  =======  ========  =====  ============================================
unit       cells    area      tiles  largest parts
=========  =======  ========  =====  ============================================
lh_axi     58,382   12,054.9  43     ``lh_axi_wr`` (17,331 cells, 2,316.4),
                                     ``lh_axi_ar`` (17,549 cells, 2,153.4)
                                     with the IDs, links and state of its 64
                                     reads, the three-entry R output FIFO in
                                     flops (8,481 cells, 1,165.7), the read
                                     records in six 64x64 tiles (1,376.1), the
                                     write data buffer and reorder buffer in
                                     13 and 24 tiles of 32x46
lh_bank    35,213   4,232.7   0      277 programmable timers (three per bank,
                                     the rest per group and rank), each a
                                     down-counter with a load and a ready
                                     decode, with a compare in the 130 timers
                                     that have several load values
lh_rh      34,234   10,182.4  22     tracker words in 128x64 tiles (6,256.8 with
                                     the row select), three stages of 688-bit
                                     word registers, ``lh_rh_update`` (10,518
                                     cells, 1,094.8) with 24 tag compares and
                                     the decrement of every count
lh_mit     128,438  14,863.9  0      64 four-entry mitigation queues with a
                                     victim range (low and high rows) for the
                                     head only and one range calculation per
                                     bank, the 2,016 pair flops of the request
                                     order and its 64-bank offer, 9,314 flops
                                     in all (3,390 of the area)
lh_ref     1,041    130.9     0
lh_sched   231,254  27,880.3  13     row picker (``lh_sched_row``, 65,525
                                     cells, 7,037.3) with one bank decode per
                                     entry and a registered hit count per bank,
                                     read and write queues with their compare
                                     arrays (61,841 and 58,130 cells), two half
                                     age matrices (13,932 cells), five pickers
                                     (26,209 cells)
=========  =======  ========  =====  ============================================

The lh_sched figure was measured before the per-port bank limit of the
insertion stage and the power wiring of the scheduler, which add a few hundred
flops. Before the changes to the row picker, the age matrices and the
urgency chain it was 279,348 cells and 32,644.3, with 107,348 cells in the
per-bank views of the row picker. The lh_mit figure is from the request
order and the head-only victim range. It was 125,132 cells and 15,770.8 with
the round-robin offer and a victim range in every entry, so the two changes
together add cells but save area. The tracker, timers and
mitigation queues above are replicated once per sub-bank or bank, so their
cost grows with the bank count of the build.

``make synth-unit`` also times the unit at the slow corner (WC) at 3,125 ps
under ``syn/unit.sdc``, which gives every input and every output between
units 30% of the period. A port that ``lh_top`` wires straight to one of its
own ports gets the block's budget of ``syn/lehira.sdc`` instead, timed from
the ``clk`` port. The ``cfg_`` ports are the other exception. Each is wired straight from a
flop of a register unit, so they arrive 150 ps after the clock, the
clock-to-output delay of a DFFHQNx1 at the slow corner, and stay timed. The
figures below are from netlists mapped with the ABC area script, before
placement and without wires, so they are pessimistic for logic depth and
optimistic for wire delay.

=========  =======  ===========  =====================================
unit       cells    worst slack  worst path
=========  =======  ===========  =====================================
lh_rh      33,652   +1,019.5 ps  ``act_valid`` to ``idle``
lh_phy     11,849   +1,347.7 ps  ``cfg_lat_wl`` to a delay RAM tile
lh_ecc     36,590   +1,394.0 ps  ``wr_line`` to the encoder flops
lh_csr     16,736   +535.9 ps    ``s_apb_paddr`` to ``s_apb_pslverr``
lh_ref     1,041    +912.5 ps    ``cfg_ref_pullin`` to ``ref_pull_ok``
lh_map     704      +1,780.3 ps  ``in_line`` to a parity flop
lh_axi     92,546   +898.7 ps    ``cfg_throttle_interval`` to
                                 ``map_valid``
lh_mit     128,438  +217.4 ps    ``trig_bank`` to ``mit_cmd``
lh_bank    35,213   +419.6 ps    ``cmd0`` to ``act_ok``
lh_sched   320,570  -463.9 ps    ``run`` to ``scrub_wr_ready``
=========  =======  ===========  =====================================

The lh_axi row was timed before its area changes, and lh_csr before the power
registers. Every row but lh_sched and lh_map was timed with all inputs at 30%
of the period, so a path from a ``cfg_`` port is shorter under the present
constraints. The lh_map row includes the ``COL_LOW`` placement mux, which is
not on its worst path. lh_sched failed in these groups with the pickers that narrowed
the candidates level by level (238,907 cells). The second column is after the
changes of `Column pick and write mode`_ and `Row pick`_. The pair orders of
the five pickers take 108,182 of the 320,570 cells.

=============================================  ===================  ===================
failing group (start to end)                   before               after
=============================================  ===================  ===================
``cfg_rank_run`` to ``u_col.rank_run_reg``     -1,078.8 ps, 8 ends  met
``cfg_rank_run`` to ``cmd1``                   -1,073.4 ps, 16      met
``cfg_rank_run`` to ``u_col.mode_run_reg``     -1,064.8 ps, 8       met
``cfg_rank_run`` to ``u_col.last_group``       -974.5 ps, 4         met
``cfg_rank_run`` to ``u_col.stall_reg``        -952.8 ps, 5         met
``cfg_rank_run`` to ``u_col.rank_reg``         -952.6 ps, 1         met
``cfg_rank_run`` to ``rd_tag``                 -942.7 ps, 9         met
``cfg_rank_run`` to ``col_take_reg``           -909.3 ps, 1         met
``ref_urgent`` to ``cmd0``                     -788.1 ps, 25        -5.8 ps, 10
``rd_voq_req`` to ``u_row.hit_count_reg``      -744.0 ps, 512       met
``ref_urgent`` to ``cmd0_port``                -720.1 ps, 2         met
``cfg_port_cap_wr`` to ``scrub_wr_ready``      -597.5 ps, 1         met
``rd_voq_req`` to ``scrub_rd_ready``           -85.2 ps, 1          -85.2 ps, 1
``rd_voq_req`` to ``u_row.rd_insert_hit_reg``  (not a register)     -344.8 ps, 64
``run`` to ``scrub_wr_ready``                  (endpoint above)     -463.9 ps, 1
=============================================  ===================  ===================

Four groups still fail, 76 endpoints and -21.1 ns in all. The path from
``ref_urgent`` through the ACT picks to ``cmd0`` misses by 5.8 ps. It met
the clock in a run that differed only in two registers of the column picker,
so it lies at the limit of what the mapping varies by. The other three run
through an insertion arbiter of ``lh_sched_ins``, which alone takes about 1,100 ps
from ``rd_voq_req`` or ``run``. The read queue then looks up the row hit of
the chosen request, and a scrub write-back is compared against the write
queue with the chosen write's address, so both end late.

