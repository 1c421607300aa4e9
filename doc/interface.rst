Lehira-DMC interface specification
==================================

Lehira-DMC is a DDR5 RDIMM channel controller. It serves four AXI4 slave ports
with 512-bit data and drives two independent 40-bit subchannels through a
decoded-command PHY interface. The block has one clock (``clk``, 320 MHz) and
one synchronous active-low reset (``rst_n``). This document gives everything
that is seen at the ports and registers. It is the reference from which the
reference model and the tests are written.

The reduced build (define ``LH_REDUCED``) has one subchannel, one rank and 8
banks per rank (2 bank groups of 4). Every rule below holds for it with those
sizes. Ports of subchannel 1 are absent in the reduced build.

Sizes
-----

===============================  ============  ============
quantity                         full build    reduced
===============================  ============  ============
AXI ports                        4             4
subchannels                      2             1
ranks per subchannel             2             1
bank groups per rank             8             2
banks per bank group             4             4
rows per bank (maximum)          65,536        65,536
lines per row                    128           128
line size                        64 bytes      64 bytes
capacity (maximum)               64 GiB        4 GiB
===============================  ============  ============

Ports
-----

Clock, reset and miscellaneous
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  =====  ==========================================
port                dir    width  description
==================  =====  =====  ==========================================
``clk``             in     1      controller clock, 320 MHz
``rst_n``           in     1      synchronous reset, active low
``cg_test_en``      in     1      forces every clock gate open (scan)
``temp_rate``       in     2      refresh rate request, asynchronous
``irq``             out    1      interrupt, level, active high
==================  =====  =====  ==========================================

``temp_rate`` passes through a two-flop synchronizer. Value 0 keeps the
programmed refresh intervals, 1 halves them and 2 or 3 divides them by four.
Value 1 may be driven only while the halved interval of the active refresh
mode meets the interval rule of `Apply`_, and values 2 and 3 only while the
quartered interval does. The reset values meet it for 1, and with same-bank
refresh not for 2 and 3. A
change takes effect from the next refresh interval. The two bits of
``temp_rate`` can change in any order and reach the block up to two cycles
apart. Each refresh interval uses the fastest rate among the synchronized
values of the last four cycles, so a change never gives an interval longer
than both the old and the new rate allow.

AXI4 slave ports
~~~~~~~~~~~~~~~~

Each port ``s_axiP_`` (P = 0 to 3) has the full AXI4 signal set below. AxREGION
and user signals are not present. AxCACHE and AxPROT are accepted and ignored.

=================  =====  =====  =================================
signal             dir    width  notes
=================  =====  =====  =================================
awid, arid         in     8
awaddr, araddr     in     40     byte address
awlen, arlen       in     8      1 to 256 beats
awsize, arsize     in     3      1 to 64 bytes
awburst, arburst   in     2      FIXED, INCR, WRAP
awlock, arlock     in     1      treated as a normal access
awcache, arcache   in     4      ignored
awprot, arprot     in     3      ignored
awqos, arqos       in     4      mapped to a class by ``QOS_MAP``
awvalid, arvalid   in     1
awready, arready   out    1
wdata              in     512
wstrb              in     64
wlast              in     1
wvalid             in     1
wready             out    1
bid                out    8
bresp              out    2
bvalid             out    1
bready             in     1
rid                out    8
rdata              out    512
rresp              out    2
rlast              out    1
rvalid             out    1
rready             in     1
=================  =====  =====  =================================

APB4 slave port
~~~~~~~~~~~~~~~

===================  =====  =====  ============================================
signal               dir    width  notes
===================  =====  =====  ============================================
``s_apb_psel``       in     1
``s_apb_penable``    in     1
``s_apb_pwrite``     in     1
``s_apb_paddr``      in     12     byte address, bits 1:0 ignored
``s_apb_pwdata``     in     32
``s_apb_pstrb``      in     4      a write with any strobe clear writes nothing
``s_apb_pprot``      in     3      ignored
``s_apb_prdata``     out    32
``s_apb_pready``     out    1      one wait state, see `Register access`_
``s_apb_pslverr``    out    1      see `Register access errors`_
===================  =====  =====  ============================================

PHY interface
~~~~~~~~~~~~~

Each subchannel S (0 and 1) has the ports below.

======================  =====  =====  =========================================
port                    dir    width  description
======================  =====  =====  =========================================
``m_phyS_cmd0``         out    36     row slot command word, DRAM phase 0
``m_phyS_cmd1``         out    36     column slot command word, DRAM phase 4
``m_phyS_wdata_valid``  out    1      write burst present
``m_phyS_wdata``        out    640    write burst, data and check bits
``m_phyS_rdata_valid``  in     1      read burst present
``m_phyS_rdata``        in     640    read burst, data and check bits
``m_phyS_init_done``    in     1      DRAM initialization complete
======================  =====  =====  =========================================

The command word has the layout below. A word whose opcode is NOP carries no
command. Fields that a command does not use are zero.

=========  =====  ===========================================================
bits       field  meaning
=========  =====  ===========================================================
3:0        op     opcode (table below)
6:4        phase  DRAM clock phase in the cycle, 0 for slot 0 and 4 for slot 1
7          rank   target rank
10:8       bg     bank group
12:11      bank   bank within the group (REFsb: the bank index refreshed)
28:13      row    row (ACT)
35:29      col    line within the row, column address bits 10:4 (RD, WR)
=========  =====  ===========================================================

=====  ======  ====  ==========================================================
code   name    slot  meaning
=====  ======  ====  ==========================================================
0      NOP     both  no command
1      ACT     0     activate row
2      PRE     0     precharge one bank
3      PREAB   0     precharge every bank of the rank
4      REFAB   0     all-bank refresh
5      REFSB   0     same-bank refresh of bank index ``bank`` in every group
6      PDE     0     precharge power-down entry
7      PDX     0     power-down exit
8      SRE     0     self-refresh entry
9      SRX     0     self-refresh exit
10     RD      1     read burst (BL16)
11     RDA     1     read burst with auto-precharge
12     WR      1     write burst (BL16)
13     WRA     1     write burst with auto-precharge
=====  ======  ====  ==========================================================

Write data for a WR or WRA issued in cycle n is presented on ``m_phyS_wdata``
with ``m_phyS_wdata_valid`` in cycle n + WL, where WL is ``LAT.WL``. Read data
for an RD or RDA issued in cycle n is expected on ``m_phyS_rdata`` with
``m_phyS_rdata_valid`` in cycle n + RL, where RL is ``LAT.RL``. WL and RL are the
values active in cycle n. WL must be 4
to 16 and RL at least 2. At most one read burst can be expected per cycle,
because at most one column command issues per cycle.

The WL range covers DDR5 at 5,120 MT/s and the PHY. WL is the DRAM's part, the
CAS write latency CWL (CL - 2) counted from the column slot at phase 4, plus
the number of cycles by which the PHY's command path is longer than its
write-data path. With CL at most 52 nCK, CWL is at most 50 nCK, so the burst
starts at most 54 nCK after the start of cycle n, in cycle n + 6 at the latest:
the DRAM's part is at most 6. The range leaves up to 10 cycles for the PHY's
part (3 in the test configuration, where CWL 40 puts the burst in cycle n + 5
and WL is 8). WL is at least 4 because the burst is merged and encoded in
cycles n + 2 and n + 3. The controller holds each burst for WL - 4 cycles, so
up to 12 bursts are in flight, and ``APPLY.TIMING`` refuses WL outside 4 to 16.

Burst layout
~~~~~~~~~~~~

A 640-bit burst is 16 beats of 40 bits. Beat b occupies bits 40b+39 to 40b, and
device d (0 to 9) drives bits 4d+3 to 4d of each beat. Devices 0 to 7 hold data
and devices 8 and 9 hold check symbols.

The burst is eight RS(10,8) codewords over GF(2^8) with primitive polynomial
x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and generator polynomial (x + 1)(x + α),
where α = 2. Codeword k (0 to 7) occupies beats 2k and 2k+1. Its symbol from
device d is the nibble of beat 2k as the low four bits and the nibble of beat
2k+1 as the high four bits. The symbol of device d is the coefficient of
x^(9-d), so devices 0 to 7 carry the message (device 0 is the highest power) and
devices 8 and 9 carry the remainder of m(x)·x^2 modulo g(x).

Byte j of the 64-byte line (AXI byte lane j of a 64-byte aligned beat) is the
symbol of device j mod 8 in codeword j div 8.

Error correction
~~~~~~~~~~~~~~~~

Each codeword is decoded on its own. A codeword with zero syndromes is clean. A
codeword whose syndromes match a single symbol error is corrected. Any other
codeword is uncorrectable. A burst is uncorrectable when any codeword is, or
when its corrected codewords locate more than one device, because a failed
device gives the same location in every codeword. An uncorrectable burst
returns its data symbols uncorrected.

A rank can have one device marked failed (see `Device marking`_). A read of a
rank with a mark in force is decoded with the symbol of the marked device p as
an erasure. The codeword's first syndrome gives the erasure value and the
second checks it, so a codeword is clean when both syndromes are zero,
corrected at p when the syndromes match a single symbol error at p, and
uncorrectable otherwise. A burst decoded this way is uncorrectable when any
codeword is, and erasure-corrected when it is not uncorrectable and any
codeword was corrected. An erasure and one more wrong symbol in the same
codeword always make the burst uncorrectable, and such a burst is never
returned with corrected data. Two or more wrong symbols besides the erasure in
one codeword, like two wrong symbols in a codeword of an unmarked rank, are
beyond the code and can be miscorrected.

Every decoded read burst has one of the outcomes below. The outcome applies to
demand reads, merge reads of partial writes and scrub reads alike, and the
response is that of a demand read.

===================  ========  ===========  ===============  ========
outcome              response  counter      IRQ_STATUS bit   log type
===================  ========  ===========  ===============  ========
clean                OKAY      none         none             none
corrected            OKAY      ``ECC_CE``   ``ECC_CE``       1
erasure-corrected    OKAY      ``ECC_EC``   ``ECC_EC``       2
uncorrectable        SLVERR    ``ECC_UE``   ``ECC_UE``       3
===================  ========  ===========  ===============  ========

A read completed by a PHY read error is uncorrectable for its requester but is
counted only in ``PHY_ERR`` and is not logged.

PHY read errors
~~~~~~~~~~~~~~~

A read burst that arrives in a cycle where none is expected, or that does not
arrive in the cycle where one is expected, is a PHY read error. On a PHY read
error the subchannel completes every read that is in flight (issued and not yet
returned), and the read whose burst arrived in the cycle before the error, as
uncorrectable. Let L be the later of the error's cycle and the cycle of the last
read issued. Every return up to and including cycle L + RL + 1 is discarded,
and returns are taken again from cycle L + RL + 2. The subchannel raises
``IRQ_STATUS.PHY_ERRS`` and increments ``PHY_ERRS``. No read waits for data
forever, and a late burst is never taken as the data of a later read.

Reset
-----

The block is one clock and reset domain. ``rst_n`` low for one or more cycles
resets every control register to its reset value and drops every queued
request without a response. AXI masters must be reset together with the block,
because no response is given for a transfer in flight at reset. The PHY is
reset by the same ``rst_n``, and reset implies DRAM reinitialization, so DRAM
contents are lost. A reset of at least 16 cycles is required (the clock-gate
rule below).

``rst_n`` is registered once inside the block, and the block acts on it one
cycle after it is sampled, when entering and when leaving reset. Let edge n be
the first rising edge of ``clk`` at which ``rst_n`` is sampled low. The outputs
can still change at edge n as in normal operation, and they take their reset
values at edge n + 1. Let edge m be the first rising edge at which ``rst_n`` is
sampled high again. The block is still in reset at edge m and takes its first
step out of reset at edge m + 1. The reset seen inside the block therefore
has the length of the reset at the port.

