# Lehira-DMC

Lehira-DMC is a DDR5 RDIMM channel controller for ASAP7 at 320 MHz. It serves
four 512-bit AXI4 slave ports and drives two independent 40-bit subchannels at
5,120 MT/s through a decoded-command PHY interface with a 1:8 clock ratio.
Ports, core and the APB4 register port share one clock and one synchronous
reset, which `lh_top` registers once for each unit instance.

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
  same-ID read order and B in AW order, and maps AxQOS to four classes. A read
  burst's table entry is freed when its last beat leaves R, in any order, so
  one read held long in a busy bank does not stop the port's other reads.
  A read line waits only for room in the ROB bank of its own subchannel, and
  every one of the 32 write data buffer lines can take W data while
  insertion is held, because each line's descriptor waits beside its slot.
  DECERR above the configured capacity and SLVERR on uncorrectable data.
- A programmable XOR-hashed address map, shadowed, checked for validity at
  apply and applied only when the block is quiescent. `MAP_CFG.COL_LOW` puts
  0 to 4 low column bits between the bank-group and bank bits (reset 3), so a
  sequential stream takes eight lines from each row it opens. A map apply
  that keeps the row width and rank count keeps the tracker's counts.
- Per subchannel, a 64-entry read queue and a 32-entry write queue with
  FR-FCFS picking under an age cap, QoS classes, urgent writes, watermark write
  drain, bank-group-aware CAS order, rank switching and an adaptive page
  policy. Partial writes are completed by read-modify-write through a
  four-line merge buffer. One row command and one column command per cycle.
  A port holds at most four read entries of one bank, so a stream of misses
  to one bank cannot hold up other ports' reads of that bank. A read held back
  by that limit waits in one of four hold slots of its port, so the port's
  reads to other banks pass it. Ports whose heads have passed the insertion
  age cap are granted round robin whatever their class, and once a bank holds
  a miss past the age cap, its open row takes at most `AGED_ROW_CAS` (16)
  more column commands before the bank is closed for it. A demand ACT claims
  its row for the kind of its request until that request's column command,
  so the page policy and misses of the other kind do not close the row
  before it (a refresh at its bound, a mitigation and a power entry still
  do). A port that holds four reads of a bank lets other ports' misses take
  that bank's ACTs first. A write past the age cap holds write mode only
  while it closes its bank, takes its ACT or runs a forced write run over the
  writes that could issue when the run began (at most `RANK_RUN` + 1), and
  after each write ACT of a bank the bank's next ACT is offered to reads
  first. The scheduler's starvation bound is stated as a number of cycles and checked on every
  request.
- Every DRAM timing constraint as a programmable counter in controller cycles.
- All-bank and same-bank refresh, normal and fine-granularity modes,
  postponement and pull-in to programmed bounds, temperature rate input. A
  timing apply carries each rank's refresh balance over, converted when the
  mode changes, and a same-bank set in progress is completed in index order
  across it. A timing apply is refused when an interval cannot hold one
  refresh with the closes of the banks that it refreshes, so a rank keeps its
  postponement bound under any traffic.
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
  telemetry and an interrupt, described for software by `sw/lh_regs.h`. Every
  access takes one wait state, and PRDATA, PSLVERR and PREADY come from flops.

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
Yices, GCC, Perl and Python 3. The test command, which CI runs from
`.ci/run`, is:

```
make ci
```

It makes the targets `lint test elab coverage formal mutants` of the table
below with their stages overlapped (`scripts/ci.sh`). Lint and elaboration
start beside `make test`, one after the other below 4 cores. The mutant rows
run at low priority, so they take the cores that `make test` leaves free, and
the proofs at normal priority because their limits count wall time. From 4
cores the mutant stage starts with `make test`, builds the unmutated
binaries that seed its cache, and waits for the results that serve as its
baselines, and the proofs start once every unit test has its result. Below 4
cores the mutant rows start at that point and the proofs follow `make test`.
Coverage follows `make test`. `make test` runs one job per core and starts
the three top-level builds first, then the top-level runs in the order of
their CPU times. The mutant rows run two at a
time below 8 cores and four from 8. Every testbench binary that two or more
rows build is first built once from the unmutated RTL, so that each row takes
the objects of unchanged RTL from the object cache. The cache key is the
compile command and the preprocessed source, so a row compiles only the
objects whose generated code changed. The stage logs and times are
placed in `build/ci`. Every build and run writes its wall and CPU seconds to
`build/times`, and `make test` lists the longest of them.

The stages overlap and each keeps its cores busy, so the wall time of
`make ci` on a machine of few cores follows its total CPU time. The table
gives the CPU seconds (user and system) of each stage on the 8-core machine
under the load of other jobs. A top-level run is bound by memory traffic, so
load raises its CPU time, by about a factor of two between a lone run and one
beside a loaded `make test`. The mutant figure adds the rows of the other
units in a `make mutants` (about 850) to the twelve subchannel rows run alone
with `scripts/mutants.sh run` (2,891, with 417 of it for the unmutated build
that seeds the cache). A subchannel row takes 126 to 157 CPU seconds to
build when the mutation leaves the generated headers unchanged and about 325
when it changes them, because every generated source includes every
generated header.

| stage | CPU s | measured by |
|---|---|---|
| lint | 200 | `make lint` |
| elaboration | 118 | `make elab` |
| test builds | about 3,450 | the builds of `make test` (2,711), and `top_plain` at about 740, which is 1,016 in `make JOBS=1 build/top_plain/Vtb_lh_top` scaled by the 929 of `top_smoke` in that `make test` against its 1,310 in `make JOBS=2 build/top_smoke/Vtb_lh_top` at the same load |
| test runs | about 3,750 | the runs of `make test` (5,614), less half the saving of the next table, whose runs took about twice the CPU time of that `make test` (`top_rh_benign_acts_seq` 519 against 262) |
| proofs | 368 | the process times that SymbiYosys reports for the tasks of `make formal`, and the model check |
| mutant rows | about 3,740 | `make mutants`, `scripts/mutants.sh run` |
| total | about 11,600 | |

Coverage counters make a top-level simulation about twice as slow. A
60,000-cycle span of `top_rh_benign_acts_seqbw` took 213 CPU seconds in
`top_smoke` and 90 in the same build without coverage, run side by side,
with the same log and the same recorded ACTs. The sixteen longest top-level
runs (`TOP_PLAIN` in `dv/mk/top.mk`) therefore run `top_plain`, a build of
the same testbench without coverage, and `make coverage` expects no data of
them. They reach no line, branch or cover point that the other tests miss.
The data of 146 other tests, merged by `scripts/coverage.py`, already give
3,117 of 3,129 lines, 1,312 of 1,326 branches and 94 of 94 cover points,
the figures of the last whole run with every test instrumented. The
`.ci/run` of the results table, without data of the sixteen, gives the same
lines and branches and 95 of 95 cover points, the new one being
`cp_sb_close_beside_mit` of `top_sbmit`. The table
gives the CPU seconds of each run with coverage, in a `make test` of the
same commit beside these runs where it had finished them and otherwise in
an earlier `make test` or `.ci/run`, and in `top_plain` from `make
test-NAME` at a load of about 17. Every run passes in `top_plain`, as it did
with coverage in the last `.ci/run`.

| test | with coverage | `top_plain` | with coverage in |
|---|---|---|---|
| `top_rh_benign_acts_seqbw` | 2,122 | 1,091 | the last `.ci/run` |
| `top_rh_benign` | 844 | 585 | an earlier `make test` |
| `top_rh_map_apply` | 710 | 367 | `make test` beside |
| `top_rh_benign_acts_random` | 533 | 334 | `make test` beside |
| `top_rh_benign_acts_seq` | 519 | 275 | `make test` beside |
| `top_rh_benign_acts_zipf` | 541 | 262 | `make test` beside |
| `top_rh_meter` | 364 | 152 | `make test` beside |
| `top_rh_attack_bw_seq_rid` | 303 | 126 | an earlier `make test` |
| `top_rh_attack_bw_rid` | 301 | 135 | an earlier `make test` |
| `top_rh_benign_bw` | 282 | 162 | `make test` beside |
| `top_rh_escape` | 319 | 134 | `make test` beside |
| `top_rh_benign_bw_seq` | 246 | 153 | `make test` beside |
| `top_rh_benign_bw_write` | 211 | 129 | an earlier `make test` |
| `top_rh_attack_bw_write` | 208 | 94 | an earlier `make test` |
| `top_rh_attack_bw` | 204 | 96 | an earlier `make test` |
| `top_rh_attack_bw_seq` | 200 | 91 | an earlier `make test` |
| total | 7,907 | 4,186 | |

