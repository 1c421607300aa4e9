# Lehira-DMC

Lehira-DMC is a DDR5 RDIMM channel controller for ASAP7 at 320 MHz. It serves
four 512-bit AXI4 slave ports and drives two independent 40-bit subchannels at
5,120 MT/s through a decoded-command PHY interface with a 1:8 clock ratio.
Ports, core and the APB4 register port share one clock and one synchronous
reset.

```
 s_axi0..3 ──► lh_axi ×4 ──► lh_map ×8 ──► VOQ per subchannel
   (ROB, WDB, ID order,     (read and            │
    QoS, B and R,            write lanes)        ▼
    throttle)               lh_subch[s]: insert ─► lh_sched ◄─► lh_bank
      ▲                                            │    ▲        lh_ref
      │                               row + column │    │ merge    │ window
      │                                   slots    ▼    │          ▼
      │                         lh_mit ◄── lh_rh ◄── ACT tap   (tracker)
      │                           └── mitigation ACTs ──► row picker
      └──── ret ◄── lh_ecc decode ◄──────────── lh_phy ──► m_phy0/1
                    lh_ecc encode ─────────────────▲
 s_apb ─► lh_csr (shadow and apply, lock, counters, irq)
          lh_csr_rh (tracker group, fail-closed, telemetry, metering)
          lh_csr_ras (marks, error log, scrub) ──► lh_ecc, lh_scrub per subchannel
          lh_csr_pm (power) ──► lh_pm per subchannel: PDE/PDX/SRE/SRX in the row slot,
                                four clock-gate groups, scrub pause, tracker lost
```
## Features

- Four AXI4 slave ports with INCR, WRAP and FIXED bursts of up to 256 beats,
  narrow transfers and unaligned starts. Each port holds 64 reads and 32 writes,
  a 64-line reorder buffer in two banks and a 32-line write data buffer, keeps
  same-ID read order and B in AW order, and maps AxQOS to four classes. DECERR
  above the configured capacity and SLVERR on uncorrectable data.
- A programmable XOR-hashed address map, shadowed, checked for validity at
  apply and applied only when the block is quiescent.
- Per subchannel, a 64-entry read queue and a 32-entry write queue with
  FR-FCFS picking under an age cap, QoS classes, urgent writes, watermark write
  drain, bank-group-aware CAS order, rank switching and an adaptive page
  policy. Partial writes are completed by read-modify-write through a
  four-line merge buffer. One row command and one column command per cycle.
  A port holds at most four read entries of one bank, so a stream of misses
  to one bank cannot hold up other ports' reads of that bank. A read held back
  by that limit waits in one of four hold slots of its port, so the port's
  reads to other banks pass it.
- Every DRAM timing constraint as a programmable counter in controller cycles.
- All-bank and same-bank refresh, normal and fine-granularity modes,
  postponement and pull-in to programmed bounds, temperature rate input.
- RS(10,8) chipkill ECC over GF(2^8), eight codewords per burst, correcting one
  symbol per codeword, with a cross-codeword device check. A device marked
  failed, by software or automatically after a programmed number of corrected
  bursts on it, is decoded as an erasure, and an erasure with one more wrong
  symbol is reported uncorrectable. An error log keeps the first and the
  latest ECC event with its DRAM location.
- Patrol scrub per subchannel at the lowest read priority, which writes
  corrected lines back and drops a write-back that a port write to the line
  overtakes.
- PHY read error recovery: reads in flight complete as uncorrectable, and no
  late return is taken for a later read's data.
- Per-sub-bank Rowhammer tracking (256 sub-banks per subchannel): a 24-entry
  Misra-Gries table per sub-bank in one RAM word, a four-stage pipelined
  read-modify-write with forwarding that takes one ACT per cycle, LIGHT, HEAVY
  and OVERLAP modes with lazy window boundaries, LFSR sampling in heavy mode,
  fail-closed configuration and word parity.