From edge n + 1 until every subchannel's ``m_phyS_init_done`` is high and
``CTRL.ENABLE`` is 1, every ready output of the AXI ports (AWREADY, WREADY,
ARREADY) is low and BVALID and RVALID are low. ``m_phyS_cmd0`` and
``m_phyS_cmd1`` are NOP and ``m_phyS_wdata_valid`` is low over the same cycles,
up to init done. No command reaches a DRAM before its initialization is done.

APB accesses are taken from edge m + 1. An access whose access phase is
sampled at edge m is held with PREADY low and taken at edge m + 1, so its
PREADY is sampled high at edge m + 2, one cycle later than outside reset.

Clearing ``CTRL.ENABLE`` stops every port from accepting a new AR or AW.
Transactions already accepted complete, and W beats of accepted write bursts are
still taken. A port takes W beats only for a write burst whose AW it has
accepted in an earlier cycle, so WREADY stays low while no accepted burst waits
for data. While its write lines cannot be inserted, a port takes W data for up
to 32 lines. A read line waits only for room in the reorder buffer bank of its
own subchannel, and the lines behind it in AR order wait with it.

Every clock-gate enable is held high while the registered reset is low, so a
reset reaches every flop of a gated group. This is why reset must last 16
cycles. Because the register delays entry and release alike, the 16 cycles are
counted at the ``rst_n`` port.

AXI behaviour
-------------

Bursts and lines
~~~~~~~~~~~~~~~~

Each burst is split into 64-byte line requests. Beat addresses follow the AXI4
rules for FIXED, INCR and WRAP. A WRAP burst must have 2, 4, 8 or 16 beats. A
WRAP burst with another length is treated as an INCR burst in every respect.
The start address of a WRAP burst of a legal length is aligned down to the
transfer size. AxSIZE 7 is treated as 6. The burst length is taken from AWLEN,
and WLAST is not checked. A burst that crosses a 4 KiB
boundary is not checked and continues linearly. Consecutive beats that fall in
one line share one line request. For a FIXED burst every beat falls in the
same line, so the whole burst is one line request. The byte lanes of a narrow
beat are those that AXI4 gives for its address and size.

For writes, the strobes of the beats that share a line are merged, and a later
beat of the same burst overrides an earlier one byte by byte. A line request
whose merged strobes are all set is a full write. Any other write line request
is partial and is completed by read-modify-write. A partial write with no
strobe set is still a write: it reads the line and writes it back unchanged.

Capacity and DECERR
~~~~~~~~~~~~~~~~~~~

The capacity in lines is 2^(SC + BG + 2 + 7 + RK + ROWS), where SC is 1 in the
full build and 0 in the reduced, BG is 3 in the full build and 1 in the reduced,
RK is ``MAP_CFG.TWO_RANKS`` and ROWS is ``MAP_CFG.ROW_BITS``. A line request
whose line address (byte address bits 39:6) is not below the capacity is out of
range. Its read beats get DECERR with zero data, and its write bytes are
discarded. A write burst with any out-of-range line gets DECERR on B. The
in-range lines of such a burst are written normally.

Responses
~~~~~~~~~

===========  ==================================================================
response     when
===========  ==================================================================
OKAY         normal completion, including corrected ECC errors
SLVERR       read beat whose line is uncorrectable (ECC or PHY read error)
SLVERR       write burst with a partial line whose merge read was uncorrectable
DECERR       beat or burst with an out-of-range line (above)
EXOKAY       never returned
===========  ==================================================================

For B, DECERR has precedence over SLVERR, which has precedence over OKAY. A read
beat of an uncorrectable line carries the uncorrected data, which must not be
used. A partial write whose merge read is uncorrectable is dropped: the line in
DRAM keeps its old data and check bits, so later reads of it stay uncorrectable.

Ordering and visibility
~~~~~~~~~~~~~~~~~~~~~~~

The rules below say what a read returns and in which order responses leave a
port. Where they are silent, the order is free.

1. Read responses of one ID leave the port in AR order. The beats of one burst
   leave contiguously, and bursts are never interleaved. Read responses of
   different IDs may leave in any order.
2. B responses of one port leave in AW order, whatever their IDs.
3. A full write line is visible when its B is sent, and a partial write line
   when its B is sent. A read whose AR handshake is at least one cycle after a
   B handshake, on any port, returns for each byte written by that write burst
   either the written value or the value of a write to the same byte that is
   visible later.
4. Writes to one line take effect in the order in which their line requests
   are inserted into the subchannel. Line requests of one port are inserted
   in AW order, so the later AW of one port wins. Between ports the order of
   writes that are outstanding together is free.