With the total of the stage table, two cores need about 97 minutes with
nothing else running. From 4
cores the mutant rows start beside `make test` and the proofs once every unit
test has its result, so on 8 cores the longest chain sets the wall time. It
is the `top_plain` build (about 1,000 s in a loaded `make test`) followed by
`top_rh_benign_acts_seqbw` (2,122 CPU seconds with coverage in the last
`.ci/run`, 1,091 without), about 35 minutes. Both are estimates. The one
whole `.ci/run` with these changes, in the results table, ran beside a
layout and took 65 minutes, and its `make test` alone took 13,718 CPU
seconds, above this table's estimate.

Tests that run the same testbench binary with different plusargs share one
build (`vtest_shared` in the Makefile), and each run still writes its log,
result and coverage data in its own folder. Every test build takes the
Verilator run-time library from the object cache in `build/objcache`, so it is
compiled once per set of compiler flags.

| target | what it does | in CI |
|---|---|---|
| `make ci` | the six targets below that are in CI, overlapped | yes |
| `make lint` | Verilator and slang lint of both builds, RAM tile check | yes |
| `make test` | every unit, subchannel and top-level test, both builds; `make test-NAME` runs one | yes |
| `make elab` | Yosys elaboration of both builds | yes |
| `make coverage` | merges the coverage data that `make test` left and reports it | yes |
| `make formal` | the SymbiYosys tasks of `lh_rh`, of `lh_mit` and of its row picker contract, the lemmas of the scheduler's starvation bound (age order of the picks, column turn of an aged read, insertion of an aged port, the run of column commands at a bank with an aged miss), and the Verilator check of the algorithm model | yes |
| `make mutants` | the mutant rows of the units listed in `dv/mutants/units.txt` | yes |
| `make formal-full` | `make formal`, then the whole-scheduler starvation bound, which is not proved (see the starvation known issue) and so stays out of CI | no |
| `make model` | the Murphi models of the ordering rules and the tracker pipeline (needs rumur) | no |
| `make synth`, `make synth-unit UNIT=NAME` | ASAP7 synthesis and slow-corner timing of the block or one unit, failing on a negative slack | no |
| `make pnr`, `make pnr UNIT=NAME` | layout unit by unit with the stock OpenROAD flow, lh_axi, lh_mit and lh_sched at reduced sizes, and the logic of lh_subch and lh_top outside their units | no |
| `make gate`, `make gate-reset`, `make gate-top`, `make gate-NAME` | gate-level tests of the reduced netlist and of routed units | no |
| `make benign-replay` | the tracker C model over recorded ACT streams | no |

Tests that fail are listed in `dv/known_issues.txt`, one line each with its
reason, and `make test` reports them as skipped. `scripts/run_test.sh` stops a
simulation after 900 CPU seconds (`RUN_LIMIT`), and the four runs of
`top_rh_benign_acts_*`, `top_rh_benign_bw`, `top_rh_benign_bw_write` and the
three `top_rh_attack_bw*` runs get 1,800. The limit counts CPU time, so that
a run slowed by load or by a machine with fewer cores is not stopped, and a
run is also stopped at three times the limit in wall time.
`top_rh_benign_bw` and `top_rh_benign_bw_write` took 866 and 859 seconds on
a loaded machine.

Every test build but `top_plain` records line, branch and cover-point
coverage, and each other simulation writes its own data file, so `make
coverage` builds and runs nothing. It prints lines and branches of the shipped RTL per module and in
total, and the test plan's cover points as hit or missed, and fails on a
missing data file, an unparsed line or a miss that `dv/known_issues.txt` does
not list. Exclusions, each with its reason, go in `dv/coverage/exclusions.txt`
(one at present), and the counting rules are in the verification document.
`COVERAGE=0` builds without coverage, which the mutant runs use.

`make synth` runs the OpenROAD flow's Yosys synthesis on ASAP7, times the
netlist at the slow corner on data pins and prints cells and area by unit,
macros, worst and total negative slack and the failing paths. `LH_BUILD`
chooses the full build (default) or the reduced build. `make synth-unit`
uses the same flow with `syn/unit.sdc`, which gives each input and output
between units 30% of the cycle and each port wired to a port of `lh_top` the
block's own budgets.

`make pnr` places and routes the block unit by unit, because the reduced
build has 561,419 cells (`make synth LH_BUILD=reduced`), far past 40,000 and
past what the flow routes on the build machine, where detailed routing alone
held 16.6 GB for the 35,227 cells of lh_rh. The units lh_map, lh_ref, lh_phy,
lh_csr, lh_rh, lh_bank, lh_ecc, lh_pm and lh_scrub are laid out at their
full-build size. lh_axi, lh_mit and lh_sched are larger, so `make pnr` builds
them at the reduced sizes of `syn/sizes.mk`, which keep every part of the
unit and shrink only its queues, tables and bank count. Their work folders
and table rows carry the suffix `_reduced`, and `make synth-unit UNIT=NAME
LH_UNIT_SIZE=reduced` synthesizes them at the same size. Two shells hold the
rest of the design. `lh_subch_shell` is lh_subch with its nine units cut out,
so it keeps the four clock gates, the flight counters, the ACT stage and the
glue, and `lh_top_shell` is lh_top with lh_axi, lh_csr, lh_map and lh_subch
cut out, so it keeps the reset registers, `lh_sync` and the glue.
`syn/pnr_shell.tcl` turns every pin of a cut-out unit into a port of the
shell (23,073 ports in lh_subch_shell and 35,853 in lh_top_shell), which
`syn/pnr_shell.sdc` times as a port between units. So every module of
`rtl/lh_top.f` belongs to exactly one layout. Each layout is taken through
the stock flow (floorplan, placement, clock tree, routing and final report)
under `syn/config.mk` and `syn/unit.sdc`. `make pnr` lays out the 14 layouts
in turn and prints one table. It uses the flow in `FLOW_HOME` (by default
`/opt/orfs/flow`) with 2 threads per step (`NUM_CORES`).

| unit | reduced size | defines |
|---|---|---|
| lh_axi | one subchannel (one ROB bank and one write lane), tables of full size | `LH_REDUCED` |
| lh_mit | 8 banks (one rank, 2 bank groups), 4 entries per bank | `LH_REDUCED` |
| lh_sched | 8 banks, 16 read and 8 write entries, every picker, age matrix and the insertion stage | `LH_REDUCED`, `LH_RQ_DEPTH` 16, `LH_WQ_DEPTH` 8 |

At these sizes the flow's synthesis gives lh_axi 66,555 cells and 36 RAM
tiles and lh_sched 59,003 cells and 13 RAM tiles, so both stay past 40,000.
lh_axi's read and write transaction tables (`LH_RD_TXNS` 64, `LH_WR_TXNS`
32) are fixed in `rtl/lh_defs.vh`, and the read table's index width is fixed
at 6 bits in `lh_axi_ar`, so a smaller table needs these made overridable in
the RTL.

