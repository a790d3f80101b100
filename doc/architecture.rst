Natchez-FE architecture
=======================

Natchez-FE is a decoupled front end. A two-stage branch prediction unit writes
one fetch block per cycle into the fetch target queue (FTQ). The fetch side
reads the FTQ in order, translates each block in the ITLB, reads it from the
I-cache and passes it through predecode and a 6-wide decoder into the micro-op
queue, which hands up to six micro-ops per cycle to rename. A micro-op cache
(UOC) will supply resident blocks beside the decoder. The back end returns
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
nfe_bpu            s0 and s1 pipeline, micro-BTB, main BTB, bimodal base, return stack
nfe_tage           bimodal base built, tagged tables and folded history not built
nfe_ras_ind        return stack built, indirect table not built
nfe_ftq            built
nfe_ctrl           built, with commit-time training of BTB and bimodal base
nfe_itlb           built, PMP check not built
nfe_icache         built, parity not built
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
never predicted taken and is resolved by the back end.

Prediction
----------

Prediction takes two stages.

=========== =================================================================================
stage       work
=========== =================================================================================
s0          micro-BTB lookup of the registered block start, next start in the same cycle;
            FTQ write; BTB and bimodal index computed and their arrays read
s1          BTB tag compare, slot and counter select, return stack, final prediction;
            FTQ rewrite; override of s0 when the final next start differs
=========== =================================================================================

The micro-BTB has 32 fully associative entries in flops and gives zero-bubble
taken branches. It is written from every s1 override and never affects a final
prediction. The main BTB has 1,024 sets of four ways. Each entry holds a
20-bit tag, the fall-through point and two branch slots. Slot 0 holds a
conditional branch and slot 1 a branch of any kind. The bimodal base has one
table of 4,096 two-bit counters per slot. The return stack has 32 entries in a
circular buffer and overwrites its oldest entry when it overflows. The exact
prediction and training rules are given in the interface specification,
because the reference model reproduces every prediction.

Return-stack state advances only with final predictions. Each FTQ entry keeps
a snapshot of the stack pointer and top entry from before its block, and every
redirect restores the snapshot of the named entry and then applies the named
instruction if it executed.

The two single-cycle loops are the micro-BTB loop (tag match, target select,
next-start select) and the s1 override (macro clock-to-output, tag compare,
counter select, slot and target select, next-start select). The s1 override
has no adder, because the fall-through starts of s1 are computed in s0 from the
registered start. The micro-BTB loop has one, the sequential next start of s0,
which runs beside the tag match. The override also gates the s0 write, so its
path continues through the FTQ bypass to the enables of the I-cache data
macros. That path has not been timed.

Fetch target queue
------------------

The FTQ holds ``FTQ_DEPTH`` entries in flops, because it is written by s0 and
s1 and read by fetch, prefetch, repair and training in one cycle. Each entry
holds the block start, the final prediction, the return-stack snapshot, the
lookup metadata that training needs and the outcome of the last redirect that
named it.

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
Only the first fetch stage uses the start alone. Every later stage reads the
final end and target from the FTQ, so an override that changes a block already
in fetch is applied in flight.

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
with ASID and global bit. The fetch port and the prefetch port are answered in
the same cycle from flops. Only the fetch port sends misses to the L2 TLB, one
at a time. A walk outstanding at an SFENCE.VMA is not installed.

``nfe_icache`` is 32 KiB, 8-way, with 64 sets of 64-byte lines, virtually
indexed by address bits 11 to 6 and physically tagged. Tags and valid bits are
in flops, so FENCE.I clears every valid bit in one cycle. Data sits in one-port
macros, one per way and 32-byte half. Eight fill buffers read lines as AXI4
bursts of four 128-bit beats with the buffer index as ID. Buffers waiting to send
their read address take turns through a round-robin arbiter (``nfe_arb_rr``),
and blocks taken from the FTQ wait for the tag stage in a small FIFO
(``nfe_fifo``). The fetch-directed
prefetcher walks the prefetch pointer up to eight lines ahead of fetch. Every
replaced or invalidated line is reported with its set and way, for the
micro-op cache to keep inclusion.

Decode path
-----------

``nfe_align`` finds instruction boundaries across the 16 parcels of a block,
completes an instruction that straddles into the next block, and hands up to
six instructions per cycle to the decoder. It computes every direct target with
exact 41-bit Sklansky parallel-prefix adders, as in Section 3.2.2 of
"Approximate CPU Design for IoT End-Devices with Learning Capabilities" with
none of its approximation. It requests a predecode correction when a direct
jump or call was not predicted taken, when the predicted taken slot holds no
branch, when a direct target is wrong, and when a predicted taken block ends in
the middle of an instruction. The last case includes a block whose taken end
falls on the tail parcel of an instruction that began in the previous block.
That block is cut after the tail and falls through, so the correction names
offset 0.