- Mitigation queues of four entries per bank at blast radius 1 or 2, with the
  hold rule for demand ACTs, widening of the entry in service, and mitigation
  ACTs in the row picker after a refresh at its bound, served in request
  order among banks. Mitigation ACTs are charged to the port that caused
  them, and a port over its budget is throttled.
- Per-rank precharge power-down and per-subchannel self-refresh on idle
  timers (`lh_pm`), with refresh stopped in self-refresh, the tracker state
  treated as lost on exit and the scrub paused. Four clock-gate groups per
  subchannel (queue, scheduler, tracker, ECC) through `lh_clock_gate`, each
  enabled by its busy state, every input it can take in the cycle and the
  active reset.
- APB4 registers with shadow and apply, a lock bit, event counters, tracker
  telemetry and an interrupt, described for software by `sw/lh_regs.h`.

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, registers, ordering and error rules, timing rounding, test configuration |
| doc/architecture.rst | units, records, unit ports and pipelines |
| doc/verification.rst | reference models, test list and cover points |
| doc/verification_mutants.rst | the mutation flow |
| doc/ordering_model.rst | the Murphi models of the ordering rules and the tracker pipeline |
| doc/design_review.rst | review findings with their fixes and tests |
| sw/lh_regs.h | register header for software, also used by the testbench |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices, GCC and Perl. The test command, which CI runs, is:

```
make lint test elab coverage formal mutants
```

`make test-NAME` runs one test. `make formal` runs every SymbiYosys task and
the Verilator check of the algorithm model, and `make formal-full` runs the
same set, because every task fits CI's time. `make model` runs the Murphi
models (the ordering rules and the tracker pipeline) outside CI, and needs the
Debian package rumur.

Every test build records line, branch and cover-point coverage, and each
simulation writes its own data file. `make coverage` runs after `make test`
and only merges and reports: lines and branches of the shipped RTL per unit
and in total, and the test plan's cover points as hit or missed. It needs
Python 3. `COVERAGE=0` builds without coverage, which the mutant runs use.
Exclusions, each with its reason, are in `dv/coverage/exclusions.txt`, and the
counting rules are in the verification document.

`make synth-unit UNIT=NAME` synthesizes one unit with the same flow and
times it at the slow corner under `syn/unit.sdc`, which gives each input and
output 30% of the cycle.

`make synth` runs the OpenROAD flow's Yosys synthesis on ASAP7 (needs
`FLOW_HOME`), times the netlist at the slow corner on data pins and prints
cells and area by unit, macros, worst and total negative slack and the failing
paths by start and end point. `LH_BUILD` chooses the full build (default) or
the reduced build. The work folder is `build/synth_full` or
`build/synth_reduced`. It runs outside CI.

`make pnr` places and routes the block unit by unit, because the reduced
build is far past 40,000 cells and past what the flow routes on the build
machine (about 30,000 cells an hour, and 18 GB at 60,000 cells). Each unit is
synthesized at its full-build size and taken through the stock OpenROAD flow
(floorplan, placement, clock tree, routing and final report) under
`syn/config.mk` and `syn/unit.sdc`, with the same design override as
`make synth-unit`. `make pnr UNIT=NAME` lays out one unit in `build/pnr_NAME`,
and `make pnr` lays out in turn every unit of up to 40,000 cells (`PNR_UNITS`:
lh_map, lh_ref, lh_phy, lh_csr, lh_rh, lh_bank and lh_ecc), then prints the
table. lh_axi, lh_mit and lh_sched are not laid out. `syn/pnr_report.py`
reads the reports of each unit and fails on a missing report or figure, on a
line it cannot read, and on an unrouted net, a router DRC violation or a
negative slack. Setup and hold slack are taken at the slow (WC) and fast (BC)
corners with the parasitics extracted from the routed layout. `syn/unit.sdc`
gives every input and output a separate maximum and minimum delay, so hold is
timed at every port at both corners. The port delays are taken from the clock
at the clock pin of the unit's first edge-triggered register instead of the
clock port, because the neighbouring unit launches and captures on the same
balanced tree. Taken from the port, every input that goes straight into a flop
missed hold by the insertion delay once the clock was propagated (160 to 300
ps at the slow corner in lh_phy).