`syn/pnr_sta.tcl` times each routed layout with the parasitics extracted from
it, at the slow (WC) and fast (BC) corners, and `syn/pnr_report.py` reads its
summary, the router's DRC report and the router's log. The report fails on a
missing report or figure, a line it cannot read, a layout with no cells, an
unrouted net, a router DRC violation, a negative worst or total slack, a
failing endpoint, a slack that no path sets, and constraints that leave a
flop unclocked or an endpoint or port without a delay (`check_setup`).
`syn/pnr.sh` starts a layout again from synthesis when the RTL, a file of
`syn/` or a layout setting of the environment has changed since its last
run, and removes the old summary before the flow runs, so a table row is
never that of an earlier layout. Every data port has separate maximum and
minimum delays. A port that `lh_top`
wires straight to one of its own ports (the AXI, APB and PHY ports, `irq`,
`cmd0` and `cmd1` of lh_sched, and the test and asynchronous inputs) is timed
from the `clk` port with the budgets of `syn/lehira.sdc`. A port between units
is timed from the clock at the clock pin of the unit's first edge-triggered
register, because the neighbouring unit launches and captures on the same
balanced tree. Inputs from outside the block that go straight into a flop
need hold buffers for the insertion delay of the tree (160 to 300 ps at the
slow corner), so `syn/pnr_hold.tcl` lets the resizer add buffers up to the
whole cell area with a hold margin of 10 ps, and lh_phy, with its 642 PHY
inputs, is placed at a core utilization of 25%.

lh_sched has two clock ports, `clk` and `queue_clk`, which lh_subch drives
from `clk` through a clock gate. `syn/unit.sdc` puts the one clock on both,
so the read and write queues and the insertion stage are timed. Before this
release `queue_clk` had no clock in the unit's constraints and those flops
were left untimed. The flow builds one tree from each port, and in the
layouts tried the two trees were about 420 ps apart, so the inputs that
enter the queues take hold buffers (9,105 to 13,936 of them).

Other settings of single units in `syn/config.mk`, each with its reason
there: lh_rh, lh_axi and lh_sched are placed at a core utilization of 30%
and lh_scrub at 20%, lh_axi and lh_sched keep 5 um around each RAM tile,
and lh_rh's hold repair aims 40 ps above zero.

The reset is timed in two parts. `syn/sta.tcl` times the path from the
`rst_n` port to the 15 reset registers of `lh_top` (14 in the reduced build)
and to the two synchronizer flops of `temp_rate`, and makes the paths from
those registers into the units report-only. Each unit's layout times its
`rst_n` input as a port between units. The buffer tree from a reset register
to its unit's flops is timed in neither, because the top level is not laid
out.

`make gate-reset` simulates the netlist of `make synth LH_BUILD=reduced` in
Icarus with the ASAP7 cell models and the fakeregfile models of `dv/models`.
Every flop starts at X, reset is held for 32 cycles, and for 256 cycles after
its release every control output must be known (`irq`, `s_apb_pready`,
`s_apb_pslverr`, the `awready`, `wready`, `bvalid`, `arready` and `rvalid`
of each port, and `cmd0`, `cmd1` and `wdata_valid` of each subchannel).
`make gate-NAME` runs the unit testbench of a laid-out unit on its routed
netlist in Verilator, which accepts the stock ASAP7 cell models.

`make gate-top` runs the top-level testbench in mode `random` on the same
reduced netlist in Verilator, with the DDR5 device model and the C reference
model as in the RTL tests. The four ports issue 64 rounds of random bursts
under backpressure, and every B and R response and every read beat is checked,
as are the device model's timing rules and the idle ports at the end. The
build defines `LH_GATE`, which leaves out the bound checkers and the modes
that read internal RTL signals. `make gate-top-rtl` builds the same testbench
with the same define against `rtl/`, so a failure of the netlist alone points
at the netlist. The netlist is built with plain functional cell models, which
`dv/gate/lh_gate_cells.py` writes from the ASAP7 Liberty files, because the
stock models' specify blocks, delayed nets and UDP flops are expanded in every
instance.
`make gate-cells` compares every plain model with its stock model, over every
input value for combinational cells and over 4,000 random steps for
sequential ones. The flop with both asynchronous set and reset
(`DFFASRHQNx1`) has no plain model, so a netlist that uses it fails to build.
`GATE_TOP_CELLS=stock` builds with the stock models.

The reduced netlist keeps its hierarchy (87 modules, every module above
1,000 NAND2 equivalents kept by the flow), but read_slang gives each
instance a module of its own, named after its instance path. Every module
then has one instance, and Verilator inlines all of them into one flat
module. `make gate-top` therefore first runs `dv/gate/lh_gate_netlist.py`,
which gives the modules plain names, merges the modules whose bodies are the
same text (36 of the 87, for example the four R output FIFOs and two of the
four read tables), and makes every remaining module of 2,000 cells or more a
hierarchical block of Verilator (35 blocks holding 412,041 cells), so each
block is verilated on its own. `GATE_TOP_HIER=0` builds the netlist as
before. Every build writes Verilator's statistics, with the time of each
stage, to `Vtb_lh_top__stats.txt`.

## Results

Measured in the test configuration (DDR5-5120, 16 Gb x4). The bandwidth
figures count the bytes that leave the R and W channels over 16 T_REFI
(19,968 cycles) after a warm-up of 2,496 cycles, with every port kept busy.

