Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. They worked concrete cases
through it and reported the faults that they could show. A second reading of
the plan added the cases numbered R1 to R6, case 13 was found in simulation of
the built design, and case 14 by reasoning about the mitigation bound. Cases
17 to 21 were found by a review of the refresh interval rule of case 16,
worked from the requirements and the specification alone, before its RTL was
final. Each
row gives the failing case, its severity, the fix, and the test or run that
covers it. A test named in a row that is marked planned belongs to a unit
that is not built yet, and the rule it checks is already in the
specification. A test marked failing is in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A port's ROB bank is full of ID A lines whose first line is late. A
       younger two-line burst of ID B gets a slot for its first line in the
       other bank, R starts it, and its second line never gets a slot, so R
       hangs in mid-burst.
     - hang
     - R starts a burst only when all its lines hold ROB slots, except the
       port's oldest undelivered burst.
     - ``lh_axi_rob_deadlock``
   * - 2
     - Row and column pickers read the same registered readiness, so a PRE to
       a bank and an RD to its open row issue in one cycle, or two CAS to one
       bank group issue one cycle apart under a two-cycle tCCD_L.
     - data corruption, timing violation
     - Readiness is masked by the commands in the issue register, and a
       registered closing bit masks CAS before a PRE issues.
     - ``subch_closes``, ``top_random`` and ``top_seq_bw`` with the device
       model's timing check
   * - 3
     - A refresh at its postponement bound needs its banks precharged, but
       demand ACTs keep opening them, so the refresh interval is exceeded.
     - data corruption
     - The target banks of a refresh at its bound take no ACT until it
       issues.
     - ``subch_ref_ab``, ``top_refresh`` with the device model's interval
       check
   * - 4
     - Three high-class ports keep their queues full and a low-class read is
       never inserted.
     - hang
     - VOQ heads older than the insertion age cap are granted round robin
       whatever their class, an aged miss closes its bank after
       ``AGED_ROW_CAS`` column commands to the open row, and the starvation
       bound covers VOQ head to issue.
     - ``top_qos_starve``. The bound is stated in the interface specification
       and checked for every request by ``lh_sched_starve_chk`` in the
       subchannel and top-level tests, but it is not proved. ``make formal``
       proves or searches its lemmas: the age order of the picks
       (``lh_sched_age_formal``), the turn of an aged read at the column
       picker (``lh_sched_col_formal``), the insertion of an aged port within
       four grants (``lh_sched_arb_formal``, and ``lh_sched_formal insert``
       to depth 20) and the run of column commands at a bank with an aged miss
       (``lh_sched_formal bypass``, to depth 20). Before the two rules above,
       the insertion and bypass tasks failed, on an aged head passed by aged
       heads of a higher class and on an aged miss passed by later hits while
       aged write hits held its row open.
   * - 5
     - Reset and every tracker or map apply made all sub-banks HEAVY, so
       benign traffic was sampled and mitigated.
     - missed target
     - Reset starts LIGHT. Only self-refresh exit, map apply, parity error and
       an apply that weakens protection make sub-banks HEAVY.
     - ``top_rh_benign`` from reset, ``lh_rh_cfg`` and ``lh_rh_clear`` for
       the applies that keep or clear counts; ``top_rh_thresholds`` (failing)
   * - 6
     - The spill count kept rising in HEAVY, every ACT triggered once it
       reached T, and mitigation ACTs triggered more mitigation.
     - hang, security hole
     - The spill count saturates at L, and L must be at most T/2.
     - ``lh_rh_spill``; ``top_rh_many`` (failing); ``make formal`` task
       ``lh_mit_formal bound``
   * - 7
     - At blast radius 2, a mitigation's own ACTs trigger further victims and
       overflow a queue of depth 4.
     - security hole, hang
     - The entry in service widens its victim range for triggers raised by
       its own ACTs.
     - ``top_rh_radius2`` (failing); ``make formal`` tasks
       ``lh_mit_formal bound`` and ``lh_mit_formal serve`` (failing)
   * - 8
     - A PHY return one cycle late makes every later read take the previous
       read's data with OKAY, and a merge read would corrupt DRAM.
     - data corruption
     - On any PHY read error every read in flight completes as uncorrectable,
       returns are discarded until the window drains, and reads resume.
     - ``top_phy_err``, ``subch_phy_err``
   * - 9
     - A write that leaves the queue without a CAS (dropped partial write or
       scrub write) never wakes the read that waits on it.
     - hang
     - A dropped write releases its dependents and urgency as its CAS would.
     - ordering model (``make model``), ``top_merge_ue``, ``subch_ue``; a
       scrub write-back is dropped before it enters the write queue, so no
       read can wait on it (``subch_scrub``)
   * - 10
     - After a reset in mid-traffic during tRFC or self-refresh, an AR in the
       first cycle after reset issues an ACT inside tRFC or to a DRAM in
       self-refresh.
     - data corruption
     - Ports stay not ready until init done and the enable bit, and reset
       implies DRAM reinitialization.
     - ``lh_axi_reset``, ``top_reset`` (self-refresh waits for the power
       manager)
   * - 11
     - Same-bank refresh credits at the tREFI rate and a window of half a
       sweep let a victim interval span three tracker windows.
     - security hole, data retention
     - Credits every tREFI2 in fine-granularity mode, REFsb only in that
       mode, and a window of one full sweep.
     - ``top_refresh``, ``subch_ref_ab`` and ``subch_ref_sb`` (the oracle
       run waits for the tracker)
   * - 12
     - One port writing new rows of one bank fills the write queue, write
       mode never ends, and a benign port keeps about 17% of its bandwidth.
     - missed target
     - Per-port occupancy caps, and write mode also ends when no queued write
       can issue while reads wait. In write mode a read takes the column slot
       while no write has its row open.
     - ``subch_wm_exit``
   * - 13
     - A same-bank refresh at its postponement bound holds the banks of its
       index, and row commands to the other banks of the rank fill the row
       slot. REFSB readiness is masked after every row command to the rank,
       which most likely keeps the refresh from issuing, and a held bank with
       mitigation work waits past one victim term of B_MIT (``top_rh_benign``, bank 20 of
       subchannel 1). Separately, ``lh_mit_chk`` took N_MIT from the cycle it
       checked, so banks that retired during a wait shrank the allowed time.
     - missed bound, late refresh; false failure
     - REFSB readiness is masked only by an ACT or PRE to its own bank index,
       or by another row command to the rank. The refreshes that now issue
       take the row slot ahead of mitigation, so B_MIT charges every other
       REFAB, REFSB or PREAB of the subchannel. The per-victim
       check takes N_MIT as the most banks with mitigation work since the
       last mitigation ACT, as the bound defines it.
     - ``subch_ref_busy_rank``, ``subch_mit_faw``, ``top_rh_refresh_bound``,
       ``top_rh_benign`` (failing, see the known issues)
   * - 14
     - With ``T_FAW`` 64 and the other timing at its reset values, 11 or more
       banks of one rank that all wait for mitigation ACTs take them at four
       per ``T_FAW``. A bank behind k others of its rank waits about
       (k + 1) · ``T_FAW`` / 4 cycles per victim, more than the victim term of
       B_MIT, which charged one ``T_FAW`` per victim and nothing for the PRE
       of a bank that passes.
     - missed bound
     - B_MIT counts the ACTs that rank timing lets through ahead of the bank
       from the request order, charges one ``T_FAW`` per four of them, and
       charges a PRE for every bank that passes. The arbitration is
       unchanged.
     - ``subch_mit_faw11``, ``subch_mit_faw16``; ``make formal`` tasks
       ``lh_mit_env contract`` and ``lh_mit_formal bound``, which prove the
       bound with the RTL of the row picker and bank timers for two banks with
       mitigation work at ``T_FAW`` 10 only, so not the case of this row
   * - 15
     - A timing apply in the middle of a same-bank set, even one of
       ``T_RCD`` alone, cleared the set's index, so the REFSB already issued
       did not count. With ``T_REFI2`` at four times ``T_RFCSB`` and an apply
       in every set, or with an apply after every REFSB of index 2, D - R
       passed ``POSTPONE`` and kept rising, the banks of index 3 got no
       refresh, and the bound relaxed after each apply let ``lh_ref_chk``
       accept it.
     - missed bound
     - A set in progress is always completed. An apply that keeps same-bank
       refresh continues it. After one that leaves same-bank refresh the
       rank keeps its old mode until its REFSB of index 3 and owes the rest
       of the set at due priority. The only allowance left is for a balance
       that lowered bounds or a change of ``FGR`` leave outside.
     - ``subch_ref_apply_refi4``, ``subch_ref_apply_chain``,
       ``subch_ref_apply_mode``, ``subch_ref_apply_keep``,
       ``subch_ref_apply_balance``
   * - 16
     - Same-bank refresh at ``POSTPONE`` 1 with ``T_REFI2`` four times
       ``T_RFCSB`` under traffic from every port. The REFSB of index 0 at its
       bound waits for ``T_WR`` of a write, demand ACTs open banks of indexes
       2 and 3 meanwhile, and they are held for ``T_RAS``, so the set cannot
       complete in the interval. An idle REFAB every 100 cycles against an
       interval of 64 (``T_RFC1`` above ``T_REFI``) was accepted as well.
     - missed bound
     - A timing apply is refused unless its interval holds the refresh and
       the closes of the banks that it refreshes (T_CLOSE and T_SB in the
       interface specification, Apply). A same-bank set at its bound still
       blocks ACT only to its current index, so the rule gives each of its
       four REFSB the close of a bank or ``T_RFCSB``, whichever is longer.
       Holding ACT off every remaining index instead cost the sequential and
       random bandwidth targets 7 and 11 points and delayed mitigations.
     - ``top_ref_bound_ab``, ``top_ref_bound_sb``, ``subch_ref_edge_ab``,
       ``subch_ref_edge_ab2``, ``subch_ref_edge_sb`` to
       ``subch_ref_edge_sb3``, ``a_check_interval_fits``
   * - 17
     - A timing apply lowers ``T_WR`` from 255 to 1 and ``T_REFI`` to 64 at
       ``POSTPONE`` 1, just after a write issued under the old ``T_WR``. The
       interval rule holds for the new values, but the PRE of that bank waits
       the old ``T_WR``, and two intervals end before the REFAB can issue.
     - missed bound
     - Each timing term of the interval rule is the larger of its active and
       its new value.
     - ``lh_csr`` (``test_interval_rule``), ``a_check_interval_fits``
   * - 18
     - An apply enters same-bank refresh from REFAB mode with ``T_RFC1``
       1023 and a short ``T_REFI2``. The first REFSB waits ``T_RFC1`` for
       the last REFAB, which the same-bank rule did not count.
     - missed bound
     - An apply into same-bank refresh needs ``T_REFI2`` at least
       T_PDX + max(``T_RFC1`` + 32, T_SB) + 3 T_SB.
     - ``lh_csr``, ``top_reduced_ref_apply_balance``
   * - 19
     - Full build, both ranks at their bound in one cycle in same-bank mode
       with every bank open. The PREs of one index take a row-slot cycle for
       each bank group of each rank, and mitigation commands, which went
       ahead of them, could hold the row slot for as long as mitigation work
       lasted.
     - missed bound
     - The PREs that close the banks of a REFSB at its bound go ahead of
       mitigation commands, and T_SB keeps 32 cycles for the 16 PREs of both
       ranks and the issue pipeline.
     - ``top_ref_bound_sb``, ``lh_sched_chk``
   * - 20
     - An apply leaves same-bank refresh with a set in progress and a
       ``T_REFI2`` that only the new mode's rule checked. The set is
       completed at intervals of that ``T_REFI2``, which cannot hold its
       remaining REFSB.
     - missed bound
     - An apply that leaves same-bank refresh also needs ``T_REFI2`` at
       least T_PDX + 4 T_SB.
     - ``lh_csr``
   * - 21
     - ``T_XS`` of 1023 against an interval of 64 at ``POSTPONE`` 1: after a
       self-refresh exit no refresh can issue before two intervals end.
     - missed bound
     - The refresh interval must also be at least ``T_XS`` + 16.
     - ``lh_csr`` (``test_interval_rule``)
   * - R1
     - Port 0 reads line A twice with one ID, first at a low class and then
       at a high class. A write from port 1 is inserted after both. The
       high-class read issues first and sees old data, the write issues, and
       the low-class read sees new data, so the master sees the line go
       backwards.
     - data corruption (ordering)
     - Reads to one line issue in insertion order, and an older read that
       holds back a younger one takes its class (ordering rule 6).
     - ordering model, ``top_same_id_line``
   * - R2
     - An urgent partial write forces write mode, but its merge read cannot
       issue while full-line writes from other ports keep restarting the
       write-to-read turnaround, so it and the read behind it wait as long
       as the writes continue.
     - hang
     - Until its merge data returns, the urgency of a partial write applies
       to its merge read and holds read mode. Only then does it force write
       mode (ordering rule 4). A partial write that is the oldest write
       presses for its merge read in the same way without being urgent.
     - ``subch_pw_urgency``, ``top_partial_urgent``,
       ``top_reduced_partial_urgent``
   * - R3
     - A single writing port can hold at most half the write queue, which is
       below the high watermark. With reads always present and no urgent
       write, write mode never starts, the WDB fills and the port stops.
     - hang
     - A write past the age cap starts write mode, a read past it ends write
       mode, and both waiting alternate in bounded runs.
     - ``subch_single_writer``, ``top_single_writer``
   * - R4
     - A reset while a subchannel is idle and gated leaves its gated flops
       unclocked, so the tracker keeps old state after reset.
     - data corruption, security hole
     - The active reset is ORed into every clock-gate enable, and reset must
       last 16 cycles.
     - planned with the power manager: reset of an idle, gated subchannel
   * - R5
     - The sampling LFSR steps one bit per ACT, so after a sample the next
       ACT is sampled with probability near one half. Samples come in runs,
       and the heavy-mode escape probability for 2,048 ACTs to one row is
       about e^-4 instead of e^-8.
     - security hole
     - The LFSR advances 32 steps per tracked ACT through a fixed XOR matrix,
       in the RTL and the C model alike.
     - ``lh_rh_random`` checks the 32-step LFSR against the reference model;
       ``top_rh_escape`` (failing)
   * - R6
     - Mitigation ACTs are sampled in heavy mode, so a sampled victim widens
       the range again and mitigation can walk to the edge of the bank, and
       no bound on mitigation time exists.
     - hang, missed bound
     - Mitigation ACTs are counted but never sampled. Their disturbance of the
       next rows is included in the heavy-mode escape bound.
     - ``lh_rh_random`` (mitigation ACTs never sampled); ``make formal``
       task ``lh_mit_formal bound``

