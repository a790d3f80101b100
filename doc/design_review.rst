Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review later worked further cases through
the plan, and two later reviews covered the successor table, the micro-op
cache rules and the fetch-side handshake. Each finding is listed with its
failing case, its severity, the fix taken into the plan, and the test or run
that covers it. Top-level runs are the lines of ``dv/tests/cases/top_runs.txt``
and are run by ``make test``.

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
     - ``uoc_switch_straddle`` (top level and the ``UOC_SETS`` sweep), the
       decision handshake assertions of ``nfe_align_chk``, straddle cases of
       ``tb-uoc``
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
     - ``history_long_wrong_path`` and the long-resolve random runs of the
       ``FTQ_DEPTH`` 64 and ``TAGE_TABLES`` 8 sweep builds, with the monitor
       comparing the repaired history, folded registers and return stack after
       every redirect; the fold-against-buffer assertion of ``nfe_tage_hist_chk``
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
     - ``context_change`` (satp, xRET), ``pmp_execute_removed``,
       ``pmp_uoc_modes``
   * - R8
     - A UOC window ends with an instruction crossing into a page or line that
       is later unmapped or evicted.
     - corruption
     - Windows never hold a page-crossing instruction, and a window whose last
       instruction crosses a line records both lines.
     - ``uoc_straddle_page_fault_warm``, ``uoc_straddle_line_evict``, the
       inclusion cases of ``tb-uoc``, the bounded inclusion proof ``uoc.sby``
       and the inclusion assertions of ``nfe_uoc_chk``
   * - R9
     - FTQ arrays on one-port macros halve the prediction rate.
     - target missed
     - The FTQ is built from flops.
     - ``bb8`` and ``bb4`` delivery runs with ``--expect-delivery``
   * - R10
     - TAGE and indirect results final in a third stage cost two bubbles per
       BTB-only taken branch.
     - target missed
     - Indices are hashed in s0 and every result is final in s1.
     - prediction bubbles printed by every top-level run, split by whether
       TAGE gave the direction: main-BTB taken blocks cost 1.0 (max 1) and
       micro-BTB taken blocks 0 (calltree)
   * - R11
     - Chains built from each entry offset fragment the UOC.
     - target missed
     - Lookups hit at any micro-op boundary of a chain, and builds append.
     - hit rate printed by every run and checked by ``--expect-hit-rate 95``
       on ``uoc_half``, ``uoc_half_b8_offsets`` and ``uoc_half_b4_offsets``
       (target missed, known issue)
   * - R12
     - The UOC hit needs the final end before it is known.
     - target missed
     - The end is final in s1, and the coverage test gates the queue write.
     - redirect latency printed by every run for redirects whose first block
       hits in the UOC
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
     - ``uoc_stale_slot_asid``, with the back end redirecting only for events
       a real core detects (R16)
   * - S2
     - A block ends between a cached fused LUI and ADDI, and the ADDI is
       delivered twice.
     - corruption
     - A block whose final end falls inside a fused micro-op misses in the UOC.
     - ``uoc_fused_end_asid``, fused-pair cases of ``tb-uoc``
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
     - A successor table of 2,048 entries in 4 ways beside the main BTB gives
       s0 the next start of a block whose predecessor it has seen.
     - ``succ_chain``, ``succ_chain_576``, ``succ_chain_cond``, ``bb4_128``,
       ``bb8_128``, ``bb4_200`` and ``bb4_576`` print successor hits and
       delivery; ``tb-succ``
   * - S5
     - A page-crossing instruction in a loop keeps every later block of the
       loop out of the UOC.
     - target missed
     - After a decoded block that completes a straddling instruction, the next
       block is looked up at the offset where that instruction ends.
     - ``uoc_page_cross_loop``

