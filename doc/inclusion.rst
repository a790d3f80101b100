Micro-op cache inclusion
========================

The micro-op cache (nfe_uoc) is kept a subset of the I-cache. Every UOC
window names the I-cache set and way of each line its bytes came from, and
every event that removes a line from the I-cache removes the windows that name
it in the same cycle. Builds are checked against the same events from the
cycle of their I-cache read to the cycle of their last line write. Two Murphi
models check these rules at the smallest size at which requests collide. This
chapter gives the rules that the RTL must follow, what the models cover, and
the cases they found.

Invalidation rules
------------------

An I-cache line is named by its set and way. A window names the line of its
first byte, and also the next line when its last micro-op has bytes there.
The table gives the effect of each event in the cycle in which it happens.

.. list-table::
   :header-rows: 1
   :widths: 20 20 25 20 15

   * - Event
     - I-cache
     - UOC windows
     - Builds in flight
     - Fill buffers
   * - fill install into a valid way
     - old line replaced
     - every window naming the old line is invalidated
     - every build naming the old line is dropped
     - buffer freed
   * - I-cache tag or data parity error
     - line invalidated
     - every window naming the line is invalidated
     - every build naming the line is dropped
     - no change
   * - FENCE.I
     - every valid bit cleared
     - every window invalidated
     - every build dropped
     - busy buffers marked discard, kept busy
   * - SFENCE.VMA
     - no change
     - windows whose ASID matches and whose address lies in the fenced page at the window's page level
     - every build dropped
     - no change
   * - UOC tag or data parity error
     - no change
     - that window invalidated
     - no change
     - no change
   * - redirect of any cause
     - no change
     - no change
     - every build dropped
     - no change

A fill install into an invalid way reports nothing. A completed fill may wait
in its buffer in the cycles after a redirect (Natchez-FE architecture,
section Translation and the I-cache). The install, its tag write
and its report then happen together in the cycle in which the line is
written, as without the wait, and a waiting line is in neither cache, so the
rules above are unchanged. An SFENCE.VMA without an
address matches every address, and one without an ASID matches every ASID, as
the privileged architecture defines.

A busy fill buffer is never freed by FENCE.I. It keeps its AXI ID until the
last R beat arrives and then installs nothing. A miss to the same line after
the fence does not wait for a discarded buffer and may take another one. A
fill issued in the cycle of a FENCE.I is also marked discard.

Builds
------

A build records, at the lookup of its block in the I-cache tag stage, the set
and way of the line that holds the block's first byte and, when the block
crosses into the next line, the set and way of that line. The record follows
the block through the decision queue and, for a decoded block, through the
build record queue to the build buffer. A window records the line of its first
byte (way_a). A window in the second half of a line whose last micro-op has
bytes in the next line records that line too (way_b). Within one block this
is the lookup's second line. A 32-bit instruction or fused pair whose tail lies
in another line beyond the end of its own block is not stored, because the
block's lookup did not read that line, and the window ends before it. A window
never holds an instruction that crosses a 4 KiB boundary. It ends before that
instruction, which is decoded through the decode path every time.

Every invalidation report is compared with every recorded line of every block
in flight: in the coverage stage, in the decision queue, in the build record
queue and in the write buffer and the collect buffer of the build buffer. A match drops the build, and the block still
flows to the micro-op queue through the decode path. A dropped build writes no
further UOC line. A line that it wrote before the report names every I-cache
line its bytes came from, so the same report removes it when needed.

A build write into a window that already holds a chain (an append, or a
rebuild of a decoded fall-through block) names the same I-cache way as the
chain. This follows from the rules above and needs no check in the RTL. The
bound checker asserts it at every tag compare: a matching window names the
ways that the block's own lookup reports.

An append that fills the chain's last line rewrites that line with micro-ops
of both blocks. Both sets of bytes lie in the window's own I-cache line, and a
line whose last micro-op ends in the next I-cache line has no free slot, so
the rewritten line names the lines that the micro-ops of each block came
from, and any report of either block's bytes removes it. The bound checker
asserts that a fill keeps the way of the line it rewrites. The fill reads the
old micro-ops two cycles before the write and registers them in the cycle
between. A report of the block's lines in the read cycle or the cycle after
ends the build, and one in the write cycle drops the write. A report of the
old line alone in those cycles cannot occur without a report of the
block's line, because they are the same I-cache line.

A UOC lookup hits only when the block's final end is a micro-op boundary of
the chain or the first parcel of a 32-bit instruction that straddles into the
next block. A block that ends inside the LUI or AUIPC of a cached fused pair
therefore misses. An unfused LUI or AUIPC that ends its block is not stored,
because the next block may hold the ADDI that a longer block would fuse with
it.

Same-cycle ordering
-------------------

