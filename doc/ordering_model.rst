Ordering model
==============

The ordering protocol of a subchannel is checked by an explicit-state Murphi
model, ``dv/murphi/lh_order.m``, which ``make model`` compiles with rumur and
runs. The model works at the level of requests and messages rather than cycles.
Two ports send line requests to one subchannel scheduler, which inserts them
into its read and write queues and issues reads, merge reads, scrub reads and
writes to a DRAM that holds one value per line. Read data comes back through
one return pipe in issue order.

Contents
--------

=============================  =====  ==============================================
quantity                       value  note
=============================  =====  ==============================================
ports                          2
subchannels                    1
lines                          2
read queue entries             2
write queue entries            2
ROB slots per port             2
write tags per port            2
read IDs per port              1      every read of a port is ordered against the others
classes                        2
reads in flight                3      demand, merge and scrub reads together
port requests per round        3
scrub reads per round          1
``WM_HIGH``, ``WM_LOW``        2, 0
``PORT_CAP`` (read, write)     2, 2   no effect at this queue size
=============================  =====  ==============================================

Each port accepts AR and AW in any order, places them in its VOQs in order,
returns R per ID in AR order and B in AW order. A full write completes for B at
insertion and a partial write at its write completion. The scheduler implements
ordering rules 1 to 7 of the architecture and the write-mode rules. A partial
write issues its merge read when no older write to its line remains, and it
issues its WR with the returned line as the merge base. An uncorrectable merge
read drops the write, which then leaves the queue, wakes its dependents and
completes with an error. The scrub engine reads a line and queues the corrected
line as a write-back in the write queue. A port write to that line that issues
after the scrub read drops the write-back. When every request of a round has
completed, the model checks the DRAM contents and starts the next round from
reset.

Data is abstracted as versions. A write takes as its version its position among
the writes inserted to its line, and the DRAM holds the version of the last
write that took effect. A partial write stores its version only if its merge
base is the newest earlier write to the line that was not dropped. Otherwise it
stores a corrupt mark, because the WR would then lose bytes of another write. A
scrub write-back stores the version that its read returned. At AR time each
read records the newest version on its line whose B has been sent, which is the
oldest value that visibility rule 3 allows.

Checks
------

=====================================================  ==========================
check                                                  where
=====================================================  ==========================
no corrupt line is returned                            every R
no value older than a write whose B preceded the AR    every R
no value of a write not yet inserted, or dropped       every R
two reads of one ID and line never go backwards        every R
writes to a line take effect in insertion order        every WR
every line holds its last write that was not dropped   end of round
no unexpected message (return, merge return, scrub     each message
return or write completion in a state that does not
expect it)
a waiting read depends on a queued write to its line   invariant
an older read of a line has at least the class of a    invariant
younger one
no reachable state without an enabled rule             deadlock detection
=====================================================  ==========================

Progress is checked by rumur's deadlock detection in its ``stuck`` mode. The
rumur ``liveness`` property was tried and dropped, because its proof ran at
about 6,000 states per second on 3.9 million states. A mode switch is taken
only when the new mode has a command that can issue, and every other rule moves
a request forward, so a state from which a round cannot complete has no enabled
rule. Starvation by a scheduler that keeps switching modes is not checked.

What the model leaves out
-------------------------

* Timing: bank and rank timers, refresh, latencies, the age counters and the
  insertion age cap. Insertion and the column pick are free choices among the
  requests that the ordering rules allow.
* A second subchannel. Every ordering rule is per subchannel.
* Bytes. A write covers the whole line, so a partial write and its merge are
  checked for atomicity but not byte by byte.
* Uncorrectable demand reads and PHY read errors, whose data is not used. Errors
  are injected on merge and scrub reads only, and an uncorrectable line is not
  sticky, so later reads of a line whose write was dropped return its old
  value.
* The merge buffer limit. Four merge lines exceed the two write queue entries.
* Bursts, ROB slot allocation across bursts and the R start rule. Each request
  is one line.
* Reset and configuration changes.

Decisions
---------

The architecture leaves the following open, and the model fixes them as listed.

#. The scrub read issues from the scrub engine, not from the read queue, in read
   mode, with one scrub outstanding. The write-back is a write queue entry, so
   reads match it under rule 2 and port writes to the line queue behind it under
   rule 3. It may be dropped at any time between the port write and its own
   issue.
#. "No read is queued" as a reason to start write mode means that the read
   queue is empty. A partial write that waits for its merge read counts as a
   waiting read when write mode ends. Counting it also for the start of write
   mode deadlocks the scheduler when a scrub write-back sits ahead of the
   partial write, unless the age cap ends the wait.
#. An urgent partial write whose merge read can issue holds read mode. Write
   mode then does not start, except by the age cap, and ends if it was on.