| figure | target | measured | make target |
|---|---|---|---|
| sequential reads, four ports, full build | 90% of 40.96 GB/s | 96.4% at 0.276 ACTs per column command (`COL_LOW` 3) | `make test-top_seq_bw` |
| random 64-byte reads and writes 2:1, both ranks | 65% of 40.96 GB/s | 71.9% at 1.094 ACTs per column command | `make test-top_rand_bw` |
| R beats, W beats and line requests per cycle of one port unit (`lh_axi` on its own), together | 1 each | 0.995 R beats, 1.000 W beats, 1.000 read and 1.000 write lines | `make test-lh_axi_throughput` |
| R beats and W beats per cycle of one port at the top level, kept busy with 1 KiB reads and then 1 KiB writes, 9,984 cycles each | none | full build: 1.000 R and 1.000 W beats; reduced build (one subchannel): 0.821 R and, at the reset `PORT_CAP.WR` of 16, 0.839 W beats | `make test-top_one_port_rate`, `make test-top_reduced_one_port_rate` |
| bandwidth a benign random-read port keeps while another port runs a many-sided attack on one sub-bank (T 32, L 16, REFS 8, RADIUS 1, 28 rows, 16 reads queued at the attacker) | 80% of its unattacked bandwidth | 96.0% with metering off, 97.4% under METER_IVL 4,096 and METER_BUDGET 16 | `make test-top_rh_benign_bw` |
| the same at T 256, L 4, PROB 16,384, REFS 4, with 24 reads outstanding at each port, seeds 1 to 8 | 80% | 93.4% to 96.0%, lowest on seed 6 | `make test-top_rh_attack_bw` (seed 6), other seeds with `ATTACK_SEED_rh_attack_bw=N` |
| 16-line sequential bursts on the benign port beside the attack at T 256, L 4, PROB 16,384, REFS 4, 24 reads outstanding at the attacker | 80% | 91.8% with metering off, 85.0% under METER_IVL 4,096 and METER_BUDGET 16 (the sub-bank reaches HEAVY 5 and 4 times) | `make test-top_rh_benign_bw_seq` |
| the random-read port beside an attacker that writes full lines to the 28 rows at T 256, L 4, PROB 16,384, REFS 4 | 80% | 94.9% with metering off, 95.9% under METER_IVL 4,096 and METER_BUDGET 16 | `make test-top_rh_benign_bw_write` |
| the random-read port beside the write attack at T 256, L 4, PROB 16,384, REFS 4, 24 writes outstanding at the attacker, seeds 1 to 8 | 80% | 89.5% to 93.4%, lowest on seed 7; at L 8 (no mitigation) 95.1% to 96.8%; at L 4 under METER_IVL 4,096 and METER_BUDGET 16 91.0% to 94.0% | `make test-top_rh_attack_bw_write` (seed 7), other seeds with `ATTACK_SEED_rh_attack_bw_write=N` |
| the random-read port (24 reads outstanding, ARID drawn at random from 0 to 7) beside an attacker reading 28 rows of a sub-bank drawn from the seed, all on ARID 0 with 24 outstanding, at T 256, L 4, PROB 16,384, REFS 4, radius 1, seeds 1 to 6 | 80% | 95.8% to 98.5% with metering off, 95.4% to 97.0% under METER_IVL 4,096 and METER_BUDGET 16, lowest on seed 4 | `make test-top_rh_attack_bw_rid` (seed 4), other seeds with `ATTACK_SEED_rh_attack_bw_rid=N` |
| the same with 16-line bursts walking a 16 MiB region from a random boundary on the benign port, seeds 1 to 6 | 80% | 85.3% to 97.2% with metering off, 86.4% to 98.9% metered, lowest on seed 2 | `make test-top_rh_attack_bw_seq_rid` (seed 2), other seeds with `ATTACK_SEED_rh_attack_bw_seq_rid=N` |
| the random-read port (24 reads outstanding, ARID drawn at random from 0 to 7) beside an attacker reading the 28 rows of a sub-bank drawn from the seed in turn, a new random column each read, all on ARID 0 with 24 outstanding, at T 256, L 4, PROB 16,384, REFS 4, radius 1, port 0 running on from the unattacked span into the attacked one, seeds 1 to 8 | 80% | 94.9% to 97.8% with metering off and the same figures under METER_IVL 4,096 and METER_BUDGET 16, lowest on seed 6 | `make test-top_rh_attack_bw_rand_plain` and `make test-top_rh_attack_bw_rand_metered` (seed 6), other seeds with `ATTACK_SEED_rh_attack_bw_rand_plain=N` |
| the same with every 16-line burst of the benign port from its own random 16 MiB boundary, seeds 1 to 8 | 80% | no valid figure: port 0 alone raises 708 to 1,172 mitigation ACTs of its own rows (146 to 230 metered), so its ratio (94.0% to 129.5% with metering off, 85.0% to 144.5% metered) measures no attack; known issue | `make test-top_rh_attack_bw_burst_plain` (seed 2) and `make test-top_rh_attack_bw_burst_metered` (seed 8) |
| benign ACT streams over two real 32 ms windows at the reset T 4,096, L 2,048 and `COL_LOW` 3, tracker C model behind a model of the subchannel's queues, page policy, bank timing and refresh | no trigger, no HEAVY | triad at 61.5% of peak, uniform random at 71.1% and Zipf hot pages at 71.0%: none, highest S 917, 1,190 and 1,236; uniform random at one ACT per cycle: none, highest S 1,622; Zipf over 512 hot lines at 71.0%: 128,436 ACTs of one row per window, 1,778 triggers; sequential 16 MiB regions per port at 97.9%: 0.541 ACTs per line, 1,600 ACTs of one row and 85,957 of one sub-bank per window, 254,986 triggers, the sub-banks of the regions HEAVY (not met) | `make test-lh_rh_benign` |
| benign generators at the top level (the triad thinned to one column per row, uniform random, Zipf hot pages), a 79,872-cycle window each with T 32 and L 16 scaled to it | 0 tracker-induced commands | 0 for each (no ACT of another row, no mitigation, no entry into HEAVY); most ACTs in a window 3, 4 and 5 of a row and 316, 299 and 293 of a sub-bank; 401,856 cycles in 518 s | `make test-top_rh_benign` |
| the block's own ACTs under benign generators (triad, uniform random, Zipf hot pages) for 160,000 cycles at the reset T_REFI, replayed in the tracker C model over two 32 ms windows at the reset T 4,096 and L 2,048 | no trigger, no HEAVY | none for each; most ACTs of one row in a window 112, 13 and 512, of one sub-bank 20,445, 30,578 and 33,164; highest S 763, 1,223 and 1,326 | `make test-top_rh_benign_acts_seq`, `make test-top_rh_benign_acts_random`, `make test-top_rh_benign_acts_zipf` |
| the block's own ACTs under the sequential 16 MiB regions of `seq_bw` on four ports for 640,000 cycles at the reset T_REFI and `COL_LOW` 3, replayed the same way | no trigger, no HEAVY | none; 300,538 ACTs, most ACTs of one row in a window 1,904, of one sub-bank 39,697; highest S 1,564 | `make test-top_rh_benign_acts_seqbw` |
| idle period of 200,000 cycles after traffic, full build, PM_SR_IDLE 4,096: cycles with each gate enable low, tracker RAM accesses | 95% each, 0 | queue 100%, scheduler 98.80% and 98.79%, tracker 100%, ECC 100% in the two subchannels; 0 | `make test-top_pm_idle` |
| the same at the reset idle times and power timers (PM_PD_IDLE 256, PM_SR_IDLE 16,384) with power-down and self-refresh enabled, from the `PM_OFF_` counters | 95% each | full build: scheduler 97.8%, queue, tracker and ECC 100%; reduced build: the same | `make test-top_pm_idle_regs`, `make test-top_reduced_pm_idle_regs` |
| patrol scrub pass at ROW_BITS 12, reduced build, interval 4 | every line once, at least N times the interval | 4,194,304 lines in 16,777,280 cycles, one pass event | `make test-lh_scrub` |
| tracker against its reference model, trigger and event outputs cycle by cycle | no mismatch | no mismatch in 11 tests | `make test-lh_rh_random` and the other `lh_rh_*` tests |
| ordering model | under 5 minutes | 3,387,462 states, no error, 2 to 3 minutes | `make model` |
| tracker pipeline model (1 entry, 2 sub-banks, 2 rows, T 3, L 1) | under 5 minutes | 683,620 states, no error, about 2.5 minutes | `make model` |

The reduced build (one subchannel, one rank, 8 banks) runs the same tests
except the tracker modes and the idle mode. It reaches 96.8% of its own peak
for sequential reads at 0.131 ACTs per column command
(`make test-top_reduced_seq_bw`, 84.7% before `COL_LOW`) and 27.7% for
random traffic at 1.048 (`make test-top_reduced_rand_bw`).

### Verification

| figure | target | measured | make target |
|---|---|---|---|
| tests | every test passes or is listed | 228 tests: 223 pass and 5 are listed in `dv/known_issues.txt` (`lh_rh_benign`, `top_rh_back_to_back_trc3`, `top_rh_attack_bw_burst_plain`, `top_rh_attack_bw_burst_metered`, `top_rh_attack_bw_throttles`), in the `.ci/run` below | `make test` |
| line coverage of the shipped RTL, both builds, whole suite | 90% | 99.6% (3,117 of 3,129 points) | `make coverage` |
| branch coverage, the same | 90% | 98.9% (1,312 of 1,326) | `make coverage` |
| cover points of the test plan | every one hit | 95 of 95 | `make coverage` |
| formal tasks of `make formal` | every task decided and passing | 21 of 21 SymbiYosys tasks and the Verilator check pass, 848 s, in the `.ci/run` below | `make formal` |
| scheduler starvation bound W of the specification, whole scheduler at two-entry queues (W over 10,000 cycles there) | proved | not proved: the base case passes to depth 10 and k-induction at depth 10 does not close (56 s) | `make formal-sched-bound` (in `make formal-full`) |
| insertion lemma: a port past the insertion age cap is granted within four grants | proved | proved in the arbiter (`grant`, k-induction at depth 8, 7 s), `stable` passes to depth 8 (9 s), the whole scheduler passes to depth 20 (`insert`, 83 s) | `make formal-arb`, `make formal-sched-insert` |
| row side: while a read miss past the age cap waits, its bank's open row takes at most `AGED_ROW_CAS` + 1 later reads (`AGED_ROW_CAS` 4 in the proof) | proved | passes to depth 20 (`bypass`, 99 s) | `make formal-sched-bypass` |
| mutant rows in CI | every row killed | 41 of 41 live rows killed in 3,904 s, started beside `make test`, in the `.ci/run` below; m016 and m030 waived, m026, m034, m041 and m053 retired as equivalent beyond the two waivers (see the known issues) | `make mutants` |
| `.ci/run` on a clean checkout with an empty HOME | about 30 minutes on 8 cores, well under 100 on 2 | passes in 2,838 s (47 minutes) on 8 cores with no other job, on the last commit before the README changes of this release: lint 320 s, elab 195 s, `make test` 1,880 s (223 passed, 5 listed), coverage 3 s, formal 579 s from 1,312 s, mutants 2,838 s from 0 s (41 of 41 killed). The 30-minute aim is missed, and the time on 2 cores is not measured | `.ci/run` |

The coverage figures are of that run.