Scheduler pick timing
---------------------

The change that made the column and row picks meet 320 MHz was planned first
and its plan was reviewed in the same way. The plan keeps the pick in one
cycle and orders every pair of queue entries from registered state, so that
bank readiness enters only the last AND-OR. The review found the rows below.
It also worked through a CAS and a PRE to one bank, two CAS commands to one
bank group at a ``T_CCD_L`` of two cycles, the hit count at a close and at an
ACT, and a refresh at its bound meeting a mitigation ACT, and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - Two reads are past the age cap. The older one is of class 0 and of
       the other rank, the younger one of class 3, of the preferred rank and
       of another bank group. The younger one issues first, because the age
       cap is only the first prefer level and the later levels still order
       aged entries. An aged entry can then wait longer than the
       specification allows. The pick before the change did the same.
     - starvation
     - Between two entries past the age cap, ``lh_sched_pick`` orders by
       age alone, so the later prefer levels order only entries that are not
       aged.
     - ``lh_sched_pick_chk`` on all five picks of every subchannel and
       top-level test: no winner while an older aged entry is a candidate of
       the same pick. A directed subchannel case with the two reads is not
       written.
   * - S2
     - ``RANK_RUN`` is lowered under traffic. The registered rank preference
       was formed against the old value, so the rank switch comes one CAS
       later than the specification's "take effect at once" allows. The
       registered end of a mode run lags in the same way.
     - missed target
     - Both registers are removed, and the compares with ``RANK_RUN`` are
       made after the run registers as before.
     - ``subch_*`` modes give the same logs as before the change; a
       ``RANK_RUN`` write under traffic is planned
   * - S3
     - A mode switch with a CAS in the same cycle could leave the
       registered end of a mode run one CAS off.
     - none
     - The mode run is cleared at a switch and the CAS of that cycle is not
       counted, so the registered value matched. The register is removed
       with S2.
     - none needed
   * - S4
     - The plan left out the winner step and undercounted the pair compares,
       so its area estimate was low.
     - cost
     - The figures are taken from synthesis instead: the five picks take
       108,182 cells where they took 26,291.
     - ``make synth-unit UNIT=lh_sched``

