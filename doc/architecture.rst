Natchez-FE architecture
=======================

Natchez-FE is a decoupled front end. A two-stage branch prediction unit writes
one fetch block per cycle into the fetch target queue (FTQ). The fetch side
reads the FTQ in order, translates each block in the ITLB, reads it from the
I-cache and passes it through predecode and a 6-wide decoder into the micro-op
queue, which hands up to six micro-ops per cycle to rename. A micro-op cache
(UOC) supplies resident blocks beside the decoder. The back end returns
redirects and commits, and predictors are trained from the FTQ in commit order.
The block runs on one clock of 400 MHz with one synchronous reset.

.. code-block:: text

               redirect, commit                       satp, priv, PMP, enable
                     |                                         |
      +--------------v--------------+                 +--------v--------+    L2 TLB
      | nfe_ctrl  arbitration,      |                 | nfe_itlb        |<==> req/resp
      |           training, events  |                 +--------^--------+
      +---^-----------+-------------+                          | translate
          |           | repair, train                          |
      +---+-----------v-----------+   blocks   +---------+  +--+--------------+  AXI4
      | nfe_bpu  s0 nfe_ubtb      |==========> | nfe_ftq |=>| nfe_icache      |<=====> L2
      |          s1 nfe_btb,      |            +----+----+  +--------+--------+
      |             nfe_tage,     |                 |                | 16 parcels
      |             nfe_ras_ind   |                 |       +--------v--------+
      +---------------------------+                 |       | nfe_align       |--> correction
                                                    |       +--------+--------+
                                               +----v----+  +--------v--------+
                                               | nfe_uoc |  | nfe_decode      |
                                               +----+----+  +--------+--------+
                                                    |                |
                                               +----v----------------v--------+
                                               | nfe_uopq  in order, 6/cycle  |==> rename
                                               +------------------------------+

Units talk through SystemVerilog interfaces declared in ``rtl/if`` beside
``nfe_pkg``. The top, ``nfe_top``, has flat ports only.

Build status
------------

================== ==============================================================
unit               status
================== ==============================================================
nfe_bpu            s0 and s1 pipeline, micro-BTB, successor table, main BTB, global history,
                   repair
nfe_tage           bimodal base, tagged tables, folded history built
nfe_ras_ind        return stack and indirect table built
nfe_ftq            built
nfe_ctrl           built, with commit-time training of BTB, TAGE and indirect table
nfe_itlb           built, with the PMP check
nfe_icache         built, with tag and data parity
nfe_align          built
nfe_decode         built
nfe_uoc            built, with parity; hit rate and delivery measured at the top level
nfe_uopq           built
================== ==============================================================

Fetch blocks
------------

A fetch block starts at any parcel (2-byte) address and covers up to 16
parcels. It ends at the last parcel of its first branch predicted taken, at the
fall-through point recorded in its BTB entry, at 16 parcels, or at the end of
its 4 KiB page, whichever comes first. A block never crosses a page, so one
translation serves it. It may cross a 64-byte I-cache line.

An instruction belongs to the block that holds its first parcel. A 32-bit
instruction that starts on the last parcel of a block takes its second parcel
from the next block, across a line or a page. A block can therefore hold no
instruction start at all. Such a block still passes through every stage in
order, and the micro-op queue is told that it is complete.

A branch that the limit of its block would cut is never stored in a BTB slot.
Training sets the entry's fall-through point at the branch's first parcel
instead, so the branch starts the next block. A branch that straddles a page is
never predicted taken. How such a branch, and any other that continues into the
next block, is resolved is given under Predecode corrections in the interface
specification.

Prediction
----------

Prediction takes two stages.

=========== =================================================================================
stage       work
=========== =================================================================================
s0          micro-BTB lookup of the registered block start, next start and history update
            in the same cycle; FTQ write; BTB, successor-table, bimodal, tagged-table and
            indirect indices and tags hashed from the start and the folded registers, arrays
            read
s1          BTB and TAGE tag compares, provider select, indirect and return-stack targets,
            final prediction; FTQ rewrite; override of s0 when the final next start or
            history update differs
=========== =================================================================================

The micro-BTB has 32 fully associative entries in flops and gives zero-bubble
taken branches. It is written from every s1 override and never affects a final
prediction. The main BTB has 1,024 sets of four ways. Each entry holds a
20-bit tag, the fall-through point and two branch slots. Slot 0 holds a
conditional branch and slot 1 a branch of any kind. The bimodal base has one
table of 4,096 two-bit counters per slot. ``TAGE_TABLES`` tagged tables (6 by
default) of 1,024 entries each are split into two slot halves of 512, so one
read gives both slots of a block. An entry holds a 9-bit tag, a 3-bit counter
and a 2-bit useful counter, and valid bits are kept in flops because the arrays
are not reset. The longest hitting table provides the direction, and the
bimodal counter decides when none hits. The indirect table has 512 entries of a
tag and a target and predicts ind and icall slots. The return stack has 32
entries in a circular buffer and overwrites its oldest entry when it overflows.

The global history of 256 conditional-branch directions lives in a 512-bit
circular buffer with a pointer, with three folded registers per tagged table
and one for the indirect table. s0 advances it by the history update that the
micro-BTB or the successor table predicts for the block (one bit per cond slot
up to the taken one), or by none when both miss, and s1 restarts it from the block's own snapshot when the final update
differs. The extra 256 bits of the buffer keep every bit that a repair can
read, because the blocks in flight write at most 2 (FTQ_DEPTH + 2) bits ahead.
Each block also records the three bits per history length that the next shifts
drop, so a repair of up to three bits needs no read of the buffer and is done
in the redirect cycle. The exact
prediction and training rules are given in the interface specification,
because the reference model reproduces every prediction.

Return-stack state advances only with final predictions. Each FTQ entry keeps
a snapshot of the stack pointer and top entry, the history pointer and every
folded register from before its block, and every redirect restores the
snapshot of the named entry, shifts in the not-taken cond slots before the
named offset and then applies the named instruction if it executed.

The two single-cycle loops are the micro-BTB loop (tag match, target select,
next-start select) and the s1 override (macro clock-to-output, BTB and TAGE
tag compares, provider select, slot and target select, next-start select).
Index and tag hashes are XORs of registered values in s0. The history after
an override is shifted from the registered snapshot of the s1 block, so the
late final update only steers a few XOR levels. The s1 override
has no adder, because the fall-through starts of s1 are computed in s0 from the
registered start. The micro-BTB loop has one, the sequential next start of s0,
which runs beside the tag match. The override also gates the s0 write, so its
path continues through the FTQ bypass to the enables of the I-cache data
macros. Before placement that path has 299.5 ps of slack at the slow corner
(``make synth``, before the micro-op cache and the tagged tables were merged).

Successor prediction
~~~~~~~~~~~~~~~~~~~~

A loop of more than 32 taken blocks misses in the micro-BTB on every block, so
without further help each taken block would wait for the s1 override and cost
one bubble (review case S4). ``nfe_succ`` sits beside the main BTB in
``nfe_bpu`` and holds, for a block A, the s0 prediction of the block B that
followed it. It has 2,048 entries in four ways, so 512 sets, banked by
block-start bits 6 to 5 like the BTB.

=============== ====== =================================================================
field           bits   contents
=============== ====== =================================================================
tag             16     A[25:14] and A[4:1]
successor       41     start of B
end             4      end parcel of B
taken           1      B ends in a taken branch
next            41     start of the block after B
history count   2      conditional slots of B that shift the global history
history taken   1      direction of the last shifted bit
=============== ====== =================================================================