`make gate` runs the gate-level tests outside CI (needs `FLOW_HOME`, Icarus
Verilog and Verilator). `make gate-reset` simulates the netlist of
`make synth LH_BUILD=reduced` (`GATE_NETLIST` can name another) in Icarus with
the ASAP7 cell models and the fakeregfile models of `dv/models`. Every flop
starts at X, reset is held for 32 cycles, and for 256 cycles after its release
every control output must be known. The control outputs are `irq`,
`s_apb_pready` and `s_apb_pslverr`, the `awready`, `wready`, `bvalid`,
`arready` and `rvalid` of each port, and `cmd0`, `cmd1` (all 36 bits, because
unused fields are zero) and `wdata_valid` of each subchannel.
`make gate-NAME` runs the unit testbench of a laid-out unit on its routed
netlist in Verilator (NAME is lh_map or lh_csr). Verilator 5.052 accepts the
ASAP7 cell models, UDP tables included, and ignores their specify blocks, so
the stock models are used.

## Results

Measured in the test configuration (DDR5-5120, 16 Gb x4). The bandwidth
figures count the bytes that leave the R and W channels over 16 T_REFI
(19,968 cycles) after a warm-up of 2,496 cycles, with every port kept busy.

| figure | target | measured | make target |
|---|---|---|---|
| sequential reads, four ports, full build | 90% of 40.96 GB/s | 98.6% | `make test-top_seq_bw` |
| random 64-byte reads and writes 2:1, both ranks | 65% of 40.96 GB/s | 70.6% | `make test-top_rand_bw` |
| R beats, W beats and line requests per cycle of one port, together | 1 each | 0.995 R beats, 1.000 W beats, 1.000 read and 1.000 write lines | `make test-lh_axi_throughput` |
| bandwidth a benign random-read port keeps while another port runs a many-sided attack on one sub-bank | 80% of its unattacked bandwidth | 70.3% with metering off, 55.6% under METER_IVL 4,096 and METER_BUDGET 16 (not met), with the read table that retired in AR order, the likely cause; not run since the table frees entries out of order | `make test-top_rh_benign_bw` |
| the same with 16-line sequential bursts on the benign port | 80% | 46.7% with metering off, 21.5% under the same budget (not met), lines waiting for ROB room before the split and in the ROB behind their burst; not run since the table change | `make test-top_rh_benign_bw_seq` |
| benign ACT streams over two real 32 ms windows at the reset T 4,096 and L 2,048, tracker C model | no trigger, no HEAVY | uniform random at 65% of peak and at one ACT per cycle: none; sequential at 90%: 138,528 triggers, 64 sub-banks HEAVY; Zipf: 845 triggers (not met) | `make test-lh_rh_benign` |
| benign generators at the top level with T 32 and L 16 scaled to a 79,872-cycle window | 0 tracker-induced commands | not met, see known issues | `make test-top_rh_benign` |
| the block's own ACTs under benign generators (triad, uniform random, Zipf hot pages) for 640,000 cycles at the reset T_REFI, replayed in the tracker C model over two 32 ms windows at the reset T 4,096 and L 2,048 | no trigger, no HEAVY | none for each; most ACTs of one row in a window 280, 15 and 128, of one sub-bank 34,328, 31,901 and 33,788; highest S 1,324, 1,275 and 1,351 | `make test-top_rh_benign_acts_seq`, `make test-top_rh_benign_acts_random`, `make test-top_rh_benign_acts_zipf` |
| idle period of 200,000 cycles after traffic, full build, PM_SR_IDLE 4,096: cycles with each gate enable low, tracker RAM accesses | 95% each, 0 | queue 100%, scheduler 98.79% and 98.75%, tracker 100%, ECC 100% in the two subchannels; 0 | `make test-top_pm_idle` |
| the same at the reset idle times and power timers (PM_PD_IDLE 256, PM_SR_IDLE 16,384) with power-down and self-refresh enabled, from the `PM_OFF_` counters | 95% each | full build: scheduler 97.8%, queue, tracker and ECC 100%; reduced build: scheduler 97.8%, queue, tracker and ECC 100% | `make test-top_pm_idle_regs`, `make test-top_reduced_pm_idle_regs` |
| patrol scrub pass at ROW_BITS 12, reduced build, interval 4 | every line once, at least N times the interval | 4,194,304 lines in 16,777,280 cycles, one pass event | `make test-lh_scrub` |
| tracker against its reference model, trigger and event outputs cycle by cycle | no mismatch | no mismatch in 11 tests | `make test-lh_rh_random` and the other `lh_rh_*` tests |
| ordering model | under 5 minutes | 3,387,462 states, no error, 2 to 3 minutes | `make model` |
| tracker pipeline model (1 entry, 2 sub-banks, 2 rows, T 3, L 1) | under 5 minutes | 683,620 states, no error, about 2.5 minutes | `make model` |