Map, port buffers and scheduler ownership
-----------------------------------------

A later review of main found the faults in the first rows below, and the
plan was changed for each. The changed plan was then read by one reviewer who
had no part in it and worked from the requirements and the changed plan
alone, and that reading found P1 to P5. Rows whose fix is marked not built
are changes of the scheduler that are specified in the plan but are not in
this release (see the known issues of the README).

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - M1
     - A port rereads a 16 MiB region in sequence. The map puts subchannel,
       bank group and bank in the lowest line bits, so nearly every line
       opens a row, and each row takes about 2,638 ACTs per 32 ms window.
       The 64 sub-banks of the region enter HEAVY at any T that the count
       field allows.
     - missed target
     - ``MAP_CFG.COL_LOW`` places 0 to 4 low column bits between the bank
       group bits and the bank bits (reset 3), so a stream visits each row
       for eight lines.
     - ``lh_map_full`` (every ``COL_LOW``), ``lh_rh_benign`` and
       ``top_rh_benign_acts_seqbw``; the region still reaches L in
       ``lh_rh_benign`` (failing)
   * - M2
     - With write insertion held, W stops once the four-line queue toward
       the map is full, so at most 11 of the 32 write data buffer lines
       ever hold data.
     - missed target
     - Every described line waits beside its slot in a queue as deep as
       the buffer, and W fills any described line.
     - ``lh_axi_wdb_stall``, cover point ``cp_wdb_full``
   * - M3
     - Lines held in the attacked subchannel fill that subchannel's ROB
       bank. The splitter waits for the smaller room of the two banks, so
       the port's reads to the other subchannel stop as well.
     - missed target
     - A read line waits only for room in the ROB bank of its own
       subchannel, and slots are still taken in AR order within each bank.
     - ``lh_axi_rob_sub`` (fails on the earlier splitter)
   * - M4
     - A row opened for an aged read miss is closed again when the bus
       turns to write mode and write hits fill the run while an aged write
       miss waits at the same bank, so the two aged misses take the bank in
       turn.
     - starvation
     - Built as the row claim instead of ownership (see C3).
     - none (see C3)
   * - M5
     - An aged write forces write mode for one command, so a port that
       writes one bank row after row pays a bus turn for every write.
     - missed target
     - An aged write holds write mode only to close its bank, to take its
       ACT and for a forced write run, and after every write ACT of a bank
       the next ACT is first offered to that bank's reads (interface
       specification, Quality of service). Built. The rest of the loss was
       write mode kept by the watermarks, mended as row M8.
     - ``top_rh_attack_bw_write`` and ``top_rh_benign_bw_write``
   * - M6
     - The starvation bound charges every entry ahead several full row
       cycles and bus turns, which gives 25 ms at the reset configuration.
     - unusable bound
     - The bound is to be restated per command cost and proved by
       composing the proved lemmas. Not built.
     - ``lh_sched_starve_chk`` checks the present formula
   * - M7
     - At ``T_RC`` 3, with ``T_RCD``, ``T_RAS``, ``T_RP`` and ``T_RTP`` of
       one cycle, the timing rules let a bank take an ACT every three
       cycles, but the block spaces them four apart.
     - missed figure
     - None yet. The timers count exactly. An entry learns that it is a
       row hit from the ACT in the issue register, so its RDA comes two
       cycles after the ACT, and the next ACT follows ``T_RTP`` + ``T_RP``
       later. Three cycles would need a row compare inside the column pick.
       This cause was found by reading the RTL and has not been confirmed
       by a run.
     - ``top_rh_back_to_back_trc3`` (failing), ``top_rh_back_to_back`` at
       ``T_RC`` 4
   * - M8
     - A port writes 28 rows of one bank and keeps its 16 queued writes
       between the watermarks. Write mode that was entered while no read
       waited is then kept by the watermark hysteresis (71% to 80% of
       cycles). Reads of other banks still issue in it, but a read miss of
       the written bank gets no ACT in write mode, so the benign port's
       reads of that bank wait until they pass ``AGE_CAP``, and its later
       reads of the same ID wait behind them in the ROB.
     - missed target
     - Write mode taken while no read waited is not kept between the
       watermarks once a read waits, as for an aged write (interface
       specification, Quality of service). Over seeds 1 to 8 the benign
       port keeps 95.1% to 96.8% at L 8, 89.5% to 93.4% at L 4 and 91.0%
       to 94.0% at L 4 under metering, against 74.4% to 80.2% at L 8 and
       68.9% to 78.3% at L 4 under metering before.
     - ``top_rh_attack_bw_write``, ``top_rh_benign_bw_write``
   * - M9
     - The benign port reads 16-line bursts beside a read attack on one
       bank. The rows that the port opens in the attacked bank take 1.5
       reads each instead of 8, and 73 of their 99 closes are
       auto-precharges, against none alone. Every further line of the row
       then needs an ACT behind the attacker and the mitigation, and the
       port's ROB fills behind it. The bank's page predictor is shared
       with the attacker's one-read rows, which is the likely reason. This
       has not been traced further.
     - lost bandwidth
     - None yet. The port keeps 90.8% (94.5% under metering), so the
       target is met, but its reads of the attacked bank wait 62 cycles
       in the read queue against 2 alone.
     - ``top_rh_attack_bw_seq``, ``top_rh_benign_bw_seq``
   * - P1
     - Software applies the map at boot. The apply clears every tracker
       valid bit, every sub-bank reads as HEAVY, and benign traffic gets
       mitigation pairs for two windows.
     - missed target
     - A map apply clears the tracker only when it changes
       ``MAP_CFG.ROW_BITS`` or ``MAP_CFG.TWO_RANKS``.
     - ``lh_csr``, ``lh_csr_reduced`` and ``top_rh_map_apply``
   * - P2
     - An aged read owns its bank, and a same-bank refresh reaches its
       bound. The closing bit masks the read's CAS while ownership forbids
       the PRE, so the refresh passes its bound.
     - hang, refresh violation
     - Refresh at its bound and mitigation pre-empt ownership, which is a
       token that survives the forced close. Not built, because ownership
       (M4) is not built.
     - none in this release
   * - P3
     - Four high-class partial writes hold all four merge lines, and an
       older aged partial write that owns the bank needs a merge line that
       frees only when the others open their rows.
     - hang
     - One merge line kept for the oldest partial write. Not built.
     - none in this release
   * - P4
     - A forced write run of "ready" writes to one bank holds one write,
       idles the bus waiting for the next row, or never ends as new writes
       join it.
     - missed target, starvation
     - The run starts when an aged write is a CAS candidate and covers the
       candidates of that cycle. It lasts while one of them is a row hit on a
       bank that is not closing or busy, so a CAS gap or bus turn does not
       end it and no ACT is waited for. It takes at most ``RANK_RUN`` + 1
       writes, and no write joins it after its start.
     - ``a_run_snapshot``, ``a_run_cap``, ``a_run_hits``, ``a_owed_match``
       and ``a_owed_act`` in ``lh_sched_chk``
   * - P5
     - A master sends W before AW while a map apply refuses AW and waits
       for empty queues, so W data with no descriptor holds the apply.
     - hang
     - The slot and its descriptor are allocated when the AW is split, and
       W fills only described lines (WREADY waits for AW). The earlier RTL
       already held WREADY until AW.
     - ``lh_axi_bursts``, ``lh_axi_wdb_stall``

