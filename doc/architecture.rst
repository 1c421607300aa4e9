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
lh_ecc          2      RS(10,8) encoder and decoder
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
``wr_data`` in cycle n+1, and the WDB slot is free from cycle n+2.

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
port keeps credits so that every map request has room in its VOQ when it
returns.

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
write queue index and uncorrectable flag.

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
``lh_map``. Reads take a ROB slot in AR order as they are split, so a line is
never issued without a place for its data. R reads the ROB. It starts a burst
only when every line of the burst holds a ROB slot, except the port's oldest
undelivered burst, whose missing lines are next in slot order. This avoids the
deadlock in which a younger burst holds the last slots of a bank while an older
burst of the same ID waits for them.

W beats are written into the WDB line that the splitter allocates for the
current line of the oldest write burst. The WDB is read when the line is
inserted. B responses are queued in AW order and leave when every line of the
burst is complete.

Scheduler (lh_sched)
--------------------

Insertion
~~~~~~~~~

The insertion stage takes at most one read and one write per cycle from the
four ports' VOQ heads. It chooses round robin within the highest waiting class.
A VOQ head that has waited ``INS_AGE_CAP`` cycles wins whatever its class. A
port with ``PORT_CAP`` entries of a queue gets no more until one leaves. The
write insertion of a cycle is ordered before its read insertion.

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
queued, or every one waits on a write), for an urgent write, or when a write has
passed the age cap. It ends at the low watermark, when no queued write has been
ready for 16 cycles while a read is ready, or when a read has passed the age
cap. In write mode a demand read may take the column slot in a cycle in which no
eligible write has its row open, because the writes then wait for row commands
and the bus would otherwise idle. Its readiness includes the write-to-read
turnaround, and the next write waits only ``T_RTW``.
When a read and a write are both past the age cap, the modes alternate in runs
of at most ``RANK_RUN`` CAS commands. The column picker stays on one rank while
it has ready CAS commands, and switches after ``RANK_RUN`` commands.

Row pick
~~~~~~~~

Row priority is: refresh at its postponement bound, precharges and activates
for demand entries in column priority order, refresh pull-in when idle. Further
requesters (mitigation, power-down and self-refresh) join this picker as they
are added. Readiness vectors are registered, so readiness is ANDed with masks
decoded from the issue register. A bank is closed in two steps: a registered
closing bit masks CAS readiness to the bank first, and the PRE issues no
earlier than the next cycle.

A bank is closed for a miss of the current mode only when no hit of either mode
is queued to its open row. A bank whose idle timer (``PAGE.IDLE_CLOSE``) has
expired is closed unless hits of the current mode are queued, or hits of the
other mode are queued and no miss of the current mode waits for the bank. The
open-page policy never closes on the idle timer.

Clock gating and reset
----------------------

Every clock-gate enable is the group's registered busy state ORed with every
input that it can accept in the same cycle, and with the active reset. A reset
of 16 cycles therefore clocks every gated flop.

Unit ports
----------

Subchannel-indexed vectors have ``LH_SUBCH`` slices, subchannel s in slice s.
Single-bit subchannel fields are one bit wide in both builds and zero in the
reduced build.

lh_map
~~~~~~

======================  =====  =====  ==============================================
port                    dir    width  meaning
======================  =====  =====  ==============================================
clk, rst_n              in     1
cfg_row_bits            in     5      active ``MAP_CFG.ROW_BITS``
cfg_two_ranks           in     1      active ``MAP_CFG.TWO_RANKS``
cfg_xor                 in     112    masks, 16 bits each, from bit 0: sub, rank,
                                      bg0, bg1, bg2, bank0, bank1
in_valid                in     1      a line address to decode
in_line                 in     34     line address (byte address bits 39:6)
out_valid               out    1      ``in_valid`` two cycles later
out_sub                 out    1      subchannel
out_addr                out    31     decoded address record
out_decerr              out    1      out of range (other outputs then unused)
======================  =====  =====  ==============================================

Each port has two ``lh_map`` instances, lane 0 for reads and lane 1 for
writes, so that it can split one read line and one write line in the same
cycle. On the ``lh_axi`` map ports, lane k is in slice k.

``lh_map_check`` is a combinational module with the same ``cfg_*`` inputs and
one output, ``valid``, that is high when the map is valid by the rule of the
interface specification.

lh_csr
~~~~~~

The register block has the APB port (``s_apb_*``) and the following.

