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
The files of ``rtl/pkg`` and ``rtl/if`` hold no unit logic, and the script
does not read ``rtl/uopq`` or ``rtl/top``, so none of these files has a row.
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
advance or accept, stall, halt, wait, busy or pending, hit, miss or match, a
reset, a write enable, a bypass, a touch, a fence, a kill, done, a request or a
response, or sets a register to a constant. Every other line is datapath. Half of each draw (rounded down) comes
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
``nfe_skid.sv``. Of these, only ``nfe_icache.sv`` has rows since.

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

The third draw added rows 58 to 65 after the bimodal base and the tagged
tables moved into 1R1W register files. It was one call that excluded every file
of the units except ``nfe_tage.sv``, ``nfe_ram_1r1w.sv`` and ``nfe_bpu.sv``:

.. code-block:: text

   DRAW_MATCH='^rtl/(bpu/nfe_tage|common/nfe_ram_1r1w)\.sv:|^rtl/bpu/nfe_bpu\.sv:(assign bank_conflict =|\|\| \(train\.ind_we)' \
     dv/mutants/draw.sh 8 EXCLUDED_FILE...

The pattern keeps every line of the two new files and, in ``nfe_bpu.sv``, the
two lines of the bank-conflict rule, which are the only eligible lines that
the change touched there. Of the 14 eligible lines, 6 were control lines (two
in ``nfe_bpu.sv`` and four in ``nfe_tage.sv``) and 8 were datapath lines (one in
``nfe_tage.sv`` and seven in ``nfe_ram_1r1w.sv``).

===== ===================== ========== ==========================================
rows  file                  class      lines
===== ===================== ========== ==========================================
58,60 ``nfe_bpu.sv``        control    bank conflict of indirect and BTB writes
59,61 ``nfe_tage.sv``       control    valid bits of the tagged tables
65    ``nfe_tage.sv``       data       tagged read reported to training
62-64 ``nfe_ram_1r1w.sv``   data       bank select of the macro branch
===== ===================== ========== ==========================================

Every eligible line of ``nfe_ram_1r1w.sv`` lies in the macro branch, which is
elaborated only with ``NFE_ASAP7_MACROS`` defined. ``bpu-tb`` and the harness
build the flop branch, so ``draw.sh`` names ``tb-prim`` as the test of the file.
Its ASAP7 benches (``ram_asap7_d128_w56`` with one macro bank and
``ram_asap7_d1024_w2_macro`` with eight) are the only benches that build the
macro branch.

When the training metadata of the FTQ moved into a register file, a draw over
the new and changed lines of ``nfe_ftq.sv`` added no row. It excluded every
other file of the units and kept only those lines:

.. code-block:: text

   DRAW_MATCH='^rtl/ftq/nfe_ftq\.sv:.*(meta|snap|row\.|META_|TAGE_TABLES)' \
     dv/mutants/draw.sh 8 EXCLUDED_FILE...

None of them is eligible. They are declarations, field copies without an
operator, the packing functions and the connections of the register file.

The fourth draw added rows 66 to 77 after the per-parcel line metadata of the
micro-op cache moved into register files. It was one call that excluded every
file of the units outside ``rtl/uoc`` and ``nfe_uoc_stream.sv``, with a
pattern that keeps the new and changed statements of ``nfe_uoc_tags.sv``,
``nfe_uoc_cover.sv`` and ``nfe_uoc_build.sv``:

.. code-block:: text

   DRAW_MATCH='^rtl/uoc/nfe_uoc_tags\.sv:assign (read_row|write) =|^rtl/uoc/nfe_uoc_cover\.sv:(if \(match_i\[window\]\[way\] && \(\(|tag_error_o\[window\] = 1.b1|cont\[window\] = cont|fint\[window\] = fint|if \(meta_i|bend\[window\]\[p\]  =|bkind\[window\]\[p\] = br)|^rtl/uoc/nfe_uoc_build\.sv:line_meta' \
     dv/mutants/draw.sh 40 EXCLUDED_FILE...

Its 12 eligible lines were 3 control and 9 datapath lines, so the draw took
all of them. Rows 69, 76 and 77 did not build and were removed (see Removed
rows).

The fifth draw added rows 78 to 107 after an append learned to fill the
chain's last line. It excluded every file of the units except
``nfe_uoc_build.sv`` and ``nfe_uoc.sv``, and its pattern keeps the lines of
the fill and of the write enables it changed:

.. code-block:: text

   DRAW_MATCH='^rtl/uoc/nfe_uoc_build\.sv:.*(fill_(want|read|rd|tried|way)|fill\b|kept|last_count|last_tag|last_way|write_new|\broom\b|line_tag\.first = at)|^rtl/uoc/nfe_uoc\.sv:.*fill_r' \
     dv/mutants/draw.sh 60 EXCLUDED_FILE...

Its 30 eligible lines were 16 control and 14 datapath lines. The first call of
this draw numbered its rows from 76, after the removed rows 76 and 77, and
used a pattern that also kept unchanged lines of the build buffer
(``fill_sel_q`` and ``fill_q``). Those rows were taken out before they were
run, and the draw was made again with the pattern above and its rows numbered
from 78.

The sixth draw added rows 108 to 123 after a 32-bit instruction completed from
the next block moved into that block's first decode group. It was one call
that excluded every file of the units except ``nfe_align.sv`` and
``nfe_decode.sv``, with a pattern that lists the text of every statement that
the change added or rewrote in those two files, each escaped in full. Lines
that only moved or changed their spacing were left out. Of the 52 eligible
lines, 24 were control and 28 datapath lines, and the draw took 8 of each. The
script numbered the rows from 76, after the last row of the table on its
branch, and they were renumbered from 108 before any run, after the rows of
the fifth draw. The lines of rows 1, 2, 15, 19, 26, 27 and 29 were
followed through the same change.

Fourteen of the 16 rows were killed at once (``MUTANT_JOBS=1``,
``MUTANT_THREADS=2``, beside the unit and top-level tests at a load average
near 30). Row 113 keeps the carry register of ``nfe_decode`` through a flush.
It survived ``tb-decode`` as drawn, whose redirects almost never met a
straddler, and was killed once the bench gained a test that redirects within
two cycles of a beat with a straddler. Row 115 sets ``stage_tail_q`` to 1 at
reset and survived. The flag is loaded with the first group after reset and
reaches the outputs only through valid lanes, so the fault looks equivalent.
A miter of two copies of ``nfe_decode`` passed its base case, but its
induction did not finish in 12 minutes, so that miter was not kept and the row
was recorded as ``survived``. It was proved equivalent later with a miter of
two tasks (see Row 115 under Equivalence proofs).