The set of A is A[13:5] XOR (A[4:1] shifted left by 5). The five prediction
fields are the ones the micro-BTB keeps from a ``pred_t``, so an entry is 106
bits wide. Valid bits are
in flops and cleared by reset. The entries are in one-port arrays behind
``nfe_ram_1rw``, one per way and bank (128 rows each).

The table is read with A's BTB lookup in s0, so its data arrives while A is
in s1. In that cycle B sits in s0. When the micro-BTB misses on B, a way whose
tag matches A and whose successor equals B gives B's end, taken bit and next
start and history update, and s0 writes B with them, advances the global
history by that update and moves on to B's next start. Because s1 also
overrides a block whose history update differs from the one s0 used, an entry
without the update would save nothing for any block that holds a conditional
branch. The lowest
matching way wins. The micro-BTB keeps priority, and without either hit s0
falls back to the sequential block as before.

The entry of the block in s1 is also registered (tag matched against A only)
and held until A's successor leaves s0, so it still serves when s0 stalls
behind A and in the cycle after an override. When s1 overrides A, s0 holds
A's final next start in the following cycle, and if that equals the held
entry's successor, s0 takes the next start from the held entry. An override
or a redirect therefore costs one bubble, and the chain restarts at once
instead of costing a bubble per block until the micro-BTB hits again. A
redirect clears the held entry.

Writes come from s1. When s1 overrides block B and the block in s1 before it
(A) was its predecessor on the predicted path, A's entry is written with B's
start and B's final prediction. The way is the one that hit on A's lookup,
else the lowest way that was invalid at that lookup, else A[15:14]. The first
block after a redirect has no predecessor and writes nothing. A write first
enters a four-entry write buffer and drains into its array when no lookup
reads that bank in the cycle. A lookup also reads the buffer, and a buffered
write to the same set and way takes the place of the array data, so a write is
seen from the cycle after it was made (review case R17). A new write to a set
and way that is already buffered replaces the buffered one. When the buffer is
full, its oldest write takes its bank even against a lookup, and that lookup
sees no successor entry. The lookup is not launched again, because the main
BTB and the bimodal base read normally, and the lost hint costs at most one
bubble.

The table only steers s0. Every block is still checked by s1, and s1 overrides
whenever the final prediction differs, so the table never changes a final
prediction and the reference model does not model it. In the top-level run of
``succ_chain_576``, a loop of 576 blocks of four instructions (the most the
micro-op cache can hold), s1 overrides 578 taken blocks over 20 passes and the
same number over 5, so none once the table has filled (review case R18).
In ``succ_chain_cond``, the 200-block loop with every jump turned into an
always-taken conditional branch, s1 overrides 300 blocks over 40 passes. With
the history update left out of the entry, the same run has 8,381 overrides,
about one per hinted block. Both figures come from runs with the
prediction-model check taken out, since the model does not cover the tagged
tables yet and its check stops that run early.

The hint path starts at the array output or at the held register and runs
through the tag and successor compares, the way select and the s0 next-start
select into ``s0_start_q``. It is shorter than the s1 override, which has the
same start and adds slot and counter select and a 41-bit compare before the
same select. The hint never feeds an array address in its own cycle. It also
sets the end of B in the s0 FTQ write, which the prefetcher can read through
the FTQ bypass, and it reaches that point before the override does through the
bypass select. Writes go through the buffer, so the override feeds only flop
inputs there. The history update of the hint steers the s0 history advance
into the pointer and folded registers, as the micro-BTB's update does. The hint
path has not been timed in synthesis.

Fetch target queue
------------------

The FTQ holds ``FTQ_DEPTH`` entries. Each entry holds the block start, the
final prediction, the return-stack snapshot, the lookup metadata that training
needs and the outcome of the last redirect that named it. The start,
prediction, snapshot and outcome are flops, because s0, s1 and the redirect cut
write them and fetch, prefetch and repair read them in the same cycle. The
metadata is read by training alone and sits in an ``nfe_ram_1r1w`` register
file of 32 rows for an ``FTQ_DEPTH`` up to 32 and of 64 rows otherwise, the
depths that map onto a macro. The s1 write fills the row of ``s1_idx``.

Training reads in every cycle the row of the entry that its pointer holds in
the next cycle, so the data at the port always belongs to the entry it
presents, and a pointer that waits reads its entry again. A read in the cycle
of the s1 write returns the old row. An entry is released only after a
micro-op of it was delivered, which is several cycles after its s1 write, so
training never presents a row that was read before that write. The FTQ
checker asserts this order.

The stored metadata and snapshot hold the fields of the ``TAGE_TABLES`` built
tables only, and the FTQ returns zeros for the other elements of ``meta_t``
and ``hist_t``.

============ ====================================== =======================================
pointer      advanced by                            rule
============ ====================================== =======================================
bpu          s0 writing an entry                    full when it would reach training
prefetch     the I-cache prefetcher                 fetch <= prefetch <= bpu
fetch        the fetch side taking a block          commit <= fetch <= bpu
commit       commits and trap redirects             an entry is trained after commit passes it
training     one committed entry per cycle          an entry is freed once training read it
============ ====================================== =======================================

The fetch side can take a block in the cycle s0 writes it, through a bypass.
The fetch and prefetch pointers advance only in a cycle in which the FTQ shows
a valid block and the fetch side raises its take. The fetch side therefore
raises a take without waiting for the valid bit, which depends on the s1
override. Only the first fetch stage uses the start alone. Every later stage
reads the final end and target from the FTQ, so an override that changes a
block already in fetch is applied in flight.

Redirects
---------

The back end sends at most one redirect per cycle, and ``nfe_align`` raises a
predecode correction. ``nfe_ctrl`` registers both and applies one per cycle,
the back-end redirect first. A redirect at entry k and offset o sets the bpu
pointer to k + 1, clamps fetch and prefetch to it, cuts entry k at o and
records the outcome there, and restarts prediction at the target with the
repaired return stack. A back-end redirect flushes the whole fetch pipeline and
the micro-op queue. A predecode correction flushes only the fetch stages ahead
of ``nfe_align``, because everything behind it is older. A debug halt stops
prediction and fetch until the next redirect.

Translation and the I-cache
---------------------------

``nfe_itlb`` has 32 fully associative entries for 4 KiB, 2 MiB and 1 GiB pages
with ASID and global bit. The fetch port and the prefetch port look up the
address they present in every cycle, and the match is registered. A port raises
its request in the next cycle, beside the answer, when its block uses that
answer, and only a fetch-port request that misses starts a walk. In the lookup
cycle ``nfe_pmp`` decodes ``pmpcfg_i`` and ``pmpaddr_i`` and compares the page
of the matching entry with every PMP entry, with one less-than compare per
entry that also serves as the lower bound of the TOR entry above it, and a
masked compare for NAPOT. For each group of four entries it registers beside
the answer whether one matched and whether the lowest match allows the fetch,
and whether the privilege is M. In the answer cycle the lowest matching group
decides, so no input reaches the answer in the same cycle. A result taken one
cycle before its answer is safe because every PMP write and every privilege
change arrive with a redirect, which flushes every block in flight.
Only the fetch port sends misses to the L2 TLB, one at a time, from the
registered answer. A lookup in the cycle of an install starts no walk, because
it cannot see the entry being written. A walk outstanding at an SFENCE.VMA is
not installed. The mode and ASID of ``satp_i`` are compared with the request's
in the cycle the walker accepts it, and a walk accepted under another context
is neither installed nor recorded as a fault, so the fetch walks again.