=============================  =====  =====  =======================================
port                           dir    width  meaning
=============================  =====  =====  =======================================
clk, rst_n                     in     1
init_done                      in     SUB    per subchannel
quiescent                      in     1      no transaction in any port or queue
ecc_ce_event, ecc_ue_event     in     SUB    one-cycle pulses per event
phy_err_event                  in     SUB    one-cycle pulse per PHY read error
ctrl_enable                    out    1      ``CTRL.ENABLE``
apply_pending                  out    1      any apply waits (ports stop admitting)
irq                            out    1
cfg_map_row_bits               out    5      active map
cfg_map_two_ranks              out    1
cfg_map_xor                    out    112
cfg_t_rcd .. cfg_t_rank        out    8      active timing, one port per register:
                                             t_rcd, t_rp, t_ras, t_rc, t_rrd_s,
                                             t_rrd_l, t_ccd_s, t_ccd_l, t_faw,
                                             t_wtr_s, t_wtr_l, t_rtw, t_rtp, t_wr,
                                             t_rank
cfg_t_rfc1, cfg_t_rfcsb        out    10
cfg_t_refi, cfg_t_refi2        out    16
cfg_ref_fgr, cfg_ref_sb_en     out    1
cfg_ref_postpone               out    4
cfg_ref_pullin                 out    4
cfg_lat_rl, cfg_lat_wl         out    6
cfg_wm_high, cfg_wm_low        out    6
cfg_age_cap, cfg_ins_age_cap   out    16
cfg_rank_run                   out    8
cfg_port_cap_rd                out    7
cfg_port_cap_wr                out    6
cfg_page_policy                out    2
cfg_page_idle_close            out    16
cfg_qos_map                    out    32
cfg_throttle_interval          out    16
cfg_throttle_force             out    4
=============================  =====  =====  =======================================

Counters count an event in the cycle after its pulse. The apply takes place in
the cycle after ``quiescent`` is seen high with an apply pending, and the
active outputs change in the cycle after that.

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
idle                     out    1           both queues, the merge path and every
                                            written burst up to the PHY are empty
ecc_ce_event             out    1
ecc_ue_event             out    1
phy_err_event            out    1
=======================  =====  ==========  ========================================

The command words on ``m_phy_cmd0`` and ``m_phy_cmd1`` come straight from the
issue register, so cycle n of the PHY timing rules is the cycle in which the
issue register holds the command. ``idle`` counts every WR and WRA from the
issue register until its burst leaves on ``m_phy_wdata``, because the write
queue frees an entry at its WR and an apply must not change WL under data in
flight.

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
ref_due                out    RANKS       a refresh is owed (D - R at least 1)
ref_urgent             out    RANKS       D - R has reached POSTPONE
ref_pull_ok            out    RANKS       a pull-in is allowed (R - D below PULLIN)
ref_sb                 out    RANKS       the next refresh command is REFSB
ref_sb_bank            out    RANKS x 2   its bank index
ref_issue              in     RANKS       the scheduler issued that rank's command
window_tick            out    RANKS       one pulse per full refresh sweep
=====================  =====  ==========  ===========================================

A REFSB issue advances the bank index, and the fourth of a set counts as one
refresh. The scheduler issues a refresh when ``ref_due`` is set and the banks
are ready, takes it ahead of demand when ``ref_urgent`` is set, and may issue
one when only ``ref_pull_ok`` is set and the rank has no queued work.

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
rd_block               out    1      the scheduler must not issue RD or RDA
phy_err_event          out    1
=====================  =====  =====  ===============================================

lh_ecc
~~~~~~

=====================  =====  =====  ===============================================
port                   dir    width  meaning
=====================  =====  =====  ===============================================
clk, rst_n             in     1
wr_line_valid          in     1      merged write line, cycle n+2 after its WR
wr_line                in     512
enc_valid              out    1      one cycle later
enc_burst              out    640
rd_valid               in     1      from ``lh_phy``
rd_burst               in     640
rd_tag                 in     10
rd_phy_err             in     1
ret_*                  out    -      demand returns (as ``lh_subch``), two cycles
merge_valid            out    1      merge read returns, two cycles
merge_slot             out    5      write queue index
merge_data             out    512    corrected line
merge_err              out    1      uncorrectable
ce_event, ue_event     out    1      one pulse per corrected or uncorrectable read
=====================  =====  =====  ===============================================

Units not yet built
-------------------

The Rowhammer tracker (``lh_rh``), the mitigation queues with metering
(``lh_mit``), patrol scrub and erasure decoding in ``lh_ecc``, and the power
manager (``lh_pm``) are not built yet. The rules below are fixed already,
because the units that are built must leave room for them.

* The tracker's 32-bit LFSR advances 32 steps per tracked ACT through a fixed
  XOR matrix, so consecutive samples are independent. The C model uses the same
  matrix.
* Mitigation ACTs are counted by the tracker but never sampled. Their
  disturbance of the rows next to the victims is part of the heavy-mode escape
  bound, which limits the valid sampling probability.
* Every clock-gate enable includes the active reset (see above).
* The row picker takes mitigation, power-down and self-refresh commands as
  further requesters.
