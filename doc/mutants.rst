Mutation testing
================

A mutant is a deliberate test bug. It changes one line of one RTL file in a
copy of the repository under ``build/mutants/<id>``, and the test named for it
must then fail. No mutant is ever applied to ``rtl/``, and the design has no
switch that turns one on. The mutants are listed in
``dv/mutants/mutants.tsv``, whose first line says so as well.

Drawing
-------

``dv/mutants/draw.sh COUNT [EXCLUDED_FILE...]`` appends COUNT rows to the
table. It reads the RTL files of the units (``rtl/bpu``, ``rtl/ftq``,
``rtl/ctrl``, ``rtl/fetch``, ``rtl/decode``, ``rtl/uoc`` and ``rtl/common``).
The files of ``rtl/pkg`` and ``rtl/if`` hold no unit logic and are not drawn.
When ``DRAW_MATCH`` is set, a Perl pattern, only the lines whose file name
and text (``FILE:TEXT``) match it are eligible. A line is eligible
when it is a statement or part of one and one of the operators below changes
it. Comments, declarations, port lists, instance connections, loop headers,
generate blocks, system tasks and assertions are never drawn.

Each eligible line takes the first operator, in the order of
``dv/mutants/operators.txt``, that applies to it. The operator changes the
first match on the line.

================= =====================================================
operator          change
================= =====================================================
and_to_or         ``&&`` becomes ``||``
or_to_and         ``||`` becomes ``&&``
eq_to_ne          ``==`` becomes ``!=``
ne_to_eq          ``!=`` becomes ``==``
lt_to_le          ``<`` becomes ``<=``
gt_to_ge          ``>`` becomes ``>=``
ge_to_gt          ``>=`` becomes ``>``
drop_not          a ``!`` is removed, which inverts the condition
swap_arms         the arms of ``? a : b`` are exchanged
plus_to_minus     ``+`` becomes ``-``
minus_to_plus     ``-`` becomes ``+``
stuck_reset       a register assigned ``'0`` gets ``'1``
flip_zero         ``1'b0`` becomes ``1'b1``
flip_one          ``1'b1`` becomes ``1'b0``
drop_or_term      one term of a bitwise OR is removed
and_to_or_bit     ``&`` becomes ``|``
xor_to_or         ``^`` becomes ``|``
================= =====================================================

A line is control logic when it holds an ``if``, names a valid bit, ready,
pointer, lap, state, redirect, commit, training, flush, full or empty, take,
advance or accept, stall, halt or wait, hit, miss or match, a write enable, a
bypass, a fence, a kill, a request or a response, or sets a register to a
constant. Every other line is datapath. Half of each draw (rounded down) comes
from the control lines and the rest from the datapath lines.

Each class is shuffled by ``shuf``, whose random source is the AES-256-CTR
keystream of ``openssl`` over zeros with the passphrase
``natchez-fe-mutants``. The same RTL therefore gives the same draw. A later
draw skips lines already in the table and numbers its rows after the last
one. Rows are never renumbered, and a row is removed only when its mutant
does not build or its line is gone.

The first draw was ``dv/mutants/draw.sh 30`` with these files excluded,
because they were being rewritten at the time: ``nfe_icache.sv``,
``nfe_icache_fill.sv``, ``nfe_icache_prefetch.sv``, ``nfe_decode.sv``,
``nfe_uopq.sv``, ``nfe_top.sv``, ``nfe_arb_rr.sv``, ``nfe_fifo.sv`` and
``nfe_skid.sv``. Later draws will add rows in these files.

The second draw added rows 31 to 56 in the logic merged since, in three calls
that each excluded every other file of the units:

===== ======================================================= =============================
rows  files                                                   lines
===== ======================================================= =============================
31-42 every file of ``rtl/uoc``                               all eligible
43-50 ``nfe_tage.sv``, ``nfe_tage_hist.sv``,                  all eligible
      ``nfe_ras_ind.sv``, ``nfe_succ.sv``, ``nfe_btb.sv``
51-56 ``nfe_pmp.sv``, ``nfe_icache.sv``,                      ``DRAW_MATCH`` of
      ``nfe_icache_tags.sv``, ``nfe_icache_miss.sv``          ``^rtl/fetch/nfe_pmp\.sv:|``
                                                              ``parit|_bad|error|drop|\^``
===== ======================================================= =============================

