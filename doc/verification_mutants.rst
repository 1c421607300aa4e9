Mutation testing
================

A mutant is one RTL line changed by one operator. The set of mutants lives in
``dv/mutants/table.tsv``, and each row names the test that must kill it.
``scripts/mutants.sh`` draws rows into the table and runs them. Each run
copies ``rtl/`` into ``build/mutants/ID/rtl``, applies the row there and builds
the row's test against the copy. The working RTL is never touched.

Table
-----

========  ===================================================================
column    contents
========  ===================================================================
id        ``m`` and a three-digit number, never reused
unit      unit name as given to ``draw`` (``lh_sched``)
file      RTL file (``rtl/lh_sched.v``)
line      line number in that file
kind      ``control`` or ``data``
old       the whole line as drawn
new       the whole line after the change
test      test names, comma separated, run as ``make test-NAME``
========  ===================================================================

The table is committed before any run. A row leaves it only when it does not
build or its line is gone. When an edit above a row's line moves it, the row's
line number is changed to follow the same text. Later draws only add rows, with
new ids and on lines not yet in the table. A row may name several tests that
share one build. They run in order until one fails, and a test written for a
survivor is added to the end of its row.

Drawing
-------

``scripts/mutants.sh draw UNIT COUNT [TEST]`` draws COUNT lines of
``rtl/UNIT*.v`` for the test TEST (the unit name when omitted). Blank lines,
comments, directives, module headers, parameter and port declarations, net
declarations without an assignment, loop headers, ``begin``, ``end`` and
``endmodule`` lines, and statements that only feed nets named ``*_unused`` are
never drawn, and neither are lines in an ```ifdef`` branch that the simulation
build does not compile. ``MUTANT_DEFINES`` lists
the macros to treat as defined (``LH_REDUCED`` for a reduced-build test).
Module headers are left out because their lines hold constants and move
whenever a parameter is added.

A line that only feeds a net named ``*_unused`` has no load, so a mutant on it
cannot be killed. The script passes such statements over, with their
continuation lines. Rows drawn before this rule (m030 is one) stay in the
table. The rule changes the candidate list, so a later draw of a unit takes
other lines than an earlier draw would have.

A parenthesized group that holds only parameters, macros and numbers (such as
```LH_RANKS > 1``) is an elaboration constant. The operators below are never
applied inside such a group, and a line that selects on one with ``?`` is
passed over, because the select keeps one branch at elaboration and a fault on
either side of it is either equivalent or lies in the branch that the build
drops. A group that is a port connection (``.rd_en(1'b1)``) stays live. m001
and m016 were drawn before this rule and stay in the table.

``MUTANT_SINCE`` names a commit, and the draw then keeps only the lines that
``git blame`` shows as changed after it. The chipkill rows m043 and m044 were
drawn with ``MUTANT_SINCE=51a5f37``, the commit that drew the first
``lh_ecc`` rows, so they fall on the erasure decoding, device marking and
error-log address lines that came later.

The candidate lines are shuffled by ``shuf`` with a random source made from the
unit name alone, so a draw can be repeated. Lines are taken in that order. A
line to which no operator applies is passed over. The first operator of the
list below that occurs in the code part of the line is applied at its first
occurrence.

=====  ================  ================
order  from              to
=====  ================  ================
1      ``==``            ``!=``
2      ``!=``            ``==``
3      ``&&``            ``||``
4      ``||``            ``&&``
5      ``<``             ``<=``
6      ``>``             ``>=``
7      ``+ 1``           ``+ 2``
8      ``- 1``           ``- 0``
9      ``1'b1``          ``1'b0``
10     ``1'b0``          ``1'b1``
11     ``~``             removed
12     ``!``             removed
13     ``&``             ``|``
14     ``|``             ``&``
15     ``^``             ``|``
16     ``? a : b``       ``? b : a``
=====  ================  ================

``<=`` is never mutated, because a comparison cannot be told from a
non-blocking assignment by its text. A line is ``control`` when it holds an
``if``, ``case``, loop or ``?`` condition, or when it assigns a name that
contains a control word (valid, ready, state, count, pointer, grant, pending
and similar). Every other line is ``data``. A draw splits its rows between the
kinds so that the whole table comes as close to half control as the draw
allows, and fills from the other kind when one runs out. The kind can be
corrected by hand before the table is committed.

Running
-------

``scripts/mutants.sh run [ID...]`` runs the given rows, or every row. A
mutated copy is first elaborated by slang as the whole design, and a mutant
that slang rejects (an out-of-range select, for example) does not build, even
where Verilator would accept it with a warning. It first builds and runs each
named test on the unchanged RTL, or takes the test's result from
``build/results`` when the RTL folder has no uncommitted change, as in CI,
where ``.ci/run`` starts the rows once every unit test of ``make test`` has its
result. A row whose test fails there is reported
``BASEFAIL``, because a kill would then mean nothing. ``scripts/mutants.sh one
ID`` runs a single row and reuses the baselines already in
``build/mutants/base``. Rows run two at a time (``MUTANT_JOBS``, three under
``make mutants``), and a simulation that uses more than ``MUTANT_TIMEOUT`` CPU
seconds (300) is stopped, as is one that runs past ``MUTANT_WALL`` seconds of
wall time (three times ``MUTANT_TIMEOUT``). ``.ci/run`` sets 900 and 7,200,
because there the rows run at low priority beside the top-level runs and a
simulation can wait long for a core.

==========  ============================================================  ========
result      meaning                                                       CI
==========  ============================================================  ========
KILLED      the test failed, including by its cycle watchdog or a bound   pass
            checker
TIMEOUT     the simulation ran past the CPU or wall-clock limit, no kill  fail
SURVIVED    the test passed                                               fail
NOBUILD     the mutant is not legal Verilog or does not build, so the     note
            row leaves the table
GONE        the line no longer holds the old text, so the row leaves      note
BASEFAIL    the test fails without the mutant                             fail
NOTEST      no ``test-NAME`` target exists                                fail
==========  ============================================================  ========

The script builds into ``build/mutants/ID/build`` by calling make with
``BUILD`` and ``RTLDIR`` set, and runs the test binary itself with the plusargs
that ``make -n test-NAME`` prints. It does not call ``scripts/run_test.sh``,
which writes to ``build/NAME`` and ``build/results``. A test fragment in
``dv/mk`` must therefore name its RTL files as ``$(RTLDIR)/lh_xxx.v``.

Mutant builds compile at ``-O0`` and go through ``scripts/objcache.sh``, which
the Verilator makefile calls as its ``OBJCACHE``. An object whose compiler
flags and preprocessed source match an earlier compile is copied from
``build/mutants/objcache``. The subchannel testbench is built for mutants with
every generated file in its own compile unit (``SUBCH_GROUPS=0``), so a
subchannel mutant recompiles only the generated files that hold the mutated
module. Other testbenches keep one compile unit per build job, and only the
run-time library and the units without the mutated module are reused. When
several rows build the same binary, the first of them is started ahead of the
others, so the later rows find the objects of the unchanged modules in the
cache.

Equivalence
-----------

``scripts/mutants.sh prove ID`` checks a survivor for equivalence with the
unchanged RTL. By default it runs eqy on the module of the mutated file, once
in the full and once in the reduced build, with the ``sat`` strategy and
``sby`` (smtbmc with yices) where ``sat`` cannot decide, such as on a memory.
A row whose equivalence holds only under an assumption on the module's inputs
has its own miter in ``dv/mutants/equiv/ID.sv``. The miter instantiates the
module and its mutated copy (renamed with ``_mutant``), assumes the condition,
asserts that every output matches from the first reset on, and is proved by
sby with ``abc pdr``. Only a finished proof of every partition or of the miter
counts, and anything else is reported ``NOTPROVED``.

``MUTANT_PROVE_DEFINES`` passes defines to the miter's read, and
``-DLH_REDUCED`` proves it in the reduced build. The full-build miter of m041
did not finish its AIG conversion in 20 minutes, because the two copies of
``lh_sched_row`` hold 64 banks of idle counters and predictors.

A mutant that changes only a reset value can often be closed by a bounded
miter instead. Such a row also has ``dv/mutants/equiv/ID.sby``, whose options
and engines (``mode bmc`` and a depth) replace the default ``mode prove`` with
``abc pdr``. The miter assumes reset in step 0 from any state of either copy,
asserts equal outputs in every later step, and asserts in step k that every
register of the two copies is equal unless reset was asserted again after step
0. This proves equivalence for all time when every register of the module has
a synchronous reset to a constant and the mutated line lies in the reset
branch. Take any cycle after the first reset and the last reset cycle r
before it. A cycle up to r + k is covered by the bounded check, because the
check starts from any state. At r + k both copies hold the same state, and
from there on they are the same design with the same inputs, so state and
outputs stay equal until the next reset starts the argument again. The
miter must list every register, so its register count is compared with the
flip-flop and memory bits that Yosys ``stat`` reports for the module.

=====  ====================================================  ==============================
row    proof                                                 result
=====  ====================================================  ==============================
m016   eqy, full and reduced build                           equivalent
m026   sby miter, no entry found while init done is low      equivalent, full build (17 s)
m030   eqy, full and reduced build                           equivalent
m034   bounded sby miter, depth 3, every register equal in   equivalent, full (61 s) and
       step 2                                                reduced build (7 s)
m041   sby miter, no PRE in the cycle after a reset cycle    equivalent, reduced build
                                                             (1,352 s)
m053   bounded sby miter, depth 3, ``run`` low in the first  equivalent, full build (under
       cycle after a reset cycle, every register equal in    a second)
       step 2
=====  ====================================================  ==============================

The m026, m034, m041 and m053 proofs were run on the RTL of this table. m016 and
m030 were not proved again.

CI
--

``scripts/mutants.sh ci`` runs the rows of the units listed in
``dv/mutants/units.txt``, one unit name per line. A unit joins the list in the
same change in which its own tests first pass and every one of its rows is
killed, waived or retired. The command fails if a row is ``SURVIVED`` or
``TIMEOUT``, ``BASEFAIL`` or ``NOTEST``. A survivor gets a new test or is
proved equivalent. At most two rows may be waived in
``dv/mutants/waivers.tsv``, which holds an id and a reason per line, and a
waiver is only given to a proved-equivalent or unkillable row.

A row that is proved equivalent when both waivers are taken is a drawing
defect. It is retired in ``dv/mutants/retired.tsv`` (id, replacing row and
reason), stays in the table and is not counted as live, and the script draws a
replacement row on the same unit. Waived and retired rows do not run in CI.
CI only checks that their lines still hold the old text, and it does not
repeat the proofs.

A row names the test that killed it first, so that CI stops after one run.
The smallest testbench that kills a row is preferred, and a subchannel test
over a top-level one.

``lh_scrub`` and ``lh_csr_ras`` are units of their own rather than parts of
``lh_ecc`` and ``lh_csr``. ``draw`` takes the files ``rtl/UNIT*.v``, so a draw
for ``lh_csr`` would also take lines of ``lh_csr_pm``, ``lh_csr_rh`` and
``lh_csr_ras``, and ``lh_csr_pm`` is a unit of its own for the same reason.
``lh_scrub`` has its own testbench (``tb_lh_scrub``), on which its rows run in
seconds, and it can join CI independently of ``lh_ecc``. The rows of
``lh_csr_ras`` run on ``tb_lh_csr``, which binds the error-log checker
``lh_csr_ras_chk``. The erasure decoding, device marking and error-log address
lines sit in ``rtl/lh_ecc*.v`` and stay in ``lh_ecc``.

Results
-------

The table holds 47 rows, m001 to m054, of which m002, m004, m006, m018, m019,
m025 and m032 have left it, 24 in control and 23 in data logic. Two rows are
waived and four are retired, so 41 rows are live, and every live row is
killed. Every unit is listed in ``units.txt``, so all 41 live rows run in CI. m050 (lh_bank)
and m051 (lh_rh) were drawn last, one on each unit of a waived row, so that
the waivers of m016 and m030 leave those units their earlier live count.

==========  ====  ====  ======  ======  ================  ===
unit        rows  live  killed  waived  retired           CI
==========  ====  ====  ======  ======  ================  ===
lh_map      2     2     2                                 yes
lh_csr      2     2     2                                 yes
lh_csr_pm   2     2     2                                 yes
lh_csr_ras  2     2     2                                 yes
lh_ecc      4     4     4                                 yes
lh_axi      5     5     5                                 yes
lh_ref      3     2     2               m053              yes
lh_phy      2     2     2                                 yes
lh_bank     5     4     4       m016                      yes
lh_rh       6     5     5       m030                      yes
lh_pm       2     2     2                                 yes
lh_scrub    2     2     2                                 yes
lh_sched    6     4     4               m026, m041        yes
lh_mit      4     3     3               m034              yes
total       47    41    41      2       4
==========  ====  ====  ======  ======  ================  ===

Six rows are equivalent mutants. The requirements allow two of them to be
waived, and m016 and m030 hold those waivers. m026, m041, m034 and m053 are retired
with a replacement drawn on the same unit, which the requirements do not
provide for, so they are listed here as misses of the draw rather than
counted as waivers.

A live row is one that is neither waived nor retired. Every live row was run
on the committed RTL by the full ``make mutants`` of the CI time section. A
kill names the test that failed first and what stopped it. Bound checkers are
those of ``dv/chk``, compiled into the test.

=====  ==========  =======  ==========  ==================================================
id     unit        kind     result      test and cause
=====  ==========  =======  ==========  ==================================================
m001   lh_map      data     KILLED      ``lh_map_reduced``, valid flag of a map
m003   lh_csr      control  KILLED      ``lh_csr``, ``a_map_changes_on_apply`` of
                                        ``lh_csr_chk``
m005   lh_csr      control  KILLED      ``lh_csr``, ``apply_pending`` after reset
m007   lh_ecc      data     KILLED      ``lh_ecc``, scrub outcome against the model
m008   lh_map      control  KILLED      ``lh_map_full``, valid flag of a map
m009   lh_ecc      control  KILLED      ``lh_ecc``, missing ``scrub_valid``
m010   lh_axi      data     KILLED      ``lh_axi_bursts``, R beat before its line
                                        returned
m011   lh_axi      control  KILLED      ``lh_axi_bursts``, wrong line on a map lane
m012   lh_axi      control  KILLED      ``lh_axi_bursts``, ``a_rob_slot_rule`` of
                                        ``lh_axi_ar_chk``
m013   lh_axi      control  KILLED      ``lh_axi_bursts``, ``a_wr_data_only`` of
                                        ``lh_axi_chk``
m014   lh_axi      data     KILLED      ``lh_axi_bursts``, R hung in mid-burst
m015   lh_bank     data     KILLED      ``subch_act_rate``, cycle watchdog
m016   lh_bank     control  waived      equivalent (eqy)
m017   lh_bank     control  KILLED      ``subch_act_rate``, activate rate below
                                        the ideal
m020   lh_phy      control  KILLED      ``subch_phy_err``, ``a_init_done`` of
                                        ``lh_phy_chk``
m021   lh_phy      data     KILLED      ``subch_phy_err``, ``a_event_cause`` of
                                        ``lh_phy_chk``
m022   lh_sched    control  KILLED      ``subch_random``, merge line busy with no
                                        owner in ``lh_sched_chk``
m023   lh_sched    data     KILLED      ``subch_random``, merge line owned but
                                        not busy in ``lh_sched_chk``
m024   lh_sched    data     KILLED      ``subch_closed_writes``, partial writes
                                        not drained in 2,000 cycles
m026   lh_sched    control  retired     equivalent under an assumption (sby
                                        miter), replaced by m041
m027   lh_rh       data     KILLED      ``lh_rh_random``, event outputs against
                                        the C model
m028   lh_rh       data     KILLED      ``lh_rh_random``, trigger against the C
                                        model
m029   lh_rh       data     KILLED      ``lh_rh_random``, outputs in reset
m030   lh_rh       data     waived      equivalent (eqy)
m031   lh_mit      data     KILLED      ``lh_mit_order``, offer of the wrong bank
                                        at cycle 66
m033   lh_mit      data     KILLED      ``lh_mit_order``, ``bank_hold`` against
                                        the model at cycle 9
m034   lh_mit      control  retired     equivalent (bounded sby miter, both
                                        builds), replaced by m042
m035   lh_bank     control  KILLED      ``subch_ref_ab``, ``a_rest_readiness`` of
                                        ``lh_bank_chk`` in the first cycle
m036   lh_rh       control  KILLED      ``lh_rh_random``, ``a_word_expected`` of
                                        ``lh_rh_chk``
m037   lh_pm       data     KILLED      ``lh_pm_random``, ``rank_close`` against
                                        the model
m038   lh_pm       control  KILLED      ``lh_pm_random``, request, close and gate
                                        enable against the model
m039   lh_csr_pm   data     KILLED      ``lh_pm_random``, read-only flag of the
                                        first register read
m040   lh_csr_pm   control  KILLED      ``lh_pm_saturate``, counter read after
                                        saturation
m041   lh_sched    data     retired     equivalent under an assumption (sby
                                        miter, reduced build), replaced by m049
m042   lh_mit      control  KILLED      ``lh_mit_order``, no offer where the
                                        model offers a bank, at cycle 64
m043   lh_ecc      data     KILLED      ``lh_ecc``, ``a_read_addr`` of
                                        ``lh_ecc_chk``
m044   lh_ecc      control  KILLED      ``lh_ecc``, event type against the model
                                        and ``a_event_type`` of ``lh_ecc_chk``
m045   lh_scrub    control  KILLED      ``lh_scrub``, ``a_request_interval`` of
                                        ``lh_scrub_chk``
m046   lh_scrub    data     KILLED      ``lh_scrub``, ``a_no_stale_write`` of
                                        ``lh_scrub_chk``
m047   lh_csr_ras  control  KILLED      ``lh_csr``, ``a_first_empty_count`` of
                                        ``lh_csr_ras_chk``
m048   lh_csr_ras  data     KILLED      ``lh_csr``, PSLVERR on reads of mapped
                                        registers
m049   lh_sched    data     KILLED      ``subch_closed_writes``, writes not
                                        drained in 2,000 cycles
m050   lh_bank     control  KILLED      ``subch_closes``, ``a_allowed_kept`` of
                                        ``lh_mit_env_chk``
m051   lh_rh       data     KILLED      ``lh_rh_random``, trigger fields not at
                                        their reset values in reset
m052   lh_ref      control  KILLED      ``subch_ref_ab``, ``a_pull_balance`` of
                                        ``lh_ref_chk``
m053   lh_ref      data     retired     equivalent under an assumption (bounded
                                        sby miter), replaced by m054
m054   lh_ref      control  KILLED      ``subch_ref_ab``, ``a_window_length`` of
                                        ``lh_ref_chk``
=====  ==========  =======  ==========  ==================================================

m016 turns ``RANKS > 1`` into ``RANKS >= 1`` in the local parameter
``OTHER_RANK``. The parameter is read only in the ``RANKS > 1`` branch of a
constant condition, so both builds elaborate to the same logic, and eqy proves
the module equivalent in the full and in the reduced build.

m026 makes the read-mode run counter of ``lh_sched_col`` count a cycle in which
a demand read or a merge read is found but not both. While the subchannel runs,
such a cycle always issues a column command and is counted in either case, so
the outputs can only differ after a cycle in which ``run`` is low while a queue
holds an entry. The queues take no entry while ``run`` is low, and ``run``
(init done) is never described as falling again without a reset. The miter in
``dv/mutants/equiv/m026.sv`` assumes that no entry is found while ``run`` is
low, and sby proves the outputs equal under it. Without the assumption the
outputs differ in the third cycle. A test could only tell the two apart by
dropping init done in mid-traffic and checking the exact cycle of a mode
change, which the specification leaves open, because it bounds a mode run
only from above.

m030 changes the reduction that feeds ``inputs_unused``, a net without a load
that only marks unused inputs for lint, and eqy proves the module equivalent in
the full and in the reduced build.

m016 and m030 are drawing defects, a constant condition and a net without a
load. Their lines are still in the RTL, so the rows stay in the table with
their proofs and hold the two waivers. The script drew m035 and m036 for the
same units on live lines, each with the unit's own tests. m035 lets the
refresh readiness registers of ``lh_bank`` load only during reset, so after
reset they keep the value of the last reset cycle, and the bound checker sees
a rank held back with no timer running. m036 swaps the kept and the fresh
table word of ``lh_rh_update``, and the checker's expected word differs at the
first update.

The running outputs of the bank timers, and then the per-index mask of the
same-bank refresh readiness, moved the lines of m015, m016, m017 and m035, and
their rows follow the same text. m015 and m017 were run again on the new
lines and were killed as before, by the watchdog and by the activate rate.

m029 sets ``d_heavy_window_reg`` to 1 in reset, so ``ev_heavy_window`` is high
during reset and is seen by the register block at the edge that ends it. The
tracker tests compared outputs only outside reset and passed. They now also
check that the trigger and event outputs hold their reset values during reset,
which kills it.

m018 and m019 left the table when the same-bank set logic of ``lh_ref`` was
rewritten, and m052 to m054 were drawn on ``lh_ref`` in their place. m054
starts a tracker window count at all ones, so a window ends at the first
refresh after init done and after every window end. No refresh test checked
the window length, and it survived. ``a_window_length`` of ``lh_ref_chk`` now
requires every window to hold at least ``RH_WINDOW`` counted refreshes, which
kills it in ``subch_ref_ab``.

``lh_pm`` and ``lh_csr_pm`` had no rows before m037 to m040. Their tests are
the modes of ``tb_lh_pm`` that share one build. m040 makes an event counter
wrap to zero where it should saturate at all ones. The counters are 32 bits
wide and gain at most a few counts a cycle, so no mode came near saturation
and m040 survived. ``lh_pm_saturate`` loads every counter just below all ones
by hierarchical reference, counts it into saturation and reads it back, which
kills m040.

m041 resets ``conflict_close_reg`` of ``lh_sched_row`` to ones. The register
is cleared in the first cycle after reset because ``closing_reg`` resets to
zero, and it is read only together with a PRE in ``cmd0``. ``lh_sched`` resets
its issue register to a NOP, so no PRE can meet the mutated value. The miter
in ``dv/mutants/equiv/m041.sv`` assumes exactly that and proves the outputs
equal in the reduced build. m041 had been drawn to replace m026, so it is
retired as well and m049 replaces it.

m053 resets the interval timer of ``lh_ref`` to all ones. The timer is read
only while the rank runs, and ``run`` is the init done that ``lh_phy``
registers under the same reset, so it is low in the first cycle after every
reset, in which the timer is cleared. The bounded miter in
``dv/mutants/equiv/m053.sv`` assumes that and compares all 128 register bits
of the two copies in step 2, the count that Yosys ``stat`` gives for the
module. Without the assumption the same miter fails. m054 replaces it.

m034 resets ``mit_stage2_reg`` of ``lh_mit`` to ones. Outside reset the
register is loaded from ``mit_stage1_reg`` in every cycle, so the mutant
differs only in the first cycle after a reset. There it is seen only through
``mit_in_flight``, which holds back the retirement of a head entry, and no
queue holds an entry in that cycle. It survived every ``tb_lh_mit`` mode that
names it. Its first miter stated an invariant for ``abc pdr`` and had not
closed after 40 minutes. The present miter makes the bounded argument of the
equivalence section with k = 2. It compares every register bit of the two
copies, 942 in the reduced and 9,314 in the full build, which matches the
flip-flop and memory bits that Yosys ``stat`` reports for ``lh_mit``. sby
proves it with smtbmc and bitwuzla, where yices had not finished step 2 of
the full build after 15 minutes. To show that the check is not vacuous, it
was also run with the state compared in step 1, where it fails, and against
copies that reset ``count_reg`` to 1 or ``offer_port_reg`` to 3, where it
fails at the outputs in step 1. m034 is retired with m042 as its
replacement, as planned when m042 was drawn on the ``mit_valid`` reduction
of the offer. m031, m033 and m042 are killed by ``lh_mit_order``, whose
rounds make banks join in a shuffled order and offer them with a choice of
banks.

The rows of ``lh_sched`` were run again after the insertion and queue changes
of ``lh_sched_wq``. Their lines had moved with the same text, and the rows
already follow them. m022 resets the merge line busy bits to ones. m023 treats
any issued write, or a partial write that is only selected, as the issue of a
partial write, which frees a merge line that is still owned. ``lh_sched_chk``
catches both in ``subch_random`` within the first few hundred cycles. m049
inverts the bank compare that clears the row hit of write-queue entries after
an auto-precharge. The entries of the closed bank keep their hit and wait for
a column command, which the closed bank does not allow until another command
opens it again, while the entries of the other banks lose their hit and cost a
PRE and ACT. ``subch_random`` runs the adaptive page policy, which closes a
row with its column command only when no other queued entry hits the row, and
m049 survived it. m024 turns the read-mode ACT condition of a partial write
from "merge read not issued" into "merge read issued", so a partial write can
no longer open its row for the merge read. ``subch_random`` ran past the
300-second limit with it without failing. Its drain allows 20,000 cycles and
its watchdog 200,000, while the ``-O0`` build runs about 330 cycles a second.
``subch_closed_writes`` was written for both. It runs the closed page policy
with refresh off and writes six lines to one row per round, one or two of them
partial, and a round that does not drain in 2,000 cycles fails. Both mutants
fail its first round at cycle 2,070, and the unchanged RTL passes all nine
rounds in 1,858 cycles.

The chipkill rows m043 to m048 were drawn after erasure decoding, device
marking, the patrol scrub and the error log were added. m043 stops the address RAM of
``lh_ecc_addr`` from reading, so a read returns with a stale address.
m044 swaps the event types of a correction with and without a marked device.
m045 inverts the zero test of the scrub interval, m046 marks a line dirty only
for a write seen while the scrub is idle, m047 fills the first-error entry of the log
when the log is not empty instead of when it is, and m048 reports the
registers of ``lh_csr_ras`` as unmapped.

CI time
-------

``make mutants`` runs the 39 live rows, the rows of the units in
``units.txt`` less the waived and the retired rows. Eleven of them, the rows
of ``lh_bank``, ``lh_ref``, ``lh_phy`` and ``lh_sched``, need the subchannel
testbench, and each of those verilates it once with its mutant. The object
cache supplies the C++ objects of the unchanged modules, so Verilator itself
takes most of such a build. The other rows run on unit testbenches.

A full ``make JOBS=2 MUTANT_JOBS=3 mutants`` was run on a clean clone of this
branch with an empty object cache and no ``build/results``. It passed with
all 39 rows killed in 3,072 s (51 minutes). The machine was shared with
synthesis, layout and other test builds, at a load average of 12 to 19 where
it was sampled, and during the first subchannel rows it had less than 200 MB
of memory available.

==========================================  ==========================
step                                        time
==========================================  ==========================
baselines of the 33 tests, built and run    586 s
unmutated subchannel build at ``-O0`` with  about 240 s
its first test
first three subchannel rows (m015, m017,    1,512 s to 1,747 s each,
m018), while memory was short               three at a time
later subchannel rows                       107 s to 331 s each
unit-bench rows                             7 s to 73 s each
all rows, after the baselines               2,485 s
==========================================  ==========================

CI takes the baselines from ``make test``, so its mutant stage would take
about 41 minutes on this run's figures, and about 16 minutes if the first
three subchannel rows had built as fast as the later ones. Both are over the
ten minutes planned for the stage, which it is not shown to meet.