The tags and valid bits of both caches are flops, so every lookup and compare
in a cycle sees the values from the start of the cycle. The table gives the
outcome when two requests meet on one line, way or macro in one cycle. The
interface chapter gives the same outcomes at the ports of the unit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - report of way w and the lookup of a block whose lines include way w
     - the block's record is dropped at once, the block cannot hit and is decoded but not built
   * - report of way w and the lookup of a block that matches a window naming way w
     - the window is cleared and the compare ignores it, so the block misses
   * - fill write into way w and the fetch read of way w
     - the fill write wins and the read is replayed in the next cycle (I-cache)
   * - completed fill and the fetch reads of the four cycles after a redirect
     - the line stays in its fill buffer while no demand miss waits, four cycles in a row at most but always in the cycle after a redirect, and is installed with its report in a later cycle (I-cache)
   * - report of way w and a build line write that names way w
     - the line is written with its valid bit clear, and the build is dropped
   * - FENCE.I or SFENCE.VMA and a build line write
     - the fence wins and nothing is written
   * - any other redirect except a predecode correction, and a build line write
     - the line is written, and the rest of the build is dropped
   * - FENCE.I and a fill install
     - the install is discarded (I-cache)
   * - build line write into UOC way u and a tag compare in its set
     - the compare ignores way u, so the block does not hit the new line
   * - build line write into UOC way u and a data read of way u
     - the read keeps the macro, and the write waits
   * - build line write and a way that a block in flight will read
     - the write takes another way, or waits while every usable way is locked
   * - report that names a window between its tag compare and the decision
     - the decision is a miss
   * - report that names a window after the decision
     - the hit completes, because replacement and parity leave the data unchanged
   * - any redirect after the decision
     - the block in the stream stage is dropped, unless the redirect is a predecode correction of a block decoded after it

The inclusion property is therefore stated at the decision. A block that hits
reads a window whose lines have not been reported since the block's own
lookup, and a micro-op that reaches the queue was read from such a window.

Models
------

Both models are in dv/model and are run by ``make model``, which calls
dv/model/run.sh. The script builds each model with rumur, compiles the
verifier with ``cc -O2 -mcx16``, runs it, and fails unless the verifier
exits with status 0 and reports that no error was found.

The message model (nfe_incl_msg.m) treats every event as one atomic step in
any order. The pipeline model (nfe_incl_pipe.m) is clocked. One rule is one
cycle, and its parameters are the inputs of that cycle: at most one I-cache
event (install of either line into either way, or a parity error), one
control event (redirect, FENCE.I or SFENCE.VMA) or a new block, a queue-full
hold, and the UOC replacement choice. Stores are separate steps in both
models. Neither model ties an install to the cycle in which its data arrived,
so a fill that waits in its buffer after a redirect adds no case to them, and
they were not changed for that wait.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Item
     - nfe_incl_msg
     - nfe_incl_pipe
   * - I-cache
     - 1 set, 2 ways
     - 1 set, 2 ways
   * - memory
     - 2 adjacent lines
     - 2 adjacent lines in one page
   * - UOC
     - 1 set, 2 ways, one record per window
     - 1 set, 2 ways, tags and data separate
   * - translation
     - 2 ASIDs, one mapping both lines in one 4 KiB page, one with a page boundary between them
     - 1 ASID, SFENCE.VMA of everything
   * - fill buffers
     - 2, with AXI request and response messages
     - none, an install is one input
   * - builds
     - 1 in flight, 1 or 2 line writes
     - fetch stage, 3 decode stages, build buffer with 2 line writes
   * - lookups
     - atomic, with a block end inside a fused pair
     - tag compare, then data read one cycle later

Ghost state gives each copy of a line (I-cache line, fill data, window, build)
a contents version and each window and build a translation epoch. Both are
relative. A store sets the version of every existing copy of its line to old,
and an SFENCE.VMA sets the epoch of every copy it covers to fenced. One store
per line is allowed between two FENCE.I, which keeps a one-bit version exact.
Scalarsets make the ways and fill buffers symmetric.

Both models check these properties:

* every valid window names valid I-cache lines holding the same contents
  version (inclusion)
* no valid window carries a fenced translation epoch
* every build in flight still names valid lines of its own contents and epoch
* the I-cache holds no old contents once no store is waiting for a FENCE.I
* a lookup never delivers a window that is old or fenced, nor (pipeline
  model) the micro-ops of another window
* one chain per window, and (message model) no window crosses a page
* from every state the fill buffers and the build drain (message model), and
  the fetch stage, decode stages and build buffer drain (pipeline model),
  checked as rumur liveness properties, with rumur's default deadlock check

The models leave out the following:

* more than one set in either cache, and UOC sets that differ from I-cache
  sets
