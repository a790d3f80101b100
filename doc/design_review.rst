Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review later worked further cases through
the plan. Each finding is listed with its failing case, its severity, the fix
taken into the plan, and the test or run that covers it. Top-level runs are the
lines of ``dv/tests/cases/top_runs.txt`` and are run by ``make test``. A row
whose part is not built says so, and its test is planned rather than run.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - A block is cut short by a trap at its first instruction or by a
       mispredict whose last delivered micro-op was flushed, or it holds no
       micro-op. No flagged micro-op commits, the FTQ fills and prediction stops.
     - hang
     - Commit passes an entry on a flagged micro-op, on a younger entry's
       commit, or when an exception or interrupt redirect names it. The back
       end flags the instruction of a mispredict, fence or context-change
       redirect. Empty blocks are reported to the queue as written.
     - ``exception_interrupt_block_start`` with interrupts and debug halts,
       ``one_parcel_block_page_end``, random programs with mispredicts, and the
       progress assertions of ``nfe_ftq_chk``
   * - R2
     - A straddling instruction meets a switch between stream and build mode.
     - corruption, hang
     - The UOC passes the first-instruction offset of the next block to
       ``nfe_align``, a fall-through successor of a decoded block is decoded,
       and build switches to stream only at a taken target or a redirect.
     - not built (micro-op cache), planned directed test of each switch at a
       straddling instruction with ``UOC_SETS`` 16
   * - R3
     - An override lengthens a block after fetch took it, and its tail in the
       next line is never read.
     - corruption
     - The first fetch stage uses the block start only. Later stages read the
       final end from the FTQ, whose read ports bypass the s1 rewrite of the
       same cycle.
     - ``override_lengthens_line_cross``, a block crossing a line whose
       taken branch flips direction phase by phase, random programs, and the
       offset-contiguity assertion of ``nfe_align_chk``
   * - R4
     - A taken 32-bit branch starts at parcel 15 or at the page end and would
       be cut by its block.
     - corruption, wrong prediction
     - Such a branch is never a slot. Training sets the fall-through point
       before it. A branch straddling a page is never predicted taken.
     - ``loop_backedge_parcel15``, ``branch_straddle_page``, and the training
       cases of the prediction model's own test
   * - R5
     - Wrong-path history bits overwrite bits that a repair needs.
     - wrong prediction state
     - The history buffer is 512 bits for a 256-bit history.
     - not built (global history and tagged tables)
   * - R6
     - Six commits per cycle pass several short blocks while training takes
       one per cycle.
     - wrong prediction state
     - A training pointer takes one committed entry per cycle, and an entry is
       freed only after training read it.
     - ``tight_loop_stall`` at ready 20 and at ready 100 with long resolve,
       with the prediction model checking every write
   * - R7
     - A write to satp or PMP, or an xRET, changes what younger blocks may
       fetch without a refetch.
     - corruption
     - Context-change redirect from the back end.
     - ``context_change`` (satp, xRET); ``pmp_execute_removed`` fails because
       the PMP check is not built (known issue)
   * - R8
     - A UOC window ends with an instruction crossing into a page or line that
       is later unmapped or evicted.
     - corruption
     - Windows never hold a page-crossing instruction, and a window whose last
       instruction crosses a line records both lines.
     - not built (micro-op cache); the inclusion models of ``make model``
   * - R9
     - FTQ arrays on one-port macros halve the prediction rate.
     - target missed
     - The FTQ is built from flops.
     - ``bb8`` and ``bb4`` delivery runs; their rates miss the targets while
       the micro-op cache is not built (known issue)
   * - R10
     - TAGE and indirect results final in a third stage cost two bubbles per
       BTB-only taken branch.
     - target missed
     - Indices are hashed in s0 and every result is final in s1.
     - prediction bubbles printed by every top-level run: main-BTB taken
       blocks cost 1.0 (max 1) and micro-BTB taken blocks 0; TAGE tagged tables
       not built
   * - R11
     - Chains built from each entry offset fragment the UOC.
     - target missed
     - Lookups hit at any micro-op boundary of a chain, and builds append.
     - not built (micro-op cache)
   * - R12
     - The UOC hit needs the final end before it is known.
     - target missed
     - The end is final in s1, and the coverage test gates the queue write.
     - not built (micro-op cache)
   * - R13
     - Every training write meets a lookup and costs a bubble.
     - target missed
     - Unchanged entries are not written, arrays are banked four ways by
       block-start bits 6 to 5, and a colliding lookup is replayed. Banking by
       bits 2 to 1 first put every aligned block in one bank, and 147 of 149
       training writes replayed a lookup in ``uoc_half``.
     - replayed lookups printed by every top-level run (3 of 149 writes in
       ``uoc_half`` after the change), bank replay in ``dv/tb/bpu``; no stall
       event counts replays (known issue)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - A block streamed from the UOC skips the predecode check that its
       predicted taken slot holds a branch, so a stale BTB entry of another
       address space sends a non-branch down a wrong path that no back end
       detects.
     - corruption
     - A UOC hit also needs the predicted taken slot to match a stored branch
       of the same kind and end. Otherwise the block is decoded and
       ``nfe_align`` corrects it.
     - not built (micro-op cache); rule in the architecture chapter. The
       harness back end redirects at any wrong-path micro-op, which a real core
       cannot, so this needs a directed test when the UOC is built.
   * - S2
     - A block ends between a cached fused LUI and ADDI, and the ADDI is
       delivered twice.
     - corruption
     - A block whose final end falls inside a fused micro-op misses in the UOC.
     - not built (micro-op cache); rule in the architecture chapter
   * - S3
     - A stale taken prediction ends a block on the first parcel of a 32-bit
       instruction, which would be joined with bytes from the branch target.
     - corruption
     - ``nfe_align`` corrects such a block to fall through, keeps the first
       parcel and completes the instruction from the sequential block.
     - ``stale_taken_straddle``
   * - S4
     - A loop of more than 32 taken blocks outgrows the micro-BTB, and every
       main-BTB hit costs a bubble, which misses both delivery targets.
     - target missed
     - Not fixed. A successor prediction read with each BTB entry would remove
       the bubble.
     - ``uoc_half`` (144 taken blocks) measures it; still open (known issue)
   * - S5
     - A page-crossing instruction in a loop keeps every later block of the
       loop out of the UOC.
     - target missed
     - After a decoded block that completes a straddling instruction, the next
       block is looked up at the offset where that instruction ends.
     - not built (micro-op cache); rule in the architecture chapter