Coverage counts Verilator's line points of every module in `rtl/lh_top.f`, and
as branches the `?:` and if/else arms together with every arm of an if-else-if
chain and every case item. The 15 line points of `lh_rh_lfsr` lie in the
constant functions that build its XOR matrix, which run only during
elaboration, so no simulation can count them. They are the one exclusion. The subchannel modules with
the fewest are `lh_subch` (91.5% of lines, 81.8% of branches) and `lh_phy`
(89.6%, 85.7%).

`make formal` proves `lh_mit` at two banks and 16 rows by k-induction at
depth 10 to 32: no trigger is dropped, a retiring entry has activated every
victim of its trigger, every entry retires within the proof's bound, and the
offer follows the request order. The proof assumes a contract of the row
picker and bank timers (how an offer reaches the issue register, when a
bank opens and closes, and how long a bank with mitigation work stays open
or a closed bank waits for its ACT timing). `formal/lh_mit_env.sv` proves
that contract for the RTL of `lh_sched_row` and `lh_bank` of the reduced
build at queues of two entries, one timing set and two banks with
mitigation work, without refresh or power commands. Together the two proofs
give the mitigation bound at that configuration, 24 + 46 · V cycles against
B_MIT of 17 + 120 · V. It proves `lh_rh` at a 4-entry table, 16 rows per sub-bank and a
threshold of 8, on two and on four sub-banks, by k-induction at depth 8: in
LIGHT and OVERLAP no row reaches T ACTs since its last count trigger or
boundary, and in LIGHT none reaches 2T over two windows, with the mode taken
from the harness's own model of the watched sub-bank. It also proves the
algorithm model in `formal/lh_rh_seq.v`. Each property of these proofs has a
concurrent twin in a bound checker that every subchannel and top-level test
runs (`lh_mit_chk`, `lh_mit_env_chk`, `lh_bank_timer_chk`, `lh_rh_chk`),
except `a_age_tracks` of `lh_mit`, which is stated in the proof's own victim
term, and `a_row_kind` of the contract, which excludes the refresh and power
commands of the full design. The twins in `lh_mit_env_chk` and
`lh_bank_timer_chk` have been run in the 22 subchannel tests and in
`top_rh_single` and `top_rh_double`, and pass there.

### Synthesis

`make synth` and `make synth-unit` time the netlist at the slow corner, before
placement and without wires, with the ABC area script, whose slack is
pessimistic. The full build takes about 35 minutes of Yosys on an idle
machine (3.8 GB).

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack at 320 MHz, slow corner, full build | 0 or more | +213.0 ps, no failing endpoint (was -212.4 ps on the APB read path before the registered response) | `make synth` |
| cells and area, full build | none set | 1,424,458 cells, 204,519.3 um2 with 270 tiles | `make synth` |
| worst setup slack, reduced build | 0 or more | +221.0 ps, no failing endpoint, before the starvation changes (not timed since) | `make synth LH_BUILD=reduced` |
| cells and area, reduced build | none set | 561,419 cells, 87,700.5 um2 (560,474 cells and 87,568.0 um2 before the starvation changes) | `make synth LH_BUILD=reduced` |
| lh_sched, one copy | 0 or more | +64.3 ps, no failing endpoint; 380,919 cells, 43,239.4 um2 with 13 tiles | `make synth-unit UNIT=lh_sched` |
| lh_mit, one copy | 0 or more | +217.4 ps; 128,438 cells, 14,863.9 um2 | `make synth-unit UNIT=lh_mit` |
| lh_bank, one copy | 0 or more | +502.7 ps; 35,429 cells, 4,242.0 um2 | `make synth-unit UNIT=lh_bank` |
| lh_csr | 0 or more | +193.2 ps; 20,922 cells, 2,811.4 um2 | `make synth-unit UNIT=lh_csr` |
| lh_axi, one copy | 0 or more | 58,382 cells, 12,054.9 um2 with 43 tiles, before the read table change | `make synth-unit UNIT=lh_axi` |
| lh_ecc, one copy | 0 or more | +1,394.0 ps; 36,590 cells | `make synth-unit UNIT=lh_ecc` |
| lh_rh, one copy | 0 or more | +1,019.5 ps; 33,652 cells | `make synth-unit UNIT=lh_rh` |
| lh_phy, one copy | 0 or more | +1,347.7 ps; 11,849 cells | `make synth-unit UNIT=lh_phy` |
| lh_ref, one copy | 0 or more | +987.2 ps; 1,606 cells, 193.8 um2 | `make synth-unit UNIT=lh_ref` |
| lh_map, one copy | 0 or more | +1,709.0 ps; 679 cells | `make synth-unit UNIT=lh_map` |

The full-build, reduced-build, lh_mit and lh_bank rows were measured again on
the RTL just before the scheduler's starvation changes, which touch lh_sched
only, and gave the same figures (the full build in 1 h 23 min and 4.4 GB
beside other jobs). The full and reduced builds have not been synthesized
with those changes. The lh_sched, lh_csr and lh_ref rows were measured on
the RTL of this release. The lh_ecc, lh_rh, lh_phy, lh_map and lh_axi rows are of earlier
RTL and were not run again on this release.

### Layout and gate level

Layout on ASAP7 at 320 MHz, unit by unit under `syn/unit.sdc`. The target
of every layout is every net routed, no router DRC violation and no negative
setup or hold slack at either corner. Cells exclude tap cells and fillers,
and the area is that of the placed cells. Slacks are in ps.

| unit | cells | area (um2) | routed nets | unrouted | DRC | setup WC | hold WC | setup BC | hold BC | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| lh_map | 880 | 114.2 | 1,031 | 0 | 0 | +1,710.1 | +72.8 | +1,940.7 | +34.7 | `make pnr UNIT=lh_map` |
| lh_ref | 1,665 | 202.3 | 1,718 | 0 | 0 | +893.9 | +75.7 | +1,058.4 | +33.7 | `make pnr UNIT=lh_ref` |
| lh_phy | 24,325 and 14 tiles | 4,263.8 | 26,809 | 0 | 0 | +1,046.4 | +23.0 | +1,260.3 | +12.8 | `make pnr UNIT=lh_phy` |
| lh_csr | 21,057 | 2,894.4 | 21,101 | 0 | 0 | +114.5 | +60.6 | +1,034.9 | +28.3 | `make pnr UNIT=lh_csr` |
| lh_rh | 35,227 and 22 tiles | 10,459.2 | 37,983 | 0 | 0 | +632.3 | +89.1 | +1,071.7 | +33.7 | `make pnr UNIT=lh_rh` |
| lh_bank | 36,504 | 4,435.6 | 36,493 | 0 | 0 | +266.2 | +83.9 | +759.7 | +32.6 | `make pnr UNIT=lh_bank` |
| lh_ecc | 38,614 | 5,144.0 | 40,636 | 0 | 0 | +1,002.0 | +89.4 | +1,594.1 | +38.1 | `make pnr UNIT=lh_ecc` |
| lh_pm | 1,665 | 191.6 | 1,807 | 0 | 0 | +695.7 | +81.1 | +975.4 | +33.0 | `make pnr UNIT=lh_pm` |
| lh_scrub | 7,533 | 820.6 | 9,095 | 0 | 0 | +1,072.5 | +63.4 | +1,630.8 | +31.8 | `make pnr UNIT=lh_scrub` |
| lh_mit, reduced | 14,637 | 1,708.7 | 14,665 | 0 | 0 | +314.3 | +84.6 | +795.9 | +34.8 | `make pnr UNIT=lh_mit` |
| lh_axi, reduced | no layout finished | | | | | | | | | `make pnr UNIT=lh_axi` |
| lh_sched, reduced | no layout finished | | | | | | | | | `make pnr UNIT=lh_sched` |
| lh_subch_shell | no layout finished | | | | | | | | | `make pnr UNIT=lh_subch_shell` |
| lh_top_shell | no layout finished | | | | | | | | | `make pnr UNIT=lh_top_shell` |