#. The age cap is treated as reachable at any time (``AGE_CAP``), because its
   value is programmable. With it, write mode can start whenever a write can
   issue, and end whenever a read is queued.
#. A read takes its data when its RD issues, and returns come back in issue
   order.

Results
-------

=========================================  ============  =======  ===================
run                                        states        time     result
=========================================  ============  =======  ===================
``make model`` (as specified)              3,387,462     90 s     no error
``AGE_CAP`` false, ``WM_HIGH`` 3           39,453        1 s      deadlock
the same with ``URGENCY_PASSES`` true      3,175,580     84 s     no error
four port requests per round               over 9.2 M    >290 s   stopped, too large
=========================================  ============  =======  ===================

Times are for two threads on an unloaded host. On the shared host with other
builds running, ``make model`` took 145 s to check and 3 minutes 7 seconds in
all, including generation and compilation.

The run without the age cap finds one dependence on it. A read waits on a
partial write, whose merge read waits behind an older write to the same line (a
port write or a scrub write-back). The older write is not urgent. The urgency of
the partial write applies to its merge read, which cannot issue, and a read is
queued, so nothing starts write mode until the older write passes ``AGE_CAP``
or the queue reaches the high watermark. The read is delayed by up to
``AGE_CAP`` cycles. With ``URGENCY_PASSES`` set, an urgent partial write that
waits for its merge read makes the older writes to its line urgent. No run then
depends on the age cap.

Faults injected
---------------

Each fix was removed in a temporary copy of the model and the copy was run.

=====  ===============================================  ===========  ==============================================
fault  change                                           states       printed
=====  ===============================================  ===========  ==============================================
a      rule 6 removed (no wait for an older read of     213,712      ``two reads of one id and line returned new
       the line at read issue)                                       data and then older data``
b      a dropped partial write does not wake its        2,174        ``invariant "a waiting read depends on a
       dependents                                                    queued write to its line" failed``
b      the same without that invariant                  20,538       ``deadlock``
c      rule 7 removed (a port write never marks the     180,887      ``read returned data older than a write
       scrub write-back)                                             whose B came before its AR``
=====  ===============================================  ===========  ==============================================

In trace (a) two reads of one ID to line X are queued ahead of a partial write
to X from the same port. The younger read issues first and returns the old
value, the partial write completes, and the older read returns the new value. In
trace (b) a read waits on a partial write whose merge read is uncorrectable, and
it is never woken. In trace (c) a scrub read of X returns the old value and its
write-back is queued behind a full write to X. The full write issues, the
write-back restores the old value, and a read whose AR followed the B of the
full write returns it.

Top-level tests
---------------

Each counterexample is a top-level test. Line X is written with known data D0
and its B is received before each case starts.

=====  =================================================  ===============================================
case   stimulus                                           expected outcome
=====  =================================================  ===============================================
a      Port 0 sends AR of X with ID 1 and AxQOS 0, then   Both bursts of ID 1 return in AR order. If the
       AR of X with ID 1 and AxQOS 15 (class 0, then      first returns D1, the second returns D1. The
       class 3 with the reset ``QOS_MAP``). Port 1 sends  reverse order (first D1, then D0) fails.
       a full write of D1 to X as soon as both ARs are
       accepted. Repeat with the AW delayed by 0 to 40
       cycles.
b      The device model corrupts two devices of X, so     B of the partial write is SLVERR. The read of X
       its reads are uncorrectable. Port 0 sends a        completes within the watchdog with SLVERR on
       partial write to X, then port 1 sends AR of X.     every beat. A later full write of X and a read
                                                          of X return the written data with OKAY.
c      Patrol scrub runs over a range that holds X.       The read returns D1. No read whose AR follows
       Port 0 sends a full write of D1 to X, timed so     that B returns D0. Repeat over the scrub period
       that it issues between the scrub read of X and     so that the write lands in the window.
       its write-back, waits for B, then port 1 reads X.
d      ``AGE_CAP`` is 64 and ``SCHED_WM.HIGH`` is 24.     The read returns D2's bytes over D1 and
       Port 0 sends a full write of D1 to X, port 1 a     completes within a few hundred cycles. Its
       partial write of D2 to X, then port 0 AR of X,     latency against ``AGE_CAP`` shows whether
       with a stream of reads to other banks to keep      urgency passes to the older write.
       the scheduler in read mode.
=====  =================================================  ===============================================

Case c needs patrol scrub, which ``lh_ecc`` does not have yet.

Tracker pipeline model
======================

The tracker pipeline of one subchannel is checked cycle by cycle by a second
Murphi model, ``dv/murphi/lh_rh_pipe.m``, which ``make model`` runs after the
ordering model. Each cycle takes an optional ACT into stage A, a window tick
of the rank and a fresh HEAVY clear of every sub-bank, in any combination, so
ACTs to one sub-bank arrive back to back or at any spacing. The model holds the
RAM, the state and age flops, the stages A to E with exactly the three
forwarding paths of the architecture (D to C, D to B with priority over E to
B), and the parity check of RAM data in stage C. Beside it, the same state
carries the sequential algorithm, in which every boundary and every clear is
applied to the tables at once and each ACT is counted when it reaches stage C.