``nfe_icache`` is 32 KiB, 8-way, with 64 sets of 64-byte lines, virtually
indexed by address bits 11 to 6 and physically tagged. Tags and valid bits are
in flops, so FENCE.I clears every valid bit in one cycle. The rows are read as
two halves of even and odd sets, so the rows of a set and of the next one,
which the launch and the prefetch probe both need, take one 32-way read of each
half. Data sits in one-port macros, one per way and 32-byte half, beside a flop
array of their 8 parity bits. Eight fill buffers read lines as AXI4 bursts of
four 128-bit beats with the buffer index as ID. Buffers waiting to send their
read address take turns through a round-robin arbiter (``nfe_arb_rr``), and
blocks taken from the FTQ wait for the tag stage in a small FIFO
(``nfe_fifo``). The fetch-directed prefetcher walks the prefetch pointer up to
eight lines ahead of fetch. Every replaced or invalidated line is reported with
its set and way, for the micro-op cache to keep inclusion.

A block takes two cycles in the I-cache. In the launch cycle the data macros
are read, the tag rows of the block's set and the next set are read from the
flops (``nfe_icache_tags``) and registered, and the ITLB translates. The take
of a bypassed block waits for the s1 override and arrives late, so it sets only
the valid bit of the tag stage. The other registers of the stage are loaded in
every cycle, and the data macros are read in every cycle in which a launch can
take place. A fill install writes only the macros of its way, so the launch
goes on and that way is masked in the registered rows. In the tag stage the
registered rows are compared with the registered physical page, the parity of
every valid tag in the rows the block uses and of the halves it reads is
checked per way ahead of the way select, and the block is rotated to its first
parcel. Whether the block reads the next line depends on its final end, which
arrives late through the s1 bypass of the FTQ read port. The stage is therefore
resolved both for a block that stays in its line and for one that crosses, and
the end selects one outcome at the last step. A block whose tag hits a masked
way, or whose line was installed beside its launch, reads again in the next
cycle without a miss. A parity error invalidates one way per cycle through the
same report port as replacement, and the block reads again or misses. Demand
misses wait in ``nfe_icache_miss``, which holds up to two lines, and when both
lines of a block miss, both fills are requested in the same cycle. The
pseudo-LRU row of each line that a block reads is written with a decoded
enable, and an install wins a row that a hit touches in the same cycle.

A block that reads again arrives two cycles late, which on the first blocks
after a redirect would push a micro-op cache hit past the specification's
limit of 5 cycles. A completed fill therefore waits in its fill buffer in the
four cycles after a redirect (``INSTALL_HOLD``) and is installed in the first
cycle after them. The wait ends at once while a demand miss waits, because the
fetch then launches nothing and may need that very line. It also ends after
four cycles in a row, except that no line is installed in the cycle after a
redirect, in which the first block launches. The install writes its tag, its
data and its replacement report in one cycle, as it does without the wait, so
completed fills are installed one per cycle, and a line queued behind others
waits for their installs as well.

A fill buffer discarded by FENCE.I no longer covers its line for demand misses
or the prefetcher. A new buffer for the line is allocated at once and holds its
read address until the discarded read's last beat, so the AXI port never has
two reads of one line outstanding.

A redirect target whose bits 63 to 41 are not a sign extension of bit 40 is
kept as a flag and the upper bits in the redirect register of ``nfe_ctrl``.
The first block fetched after that redirect faults in the tag stage without a
lookup, and its trap value (``fault_tval`` of the block interface) carries the
whole target.

Parity flips in verification. The harness option ``--parity-flips N`` binds
``nfe_icache_flip`` (``dv/harness``) into ``nfe_icache``. It flips N bits, one
at a time at a falling clock edge, in the tag, tag parity, data and data parity
arrays through hierarchical references, preferring valid lines, and never
flips a second bit into a word that already holds one. It keeps a map of the
flipped words, clears it when a fill rewrites the line, and fails the run when
a block leaves the tag stage with a flipped tag or half in its lines, when a
parity error is reported for a line that holds no flipped bit, or when the run
ends before every flip was made. That last failure is reported after any
earlier failure of the run, so it never hides the first. Each parity drop is
passed with its set and stored tag to the harness's AXI model, which then lets
the line be read again. The harness gives the count through
the DPI function ``nfe_parity_flip_count`` and spreads the flips over the first
nine tenths of the committed instructions through ``nfe_parity_flips_due``,
the number of flips due so far. The micro-op cache arrays can be covered the
same way: a second module, bound into ``nfe_uoc`` and placed in ``dv/harness``,
reads the same two functions, flips bits in the micro-op cache tag flops and
data macros, and checks that no streamed micro-op comes from a flipped word.
To share N between the two caches, each module can take every second flip
that falls due (the I-cache the even ones, the micro-op cache the odd ones).

Decode path
-----------

``nfe_align`` finds instruction boundaries across the 16 parcels of a block,
completes an instruction that straddles into the next block, and hands up to
six instructions per cycle to the decoder. It computes every direct target with
exact 41-bit Sklansky parallel-prefix adders, as in Section 3.2.2 of
"Approximate CPU Design for IoT End-Devices with Learning Capabilities" with
none of its approximation. It requests a predecode correction when a direct
jump or call within the block was not predicted taken, when the predicted taken
slot holds no branch, when a direct target is wrong, and when a predicted taken
block ends in the middle of an instruction. The last case includes a block
whose taken end falls on the tail parcel of an instruction that began in the
previous block. That block is cut after the tail and falls through, so the
correction names offset 0.

The final prediction of each block is read from the FTQ when the block leaves
the I-cache tag stage and is held in a small queue beside the I-cache output
queue, so the predecode logic starts from flops. Lanes are ranked with a
parallel prefix count over the 16 parcels. A block takes one cycle per group of
six instructions. A 32-bit instruction completed from the next block (the
straddler) takes lane 0 of that block's first group, and the block's own
instructions follow it in lanes 1 to 5, so a straddle costs no cycle of its
own. The straddler keeps the FTQ index, offset and prediction fields of its own
block and is that block's last instruction, and the group flags it
(``tail`` of ``nfe_inst_if``). The straddler goes alone in three cases. When the
next block is a hit, or when its decision has not arrived yet, it is the only
instruction of the group. In the second case the next block follows with its
first parcel as a tail once its decision arrives, so the straddler never waits
for that decision. When the next block's fault lies on its first parcel, the
straddler becomes the fault micro-op of its own block and nothing of the next
block follows it. Its trap value is its own PC + 2 as a 64-bit sum, because
the next block's 41-bit start wraps at 2^40. ``nfe_top`` presents the trap value
as the PC only for the fault of a redirect target beyond 41 bits, whose trap
value agrees with its PC in bits 40 to 0.

A straddler that would be the only instruction of its block's last group,
such as a 32-bit instruction on the last parcel of a page, need not wait for
the next block. While that block is in the I-cache tag stage behind the head
of the output queue, the I-cache gives its first parcel to ``nfe_align``
(``next_valid`` and ``next_parcel`` of ``nfe_fetch_block_if``). ``next_valid``
is asserted only for a block that is a hit without fault, tag parity error or
data parity error, whether or not it crosses into its second line. In that
case the straddler leaves alone with its own block, and the next block follows
with its first parcel as a tail. A miss, a fault or a parity error on the next
block leaves the straddler to be completed, or turned into a fault micro-op,
from that block once it reaches ``nfe_align``, as above.