The pattern of the last call keeps every line of ``nfe_pmp.sv`` and, in the
I-cache files, the lines of parity checking and of the drops and error lines
that follow from it. It also keeps the AXI error lines of ``nfe_icache_miss.sv``,
which end in the same refetch.

Table
-----

``dv/mutants/mutants.tsv`` is tab-separated, with one row per mutant.

======== ==============================================================
column   content
======== ==============================================================
id       number of the mutant, also its folder under ``build/mutants``
file     RTL file
line     line number at the draw
unit     directory of the file under ``rtl/``
class    ``control`` or ``data``
operator name from ``operators.txt``
old      text of the line at the draw, without its indentation
new      the same text with the fault
test     tests that must fail, separated by semicolons
status   ``drawn``, ``killed``, ``survived``, ``equivalent`` or ``waived``
note     reason for a waiver or an equivalence proof
======== ==============================================================

The test column holds one or more of these tests. Every test is built and run
inside the copy.

========================================= ==========================================
test                                      testbench
========================================= ==========================================
``bpu-tb``                                ``dv/tb/bpu``, prediction pipeline
``sklansky-tb``                           ``dv/tb/sklansky``, target adder
``ftq-smoke``                             ``dv/tb/ftq_smoke``, FTQ with ``nfe_ctrl``
``fetch-smoke``                           ``dv/tb/fetch_smoke``, ITLB with I-cache
``decode-smoke``                          ``dv/tb/decode_smoke``, seeds 1 to 3
``tb-ftq``, ``tb-icache``, ``tb-decode``  the make targets of the same name
``tb-uoc``, ``tb-succ``                   the make targets of the same name
``case NAME``                             directed testbench ``dv/tb/directed/NAME.sv``
``harness ARGS``                          top-level harness run ``obj/nfe_harness ARGS``
========================================= ==========================================

Removed rows
------------

A row whose line is gone or whose mutant does not build is removed from the
table and listed here.

=== ========================================================================
id  reason
=== ========================================================================
7   line gone after the micro-op cache decision handshake in ``nfe_align``
16  line gone after the micro-op cache decision handshake in ``nfe_align``
38  does not build, because ``drop_or_term`` removed ``| bc_tag_i[way]`` and
    left its member select ``.starts`` behind
41  line gone after the micro-op data read in the lookup cycle, which
    derives the second window's bank from the first in ``nfe_uoc_decide``
=== ========================================================================

The line numbers of the other rows follow the merged RTL. Rows 32, 33, 39 and
40 moved in ``nfe_uoc_build.sv`` when the build stage learned to write one
block while collecting the next and to decline writes into an overfilled set.
Their lines were followed through each change of the file, and the text of each
is unchanged. Rows 31 to 37, 40 and 42 moved again when the micro-op cache
modules took the way count as a parameter, and row 39's line now names
``WAYS`` where it named ``UOC_WAYS``, which the old and new text of the row
follow. Rows 1 and 2 hold
text that now occurs on three lines of ``nfe_align.sv`` each, and their
lines were followed through the diff of the file rather than by a search.

Running
-------

``make mutants`` runs every row, and ``make mutants MUTANT_IDS="3 7"`` runs a
subset. ``MUTANT_TEST`` replaces the tests of the table for every row of a run,
which is how a survivor is tried against a stronger test. Both call ``dv/mutants/run.sh``. The script first copies the
repository, without ``build``, ``obj`` and ``.git``, to
``build/mutants/source``, so that edits made during the run reach no mutant.
Each mutant then gets its own copy of that snapshot. The script checks that
the line still contains the old text exactly, replaces it with the new text,
builds each test and runs it. ``run.sh clean`` runs every test of the table on
an unchanged copy, and all of them must pass there.

=============== =========================================================
result          condition
=============== =========================================================
killed          a test exits non-zero or prints a line starting with
                ``FAIL``, ``%Error`` or ``%Fatal``, which includes a failed
                assertion and the harness cycle watchdog
survived        every test passes
build error     the copy does not build, which is no kill
line gone       the line no longer holds the old text, which is no kill
timeout         a test runs past ``MUTANT_TIMEOUT`` seconds of wall clock,
                which is no kill. A unit bench is built before its run is
                timed, so the limit covers the run alone
=============== =========================================================

Once a row is decided, the builds of its copy are removed and its logs stay,
so the disk holds at most ``MUTANT_JOBS`` builds at a time.

