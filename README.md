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
  to one bank cannot hold up other ports' reads of that bank.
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

The tools are Verilator 5.052, slang, Yosys with read_slang, GCC and Perl. The
test command, which CI runs, is:

```
make lint test elab mutants
```

`make test-NAME` runs one test. `make model` runs the Murphi models (the
ordering rules and the tracker pipeline) outside CI, and needs the Debian
package rumur. `make formal` runs the SymbiYosys proofs outside CI.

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
| sequential reads, four ports, full build | 90% of 40.96 GB/s | 92.7% | `make test-top_seq_bw` |
| random 64-byte reads and writes 2:1, both ranks | 65% of 40.96 GB/s | 70.9% | `make test-top_rand_bw` |
| R beats, W beats and line requests per cycle of one port, together | 1 each | 0.995 R beats, 1.000 W beats, 1.000 read and 1.000 write lines | `make test-lh_axi_throughput` |
| benign generators (sequential, uniform random, Zipf), tracker-induced commands | 0 | 0 | `make test-top_rh_benign` |
| bandwidth a benign port keeps while another port runs a many-sided attack on one sub-bank | 80% of its unattacked bandwidth | 25.6% | `make test-top_rh_benign_bw` |
| tracker against its reference model, trigger and event outputs cycle by cycle | no mismatch | no mismatch in 11 tests | `make test-lh_rh_random` and the other `lh_rh_*` tests |
| ordering model | under 5 minutes | 3,387,462 states, no error, 2 to 3 minutes | `make model` |
| tracker pipeline model (1 entry, 2 sub-banks, 2 rows, T 3, L 1) | under 5 minutes | 683,620 states, no error, about 2.5 minutes | `make model` |

The reduced build (one subchannel, one rank, 8 banks) runs the same tests. It
reaches 84.0% of its own peak for sequential reads (`make
test-top_reduced_seq_bw`) and 28.3% for random traffic (`make
test-top_reduced_rand_bw`).

`make formal` proves on the RTL, by k-induction, that in a LIGHT sub-bank no
row gets 2T ACTs since its last count trigger and the window boundary before
the last one, and in a LIGHT or OVERLAP sub-bank no row gets T since its last
count trigger or boundary (`lh_rh` at 4 entries, 2 and 4 sub-banks, 16 rows, T
of 8, sampling free). For `lh_mit` at two banks and 16 rows, under a model of
the row picker and bank timers, it proves that no trigger is dropped, that a
retiring entry has activated every victim of its trigger, and that every entry
retires within the mitigation bound with the model's timing in place of the
DRAM terms. It also still proves the algorithm model in `formal/lh_rh_seq.v`.
The assumptions and gaps are listed in the verification document.

Synthesis on ASAP7 at 320 MHz is set up (`make synth`), but neither the full
nor the reduced build has been synthesized to the end, so their cell count,
area and slack are not measured. Single units were synthesized with `make
synth-unit`, which runs the same flow on one unit without timing. `lh_ecc`,
`lh_phy`, `lh_csr` and `lh_map` have not been synthesized with it. Layout has not been run. Line and
branch coverage are not run yet.

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack at 320 MHz, slow corner, full build | 0 or more | not measured | `make synth` |
| cells and area, full build | none set | not measured | `make synth` |
| lh_axi, one copy | none set | 92,546 cells, 14,976.7 um2 with 37 tiles | `make synth-unit UNIT=lh_axi` |
| lh_bank, one copy | none set | 51,813 cells, 5,850.7 um2 | `make synth-unit UNIT=lh_bank` |
| lh_rh, one copy | none set | 34,234 cells, 10,182.4 um2 with 22 tiles | `make synth-unit UNIT=lh_rh` |
| lh_mit, one copy | none set | 125,132 cells, 15,770.8 um2 | `make synth-unit UNIT=lh_mit` |
| lh_ref, one copy | none set | 1,041 cells, 130.9 um2 | `make synth-unit UNIT=lh_ref` |
| lh_sched, one copy | none set | 279,348 cells, 32,644.3 um2 with 13 tiles | `make synth-unit UNIT=lh_sched` |

## Known issues

Tests that fail are listed in `dv/known_issues.txt`, one line each with its
reason, and CI reports them as skipped. At the time of writing:

- `top_rh_benign_bw`: the benign port keeps 25.6% of its unattacked
  bandwidth beside the 28-row many-sided attack, against the target of 80%.
  It kept 39.5% before the tracker was wired in, so most of the loss comes
  from how the scheduler serves the attacker's single-bank stream. That cause
  is not found yet.
- `top_rh_back_to_back`: the scoreboard, the bound checks and the oracle find
  no error, but the test's own check sees no two ACTs to one sub-bank two
  cycles apart, so its traffic does not reach that corner case.
- `top_rh_meter`: a throttled port admitted 1,672 lines in a throttled span
  where the test allows 1,600. The test's slack of 16 lines per span for
  reads buffered ahead of the line splitter is an assumption, not a figure of
  the specification, and which side is wrong is not decided yet.
