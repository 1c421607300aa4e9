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
make lint test elab formal mutants
```

`make test-NAME` runs one test. `make formal` runs every SymbiYosys task and
the Verilator check of the algorithm model, and `make formal-full` runs the
same set, because every task fits CI's time. `make model` runs the Murphi
models (the ordering rules and the tracker pipeline) outside CI, and needs the
Debian package rumur.

`make synth-unit UNIT=NAME` synthesizes one unit with the same flow and
times it at the slow corner under `syn/unit.sdc`, which gives each input and
output 30% of the cycle.

`make synth` runs the OpenROAD flow's Yosys synthesis on ASAP7 (needs
`FLOW_HOME`), times the netlist at the slow corner on data pins and prints
cells and area by unit, macros, worst and total negative slack and the failing
paths by start and end point. `LH_BUILD` chooses the full build (default) or
the reduced build, and the same `syn/config.mk` and `syn/lehira.sdc` will
drive `make pnr`. The work folder is `build/synth_full` or
`build/synth_reduced`. It runs outside CI.

## Results

Measured in the test configuration (DDR5-5120, 16 Gb x4). The bandwidth
figures count the bytes that leave the R and W channels over 16 T_REFI
(19,968 cycles) after a warm-up of 2,496 cycles, with every port kept busy.

| figure | target | measured | make target |
|---|---|---|---|
| sequential reads, four ports, full build | 90% of 40.96 GB/s | 98.6% | `make test-top_seq_bw` |
| random 64-byte reads and writes 2:1, both ranks | 65% of 40.96 GB/s | 70.6% | `make test-top_rand_bw` |
| R beats, W beats and line requests per cycle of one port, together | 1 each | 0.995 R beats, 1.000 W beats, 1.000 read and 1.000 write lines | `make test-lh_axi_throughput` |
| bandwidth a benign random-read port keeps while another port runs a many-sided attack on one sub-bank | 80% of its unattacked bandwidth | 70.3% with metering off, 55.6% under METER_IVL 4,096 and METER_BUDGET 16 (not met) | `make test-top_rh_benign_bw` |
| the same with 16-line sequential bursts on the benign port | 80% | 46.7% with metering off, 21.5% under the same budget (not met) | `make test-top_rh_benign_bw_seq` |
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
and the full build has not been synthesized again since. Layout has not been run. Line and branch coverage are not run yet.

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
  before this round's scheduler changes). The likely cause is the
  port's read transaction table of 64 entries, which retires in AR order, so
  one read held long in the attacked bank keeps the table full and ARs wait.
  This is inferred from the counts and has not been observed yet. Under
  metering the benign port does worse, because its own sampled ACTs to the
  attacked sub-bank are charged to it.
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
- The mitigation bound is argued from the request order among banks, not
  proved with the real arbitration. The argument does not charge the PRE of a
  bank that passes another, and by reasoning it fails with a long `T_FAW`
  (64 at the reset values of the other timing) and 11 or more banks of one
  rank with mitigation work. That case has not been run.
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
- lh_sched alone fails 320 MHz by 514.3 ps (68 endpoints) under the unit
  constraints, which give every port 30% of the cycle. The picks now
  compare entries in pairs from registered state and meet the clock, but
  four groups through the insertion stage still fail: `run` to
  `scrub_wr_ready` (-514.3 ps), the read VOQ heads through the insertion
  arbiter to the registered insertion hits of the row picker (-460.2 ps, 64
  endpoints), to `scrub_rd_ready` (-208.3 ps) and, through the hold slots,
  to `rd_voq_ready` (-71.7 ps). A change that computes the row hit of every
  read head ahead of the arbiter reached -51.3 ps in one unit run but was not
  run at the top level and is not merged.
- Before this round an entry past the age cap could be passed by a younger
  aged entry of a higher class, the preferred rank or another bank group,
  against the age-cap rule. The picks now order aged entries by age alone,
  and `lh_sched_pick_chk` checks it in every test. No directed test of the
  case is written, and the starvation bound is still not proved.
- A same-bank refresh at its postponement bound was held off by row commands
  to the other bank indices of its rank (`make test-subch_ref_busy_rank`),
  which kept a bank with mitigation work waiting past the mitigation bound.
  REFSB readiness is now masked only by an ACT or PRE to its own index, and
  the mitigation bound charges one cycle for every other refresh command of
  the subchannel. The per-victim check of `lh_mit_chk` now takes N_MIT over
  the whole wait (`make test-subch_mit_faw`).
- lh_mit did not shrink: keeping a victim range for the head entry only saves
  area, but the request order of the offer adds 2,016 flops, and the per-bank
  range calculation keeps the cell count at 128,438.
- The per-bank limit of four reads per port applies to reads only. A
  write-based attack on one bank has not been measured, and the Murphi
  ordering model includes neither the limit nor the hold slots.
- The mutant table has 35 rows. m016 and m030 are equivalent to the RTL
  (eqy) and take the two waivers, and m035 and m036 were drawn on live lines
  of the same units to replace them. m026 of lh_sched is equivalent only while
  init done does not fall without a reset (a miter proved by sby), and m034 of
  lh_mit survives and is equivalent by reasoning without a proof, so the rows
  of lh_sched and lh_mit stay out of CI. Their lines are still in place after
  this round's changes, but the rows were not run again. The rows of the other ten
  units, lh_pm and lh_csr_pm among them, run in CI. See
  `doc/verification_mutants.rst`.
- The tracker's reset configuration cannot follow the window rule in the
  reduced build, which would need T of about 16,000, beyond the 13-bit count
  field.
- lh_phy is not clock-gated, because its write-data delay shares the module
  with logic that must run every cycle.
- The register checker compares `irq` only with IRQ_STATUS bits 0 to 11, which
  it can see inside `lh_csr`. Bits 12 to 15 are checked at the ports by the
  chipkill tests.
- `make pnr`, the gate-level test and `make coverage` are not written yet,
  so no layout, gate-level or coverage figure exists. The scheduler's
  starvation bound is not stated as a number nor proved.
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