``nfe_align`` removes a block only together with the micro-op cache decision of
the same FTQ index, both in one cycle, and before that decision it reads only
the block's first parcel, for the straddler. A hit block leaves in one
cycle and delivers nothing of its own. Its first parcel, or its fault, only
completes a straddling instruction of the previous decoded block. While a
correction it raised is pending, or after a fault, ``nfe_align`` holds the next
block and its decision until the redirect, so a younger hit never streams ahead
of the correction. For each decoded block it reports whether the last
instruction continues in the next block in the cycle in which it removes the
block, and the micro-op cache holds the decision of the next block until then.

``nfe_decode`` decodes six instructions per cycle in two stages, expands RVC,
fuses LUI or AUIPC with a following ADDI to the same register, and turns
illegal encodings and fetch faults into fault micro-ops. Its ready to
``nfe_align`` is the inverted valid bit of a one-group skid register in front
of the first stage. A group that arrives while the first stage cannot load
waits there, and the first stage loads it before anything new from
``nfe_align``. An empty skid register passes a group straight into the first
stage, so it adds no cycle to the redirect path, and the pair still takes one
group per cycle. When the first stage stalls, ``nfe_align`` hands over one more
group and moves on a cycle earlier than it would without the skid register,
so runs with a stalling queue take different cycles from then on. The second
stage advances when the decode-side register of the queue is ready, which
depends on flops alone, so the ready path into ``nfe_align`` and the I-cache
starts at registers.

Every write of ``nfe_decode`` holds micro-ops of one block, as the micro-op
queue and the build buffer of the micro-op cache expect. In a group with a
straddler, a LUI or AUIPC held back from the group before and the straddler
belong to the older block.
They fuse with each other but never with the next block's first instruction.
The second stage writes them, after any micro-ops of the same block left
from the cycle before, and puts the rest of the group in a carry register of up
to seven micro-ops. The carry register is written in the next cycle, joined by
the next group's micro-ops of the same block when they fit the eight lanes of a
write. The build buffer therefore sees every micro-op of a block under that
block's FTQ index, and only the split of a block over the writes depends on
the straddlers. The second stage stops for one cycle only when the carry
register holds another block than the straddler's while a group brings a
straddler and the next block's micro-ops. This happens after a block that
holds nothing but a straddler. While the carry register waits for the queue, an
empty first stage loads no group, so that the waiting write does not change.
An illegal straddler becomes a fault micro-op that drops the rest of the
group.

Micro-op queue
--------------

``nfe_uopq`` holds 48 micro-ops (``DEPTH``) in flops. It takes one group of up
to eight micro-ops per cycle from one of its two producers, admits blocks
strictly in FTQ order, and presents up to six per cycle packed from slot 0.
The producers are the decode-side register (``nfe_uopq_decode_stage``) and the
stream stage of ``nfe_uoc``. Both connect through ``nfe_uopq_wr_if``.

Admission
~~~~~~~~~

The queue gives its producers a credit from flops, and each producer decides
its own write from that credit and its own registers. The queue takes every
write it is offered and does not answer with a ready.

============== ========= ===================================================================
signal         direction meaning
============== ========= ===================================================================
``expect_idx`` queue     FTQ index of the block the queue takes next
``free``       queue     entries not occupied, saturated at eight
``open``       queue     low from the cycle after a fault micro-op is written until a
                         flushing redirect empties the queue
``held``       producer  the producer holds a group, written or not
``valid``      producer  the group is written in this cycle
``uop_v``      producer  valid lanes, packed from lane 0
``uop``        producer  micro-ops of the group, all of one block
``ftq_idx``    producer  FTQ index of the block of the group
``block_end``  producer  last group of its block
============== ========= ===================================================================

A producer writes a group only when all of the following hold in the cycle:

- its ``ftq_idx`` equals ``expect_idx``,
- ``free`` is at least the number of valid lanes,
- ``open`` is high,
- no back-end redirect with ``flush_all`` is applied, and reset is low.

Only one producer can hold the expected block, so the two never write in the
same cycle. The queue advances ``expect_idx`` on a write with ``block_end``,
so a producer that writes the last group of a block can write the next block in
the following cycle. A block with no micro-op is written as a group with no
valid lane and ``block_end``. The free count leaves out the micro-ops read in
the same cycle. A flushing redirect empties the queue and sets ``expect_idx`` to
the block after the one it names.

The decode-side register holds one group from ``nfe_decode``. It is ready for
the next group when it is empty or writes its group in the cycle, and it
compares the registered FTQ index and group size, so its ready depends on flops
alone. The register adds one cycle to the redirect path through the decoder.
The stream stage compares its registered block while it holds one, and the block of the
decision when a hit passes straight through. Its ``done_o`` to the decision
stage comes from the registered compare alone, so the loop from the decision
through the stream stage back into the decision is cut at the queue flops.

The event queue full (bit 8) is counted when a producer holds a group of the
expected block that ``free`` does not cover and no flushing redirect is
applied.

Once a fault micro-op is written, ``open`` stays low until a redirect of the
back end empties the queue. ``nfe_align`` holds the blocks behind a fetch
fault, but an illegal instruction is found only by the decoder, and a younger
block after it may already be decided as a micro-op cache hit. The stop
outlasts a predecode correction, which keeps the fault's block. The waiting
producer is not counted as a queue-full event.

Storage
~~~~~~~

The entries form eight banks (``UOPQ_IN_W``). Queue position p sits in bank
p mod 8 at row p / 8, so ``DEPTH`` must be a multiple of eight with at least
two rows. Write lane l goes to bank (tail + l) mod 8, in the row of the tail
for banks at or above the tail bank and in the next row for the others. Each
bank takes its lane through one rotator, and each entry has one write enable.
For reading, each bank selects the row of the head (or the next one) and
output slot s takes bank (head + s) mod 8 through a second rotator. No entry
sees every write lane and no output slot sees every entry.

Timing
~~~~~~

The credit compare is an exception to the rule for signals between units (see
Unit boundaries). The path starts at the queue flops (``expect_idx``,
``free``, ``open``) and the producer registers, runs through the producer's
compare to its ``valid`` and ends at the entry enables, pointers and counts of
the queue. The producer has 60% of the cycle for the compare and the write
enable (1,500 ps from the clock, of which the first 200 ps bring the credit to
its ports), and the queue has the remaining 1,000 ps from ``valid`` to its
flops. ``syn/units/nfe_uopq.sdc`` and ``syn/units/nfe_uoc_stream.sdc`` set
these budgets on the ports of the queue and of the stream stage.

Synthesized alone at the slow corner, the stream stage's ``valid`` arrives
554 ps after the clock when the compare starts at the credit, and the queue's
part takes 673 ps, from ``valid`` of the micro-op cache to the free count.
When a hit passes straight through the stream stage, the compare starts at the
decision outputs instead of at registers. With those outputs at the default
1,000 ps of a signal between units, ``valid`` arrives at 1,300 ps.

Micro-op cache
--------------

``nfe_uoc`` holds aligned 32-byte windows in ``UOC_SETS`` sets of six ways
with six micro-ops per line, up to three lines per window, virtually tagged
with ASID. It sits beside the I-cache path and never replaces it: every block
still leaves the I-cache tag stage translated and PMP-checked, and the micro-op
cache decides per block whether it streams the block or the decoder delivers
it.