* chains longer than two line writes, and the even and odd UOC banks
* synonyms within one ASID, global mappings, and the page level as a separate
  field (the level follows from the ASID in the message model)
* the ITLB, PMP and permission faults, and fetch faults on a second page
* two I-cache reports in one cycle (the RTL must accept both and OR their
  matches)
* in the pipeline model, fill buffers and stale fills (the message model
  covers them), SFENCE.VMA by address or ASID, UOC parity errors, and the
  align and decode 1 and 2 stages as separate stages
* the order of micro-ops in the queue and the stream and build mode switch
  of the straddling-instruction rule, which are checked by the top-level
  tests

The pipeline model was first written with all four decode stages. Without its
liveness property it passed 6.5 million states in 600 s without finishing, so
the align and decode stages were folded into one. A third stage stands for the
register in which the build buffer takes each decoded group. Every decode
stage carries the same record and applies the same drop check, so the folded
model still has a build in each of the fetch stage, three decode stages and
the build buffer at once.

Results
-------

Measured by ``make model`` (dv/model/run.sh). Times are wall clock for the
verifier alone. The message model ran with 8 threads. The pipeline model, with
its third decode stage, ran on one core (``taskset``) beside other jobs, so
its time is not comparable with the 68 s that it took with two stages and 8
threads.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - nfe_incl_msg
     - 51,929
     - 1,087,088
     - 5 s
     - no error
   * - nfe_incl_pipe
     - 286,818
     - 22,836,121
     - 573 s
     - no error

Decisions
---------

These points are not fixed by the architecture. The models were written with
the choice given, and the RTL must follow it.

* A report is compared with the record that the fetch read makes in the same
  cycle, not only with registered records.
* A window whose last instruction or fused pair reaches into the next line
  records that line's way at the tail read, and the tail read is compared with
  reports in its own cycle as well.
* A report and a build line write to the same window in one cycle leave the
  window invalid.
* FENCE.I keeps busy fill buffers busy until their last beat, and a fill
  issued in the fence cycle is discarded.
* A miss waits for a busy buffer of its line only while that buffer is not
  marked discard.
* A redirect of any cause drops every build, including the build buffer. The
  models show that inclusion does not need this for a plain redirect, but it
  removes partial windows of truncated blocks. The line write in the cycle of
  a plain redirect still takes place, because the build buffer writes only
  whole blocks.
* A tag compare ignores a UOC way that the build buffer writes in the same
  cycle.
* A stream data read keeps its UOC macro over a build write, which waits one
  cycle.
* An invalidation after the tag compare does not cancel the hit. Only fences
  and redirects do. The RTL is stricter: a report that names a block's lines
  before its decision turns the decision into a miss, and only a report after
  the decision lets the hit complete.
* A block that the build buffer cannot take, because the buffer is still
  writing, is delivered but not built. The decode path never stalls for the
  build buffer.
* The queue-space check for the stream path is made at the tag compare, so a
  hit never stalls between the compare and the queue write. The RTL differs:
  the stream stage holds one block in registers, a hit decision waits until
  that stage is empty or empties in the same cycle, and the stage waits for
  the queue. The models do not cover queue
  space, so this does not change their results.
* The UOC replacement may take a valid way while another is free. The models
  allow either, so the RTL may use any policy. The RTL takes an invalid way
  first, then ways in turn, and never a way that a block in flight will read.
* A build that finds a chain of its window appends a line in another way when
  the chain holds the build's first micro-op or ends where it starts.
  Otherwise it clears the chain and writes a new one.

Formal proof
------------

``dv/formal/uoc.sby`` runs a bounded SymbiYosys proof (``smtbmc`` with yices)
of the tag array, the decision stage and the build buffer of ``nfe_uoc`` at
``UOC_SETS`` 16 and two ways. The data macros and the stream stage are left
out, and their outputs are free inputs, because no inclusion property depends
on micro-op data. Every other input is free, apart from reset in the first
cycle. A ghost in ``dv/formal/nfe_uoc_formal_top.sv`` numbers lookups in order
and remembers, per block, whether a report has named one of its lines since
the lookup. The proof checks three properties:

* in the cycle after a report, no valid line names the reported I-cache line
  (and none is valid after an invalidate-all report)
* no hit decision is given for a block whose lines were reported since its
  lookup
* no build writes a line for a block whose lines were reported since its
  lookup

The proof is bounded at a depth of 8 cycles from reset, which takes under a
minute. A depth of 12, tried at six ways, had not finished step 9 after 7
minutes. The same properties are concurrent assertions of the bound checker
``dv/checkers/nfe_uoc_chk.sv``, which runs in every simulation of the unit
testbench and of the top-level harness.

Counterexamples
---------------