5. A read and a write to one line that are outstanding together (the read's
   AR before the write's B) may complete in either order. The read returns,
   for each byte, either the value before the write or the written value, and
   the line it returns is the line value at one instant: either all of the
   write's bytes or none of them.
6. Reads of one line are issued to the DRAM in the order in which they were
   inserted into the subchannel, whatever their class. An older read that
   holds back a younger one of a higher class takes that class. So two reads of
   one ID to one line never return new data and then older data.
7. A partial write and its merge read are atomic with respect to other writes
   to the line: no write to the line issues between the merge read and the
   partial write, so no byte of another write is lost.
8. A patrol scrub write-back never overwrites a port write: it is dropped if a
   port write to the same line issues between the scrub read and the scrub
   write.

A read of a line that was never written after reset returns unspecified data
with an unspecified response (DRAM contents after reinitialization are
undefined, so the check bits may not match).

Exclusive accesses (AxLOCK set) are normal accesses and get OKAY, never EXOKAY.

Quality of service
~~~~~~~~~~~~~~~~~~

Each request takes a two-bit class from ``QOS_MAP`` indexed by its AxQOS, as
``QOS_MAP`` stands at the AR or AW handshake. A
higher class is preferred when line requests enter a subchannel and when column
commands are picked. Neither choice starves a lower class: a request that waits
at the head of its port's queue for ``INS_AGE_CAP`` cycles is inserted next
(a waiting patrol scrub request of the subchannel still goes first), and an
entry that waits in a subchannel queue for ``AGE_CAP`` cycles is issued ahead
of every younger entry. Ports whose heads are past ``INS_AGE_CAP`` rank equal
and are granted in round robin, whatever their class.

A miss past ``AGE_CAP`` must not wait behind row hits without limit, because
aged hits of either queue would otherwise keep its bank open. Once an aged miss
of either queue waits at a bank, the open row of that bank takes at most 16
further column commands (``AGED_ROW_CAS`` in the row picker), one more that
was picked when the limit was reached and, if the row is still claimed (see
below), the column command that ends the claim. The bank then takes no column
command until it is closed, and it is closed in the mode (read or write) of a
waiting aged miss, so the next ACT of the bank goes to the oldest aged miss of
that queue, except for the one read ACT that an aged write miss lets pass (see
below). While no miss at the bank is past ``AGE_CAP``, this rule does not act
and open rows are kept for their hits as before.

A write past ``AGE_CAP`` holds the subchannel in write mode only while write
mode serves it. An aged write miss holds write mode while its bank is open with
a row that is not claimed for reads, so that the row is closed in write mode,
and while its bank can take an ACT. After each write ACT of a bank, the next
ACT of the bank is first offered to reads. In the first cycle in which the bank
can take an ACT the mode can still be read, and while a read miss waits at the
bank, the aged write miss does not hold write mode for the ACT until a read ACT
of the bank has issued or 16 cycles have passed. The bank is then owed to the
writes until its next write ACT. An owed bank takes no read or merge-read ACT,
and the aged write miss also holds write mode while the bank is closed, unless
refresh at its bound, mitigation or power-down holds the bank. Reads of a bank
that another port writes row after row therefore take up to every other ACT of
that bank.

An aged write hit starts a forced write run in the first cycle in which it can
issue, or after it has been a hit for 16 cycles without being able to issue.
The run covers the writes that can issue in that cycle and holds write mode
while one of them is a row hit that only command timing keeps from issuing. It
takes at most ``RANK_RUN`` + 1 write commands, which includes writes that are
not in the run but are picked during it, and it ends earlier when an aged read
turns the mode or write mode stalls. Write mode that was taken for an aged
write, or while no read was waiting, is not kept between the watermarks once a
read waits, unless the write queue reaches ``SCHED_WM.HIGH`` meanwhile. A port
that keeps its writes between the watermarks therefore cannot hold the
subchannel in write mode, where a read miss of a bank with queued writes gets
no ACT.

A demand ACT claims the row it opens for the kind of column command it was
issued for. A read ACT and the ACT of a merge read claim it for reads, and a
write ACT claims it for writes. A mitigation ACT makes no claim. The claim
ends at the first column command of its kind to the row, when the row is
closed, or when no queued entry of its kind hits the row. While a miss past
``AGE_CAP`` waits at the bank, the claim also ends unless an entry of its kind
that is past ``AGE_CAP`` and free to issue hits the row. An entry is free to
issue when it waits on no other entry, and a merge read also needs a free
merge line. The two tests on queued entries apply from the first cycle in
which the row picker can decide a close of the bank (the third cycle after the
ACT is picked), because the entries learn of the new row one cycle after the
ACT.

A claimed row is not closed by the idle timer, by a miss of either mode or by
the ``AGED_ROW_CAS`` limit. Once the limit is reached, the row takes no
further column command of the other kind, while column commands of the
claim's kind stay allowed. A column command of the other kind to a claimed
row never carries auto-precharge, under the closed-page policy as well.
Refresh at its postponement bound, mitigation work and power-down or
self-refresh entry close a claimed row like any other.

Each port may hold at most ``PORT_CAP.RD`` entries of a subchannel's read queue
and ``PORT_CAP.WR`` entries of its write queue. A port may also hold at most
four read queue entries of any one bank. Without this limit a port that streams
misses to one bank fills its whole share of the queue with them, they all pass
``AGE_CAP`` and issue ahead of every younger entry, and another port's read of
that bank waits for about one row cycle per queued miss.

A port that holds four read queue entries of a bank yields that bank's ACTs to
the misses of other ports. Among read misses below ``AGE_CAP`` of one class, an
entry whose port holds fewer than four entries of its bank takes the ACT ahead
of an older entry whose port holds four, and age decides otherwise. A read of a
bank that another port keeps full of misses therefore waits for the row cycle
in progress and any mitigation of the bank, not for four queued misses. The
rule takes effect one cycle after the count of the port and bank changes.

A read line request that the bank limit holds back must not hold back its
port's later reads to other banks. The request leaves the head of its VOQ for
one of four hold slots that its port has in the subchannel. Of the port's held
requests and its VOQ head, the oldest one whose bank is below the limit is the
one offered for insertion. A held request counts against no cap until it is
inserted, and ``INS_AGE_CAP`` counts the cycles in which the port offers a
request or holds one. Only while all four hold slots of the port are taken does
a request that the limit holds back wait at the head of its VOQ, and the port's
later reads to that subchannel then wait behind it. Writes have no bank limit
and are inserted in VOQ order.

Passing a held request changes the insertion order only between reads of one
port to different banks, so the ordering rules above still hold, for these
reasons:

* Reads of one port to one bank enter in VOQ order, because they are held back
  by the same count and the oldest is offered first. Two reads of one line are
  to one bank, so rule 6 is kept for the reads of one port, and reads of
  different ports have no VOQ order to keep.
* Writes are never held, so rules 4, 7 and 8 are untouched.
* A read is never inserted before it reaches its VOQ, which is after its AR
  handshake. A write whose B comes before that handshake was inserted before
  its B, so rule 3 holds, and rule 5 allows either order for the rest.
* Read data returns through the port's reorder buffer, which sends the
  responses of one ID in AR order whatever order the lines were inserted in,
  so rule 1 holds.

A port with its bit set in
``THROTTLE.FORCE`` admits at most one line request, read or write, per
``THROTTLE.INTERVAL`` cycles (an interval of 0 acts as 1), counted where the port splits bursts into line
requests.

Starvation bound
~~~~~~~~~~~~~~~~

A line request that reaches the head of its port's VOQ in a subchannel is
picked for its own column command (its RD or WR, not a merge read) within W
cycles. Cycles before init done and cycles of PHY error recovery are not
counted. The bound is defined while 2R < I, and all terms are in cycles with
the registers as programmed:

.. code-block:: text

   S = 5 T_RC + T_RCD + T_WR + T_RTP + T_RTW + T_WTR_L + T_RANK + T_FAW
       + T_CCD_L + 2 RANK_RUN + 34
   Q = AGE_CAP + (64 + 2 · 32) (AGED_ROW_CAS + 3) S
   A = 5 (INS_AGE_CAP + Q) for a read, INS_AGE_CAP + Q for a write
   X = T_CSL + T_CPDED + T_XS + T_XS_DLL + T_XP
   R = 4 (T_RFCSB + T_RP + T_RAS) with same-bank refresh, else T_RFC1 + T_RP + T_RAS
   I = T_REFI2 in fine-granularity mode, else T_REFI, divided by the refresh rate
   W = (A + Q + X + 2 (REF_CTRL.POSTPONE + 2) R) I / (I - 2 R)

The terms are derived as follows.

* Q bounds the time from insertion to the column command. The entry passes
  ``AGE_CAP`` after that many cycles, and from then on no younger entry of its
  queue is picked ahead of it. At most every other entry of the two queues
  (64 reads and 32 writes) takes an ACT of its bank before it. An aged write
  miss also lets one read ACT of its bank pass for every write ACT of the bank
  before its own, which adds at most 32 rows. Each of those rows, like its own,
  takes at most ``AGED_ROW_CAS`` + 2 column commands of
  hits before the bank is closed (the last one ends a claim). Because a row is
  claimed until the column command of its ACT, every ACT that is not followed
  by a forced close serves an entry. S covers one of these commands: a
  row cycle of its bank (``T_RC``, ``T_RCD`` and the precharge delay
  ``T_WR`` or ``T_RTP``), one turn of the bus between modes and ranks
  (``T_RTW``, ``T_WTR_L``, ``T_RANK`` and a run of ``RANK_RUN`` column
  commands of each mode or rank), one ACT window and one CAS gap, the write
  stall and read hold of 16 cycles each with two cycles of issue pipeline, and
  up to four mitigation ACT and PRE pairs that its activate can cause at blast
  radius 2 (4 ``T_RC``). A forced write run is the write mode's run, and its
  one write above ``RANK_RUN``, the 16 cycles that an aged write hit can wait
  in read mode and the 16 cycles that an aged write miss leaves its ACT to
  reads are paid from the write stall and read hold.
* A bounds the time from the head to insertion. A read can be preceded by up to
  four held reads of its port, which are older, and every insertion of the port
  waits at most ``INS_AGE_CAP`` cycles for the insertion age cap. After that,
  every entry that blocked the insertion (a full queue, the port's cap or the
  bank limit) leaves within Q, and an aged port is granted within four grants
  once there is room.
* X covers one self-refresh or power-down exit.
* A refresh closes its target and holds it for at most R cycles per interval,
  where a same-bank set may hit four served banks in turn. A rank owes at most
  ``REF_CTRL.POSTPONE`` + 2 + W/I refreshes in W cycles, and solving W = A + Q + X +
  2 (``POSTPONE`` + 2 + W/I) R for the two ranks gives the last line.

The bound is loose, because the terms are added rather than overlapped. Its
purpose is that no request waits without limit, whatever the class, mode and
rank of the traffic around it.

W does not pay for a claimed row that a refresh at its postponement bound
closes before the column command of its claim. When the row is opened again,
its ``AGED_ROW_CAS`` limit starts again, so it can take a second run of column
commands of the other kind. A bank can meet this once per refresh of its rank,
about W / I times in one wait, and each time adds (``AGED_ROW_CAS`` + 3) S to
the wait. At the reset values that is 3,629 cycles against an interval I of
624 cycles, so no finite W follows from these terms.

A demand ACT whose row reaches T, or that is sampled, raises its trigger three
cycles after the ACT. When ``T_RCD`` is 5 or more, the mitigation closes the row
before any column command to it, and the entry needs a second ACT, which S does
not include. In a LIGHT sub-bank the trigger frees the row's table entry, so the
second ACT cannot reach T again. In a HEAVY or OVERLAP sub-bank it is sampled
again with probability p, so the number of such closes in one wait is bounded
only in probability (k further closes with probability at most p^k).

Address map
-----------

The line address L is byte address bits 39:6. Its fields are taken from fixed
positions that depend on the build and on ``MAP_CFG``, from bit 0 upward:

========  ==========================  ===============================
field     full build width            reduced build width
========  ==========================  ===============================
sub       1                           0
bg        3                           1
col low   ``MAP_CFG.COL_LOW``         ``MAP_CFG.COL_LOW``
bank      2                           2
col high  7 - ``MAP_CFG.COL_LOW``     7 - ``MAP_CFG.COL_LOW``
rank      ``MAP_CFG.TWO_RANKS``       0
row       ``MAP_CFG.ROW_BITS``        ``MAP_CFG.ROW_BITS``
========  ==========================  ===============================

The column is col high above col low, so col low holds column bits
``COL_LOW`` - 1 to 0. A sequential stream therefore visits each row for
2^``COL_LOW`` consecutive lines of one bank, and with ``COL_LOW`` at 0 every
line of the stream goes to another bank. The reset value 3 gives a stream eight
lines per row visit while random traffic still spreads over every bank.

The row is used as it stands. Each bit of sub, rank, bg and bank is its base bit
XORed with the parity of the row ANDed with that bit's mask from ``MAP_XOR0``
to ``MAP_XOR3``. The sub-bank is the top two bits of the configured row
(row bits ROWS-1 and ROWS-2). A field absent in the build or configuration is
zero in the decoded address.

A map is valid when ``MAP_CFG.ROW_BITS`` is 12 to 16, ``MAP_CFG.COL_LOW`` is 0
to 4, ``MAP_CFG.TWO_RANKS`` is 0 in a one-rank build, every mask has no bit at or above ``MAP_CFG.ROW_BITS``,
and the mask of each field bit that is absent is zero. A valid map is a
bijection between in-range line addresses and DRAM locations.

Register map
------------

Registers are 32 bits at word offsets. An access to any offset not listed is
unmapped. Reserved bits read as zero and ignore writes. Shadowed registers hold
a value that software writes, and the block uses the active copy, which is
loaded from the shadow by an apply. Reads of a shadowed register return the
shadow.

Register access
~~~~~~~~~~~~~~~

Every access, read or write, takes exactly one wait state. ``s_apb_pready`` is
low in the first cycle of the access phase and high in the second, so a
transfer with its setup phase takes three cycles. The first cycle of the access
phase is the access cycle. A write changes the register at the end of the
access cycle, and a read returns the register as it is in the access cycle.
``s_apb_prdata``, ``s_apb_pslverr`` and ``s_apb_pready`` are driven from flops
with no path from an APB input. ``s_apb_prdata`` and ``s_apb_pslverr`` are
valid in the cycle in which ``s_apb_pready`` is high. ``s_apb_prdata`` is zero
for a write, and ``s_apb_pslverr`` is low in every other cycle. An access takes
effect once, in its access cycle. Every timing rule in this document that
names the cycle of an access phase means its access cycle.

Register access errors
~~~~~~~~~~~~~~~~~~~~~~

PSLVERR is raised, and the access has no effect, whatever its strobes, for an
access to an unmapped offset, a write to a read-only register, and, once ``LOCK`` is set, a write to a
shadowed register, to a mark register (``MARK0``, ``MARK1``, ``MARK_CFG``), to
a power timing register (``T_PD`` to ``T_XS_DLL``), to ``APPLY`` or to ``LOCK``. Reads never fail at a mapped
offset.

Control and status
~~~~~~~~~~~~~~~~~~

=======  ==============  ======  ===========================================
offset   name            access  fields
=======  ==============  ======  ===========================================
0x000    CTRL            RW      0 ENABLE (reset 0)
0x004    APPLY           WO      0 MAP, 1 TIMING, 2 TRACKER (reads as 0)
0x008    LOCK            RW      0 LOCK, set only, cleared by reset
0x00C    STATUS          RO      see below
0x010    IRQ_STATUS      W1C     see below
0x014    IRQ_MASK        RW      same bits as IRQ_STATUS, 1 masks (reset all 1)
0x018    VERSION         RO      0x0001_0000
0x01C    BUILD           RO      3:0 subchannels, 7:4 ranks, 15:8 banks/rank
0x020    ECC_CE0         CNT     corrected events, subchannel 0
0x024    ECC_UE0         CNT     uncorrectable events, subchannel 0
0x028    ECC_CE1         CNT     corrected events, subchannel 1
0x02C    ECC_UE1         CNT     uncorrectable events, subchannel 1
0x030    PHY_ERR0        CNT     PHY read errors, subchannel 0
0x034    PHY_ERR1        CNT     PHY read errors, subchannel 1
=======  ==============  ======  ===========================================

CNT counters are 32-bit, saturate at all ones, are not changed by a read, and
are cleared by a write of any value. A counter cleared in the cycle in which an
event reaches it reads 1, and an IRQ_STATUS bit cleared in that cycle stays set.
The cycle in which an ECC event reaches the registers is given in `ECC event
timing`_. The counters of subchannel 1 read as zero in the reduced build.

STATUS:

===  ==================  ===================================================
bit  name                meaning
===  ==================  ===================================================
0    INIT_DONE0          subchannel 0 init done
1    INIT_DONE1          subchannel 1 init done (1 in the reduced build)
2    MAP_PENDING         a map apply waits for quiescence
3    TIMING_PENDING      a timing apply waits for quiescence
4    MAP_REFUSED         the last map apply was refused (invalid map)
5    TIMING_REFUSED      the last timing apply was refused
6    QUIESCENT           no transaction is outstanding in any port or queue,
                         and every accepted write has reached the DRAM. A
                         burst whose response waits for RREADY or BREADY is
                         not outstanding.
7    READY               the ports accept requests
===  ==================  ===================================================

IRQ_STATUS (``irq`` is high while any unmasked bit is set):

===  ==============  =========================================================
bit  name            set by
===  ==============  =========================================================
0    ECC_CE          a corrected ECC event
1    ECC_UE          an uncorrectable ECC event
2    PHY_ERR0        a PHY read error on subchannel 0
3    PHY_ERR1        a PHY read error on subchannel 1
4    APPLY_REFUSED   a refused apply
8    RH_HEAVY        a sub-bank entered HEAVY by spill
9    RH_FAIL_CLOSED  the tracker failed closed (refused apply or parity)
10   RH_PARITY       a tracker word was read with a parity error
11   THROTTLE        a port entered the throttled state
12   ECC_EC          an erasure-corrected ECC event
13   MARK_AUTO       a device marked automatically
14   LOG_OVERFLOW    ``LOG_STATUS.OVERFLOW`` set
15   SCRUB_PASS      a patrol scrub pass completed on either subchannel
===  ==============  =========================================================

Bits that are not listed are reserved.

Apply
~~~~~

A write of 1 to ``APPLY.MAP`` or ``APPLY.TIMING`` requests an apply of that
group and sets its pending bit. ``APPLY.TRACKER`` does not wait for
quiescence (see `Tracker apply`_). While any apply is pending, the ports accept no
new AR or AW. The apply takes place in the first cycle in which the block is
quiescent, and then the pending bit clears and the ports accept requests again.
An invalid map is refused at that point: the active map stays, ``MAP_REFUSED``
and ``IRQ_STATUS.APPLY_REFUSED`` are set. A valid apply clears its refused bit.
Timing values are checked as follows: every ``T_`` value must be at least 1,
WL 4 to 16 and RL at least 2, ``T_REFI`` and ``T_REFI2`` at least 64,
``REF_CTRL.POSTPONE`` and ``REF_CTRL.PULLIN`` 1 to 4 in normal mode and 1 to 8
in fine-granularity mode, and the refresh interval must hold one refresh with
the closes of the banks that it refreshes. With

.. code-block:: text

   T_PDX   = max(T_PD, T_CPDED) + T_XP
   T_CLOSE = T_PDX + max(T_RAS, T_WR, T_RTP) + T_RP + 16
   T_SB    = max(T_RFCSB, max(T_RAS, T_WR, T_RTP) + T_RP) + 32

that is ``T_REFI`` at least ``T_RFC1`` + T_CLOSE in normal mode, ``T_REFI2``
at least ``T_RFC1`` + T_CLOSE in fine-granularity mode without same-bank
refresh, and ``T_REFI2`` at least T_PDX + 4 T_SB with same-bank refresh. A
REFSB at its postponement bound blocks ACT only to the banks of its own index,
so the banks of the next index can be opened while it waits. T_SB gives each
REFSB of a set the close of those banks or ``T_RFCSB`` after the REFSB before
it, whichever is longer, and 32 cycles for the precharges of the target banks
of both ranks in the row slot and the issue pipeline. An apply that enters same-bank refresh from another
mode needs ``T_REFI2`` at least T_PDX + max(``T_RFC1`` + 32, T_SB) + 3 T_SB,
because its first REFSB can wait ``T_RFC1`` for the last REFAB, and an apply
that leaves same-bank refresh needs ``T_REFI2`` at least T_PDX + 4 T_SB too,
because a set in progress is completed at that interval (see `Refresh`_). The
interval must also be at least ``T_XS`` + 16, so that the
first refresh after a self-refresh exit issues within two intervals. Each
timing value in these sums is the larger of its active and
its new value, because a command issued before the apply keeps its old
constraint. The power timing values (see `Power (direct)`_) are those in force
in the cycle of the check. They take effect at once and are not checked, so a
write that raises them must keep this rule for the active timing. A
write to a shadow while its apply is pending changes the shadow and is taken
by that apply.

The cycles of an apply are counted from the access cycle of the write to
``APPLY`` (cycle a). Let q be the first cycle after a in which
``STATUS.QUIESCENT`` is 1. For an idle block, q is cycle a + 1. The apply
takes place in cycle q. Its pending bit reads 1 in cycles a + 1 to
q + 1, and the ports accept no AR or AW in these cycles. The shadow values are
checked, and copied to the active registers when valid, in cycle q + 1. From
cycle q + 2 the new values are in force, the pending bit reads 0, the refused
bit shows the result and the ports accept requests again. After a refused
apply, ``IRQ_STATUS.APPLY_REFUSED`` reads 1 from cycle q + 2.

A command is on ``m_phyS_cmd0`` in the cycle after the one in which the
controller chose it. For a timing apply, every command on ``m_phyS_cmd0`` up to
cycle q + 2 was chosen under the old values, and every command from cycle q + 3
on is chosen under the new values, except the REFSB that complete a set in
progress (see `Refresh`_). When q is a + 1, the last command chosen
under the old values is on the pins in cycle a + 3, and the new values take
effect at the pins in cycle a + 4.

Address map (shadowed, group MAP)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ========  ==========================================  ====================
offset   name      fields                                      reset
=======  ========  ==========================================  ====================
0x040    MAP_CFG   4:0 ROW_BITS, 8 TWO_RANKS, 14:12 COL_LOW    16, 1 (reduced 0), 3
0x044    MAP_XOR0  15:0 SUB mask, 31:16 RANK mask              0
0x048    MAP_XOR1  15:0 BG0 mask, 31:16 BG1 mask               0
0x04C    MAP_XOR2  15:0 BG2 mask, 31:16 BANK0 mask             0
0x050    MAP_XOR3  15:0 BANK1 mask                             0
=======  ========  ==========================================  ====================

Timing (shadowed, group TIMING)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every timing value is a count of controller cycles. A constraint of value N
between a first command in cycle a and a second command in cycle b is met when
b - a is at least N. A constraint between two commands on either side of a
timing apply uses the value in force at the first command. The reset values
are the test configuration of `Test configuration`_.

======  ========  =====  ================================================  =====
offset  name      width  constraint                                        reset
======  ========  =====  ================================================  =====
0x080   T_RCD     8      ACT to RD, RDA, WR, WRA of the bank               5
0x084   T_RP      8      PRE to ACT of the bank, PREAB to ACT of the rank  6
0x088   T_RAS     8      ACT to PRE of the bank                            11
0x08C   T_RC      8      ACT to ACT of the bank                            16
0x090   T_RRD_S   8      ACT to ACT, same rank, other bank group           1
0x094   T_RRD_L   8      ACT to ACT, same rank and bank group              2
0x098   T_CCD_S   8      CAS to CAS of one type, same rank, other group    1
0x09C   T_CCD_L   8      CAS to CAS of one type, same rank and group       2
0x0A0   T_FAW     8      first to fifth ACT of a rank                      4
0x0A4   T_WTR_S   8      WR to RD, same rank, other bank group             7
0x0A8   T_WTR_L   8      WR to RD, same rank and bank group                10
0x0AC   T_RTW     8      RD to WR, any rank                                2
0x0B0   T_RTP     8      RD to PRE of the bank                             3
0x0B4   T_WR      8      WR to PRE of the bank                             17
0x0B8   T_RANK    8      CAS to CAS of another rank                        2
0x0BC   T_RFC1    10     REFAB to ACT or refresh of the rank               95
0x0C0   T_RFCSB   10     REFSB to ACT of a refreshed bank, and to REFSB    42
0x0C4   T_REFI    16     refresh interval, normal mode                     1248
0x0C8   T_REFI2   16     refresh interval, fine-granularity mode           624
0x0CC   REF_CTRL  -      0 FGR, 1 SB_EN, 7:4 POSTPONE, 11:8 PULLIN         0x443
0x0D0   LAT       -      5:0 RL, 13:8 WL                                   0x80A
======  ========  =====  ================================================  =====

An auto-precharge (RDA, WRA) precharges the bank as a PRE would in the first
cycle that ``T_RTP`` or ``T_WR`` and ``T_RAS`` allow, so the next ACT to the
bank needs ``T_RTP + T_RP`` cycles after an RDA, ``T_WR + T_RP`` after a WRA,
and both ``T_RC`` and ``T_RAS + T_RP`` after the previous ACT.

A REFAB needs every bank of its rank precharged for ``T_RP``. A REFSB needs the
banks of its index in every bank group precharged for ``T_RP``.

Refresh is described in `Refresh`_.

Scheduler, page policy and quality of service (direct)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers take effect at once and are not locked.

=======  ============  ==================================================  ===========
offset   name          fields                                              reset
=======  ============  ==================================================  ===========
0x100    SCHED_WM      5:0 HIGH, 13:8 LOW write-queue watermarks           24, 8
0x104    AGE_CAP       15:0 scheduler age cap in cycles                    256
0x108    INS_AGE_CAP   15:0 insertion age cap in cycles                    128
0x10C    RANK_RUN      7:0 column commands before a rank switch            16
0x110    PORT_CAP      6:0 RD entries, 13:8 WR entries per port            32, 16
0x114    PAGE          1:0 POLICY, 31:16 IDLE_CLOSE cycles                 0, 64
0x118    QOS_MAP       2 bits per AxQOS value, value q at bits 2q+1:2q     0xFFAA5500
0x11C    THROTTLE      15:0 INTERVAL, 19:16 FORCE (one bit per port)       16, 0
=======  ============  ==================================================  ===========

PAGE.POLICY is 0 for adaptive, 1 for open page and 2 for closed page (every CAS
with auto-precharge, except the merge read of a partial write and column commands
to a row claimed for the other kind, see Quality of service). The merge read is
a plain RD, so that its WRA finds the row open, and a partial write dropped
after an uncorrectable merge read leaves its row open until the next PRE.
Value 3 behaves as 0.

Tracker, mitigation and metering (shadowed, group TRACKER)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ============  ===============================================  ===========
offset   name          fields                                           reset
=======  ============  ===============================================  ===========
0x140    RH_CFG        1:0 RADIUS (blast radius, 1 or 2)                1
0x144    RH_THRESH     12:0 T (threshold), 28:16 L (spill limit)        4096, 2048
0x148    RH_PROB       15:0 PROB (sampling probability, PROB / 65536)   0x0800
0x14C    RH_SEED       31:0 LFSR seed                                   0x2545_F491
0x150    RH_WINDOW     15:0 REFS (refreshes per window, normal mode)    8192
0x154    METER_IVL     23:0 metering interval in cycles                 0x01_0000
0x158    METER_BUDGET  15:0 mitigation ACTs per port and interval       0 (off)
=======  ============  ===============================================  ===========

The tracker group is applied by ``APPLY.TRACKER`` without waiting for
quiescence (see `Tracker apply`_). A tracker configuration is valid when all of
the following hold, where p = PROB / 65536:

* T is at least 32 (the two PROB rules below allow no smaller T).
* L is at least 1 and at most T / 2 (rounded down).
* RADIUS is 1 or 2.
* PROB · T is at least 2^19, so that (1 - p)^T is below e^-8.
* PROB is at most 16,384 (p at most 1/4), so that sampling adds at most one
  mitigation ACT per demand ACT at radius 2.
* SEED is not zero.
* REFS is at least 4.
* METER_IVL is at least 16.

The reset values form a valid configuration, and T and L follow the rule of
`Choosing T and L`_ for the test configuration. PROB_DEFAULT, the probability
used when the tracker fails closed, is the reset value of ``RH_PROB`` (0x0800).

Tracker status, telemetry and error injection (direct)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ================  ======  ==============================================
offset   name              access  fields
=======  ================  ======  ==============================================
0x160    RH_STATUS         RO      0 FAIL_CLOSED, 1 TRACKER_REFUSED,
                                   7:4 THROTTLED (one bit per port)
0x164    RH_INJECT         WO      0 CFG_PARITY, 1 WORD_PARITY0, 2 WORD_PARITY1
0x180    RH_MIT_COUNT      CNT     mitigations raised by a count trigger
0x184    RH_MIT_SAMPLE     CNT     mitigations raised by a sample
0x188    RH_MIT_ACTS       CNT     mitigation ACTs issued
0x18C    RH_TO_HEAVY       CNT     sub-banks entering HEAVY by spill
0x190    RH_HEAVY_WINDOWS  CNT     HEAVY windows ended, one at the first ACT to
                                   a HEAVY sub-bank (stored or fresh) after one
                                   or more boundaries, however many passed. A
                                   window that ended before a fresh HEAVY event
                                   and was not yet counted is not counted.
0x194    RH_TO_LIGHT       CNT     sub-banks returning to LIGHT from HEAVY or
                                   OVERLAP
0x198    RH_ACT_STALLS     CNT     cycles in which a bank with queued demand work
                                   was closed to demand ACT by mitigation
0x19C    RH_THROTTLES      CNT     a port entering the throttled state
0x1A0    RH_PARITY_ERRS    CNT     tracker words read with a parity error
=======  ================  ======  ==============================================

Every counter sums both subchannels (an event in each subchannel in one cycle
adds 2). Every trigger counts once in ``RH_MIT_COUNT`` or ``RH_MIT_SAMPLE``,
a trigger that widens an entry included. No tracker register holds a row
address or any part of one.

``RH_INJECT`` is an error-injection register. A write of 1 to ``CFG_PARITY``
corrupts the stored parity of the active tracker configuration, which the
tracker then detects (see `Fail-closed operation`_). A write of 1 to
``WORD_PARITY0`` or ``WORD_PARITY1`` makes the next tracker word written back
in that subchannel carry a wrong parity in its header. Only the RAM copy is
corrupted, so the error is found by the next ACT to that sub-bank that issues
four or more cycles after the ACT that made the word (earlier ones are given
the word by forwarding, and their write-back replaces the bad copy). An
injected word whose sub-bank is made fresh before it is read is never found. ``RH_INJECT`` is refused with PSLVERR once
``LOCK`` is set.

Reliability (direct)
~~~~~~~~~~~~~~~~~~~~

These registers take effect at once. ``MARK0``, ``MARK1`` and ``MARK_CFG`` are
locked by ``LOCK``. Their behaviour is described in `Reliability`_.

=======  ===============  ======  ========================================  =====
offset   name             access  fields                                    reset
=======  ===============  ======  ========================================  =====
0x200    MARK0            RW      0 VALID and 7:4 DEVICE of rank 0,         0
                                  8 VALID and 15:12 DEVICE of rank 1,
                                  subchannel 0
0x204    MARK1            RW      as MARK0, subchannel 1                    0
0x208    MARK_CFG         RW      7:0 THRESHOLD (0 off)                     0
0x20C    ECC_EC0          CNT     erasure-corrected events, subchannel 0    0
0x210    ECC_EC1          CNT     erasure-corrected events, subchannel 1    0
0x214    LOG_STATUS       W1C     0 OVERFLOW, a write of 1 empties the log  0
0x220    LOG_FIRST_INFO   RO      first event (`Error log`_)                0
0x224    LOG_FIRST_ROW    RO      15:0 row of the first event               0
0x228    LOG_LATEST_INFO  RO      latest event                              0
0x22C    LOG_LATEST_ROW   RO      15:0 row of the latest event              0
0x240    SCRUB_CTRL       RW      0 ENABLE                                  0
0x244    SCRUB_INTERVAL   RW      23:0 cycles between scrub reads           16384
=======  ===============  ======  ========================================  =====

In the reduced build ``MARK1`` and ``ECC_EC1`` read as zero and ignore writes, as
do the rank 1 fields of ``MARK0``. These offsets stay mapped in both builds.

Power (direct)
~~~~~~~~~~~~~~

These registers take effect at once. ``T_PD`` to ``T_XS_DLL`` are locked by
``LOCK``. A new timing value is used from the next power command. Their
behaviour is described in `Power management`_.

=======  ===============  ======  ========================================  =====
offset   name             access  fields                                    reset
=======  ===============  ======  ========================================  =====
0x280    PM_CTRL          RW      0 PD_EN, 1 SR_EN                          0
0x284    PM_PD_IDLE       RW      15:0 idle cycles before power-down        256
0x288    PM_SR_IDLE       RW      23:0 idle cycles before self-refresh      16384
0x28C    PM_STATUS        RO      two bits per rank, see below              0
0x290    T_PD             RW      7:0 PDE to PDX                            3
0x294    T_XP             RW      7:0 PDX to any command                    3
0x298    T_CPDED          RW      7:0 PDE or SRE to the exit                2
0x29C    T_CSL            RW      7:0 SRE to SRX                            4
0x2A0    T_XS             RW      9:0 SRX to a row command                  98
0x2A4    T_XS_DLL         RW      11:0 SRX to a column command              256
0x2C0    PM_PD_ENTRIES    CNT     PDE commands                              0
0x2C4    PM_SR_ENTRIES    CNT     SRE commands                              0
0x2C8    PM_PD_CYCLES     CNT     rank cycles in power-down                 0
0x2CC    PM_SR_CYCLES     CNT     rank cycles in self-refresh               0
0x2D0    PM_OFF_QUEUE     CNT     cycles with the queue group gated         0
0x2D4    PM_OFF_SCHED     CNT     cycles with the scheduler group gated     0
0x2D8    PM_OFF_TRACKER   CNT     cycles with the tracker group gated       0
0x2DC    PM_OFF_ECC       CNT     cycles with the ECC group gated           0
=======  ===============  ======  ========================================  =====

``PM_STATUS`` holds the state of rank r of subchannel s in bits 4s+2r+1 to
4s+2r, coded 0 active, 1 power-down and 2 self-refresh. A read returns the
state of its access cycle.

Every counter sums all ranks and both subchannels, so a rank cycle counter can
add up to four in one cycle. A command on ``m_phyS_cmd0`` in cycle t, and a
state or a gated group in cycle t, is counted for an APB read whose access
cycle is t + 1 or later. The power group raises no interrupt.

In the reduced build the fields of subchannel 1 and of rank 1 read as zero.

Rowhammer tracking
------------------

Each subchannel counts every ACT that it issues and refreshes the neighbours
of rows that are activated too often. The tracking unit is the sub-bank: rank,
bank group, bank and the two sub-bank bits of the row (row bits ROWS-1 and
ROWS-2, where ROWS is ``MAP_CFG.ROW_BITS``). A subchannel has 256 sub-banks
(2 ranks, 32 banks, 4 sub-banks) in the full build and 32 in the reduced
build. Within its sub-bank a row is identified by its ROWS-2 low bits, its tag.

Counting
~~~~~~~~

Each sub-bank holds a table of 24 entries (tag and count), a spill count S
and a mode (LIGHT, HEAVY or OVERLAP). An entry with count 0 is free. Every ACT
issued on ``m_phyS_cmd0``, demand and mitigation alike, updates the table of
its sub-bank in issue order, as follows:

1. Hit: an entry holds the row's tag with a count above 0. Its count
   increments.
2. Miss with a free entry: the free entry with the lowest index takes the tag
   with count 1.
3. Miss with a full table: every count decrements and S increments, except in
   HEAVY mode, where S does not change. The row is not entered.

The row's estimate is its count plus S after the update, or S for a row that
is not in the table. When the estimate reaches T, the row triggers a
mitigation and its entry is freed (count 0). Because L is at most T / 2, only
a hit can trigger.

When S reaches L in LIGHT or OVERLAP mode, the sub-bank enters HEAVY mode and
S is held at L. A sub-bank whose S is above L when it is touched (after L was
lowered by an apply) also enters HEAVY with S set to L. An S equal to a
lowered L changes nothing until the next spill.

Sampling
~~~~~~~~

Each subchannel has a 32-bit LFSR with the polynomial
x^32 + x^22 + x^2 + x + 1. One step shifts the state left by one bit and
feeds bit 31 XOR bit 21 XOR bit 1 XOR bit 0 into bit 0. Every ACT that updates
a table advances the LFSR by 32 steps, whatever its mode or kind, after using
the state that it found. A demand ACT is sampled when its sub-bank's mode after
the update is HEAVY or OVERLAP (or the tracker has failed closed) and the low
16 bits of that state are below PROB (PROB_DEFAULT when failed closed). A
sampled row triggers a mitigation, and its table entry is left unchanged. An
ACT that both reaches T and is sampled raises one mitigation, counted as a
count trigger. Mitigation ACTs are counted but never sampled.

The LFSR of subchannel 0 is loaded with ``RH_SEED`` and that of subchannel 1
with ``RH_SEED`` rotated left by 16 bits, at reset and at every accepted
tracker apply.

Windows
~~~~~~~

The tracker assumes that the DRAM refreshes every row of a rank once per
window of ``RH_WINDOW.REFS`` refreshes in normal mode and twice that number in
fine-granularity mode (a set of four REFSB counts as one refresh). Windows of a
rank are counted from init done, so a window boundary of the rank falls after
every REFS (or 2 · REFS) refreshes of that rank. The testbench's device
refreshes row r of every bank at refresh number (r mod N) of each window, where
N is the window's length in refreshes.

Boundaries are applied lazily. A sub-bank's table is updated only by its own
ACTs, and each sub-bank keeps an age: the number of boundaries of its rank
since its table was last updated, saturating at 2. On the first ACT after one
or more boundaries the table is reset before the update (every entry free and
S = 0), and the mode changes by age:

=========  =================  ==================
mode       age 1              age 2 or more
=========  =================  ==================
LIGHT      LIGHT              LIGHT
HEAVY      OVERLAP            LIGHT
OVERLAP    LIGHT              LIGHT
=========  =================  ==================

OVERLAP counts exactly as LIGHT and samples as HEAVY. A sub-bank that reaches
L in OVERLAP returns to HEAVY. Heavy mode therefore retires only after a full
window of fresh counting beside sampling. The age is kept in flops instead of a
window tag in the table, because a tag of a few bits would make a sub-bank
left untouched for a whole tag period look current.

Fresh and lost state
~~~~~~~~~~~~~~~~~~~~

Reset makes every sub-bank a fresh LIGHT sub-bank (empty table, S = 0, age 0),
because reset reinitializes the DRAM and every later ACT is counted. The
following events make sub-banks fresh HEAVY (empty table, S = 0, mode HEAVY,
age 0), to which the window rules then apply as to any HEAVY sub-bank:

* self-refresh exit (every sub-bank of that subchannel);
* a map apply that changes ``MAP_CFG.ROW_BITS`` or ``MAP_CFG.TWO_RANKS``
  (every sub-bank);
* a tracker apply that lowers T, raises RADIUS or changes REFS, and a timing
  apply that changes ``REF_CTRL.FGR`` (every sub-bank);
* a parity error in the sub-bank's stored state (that sub-bank).

Such an event sets the age to 0, also when a window tick arrives in the same
cycle, and a sub-bank made fresh HEAVY by a parity error is updated with age
0.

Any other accepted tracker apply (a higher T, a new L, PROB or SEED, or the
metering registers) keeps every table, S, mode and age.

A map apply that keeps ``MAP_CFG.ROW_BITS`` and ``MAP_CFG.TWO_RANKS`` (new XOR
masks or a new ``COL_LOW``) keeps every tracker word, because the tracker counts
activations of DRAM rows, whose rank, bank and sub-bank geometry such an apply
does not change. So the map that software programs at boot does not make the
sub-banks HEAVY.

Mitigation
~~~~~~~~~~

A mitigation of row R refreshes its victims, the rows R - RADIUS to
R + RADIUS other than R that lie inside the bank (0 to 2^ROWS - 1), by an ACT
of each victim followed by a PRE of the bank. Victims are served in ascending
row order.

Each bank has a mitigation queue of four entries. An entry holds the aggressor
row R and the port charged (see `Metering`_). The entry in service, the head of the queue, also
holds a victim range (low and high row), in which R is skipped while it lies in
the range. The range is formed from R with the active RADIUS and ROWS when the
entry becomes the head, so a tracker apply that changes RADIUS while an entry
waits applies to that entry. A trigger raised by a demand ACT
takes a new entry at the tail of its bank's queue. A trigger raised by a
mitigation ACT (of the head entry) takes no entry.
It widens the head entry's range to include the new row's victims, and clears
the skip when R lies within RADIUS of the new row. Mitigation ACTs therefore never need
room and are never stalled. The head entry retires when its range is exhausted,
its bank is precharged and no ACT of its own is still being counted.

A bank whose queue holds an entry takes no demand ACT and no demand column
command. If it is open, it is closed as soon as its timers allow (a demand
column command already in the issue register completes first). It then issues
its victims' ACT and PRE pairs, each as soon as its timers allow. A demand ACT
to a bank is also held while the free entries of its queue are fewer than the
demand ACTs to that bank whose counting is not yet complete plus one, so that
every trigger finds room. Nothing is ever dropped.

The row slot takes, in order: a refresh at its postponement bound, a PREAB
for a refresh, the PREs that close the banks of a REFSB at its bound, the PREs
of banks whose queue holds an entry, mitigation ACTs, precharges and
activates for demand entries, and refresh pull-in. A refresh at its bound
blocks mitigation ACTs to its target banks as it blocks demand ACTs.

Mitigation ACTs are taken in request order. A bank joins the back of the
order when its empty queue takes an entry, and again with each of its
mitigation ACTs. Two banks that join in one cycle are ordered by bank index.
The mitigation ACT of a cycle goes to the bank that is first in the order
among those whose head entry has a victim left and whose ACT timing is met.

Bounds
~~~~~~

Protected bound. Let a victim row's aggressor count be the number of ACTs,
demand and mitigation, to the rows within RADIUS of it in its bank since the
victim was last refreshed, by the window sweep or by an ACT of its own. While
the sub-banks of its aggressors are LIGHT or OVERLAP, no victim's aggressor
count reaches 4 · RADIUS · (T + 4). The reason is that each aggressor is
counted exactly (count plus S is never below its true count) from a boundary
or from its last trigger, a victim's interval between two sweep refreshes
contains one boundary, and an aggressor therefore triggers by its 2T-th ACT
since the victim's last refresh. Its victims are then refreshed before its
bank takes another demand ACT. The slack of eight ACTs per aggressor covers
demand ACTs still being counted when the trigger is raised (possible only when
``T_RC`` is below 5) and mitigation ACTs that entries ahead in the queue make
to the aggressor itself.

Escape bound. In a HEAVY or OVERLAP sub-bank, each demand ACT is sampled with
probability p independently of the others, so a row receives n demand ACTs in
a row without being sampled with probability (1 - p)^n, at most e^-8 for
n = T in a valid configuration. Mitigation ACTs are counted but not sampled;
in a HEAVY sub-bank whose table is overwhelmed their counts can be decremented
away, so their disturbance of the next rows out is bounded only by the
sampling rate (at most 2 · RADIUS · p mitigation ACTs per demand ACT).

Mitigation bound. The PRE of an entry's last victim issues at most B_MIT
cycles after the ACT that raised its trigger, with

  B_MIT = 8 + T_WR + T_RAS + T_RP + V · D + R

  D = T_RC + T_RAS + T_RP + 2 + 4 · N_MIT + 2 · H

  H = ⌈N_MIT · T_RRD_L / 4⌉ · T_FAW + N_MIT · T_RRD_L · (T_RRD_S + T_RRD_L)

where V is the number of victim rows served by its bank from that ACT to the
entry's retirement (of entries ahead of it and its own, widening included),
N_MIT the largest number of banks of the subchannel with mitigation work in
that time, and R the cost of refresh. Each REFAB of the bank's rank in that
time adds 2 · (T_RFC1 + T_RP + T_RAS + T_WR + 8) + T_FAW to R, each REFSB
of the bank's index adds 2 · (4 · T_RFCSB + T_RP + T_RAS + T_WR + 8) + T_FAW,
and each PREAB of the bank's rank for a refresh at its postponement bound
adds 2 · (T_RP + T_RAS + T_WR + 8) + T_FAW.
Every other REFAB, REFSB or PREAB of the subchannel adds 3 + T_RRD_S +
T_RRD_L + T_FAW, and every PRE that closes a bank for a REFSB at its bound
adds 1. The timing values are those programmed, in controller
cycles, and T_RRD_S is at least 1.

The bound follows from the order of the row slot and the request order among
banks. Take one mitigation ACT of a bank X in rank K and bank group G, and
the ACT of X before it. For the first victim of an entry, the constant term
covers the closing of X after its demand use instead. Write N for N_MIT.

* Own timing. X is precharged as soon as ``T_RAS`` allows. Only a refresh
  command at its bound, a PREAB, the PRE of a bank for a REFSB at its bound,
  or the PRE of another bank with mitigation work can take the row slot ahead
  of it. No ACT issues while such a PRE is
  ready, so no bank opens meanwhile and at most N - 1 of them go first. X's
  own timing is met ``T_RP`` after its PRE, and not before ``T_RC`` after its
  previous ACT. Call that cycle t0.
* Rank timing. From t0, X is held only by ``T_RRD_S``, ``T_RRD_L`` and
  ``T_FAW`` of rank K, or by a refresh. An ACT to rank K after t0 is either
  the mitigation ACT of a bank ahead of X in the request order, or a pass. At
  most N - 1 banks are ahead, because each moves behind X with its ACT. A pass
  needs a cycle in which X is held and the passing bank is not. ``T_RRD_S``
  and ``T_FAW`` hold every bank of rank K alike, so a pass to rank K lies
  within ``T_RRD_L`` of an ACT to group G. After t0 only banks ahead make ACTs
  to group G, because a bank of group G behind X is held exactly as X is.
  Counting the last ACT to G before t0, there are at most N such windows,
  each with at most ``T_RRD_L`` - 1 passes. With X's own ACT, rank K takes at
  most N · ``T_RRD_L`` ACTs from t0. Each of them waits for rank timing at
  most ``T_RRD_S`` + ``T_RRD_L`` after the ACT before it and at most
  ``T_FAW`` after the fourth before it, so X is held by rank timing for at
  most H cycles.
* Row slot. In a cycle in which X is not held, its ACT issues unless a
  refresh command at its bound, a PREAB, the PRE of a bank for a REFSB at its
  bound (counted in R), a mitigation ACT of a bank ahead or the PRE of a bank
  with mitigation work takes the row slot. Every PRE of mitigation work
  closes a bank that was open at t0 (at most N - 1), that a bank ahead opened
  (at most N - 1), or that a pass opened. A pass takes the row slot in a
  cycle in which X is held, so there are no more passes than held cycles.
  Demand commands come after mitigation ACTs in the row slot and never take
  it while X can issue.

D adds these up: the own timing, 4 · N for the PREs and ACTs counted by N,
the held cycles and as many PREs of passes (2 · H), and 2 for the issue
register cycle of X's own PRE and the cycle of X's own widening trigger, in
which X is not offered. A refresh of X's rank or of X's index holds X through
the closing of its banks and tRFC. The banks that pass X during that time can
fill the four-activate window, which costs one more ``T_FAW`` after it, and
their PREs are again no more than its cycles. Any other refresh command or
PREAB takes the row slot for one cycle and masks the ACTs of its rank in the
next, in which one bank can pass X, take one ACT of rank K and later one PRE.

With ``T_FAW`` long against ``T_RRD_S``, the four-activate window sets the
pace. Banks of one rank that all wait for mitigation ACTs then take them at
four per ``T_FAW``, so a bank behind k others of its rank waits about
(k + 1) · ``T_FAW`` / 4 cycles for each victim, which the ``T_FAW`` part of
H covers. With round-robin order instead of the request order no bound
followed at all, because a bank that ``T_RRD_L`` or ``T_FAW`` held back at
its turn could be passed by every other bank again.

Choosing T and L
~~~~~~~~~~~~~~~~

T and L are chosen from the window length and the ACT rate so that benign
traffic leaves every sub-bank LIGHT and raises no trigger.

An ACT adds at most one to the sum of its table's counts, and a spill takes 24
from it (every entry is live when a spill happens). A sub-bank that receives A
ACTs in a window therefore spills at most A / 25 times in that window, in any
order of rows. Let W be the window length in cycles (``REFS`` · ``T_REFI`` in
normal mode, 2 · ``REFS`` · ``T_REFI2`` in fine-granularity mode) and R the ACT
rate of a subchannel per cycle, which is at most 1 because the row slot takes
one row command per cycle. Traffic that an address map spreads evenly over the
256 sub-banks of a subchannel (uniform random addresses, for example) gives
each sub-bank about W · R / 256 ACTs per window. L is chosen as

  L ≥ 1.25 · W · R / (256 · 25), that is L ≥ W / 5120 at R = 1,

where the factor 1.25 covers the spread of the ACT counts over sub-banks and
windows. Traffic confined to fewer sub-banks gives each of them more ACTs,
and L must then grow in proportion. T is at least 2L, the validity rule. In a LIGHT sub-bank S is below L,
so a row with at most T - L ACTs in a window has an estimate below T and never
triggers. With T = 2L that is L ACTs per row and window.

The protected bound that remains is the one of `Bounds`_: an aggressor
triggers by its 2T-th ACT since its victim's last refresh, and no victim's
aggressor count reaches 4 · RADIUS · (T + 4).

=======================================  =====================================
figure                                   test configuration
=======================================  =====================================
W (8,192 refreshes of ``T_REFI`` 1,248)   10,223,616 cycles (32 ms)
W / 5120                                 1,997
L (reset)                                2,048
T (reset)                                4,096
ACTs per row and window without trigger  2,048
aggressor ACTs before its trigger        8,192 (2T)
victim bound at RADIUS 1                 16,400
=======================================  =====================================

In the reduced build a subchannel has 32 sub-banks and at most half an ACT
per cycle (8 banks at ``T_RC`` 16). The rule then asks for L of at least
1.25 · W · 0.5 / (32 · 25) = 7,987 and T of at least 15,974, beyond the 13-bit
fields of ``RH_THRESH`` and of the table's counts. The reduced build keeps the
reset values of the full build, so uniform random traffic at its highest ACT
rate (up to 6,389 spills per sub-bank and window) can take sub-banks to HEAVY
within a window.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A demand ACT and a mitigation to one bank: the mitigation wins, and the bank
  takes no demand ACT until its queue is empty.
* A trigger while the bank's queue is full: a demand-raised trigger cannot
  meet a full queue because of the hold rule above. A mitigation-raised
  trigger widens the head entry.
* A refresh at its bound with a full mitigation queue: the refresh issues
  first (its banks are precharged for it), and the mitigation resumes after
  tRFC. The refresh adds to the mitigation bound as above.
* A tracker apply while ACTs are being counted: each ACT is counted under the
  configuration that is active in the cycle its update is made. An apply that
  makes sub-banks fresh HEAVY discards the update of an ACT made in the apply's
  cycle, and a trigger it raised stands.
* Two ACTs to one sub-bank in consecutive cycles are counted in issue order
  like any others.

Tracker apply
~~~~~~~~~~~~~

A write of 1 to ``APPLY.TRACKER`` checks the tracker group's shadows. A valid
configuration becomes active in the second cycle after the write, without
waiting for quiescence, clears ``RH_STATUS.TRACKER_REFUSED`` and
``RH_STATUS.FAIL_CLOSED``, and reloads the LFSRs. An ACT updated in the cycle
of the reload samples with the new seed. An invalid configuration is
refused: the active configuration stays, ``TRACKER_REFUSED``, ``FAIL_CLOSED``
and ``IRQ_STATUS.APPLY_REFUSED`` and ``IRQ_STATUS.RH_FAIL_CLOSED`` are set,
and every sub-bank of both subchannels becomes fresh HEAVY. The status bits,
the LFSR reload and the fresh HEAVY state of a refused apply or of an apply
that lowers T, raises RADIUS or changes REFS all take effect in that second
cycle. A configuration parity error injected by a write to ``RH_INJECT`` takes
effect in the second cycle after that write as well.

Fail-closed operation
~~~~~~~~~~~~~~~~~~~~~

The active tracker configuration carries a parity bit that is checked every
cycle. A parity error, like a refused apply, sets ``RH_STATUS.FAIL_CLOSED``,
sets ``IRQ_STATUS.RH_FAIL_CLOSED`` and makes every sub-bank fresh HEAVY. While
``FAIL_CLOSED`` is set, every demand ACT in every sub-bank is sampled at
PROB_DEFAULT, whatever its mode, and counting continues under the active
configuration. The reset value is used because after a parity error the
active PROB cannot be trusted. Only an accepted tracker apply clears ``FAIL_CLOSED``, after
which the sub-banks retire through OVERLAP as usual.

Metering
~~~~~~~~

Defense work is charged to the port that caused it. A count trigger is
charged to the port of the demand ACT that raised it, because a row reaches T
only through at least T - L ACTs of its own. A sampled trigger is charged to
the port that has been making the sub-bank's spills, because spills make a
sub-bank HEAVY and sampling is the cost of HEAVY mode. The port of a demand
ACT is the port of the request that the row picker activated for, and a scrub
read counts as port 0.

Each sub-bank keeps a spill vote of a port P and a lead N from 0 to 7. A
demand ACT whose row misses a full table (a spill, or in HEAVY mode the same
miss, which leaves S unchanged) updates the vote of its sub-bank before its
trigger is decided. An ACT of port P raises N by one, and N stays at 7. An
ACT of another port lowers N by one while N is above 0, and at N = 0 makes
its own port P with N = 1. A sampled trigger that is not also a count trigger
is charged to P after that update if N is above 0, and to the port of its own
ACT if N is 0. The entry of a trigger keeps that port, and every mitigation
ACT of the entry is charged to it. A trigger raised by a mitigation ACT takes
no entry and charges nothing.

Reset sets N to 0 in every sub-bank. Every event that makes every sub-bank of
a subchannel fresh HEAVY (see `Fresh and lost state`_, and also a refused
apply and a configuration parity error) sets N to 0 in those sub-banks. It
wins over the update of an ACT in its cycle, and the trigger of that ACT
keeps the port it was given. Window boundaries, a parity error in one
sub-bank's stored state, the other applies and mitigation ACTs leave the
vote unchanged.

In a sub-bank under a many-sided attack the attacker's rows miss the full
table, while a benign row that is used often keeps its entry, so the benign
port's sampled ACTs are charged to the attacker, also when the attacker's
ACTs close the benign row and it is activated again.

Each port has a charge counter that clears at the start of every metering interval of
``METER_IVL`` cycles. While ``METER_BUDGET`` is not zero, a port whose charge
exceeds the budget is throttled until the interval ends: it admits at most one
line request per ``THROTTLE.INTERVAL`` cycles, as a port forced by
``THROTTLE.FORCE``. A throttle in force lasts to the end of its interval, also
when an apply sets ``METER_BUDGET`` to 0. Each entry into the throttled state
increments ``RH_THROTTLES`` and sets ``IRQ_STATUS.THROTTLE``. Throttling never
changes what the tracker counts or mitigates.

Intervals are counted from reset. An ACT is charged in the cycle in which it
is on ``m_phyS_cmd0``, and a port whose charge exceeds the budget in cycle n
is throttled from cycle n + 1 to the last cycle of the interval.

In a throttled span of D cycles (from cycle n + 1 to the end of the interval)
at most ceil(D / I) line requests of the port pass its throttle point, where I
is ``THROTTLE.INTERVAL`` (0 acts as 1). The first can pass in cycle n + 1 if
at least I cycles have passed since the port's previous line request, and each
later one no sooner than I cycles after the one before. Line requests that
passed the throttle point before cycle n + 1 are not held back and still
reach the subchannel queues. The port keeps accepting bursts on AR and AW
while it has room (64 reads and 32 writes), so the lines of bursts accepted in
a span can exceed ceil(D / I) by the lines that the port holds ahead of its
throttle point at the end of the span. A read burst leaves the port's table
when its last beat enters the R output buffer of three bursts, and a write
burst when its B is loaded. With RREADY or BREADY held low a port therefore
accepts up to 67 read and 33 write bursts that have no response yet. A new
``METER_IVL`` ends the current interval once its cycle count reaches the new
value. ``RH_STATUS.THROTTLED`` shows the metered state only, not
``THROTTLE.FORCE``.

Refresh
-------

Each rank of each subchannel owes one refresh per interval. The interval is
``T_REFI`` in normal mode and ``T_REFI2`` in fine-granularity mode
(``REF_CTRL.FGR``), divided by the rate that ``temp_rate`` selects (see
`Clock, reset and miscellaneous`_). In normal mode each refresh is a REFAB. In
fine-granularity mode with ``REF_CTRL.SB_EN`` set, each refresh is a set of
four REFSB, one for each bank index, issued in index order 0 to 3, and
otherwise a REFAB. Outside same-bank mode a REFSB is issued only to complete a
set that was in progress at a timing apply.

Let D(t) be the number of intervals that have ended by cycle t since init done
(or since the rank's last SRX, see `Power management`_), and R(t) the
refreshes issued since then (a complete set of four REFSB counts as one). A
rank must always have D(t) - R(t) at most ``REF_CTRL.POSTPONE`` and R(t) - D(t)
at most ``REF_CTRL.PULLIN``. ``POSTPONE`` and ``PULLIN`` must be 1 to 4 in
normal mode and 1 to 8 in fine-granularity mode. A refresh that has reached
its postponement bound blocks ACT to its target banks until it issues. For a
REFAB these are the banks of the rank, and for a REFSB the banks of its
index. The precharges that close them go ahead of mitigation commands in the
row slot.

A timing apply carries each rank's D(t) - R(t) over, converted at two
fine-granularity refreshes per normal refresh when it changes
``REF_CTRL.FGR`` (a debt rounded up, a credit rounded down). A debt of 5
fine-granularity refreshes becomes 3 normal ones, for example, and a credit of
3 becomes 1. The interval in progress ends at its old length. A refresh
command counts under the mode in which the controller chose it, and every
command on ``m_phyS_cmd0`` up to cycle q + 2 of `Apply`_ was chosen before the
new values were in force.

A same-bank set in progress at a timing apply is always completed in index
order, and after an apply that leaves same-bank refresh its rank keeps
fine-granularity refresh (intervals of the ``T_REFI2`` in force, its units and
REFSB), owes the remaining REFSB at once while its pull-in allows, and takes
the new mode in the cycle in which its REFSB of index 3 is on
``m_phyS_cmd0``, where the interval in progress ends at its old length. These REFSB are owed refreshes,
not urgent ones, so they block no ACT unless the rank is at its postponement
bound. A refused apply leaves the refresh state as it was.

Only an apply that lowers ``POSTPONE`` or ``PULLIN`` or changes ``FGR`` can
leave a balance outside the bounds, either in the first cycle of the new
values or in the cycle in which the rank takes the new mode. While a rank's
balance lies outside the new POSTPONE or PULLIN, its refreshes are urgent, or
its pull-in stops, until it is back inside. Until the first interval end at
which it lies inside, its D(t) - R(t) is at most the larger of ``POSTPONE``
and one above its lowest value since that cycle, because an interval can end
before the urgent refresh completes. Its R(t) - D(t) is at most the larger of
``PULLIN`` and its value in that cycle, and a later apply in this time does
not start the count again.

Nominal refresh mode and ``SB_EN`` are chosen in the test configuration so that
the sequential read target can be met (the reset value of ``REF_CTRL`` selects
fine granularity with same-bank refresh).

Power management
----------------

Each rank of each subchannel is in one of three states: active, power-down or
self-refresh. Power-down is precharge power-down, entered by PDE and left by
PDX. Self-refresh is entered by SRE and left by SRX, and a subchannel enters
it with both of its ranks. Every bank of a rank is closed when it enters
either state. A rank in power-down or self-refresh takes no command other than
its own exit. Power commands use the row slot (``m_phyS_cmd0``, phase 0), and
a subchannel issues at most one of them per cycle.

A rank is in power-down from the cycle in which its PDE is on
``m_phyS_cmd0`` up to the cycle before its PDX, and likewise in self-refresh
from its SRE up to the cycle before its SRX. ``PM_STATUS`` shows these states.

Entry and exit
~~~~~~~~~~~~~~

A rank wakes when it has queued demand work (port reads and writes, merge reads
and scrub reads), a queued mitigation or a mitigation ACT still being counted,
or an owed refresh. A rank that has had no such wake condition for
``PM_PD_IDLE`` cycles while ``PM_CTRL.PD_EN`` is set enters power-down. Its
open banks are closed first, as the idle timer of the page policy would close
them, also under the open-page policy. The rank leaves power-down as soon as it wakes, as soon as
``PD_EN`` is cleared, and when its subchannel enters self-refresh.

A subchannel enters self-refresh when ``PM_CTRL.SR_EN`` is set and neither of
its ranks has had demand or mitigation work for ``PM_SR_IDLE`` cycles. An owed
refresh does not reset this idle time, but it delays the SRE of its rank until
the refresh has issued, so a rank never enters self-refresh with a refresh
owed. A rank in power-down leaves it with PDX and enters self-refresh with SRE
after ``T_XP``. Both ranks leave self-refresh when either of them has demand
or mitigation work, or when ``SR_EN`` is cleared. A rank whose subchannel
leaves the self-refresh condition before the rank has issued its SRE stays
active.

The exact conditions, and their cycle timing, are those of the ``lh_pm`` unit
in the architecture document. At the ports, the timing rules below hold for
every power command.

Timing
~~~~~~

Each constraint is a minimum cycle distance between two commands to the same
rank on ``m_phyS_cmd0`` or ``m_phyS_cmd1``, as for the other timing registers.
A register value of 0 acts as 1.

=====================================  ==========================================
from, to                               minimum distance
=====================================  ==========================================
PDE to PDX                             max(``T_PD``, ``T_CPDED``)
SRE to SRX                             max(``T_CSL``, ``T_CPDED``)
PDX to any command                     ``T_XP``
SRX to a row command                   ``T_XS``
SRX to RD, RDA, WR or WRA              max(``T_XS``, ``T_XS_DLL``)
PRE or PREAB to PDE or SRE             ``T_RP``, for every bank of the rank
REFAB to PDE or SRE                    ``T_RFC1``
REFSB to PDE or SRE                    ``T_RFCSB``
=====================================  ==========================================

The last three rows are the readiness of the rank for a REFAB. They also cover
the DDR5 delays from a read or write to power-down entry, because the PRE that
closes the bank already waits ``T_RTP`` or ``T_WR``. ``T_XP`` is rounded for a
row command and also applies to column commands, which lose one cycle by it.
The DRAM clock keeps running in self-refresh, so the clock-stop delays of DDR5
do not apply.

Refresh, scrub and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~

Refresh stops while a rank is in self-refresh, where the DRAM refreshes
itself. The SRX restarts the refresh accounting of the rank as init done does,
so D(t) and R(t) of `Refresh`_ count from the SRX, and a same-bank refresh
set starts again at bank index 0. A rank in power-down is
woken by an owed refresh, so power-down does not change the refresh rules.

The patrol scrub of a subchannel pauses while every rank of the subchannel is
in power-down or self-refresh (see `Patrol scrub`_).

Self-refresh exit makes every sub-bank of the subchannel fresh HEAVY (see
`Fresh and lost state`_), in the cycle in which an SRX of the subchannel is on
``m_phyS_cmd0``. An SRX does this whether the other rank is still in
self-refresh or not.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A request that arrives for a rank in power-down waits for the PDX and
  ``T_XP``. One that arrives for a subchannel in self-refresh waits for the SRX
  and ``T_XS``, and its column command for ``T_XS_DLL``.
* A request that arrives while a PDE or SRE is already on its way does not
  stop it. The rank enters the state and leaves it as soon as the timing
  allows.
* A refresh at its postponement bound, mitigation, and a power command: the
  refresh and its precharge-all go first, then mitigation, then the power
  command. Neither of the first two can meet an entry of the same rank,
  because they wake it.
* A reset in any state returns every rank to active with no exit command,
  because reset reinitializes the DRAM.

Clock gating
~~~~~~~~~~~~

Each subchannel has four clock-gate groups (queue, scheduler, tracker and ECC).
A group is clocked in every cycle in which it holds work or can accept an input,
so clock gating is not visible at the ports. ``cg_test_en`` opens every gate.
The ``PM_OFF_`` counters give the number of cycles in which each group was
gated.

Reliability
-----------

Device marking
~~~~~~~~~~~~~~

Each rank of each subchannel has a mark, a valid bit and a device index, in
``MARK0`` (subchannel 0) and ``MARK1`` (subchannel 1). A mark is in force when
its VALID bit is set and its DEVICE is 0 to 9. A mark with DEVICE 10 to 15 is
held as written and has no effect on decoding. Reads of a rank with a mark in
force are decoded with that device as an erasure (see `Error correction`_).

Software sets or clears a mark by writing the register. A burst seen on
``m_phyS_rdata`` in the write's access cycle or later is decoded
with the new mark, and an earlier burst with the old one. The outcome of a
burst, and with it the response, counters, ``IRQ_STATUS`` bits, automatic
marking count and log record of the burst, follows the mark with which it was
decoded, also when the mark changes while the burst is in the decoder. Once
``LOCK`` is set,
writes to ``MARK0``, ``MARK1`` and ``MARK_CFG`` are refused.

A device is also marked automatically. For every rank and device of each
subchannel an 8-bit counter counts the corrected bursts (outcome corrected, not
erasure-corrected) located on that device, and stops at 255. When
``MARK_CFG.THRESHOLD`` is not zero and a corrected burst brings its counter to
exactly THRESHOLD, and its rank has no mark in force, the rank's mark is set to
VALID with that device and ``IRQ_STATUS.MARK_AUTO`` is set. The counting and
marking work whether ``LOCK`` is set or not. The mark is made in the event
cycle of the burst that reached the threshold, so a burst seen on
``m_phyS_rdata`` three or more cycles after that burst is decoded with the new
mark and a burst one or two cycles after it with the old one. An automatic mark
never replaces a mark in force. When software writes the ``MARK`` register of
that subchannel in the event cycle, the write takes effect, the automatic mark
is not made and ``MARK_AUTO`` is not set. THRESHOLD 0, the reset value, turns
automatic marking off. Every accepted write to ``MARK_CFG`` clears all
counters, and a corrected burst whose event cycle is the cycle of that write is
not counted. Software that wants errors to age out
rewrites ``MARK_CFG`` periodically. Reset clears the counters
and the marks.

Patrol scrub
~~~~~~~~~~~~

Each subchannel has a patrol scrub that reads every line of the subchannel in
turn, corrects it and writes correctable lines back. It runs while
``SCRUB_CTRL.ENABLE`` and ``CTRL.ENABLE`` are set, the subchannel's init done is
high and no apply is pending.

The scrub visits line index i from 0 to N-1, where N is 2^(BG + 2 + 7 + RK +
ROWS) with BG, RK and ROWS as in `Capacity and DECERR`_. Line i is the DRAM
location with column i[6:0], bank i[8:7], bank group the next BG bits, rank the
next RK bits and row the remaining ROWS bits. Because the address map is a
bijection, a pass visits every line of the configured capacity once. After line
N-1 the pass is complete, ``IRQ_STATUS.SCRUB_PASS`` is set and the next pass
starts at line 0. The scrub starts at line 0 after reset, when
``SCRUB_CTRL.ENABLE`` changes from 0 to 1 and when a map apply changes
``MAP_CFG``.

A scrub read is requested ``SCRUB_INTERVAL`` cycles after the previous one (an
interval of 0 acts as 1), or when the previous line has completed, whichever is
later. A line has completed when its read has returned and its write-back, if
it has one, has been inserted or dropped. A pass therefore takes at least N
times the interval, which sets the scrub period. The scrub has at most one line
outstanding per subchannel. Its read
is an ordinary entry of the read queue with the lowest class. While it waits,
no port read is inserted into that subchannel, and it enters the queue in the
first cycle in which the queue has a free entry. It counts against no port cap.
Once queued it obeys the ordering rules and the age cap like any read.

The outcome of the scrub read decides what happens to the line.

=================  ============================================================
outcome            action
=================  ============================================================
clean              none
corrected          the corrected line is written back as a full-line write
erasure-corrected  the corrected line is written back as a full-line write
uncorrectable      no write-back, the line keeps its data and check bits
=================  ============================================================

A scrub read is counted and logged like any other read (see `Error
correction`_). The write-back is an entry of the write queue with the lowest
class. While it waits, no port write is inserted into that subchannel, and it
enters the queue in the first cycle in which the queue has a free entry.

A scrub write-back never overwrites a port write. It is dropped if a port write
to the same line issues (WR or WRA) between the scrub read's insertion into the
read queue and the write-back's WR. A port write inserted after the write-back
issues after it, so it is never lost. A dropped write-back has no effect, and
the line keeps the port write's data with its own check bits. The scrub may
drop a write-back whenever a port write to the line issued after the scrub read
was inserted, even if it issued before the scrub read's RD.

The scrub changes no data that a port can read. A line that it corrects reads
the same data before and after, and a later read of it is clean unless a new
error has appeared.

The scrub pauses while its subchannel is in power-down or self-refresh. While
paused it requests no line and its interval count stands still, so a pause
lengthens the period by its duration. A line already requested completes
normally. Clearing ``SCRUB_CTRL.ENABLE`` stops new requests in the same way.

DRAM contents are undefined after reset, so lines that were never written
decode as uncorrectable. Software must write every line of the capacity before
it enables the scrub, or the scrub will count and log those lines.

Error log
~~~~~~~~~

The error log keeps the first and the latest ECC event of the block since it was
last cleared. It is a RAS record for privileged software. It holds DRAM
addresses, so it is kept apart from the telemetry counters, and the integrator
must place the register block where only privileged software can reach it
(``s_apb_pprot`` is not checked).

Every corrected, erasure-corrected and uncorrectable read burst is an event,
whatever its source. Reads completed by a PHY read error are not events.

Each record is two registers. A record whose TYPE is 0 is empty.

``LOG_FIRST_INFO`` and ``LOG_LATEST_INFO``:

=======  ========  ============================================================
bits     field     meaning
=======  ========  ============================================================
1:0      TYPE      0 empty, 1 corrected, 2 erasure-corrected, 3 uncorrectable
3:2      SOURCE    0 demand read, 1 merge read of a partial write, 2 scrub read
4        SUB       subchannel
5        RANK      rank
11:8     DEVICE    the device corrected (types 1 and 2), or for type 3 the
                   marked device when a mark was in force and 15 otherwise
14:12    BG        bank group
17:16    BANK      bank within the group
30:24    COL       column (line within the row)
=======  ========  ============================================================

``LOG_FIRST_ROW`` and ``LOG_LATEST_ROW`` hold the row in bits 15:0.

An event that finds the first record empty is written to it. Every event is
written to the latest record, so the first event after a clear is in both.
Events of both subchannels in one cycle are taken in subchannel order, 0 first.
``LOG_STATUS.OVERFLOW`` is set by the third and every later event since the
last clear, because each of them overwrites a latest record that is not also
the first, and ``IRQ_STATUS.LOG_OVERFLOW`` is set in the cycle OVERFLOW changes
from 0 to 1. A write with bit 0 set to ``LOG_STATUS`` empties both records and
clears OVERFLOW. An event whose event cycle is the cycle of that write is
recorded after the clear.

ECC event timing
~~~~~~~~~~~~~~~~

Every latency of the error path is counted from a cycle seen at the ports: the
cycle t in which ``m_phyS_rdata_valid`` is high with the burst of a read, or the
access cycle w of an APB access. The event of a burst seen in cycle t reaches the
counters (``ECC_CE``, ``ECC_UE``, ``ECC_EC`` and the automatic marking counts),
``IRQ_STATUS``, the marks and the log in cycle t + 3, its event cycle, and they
hold it from cycle t + 4.

==============================  ============================================================
cause                           effect
==============================  ============================================================
burst seen in cycle t           decoded with the marks written in access cycles t
                                or earlier and the automatic marks of bursts seen in cycle
                                t - 3 or earlier
burst seen in cycle t           event cycle t + 3, counted, logged and its ``IRQ_STATUS``
                                bits set there, and an automatic mark made there
``MARK0`` or ``MARK1`` written  decodes bursts seen in cycle w or later, read back from
in cycle w                      cycle w + 1
counter written (cleared),      applied in cycle w ahead of the events of that cycle, so
``IRQ_STATUS`` bit cleared,     the events of bursts seen in cycle w - 3 or later come after
log cleared or ``MARK_CFG``     it and those of bursts seen in cycle w - 4 or earlier before
written in cycle w              it
register read in cycle w        returns the events of bursts seen in cycle w - 4 or earlier
==============================  ============================================================

Within a cycle, the register write of that cycle is taken first and the events
then in subchannel order, 0 first.

Test configuration
------------------

The test configuration is DDR5 at 5,120 MT/s (nCK = 0.390625 ns, eight nCK per
controller cycle) with 16 Gb x4 devices. The register reset values above are
computed from it by the rounding rule that follows.

A command in slot 0 of cycle n is at nCK 8n and a command in slot 1 at nCK
8n + 4. A constraint of T nCK from a first command at phase p1 to a second at
phase p2 needs a cycle distance of ceil((T + p1 - p2) / 8):

=====================  =======================  ===================
first command slot     second command slot      cycles
=====================  =======================  ===================
row (phase 0)          row (phase 0)            ceil(T / 8)
row (phase 0)          column (phase 4)         ceil((T - 4) / 8)
column (phase 4)       row (phase 0)            ceil((T + 4) / 8)
column (phase 4)       column (phase 4)         ceil(T / 8)
=====================  =======================  ===================

For example RD to PRE loses four nCK, so tRTP of 20 nCK takes 3 cycles.

===========  =====================================  ========  ======
parameter    DRAM value                             nCK       cycles
===========  =====================================  ========  ======
tRCD         16 ns                                  41        5
tRP          16 ns                                  41        6
tRAS         32 ns                                  82        11
tRC          48 ns                                  123       16
tRRD_S       8 nCK                                  8         1
tRRD_L       max(8 nCK, 5 ns)                       13        2
tCCD_S       8 nCK                                  8         1
tCCD_L       max(8 nCK, 5 ns)                       13        2
tFAW         32 nCK                                 32        4
WR to RD S   CWL + 8 + max(4 nCK, 2.5 ns)           55        7
WR to RD L   CWL + 8 + max(16 nCK, 10 ns)           74        10
RD to WR     CL + 8 + 2 - CWL                       12        2
tRTP         max(12 nCK, 7.5 ns)                    20        3
WR to PRE    CWL + 8 + tWR (30 ns)                  125       17
rank switch  8 + 2                                  10        2
tRFC1        295 ns                                 756       95
tRFCsb       130 ns                                 333       42
tREFI        3.9 us                                 9984      1248
tREFI2       1.95 us                                4992      624
tPD          max(7.5 ns, 8 nCK)                     20        3
tXP          max(7.5 ns, 8 nCK)                     20        3
tCPDED       max(5 ns, 8 nCK)                       13        2
tCSL         10 ns                                  26        4
tXS          tRFC1 + 10 ns                          781       98
tXS_DLL      tDLLK                                  2048      256
===========  =====================================  ========  ======

tPD is the DDR5 counterpart of tCKE, the shortest stay in power-down. tCSL is
the shortest stay in self-refresh. Every power command is in the row slot, so
each of these values is rounded as row to row, except tXS_DLL, which ends at
a column command and is rounded as row to column.

CL is 42 nCK and CWL is 40 nCK. The device model in the testbench checks each
constraint in nCK from the phase tags, so a wrongly rounded register is seen as
a violation. Tests shorten ``T_REFI`` and ``T_REFI2`` where they need many
intervals in a short run.