Review of the successor table and the micro-op cache rules
----------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R14
     - A decoded block ends with a page-crossing instruction and its successor
       hits past it, so nothing completes the instruction. Taking the tail
       from the I-cache instead would miss a PMP change on the second page.
       S1 could also accept a stale slot on a straddler's tail.
     - hang, corruption
     - On such a hit the successor still goes through the I-cache,
       translation and PMP to ``nfe_align``, which completes the instruction
       or gives it the fault. S1 counts only branches at or after the first
       instruction, and a block whose end lies before it misses.
     - ``uoc_page_cross_loop``, ``pmp_second_page_warm``,
       ``uoc_stale_slot_straddle_tail``
   * - R15
     - Each override squashes the block in s0, so successor data is never
       used after one, and a long loop pays a bubble per block.
     - target missed
     - The successor entry of the block in s1 is held, and the restarted block
       takes its next start from it.
     - ``bb4_128``, ``bb8_128`` and ``bb4_128_mispredict`` with successor hits
       printed; held-entry phase of ``tb-succ``
   * - R16
     - A stream check that fails every legal trap and xRET.
     - false failure
     - The check applies only where Spike's next PC is the fall-through or
       branch target, and the back end redirects only for events a real core
       detects.
     - every top-level run; a deliberate test bug on a copy (``nfe_align``
       setting every micro-op's predicted next PC to the block's) fails all 33
       runs that were runnable then. S1's stale slot with its rule removed
       does not fail the check, because the streamed micro-op carries the
       taken prediction and a real back end repairs it as a mispredict.
   * - R17
     - A successor write that meets a lookup of its bank is dropped, and the
       collision recurs every iteration.
     - target missed
     - Writes wait in a four-entry buffer that lookups also read. When the
       buffer is full its oldest write takes the bank, and that lookup gets no
       hint, which costs at most the bubble a replay would.
     - ``succ_chain`` (200 blocks) with successor hits printed, buffer phases
       of ``tb-succ``
   * - R18
     - A direct-mapped 1,024-entry successor table leaves much of a 576-block
       loop in conflicting entries.
     - target missed
     - 2,048 entries in 4 ways.
     - ``bb4_576``, ``succ_chain_576``

Review of the fetch-side handshake and the history repair
---------------------------------------------------------

This review covered the handshake between the I-cache, ``nfe_align`` and the
micro-op cache, the history repair and the successor table, after they were
specified and before they were merged.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - T1
     - A predecode correction at block k empties the micro-op cache's stream
       stage, which may still hold an older streamed block k - 1 waiting for
       its turn behind a decoded block, and the queue waits for k - 1 forever.
     - hang
     - A predecode correction keeps streamed blocks older than the corrected
       one. Back-end redirects empty everything.
     - predecode-correction traffic of ``tb-uoc``, random top-level programs
   * - T2
     - A lookup still inside the micro-op cache when a redirect is applied
       produces a decision for an FTQ index that the redirect reuses at once.
     - corruption
     - Every redirect empties the lookup pipeline as well as the decision and
       stream queues.
     - redirect traffic of ``tb-uoc``, random top-level programs with
       interrupts and halts
   * - T3
     - A line-crossing block needs two I-cache reads, which caps streaming
       loops below both delivery targets.
     - none
     - No change. One launch reads the second half of a line and the first
       half of the next line from separate macros and compares both tag rows.
     - ``bb4`` and ``bb8`` delivery runs
   * - T4
     - A block whose lookup is replayed reaches the tag stage before its final
       prediction.
     - none
     - No change. s0 writes the FTQ only in the cycle in which its lookup is
       launched, so the final prediction is always there by the tag stage.
     - every top-level run
   * - T5
     - The successor entry carries no history update, so every hinted block is
       overridden once the tagged tables are in.
     - target missed
     - The entry, its write buffer and the held entry carry the history
       update, which drives the s0 history like the micro-BTB's.
     - ``succ_chain_cond`` (overrides fall from 8,381 to 300)
   * - T6
     - The fields of a predecode correction, which repair and training use,
       were not specified.
     - wrong prediction state
     - The interface chapter lists the offset, kind, taken bit and target of
       each correction.
     - every run with the prediction model, which takes the applied fields
       from the redirect observation point
   * - T7
     - Streamed blocks already decided as hits follow a fault micro-op into
       the queue.
     - false failure
     - ``nfe_align`` holds the next block and its decision while a correction
       is pending or after a fault, so nothing younger is popped until the
       redirect.
     - random programs with illegal instructions; no dedicated directed test
       (known issue)