The final prediction of each block is read from the FTQ when the block leaves
the I-cache tag stage and is held in a small queue beside the I-cache output
queue, so the predecode logic starts from flops. Lanes are ranked with a
parallel prefix count over the 16 parcels. A block takes one cycle per group of
six instructions, and a 32-bit instruction completed from the next block takes
a group of its own.

``nfe_align`` takes a block only together with the micro-op cache decision of
the same FTQ index and removes both in one cycle. A hit block leaves in one
cycle and delivers nothing of its own. Its first parcel, or its fault, only
completes a straddling instruction of the previous decoded block. While a
correction it raised is pending, or after a fault, ``nfe_align`` holds the next
block and its decision until the redirect, so a younger hit never streams ahead
of the correction. For each decoded block it reports whether the last
instruction continues in the next block in the cycle in which it removes the
block, and the micro-op cache holds the decision of the next block until then.

``nfe_decode`` decodes six instructions per cycle in two stages, expands RVC,
fuses LUI or AUIPC with a following ADDI to the same register, and turns
illegal encodings and fetch faults into fault micro-ops. Its second stage
advances only when the skid buffer ahead of the queue is ready, and that ready
is a flop, so the ready path into ``nfe_align`` and the I-cache starts at a
register.

Micro-op queue
--------------

``nfe_uopq`` holds 48 micro-ops in flops. It takes up to eight micro-ops per
cycle from one of its two inputs, admits blocks strictly in FTQ order, and
presents up to six per cycle packed from slot 0. A one-entry skid buffer
(``nfe_skid``) sits between the decoder and the queue. It passes a write through
while it is empty and registers the ready signal, so the ready path does not run
from the queue through decode and align into the I-cache, and it adds no cycle
to the redirect path.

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
its first micro-op and the parcel after its last one, and per-parcel masks of
micro-op starts, parcels that continue into the next one, the LUI or AUIPC
parcels of fused pairs, and branch ends with their kinds. It also holds the
I-cache way of the line of the window and, for a window in the second half of
a line whose last micro-op ends in the next line, the way of that line. The
I-cache sets follow from the window address. Lines of one window in one set
form one chain of disjoint parcel ranges, in any ways. A parity bit covers the
tag.

Micro-op data sits in one ``nfe_ram_1rw`` macro per bank and way, one row per
set of the bank, holding six micro-ops of 197 bits: everything that
``uop_t`` carries except the PC, offset, FTQ index, last flag and prediction,
which come from the window and the block, and the fault fields, because a
fault micro-op is never stored. Each micro-op has its own parity bit. The
macros are 64 rows deep, the shallowest shape that the wrapper maps, so at
``UOC_SETS`` 64 half of each macro is unused.

Pipeline
~~~~~~~~

============ ========================================================================
cycle        work
============ ========================================================================
lookup       tag compare of both windows of the block (``lookup.valid``), ways that
             a report or a line write touch in the same cycle are ignored
coverage     tag parity, chain masks, coverage test and cut for the two possible
             first instructions (the block start, and one parcel later after a
             straddling instruction), per micro-op the way and slot; data read of
             the matching ways when the block is next in line
decision     data parity of the micro-ops the block uses, decision to ``nfe_align``,
             and on a hit the first group of up to eight micro-ops to the queue
============ ========================================================================

A redirect therefore reaches the queue head in 5 cycles on a hit: registered
redirect (0), s0 (1), tag stage and lookup (2), coverage and data read (3),
decision and queue write (4), head (5). A block of more than eight micro-ops
takes a second cycle. The stream stage holds one block in registers, so the
data read of the next block runs while it waits for the queue. A hit decision
waits until that stage is empty or empties in the same cycle, so consecutive
hits leave at one block per cycle, and a hit waits behind older decoded blocks
without stopping the decisions of the misses before it.

Decisions are made in fetch order from the state of the previous block. After
a redirect or a taken block the first instruction is at the block start. After
a streamed block it follows that block's last micro-op, which the chain's
continuation mask gives, and ``dec_skip`` passes it to ``nfe_align``. After a
decoded fall-through block the block misses unless the straddle report of that
block says that its last instruction continues, in which case it is looked up
one parcel in. A block with a fault or whose lines a report names between its
lookup and its decision misses.

Build
~~~~~

A decoded block's record goes from the decision to a build record queue.
The build buffer collects the block's micro-ops from the decoder output, up to
sixteen, and after the last one writes its lines, one per cycle, first the
window of the block start and then the next one. The first line of a window
appends to the chain of that window when the chain holds the block's first
micro-op there or ends where it starts, skipping what the chain already holds,
and otherwise clears the chain and starts a new one. A chain never exceeds
three lines. A line goes to an invalid way first, then to ways in turn, never
to a way that a block between lookup and stream will read, and never to a
macro whose output a block still uses. A block that arrives while the buffer
is writing, that faulted, or whose lines were reported is delivered but not
built. A window ends before a fault, a page-crossing instruction, a fused pair
whose ADDI starts in the next window, a straddling tail in a line that its own
block did not read, and an unfused LUI or AUIPC that ends its block.