The seventh draw added rows 124 to 132 after ``nfe_decode`` took its ready
from an input skid register and the outputs of ``nfe_bpu``, ``nfe_ftq`` and
``nfe_ctrl`` stopped passing the redirect, the debug halt and the training
valid of their inputs. It was one call, ``dv/mutants/draw.sh 16``, with a
pattern that lists every statement that the change added or rewrote in
``nfe_decode.sv``, ``nfe_bpu.sv``, ``nfe_ftq.sv`` and ``nfe_ctrl.sv``, each
with its file name and escaped in full. Of the 32 eligible lines, 31 were
control and one a datapath line, so the draw took 8 control rows and the one
datapath row. Rows 109 and 112 left the table with their lines (see Removed
rows), and the other rows of the four files were followed to their new lines.
All nine rows were killed at once (``MUTANT_JOBS=1``, ``MUTANT_THREADS=1``,
beside two syntheses), seven of them by ``tb-decode``, row 129 by
``ftq-smoke`` and row 132 by ``bpu-tb``.

The eighth draw added rows 133 to 142 after the micro-op queue moved to
credit admission. The new files of the queue (``rtl/uopq`` and ``rtl/if``) are
not read by the script, so the draw covers the statements of
``nfe_uoc_stream.sv`` that the change added or rewrote:

.. code-block:: text

   DRAW_MATCH='^rtl/uoc/nfe_uoc_stream\.sv:(assign (credit|full_credit|held_left|held_write|load_write|stream\.held|stream\.valid|done_o) =|\(full_credit \|\|)' \
     dv/mutants/draw.sh 20

Its 10 eligible lines were 9 control lines and 1 datapath line, so the draw
took all of them. Six rows are killed by ``tb-uoc`` at 16 sets with seed 1.
``tb-uoc`` offers the stream stage a free count of zero or eight only, so the
rows that change the size compare or the open flag need the harness. Rows 136
(a held block of more than eight micro-ops never written) and 138 (a write in
reset, caught by the queue checker) are killed by the default harness run, and
row 140 (a block passing straight through waits a cycle when the free count is
short of eight) by the hit latency of a random run. Row 142 makes the second
group of a block wait for a free count of eight. It only delays that group,
breaks no check and is recorded as ``survived``.

Table
-----

``dv/mutants/mutants.tsv`` is tab-separated, with one row per mutant.

======== ==============================================================
column   content
======== ==============================================================
id       number of the mutant, also its folder under ``build/mutants``
file     RTL file
line     line that holds the old text now, followed through every edit
         of the file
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
``tb-icache``, ``tb-decode``              the make targets of the same name
``tb-uoc``, ``tb-succ``                   the make targets of the same name
``tb-uoc-replace``                        the replacement order cases of ``dv/tb/uoc``
                                          at 64 sets
``tb-prim``                               the make target of the same name, the
                                          FIFO, arbiter and ``nfe_ram_1r1w``
                                          benches
``case NAME``                             directed testbench ``dv/tb/directed/NAME.sv``
``harness ARGS``                          top-level harness run ``obj/nfe_harness ARGS``
========================================= ==========================================

Make variables can follow a ``tb-`` test to select a part of its bench, for
example ``tb-icache TB_ICACHE_SEEDS=1`` or ``tb-uoc TB_UOC_SETS=16
TB_UOC_SEEDS= TB_UOC_CASES=uoc_incl_cross_line_evict``, where an empty value
runs none. They are passed to the build as well as to the run, so that only
the named size of the micro-op cache is built. A value cannot hold a space, so
such a test names one size.

A row recorded as ``equivalent`` also has a miter ``dv/mutants/equiv/ID.sby``
(see Equivalence proofs), which settles it in place of the test.

Removed rows
------------

A row leaves the table only when its line is gone or its mutant does not
build. A removed row whose mutant had survived comes back as a new row with
the same fault, on the line that now does the job of the old one.

=== ========== =====================================================================
id  status     reason
=== ========== =====================================================================
7   killed     line gone after the micro-op cache decision handshake in
               ``nfe_align``
16  killed     line gone after the micro-op cache decision handshake in
               ``nfe_align``
38  drawn      does not build, because ``drop_or_term`` removed ``| bc_tag_i[way]``
               and left its member select ``.starts`` behind
39  survived   line gone when the micro-op cache modules took the way count as a
               parameter, which turned ``UOC_WAYS`` into ``WAYS``. Its fault came
               back as row 57
41  killed     line gone after the micro-op data read in the lookup cycle, which
               derives the second window's bank from the first in
               ``nfe_uoc_decide``
52  killed     line gone when the tag stage of ``nfe_icache`` came to be resolved
               for both line-crossing answers, which turned ``f2_data_bad`` into
               ``f2_result_data_bad[crossing]``
69  drawn      does not build, because ``drop_or_term`` removed
               ``| meta_i[window][way]`` and left its member select ``.bkind[p]``
               behind
76  drawn      as row 69, with ``.fint``
77  drawn      as row 69, with ``.cont``
33  equivalent line gone when the build buffer of the micro-op cache took the decoder
               groups into registers, which replaced ``fill_q`` by a count per window
34  killed     line gone when the coverage test came to judge every possible end and
               let the final end select, which made the second window's ``take``
               term independent of the end in ``nfe_uoc_cover``
36  killed     line gone when the stream stage lost its copy of the block and took its
               hits from a queue of registered decisions in ``nfe_uoc_stream``
42  killed     line gone when the tag compare moved into the I-cache launch cycle,
               which computes the second window's reach in the coverage stage from
               the registered start and the final end
83  killed     line gone when the fill of the micro-op cache build gained a cycle
               in which it registers the stored micro-ops
109 killed     line gone when the ready of ``nfe_decode`` to ``nfe_align`` became the
               valid bit of an input skid register, whose load condition
               (``assign load = ...``) took over the rest of the line
112 killed     line gone when the write valid of ``nfe_decode`` stopped waiting on
               the flushing redirect, which the skid buffer and the micro-op queue
               apply themselves
133 killed     line gone when the stream stage took its hits from a queue of
               registered decisions and its credit compare was written for that
               queue; rows 135 to 141 (killed) and 142 (survived) went with it