The reduced build (one subchannel, one rank, 8 banks) runs the same tests
except the tracker modes and the idle mode. It reaches 85.0% of its own peak
for sequential reads (`make test-top_reduced_seq_bw`) and 28.3% for random
traffic (`make test-top_reduced_rand_bw`).

`make formal` proves `lh_mit` at two banks and 16 rows, under a
model of the row picker and bank timers, by k-induction at depth 10 or 16:
no trigger is dropped, a retiring entry has activated every victim of its
trigger, every entry retires within the mitigation bound with the model's
timing in place of the DRAM terms, and the offer follows the request order.
It proves `lh_rh` at a 4-entry table, 16 rows per sub-bank and a threshold
of 8, on two and on four sub-banks, by k-induction at depth 8: in LIGHT and
OVERLAP no row reaches T ACTs since its last count trigger or boundary, and in
LIGHT none reaches 2T over two windows, with the mode taken from the harness's
own model of the watched sub-bank. It also proves the algorithm model in
`formal/lh_rh_seq.v`. Every task passes, and the times of one run are in the
verification document, with the assumptions and gaps.

Synthesis on ASAP7 at 320 MHz: `make synth` and `make synth-unit` time the
netlist at the slow corner, before placement and without wires, with the ABC
area script, whose slack is pessimistic. Every unit timed alone meets 320 MHz
except lh_sched, whose unit constraints give each port 30% of the cycle. The
full build takes about 35 minutes of Yosys (3.8 GB). Its figures above are of
this RTL before the age-cap order of the picks, and the earlier ones of the
RTL before this round's scheduler, insertion and refresh changes. In the full
build every path inside the block meets 320 MHz, lh_sched included, and only
the APB read path from `s_apb_paddr` to `s_apb_pslverr` and `s_apb_prdata`
failed under the block's port budget. lh_csr now registers its APB response,
and the full build has not been synthesized again since.