Row claim
---------

Rows were closed before the column command they were opened for, and the
rows C1 to C3 below record the cases. The fix is the row claim of the
interface specification (Quality of service). Its plan was then read by a
reviewer who had no part in it, and that reading found C4 to C6.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - C1
     - Adaptive policy, ``PAGE.IDLE_CLOSE`` 1 and ``RANK_RUN`` 1. Once aged
       reads and aged writes both wait, the mode changes every few cycles,
       and the idle close shuts a row that still has hits of the other mode
       whenever a miss of the current mode waits at its bank. A row opened
       for one mode is closed in the other mode's run, and the two modes
       take each bank in turn.
     - livelock
     - A claimed row is not closed by the idle timer or by a miss of either
       mode.
     - ``subch_idle_close_run``
   * - C2
     - Every bank and bus timing register at 100. A run of 16 cycles is
       shorter than the 100 cycles from ACT to column command, so the same
       alternation as in C1 closes every row before its column command.
     - livelock
     - As C1.
     - ``subch_slow_timing``
   * - C3
     - An aged read and an aged write miss wait at one bank while hits of
       the other kind stream to each of their rows. The open row reaches
       the ``AGED_ROW_CAS`` limit before the column command it was opened
       for, and it is closed for the other aged miss.
     - starvation
     - While a row is claimed, the limit stops only the other kind, and no
       close acts on it until the claim ends.
     - ``subch_aged_pair_turn`` (fails on the RTL before the claim)
   * - C4
     - The release of a claim by a waiting aged miss read the queue views
       in the first cycle of the claim, when the opener still counted as a
       miss and no entry hit the new row. Every claim whose opener was aged
       ended at once, which left C3 in place.
     - livelock
     - Every release that reads the queue views waits for
       ``open_settled_reg``, the first cycle in which a close can be
       decided.
     - ``a_claim_match``, cover point ``cp_claim_aged_opener_cas`` (not
       yet counted)
   * - C5
     - A refresh at its bound or a mitigation close shuts a claimed row
       after it has taken its ``AGED_ROW_CAS`` run of the other kind. The
       reopened row can take that run again before the opener's column
       command, and no term of the starvation bound pays for the second
       run.
     - bound derivation
     - A claim token that survives the forced close (P2). The bank keeps
       its claim and its reached limit through the close, and its next
       ACT opens the claimed row again. A term in W cannot pay instead,
       because a bank meets one such close per refresh of its rank and
       each costs (``AGED_ROW_CAS`` + 3) S, 3,629 cycles at the reset
       values against a refresh interval of 624, so W would be undefined.
       With the token the refresh term R must also cover the reopening
       ACTs of the rank. A mitigation close comes only from the trigger of
       the row's own ACT (or, at ``T_RC`` below 5, of the ACT before it),
       three cycles after that ACT, so it never follows the run, but a reopened row in a HEAVY or OVERLAP sub-bank can be
       sampled and closed again, which the bound covers only in
       probability. Both gaps are stated in the interface specification
       (Starvation bound). Not built.
     - none in this release
   * - C6
     - The flop cost of the claim was counted for four per-bank registers
       instead of five.
     - cost
     - 321 flops per subchannel in the full build and 41 in the reduced
       build.
     - none needed