=== ========== =====================================================================

Row 39 was rewritten before it was removed: when its line changed, its old and
new text were edited to read ``WAYS``, and it stayed in the table as a
survivor for one release. Row 57 now holds that text and its original fault
(``==`` to ``!=`` in the wrap of the round-robin pointer). No other row has had
its old text, new text or operator changed since its draw.

Rows 7, 16, 34, 36, 41 and 42 were killed before their lines went, and row 38
was never run. Their logic is still in the design (``starts[0] = !tail_first;``
and the ``load_group`` assignment of ``nfe_align.sv``, the chain-start OR of
``nfe_uoc_build.sv``, the second window's ``take`` in ``nfe_uoc_cover.sv``, the
select of the current hit ``cur`` in ``nfe_uoc_stream.sv``, and the bank of
each window and ``reach_second`` in ``nfe_uoc_decide.sv``), and no row covers
those lines now. The operator ``drop_or_term`` can produce the same build error
again on a later draw. Rows 109, 112, 133 and 135 to 141 were killed before
their lines went, and row 142 survived until its line went. Row 52 was killed
too, and row 150 covers the data-parity drop of the next line that its line
selected.

The line numbers of the other rows have been followed through every change of
their files. Rows 1 and 2 hold text that now occurs on three lines of
``nfe_align.sv`` each, and their lines were followed through the diff of the
file rather than by a search.

Running
-------

``make mutants`` runs every row, and ``make mutants MUTANT_IDS="3 8"`` runs a
subset. ``MUTANT_TEST`` replaces the tests of the table for every row of a
run, which is how a survivor is tried against a stronger test. Both call
``dv/mutants/run.sh``. The script first copies the files that git tracks
(outside a checkout, every file but ``build``, ``obj`` and ``.venv``) to
``build/mutants/source``, so that edits made during the run reach no mutant.
It copies a list of files rather than walking the tree, because the CI steps
beside it add files to the tree while it copies. Each mutant then gets its own
copy of that snapshot. The script checks that the line still contains the old
text exactly, replaces it with the new text, builds each test and runs it. A
row recorded as ``equivalent`` runs its miter instead, through
``dv/mutants/equiv/prove.sh`` on an unchanged copy. ``run.sh clean`` runs every
test of the table on an unchanged copy, and all of them must pass there.

================= =========================================================
result            condition
================= =========================================================
killed            a test exits non-zero or prints a line starting with
                  ``FAIL``, ``%Error`` or ``%Fatal``, which includes a failed
                  assertion and the harness cycle watchdog
survived          every test passes
proved equivalent the miter of a row recorded as ``equivalent`` passes
proof failed      that miter fails, does not finish, or runs past
                  ``MUTANT_TIMEOUT``
build error       the copy does not build, which is no kill
line gone         the line no longer holds the old text, which is no kill
timeout           a test runs past ``MUTANT_TIMEOUT`` seconds of wall clock,
                  which is no kill. A unit bench is built before its run is
                  timed, so the limit covers the run alone
================= =========================================================

Once a row is decided, the builds of its copy are removed and its logs stay,
so the disk holds at most ``MUTANT_JOBS`` builds at a time.

The script prints one line per mutant, with its result, its wall-clock
seconds and its processor seconds (user and system time of every process of
the row, from bash ``times``), and then
``N killed, N proved equivalent, N survived, N not run``. ``.ci/run`` copies
these lines into its output. The script fails when a row was not run,
when a proof failed, or when a survivor is neither waived nor recorded as
``survived``. A row recorded as ``survived`` is an open finding listed among
the known issues of the README, and the script names it as a known survivor.
Row 142 has that status at present. A row recorded as killed that
survives fails the target.

================== =================== ==========================================
variable           default             meaning
================== =================== ==========================================
``MUTANT_JOBS``    4                   mutants run at the same time
``MUTANT_THREADS`` 2                   build threads per mutant
``MUTANT_TIMEOUT`` 1200                wall-clock limit of one test run or
                                       proof, seconds
``MUTANT_ROOT``    ``build/mutants``   folder of the copies
``SPIKE``          ``.venv/bin/spike`` Spike binary for the harness
================== =================== ==========================================

A survivor first gets another existing test. If none kills it, it gets a new
directed test, or it is proved equivalent by a miter. At most two rows can be
waived, each with its reason in the note column.

Builds
~~~~~~

Most of the time of a row goes to building its test, while a one-line fault
changes only a few of the C++ files that Verilator generates. The script
therefore compiles through ccache when it is installed, with the cache in
``build/mutants/ccache`` and paths taken relative to the copy. Before any row
starts, each build that two or more of the selected rows need is made once in
an unmutated copy (``build/mutants/seed_<build>``, a line starting with
``seed`` in the output), and those rows wait for it. A seeded build is
verilated with one C++ file per compile (``--output-groups 0``), so that a row
compiles only the files its fault changes. A fault that changes the class
header of the model, which every file includes, still compiles all of it, as
row 48 does in the harness. A build that no other row shares keeps the usual
grouping, because file by file a full compile costs about half as much again
(the I-cache bench took 157 processor seconds against 108 in one unit).
Without ccache the script says so and compiles every build in full, with the
same results.

Each file is hashed by its contents, so a hit does not depend on the copy
that filled the cache. ccache needs the sloppiness
``pch_defines,time_macros`` for the precompiled header of the model and
``include_file_mtime,include_file_ctime`` for the headers that Verilator
writes just before the compile.

The harness of a mutant is compiled at ``-O0`` (``HARNESS_OPT``) in place of
``-O1``, since the mutant's run lasts seconds. It keeps ``--assert``, the X
settings and every checker of the default build. The unit benches keep their
own optimization levels.

Proofs start first, because the build miters take longest, then the seed
builds and then the rows, each ordered by the kind of test so that the largest
builds start first.

Results
-------

The table holds 125 rows, 64 of control and 61 of datapath lines.

======= ======= ====== ======== ========== ======== ========
unit    control data   killed   equivalent waived   survived
======= ======= ====== ======== ========== ======== ========
bpu     11      9      17       2          1        0
common  0       3      3        0          0        0
ctrl    4       2      5        0          1        0
decode  17      17     33       1          0        0
fetch   8       7      11       0          0        4
ftq     2       0      2        0          0        0
uoc     22      23     43       2          0        0
total   64      61     114      5          2        4
======= ======= ====== ======== ========== ======== ========