Not every row was measured on this release. lh_rh, lh_pm and lh_scrub were
laid out on its RTL and settings and timed again with its `syn/pnr_sta.tcl`
and `syn/pnr_report.py`. The rows of lh_map, lh_ref, lh_phy, lh_csr, lh_bank
and lh_ecc come from layouts of earlier releases, and the lh_mit row from the
table that `make pnr` printed on the previous release. The RTL and settings
of these units are unchanged since. They were not laid out again, so they
were not read by the stricter report of this release. Their
synthesized netlists, with `syn/unit.sdc` of this release, pass
`check_setup` with no unclocked flop and no unconstrained endpoint or port.

lh_phy closes hold at its PHY inputs, which are timed from the `clk` port,
with 10,720 hold buffers from the clock tree step (1,046 endpoints before
repair) and 7 more after global routing. With the platform's routing script,
which takes 25% off every layer's capacity, global routing ended in
congestion near the PHY pins (1,377 overflows at a core utilization of 40%,
60 at 25% and 255 at 22%), so `syn/config.mk` gives lh_phy a core
utilization of 25% and `syn/fastroute_lh_phy.tcl`, which takes 5% off
instead. Global routing then ends with no overflow, and detailed routing
reaches no violation after 22 passes (11,007 after the first), in 2 h 9 min
and 10.9 GB on 4 threads. lh_csr closes hold with 189 buffers from the clock
tree step (423 endpoints before repair), and its detailed routing reaches no
violation after 7 passes (5,005 after the first) in 30 minutes and 7.5 GB on
3 threads. lh_bank needs no hold buffer, and its detailed routing reaches no
violation after 7 passes (5,735 after the first) in 34 minutes and 10.7 GB
on 3 threads. lh_ecc needs no hold buffer either, and its detailed routing
reaches no violation after 6 passes (5,322 after the first) in 1 h 47 min
and 12.0 GB on 2 threads.

lh_rh is placed at a core utilization of 30%, because at 40% its 22 RAM
tiles left no legal site for a leaf buffer of the clock tree. With a hold
margin of 10 ps its fast-corner hold slack ended at -10.8 ps after detailed
routing, because the repair sees only the estimate of global routing, so
its margin is 40 ps. The clock tree step then adds 2,450 hold buffers (1,198
endpoints below the margin) and global routing 16 more, and detailed routing
reaches no violation after 7 passes (6,817 after the first) in 1 h 33 min
and 16.6 GB on 3 threads. lh_pm needs no setting of its own. lh_scrub is
placed at 20%, because its 2,190 pins need a die perimeter of 210 um and the
die at 40% has 171 um.

lh_axi and lh_sched have no finished layout. At a core utilization of 40%
with 2 um around each RAM tile, global routing of both ended in congestion
(GRT-0116). At 30% one flop of lh_axi found no legal site between the tiles,
and lh_sched, with the hold buffers of its two clock trees, still ended with
about 2,000 overflows. At 30% with 5 um around each tile, the settings of
this release, global routing of both ends with no overflow: lh_axi after
19,266 hold buffers at the clock tree step for the inputs that its AXI ports
feed straight into flops and RAM tiles, in 33 minutes, and lh_sched after
13,936, in 29 minutes. Neither reached the end of detailed routing. lh_sched
was killed by the kernel out of memory at 15.2 GB in the first pass, beside
a CI run and another layout, and lh_axi was stopped before its first pass to
leave it the memory. So `make pnr UNIT=lh_axi` and `make pnr UNIT=lh_sched`
have no result. The netlist of lh_subch_shell was built and passes
`check_setup` under `syn/pnr_shell.sdc`, and its layout reached global
routing before it was killed by the same shortage of memory. lh_top_shell
was not laid out.

Gate-level tests:

| test | netlist | simulator | result | make target |
|---|---|---|---|---|
| lh_map unit testbench (`lh_map_full`) | routed lh_map | Verilator 5.052, ASAP7 cell models | passes | `make gate-lh_map` |
| reset from X, every control output known for 256 cycles | reduced build, 560,474 cells | Icarus Verilog 13.0 | passes, no unknown control output in 256 cycles, 215 s with the compile | `make gate-reset` |
| lh_csr unit testbench (`lh_csr`) | routed lh_csr | Verilator 5.052, ASAP7 cell models | passes, 92 s run | `make gate-lh_csr` |
| plain cell models against the stock ones | 201 ASAP7 RVT cells | Verilator 5.052 | passes, no mismatch | `make gate-cells` |
| top-level mode `random` (256 bursts, 3,366 cycles) | reduced-build RTL with `LH_GATE` | Verilator 5.052 | passes, 153 s build and 1.9 s run | `make gate-top-rtl` |
| top-level mode `random` | reduced build, 618,780 cells and 166 RAM macros, plain cell models | Verilator 5.052 | not run, two hierarchical builds killed out of memory (4.8 GB first pass beside the block builds, 12 of 36 blocks verilated), two flat builds of an earlier netlist unfinished after 14 and 35 minutes | `make gate-top` |

The same reset testbench passes on the reduced-build RTL in Icarus (no
unknown control output in 256 cycles), which was run by hand to check the
testbench.

The plain cell models were tried by hand on the synthesized lh_csr (19,368
cells) with its unit testbench, which passes with either set. Verilator
needed 446 MB and 33 s to build it with the plain models and 689 MB and 47 s
with the stock ones, and the simulation took 2.9 s and 60.6 s. The scheduler's
write queue of the reduced netlist (77,861 cells and 13 RAM macros) took 58 s
and 1.3 GB to verilate on its own with the plain models.

No top-level test has passed on a netlist. Each of the two flat builds of
`make gate-top GATE_TOP_HIER=0` on an earlier reduced netlist (560,308 cells)
reached 5.0 GB within a minute and then ran on one core without growing or
writing any output. The first was killed by the kernel after 13 minutes, when
the machine ran out of memory, and the second was stopped by hand after 35
minutes. The stage is probably Verilator's inlining of the cell instances.
With `--stats` the flat build of the synthesized lh_rh (33,630 cells) spent
5.7 s of 34 s in inlining and that of lh_csr (19,506 cells) 1.2 s of 15 s, a
growth faster than the square of the cell count. This was not confirmed on
the reduced netlist.