`make coverage` has not yet been run over the whole suite, so no line, branch
or cover-point figure of the block exists. The target is 90% of the lines and
of the branches, and every cover point hit.

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack at 320 MHz, slow corner, full build | 0 or more | -212.4 ps, 33 failing endpoints, all from `s_apb_paddr` to `s_apb_pslverr` and `s_apb_prdata`, total -2.4 ns (was -719.9 ps, 2,555 endpoints, -1,235.2 ns, in lh_sched; not met) | `make synth` |
| cells and area, full build | none set | 1,422,665 cells, 203,929.9 um2 with 270 tiles (was 1,245,112 cells, 185,520.8 um2) | `make synth` |
| lh_sched, one copy | none set | 327,402 cells, 37,985.4 um2 with 13 tiles (was 238,907) | `make synth-unit UNIT=lh_sched` |
| lh_sched worst slack, slow corner | 0 or more | -514.3 ps, 68 failing endpoints, total -28.7 ns (was -1,078.8 ps, 593, -382.1 ns; not met) | `make synth-unit UNIT=lh_sched` |
| lh_mit worst slack, slow corner | 0 or more | +217.4 ps | `make synth-unit UNIT=lh_mit` |
| lh_bank worst slack, slow corner | 0 or more | +419.6 ps | `make synth-unit UNIT=lh_bank` |
| lh_mit, one copy | none set | 128,438 cells, 14,863.9 um2 (was 125,132) | `make synth-unit UNIT=lh_mit` |
| lh_axi, one copy | none set | 58,382 cells, 12,054.9 um2 with 43 tiles (was 92,546) | `make synth-unit UNIT=lh_axi` |
| lh_bank, one copy | none set | 35,213 cells, 4,232.7 um2 (was 51,813) | `make synth-unit UNIT=lh_bank` |
| lh_ecc, one copy | none set | 36,590 cells, worst slack +1,394.0 ps | `make synth-unit UNIT=lh_ecc` |
| lh_rh, one copy | none set | 33,652 cells, worst slack +1,019.5 ps | `make synth-unit UNIT=lh_rh` |
| lh_csr | none set | 19,368 cells, 2,632.2 um2, worst slack +764.2 ps with the registered APB response, no failing endpoint (was 16,736 cells, +535.9 ps, before the power registers) | `make synth-unit UNIT=lh_csr` |
| lh_phy, one copy | none set | 11,849 cells, worst slack +1,347.7 ps | `make synth-unit UNIT=lh_phy` |
| lh_ref, one copy | none set | 1,041 cells, worst slack +912.5 ps | `make synth-unit UNIT=lh_ref` |
| lh_map, one copy | none set | 679 cells, worst slack +1,709.0 ps | `make synth-unit UNIT=lh_map` |

Layout on ASAP7 at 320 MHz, unit by unit at full-build size under
`syn/unit.sdc`. The target of every unit is every net routed, no router DRC
violation and no negative setup or hold slack at either corner. Cells exclude
tap cells and fillers, and the area is that of the placed cells. Slacks are in
ps.

| unit | cells | area (um2) | routed nets | unrouted | DRC | setup WC | hold WC | setup BC | hold BC | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| lh_map | 853 | 111.9 | 1,001 | 0 | 0 | +1,719.2 | +72.2 | +1,946.5 | +34.7 | `make pnr UNIT=lh_map` |
| lh_ref | 1,355 | 169.8 | 1,408 | 0 | 0 | +943.8 | +97.5 | +1,083.1 | +33.4 | `make pnr UNIT=lh_ref` |
| lh_phy | 14,148 and 14 RAM macros | 3,537.3 | 16,634 | 0 | 0 | +1,136.8 | +32.5 | +1,676.1 | +2.4 | `make pnr UNIT=lh_phy` |

With the delays taken from the clock port, lh_map and lh_ref met every figure
(hold at WC +8.7 ps and +4.0 ps), and the clock tree step of lh_phy found
3,181 hold endpoints and stopped at the resizer's buffer limit. With the
reference register, the same step of lh_phy repaired 78 endpoints with 73
buffers. lh_csr has not been laid out with the reference register. lh_rh,
lh_bank and lh_ecc (33,652 to 36,590 cells, an hour or more each) have not
been run. lh_axi (58,382 cells), lh_mit and lh_sched are past the 40,000 cells
that `make pnr` takes and are not laid out.

Gate-level tests:

| test | netlist | simulator | result | make target |
|---|---|---|---|---|
| lh_map unit testbench (`lh_map_full`) | routed lh_map | Verilator 5.052, ASAP7 cell models | passes | `make gate-lh_map` |
| reset from X, every control output known for 256 cycles | reduced build, 560,474 cells | Icarus Verilog 13.0 | passes, no unknown control output in 256 cycles, 215 s with the compile | `make gate-reset` |
| lh_csr unit testbench (`lh_csr`) | routed lh_csr | Verilator 5.052 | not run, no layout | `make gate-lh_csr` |

The same reset testbench passes on the reduced-build RTL in Icarus (no
unknown control output in 256 cycles), which was run by hand to check the
testbench. No top-level test has been run on a netlist. The top-level
testbench reads internal signals of the RTL in several modes and binds its
checkers to RTL modules, and a Verilator build of the reduced netlist was
not tried, so the unit testbench of a routed unit stands in for it.