Rows 143 to 150 were drawn on the lines that the timing work on the ITLB and
the I-cache tag stage changed. Rows 143, 145, 148 and 150 survived their tests
and the stronger ones named in their notes. Row 148 removes a term that no
reachable block needs, and the other three change outcomes that no run of the
suites reaches.

The first full run of the table took 44 minutes 28 seconds with
``MUTANT_JOBS=3`` and ``MUTANT_THREADS=2`` on a shared machine. Rows 33, 48
and 49 survived it, row 39 survived a rerun after the victim choice of the
micro-op cache changed, and row 38 did not build. ``decode-smoke`` failed on
the clean copy at first, because its bench did not yet drive the trap value of
the fetch block. The bench was fixed, and rows 1, 2, 11, 15, 19, 26, 27 and
29 ran with it.

These rows survived the test first named for them and are killed by the test
below.

=== ================================================ ========================================
id  fault                                            test that kills it
=== ================================================ ========================================
8   the ITLB miss event is high whenever no walk is  ``tb_itlb_miss_event.sv``, which checks
    stale, also with no walk outstanding             the event against the walks it starts
10  training inserts into an entry with one valid    the harness, whose model checks every
    slot as if both were valid, and drops one        BTB write
13  a micro-BTB hit returns an empty entry           ``tb_ubtb_victim.sv``, which reads back
                                                     each entry it wrote
20  a full micro-BTB always replaces entry 0         ``tb_ubtb_victim.sv``, which checks that
                                                     the entry used last survives a
                                                     replacement
48  the folded-history mask of ``nfe_tage_hist`` is  the harness, where the history checker
    one bit wider, which ``bpu-tb`` passes           sees folds that no longer match the
                                                     history buffer
57  the round-robin pointer of the micro-op cache    ``tb-uoc-replace``, whose first new
    build stays at way 0, which ``tb-uoc`` and the   window already misses
    harness on ``sw/uoc_half.elf`` pass
=== ================================================ ========================================

Row 43 is killed by ``bpu-tb``. The harness on ``sw/indirect.elf`` (seed 1,
``--resolve 8:40 --ready 70``) kills it as well, at the first prediction that
the model's indirect table makes and the RTL does not.

Register files
~~~~~~~~~~~~~~

Rows 58 to 65 ran together in 9 minutes 32 seconds with ``MUTANT_JOBS=3`` and
``MUTANT_THREADS=1``, on the bench with the additions given below.

=== ================================================ ========================================
id  fault                                            result
=== ================================================ ========================================
58  an indirect index in the lookup bank stalls s0   killed by ``bpu-tb`` in 142 seconds, at
    without its write enable                         the case of a set and index without write
59  a tagged write leaves the valid bit of its       killed by ``bpu-tb`` in 142 seconds,
    entry clear                                      table 2 does not provide
60  a BTB set in the lookup bank stalls s0 without   killed by ``bpu-tb`` in 143 seconds, at
    its write enable                                 the case of a set and index without write
61  reset sets ``read_valid_q`` of every tagged      proved equivalent in 74 seconds
    table                                            (see Row 61)
62  the bank read mux of a macro-backed register     killed by ``tb-prim`` in 363 seconds
    file ORs in all ones
63  a register file of one macro bank never reads    killed by ``tb-prim`` in 363 seconds
64  a write goes to every macro bank but the         killed by ``tb-prim`` in 323 seconds
    addressed one
65  a valid tagged read is reported to training as   killed by ``bpu-tb`` in 65 seconds, at
    invalid                                          the metadata of the provider
=== ================================================ ========================================

``tb-prim`` fails 3 of its 48 runs on each of rows 62 to 64. These are the
three seeds of the one ASAP7 bench that elaborates the mutated line. Most of
the time of these rows was the build of the 16 benches, so the table names
that bench alone (``TB_PRIM_BENCHES``): the stacked 1,024 x 2 array for rows
62 and 64 and the single-macro 128 x 56 array for row 63. Run that way, each
row was killed in 7 or 8 seconds after a shared build of 61 seconds.

Rows 58 and 60 did not end at first. Their faults stall s0 whenever the set or
index on the training port lies in the lookup bank, also with no write.
``bpu-tb`` drives set and index 0 while training is idle, which is the bank of
the boot address, so it printed FAIL at the first sequential chain and then
waited in a loop for a start that s0 never reached. The bench had no cycle
limit, and its trace grows by one sample per cycle, so both runs were stopped
by hand after 840 seconds at 6.7 GB each. That is no kill, and the rows were
run again after two additions to the bench:

* a watchdog that prints ``FAIL watchdog`` and calls ``$fatal`` at cycle
  10,000, whereas a clean run ends within 300 cycles
* a directed case that holds the BTB set of 0xe040 (bank 2) and indirect index
  3 (bank 3) on the training port with both write enables low, redirects to
  0xe000 and expects the blocks 0xe000 to 0xe080 in consecutive cycles. The
  specification's bank rule stalls a lookup only for a BTB or indirect-table
  write to its bank.

The case fails at block 0xe060 under row 58 and at 0xe040 under row 60, and
the watchdog then ends both runs. The clean bench passes both additions.

Line metadata and line fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 66 to 107 ran with ``MUTANT_JOBS`` of 2 and 3 and ``MUTANT_THREADS=1``,
first with ``tb-uoc TB_UOC_SETS=16 TB_UOC_SEEDS=1`` for every row. That test
killed 30 of them. Row 72, which hides tag and metadata parity errors,
survived it, because the bench makes few flips, and is killed by the harness
with ``--uoc-parity-flips 50`` on ``sw/bb8.elf`` (seed 2). Row 83, which
leaves one fill per redirect, is killed by the second half of
``uoc_append_fills_last_line``, which expects two fills after one redirect.

Seven rows survived, and ``tb-uoc-replace`` at 16 sets does not kill them
either. They were followed up as below.

=== ======================================================== =====================================
id  fault                                                    result
=== ======================================================== =====================================
87  reset and flush set ``fill_tried_q``                     proved equivalent in 668 seconds
                                                             (see Rows 87 and 107)
94  a line written without a fill copies ``way_b`` from the  killed by ``tb-uoc`` at 16 sets, seed
    last line of the chain, or from way 0 without a chain    1, in 135 seconds, through the
                                                             checker assertion that a line
                                                             without ``has_b`` stores ``way_b``
                                                             as zero