- It is kept a subset of the I-cache. Every I-cache line that is replaced or
  invalidated removes every window holding its bytes in the same cycle, and a
  window whose last instruction crosses into the next line records both lines.
- A window never holds an instruction that crosses a 4 KiB page.
- A block hits only when every micro-op from its first instruction to its final
  end is present, when the predicted taken slot matches a stored branch of the
  same kind ending at the same parcel, and when the final end does not fall
  inside a fused pair. Any other block goes through the decoder, where
  ``nfe_align`` checks it.
- After a decoded block whose last instruction straddles into the next block,
  ``nfe_align`` reports where that instruction ends, and the next block is
  looked up at that offset, so one page-crossing instruction does not keep the
  code after it out of the cache.

Storage
~~~~~~~

Window address bits 5 and up index the sets, so bit 5 picks an even or an odd
bank and the two windows that a block touches always sit in different banks.
Tags and valid bits are flops. A line's tag holds the window address above the
set index, the ASID, the translated, page-level and global bits, the parcel of
its first micro-op, the parcel after its last one and the mask of micro-op
starts. It also holds the I-cache way of the line of the window and, for a
window in the second half of a line whose last micro-op ends in the next line,
the way of that line. The I-cache sets follow from the window address. With
the valid and used bits a line takes 87 flops. Lines of one window in one set
form one chain of disjoint parcel ranges, in any ways.

The per-parcel metadata that only the coverage test reads sits in one
``nfe_ram_1r1w`` register file per bank and way, one row per set of the bank.
A row holds the mask of parcels that continue into the next one, the mask of
LUI or AUIPC parcels of fused pairs, and the branch kind of every parcel at
which a branch ends (``BR_NONE`` elsewhere), 84 bits in all. The lookup reads
the row of each window with the tag compare, so the coverage stage finds it on
the register-file output in the next cycle, beside the registered tags. The
line write fills the row with the tag. The start mask stays in flops because
the build reads it to decide an append (review finding R19), and the valid bits
stay in flops because invalidations and fences clear them in one cycle. A
parity bit covers the tag and another the row, and a lookup treats an error in
either as a tag parity error.

Micro-op data sits in one ``nfe_ram_1rw`` macro per bank and way, one row per
set of the bank, holding six micro-ops of 197 bits: everything that
``uop_t`` carries except the PC, offset, FTQ index, last flag and prediction,
which come from the window and the block, and the fault fields, because a
fault micro-op is never stored. Each micro-op has its own parity bit. The
macros are 64 rows deep, the shallowest shape that the wrapper maps, so at
``UOC_SETS`` 64 half of each macro is unused.

Each macro has a capture register of its six micro-ops without their parity
bits (1,176 flops), and beside it the parity result of each micro-op and the
row it was read from. The twelve registers take 14,112 flops, and their parity
results and rows and the capture bits of the blocks before their decision take
204 more.

Pipeline
~~~~~~~~

============ ========================================================================
cycle        work
============ ========================================================================
lookup       I-cache launch (``lookup.read``): tag compare of both windows from the
             block start, translation mode and ASID, and metadata row read. Ways that
             a report or a line write touch in the same cycle are ignored. Each
             window is read unless one of its matching macros has an output of
             another row that a block needs and that cannot be captured in the cycle
coverage     I-cache tag stage (``lookup.valid``): tag and row parity, chain masks,
             coverage test and micro-op positions for the two possible first
             instructions (the block start, and one parcel later after a straddling
             instruction), and the parity of every stored micro-op of the lines
             used, from the macro outputs or the parity kept with the capture
             registers. The decision is registered at the end of the cycle, and the
             macro outputs of a hit are loaded into their capture registers
stream       the micro-ops of a hit are selected from the capture registers, one
             multiplexer per position, and up to eight are written to the queue
============ ========================================================================

A redirect therefore reaches the queue head in 5 cycles on a hit: registered
redirect (0), s0 (1), s1 with the I-cache read and the lookup (2), tag stage
and coverage (3), stream and queue write (4), head (5). A redirect whose first
block misses the ITLB takes longer by the wait for its walk, which this count
leaves out.

Every I-cache launch is looked up, and the lookup counts only when the block
leaves the tag stage in the next cycle. A block that the I-cache reads again is
launched again and therefore looked up again against the tags of that cycle,
and the coverage stage drops a launch whose block did not leave the tag stage.
The final prediction, the fault, the page level and the ways of the block's
I-cache lines arrive with the tag stage. The final end decides whether the
second window takes part, and a fault or a report of one of the block's lines
turns a hit into a miss.

Decisions are made in fetch order from the state of the previous decided block,
at most one per cycle, into a decision queue of four blocks, whose head
``nfe_align`` reads from registers. A block is decided in its coverage cycle
when no older block is undecided. Otherwise it waits with its coverage result
in a queue of four pending blocks. A block that can hit is decided only when
every window it uses has been read, every line it uses is in its capture
register or is captured in that cycle, and the stream stage has room for it.
After a redirect or a taken block the first instruction is at the block start.
After a streamed block it follows that block's last micro-op, which the chain's
continuation mask gives, and ``dec_skip`` passes it to ``nfe_align``. After a
decoded fall-through block the block misses unless the straddle report of that
block says that its last instruction continues, in which case it is looked up
one parcel in. Only a block that hits one parcel in waits for that report, and
``nfe_align`` gives it with the first group of the decoded block. A block with
a fault or whose lines a report names between its lookup and its decision
misses.

A block holds the output of each macro that it read until the output is
loaded into the macro's capture register, and then holds that register until
the stream stage has written the block to the queue. A macro output is
captured while a block holds it and no block holds the register, whatever the
row of either, so a held register is never loaded again, not even from a read
of its own row. Only a read made for a block is held, so the output of the
build's read of a line never reaches a capture register. The macro can be read
for another row in the cycle in which its output is captured. A macro whose
output a block still needs and cannot capture is not read for another row.
Such a block is in the coverage stage or pending. A block whose window lies in
a macro whose output is held with the same row shares it without a read. A
launch shares a register held with its row only while no block holds that
macro's output, and a pending block only while no older block does. Neither a
register nor an output therefore changes after the parity check of a block
that uses it.

Every holder of a capture register is older than every holder of its macro's
output, so an output is captured as soon as no block holds the register. A
window that cannot be read in the launch cycle is read later by the oldest
pending block that can hit, one read per cycle, and a launch reads or shares
nothing in a cycle in which a pending block takes a window. Older holders of
another row on the macro output make it wait. Younger holders of another row
on the output or on the register lose their read and read again later, so no
younger block keeps an older one from its read or its capture. A hit frees its
registers for a capture in the cycle in which the queue takes its last group,
because the stream stage gives the holds of its head apart from those of the
hits behind it. The build buffer reads and writes only macros whose output no
block needs, and never reads or replaces a line that a block past its lookup
will read, so a captured line is never stale.

The stream stage keeps up to four decided hits in order, each with its
micro-op positions, and writes the oldest to the queue, taking a second cycle
for a block of more than eight micro-ops. Each lane takes its micro-op from one
capture register slot through a one-hot select. The stream stage registers the
selects and the page offsets of the lanes of the hit that will be at its head
in the next cycle, and the decision registers those of the first group of the
hit it decides, so a hit that passes straight through to the queue needs no
decoder or adder on the way. A hit may reach the queue before
``nfe_align`` takes the block, since the queue admits blocks in FTQ order. Hits
are numbered as they are decided, and a predecode correction keeps the hits
that ``nfe_align`` has taken. While the queue takes a block in every cycle,
consecutive hits leave at one block per cycle whatever their windows and ways,
because the lines of a hit are captured in the cycle in which the queue takes
the hit before it. A hit waits behind older
decoded blocks without stopping the decisions of the misses before it, but it
holds its capture registers meanwhile. A later hit that needs another row of
one of those macros keeps its line on the macro output until the register is
free, and a hit after that one that needs a third row of the macro waits.