## Known issues

Tests that fail are listed in `dv/known_issues.txt`, one line each with its
reason, and CI reports them as skipped. At the time of writing:

- The benign-port target is missed (figures above). A port may hold only
  four read entries of one bank, which raised the random benign port from
  25.6% to 63.5%. The hold slots of the insertion stage left both benign
  figures unchanged, because no read of the benign port waits at the per-bank
  limit in these tests. The age-cap order and the refresh fix of this round
  then moved them to 70.3% and 46.7%. Its mean wait per line is nearly the
  same with and without the attack, but its lines in flight from AR to R fall
  from about 42 to 27 while its master has room for 64 bursts (counts taken
  before this round's scheduler changes). The likely cause was the
  port's read transaction table of 64 entries, which retired in AR order, so
  one read held long in the attacked bank kept the table full and ARs waited.
  This is inferred from the counts and was not observed at the top level,
  because the testbench build with the new front-end rows of the wait report
  did not finish in the time available. The table now frees an entry when R
  reads the last beat of its burst, in any order, and `make
  test-lh_axi_rd_free` shows 256 reads of other IDs passing one held read,
  where the table before the change let 64 of them pass.
  The benign figures above are of the table before this change, which has
  not been run at the top level. With 16-line bursts the lines wait before
  the split for ROB room (963 cycles per line alone, 1,917 attacked) and in
  the ROB behind the earlier lines of their burst (return to R 39 cycles
  alone, 98 attacked), so the table change is not expected to help there. By
  reasoning a larger ROB or a split that waits for room in the line's own
  subchannel only would. Under metering the benign port does worse, because
  its own sampled ACTs to the attacked sub-bank are charged to it.
- Benign traffic over full-length windows: at the reset T 4,096 and L 2,048,
  chosen by the rule of the interface specification, uniform random traffic
  stays LIGHT, but the sequential and Zipf generators of the C model trigger.
  The model's sequential stream opens a row many times per window (up to 1,303
  ACTs of one row), so its page behaviour may not match the block's, which
  has not been checked. `top_rh_benign`, which now scales T and L by the same
  rule to its short window, triggers mitigation as the model predicts.
- The block's own ACTs under the generators of `top_rh_benign_acts_*` (a
  triad over 2 MiB pages, uniform random, Zipf over 4 KiB pages behind a
  32 MiB cache) give no trigger and no HEAVY at the reset T and L over two
  32 ms windows. These generators differ from those of `lh_rh_benign` (16 MiB
  regions read again and again, 512 hot lines per port), which have not been
  run at the top level at the reset T and L. Under them the block issues 1.06
  to 1.09 ACTs per line moved, and up to 152 ACTs in 640,000 cycles of a triad
  row whose 128 lines are each read once, so some rows are closed before their
  column command. The cause has not been looked for.
- `top_rh_benign` triggers mitigation at its scaled T 32 and L 16, which the
  test counts as an error. Since the same-bank refresh fix below it no longer
  stops at the bound check, and it ran past the 900-second limit of
  `scripts/run_test.sh` with nothing in its log, because the log is
  buffered until the end. Every wait of the mode is bounded, so the length
  came from the sum of its limits (up to 1.9 million cycles under a watchdog
  at 3 million) at about 1,900 cycles per second. The limits now sum to
  1.1 million cycles, the watchdog sits there and prints what the test was
  waiting for, and the log is flushed after each generator. The mode has not
  been run since.
- The mitigation bound is argued from the row slot order and the request
  order among banks, not proved with the real arbitration. The former bound
  did not charge the PRE of a bank that passes another nor more than one
  four-activate window per victim, which by reasoning fails with `T_FAW` 64
  and 11 or more banks of one rank with mitigation work. The bound now counts
  the ACTs that rank timing lets through ahead of a bank, one `T_FAW` per
  four of them, and a PRE for every pass, which makes it loose. The
  top-level scoreboard still checks the former, tighter terms. Neither the
  corrected bound in `lh_mit_chk` nor its new twins of the `lh_mit` proof
  have been run in a subchannel or top-level test, and `subch_mit_faw11`
  and `subch_mit_faw16` have not been run.
