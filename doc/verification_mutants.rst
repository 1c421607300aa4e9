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
``make mutants``), and a simulation that runs past ``MUTANT_TIMEOUT`` seconds
(300) is stopped. ``.ci/run`` sets 900, because there the rows run at low
priority beside the top-level runs and a simulation can wait minutes for a
core.

==========  ============================================================  ========
result      meaning                                                       CI
==========  ============================================================  ========
KILLED      the test failed, including by its cycle watchdog or a bound   pass
            checker
TIMEOUT     the simulation ran past the wall-clock limit, no kill         fail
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
several rows build the same binary, it is first built once from the unchanged
RTL, so the cache is full before the rows start.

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

=====  ====================================================  ==============================
row    proof                                                 result
=====  ====================================================  ==============================
m016   eqy, full and reduced build                           equivalent
m026   sby miter, no entry found while init done is low      equivalent, full build (17 s)
m030   eqy, full and reduced build                           equivalent
m041   sby miter, no PRE in the cycle after a reset cycle    equivalent, reduced build
                                                             (1,352 s)
=====  ====================================================  ==============================

The m026 and m041 proofs were run on the RTL of this table. m016 and m030
were not proved again.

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

The table holds 44 rows, m001 to m049, of which m002, m004, m006, m025 and
m032 have left it, 22 in control and 22 in data logic. Two rows are waived and
two are retired, so 40 rows are live, and one of them (m034) survives.

==========  ====  ====  =======  ======  ==========  ========  ===
unit        rows  live  killed   waived  retired     survivor  CI
==========  ====  ====  =======  ======  ==========  ========  ===
lh_map      2     2     2                                      yes
lh_csr      2     2     2                                      yes
lh_csr_pm   2     2     2                                      yes
lh_csr_ras  2     2     2                                      yes
lh_ecc      4     4     4                                      yes
lh_axi      5     5     5                                      yes
lh_ref      2     2     2                                      yes
lh_phy      2     2     2                                      yes
lh_bank     4     3     3        m016                          yes
lh_rh       5     4     4        m030                          yes
lh_pm       2     2     2                                      yes
lh_scrub    2     2     2                                      yes
lh_sched    6     4     not run          m026, m041            no
lh_mit      4     4     3                            m034      no
==========  ====  ====  =======  ======  ==========  ========  ===

A live row is one that is neither waived nor retired. m034 is counted as live
because it is not proved equivalent. The rows were run on the committed RTL
with ``scripts/mutants.sh run`` and ``one``. A kill names the test that failed
first and what stopped it. Bound checkers are those of ``dv/chk``, compiled
into the test. Rows marked "not rerun" were killed when they were last run and
were not run again for this table, because their lines did not move.

=====  ==========  =======  ==========  ==================================================
id     unit        kind     result      test and cause
=====  ==========  =======  ==========  ==================================================
m001   lh_map      data     not rerun   ``lh_map_reduced``
m003   lh_csr      control  not rerun   ``lh_csr``
m005   lh_csr      control  not rerun   ``lh_csr``
m007   lh_ecc      data     not rerun   ``lh_ecc``
m008   lh_map      control  not rerun   ``lh_map_full``
m009   lh_ecc      control  not rerun   ``lh_ecc``
m010   lh_axi      data     not rerun   ``lh_axi_bursts``
m011   lh_axi      control  not rerun   ``lh_axi_bursts``
m012   lh_axi      control  not rerun   ``lh_axi_bursts``
m013   lh_axi      control  not rerun   ``lh_axi_bursts``
m014   lh_axi      data     not rerun   ``lh_axi_bursts``
m015   lh_bank     data     not rerun   ``subch_act_rate``, cycle watchdog
m016   lh_bank     control  waived      equivalent (eqy)
m017   lh_bank     control  not rerun   ``subch_act_rate``, activate rate below
                                        the ideal
m018   lh_ref      control  not rerun   ``subch_ref_ab``, ``a_sb_bank_idle`` of
                                        ``lh_ref_chk``
m019   lh_ref      data     not rerun   ``subch_ref_idle``, ``a_due_pull_ok`` of
                                        ``lh_ref_chk``
m020   lh_phy      control  not rerun   ``subch_phy_err``, ``a_init_done`` of
                                        ``lh_phy_chk``
m021   lh_phy      data     not rerun   ``subch_phy_err``, ``a_event_cause`` of
                                        ``lh_phy_chk``
m022   lh_sched    control  not run     ``subch_random`` build did not finish
m023   lh_sched    data     not run     ``subch_random`` build did not finish
m024   lh_sched    data     not run     ``subch_random`` build did not finish
m026   lh_sched    control  retired     equivalent under an assumption (sby
                                        miter), replaced by m041