Build
~~~~~

A decoded block's record goes to a build record queue after every older block
has left ``nfe_align`` (see Fetch-side handshake), at least one cycle before
the decoder delivers the block's first micro-op, and the queue takes it in the
cycle of the push. The build buffer registers each group of the decoder output
as it arrives and finds the record of its block by FTQ index in the next
cycle. The record and the group both arrive late in the cycle, and neither
reaches a line write or a tag search in that cycle.

The build buffer has a collect buffer and a write buffer of sixteen micro-ops
each. A micro-op goes into the collect buffer on arrival, in the slot of its
place in the block, and in the next cycle the registered group decides how
many micro-ops each window keeps. A window keeps its micro-ops up to the first
one that it cannot hold, so they sit in consecutive slots. When the last group
of a block has been decided, the block moves to the write buffer if that is
free or writes its last line in the same cycle. Otherwise it waits in the
collect buffer. The write buffer writes the lines of its block one per cycle,
first the window of the block start and then the next one. The first line is
written two cycles after the group that ends the block arrives. The last line
of a window and the first of the next are written in consecutive cycles, so a
block of two lines takes two cycles. The first line of a window
appends to the chain of that window when the chain holds the block's first
micro-op there or ends where it starts, skipping what the chain already holds,
and otherwise clears the chain and starts a new one. A chain never exceeds
three lines.

An append first fills the free slots of the chain's last line and only then
takes new ways. The data macros have no write mask, so the line is rewritten
whole. Two cycles before the write the build reads the line through the port
of its macro, which it may use only when no lookup reads that macro in the
cycle and no block still needs its output. ``nfe_uoc_decide`` marks these
macros busy, together with every macro that a lookup would read in the cycle
but is held back from. In the next cycle it registers the stored
micro-ops from the macro output, so that no macro output reaches a write in
the same cycle. The write then takes the stored micro-ops from that register
into their old slots and puts the new ones behind them. The
tag keeps its first parcel and I-cache ways and takes the new end and the
union of the start masks, and the metadata row is rebuilt from the stored
micro-ops and the start mask, so neither array needs a second read port and
no array is searched. One fill is tried per window of a block and costs two
cycles. When the macro is busy in any of the three cycles, a block between lookup and
stream holds the line, or the tag or a stored micro-op fails parity, the
append takes a new way instead, so a parity error is never sealed into a
rewritten line. A rewritten line is written unused.

A rewritten line names the I-cache line of its window, which both blocks
read, and a line whose last micro-op ends in the next I-cache line has no
free slot left, so every invalidation that covers the bytes of either block
covers the rewritten line. A report of those lines in the read cycle or the
cycle after ends the build of the window, and in the write cycle it drops the
write, so the line is left invalid by the report. FENCE.I and SFENCE.VMA drop
the build in any of the three cycles. A line goes to an invalid way first, then in turn to a way whose
line has not been streamed since it was written or last aged, never to a way
that a block between lookup and stream will read, and never to a macro whose
output a block still uses. Each line has a used bit, cleared when the line is
written and set by every hit that streams it. When every other way of the set
is used, the write is declined, the rest of the block's window is not built,
and the next way in turn is aged (its used bit cleared). A loop that needs one
line more than a set holds then misses on that line alone instead of on every
line of the set in turn, and a new working set takes over a set after one
declined write per way. A block that arrives while the write
buffer is writing and the collect buffer holds a waiting block, that faulted, or whose lines
were reported (before its last line is written) is delivered but not built. A window ends before a fault, a page-crossing instruction, a fused pair
whose ADDI starts in the next window, a straddling tail in a line that its own
block did not read, and an unfused LUI or AUIPC that ends its block.

Errors and fences
~~~~~~~~~~~~~~~~~

A tag parity error invalidates every line of that window in the set and the
block misses. The data parity of every stored micro-op of the lines that a
block uses is checked in the cycle of its decision, from the macro output or,
for a line already captured, from the parity result registered with it,
beside the coverage test and apart from the micro-op positions. An error makes
the decision a miss, so the block is decoded, and invalidates the block's
windows. Both invalidations take effect in the cycle after the decision.
Because data parity is checked before the decision and neither a capture
register nor a macro output changes while a block holds it, no error is found
after a hit.
FENCE.I clears every valid bit. SFENCE.VMA clears translated lines whose page
at their own level matches the address and whose ASID matches, keeping global
lines for a fence with an ASID, and clears every line when both operands are
x0. Every redirect drops the decision queue. Every redirect except a predecode
correction also drops the build records and the build buffer. The line write
of that cycle still takes place unless the redirect is FENCE.I or SFENCE.VMA,
because the write buffer holds only whole blocks. A predecode
correction names the newest block that ``nfe_align`` took, because
``nfe_align`` takes no further block until the correction arrives, so the
build side holds only that block and older ones, and the decoder delivers all
of them. For the same reason a predecode correction keeps the hits in the
stream stage that ``nfe_align`` took before the corrected block.

Fetch-side handshake
~~~~~~~~~~~~~~~~~~~~

The micro-op cache talks to the fetch path and the micro-op queue through the
interfaces below.

==================================== =============================== ================================================
interface                            direction                       contents
==================================== =============================== ================================================
``nfe_uoc_lookup_if`` (``read``)     ``nfe_icache`` to ``nfe_uoc``   every block in the cycle it is launched into
                                                                     the I-cache, with its start (``read_start``),
                                                                     translation mode and ASID
``nfe_uoc_lookup_if`` (``valid``)    ``nfe_icache`` to ``nfe_uoc``   the block launched in the cycle before, when
                                                                     it leaves the tag stage, with its FTQ index,
                                                                     final prediction, fault, page level and global
                                                                     bit, and the set and way of the one or two
                                                                     lines that hold it
``nfe_uoc_align_if`` (``dec_*``)     ``nfe_uoc`` to ``nfe_align``    the registered head of the decision queue, in
                                                                     fetch order: ``dec_hit`` (streamed by the
                                                                     micro-op cache) and ``dec_skip`` (first parcel
                                                                     is the tail of an instruction streamed with the
                                                                     previous block); ``dec_pop`` takes it
``nfe_uoc_align_if`` (``dec_fix``)   ``nfe_align`` to ``nfe_uoc``    from a register, the last block that
                                                                     ``nfe_align`` took raised a predecode
                                                                     correction, which has not arrived yet
``nfe_uoc_align_if`` (``str_*``)     ``nfe_align`` to ``nfe_uoc``    for each decoded block, with its first group,
                                                                     whether its last instruction continues in the
                                                                     next block
``nfe_uop_wr_if`` (monitor)          decoder output                  decoded micro-ops as the decode-side register
                                                                     of the queue accepts them, which the build
                                                                     buffer collects
``nfe_uopq_wr_if`` (producer)        ``nfe_uoc`` to ``nfe_uopq``     streamed micro-ops, up to eight per cycle
==================================== =============================== ================================================