Review of the register-file macros and the smaller micro-op cache tag store
---------------------------------------------------------------------------

Moving the bimodal base, the tagged tables, the per-parcel line metadata of
the micro-op cache and the training-only metadata of the FTQ into 1R1W
register files, and the capacity rule of the micro-op cache, were reviewed
once. The bimodal base, the tagged tables, the training metadata of the FTQ
and the per-parcel line metadata of the micro-op cache are built
(``nfe_ram_1r1w``). The other findings name the run that must cover them once
their part is built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R19
     - The build reads the instruction-start bits of its target set to decide
       an append. With those bits in a register file whose read port serves
       the lookup, a block entering a built window at parcel 8 cannot see
       start 8, builds a new chain that replaces the old one, and the old
       block misses on every pass.
     - target missed
     - The instruction-start bits stay in flops with the compare fields. Only
       the bits that the coverage test alone reads move to register files.
     - bench case ``uoc_meta_write_meets_lookup``, in which a block entering
       a built window mid-chain appends and both blocks hit on the next pass;
       no top-level run yet
   * - R20
     - An append takes new ways, so a window built by two blocks holds its 8
       micro-ops in three lines. A straight loop of 1,152 32-bit instructions
       whose head sits at byte 4 of a window needs 432 lines of 384 and
       cannot exceed about 89% hits.
     - target missed
     - An append fills the free slots of the chain's last line before it takes
       a new way, rewriting that line whole.
     - bench cases ``uoc_append_fills_last_line``,
       ``uoc_append_fill_then_new_lines`` and
       ``uoc_append_fill_keeps_own_lines``; the straight loop is the kernel
       ``uoc_half_straight_head4`` with ``--expect-hit-rate 95``, which
       reaches 38.23% (7.40% before the fill) and is listed as a known
       failure, and the RVC-dense kernel ``uoc_half_rvc_fused`` reaches
       97.45%
   * - R21
     - A draft counted capacity in lines as the design stores code, which
       would have excused code entered at random offsets from the 95% target.
     - target dropped
     - The rule was withdrawn. Half the capacity is 1,152 micro-ops for every
       kernel, entry offsets included.
     - ``uoc_half_b4_offsets`` and ``uoc_half_b8_offsets`` with
       ``--expect-hit-rate 95``, both listed as known failures
   * - R22
     - After an exception at the first instruction of entry T, commit passes
       T at once. Training, caught up, reads T+1 one cycle ahead while s0 is
       writing T+1, gets the previous lap's metadata, and trains the arrays
       from another block's old contents.
     - wrong prediction state
     - Training reads, in every cycle, the row of the entry that its pointer
       will hold in the next cycle, so a waiting pointer reads again and no
       entry is read before s1 has written it.
     - ``a_train_meta_fresh`` in ``nfe_ftq_chk`` and the ``trap_block_starts``
       runs of ``make test`` (more than 350 block-start traps with training
       caught up in each, prediction model on). With the read moved one entry
       ahead on a copy of the design, the assertion fired and, with
       assertions off, the prediction model reported a missing training
       write in ``exception_interrupt_block_start``

Review of the timing structure
------------------------------