- `top_reduced_seq_bw`: 84.0% of the reduced build's own peak, below the 90%
  the test applies (the full build passes).
- `make formal` (outside CI): see below.

Other known weaknesses and gaps:

- Power-down, self-refresh and clock gating are unit-tested only: `lh_pm` is
  not wired into the subchannel, the row picker or `lh_csr`, `cg_test_en` is
  not used yet, and the idle target is not measured. The patrol scrub's pause
  input is tied low, so the scrub does not pause yet.
- No test completes a patrol scrub pass. The smallest configuration has 2^22
  lines per subchannel (reduced build) and the scrub keeps one line
  outstanding, so `IRQ_STATUS.SCRUB_PASS` is not checked.
- The register checker compares `irq` only with IRQ_STATUS bits 0 to 11, which
  it can see inside `lh_csr`. Bits 12 to 15 are checked at the ports by the
  chipkill tests.
- The tracker's reset configuration (T 2048, L 512) spills uniform random
  benign traffic into HEAVY over a full 32 ms window by reasoning (about 12,800
  ACTs reach L, and a sub-bank can see about 26,800 in a window at the random
  bandwidth). The tests use short windows and do not show this.
- Tracker stage C (24 tag compares, entry select, decrement-all) meets 320 MHz
  in a stand-alone synthesis of that stage only after buffering, with 30 ps of
  slack; with real wires it is expected to fail.
- `make formal` fails. `lh_mit` used to serve a mitigation ACT against a head
  low end that a widening trigger lowered in the cycle of the offer, so the
  new lowest victim was never activated (task `lh_mit_formal serve`). A bank
  is no longer offered in the cycle of its own widening, and `serve` now
  passes by k-induction. Task `served` (abc pdr) did not decide within its
  240-second limit after the fix, and the cover task fails because its cover
  of a widening in the cycle of a taken offer can no longer be reached. The
  cover has not been rewritten yet.
- The formal proofs of `lh_rh` take the LIGHT, OVERLAP and HEAVY conditions
  from the tracker's own mode, fix T at 8 and use one rank. The proof of
  `lh_mit` replaces the scheduler and the bank timers by a model without
  refresh and never queues more than two entries in a bank. The mitigation
  bound twins in `lh_mit_chk` run in every top-level test, with the bound of
  the interface specification (a REFSB is charged as a REFAB there).
- Three mutant rows are equivalent to the RTL: m016 and m030 unconditionally
  (eqy), and m026 only while init done does not fall without a reset (a miter
  proved by sby). Two waivers are allowed, so m016 and m030 are waived and
  lh_sched, whose rows are otherwise all killed, does not run its mutants in
  CI. The lh_mit rows are drawn but not run yet: their tests now pass, but
  each row needs its own top-level build of about 20 minutes. See
  `doc/verification_mutants.rst`.
- The mitigation bound of the interface specification is argued from the
  row picker's order, not proved. Round-robin order among the banks with
  mitigation work may let a bank of another rank or bank group go first more
  than once while `T_RRD_S`, `T_RRD_L` or `T_FAW` holds a bank back.
  `lh_mit_chk` checks the bound for every entry, but only in the
  configurations that the tests run.
- `make synth` has not completed on either build, so no failing path is known
  and none has been fixed. The longest expected paths are
  the scheduler's pick (issue-register masks, 64-entry readiness select and
  age order, now also the mitigation hold), tracker stage C, and the W path
  of a port (WREADY to the per-transaction counters). `rd_phy_err` has a
  short combinational path from `m_phy_rdata_valid`.
- The first full-build synthesis ran for hours for two reasons. read_slang
  made every unpacked array a memory with one write port per unrolled
  assignment, most of them in lh_mit and the scheduler queues, and ABC's speed
  script repeats its choice computation six times, which is slow on the
  replicated per-bank logic of lh_bank and lh_mit. The flow now reads without
  implicit memories and maps with the ABC area script. The area script trades
  some delay for run time, so the slack it reports is pessimistic.
- Synthesis is large for a controller. One copy of lh_sched is 279,348 cells,
  107,348 of them in the per-bank views of the row picker. One copy of
  lh_bank is 51,813 cells because each of its 277 timers has its own
  subtractor and compare, and one copy of lh_mit is 125,132 cells for its 64
  four-entry queues. The Yosys run of lh_sched alone took 36 minutes, most of
  it in ABC on the row picker. The full build
  is far past the 40,000 cells at which layout moves to the reduced build.
- The transaction table of `lh_axi_ar` (64 entries of 88 bits) is held in
  flops, although arrays over 4,096 bits belong in the RAM wrapper. The
  address field is read at three indices in one cycle, so the table does not
  fit one 1R1W tile as it stands.
- `make pnr` is not written yet. Coverage is not run.
- `top_same_id_line` provokes the reordering it checks for in only a few runs,
  and `top_merge_chain` cannot see from the ports that the older write was
  still queued.
- CI takes longer than the ten minutes aimed at, mostly in Verilator builds of
  the subchannel and top-level testbenches.