Every block reaches ``nfe_align`` from the I-cache, hit or miss. Its decision
is registered before ``nfe_align`` reads it, and ``nfe_align`` pops a block
only together with the head decision of the same FTQ index, both in one cycle.
It may complete a straddler from the block's first parcel before that decision
arrives. Neither the coverage test, the data parity check nor the stream
stage waits for that pop. For a hit ``nfe_align`` delivers none of the block's
micro-ops. It uses the block's first parcel (or its fault) only to complete a
32-bit instruction that began in the previous, decoded block, which then ends
that block. For a miss with ``dec_skip`` it treats the first parcel as the tail
of an instruction it never saw. The decision for a block may depend on the
straddle report of the previous decoded block, which ``nfe_align`` gives no
later than the cycle in which it pops that block, so the handshake cannot
deadlock. A block with a fault never hits.

The record of a decoded block goes to the build buffer from the head of the
decision queue, once every older block has left ``nfe_align`` and ``dec_fix``
of the last pop has been registered, so that no record of a block younger than
a corrected one stays in the build buffer. A block that ``nfe_align`` takes in
the first cycle at the head sends its record from a register in the next
cycle. Every redirect empties
the decision queue and the pending blocks, because they hold blocks younger
than the named instruction, and every redirect other than a predecode
correction empties the build buffer and the stream stage. A predecode
correction keeps the build of the corrected block and of older ones, and the
hits in the stream stage that ``nfe_align`` took before the corrected block.

Commit and training
-------------------

The commit port carries up to six retired micro-ops per cycle with their FTQ
index and a last-in-block flag. The training pointer takes one committed entry
per cycle. ``nfe_ctrl`` computes the new BTB entry and counters from the
entry's metadata, never from a new array read, and writes them two cycles
later, or later by the cycles in which training is held. Unchanged entries are
not written. The BTB and the indirect table are banked by block-start bits 6
to 5, so consecutive blocks rotate through the four banks, and a write that
meets a lookup of its bank wins while the lookup is launched again in the next
cycle. The bimodal base and the tagged tables have a read port of their own,
so their writes never delay a lookup. A lookup in the cycle of such a write
reads the rows as they were before it.

The first lookup after a redirect (other than a debug halt) is the exception,
because a replay there would add a cycle to every redirect. When the writes
due in its cycle include a BTB or indirect-table write to its bank,
``nfe_ctrl_train`` holds training for that cycle. The writes wait in the write
registers with their enables low, the step behind them stays in the second
stage and the training pointer takes no entry, so every step already taken
writes one cycle late and the lookup launches on time. Every lookup therefore
still sees exactly the writes of the cycles before its launch.

Reset and errors
----------------

Reset clears all control state and every valid bit. Array contents are not
reset. While reset is asserted and in the first cycle after it, no port accepts
a transfer.

====================================== =========================================================
error                                  action
====================================== =========================================================
AXI SLVERR or DECERR                   nothing installed, access fault to a waiting demand fetch
L2 TLB page or access fault            fault micro-op with the cause and address
page permission                        fault micro-op
illegal instruction                    fault micro-op with the instruction bits
I-cache tag or data parity             line invalidated and reported, the fetch reads it again from AXI
UOC tag or data parity                 window invalidated, block decoded
PMP denial                             access fault micro-op with the address of the denied page
redirect target beyond 41 bits         fault micro-op with the whole target as PC and trap value
====================================== =========================================================

Memories and timing
-------------------

Arrays sit behind ``nfe_ram_1rw``, which has a behavioral model for
simulation and maps onto the ASAP7 one-port fakeram macros in synthesis when
``NFE_ASAP7_MACROS`` is defined. An array maps onto macros when it holds more
than 4,096 bits or when its instance sets the ``MACRO`` parameter, and
otherwise it is built from flops. The fakeram macros have no write mask, so
arrays are split by the fields that are written separately.

Arrays that are read and written in the same cycle sit behind
``nfe_ram_1r1w``, which has a read port and a write port with addresses of
their own and a write mask of one bit per data bit. A write changes only the
bits whose mask bit is set. A read is synchronous, and its data stays on
``rdata_o`` until the next read. A read of the row written at the same clock
edge returns the contents from before that write in every bit, so a user that
needs the new contents must bypass the array. Contents are not reset. The
wrapper maps onto the ASAP7 fakeregfile macros by the same rule as
``nfe_ram_1rw``. A depth of 32 uses 32 x 46 macros, a depth of 64 uses 64 x 64
macros, and any multiple of 128 uses 128 x 64 macros stacked by depth, with the
bank of a read registered beside its data. The width is tiled over as many
macros as it needs, and the padding columns are never written. Any other depth
stops elaboration with an error. Built from flops, the wrapper behaves exactly
the same. The gate-level check of a synthesized netlist takes behavioral models
of the fakeregfile and fakeram macros from ``syn/models``.

=================== ====================== ==========================
array               split                  macro
=================== ====================== ==========================
BTB                 4 ways x 4 banks       256 x 128
successor table     4 ways x 4 banks       2 x 128 x 64
I-cache data        8 ways x 2 halves      64 x 256
I-cache data parity 8 ways x 2 halves      flops (64 x 8 each)
UOC data            6 ways x 2 banks       64 x 256, 5 per macro
UOC line metadata   6 ways x 2 banks       32 x 46 register file, 2 per array
bimodal             2 slots                128 x 64 register file
tagged TAGE tables  tables x 2 slots       128 x 64 register file
indirect table      4 banks                128 x 64
FTQ metadata        none                   64 x 64 register file, 32 x 46 for ``FTQ_DEPTH`` up to 32
global history      none                   flops (512)
=================== ====================== ==========================

At ``UOC_SETS`` 64 each metadata array is 32 rows of 84 bits, which the wrapper
maps onto two 32 x 46 macros although it holds fewer than 4,096 bits, because
the instance sets ``MACRO``. At sizes whose bank depth has no macro the
arrays are built from flops. A read of a row written at the same edge returns
the old row, which the lookup never uses, because it ignores the written way.

The bimodal base and the tagged tables sit in 1R1W register files behind
``nfe_ram_1r1w``, one per slot for the bimodal base and one per table and slot
half for the tagged tables. A bimodal row holds 32 counters, and the low five
bits of the index select the counter in s1. A tagged row holds the four
entries of 14 bits that share index bits 8 to 2, in 56 of its 64 bits, and
index bits 1 to 0 select the entry in s1. A training write is masked to the
one counter or entry that it changes. Six tables and the bimodal base take 14
register files (10 with four tables, 18 with eight). The valid bits of the
tagged tables and of the indirect table are separate flops that reset clears.

An FTQ metadata row is 490 bits wide with six tables (394 with four, 586 with
eight). At the default depth it takes 8 macros of 64 x 64 (7 with four tables,
10 with eight), and at an ``FTQ_DEPTH`` up to 32 it takes 11 macros of 32 x 46
(9 and 13).

===================================================== ===============================================
path                                                  cycles after the registered redirect (cycle 0)
===================================================== ===============================================
s0 and FTQ write, fetch takes the block by bypass     1
ITLB match, tag rows and data read, micro-op cache    2
tag compare and data read
tag compare, PMP, parity and way select, micro-op     3
cache coverage test and data parity, decision
registered
micro-op cache stream stage and queue write on a      4
hit, align on a miss
queue head on a hit                                   5
decode                                                5 and 6
queue head on a miss                                  7
===================================================== ===============================================

These cycles hold with the block's lines in the I-cache and its translation in
the ITLB.