Charge of defense work
----------------------

Every mitigation ACT used to be charged to the port of the demand ACT that
raised its trigger. A benign port reading 16-line bursts whose row lay in the
sub-bank of a many-sided read attack (T 256, L 4, PROB 16,384, REFS 4) was
charged for 46 to 54 mitigation ACTs per measured window and throttled, and
kept 78.1% to 79.9% of its bandwidth. The attacker's spills had made the
sub-bank HEAVY, so the benign row's ACTs were sampled, and the attacker's
ACTs closed that row between its reads, so it was activated about six times
as often as alone. A first plan (Q4 below, a majority vote of all demand ACTs
of the sub-bank) was read by a reviewer who had no part in it, and that
reading found R1 to R4. The rule of the interface specification (Metering)
is Q5.

.. list-table::
   :header-rows: 1
   :widths: 4 36 60

   * - #
     - charge to
     - finding
   * - Q1
     - the port of the demand ACT that raised the trigger (the old rule)
     - Charges the victim for work that the attack causes in HEAVY and
       OVERLAP sampling.
   * - Q2
     - the port whose spill made the sub-bank HEAVY
     - One ACT decides a whole heavy period. A benign port with a fifth of
       the sub-bank's spills takes that spill about one time in five.
   * - Q3
     - the majority port of the bank's demand ACTs, kept in ``lh_mit``
     - Needs the port of every demand ACT as a new input of ``lh_mit``, and
       has the weakness R1 at bank scale.
   * - Q4
     - the majority port of the sub-bank's demand ACTs, for every trigger
     - Charges the attacker in the reported case, but see R1 to R3.
   * - R1
     - Q4, an attacker paced below the benign port
     - An attacker that keeps 28 rows of the benign port's sub-bank in turn
       with about one read in flight makes the sub-bank HEAVY with fewer
       ACTs than the benign port. Its ACTs and the benign port's alternate,
       the lead of 7 never moves, and the benign port is charged for both
       ports' samples, about twice its own charge, while the attacker pays
       nothing. Estimated at 55% to 60% kept in the test configuration.
   * - R2
     - Q4 after fresh HEAVY and in fail-closed operation
     - No port caused that sampling, and the vote moves the minority
       ports' samples onto the busiest port.
   * - R3
     - Q4, count triggers
     - A count trigger needs at least T - L hits of the row itself, so the
       port of the raising ACT is exact and Q4 is not.
   * - R4
     - text of Q4
     - A claim that a port with more than half of the ACTs holds the vote
       was false under the saturating lead, and the vote's behaviour in a
       cycle with ``clear_all`` was stated two ways.
   * - Q5
     - count triggers to the raising ACT's port, sampled triggers to a vote
       of the demand ACTs that miss a full table (chosen)
     - Spills are what make a sub-bank HEAVY. In the cases above the
       attacker's rows miss the full table and a benign row that is used
       often stays in it, so the attacker pays for the sampling in its
       sub-bank, paced or not. The vote restarts at every event that makes
       the sub-banks fresh HEAVY, and with no vote a sample is charged to
       its own ACT's port, which settles R2. To move the vote, an attacker
       would have to evict the benign row with spills of its own first.
       Cost: 5 flops per sub-bank beside the age flops, read and written
       in stage C. Scrub reads count as port 0, so their rare spills vote
       for port 0. No test measures R1 or R2 under Q5.