Errors and fences
~~~~~~~~~~~~~~~~~

A tag parity error invalidates every line of that window in the set and the
block misses. A data parity error found at the decision invalidates the
block's windows and the decision is a miss, so the block is decoded. Because
data parity is checked before the decision, no error is found after a hit.
FENCE.I clears every valid bit. SFENCE.VMA clears translated lines whose page
at their own level matches the address and whose ASID matches, keeping global
lines for a fence with an ASID, and clears every line when both operands are
x0. Every redirect drops the decision queue, the build records and the build
buffer. A predecode correction keeps a hit in the stream stage that was
decided before the corrected block, because it is older.

Fetch-side handshake
~~~~~~~~~~~~~~~~~~~~

The micro-op cache talks to the fetch path through three interfaces.

================================ =========================== ==============================================
interface                        direction                   contents
================================ =========================== ==============================================
``nfe_uoc_lookup_if``            ``nfe_icache`` to ``nfe_uoc`` every block in the cycle it leaves the I-cache
                                                             tag stage (``valid``), with its FTQ index,
                                                             start, final prediction, fault, translation
                                                             (translated, ASID, page level, global) and
                                                             the set and way of the one or two lines that
                                                             hold it
``nfe_uoc_align_if`` (``dec_*``) ``nfe_uoc`` to ``nfe_align`` the path of each looked-up block, in fetch
                                                             order: ``dec_hit`` (streamed by the micro-op
                                                             cache) and ``dec_skip`` (first parcel is the
                                                             tail of an instruction streamed with the
                                                             previous block); ``dec_pop`` takes it
``nfe_uoc_align_if`` (``str_*``) ``nfe_align`` to ``nfe_uoc`` for each decoded block, whether its last
                                                             instruction continues in the next block
``nfe_uop_wr_if`` (monitor)      decoder output              decoded micro-ops as the skid buffer accepts
                                                             them, which the build buffer collects
``nfe_uop_wr_if`` (producer)     ``nfe_uoc`` to ``nfe_uopq`` streamed micro-ops, up to eight per cycle
================================ =========================== ==============================================

Every block reaches ``nfe_align`` from the I-cache, hit or miss. ``nfe_align``
takes a block only together with the head decision of the same FTQ index and
pops both in one cycle. For a hit it delivers none of the block's micro-ops.
It uses the block's first parcel (or its fault) only to complete a 32-bit
instruction that began in the previous, decoded block, which then ends that
block. For a miss with ``dec_skip`` it treats the first parcel as the tail of
an instruction it never saw. The decision for a block may depend on the
straddle report of the previous decoded block, which ``nfe_align`` gives no
later than the cycle in which it pops that block, so the handshake cannot
deadlock. A block with a fault never hits. Every redirect empties the decision
queue, the build buffer and the stream output, because all of them hold blocks
younger than the named instruction. A predecode correction is the exception:
the stream stage keeps a hit that was decided before the corrected block.

Commit and training
-------------------

The commit port carries up to six retired micro-ops per cycle with their FTQ
index and a last-in-block flag. The training pointer takes one committed entry
per cycle. ``nfe_ctrl`` computes the new BTB entry and counters from the
entry's metadata, never from a new array read, and writes them exactly two
cycles later. Unchanged entries are not written. The arrays are banked by
block-start bits 6 to 5, so consecutive blocks rotate through the four banks,
and a write that meets a lookup of its bank wins while the lookup is launched
again in the next cycle.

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
UOC tag or data parity                 window invalidated, block decoded
PMP                                    not built yet
====================================== =========================================================

Memories and timing
-------------------

Arrays above 4,096 bits sit behind ``nfe_ram_1rw``, which has a behavioral
model for simulation and maps onto the ASAP7 one-port fakeram macros in
synthesis when ``NFE_ASAP7_MACROS`` is defined. The macros have no write mask,
so arrays are split by the fields that are written separately.

=================== ====================== ==========================
array               split                  macro
=================== ====================== ==========================
BTB                 4 ways x 4 banks       256 x 128
I-cache data        8 ways x 2 halves      64 x 256
UOC data            6 ways x 2 banks       64 x 256, 5 per macro
bimodal             2 slots x 4 banks      flops (1,024 x 2 each)
=================== ====================== ==========================

===================================================== ===============================================
path                                                  cycles after the registered redirect (cycle 0)
===================================================== ===============================================
s0 and FTQ write, fetch takes the block by bypass     1
ITLB, tag compare, data read                          2
way select                                            3
align                                                 4
decode                                                5 and 6
queue head                                            7
===================================================== ===============================================