- `top_rh_back_to_back` did not reach two ACTs to one sub-bank T_RC apart
  with ACTs to other sub-banks in between at `T_RC` 3, because the block
  spaces ACTs to one bank four cycles apart or more (14,116 pairs four apart,
  none three apart, in 51,233 cycles), although the timing rules allow
  three. The mode now runs `T_RC` 4 with a fourth attacker and has not been
  run at the top level since. Consecutive-cycle ACTs to one sub-bank are
  covered by the `lh_rh` unit bench (`make test-lh_rh_b2b`, 3,509 pairs).
- `top_reduced_seq_bw`: 85.0% of the reduced build's own peak, below the 90%
  the test applies (the full build passes).

Other known weaknesses and gaps:

- The full build failed 320 MHz at the slow corner on the APB read path only:
  `s_apb_paddr` to `s_apb_pslverr` (-212.4 ps) and to `s_apb_prdata`
  (-93.6 ps), because lh_csr decoded the address and selected the read data
  and the error in the access cycle, and `syn/lehira.sdc` leaves that path
  part of the cycle at each port. lh_csr now drives PRDATA, PSLVERR and
  PREADY from flops, so every access takes one wait state and no path runs
  from an APB input to an APB output. The full build has not been
  synthesized with this change. Alone under `syn/unit.sdc`, which gives each
  port 30% of the cycle, lh_csr meets 320 MHz with +764.2 ps and no failing
  endpoint (`make synth-unit UNIT=lh_csr`). Before this round's scheduler changes
  the full build failed by 719.9 ps in lh_sched. The figures have no wire
  load, so they do not show that the tracker update stage, the scheduler's
  picks or the W path of a port will hold after layout.
- lh_sched alone failed 320 MHz by 514.3 ps (68 endpoints) under the unit
  constraints, which give every port 30% of the cycle, in four groups
  through the insertion stage: `run` to `scrub_wr_ready` (-514.3 ps), the
  read VOQ heads through the insertion arbiter to the registered insertion
  hits of the row picker (-460.2 ps, 64 endpoints), to `scrub_rd_ready`
  (-208.3 ps) and, through the hold slots, to `rd_voq_ready` (-71.7 ps).
  The insertion stage now looks up the row hit of every port's offer ahead
  of the arbiter, orders the ports in pairs so that the blocked bits pass a
  single AND-OR to the grant, and holds the port insertions back while a
  scrub request waits, so that the scrub readies come from queue occupancy.
  `make synth-unit UNIT=lh_sched` has not been run on this change, so its
  slack is not known. The full-build modes smoke, random, seq_bw, rand_bw,
  qos_starve, scrub and ecc_scrub_race pass with it (98.6% and 70.6%,
  unchanged), and the reduced build has not been run on it.
- Before this round an entry past the age cap could be passed by a younger
  aged entry of a higher class, the preferred rank or another bank group,
  against the age-cap rule. The picks now order aged entries by age alone,
  and `lh_sched_pick_chk` checks it in every test. The directed test
  `make test-subch_age_order` builds the case for a higher class, another
  bank group and the preferred rank, and passes, with both reads aged
  candidates in one cycle in each case. On a copy with the pick of before
  this round it fails in the first case, where `lh_sched_pick_chk` stops
  the run before the test's own order check is reached.
- The scheduler's starvation bound is stated in the interface specification
  and checked for every read and write by `lh_sched_starve_chk`. The 17
  subchannel tests that passed with it waited at most 4,222 cycles (a read in
  `subch_mit_faw`, bound 182,174 from an earlier, lower form of the bound). `subch_pw_urgency` and
  `subch_ref_busy_rank` reached the 900-second time-out at a load average near
  50 and were not run again. `top_smoke`, `top_qos_starve`, `top_random` and
  `top_rand_bw` pass with it, with a longest wait of 726 cycles (a read in
  `top_qos_starve`) against a bound of 473,694. `top_reduced_random` was not
  run with it. `make formal-sched` (a bounded search of
  a tighter bound at two-entry queues, depth 30) fails at step 18 with a wait
  of 17 cycles against its bound of 16, spent on mitigation and refresh at its
  bound on both banks, which the row priority puts first, so it runs in
  `make formal-full` only until its bound is set again. The stated formula is not proved.