Contents
--------

=========================  ======  =============================================
quantity                   value   note
=========================  ======  =============================================
sub-banks                  2       one rank
rows per sub-bank          2       one more than the table, so entries collide
table entries              1
T, L                       3, 1
age                        0 to 2
ACTs per cycle             1       any sub-bank and row, or none
parity events              any     ``RH_INJECT`` and a stored word going bad
=========================  ======  =============================================

Rows and sub-banks are scalarsets, so rumur reduces the states by symmetry.
Words that no later stage C can read, and every copy of a word that has seen
a boundary beyond what the boundary keeps, are undefined or cut down so that
stale data does not split states.

Checks
------

======================================================  ======================
check                                                   where
======================================================  ======================
the word that stage C counts on (after the state,       every ACT in stage C
age and parity rules) equals the sequential table
the updated word and the trigger equal those of the     every ACT in stage C
sequential algorithm
stage C never counts on a stale or undefined word       every ACT in stage C
a stored word that went bad is found by the next ACT    every ACT in stage C
a parity error is found only in a word that went bad    every ACT in stage C
or carries an injected error
an idle sub-bank holds the sequential word in the RAM   invariant
or the state flops
======================================================  ======================

Because every ACT reaches stage C exactly once and its word is compared with
the sequential table before and after its update, a count lost or applied
twice by a forwarding path, a missed clear or a wrong age shows as a
difference. A trigger is computed in stage C and leaves from stage D whatever
happens meanwhile, so it is compared in stage C and is not carried further.

What the model leaves out
-------------------------

* Sampling and the LFSR. A sample changes no table, and the trigger it raises
  leaves like a count trigger, so the draw adds no state to check.
* Fail-closed operation, mitigation ACTs and the port charged, which change
  only the sample decision and the trigger fields.
* Tracker applies that keep the tables (a new L or a higher T). With T of 3,
  L can only be 1.
* A second rank, and ticks of different ranks in one cycle.
* ``lh_mit`` and the hold rule.
* Event pulses and telemetry counters.

Decisions
---------

#. The sequential algorithm counts an ACT under the boundary and clear state of
   the cycle in which it reaches stage C, which is the cycle in which the
   architecture makes its update.
#. A clear in the cycle of a tick leaves the age at 0. In the sequential
   algorithm the boundary is applied before the clear.
#. An ACT that finds a parity error is counted on a fresh HEAVY table of age 0.
#. ``RH_INJECT`` corrupts only the RAM copy of the next word written back.
   Copies that reach stage C by a forwarding path are clean.

Results
-------

===============================================  ============  =======  ==================================
run                                              states        time     result
===============================================  ============  =======  ==================================
``make model`` (as specified)                    683,620       136 s    no error
2 entries and 3 rows, injected error carried     338           <1 s     error: an ACT counted on a word
by the forwarded copies and required of the                             with a parity error, not found
next ACT (the ``RH_INJECT`` register text)
2 entries and 3 rows, ``RH_INJECT`` left out     over 2.4 M    >330 s   stopped, no error so far
2 entries and 3 rows, injected error carried     over 5.6 M    >600 s   stopped, no error so far
by the forwarded copies and checked in stage C
on every word
===============================================  ============  =======  ==================================

Times are for two threads on the shared host under a load of about 16.
``make model`` took 2 minutes 30 seconds for this model, including generation
and compilation. The model with two entries and three rows did not complete within five minutes, so
it was cut down to one entry and two rows, the smallest table at which a row
misses a full table. Those runs were stopped without an error, which is not a
result at that size.

The first run finds the case in which the interface specification and the
unit description disagree. The register text says that the next ACT to the
sub-bank finds an injected error, while the unit description corrupts only the
RAM copy. An ACT issued one to three cycles after the ACT whose word was
corrupted takes a forwarded copy, finds no error and writes back a good word,
so the injected error is never seen. ACTs to one sub-bank that close together
need ``T_RC`` below 4.

Unit tests
----------

=====  ==============================================  ===============================================
case   stimulus                                        expected outcome
=====  ==============================================  ===============================================
a      ``T_RC`` 1. Write ``RH_INJECT.WORD_PARITY0``,   With the unit description's rule, no parity
       then two ACTs to one sub-bank one cycle apart,  error, ``RH_PARITY_ERRS`` unchanged, and a third
       then a third ACT to it 20 cycles later.         ACT counts on the word of the second. Repeat
                                                       with the second ACT two and three cycles after
                                                       the first, and with four or more, where the
                                                       second ACT finds the error.
=====  ==============================================  ===============================================