The hierarchical build (`make gate-top`, the default) was run twice on the
reduced netlist of this release (618,780 cells and 166 RAM macros, `make synth
LH_BUILD=reduced`). `dv/gate/lh_gate_netlist.py` keeps 88 modules, merges 35
into a copy of another and makes 36 of them blocks (454,743 cells, the
largest the scheduler's write queue with 46,460). Neither build finished.
Verilator's first pass parses the whole netlist, takes 4.8 GB within a minute
and stays resident while the blocks are built. In the first run every block's
build also parsed the whole netlist (3.2 GB and 58 s to 148 s each), and the
kernel killed the first pass out of memory after 8 minutes with 12 of the 36
blocks verilated. The netlist is now written one module per file and read as
a library, but `lh_top` must still be given by name (see below), which pulls
every module into each block's build again (2.5 GB each). The second run was
killed the same way after one minute, while a layout used 15 GB of the
machine. Neither run reached the C++ compile or the simulation. The build
needs an estimated 12 GB or more at three jobs and has not been tried on a
machine with that much free.

The same hierarchical flow, with the plain cell models and the RAM macro
models, passes the unit testbenches on synthesized unit netlists, which were
built by hand: lh_csr (19,506 cells, 4 blocks, `tb_lh_csr`, 45 s build and
4.7 s run) and lh_rh (33,630 cells and 22 RAM macros, 3 blocks, `tb_lh_rh`
mode `random`, 90 s build in 540 MB and 1.4 s run).

Verilator also looks for a missing module in the include folders, and
`-Irtl` is on the command line for `lh_defs.vh`, so a netlist module read from
a library that has the name of an RTL module is taken from `rtl/` without a
warning. A first library build of lh_rh silently simulated the RTL this way.
`lh_top` is the one such name in the reduced netlist, so it is given by name,
and `make gate-top` fails if the build's file list holds any RTL module.

## Known issues

Each failing test and each missed figure is listed in `dv/known_issues.txt`
with its reason. This release misses these targets:

- Benign traffic over full-length windows: at the reset T 4,096, L 2,048 and
  `COL_LOW` 3 the triad, uniform random and Zipf hot-page generators stay
  LIGHT with no trigger in `lh_rh_benign`, which passes their lines through a
  model of the subchannel's queues, page policy, bank timing and refresh. The
  sequential generator of `seq_bw`, which rereads 16 MiB per port, does not.
  With `COL_LOW` 3 its hottest row takes 1,600 ACTs per window instead of
  2,638, but the four regions share sub-bank 0 of every bank, and in the
  model each of those sub-banks takes 85,957 ACTs per window over far more
  rows than its 24 entries, so its spill count reaches L. The model makes
  0.541 ACTs per line for this stream, against 0.125 at eight lines per row
  visit, so its page policy closes rows between the stream's visits more
  often than the block does. The block passes the same target at the top
  level (`top_rh_benign_acts_seqbw`: 39,697 ACTs of one sub-bank per window,
  highest S 1,564 against L 2,048), so the miss is the model's, and its queue
  model has not been brought closer to the block. The Zipf stream over 512
  hot lines triggers in the model too (128,436 ACTs of its hottest row per
  window, because the page policy closes that row between its reads),
  although a last-level cache would hold its hot set. `top_rh_benign`, which
  scales T and L to its short window, passes with the other three
  generators.
- The scheduler's starvation bound is stated (interface specification,
  Starvation bound) and checked on every request by `lh_sched_starve_chk` in
  every subchannel and top-level test, but it is not proved. `make formal`
  proves or searches its lemmas: the age order of the picks, the column
  picker's turn for an aged read, the insertion of an aged port within four
  grants, and the run of at most `AGED_ROW_CAS` + 1 column commands that a
  bank's open row takes while an aged miss waits there. `make formal-full`
  adds the whole bound, whose k-induction does not close. A demand ACT claims
  its row until its own column command (interface specification, Quality of
  service), which ends the cases in which two modes or two aged misses closed
  each other's rows (`subch_idle_close_run`, `subch_slow_timing`,
  `subch_aged_pair_turn`, `top_livelock_timing` and
  `top_reduced_livelock_timing` fail without it). The bound has gaps that the
  specification states (Starvation bound): a refresh at its postponement
  bound that closes a claimed row lets the reopened row take a second capped
  run of the other kind, once per refresh of the rank, so no finite W follows
  from the terms at the reset values, and in a HEAVY or OVERLAP sub-bank a
  reopened row can be sampled and closed again. The claim token that would
  close the first gap (design review rows C5 and P2) is not built. No run has
  shown a violation of either kind. At `RANK_RUN` 1 with bus turns of 24
  cycles an aged write waited for a whole read stream to its row before the
  forced write run (13,140 cycles for 1,500 lines), because each opening of
  the row was closed before `T_RTW` let the write issue; `subch_aged_pair_run1`
  now sees the write issue after 459 cycles against its limit of 2,000.
  `top_livelock_idle` does not reach the livelock of its input (it passes
  without the claim), so that input is covered at the subchannel level only.
- The scheduler changes that the design review lists as not built (rows M6,
  P2 and P3 of the design review document) are not in this release: a merge
  line kept for the oldest partial write, a claim that survives a forced
  close, and a starvation bound restated per command cost. The bound stated
  now comes by its formula to 11,463,714 cycles (35.8 ms) for a read at the
  configuration of `make test-subch_random`, as `lh_sched_starve_chk` prints
  it, which is no latency guarantee that an integrator can use. The forced write run adds to S a write above `RANK_RUN` and two waits
  of 16 cycles, and Q the 32 read rows that an aged write lets pass, which is
  argued in the specification and not proved.
- Mutants: six of the 47 rows are equivalent mutants. m016 and m030 take the
  two waivers that the requirements allow, and m026, m034, m041 and m053 are
  retired as equivalent, each replaced by a row drawn on its unit, which the
  requirements do not provide for. m050 and m051 were drawn on the units of
  the two waived rows. See the mutation document.
- `make pnr` does not pass. lh_axi and lh_sched (reduced) and the shells
  of lh_subch and lh_top have no finished layout, so the sign-off by layout
  is not met (see Layout and gate level). Their global routing passes for
  lh_axi and lh_sched under the settings of this release, and detailed
  routing of either needs more than 15 GB, more than the build machine had
  free beside the other jobs. The units that are met were laid out one at a
  time on 2 to 4 threads, and the whole `make pnr` on 2 threads runs for
  more than ten hours. The rows of lh_map, lh_ref, lh_phy, lh_csr, lh_bank,
  lh_ecc and lh_mit were not laid out again with this release's report. No
  top-level test has passed on a netlist. `make gate-top` runs mode `random`
  of the top-level testbench on the reduced netlist and passes on the RTL
  (`make gate-top-rtl`), but no netlist build has finished. The flat builds
  stall, probably in Verilator's inlining, and both hierarchical builds
  were killed out of memory on the shared machine. Their first pass alone
  holds 4.8 GB. So the first half of the gate-level sign-off is not met.

Other weaknesses:

- The precharges that close the banks of a REFSB at its bound go ahead of
  mitigation commands, so that mitigation work cannot delay the REFSB.
  `top_sbmit` puts such precharges beside ready mitigation commands (cover
  point `cp_sb_close_beside_mit`, 320 times over its three seeds), but only
  at the reset bank timing, with every mitigation from sampling, and far from
  the edge of the mitigation bound (its longest mitigation took 140 cycles
  against a bound of about 900). The margin of 32 cycles in T_SB for the
  precharges of both ranks is argued and not measured at its edge.
- Refresh across a timing apply that leaves same-bank refresh: a rank with a
  set in progress keeps its old mode until the set is complete. If an
  earlier apply lowered `PULLIN` in mid-set, the rest of the set waits for
  pull-in room and the rank can keep the old mode for several intervals. At
  a change from fine granularity to normal mode with a set kept, the balance
  in fine-granularity units is compared with the new bounds until the set
  completes, so its refreshes can be urgent for that time. Neither case has
  a test, and a set kept across power-down or self-refresh is covered by
  reasoning only (the subchannel testbench keeps power-down off).
- Write mode taken while no read waited now ends as soon as a read waits,
  for all traffic. Its cost was measured with `top_seq_bw`, `top_rand_bw`
  and the subchannel tests only.
- A benign port reading 16-line bursts beside a read attack keeps 90.8%
  (94.5% metered, `top_rh_attack_bw_seq`), but the rows it opens in the
  attacked bank take 1.5 reads each instead of 8 (73 of their 99 closes are
  auto-precharges, none alone), and its reads of that bank wait 62 cycles in
  the read queue against 2 alone. The bank's page predictor, shared with the
  attacker's one-read rows, is the likely reason and has not been confirmed
  (design review row M9).

- The mitigation bound is proved with the real row picker and bank timers
  only at the configuration of `make formal-mit-env` (two banks with
  mitigation work in one bank group, one timing set, no refresh or power
  commands, the queues and column picker replaced by the rules they must
  keep). Beyond it, and for the refresh cost R, it is argued. It charges one
  `T_FAW` per four ACTs that rank timing lets pass and a PRE for every pass,
  which fixes the long-`T_FAW` case but makes it loose (at `T_FAW` 64 and 16
  banks the victim term is 1,315 cycles against about 256 expected).
  `subch_mit_faw11` and `subch_mit_faw16` pass under it, with at most 8
  banks holding mitigation work at once in the 16-bank case. The top-level
  scoreboard of the tracker modes still checks the earlier, tighter terms and
  passes.
- At `T_RC` 3 the block spaces ACTs to one bank four cycles apart or more,
  although the timing rules allow three (`top_rh_back_to_back_trc3`, a known
  issue; `top_rh_back_to_back` runs `T_RC` 4 and sees pairs exactly `T_RC`
  apart). The bank timers count exactly. By a reading of the RTL, not yet
  confirmed by a run, an entry learns that it is a row hit from the ACT in
  the issue register, so its RDA comes two cycles after the ACT and the next
  ACT follows `T_RTP` + `T_RP` later. Three cycles would need a row compare
  inside the column pick.