The script prints one line per mutant and then
``N killed, N survived, N not run``. It exits non-zero when a mutant was not
run, or when a survivor is neither waived, proved equivalent, nor recorded as
``survived`` in the table. A row recorded as ``survived`` is an open finding
listed among the known issues of the README, in the same way as a failing run
in ``dv/tests/known_failing.txt``, and the script names it as a known
survivor. A row recorded as killed that survives fails the target.

================== =================== ==========================================
variable           default             meaning
================== =================== ==========================================
``MUTANT_JOBS``    4                   mutants run at the same time
``MUTANT_THREADS`` 2                   build threads per mutant
``MUTANT_TIMEOUT`` 1200                wall-clock limit of one test run, seconds
``MUTANT_ROOT``    ``build/mutants``   folder of the copies
``SPIKE``          ``.venv/bin/spike`` Spike binary for the harness
================== =================== ==========================================

A survivor first gets another existing test. If none kills it, it gets a new
directed test, or it is proved equivalent with ``eqy`` or ``mcy``. At most two
rows can be waived, each with its reason in the note column.

Results
-------

Every row of the table, together with ``run.sh clean``, was run once with
``MUTANT_JOBS=3`` and ``MUTANT_THREADS=2`` on an 8-core machine that other
builds shared (load average 11 to 20). The run took 44 minutes 28 seconds of
wall clock, of which the clean copy took 22 minutes 34 seconds in one of the
three slots. On the clean copy every test passed except ``decode-smoke``,
whose bench did not yet drive the trap value that the fetch block now
carries. The bench was fixed, and its three seeds pass on the unchanged
design. Rows 15, 19, 26, 27 and 29 started after the fix and ran with it,
and rows 1, 2 and 11 were run again with it. All eight are killed by an
assertion or a compare of the bench.

======= ======= ====== ======== ======== =======
unit    control data   killed   survived waived
======= ======= ====== ======== ======== =======
bpu     7       7      12       1        1
ctrl    4       2      5        0        1
decode  4       9      13       0        0
fetch   5       3      8        0        0
ftq     1       0      1        0        0
uoc     6       5      10       1        0
total   27      26     49       2        2
======= ======= ====== ======== ======== =======

No row ran into the time limit, and row 38 did not build. Two survivors were
open after that run (rows 33 and 49), and a third (row 39) after the rerun
below. All three are recorded as ``survived`` and listed as known issues.

============ ===== ================================
test kind    rows  seconds per row, build and run
============ ===== ================================
harness      5     258 to 533
tb-uoc       11    167 to 246
tb-icache    4     81 to 195
decode-smoke 8     52 to 204
tb-decode    5     50 to 86
bpu-tb       5     50 to 72
ftq-smoke    6     18 to 52
tb-succ      3     20 to 50
case         5     10 to 42
fetch-smoke  1     29
============ ===== ================================

These rows survived the test first named for them and are killed by the test
below.

=== ================================================ ========================================
id  fault                                            test that kills it
=== ================================================ ========================================
8   the ITLB miss event is high whenever no walk is  ``tb_itlb_miss_event.sv``, which checks
    stale, also with no walk outstanding             the event against the walks it starts
10  training inserts into an entry with one valid    the harness with ``--random 5000``, whose
    slot as if both were valid, and drops one        model checks every BTB write
13  a micro-BTB hit returns an empty entry           ``tb_ubtb_victim.sv``, which reads back
                                                     each entry it wrote
20  a full micro-BTB always replaces entry 0         ``tb_ubtb_victim.sv``, which checks that
                                                     the entry used last survives a
                                                     replacement
39  the round-robin way of a build write stays at    the harness on ``sw/uoc_half.elf`` with
    way 0, which ``tb-uoc`` passes                   ``--expect-hit-rate 95`` (86.0 percent)
48  the folded-history mask of ``nfe_tage_hist`` is  the harness with ``--random 5000``, where
    one bit wider, which ``bpu-tb`` passes           the history checker sees folds that no
                                                     longer match the history buffer
=== ================================================ ========================================

Row 43 is killed by ``bpu-tb``. The harness on ``sw/indirect.elf`` (seed 1,
``--resolve 8:40 --ready 70``) kills it as well, at the first prediction that
the model's indirect table makes and the RTL does not.

The open survivors are listed below with what is known of each.