98  a filled line names the next I-cache line in way         killed by the bench case
    ``way_b``                                                ``uoc_append_fill_keeps_own_lines``
                                                             in 64 seconds
106 a fill takes one of the new lines that the chain allows, killed by the bench case
    and a new line takes none                                ``uoc_append_fill_then_new_lines``
                                                             in 444 seconds
107 ``>=`` in place of ``>`` in the minimum of the           proved equivalent in 1,127 seconds
    micro-ops left and the free slots                        (see Rows 87 and 107)
=== ======================================================== =====================================

``uoc_append_fill_keeps_own_lines`` builds window 1f00 with a fill and then
reports the line after it, whose way is 0 in the bench's I-cache, and expects
the window to hit. ``uoc_append_fill_then_new_lines`` builds a chain of two
lines whose second line has free slots, and then appends a block that fills it
and needs a third line. It expects one fill, three lines and a hit of the
appended block.

Rows 84 and 93 change only which lines stay resident. Row 84 clears the other
lines of the victim's window in every cycle without a line write, and row 93
ages a line in every cycle of the write phase. They named the harness on
``sw/uoc_half.elf`` with ``--expect-hit-rate 95``, the top-level run whose
figure lies nearest its target. In the clean-clone CI runs of that release
the test killed row 84 (the hit rate fell below 95%) and not row 93. Row 93
now names the replacement case ``uoc_replace_age_on_decline_only`` (see
Replacement order), which kills it in 74 seconds with the build.

When the build buffer took its decoder groups and block records into registers
and its fill gained a cycle, rows 33 and 83 lost their lines (see Removed
rows). The other 31 rows of ``nfe_uoc_build.sv`` that name a test were run
again with ``MUTANT_JOBS=1`` and ``MUTANT_THREADS=1``, and every one was
killed by its test.

Replacement order
~~~~~~~~~~~~~~~~~

Three directed cases of the micro-op cache testbench check the replacement
order at the ports of ``nfe_uoc``. ``make tb-uoc-replace`` builds the
testbench at 64 sets and runs only these cases, and ``make test`` runs the
target at 64 and 16 sets. ``make tb-uoc`` runs the round-robin case at both
sizes with the other directed cases. The windows lie 4 KiB apart, so they
share one set at every size, and each block fills exactly one line.

=========================== ====================================================
case                        sequence and expected result
=========================== ====================================================
``uoc_replace_round_robin`` Six windows fill the set, then six new windows are
                            built one at a time and never streamed. Every new
                            window must hit and every first window must miss.
``uoc_replace_aging``       After the same fill the six new lines are streamed.
                            For k from 1 to 6, one further window is declined
                            k times, each aged line but the last is streamed
                            again, and one more window is built. That window
                            must hit, the k-th new window alone must miss, and
                            the declined window must never hit.
``uoc_replace_age_on_decline_only``
                            Six windows fill the set and are streamed. A data
                            parity error in the line of the fourth frees its
                            way, and that window is built into it again and
                            streamed. A seventh window must then miss twice,
                            because every way is used, and the first six must
                            hit, because a write that is not declined ages no
                            line.
=========================== ====================================================

Each step of the aging case starts from FENCE.I, and no case depends on
where the pointer stands before the fill. The aging case found that the victim
search wrapped its way index at 8 rather than at the way count, so that with
the pointer at 3 to 5 a line write waited for the next redirect although a way
was free. The search was fixed, and both cases pass at 64 and 16 sets.
Row 57 runs the round-robin case alone at 16 sets, where block 13 misses at
cycle 531.

Waived rows
~~~~~~~~~~~

Both waived faults change the design only for BTB contents that training
never writes. Each also has a miter that proves it equivalent by k-induction
under that property of the BTB contents, assumed at the input where the
mutated logic reads them. A bound checker asserts the same property in every
simulation, but no proof covers it, because that would take an invariant over
every way and set of the BTB macros and the metadata that the FTQ holds. The
rows therefore stay waived. ``make mutants-equiv MUTANT_IDS="4 28"`` runs the
two miters.

=== =========================================================================
id  reason for the waiver
=== =========================================================================
4   ``insert_slot`` compares the end offsets of two valid slots. The two valid
    slots of a BTB entry never share an end offset, because a branch is
    inserted only when it matched neither slot, so ``>=`` and ``>`` keep the
    same slot.
28  The compare with the block limit changes only for a slot that ends exactly
    at the limit. Training writes a slot only with an end offset below the
    limit of its start, and starts that share a BTB entry share their limit,
    because set and tag hold start bits 30 to 1.
=== =========================================================================

The mutant step still runs both rows, each with the cheapest bench that
contains its line, and both must survive there as they survive every test.
Row 4 runs ``ftq-smoke``, which holds ``nfe_ctrl`` and so
``nfe_ctrl_train``. Row 28 runs ``bpu-tb`` in place of the two harness runs it
named before, since the bench builds ``nfe_bpu`` whole and its runs reach
the s1 stage that holds the line.

======== ==================== ============================================ ==================================
id       miter                assumption                                   checker assertion
======== ==================== ============================================ ==================================
4        ``4.sby``, ports of  when training takes an entry that hit in the ``nfe_ctrl_chk``
         ``nfe_ctrl_train``   BTB, the two valid slots of its metadata     ``a_hit_slot_ends_differ``, at the
                              entry end at different offsets               training port of ``nfe_ctrl``
28       ``28.sby``, ports of while s1 holds a block and the BTB hits, a   ``nfe_bpu_chk``
         ``nfe_bpu``          valid slot of the entry ends below           ``a_hit_slots_in_limit``
                              ``block_limit`` of the s1 start
======== ==================== ============================================ ==================================

Each assumption is made from the second cycle on, since the first is the reset
cycle that starts from an arbitrary state, and the checker asserts it in every
cycle after the first reset cycle, in reset as well. ``nfe_bpu_chk`` also
asserts the property of row 4 on the entry that hits in s1, which is where the
FTQ metadata comes from. With the assertions in place ``bpu-tb``,
``ftq-smoke`` and nine harness runs passed (``--random 5000 --seed 7
--interrupts 20 --debug-halts 5``, ``--random 5000 --seed 8 --reset-at
1500,4000``, ``--random 20000`` with seeds 5 and 6, calltree, indirect,
``branch_straddle_page``, ``one_parcel_block_page_end`` and
``exception_interrupt_block_start``). Each assertion fails in a copy of its
bench that writes a violating entry. The runs do not count how often the
antecedents were met.