Each rule above was checked for need by weakening it in a copy of a model.
Every weakening in the table gave a counterexample, and each one is a test
case for the UOC test plan. The trace column gives the shortest trace that
rumur printed, with unrelated steps left out.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Test case
     - Rule weakened
     - Sequence and expected result
   * - uoc_incl_cross_line_evict
     - report ignores a window's second way
     - Build a window of line A whose last 32-bit instruction crosses into line B, then raise a parity error on line B. The window must be invalid, and the next block at that window must miss.
   * - uoc_incl_cross_line_build_drop
     - build ignores its second way
     - Start a build of a window that crosses from line A into line B, and invalidate line B before the build's last write. No window is written.
   * - uoc_incl_page_cross_window
     - page-crossing instruction kept in a window
     - Line A is the last line of a 4 KiB page. Run a block whose last 32-bit instruction crosses into the next page, then SFENCE.VMA by an address in the second page. The window must end before that instruction, so no micro-op of it is streamed after the fence.
   * - uoc_incl_sfence_page_other_line
     - SFENCE.VMA matched by line, not by page
     - Build a window of line A, then SFENCE.VMA by an address in line B of the same page. The window must be invalid.
   * - uoc_incl_build_parity_drop
     - build not dropped by a report
     - Read line A for a build, raise a parity error on line A before the build writes. No window is written, and the next block at that window misses.
   * - uoc_incl_fence_i_during_build
     - FENCE.I keeps the build
     - Store into line A, start a build of line A, then FENCE.I before the build writes. No window is written, and the block after the fence delivers the new bytes.
   * - uoc_incl_sfence_during_build
     - SFENCE.VMA keeps the build
     - Start a build, SFENCE.VMA before its write. No window is written.
   * - icache_fence_i_fill_in_flight
     - FENCE.I frees busy fill buffers
     - Issue a fill, FENCE.I before its R beats, then miss on another line. The new miss must not take the old buffer's ID, and the old response installs nothing.
   * - icache_fence_i_discards_fill
     - FENCE.I keeps fills in flight
     - Issue a fill of line A, store into line A, FENCE.I, then let the fill return with the old bytes. Nothing is installed, and the next fetch of line A misses and returns the new bytes.
   * - uoc_fused_pair_block_end
     - lookup hits a chain cut inside a fused pair
     - Cache a window that ends in a LUI and ADDI pair, then fetch a block that ends between them. The block must miss.
   * - uoc_build_report_in_read_cycle
     - report ignores the record made in its own cycle
     - Raise a parity error on way w in the same cycle as the fetch read of way w for a missing block. The block is decoded, and no window names way w.
   * - uoc_build_report_in_tail_read_cycle
     - same, for the tail read
     - Fetch a block that crosses from line A into line B, and invalidate line B in the cycle of the tail read. No window is written.
   * - uoc_build_report_while_tail_waits
     - fetch-stage record not compared
     - Fetch a block that crosses into a line that misses. While the tail waits for its fill, invalidate line A. No window is written.
   * - uoc_build_tail_way_in_decode
     - decode stages ignore the second way
     - While a crossing build is in decode, invalidate its second line. No window is written.
   * - uoc_build_report_meets_write
     - a build line write wins over a report in the same cycle
     - Replace line A in the cycle in which the build buffer writes a window of line A. The window must be invalid after that cycle.
   * - uoc_fence_drops_build_buffer
     - FENCE.I or SFENCE.VMA keeps the build buffer
     - FENCE.I while the build buffer holds a window between its two line writes. No line is written after the fence.
   * - uoc_evict_meets_tag_compare
     - tag compare hits a way written in the same cycle
     - Have the build buffer evict the window of line A in the cycle in which a block of line A compares tags. The block must not stream the new window's micro-ops.

Every case above whose name starts with ``uoc_`` is a directed case of the
micro-op cache testbench (``dv/tb/uoc``, ``make tb-uoc``), run at ``UOC_SETS``
64 and 16, except ``uoc_evict_meets_tag_compare``, for which no directed case
was written. The random runs of the same testbench reach that collision, and
the compare ignores a way written in the same cycle. The testbench drives the
I-cache reports itself, so a parity error on a line is a report of that line.
Each case checks the decision of every block it names, a miss or a hit, and
every streamed micro-op against the testbench's decoder. The two ``icache_``
cases belong to the I-cache testbench.

Three weakenings gave no counterexample at these sizes. Replaying a fetch read
that meets a fill write into its way is not needed for inclusion, because the
report of that install already drops the build. A plain redirect that keeps
the build buffer is safe. An install that finds its line already present
cannot happen in the message model, because a miss never issues while a live
buffer holds its line. The RTL keeps all three rules, which the architecture
states for other reasons.