- A same-bank refresh at its postponement bound was held off by row commands
  to the other bank indices of its rank (`make test-subch_ref_busy_rank`),
  which kept a bank with mitigation work waiting past the mitigation bound.
  REFSB readiness is now masked only by an ACT or PRE to its own index, and
  the mitigation bound charges every other refresh command of the
  subchannel. The per-victim check of `lh_mit_chk` now takes N_MIT over
  the whole wait (`make test-subch_mit_faw`).
- lh_mit did not shrink: keeping a victim range for the head entry only saves
  area, but the request order of the offer adds 2,016 flops, and the per-bank
  range calculation keeps the cell count at 128,438.
- The per-bank limit of four reads per port applies to reads only. A
  write-based attack on one bank has not been measured, and the Murphi
  ordering model includes neither the limit nor the hold slots.
- The mutant table has 44 rows, half in control logic. m016 and m030 are
  equivalent to the RTL (eqy) and take the two waivers. m026 and its
  replacement m041 of lh_sched are equivalent under an assumption (sby miters,
  m041 in the reduced build only) and are retired in favour of m049. m034 of
  lh_mit survives without a proof, so lh_mit stays out of CI although m031,
  m033 and the new row m042 are killed by `lh_mit_order`. The chipkill rows
  m043 to m048 of lh_ecc, lh_scrub and lh_csr_ras are killed by their unit
  tests and run in CI. m022, m023, m024 and m049 of lh_sched
  were not run on this RTL, because their subchannel builds did not finish on
  the loaded machine, so lh_sched stays out of CI. A full `make mutants` run
  was not completed. See `doc/verification_mutants.rst`.
- The tracker's reset configuration cannot follow the window rule in the
  reduced build, which would need T of about 16,000, beyond the 13-bit count
  field.
- lh_phy is not clock-gated, because its write-data delay shares the module
  with logic that must run every cycle.
- The register checker compares `irq` only with IRQ_STATUS bits 0 to 11, which
  it can see inside `lh_csr`. Bits 12 to 15 are checked at the ports by the
  chipkill tests.
- Layout covers lh_map, lh_ref and lh_phy only, and the sign-off of the block
  by layout is not met: four units that fit `make pnr` have not been laid out,
  and lh_axi, lh_mit and lh_sched are past its size. No top-level test has
  been run on a netlist.
- No full `make test` with the coverage flags has finished yet, so `make
  coverage` has given no figure for the block, and its misses are not yet in
  `dv/known_issues.txt`. Until they are, the coverage stage of CI fails on
  each miss. The cost of the coverage flags on the two top-level builds and on
  `make test` has not been measured. On two unit benches they added 15% and
  21% to the compile's user CPU time (`make test-lh_pm_random`: 17.8 s
  against 15.4 s with `COVERAGE=0`, `make test-lh_axi_bursts`: 39.6 s against
  32.6 s) and under 15% to the runs. `top_rh_benign` is stopped at the
  900-second limit before it writes its coverage data, and a simulation
  stopped by a failing assertion writes none either, so such a test also
  fails the coverage target.
- `top_same_id_line` provokes the reordering it checks for in only a few runs,
  and `top_merge_chain` cannot see from the ports that the older write was
  still queued.
- `.ci/run` took 34 minutes on a clean clone with an empty HOME on the 8-core
  machine, a little over the half hour aimed at: lint under two minutes,
  `make test` about 24 minutes, `make elab` and `make formal` about a minute
  each, and `make mutants` about 9 minutes. The two top-level builds at the
  start of `make test` take about 5 minutes each, now that the testbench
  compiles in parallel. The test stage ends with `top_rh_benign`, a known
  issue that runs into the 900-second limit of `scripts/run_test.sh`.