=== ===========================================================================
id  state
=== ===========================================================================
33  no longer open: ``fill_q`` is read only while ``open_q`` is set, and the
    one branch that sets ``open_q`` writes ``fill_q`` as well. The miter of
    the next section proves it equivalent, and the row is ``equivalent``.
49  every BTB bank is read in a lookup cycle, and the bank of the lookup set
    also in a cycle without one. ``bpu-tb`` and the harness runs with ``--random
    5000 --seed 7 --interrupts 20 --debug-halts 5``, with
    ``tight_loop_stall.elf --seed 14 --ready 20`` and with ``--random 20000
    --seed 6 --ready 60 --resolve 2:12`` pass with it. It is
    believed equivalent at the ports of ``nfe_bpu``, because s1 reads only
    the bank of the previous lookup, ``s0_wr`` implies ``s0_lookup`` (a bank
    conflict stalls s0), and a write still takes its macro. No ``eqy`` proof
    was run, since it would need that invariant of ``nfe_bpu``.
=== ===========================================================================

The rows that moved with the build stage changes (32, 33, 39 and 40) were run
again with ``MUTANT_JOBS=3 MUTANT_THREADS=2 dv/mutants/run.sh 32 33 39 40``.

=== ================================ ======= =========================================
id  test                             seconds result
=== ================================ ======= =========================================
32  ``tb-uoc``                       190     killed
33  ``tb-uoc``                       197     survived, as before
39  harness on ``sw/uoc_half.elf``   201     survived, hit rate 95.75 percent
40  ``tb-uoc``                       166     killed
=== ================================ ======= =========================================

Row 39 is no longer killed. The victim choice now prefers an invalid way, a
chain line and a line not streamed since it was written, and falls back to
the round-robin order only among the rest, so a round-robin pointer stuck at
way 0 keeps the hit rate of ``sw/uoc_half.elf`` above 95 percent. ``tb-uoc``
(``MUTANT_TEST=tb-uoc``, 178 seconds) does not kill it either. The row is
marked ``survived`` and needs a new test that checks the way of each write
against the round-robin order. The counts of the results table above are those of
the full run, before row 41 was removed and row 39 survived.

Equivalence proofs
------------------

A survivor that is believed equivalent is checked by a miter under
``dv/mutants/equiv``. ``dv/mutants/equiv/prove.sh ID...`` (or ``make
mutants-equiv MUTANT_IDS=ID``) applies the row of the table to a copy of its
file under ``build/equiv``, renames the module to ``<module>_mutant`` and runs
SymbiYosys on ``equiv/<ID>.sby``. The formal top instantiates the original and
the mutated module on the same inputs and asserts that every output is equal
in every cycle. Both copies start from one arbitrary state, and the first
cycle is held in reset. Only an unbounded result (k-induction or PDR) counts
as a proof.

The miter of row 33 (``nfe_uoc_build_equiv_top.sv``) passes SETS and WAYS to
both copies; ``33.sby`` sets the default size, SETS 64 and WAYS 6. It adds
the paired state as assertions, so that the induction closes: every register
of the two copies other than ``fill_q`` is equal, and ``fill_q`` is equal
while ``open_q`` is set. These are immediate checks that hold in the cycle
itself, one per register and one per field of ``rec_q``, ``held_q``,
``wrec_q`` and ``prec_q``, so the invariant is 1-inductive (depth 1) and
each check is an equality of two state variables. The outputs are compared
field by field at each clock edge. The interface signals are driven from
ports of the formal top, because interface signals that are left undriven
become separate free inputs of each copy. WAYS 2 and 3 cannot be used: from
the arbitrary first state ``rr_q`` can be 6 or 7, the round-robin loop then
reads ``ready_ways`` beyond WAYS, and with ``-anyseq`` that x is a free
value in each copy, so ``wr_valid_o`` differs in the reset cycle. WAYS 4 to 6 never read past the
vector.