The rules that cut the path from the micro-op cache decision through
``nfe_align`` back into the decision stage (registered unit boundaries, the
registered decision, credit admission into the micro-op queue, the fetch
replay on a data parity error) and the fall-through rule for the micro-op
cache (R23) were reviewed once by one reviewer with the requirements and the
plan. Each finding was checked and the plan changed as stated.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R23
     - After a decoded block, every fall-through successor goes to the
       decoder until the next taken branch, so a straight loop that misses
       once decodes the rest of its pass (38.23% hits on
       ``uoc_half_straight_head4``).
     - target missed
     - A fall-through successor of a decoded block waits for the report of
       where the decoded block's last instruction ends, is looked up at that
       offset, and streams on a hit.
     - not built; ``uoc_half_straight_head4`` with ``--expect-hit-rate 95``
       stays a listed known failure
   * - R24
     - Decoded block A ends with a 32-bit instruction that straddles into B.
       B hits at parcel 1 and has a data parity error in the stream stage
       while A's straddler waits in ``nfe_align``. A replay that flushes align
       and decode whole loses A's last micro-op and the queue waits for A
       forever.
     - hang
     - The replay flushes only the replayed block and younger ones, and
       ``nfe_align`` completes the older straddler from the refetched block.
     - not built; the fetch replay is not built, and a data parity error is
       still found at the decision and turns the block into a miss
   * - R25
     - A replayed fall-through block after a decoded block waits for a
       straddle report that was already given (hang), or after a streamed
       straddler is decoded from parcel 0 (corruption).
     - hang, corruption
     - The replay carries the first-instruction offset of the block's
       decision, and the refetched block uses it at once.
     - not built, as R24
   * - R26
     - A producer that registers its write decision lets the queue's expected
       index advance only every second cycle, so streaming reaches 4.0 and 2.0
       micro-ops per cycle.
     - target missed
     - Each producer compares its registered FTQ index and group size with
       the queue's registered expected index and free count and decides its
       write in the same cycle, a listed boundary exception.
     - the delivery runs of ``make test`` with ``--expect-delivery 5.4`` and
       ``3.7`` (``bb8`` and ``bb4``), and the credit assertions of
       ``nfe_uopq_chk``
   * - R27
     - Under the boundary rule the 5-cycle hit budget leaves the coverage
       test 1,500 ps after the final end arrives through a port in cycle 3.
     - target missed
     - The cycle-1 paths through two units are listed exceptions, and the
       coverage test is computed for all 16 possible ends ahead of the final
       end, which only selects.
     - the ``--expect-hit-latency 5`` runs of ``make test``, which take 5
       cycles on every hit redirect with the coverage test computed for all
       16 ends; ``make synth UNIT=nfe_uoc_decide`` still misses the clock,
       on paths from the launch through the tag compare to the data macro
       read enables

Review of the micro-op cache data capture registers
---------------------------------------------------

The capture register behind each data macro, which frees the macro for the
next block's read in the cycle after its own, was reviewed once by one
reviewer with the requirements and the plan. The three findings were worked
against the plan text, which stated the capture and share rules more loosely
than the design builds them. Each was then checked against the design, and the
plan text was corrected to the rules as built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R28
     - Blocks of 8 instructions that start at byte 4 of a window share a window
       with the block before and need another row of one of its macros. If the
       queue's take of hit A reached the decision stage a cycle late, hit B
       would be captured and decided a cycle after A leaves, one block per two
       cycles (4.0 against 5.4 micro-ops per cycle).
     - target missed
     - The stream stage reports the take of a hit's last group in the cycle of
       the take, and the register is captured into in that cycle. The plan now
       says so.
     - the 13 ``uoc_fit_*`` kernels of ``make test`` with ``--expect-delivery``
       and ``--expect-no-uoc-miss`` (5.99 and 3.99 micro-ops per cycle)
   * - R29
     - Hit A holds a register while it waits behind a decoded block. B reads
       another row of that macro and waits for the register, and a younger C
       shares A's register. When A leaves, C still holds it, so B is never
       captured and neither B nor C is decided.
     - hang
     - A lookup shares a held register only while no block holds that macro's
       output, a pending block only while no older block holds it, a launch
       takes no window in a cycle in which a pending block reads, and a late
       read by an older block makes younger holders of another row read again.
       The plan states these rules.
     - ``make tb-uoc`` at 64 and 16 sets, the ``fault_hit_younger`` and
       ``decode_straddle_groups`` runs, where hits wait behind decoded blocks;
       the ordering of holders is not asserted
   * - R30
     - Hit A's line is captured with good parity and waits. The macro's copy
       takes a bit flip, and a later read of the same row, by a lookup or by
       the build's append, is captured over A's register, so A streams the
       flipped micro-op.
     - corruption
     - A register is loaded only while no block holds it, whatever the row,
       only from a read made for a block, and the build reads only a macro
       whose output no block needs and a line that no block in flight locks.
     - assertion in ``nfe_uoc_chk`` that no capture loads a register that a
       waiting or loaded hit holds, run by ``make tb-uoc`` and every harness
       run; the ``--parity-flips`` and ``--uoc-parity-flips`` runs of
       ``make test``
