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
test      test name, run as ``make test-NAME``
========  ===================================================================

The table is committed before any run. A row leaves it only when it does not
build or its line is gone. When an edit above a row's line moves it, the row's
line number is changed to follow the same text. Later draws only add rows, with new ids and on lines
not yet in the table.

Drawing
-------

``scripts/mutants.sh draw UNIT COUNT [TEST]`` draws COUNT lines of
``rtl/UNIT*.v`` for the test TEST (the unit name when omitted). Blank lines,
comments, directives, port and net declarations, and ``begin``, ``end`` and
``endmodule`` lines are never drawn, and neither are lines in an ```ifdef``
branch that the simulation build does not compile. ``MUTANT_DEFINES`` lists
the macros to treat as defined (``LH_REDUCED`` for a reduced-build test).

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
and similar). Every other line is ``data``. A draw takes half of its rows from
each kind and fills from the other kind when one runs out, so that the whole
table stays about half control. The kind can be corrected by hand before the
table is committed.

Running
-------

``scripts/mutants.sh run [ID...]`` runs the given rows, or every row. A
mutated copy is first elaborated by slang as the whole design, and a mutant
that slang rejects (an out-of-range select, for example) does not build, even
where Verilator would accept it with a warning. Loop headers are never drawn
for that reason. It first
builds and runs each named test on the unchanged RTL, or takes the test's
result from ``build/results`` when the RTL folder has no uncommitted change, as
in CI, where ``make test`` runs first. A row whose test fails
there is reported ``BASEFAIL``, because a kill would then mean nothing. Rows run
two at a time (``MUTANT_JOBS``), and a simulation that runs past
``MUTANT_TIMEOUT`` seconds (300) is stopped.

==========  ============================================================  ========
result      meaning                                                       CI
==========  ============================================================  ========
KILLED      the test failed, including by its cycle watchdog              pass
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

CI
--

``scripts/mutants.sh ci`` runs the rows of the units listed in
``dv/mutants/units.txt``, one unit name per line. A unit joins the list in the
same change in which its own tests first pass. The command fails if a row is
``SURVIVED`` without a waiver, or ``BASEFAIL`` or ``NOTEST``. A survivor gets a
new test or is shown equivalent with eqy or mcy. At most two rows may be waived
in ``dv/mutants/waivers.tsv``, which holds an id and a reason per line.