Both miters compare the enables of every output in every cycle and the
address and data fields only while their enable is set, since the receiving
unit reads them only then. The miter of row 28 replaces ``nfe_btb``,
``nfe_tage``, ``nfe_ras_ind``, ``nfe_ubtb``, ``nfe_succ`` and ``nfe_tage_hist``
by the empty modules of ``nfe_bpu_equiv_stubs.sv``, whose outputs are free and
equal in the two copies, and asserts that their inputs are equal, so the
result holds for any behaviour of those units that meets the assumption.
Undefined bits of the netlist are set to 0 in both copies.

=== ==========================================================================
id  result
=== ==========================================================================
4   PASS by k-induction at depth 3 with ``smtbmc yices``, 25 to 90 seconds.
    Without the assumption, a run at depth 5 fails its base case at step 4,
    and so does a different fault on the same line (``>=`` to ``<=``).
28  PASS by k-induction at depth 2 with ``smtbmc yices``, 22 to 66 seconds.
    Without the assumption, a run at depth 6 fails its base case in the first
    cycle with a block in s1, whose start lies 16 bytes before a page end and
    whose entry has a slot ending at the limit of 8 parcels. A fault in the
    compare of a slot end with ``ft`` (``<`` to ``<=``) fails at depth 4.
=== ==========================================================================

Equivalence proofs
------------------

A row recorded as ``equivalent`` is settled by a miter under
``dv/mutants/equiv``. ``dv/mutants/equiv/prove.sh ID...`` (or ``make
mutants-equiv MUTANT_IDS=ID``) applies the row of the table to a copy of its
file under ``build/equiv``, renames the module to ``<module>_mutant`` and runs
SymbiYosys on ``equiv/<ID>.sby``. The formal top instantiates the original and
the mutated module on the same inputs and asserts that their outputs are
equal. Both copies start from one arbitrary state, and the first cycle is held
in reset. Only an unbounded result (k-induction or PDR) counts as a proof.
Each miter was also shown to fail on a fault that is not equivalent.

Build miter
~~~~~~~~~~~

The miter of ``nfe_uoc_build`` (``nfe_uoc_build_equiv_top.sv``) was written
for row 33, which reset ``fill_q`` to all ones and was proved equivalent
before its line went (see Removed rows). It holds the paired state as
immediate assertions in the cycle itself, one per register and one per field
of ``rec_q``, ``group_lane_q``, ``arrived_q``, ``held_q``, ``kept_q``,
``wrec_q`` and ``prec_q``: every register of the two copies is equal. The
invariant is then 1-inductive, and each check is an equality of two state
variables. The
outputs are compared field by field at each clock edge. The interface signals
are driven from ports of the formal top, because interface signals that are
left undriven become separate free inputs of each copy.

Each of its ``.sby`` files sets undriven bits to 0 in both copies (``setundef -undriven
-zero``) rather than to a free value in each. These bits are of two kinds, as
read from the netlist and the RTL and not checked by a tool: the values that
the frontend gives loop and function temporaries on paths that do not assign
them, which no later multiplexer selects, and the entries past WAYS of
``ready_ways``, ``usable``, ``bc_tag_i`` and ``bc_valid_i``, which the
round-robin search reads only from the arbitrary first state. With a free
value in each copy the goals on the line write outputs and the block totals
did not return within 60 seconds each.

Row 33 passed by k-induction at depth 1 with ``smtbmc bitwuzla``, in 224
seconds at a load average of 3 to 8, most of it the induction step. With
``smtbmc yices`` and ``boolector`` the induction step had not returned after
5 and 4 minutes, and ``abc pdr``, ``eqy`` and ``equiv_induct`` gave no
result within 15 to 18 minutes. The miter fails its base case at step 1 with
``open_q <= 1'b1;`` in place of the row's fault, and with ``assign age_set_o
= ~set;``.

Rows 87 and 107
~~~~~~~~~~~~~~~

Both rows use the build miter. Row 107 changes no register, so the paired
state holds as it is. For row 87, ``87.sby`` defines ``ROW_87``, which
pairs ``fill_tried_q`` only while ``busy_q`` is set, in the first-cycle
assumption and in the assertion. ``fill_tried_q`` is read only through
``fill_want``, which needs ``busy_q``, and it is cleared in every cycle without
``busy_q``, so this pairing is 1-inductive. Both pass by k-induction at depth 1
with ``smtbmc bitwuzla``. At 64 sets row 107 took 1,127 seconds and row 87 668
seconds at a load average near 30, too close to the table's limit of 1,200
seconds a row in CI, so both miters run at 16 sets, the smallest size that the
sweeps build. Neither mutated line reads the set index. At 16 sets they took
543 and 552 seconds (356 and 276 seconds of processor time) at a load average
near 12. A first run of row 87 without the pairing in the
first-cycle assumption failed its base case in step 0, as expected. After the
build buffer took its inputs into registers, the miter pairs the new
registers as well, and rows 87 and 107 passed in 82 and 257 seconds at 16 sets.

Row 115
~~~~~~~

The mutant resets ``stage_tail_q`` of ``nfe_decode`` to 1. The flag is read
only through the lanes of a valid first stage and through ``tail_valid``,
which needs ``stage_valid_q``. The first stage loads in the first cycle after
reset, because it, the carry register and the stop flag are then clear and no
redirect is applied, so the reset value is never seen.

The miter (``nfe_decode_equiv_top.sv``) gives each copy interfaces of its own
on shared inputs, since each drives a ready and a write. It compares
``inst.ready`` and ``uop.valid`` in every cycle and the rest of the write
while it is valid, because no consumer reads it otherwise. The registers are
paired as in the miter of row 33, one immediate assertion per register and per
field of ``carry_q``. A single proof in which ``stage_tail_q`` was paired only
while the first stage was valid passed its base case, and its induction had
not returned after 13 minutes with ``smtbmc bitwuzla``. ``115.sby`` therefore
has two tasks, and neither pairs a register under a condition that the solver
must split.

========= =========================================================================
task      check
========= =========================================================================
reset     from any state with every register of the two copies equal, reset in
          the first cycle and no redirect in the next, BMC over three cycles. The
          flags differ only in the cycle after reset, and every register is equal
          again in the third cycle
steady    from any state with every register equal and without reset, k-induction
          at depth 1
========= =========================================================================