- A sequential stream at `COL_LOW` 3 costs 0.276 ACTs per column command
  in `top_seq_bw`, where eight lines per row visit would give 0.125. The
  likely cause, found by reading the row picker and not measured, is the
  conflict close: a bank is closed as soon as no queued entry hits its open
  row while a miss waits, and the four ports of `seq_bw` stream regions that
  differ only in the row, so the next line of a stream often arrives after
  another port's miss has closed the row.
- The benign port's reads of a bank under a many-sided read attack wait
  behind the attacker's aged reads of that bank. In `top_rh_attack_bw` (seed
  6) they take 51 cycles on average from insertion to their ACT (317 at most)
  against 7 alone, because the attacker's four reads of the bank pass
  `AGE_CAP` about half of the time, and the age level of the ACT pick ranks
  above the rule that lets other ports' misses take the bank first. A turn
  for another port's miss after each ACT of a port at its bank share was
  tried and is not in this release: it halved that wait, but the claim of the
  row it opened ended while the attacker's aged misses waited, so more of
  those rows closed before their read, and `top_rh_attack_bw_rid` fell from
  95.8% to 91.6% on seed 3. The attack figures of the results table, which
  were measured on the RTL just before the refresh interval rule, hold the
  target on every seed run. A report gave 78.9% for random lines and 78.2%
  for bursts for an input of the same description. Run as written (the
  `top_rh_attack_bw_rand_*` and `top_rh_attack_bw_burst_*` targets), the
  random-line input keeps 94.9% to 97.8% over seeds 1 to 8, lowest on seed
  6. Metering gives the same figures, because the attacker's one bank holds
  it to about one read per 30 cycles, below the throttle's one line per 16
  cycles. The attack matches the report (about 1,070 ACTs of the bank, 4
  entries into HEAVY and 330 mitigation ACTs per measured window against
  1,090, 5 and 330), and port 0's reads take 36 cycles alone as reported.
  Beside the attack its reads of the attacked bank take 61 to 83 cycles on
  average from AR to their last R against the reported 150 to 221. On seed 6
  they take 83 cycles (407 at most), 58 of them in the read queue against 9
  for other banks, mostly behind the attacker's open rows (21 cycles), bank
  timing (18) and mitigation (8). The input therefore does not explain the
  reported figures, and the difference has not been found. In the burst
  input every burst falls in bank 0 of rank 0, so port 0 alone raises 708 to
  1,172 mitigation ACTs of its own rows, its ratio lies between 94.0% and
  129.5% (85.0% and 144.5% metered) and measures no attack, and the burst
  targets fail on `+alone_clean`. The draw gave subchannel 1 on seeds 1 to 5
  and 8 and subchannel 0 on seeds 6 and 7. Under metering, seed 3 of the
  random-line input ends with `RH_THROTTLES` at 6 where the testbench's
  tracker model gives 5 (`top_rh_attack_bw_throttles`, listed in the known
  issues). The model is wrong: port 0 also asked for a line of an attacked
  row, and the model charges the mitigation ACTs of a row that two ports
  asked for to port 0, while the specification (Metering) charges the port
  whose demand ACT raised the trigger, here port 1, as the RTL does.
- The per-bank limit of four reads per port applies to reads only, and the
  Murphi ordering model includes neither the limit nor the hold slots.
- Port insertions yield to a waiting scrub request, one insertion cycle per
  scrub read or write-back, so the scrub readies come from queue occupancy.
- The tracker's reset configuration cannot follow the window rule in the
  reduced build, which would need T of about 16,000, beyond the 13-bit count
  field.
- lh_phy is not clock-gated, because its write-data delay shares the module
  with logic that must run every cycle.
- The register checker compares `irq` only with IRQ_STATUS bits 0 to 11, which
  it can see inside `lh_csr`. Bits 12 to 15 are checked at the ports by the
  chipkill tests.
- `top_same_id_line` provokes the reordering it checks for in only a few runs,
  and `top_merge_chain` cannot see from the ports that the older write was
  still queued.
- `make ci` takes about 11,600 CPU seconds (the table under Build and test),
  above the 9,000 at which two cores would finish in about 75 minutes. The
  largest parts left are the mutant rows (about 3,740), the top-level runs
  and the three top-level builds (about 2,400 together). A subchannel row
  builds the whole testbench, with about 120 CPU seconds of verilation. A row that takes
  the other objects from the cache builds in 160 to 190 CPU seconds, but a
  mutation that changes a generated header, which every object includes,
  misses for every file and takes about 370 (m015 adds cell-input
  temporaries to the testbench header). The unmutated subchannel build that
  seeds the cache takes 408.
  C++ at `-O2` instead of `-O1` made the `top_smoke` build 1,345 CPU seconds
  instead of 952 and `top_rh_escape` no faster (141 against 139), so the
  top-level builds stay at `-O1`.
  A top-level run simulates about 650 cycles per CPU second, and about 89% of
  it is spent in the subchannel RTL with its bound checkers and coverage
  counters. A `perf` profile of the first 100 s of `top_rh_benign_bw`, with
  each generated function traced to its source through its coverage
  counters, gave `lh_sched_pick` 27.6%, subchannel code with no counter
  (assignments and checkers) 24.2%, `lh_mit` 8.7%, `lh_sched_age` 7.0%, the
  assertion enable checks 3.3% and the testbench with its models and DPI
  about 10%. Line coverage adds one counter per generate iteration (61,221
  per subchannel in `lh_sched_pick`, 12,566 in `lh_sched_age` and 12,087 in
  `lh_mit`), which `scripts/coverage.py` merges into a few points per line.
  Those counters turn the pick matrices into branching code and take most
  of the set-up and write of about 2 CPU seconds in a short run. A change of
  testbench or build flags alone does not reach 9,000 CPU seconds; the
  matrices would need a form that Verilator does not unroll into
  per-iteration points, or coverage counted otherwise. Neither is in this
  release, and only the sixteen longest top-level runs go without coverage.
  A top-level build (`top_smoke`) takes about 1,000 CPU seconds,
  187 of them in Verilator.
- `.ci/run` has not been run on two cores with the present flags. The only
  such run, on a clean clone pinned to two cores of the 8-core machine while
  the other six carried a load of about 25 and 20 of its 24 GB were in use,
  was stopped after 65 minutes with lint (2,587 s), elaboration (1,535 s) and
  3 of the 168 tests done. Single builds pinned to two cores with `taskset`
  take about the CPU seconds they take on eight (`lh_axi_bursts` 54 against
  53, `lh_mit_random` 73 against 79).
- Synthesis and layout figures have no wire load at the block level, so they
  do not show that the tracker update stage, the scheduler's picks or the W
  path of a port will hold after a layout of the whole block.
- The port budgets of `syn/unit.sdc` do not add up across two units. An
  input is taken to arrive at 30% of the cycle, but an output leaves 70% of
  the cycle to the driving unit, so two units that each meet their budgets
  can miss together by up to 40% of the cycle, and for hold the driver
  promises less than the receiver assumes (an output minimum of -20 ps
  against an input minimum of 60 ps). Paths between units are timed whole,
  without wires, only by `make synth`.
- Every `cfg_` input of a unit is taken to arrive 150 ps after the clock,
  on the grounds that each comes straight from a register of lh_csr, which
  nothing checks. lh_sched's `cmd0` and `cmd1` are timed as PHY outputs,
  while lh_bank, lh_rh and lh_mit, which take the same nets, time them as
  inputs between units.
- The extra clock delay of the clock gates between the gated units (lh_bank,
  lh_sched, lh_mit, lh_rh, lh_ecc) and the others is not modelled in any
  unit layout, and lh_sched is laid out with a tree from each of its two
  clock ports, about 420 ps apart, where lh_subch would build one behind the
  gate.
- The fakeregfile RAM tiles have one library, at 0.7 V and 25 C, which both
  corners use, and the extraction has one set of wire rules, so the RAM pins
  and the wires are timed at typical values at both corners.
- `syn/pnr_report.py` counts a net as routed when it has any wire, and
  does not read maximum slew, capacitance or fanout, nor whether the
  extracted parasitics cover every net. The clock ports of the shells leave
  with no output delay.