Unit boundaries
---------------

Every unit is also timed on its own (``make synth UNIT=<module>``), under a
rule for the signals between units. Such a signal may take 40% of the cycle
(1,000 ps) in the unit that drives it, from a flop or macro output to the
output port, and 60% (1,500 ps) in the unit that receives it, from the input
port to a flop or macro pin, so no unit has a combinational path from an input
port to an output port. The exceptions are listed in the table below, with
the time in ps that each unit on the path may take. A path that crosses
several units in one cycle, such as a bypass from s0 or s1 into the fetch
side, divides the cycle among all of them, and the budgets of every row add
up to exactly one cycle. The arrival time of each exception signal is kept
once, in ``syn/units/boundary.sdc``. The ``syn/units/<module>.sdc`` of the
driving unit sets an output delay of the cycle less that time, and that of
each receiving unit an input delay of that time.

The same budgets hold in the layout of a unit (``make pnr``). Once the clock
tree of the unit is built, its port delays are taken from the clock at the
register with the median insertion delay instead of the clock at the clock
port, because the registers of the neighbouring units that drive and take the
ports sit on the same balanced tree. Before the tree is built the two are the
same.

A unit that can stop a sender drives its ready from a flop and takes a
transfer that arrives in the cycle after ready fell into a skid register, as
``nfe_decode`` does toward ``nfe_align``. A unit does not gate a valid, a take
or a write enable toward another unit with the registered redirect when that
unit sees the same redirect, because the receiver drops the transfer itself.
``nfe_bpu`` drives ``s1_wr``, ``s1_override`` and ``ev_override_o`` without
the redirect, and the FTQ and ``nfe_ctrl`` apply it. ``nfe_ftq`` drives
``f_valid`` and ``pf_valid`` without it, and the I-cache and its prefetcher
take no block under a redirect. ``nfe_decode`` drives ``uop.valid`` without
it, and the decode-side register of the micro-op queue drops a write in the
cycle of a flushing redirect. For the same reason ``nfe_ctrl`` drives ``tr_take`` from
its training hold alone and the FTQ trains only a valid entry, and
``nfe_ftq`` drives ``ev_full_o`` without the debug halt, which ``nfe_ctrl``
applies to the event.

======================================== ========================== ========================== ========================================
path                                     driving side               receiving side             reason
======================================== ========================== ========================== ========================================
``s0_wr`` of ``nfe_bpu`` through the     ``nfe_bpu`` 1,500,         ``nfe_icache`` 800 to the  the fetch side takes the block that s0
bypass select of ``nfe_ftq`` to          ``nfe_ftq`` 200            launch and prefetch        writes in the same cycle, and the s1
``f_valid`` and ``pf_valid``                                        registers                  override gates the write
``f_valid`` on through the I-cache       as above, then             ``nfe_uoc`` 550            the micro-op cache reads its tags in the
launch to ``uoc_lookup.read``            ``nfe_icache`` 250                                    launch cycle
``s0_start`` through the fetch and       ``nfe_bpu`` 400,           ``nfe_itlb`` 1,700 to the  the ITLB and the micro-op cache match
prefetch bypass (``f_start``,            ``nfe_ftq`` 200,           registered answer,         the block in its launch cycle
``pf_start``) to the launch start        ``nfe_icache`` 200         ``nfe_uoc`` 1,700 to the
(``itlb_fetch.vaddr``,                                              tag match and the data
``itlb_prefetch.vaddr``,                                            macro enables
``uoc_lookup.read_start``)
``s0_pred`` through the prefetch bypass  ``nfe_bpu`` 800,           ``nfe_ftq`` 1,100 to the   the take needs the line count of the
(``pf_pred``) to ``pf_take``             ``nfe_ftq`` 200,           prefetch pointer           bypassed block
                                         ``nfe_icache`` 400
final end from the BTB read in s1        ``nfe_bpu`` 1,000,         ``nfe_icache`` 900 to the  the tag stage meets s1 of the same block
through the s1 rewrite bypass of the FTQ ``nfe_ftq`` 600            tag stage registers
read port (``ftq_rd.pred``)
final end on through the line-crossing   as above, then             ``nfe_uoc`` 550            the line reports go to the micro-op
check to ``inval`` and ``uoc_lookup``    ``nfe_icache`` 350                                    cache in the cycle of the tag compare,
                                                                                               as inclusion requires, and the lookup
                                                                                               sits in the tag stage
ITLB answer through the tag compare and  ``nfe_itlb`` 1,000,        ``nfe_uoc`` 550            as for the final end
parity check to the parity drop report   ``nfe_icache`` 950
(``inval``) and ``uoc_lookup``
ITLB answer through the tag compare,     ``nfe_itlb`` 1,000,        ``nfe_align`` 550 to the   a straddler alone in its block's last
parity check and way select to the       ``nfe_icache`` 950         output register and the    group leaves with that block, a cycle
next block's first parcel                                           straddle state             before the next block reaches
(``blk.next_valid``,                                                                           ``nfe_align``
``blk.next_parcel``)
fill install through the presence check  ``nfe_icache`` 1,950       ``nfe_uoc`` 550            a replaced line is reported in the cycle
and the victim choice to the replacement                                                       of its install, as inclusion requires
report (``inval``)
``satp_i`` and ``priv_i`` to             top-level input 1,000,     ``nfe_uoc`` 1,150 to the   the tag match of the launch cycle
``uoc_lookup.translated`` and            ``nfe_icache`` 350         tag match                  compares the translation mode and the
``uoc_lookup.asid``                                                                            ASID
redirect register of ``nfe_ctrl``        ``nfe_ctrl`` 200, then     ``nfe_align`` 1,500,       the output block, the lookup and the
(``valid``, ``cause``) to ``blk.valid``, ``nfe_icache`` 800, 1,750  ``nfe_uoc`` 550 and        prefetch take follow the redirect of
to ``uoc_lookup.valid`` and the FENCE.I  and 1,200                  ``nfe_ftq`` 1,100          their own cycle, and a FENCE.I is
report (``inval``), and through the                                                            reported in that cycle
prefetch's fill allocation to
``ftq.pf_take``
``redirect.ftq_idx`` through the entry   ``nfe_ctrl`` 100,          ``nfe_bpu`` 1,700 to the   s0 restores the history and the return
read of ``nfe_ftq`` to ``repair_start``, ``nfe_ftq`` 700            history, stack and s0      stack from the redirected entry in the
``repair_pred`` and ``repair_snap``                                 registers                  redirect cycle, so that the hashes of
                                                                                               the next cycle use them
credit of ``nfe_uopq`` (``expect_idx``,  ``nfe_uopq`` 200, then     ``nfe_uopq`` 1,000 to the  the queue admits blocks in FTQ order,
``free``, ``open``) through the compare  ``nfe_uoc_stream`` or      entry enables, pointers    and the producer learns in the same
of a producer to its valid               ``nfe_uopq_decode_stage``  and counts                 cycle whether its write was taken
                                         1,300
======================================== ========================== ========================== ========================================

A receiver that the table does not name times a signal from the default
1,000 ps, which is never earlier than the signal arrives, so only the I-cache
and the FTQ rely on the early redirect register.
``nfe_uopq_decode_stage`` has no partition top, and its side of the credit
compare is timed in the whole design only. The parts of ``nfe_uoc`` keep the
default rule among themselves, except that ``nfe_uoc_tags`` receives
``uoc_lookup.read`` unchanged as ``lk_read``.