A reset later in a run meets two copies whose registers are all equal, which
is where ``reset`` starts, and a reset held for several cycles leaves the same
state after each of them, because the flags reach no register while the first
stage is empty. That no redirect is applied in the first cycle after reset
rests on ``nfe_ctrl``, which clears the redirect valid at reset.
``dv/mutants/equiv/prove.sh`` runs every task of a miter that has tasks and
requires each to pass. Row 115 passed in 180 seconds, 112 of them for
``reset``, beside the unit and top-level tests. After fusion, holding and
packing moved into the first stage, the miter pairs the registers of that
stage and the registered selects of the second, and the row passed in 86
seconds. With ``hold_valid_q <=
1'b1;`` in the reset branch in place of the row's fault, ``reset`` fails in
its third cycle, and with ``stage_tail_q <= 1'b0;`` in place of the load of
the flag, the induction step of ``steady`` fails.

Row 49
~~~~~~

The mutant makes every BTB bank read in a lookup cycle, and the bank of the
lookup set read in a cycle without one as well. It is not equivalent at the
ports of ``nfe_btb``. When a lookup meets a training write into its bank, the
written way reads nothing in either copy, and the mutant's output register
still holds the word of an extra read from an earlier cycle, which the next
cycle shows if ``s1_start_i`` selects the bank. ``nfe_bpu`` never does this,
because such a write is a bank conflict, which drops the lookup and stalls s0.

Its miter (``nfe_btb_equiv_top.sv``) therefore holds two parts, which one
SymbiYosys run proves together:

* ``nfe_btb`` and the mutant on shared free inputs. The outputs are asserted
  equal in every cycle whose ``s1_start_i`` is the start of a lookup of the
  previous cycle that no BTB write shared a bank with, and ``set_valid_o`` and
  the valid flags in every cycle.
* ``nfe_bpu`` with its interfaces driven from free ports. An assertion states
  that every cycle with ``s1_valid_q`` set follows such a lookup of
  ``s1_q.start``. The BPU checker holds the same rule as a concurrent
  assertion (``a_s1_btb_lookup``).

Both parts use ``nfe_ram_1rw_free.sv`` in place of ``nfe_ram_1rw``. It holds
no contents and loads a free word into its output register on each read.
``nfe_ram_1r1w_free.sv`` does the same for the register files of
``nfe_tage``. The miter assumes that two paired macros that read one address
in one cycle load one word, and asserts that the writes of the pair (enable,
address and data) are equal in every cycle, so the pair always holds one
content. The proof runs at the full sizes of ``nfe_pkg``.

Together the two parts show that the BTB outputs of the mutant equal those of
the original in every cycle of ``nfe_bpu`` with ``s1_valid_q`` set. That the
outputs matter in no other cycle was checked by reading ``nfe_bpu`` and not
by a tool. They feed only the s1 prediction, which reaches the state of the
BPU through ``s1_override`` and the return-stack push and pop, all gated by
``s1_live``, and its ports through ``s1_pred`` and ``s1_meta``, which the
specification defines only while ``s1_wr`` is high.