m027   lh_rh       data     not rerun   ``lh_rh_random``, event outputs against
                                        the C model
m028   lh_rh       data     not rerun   ``lh_rh_random``, trigger against the C
                                        model
m029   lh_rh       data     not rerun   ``lh_rh_random``, outputs in reset
m030   lh_rh       data     waived      equivalent (eqy)
m031   lh_mit      data     KILLED      ``lh_mit_order``, offer of the wrong bank
                                        at cycle 66
m033   lh_mit      data     KILLED      ``lh_mit_order``, ``bank_hold`` against
                                        the model at cycle 9
m034   lh_mit      control  SURVIVED    ``lh_mit_order`` and ``lh_mit_random``
                                        pass, equivalent by reasoning, not proved
m035   lh_bank     control  not rerun   ``subch_ref_ab``, ``a_rest_readiness`` of
                                        ``lh_bank_chk`` in the first cycle
m036   lh_rh       control  not rerun   ``lh_rh_random``, ``a_word_expected`` of
                                        ``lh_rh_chk``
m037   lh_pm       data     not rerun   ``lh_pm_random``, ``rank_close`` against
                                        the model
m038   lh_pm       control  not rerun   ``lh_pm_random``, request, close and gate
                                        enable against the model
m039   lh_csr_pm   data     not rerun   ``lh_pm_random``, read-only flag of the
                                        first register read
m040   lh_csr_pm   control  not rerun   ``lh_pm_saturate``, counter read after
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
m049   lh_sched    data     not run     ``subch_random`` build did not finish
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

m019 makes a refresh due whenever the subchannel runs. ``subch_ref_sb`` keeps
every bank busy until the end of the run, so the refresh pull-in never goes
past its bound there. ``subch_ref_idle`` runs twelve intervals without traffic
with a pull-in bound of three, and the refresh counts of every refresh test are
now checked against the pull-in bound as well as the postponement bound.

m018 sets the same-bank refresh index to 3 outside same-bank mode. The command
word ignores the index there, so the PHY ports do not change, but the bound
checker of ``lh_ref`` requires the index to be 0 outside same-bank mode, and
``subch_ref_ab`` runs in that mode.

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

m034 resets ``mit_stage2_reg`` of ``lh_mit`` to ones. That register only
delays the retire of a head entry while a mitigation ACT is still being
counted, and in the first cycle after reset, the only cycle in which the
mutant differs, no queue holds an entry. It survives every ``tb_lh_mit`` mode
that names it and is not proved equivalent, so it cannot be retired, and the
rows of ``lh_mit`` stay out of CI. m042 was drawn for ``lh_mit`` on live logic
(the ``mit_valid`` reduction of the offer), and ``lh_mit`` can join CI once
m034 is proved and retired with m042 as its replacement. m031, m033 and m042
are killed by ``lh_mit_order``, whose rounds make banks join in a shuffled
order and offer them with a choice of banks.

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

``make mutants`` runs 32 rows: the rows of the units in ``units.txt`` less
the two waived and the retired rows. The rows of ``lh_csr_ras``, ``lh_scrub``
and ``lh_ecc`` run on unit testbenches that build in a few minutes. Only
``lh_bank``, ``lh_ref`` and ``lh_phy`` need the subchannel testbench in CI,
and ``lh_sched`` will when it joins. Every such row builds it once with its
mutant.

A full ``make JOBS=2 mutants`` was started on a clean clone of this branch
with an empty object cache, before ``lh_sched`` left ``units.txt`` and before
m041 was retired. It was stopped after 90 minutes, while it was still taking
the baselines of the units' tests, because the machine was nearly out of memory.
Its baseline of ``lh_scrub``, a whole scrub pass of 16.8 million cycles, ran
past the 300-second limit there. In CI the baselines come from ``make test``,
so this does not recur. The rows of ``lh_sched`` were run alone with ``one``
and were stopped too, still in verilation of their mutated subchannel builds
after more than 50 minutes. No time of a whole ``make mutants`` exists.

=======================================  ====================================
step                                     time
=======================================  ====================================
unmutated subchannel build at ``-O0``    830 s
``subch_random`` on that build           112 s (5,954 cycles)
``subch_ue``, ``subch_urgency_pass``     10 s and 25 s
ten unit-bench rows (m031 to m048)       2,959 s, two at a time
=======================================  ====================================

Every figure here was taken on the shared 8-core machine at a load average
between 35 and 43, so it is several times what the same step takes on an
idle machine. The ten-minute aim of ``make mutants`` was not shown to hold.