``33.sby`` runs ``setundef -undriven -zero`` instead of ``-anyseq``, so an
undriven bit is 0 in both copies rather than a free value in each. This
departs from the earlier miter, and it is why the proof closes. The 166
undriven signals after ``prep`` are of two kinds, as read from the netlist
and the RTL (no tool checked this). Some are the frontend's values for the
temporaries of the lane loop (``nfe_uoc_build.sv`` lines 208 to 213), of the
chain check (lines 316 to 331) and of ``uop_len`` on the paths that do not
assign them; the SystemVerilog has no x there, and a later multiplexer does
not select them. The others are the entries past WAYS of ``ready_ways[way]``,
``usable[way]``, ``bc_tag_i[victim]`` and ``bc_valid_i[victim]``; at WAYS 6
the three-bit ``way`` and ``victim`` are always below 6, so they are never
read. With ``-anyseq`` the solver has to show this for each copy, and the
goals on ``wr_tag_o``, ``wr_data_o``, ``clr_ways_o``, ``ptotal_q``,
``total_q`` and ``fill_q`` do not return in 60 seconds each.

=== ====================================================================
id  result
=== ====================================================================
33  Equivalent: k-induction PASS at depth 1 with ``smtbmc bitwuzla`` at
    SETS 64 and WAYS 6. ``prove.sh 33`` printed ``33: PASS (224 s)`` at a
    load average of 3 to 8: 36 seconds of elaboration, a base case of about a
    second and an induction step of 3 minutes (4 minutes in an earlier
    run). With ``smtbmc
    yices`` the base case takes 70 seconds and the induction step had not
    returned after 5 minutes, ``boolector`` not after 4. The earlier miter
    (depth 2, clocked checks, ``-anyseq``, ``prove.sh 33`` under ``timeout
    900``) returned neither its base case nor its induction step. Without
    a result were also: SETS 16 and WAYS 4, ``abc pdr`` (900 seconds),
    ``eqy`` (still partitioning after 18 minutes) and ``equiv_induct -seq
    2`` (16 minutes), all with ``-anyseq``. The miter is not vacuous: with
    ``open_q <= 1'b1;`` on line 220 instead of the row's fault, or with
    ``assign age_set_o = ~set;``, a copy of ``33.sby`` at depth 2 with
    ``smtbmc yices`` fails its base case at step 1, on the ``open_q`` and
    on the ``age_set`` check, in 91 seconds with elaboration (220 seconds
    with ``-anyseq``). Every run shared the machine with other jobs
    (load average 3 to 22 on 8 cores).
49  No miter was written for this row. It cannot be proved at the ports of
    ``nfe_btb``, because in a cycle without a lookup the mutant reads the
    bank of ``lookup_start_i``, and a free ``s1_start_i`` can select that
    bank in the next cycle. A miter at the ports of ``nfe_bpu`` holds two
    copies of the BTB, TAGE and indirect arrays, and its induction needs
    the contents of each pair of arrays to be equal. That invariant was not
    written, and the row stays ``survived``.
=== ====================================================================

Both waived faults change the design only on states that cannot be reached.
No ``eqy`` proof was run for them, because each mutant differs from the design
for input values that only the contents of the BTB rule out, and a proof would
need that invariant as well.

=== ===========================================================================
id  reason for the waiver
=== ===========================================================================
4   ``insert_slot`` compares the end offsets of two valid slots. The two valid
    slots of a BTB entry never share an end offset, because a branch is
    inserted only when it matched neither slot, so ``>=`` and ``>`` keep the
    same slot.
28  The compare with the block limit changes only for a slot that ends exactly
    at the limit. Training writes a slot only with an end offset below the
    limit of its start, and starts that share a BTB entry share their limit,
    because set and tag hold start bits 30 to 1.
=== ===========================================================================

The rows of ``nfe_bpu`` and ``nfe_ubtb`` from the first draw are checked by the
harness or by directed testbenches. ``bpu-tb`` failed on the unchanged design
when they were drawn, and it passes now. The ``tb-ftq`` target also failed on
the unchanged design at the first draw, so the FTQ row uses ``ftq-smoke``.
Rows in ``rtl/uoc`` were drawn while that unit was still being changed, so
their line numbers can move again.

CI time
-------

The mutant step of ``.ci/run`` runs every row with the defaults
(``MUTANT_JOBS=4``). The rows alone took 6,551 seconds of slot time in the run
above, which is about 27 minutes at four slots on a shared machine, so the step does not fit in a
30-minute CI beside the other steps. The harness rows cost the most, since
each builds the whole harness, and the ``tb-uoc`` rows come next, since each
builds two cache sizes. Neither of the following has been tried yet: giving
a harness row a unit bench that kills it equally (``bpu-tb`` now passes on
the unchanged design), and running ``tb-uoc`` rows at one cache size when
that size alone kills them.