The miter passes by k-induction at depth 2 with ``smtbmc bitwuzla`` in 57
seconds (106 seconds beside another proof). With ``smtbmc yices`` the first
part alone took 9 minutes 44 seconds. The miter fails at step 1 when the
mutant line is changed to ``lookup_i && (lookup_bank != BANK_W'(bank))``, and
it fails on the lookup rule of the BPU (at step 3 of a bounded run) when
``bank_conflict`` is removed from ``s0_stall`` in a copy of ``nfe_bpu.sv``.

Row 61
~~~~~~

The mutant resets ``read_valid_q`` of every tagged table of ``nfe_tage`` to all
ones, so that every table reads as valid until the next lookup. A lookup loads
``read_valid_q`` from ``valid_q``, which reset clears in both copies.
``nfe_bpu`` uses the outputs of ``nfe_tage`` only while ``s1_valid_q`` is set,
and that bit is set only in the cycle after an s0 write, which launches a
lookup.

The miter (``nfe_tage_equiv_top.sv``) holds two parts, like that of row 49:

* ``nfe_tage`` and the mutant on shared free inputs, with
  ``nfe_ram_1r1w_free.sv`` for the register files and paired reads tied as for
  row 49. The outputs are asserted equal in every cycle after a lookup made
  outside reset since the last reset. The valid bits, the captured index and
  tag, the bimodal column and the register-file outputs are asserted equal in
  every cycle, and ``read_valid_q`` after such a lookup, so the invariant is
  1-inductive.
* ``nfe_bpu`` with its interfaces driven from free ports. An assertion states
  that ``s1_valid_q`` is set only after an ``s0_lookup`` outside reset since
  the last reset.

That the outputs matter only while ``s1_valid_q`` is set was checked by
reading ``nfe_bpu``, as for row 49. They feed the s1 prediction and
``s1_meta`` alone. The proof runs at the sizes of ``nfe_pkg``, with six tagged
tables.

The miter passes by k-induction at depth 1 with ``smtbmc bitwuzla`` in 34
seconds. Bounded runs at depth 8 fail in these variants:

================================================== ====================================
variant                                            first failure
================================================== ====================================
row 59's fault in place of the row's               step 2, valid bits
row 65's fault in place of the row's               step 3, outputs
the row's fault, output assertion without the      step 1, outputs
lookup condition
``nfe_bpu`` with ``s1_valid_q`` following          step 3, the BPU assertion
``s0_valid_q`` rather than ``s0_wr``
================================================== ====================================

CI time
-------

The mutant step of ``.ci/run`` runs every row with ``MUTANT_JOBS`` set to the
number of cores and ``MUTANT_THREADS=1``. It needs the Debian package
``ccache``, without which every build compiles in full.

Shortest killing tests
~~~~~~~~~~~~~~~~~~~~~~

Each row below was run against the parts of its former test one at a time,
and its test now names the cheapest part that kills it. Rows 51, 55 and 56
moved to ``fetch-smoke``, which builds the same fetch units with a smaller
bench. Each of these tests passes on the unmutated copy.

====================== ============================================== =========================================
rows                   test                                           first failure
====================== ============================================== =========================================
6, 12, 17              ``bpu-tb`` (was the harness)                   a return-stack snapshot (6, 17), the
                                                                      first block of the sequential case (12)
32, 35, 36, 37, 40     ``tb-uoc TB_UOC_SETS=16 TB_UOC_SEEDS=``        block 2 of the case misses (32, 37, 40)
                       ``TB_UOC_CASES=uoc_incl_cross_line_evict``     or returns wrong micro-ops (35, 36)
31                     ``tb-uoc TB_UOC_SETS=16``                      killed in 69 s; the case alone no longer
                                                                      kills it since the chain masks stopped
                                                                      waiting on the tag parity check
34                     ``tb-uoc TB_UOC_SETS=16 TB_UOC_SEEDS=1         wrong micro-op in the random run of seed
                       TB_UOC_CASES=``                                1 at cycle 193
42                     ``tb-uoc TB_UOC_SETS=16 TB_UOC_SEEDS=4         hit rate 66% in the loop run of seed 4,
                       TB_UOC_CASES=``                                below its floor of 70%
57                     ``tb-uoc-replace TB_UOC_REPLACE_SETS=16        block 13 misses at cycle 531
                       TB_UOC_REPLACE_CASES=uoc_replace_round_robin``
51, 55, 56             ``fetch-smoke`` (was ``tb-icache``)            a fetch timeout at cycle 5305 (51) and
                                                                      2005 (55), an unexpected fault at
                                                                      cycle 7 (56)
52                     ``tb-icache TB_ICACHE_SEEDS=1``                no progress in the ``parity_0`` scenario
                                                                      at cycle 3540
10                     the harness on ``ras_overflow_recursion.elf``  the prediction model at cycle 174, a BTB
                       ``--seed 10 --resolve 8:40 --ready 70``        write of entry 41 without slot 1
48                     the harness on ``pmp_reset_entry.elf``         ``a_folds_match_buffer`` of the history
                       ``--seed 15``                                  checker at cycle 152, after the repair
                                                                      of the mispredict of cycle 150
18, 21, 23, 24, 30     ``tb-decode TB_DECODE_SEEDS=1``                seed 1 of the bench
44, 46, 50             ``tb-succ TB_SUCC_SEEDS=1``                    seed 1 of the bench
====================== ============================================== =========================================

Rows 10 and 48 ran ``--random 5000 --seed 7 --interrupts 20 --debug-halts 5``
before. Each was then run against the 76 top-level runs of ``make test`` that
took at most 30 seconds, apart from the ``--late-mispredict`` runs, in order of
their time (row 10 against the first 70 of them). Row 10 survived 38 and row 48
survived 11. The test above is the run that killed its row in the least
processor time, 0.47 seconds (row 10) and 0.37 seconds (row 48) with a harness
built at ``-O0``, and it takes 1.7 and 1.3 seconds on the unmutated copy.
``make mutants MUTANT_IDS="10 48"`` with ``MUTANT_JOBS=2`` and
``MUTANT_THREADS=2`` killed both, at a load average near 30. The harness seed
build took 195 processor seconds, and rows 10 and 48 took 89 and 166, most of
it compiling. The costs below were measured with the former test.

At 16 sets row 42 fails only the hit-rate floor. At 64 sets the random run of
seed 2 also delivers a wrong micro-op at cycle 19,190, which costs a build of
its own. Row 52 survives ``fetch-smoke``. The waived rows 4 and 28 run
``ftq-smoke`` and ``bpu-tb`` (see Waived rows).

Measured cost
~~~~~~~~~~~~~

Processor seconds are the user and system time of every process of a row,
printed by ``run.sh``. The earlier script was measured with
``/usr/bin/time`` on one row of each kind, which stands for the other rows of
that kind. Both ran with ``MUTANT_JOBS=4`` and ``MUTANT_THREADS=1`` on the
8-core machine beside a synthesis and other builds, at a load average of 3 to
15, which inflates processor time as well as wall clock.

========================= ============================ ============= ============
rows                      test now                     before, s     now, s
========================= ============================ ============= ============
6, 12, 17                 ``bpu-tb``                   338 (row 10)  14 to 15
10, 48                    harness, ``--random 5000``   338 (row 10)  36, 113
28                        ``bpu-tb``                   above 338     13
31, 32, 35, 36, 37, 40    ``tb-uoc``, one case         263 (row 31)  17 to 38
34, 42                    ``tb-uoc``, one seed         263 (row 31)  32
57                        ``tb-uoc-replace``, one case 95            23
51, 55, 56                ``fetch-smoke``              132 (row 51)  13, 40, 43
52                        ``tb-icache``, one seed      132 (row 51)  103
9                         ``fetch-smoke``              46            14
18, 21, 23, 24, 30        ``tb-decode``, one seed      53 (row 18)   16 to 36
44, 46, 50                ``tb-succ``, one seed        23 (row 44)   5 to 8
33, 49                    miters                       not measured  148, 34
========================= ============================ ============= ============

The seed builds of that run took 153 seconds (harness), 97 (``tb-uoc`` at 16
sets), 53 (``fetch-smoke`` and ``tb-decode``), 42 (``bpu-tb``) and 24
(``tb-succ``). The run of every row above and row 4, with these seeds, took
1,398 processor seconds and 6 minutes 1 second of wall clock at four jobs, at
a load average of 3 to 11. Rows 10 and 48 show the two cases of a harness
row: row 10 changes two generated files and row 48 the class header. Rows 4 and 52 are the only rows
of their tests in that run and build without a seed, as before. Row 4 kept
its test.

Of the other 21 rows, rows 1, 2, 3, 5, 8, 13, 43 and 53 ran with the same
builds at a load average near 14, rows 1 to 5 with seeds. The share of the 21
rows is estimated from them at about 400 processor seconds: 104 for the seed
of ``decode-smoke`` and 28 to 30 for each of its eight rows, 49 for the seed
of ``ftq-smoke`` and 8 for each of its rows, and under 30 for each of the
rest. The whole table therefore needs about 1,800 processor seconds. The
earlier script needed about 6,700, counting each row at the cost measured for
its kind. At eight jobs the longest chain is the harness
seed followed by row 48, about 270 seconds, and the miter of row 33 takes
about 150, so the step is expected to take 4 to 5 minutes of an otherwise idle
8-core machine.

The whole table, rows 58 to 65 included, then ran in the clean-clone
``.ci/run`` given in the README, beside the unit and top-level tests, the
sweeps and coverage: 55 killed, 3 proved equivalent (rows 33, 49 and 61), the
2 waived rows surviving and 0 not run. The step took 7 minutes 25 seconds of
wall clock after the parallel build. Its longest rows were the harness seed
build (214 seconds), the miter of row 33 (204) and row 48 (163).
