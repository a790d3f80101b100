Formal verification
===================

The pointer and handshake rules that random simulation reaches least often are
proved with SymbiYosys on four units: ``nfe_ftq``, ``nfe_ctrl``, ``nfe_uopq``
and ``nfe_uoc``. Each unit is placed alone in a formal testbench
(``dv/formal/nfe_*_formal_top.sv``) that drives every input port from a free
signal. The unit's bound checker is compiled with ``FORMAL`` defined, which
selects the forms that the Yosys front end accepts. Each is a clocked
``assert property`` or ``assume property`` of one expression, and the history
that an implication would need is kept in checker registers. Without ``FORMAL``
the same checker holds the concurrent assertions, which run in Verilator under
every harness run and unit testbench. Both forms sit in one file, so a property
is changed in one place.

The first cycle of every proof is held in reset. Data registers that the design
leaves without reset start from arbitrary values.

Running the proofs
------------------

``make formal`` runs every ``.sby`` file in ``dv/formal`` at once, each in its
own folder under ``$(BUILD)/formal``, and prints one line per proof and a
closing count. The target fails when any proof fails, is left undecided
(``UNKNOWN``, such as a failed induction step) or runs past 540 seconds. The
log of each proof is ``$(BUILD)/formal/<proof>.log``, and a counterexample trace
is written under ``$(BUILD)/formal/<proof>/engine_0``.

Proofs
------

The k-induction proofs (smtbmc with yices) and the PDR proof (abc pdr) are
complete, so every property holds in every reachable state, not only to a
depth. The micro-op cache proof is bounded, and its properties hold for the
first 8 cycles after reset only. For k-induction, k is the number of steps in
both the base case and the induction step. Run times are those printed by
``make formal`` in the clean-clone run of ``.ci/run`` named in the README,
where the five proofs share the 8-core machine with lint and elaboration. The
uopq time is from a run of the proof alone beside ``make test`` on the same
machine.

.. list-table::
   :header-rows: 1
   :widths: 8 40 10 14 10 8 10

   * - proof
     - properties
     - size
     - engine
     - depth
     - result
     - time
   * - ``ftq16``
     - FTQ pointer order, training step, full refusal, commit step,
       training progress and training read address (listed below)
     - ``FTQ_DEPTH`` 16
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - PASS
     - 25 s
   * - ``ftq20``
     - as ``ftq16``
     - ``FTQ_DEPTH`` 20
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - PASS
     - 44 s
   * - ``ctrl``
     - training write latency and block, redirect arbitration, halted level
     - package sizes
     - abc pdr
     - unbounded
     - PASS
     - 5 s
   * - ``uopq``
     - occupancy, credit rule, admission order, presentation, followed
       micro-op
     - ``DEPTH`` 24
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - PASS
     - 125 s
   * - ``uoc``
     - micro-op cache inclusion: no hit on a window whose line was reported
       since its lookup, no valid window naming a reported line, none after
       FENCE.I (the tag array, decisions and build buffer; data macros and
       stream stage left out)
     - ``UOC_SETS`` 16, two ways
     - smtbmc yices, bounded
     - 8 cycles
     - PASS
     - 59 s

A power-of-two and a non-power-of-two FTQ depth are both proved, because the
ring pointers wrap at ``FTQ_DEPTH - 1`` rather than at a power of two.

The queue is proved at ``DEPTH`` 24 instead of its build size of 48
(``UOPQ_DEPTH``). The banked storage needs a multiple of eight with at least
two rows, and 24 is the smallest such depth that is not a power of two. A write
position or row that is not wrapped therefore fails the proof, whereas at 16
the truncated position would equal the wrapped one. At 24 a full 8-wide write
can also be taken in the same cycle as a 6-wide delivery. ``FTQ_DEPTH`` is left at 48,
because the FTQ index has a fixed width of 6 bits and a smaller FTQ depth does
not shrink the model.

The micro-op cache is proved with 16 sets and two ways, the smallest size at
which blocks still share sets and compete for ways. Fewer sets are not
possible, because the line tag holds the window number above its low four
bits. Every module of the unit takes the way count as the parameter ``WAYS``,
which defaults to ``UOC_WAYS`` (6), and the formal testbench sets it to 2.
The line metadata register files are part of the model, built from flops
(8 rows per bank and way at 16 sets) with arbitrary initial contents. The data
macros are not, so the rewrite of a filled line takes free micro-op data,
which no property reads. With the register files and the fill, SymbiYosys
reported 64 seconds of processor time for the proof against 52 before, on a
loaded machine, so the model was not shrunk.

Run alone with the command of ``make formal``, the queue proof took 108
seconds at the build size and the micro-op cache proof 98 seconds at six ways.
The smaller sizes keep both well inside the 540-second limit when CI loads the
machine.

Properties
----------

Each row gives the property, the checker that holds both of its forms, and the
label of the concurrent assertion. FTQ distances are taken along the ring from
the training pointer, with a lap bit to tell a full queue from an empty one.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - property
     - checker
     - concurrent assertion
   * - Every pointer index is below ``FTQ_DEPTH``.
     - ``nfe_ftq_chk``
     - ``a_in_range``
   * - training <= commit <= fetch <= prefetch <= bpu <= training +
       ``FTQ_DEPTH``
     - ``nfe_ftq_chk``
     - ``a_train_le_commit``, ``a_commit_le_fetch``, ``a_fetch_le_prefetch``,
       ``a_prefetch_le_bpu``, ``a_bpu_within_depth``
   * - The training pointer moves by exactly one entry when training takes an
       entry and holds otherwise, so no entry is freed before training has
       read it.
     - ``nfe_ftq_chk``
     - ``a_train_only_on_take``, ``a_train_holds``
   * - s0 is never accepted while the FTQ is full. The formal testbench lets
       s0 write at any time, so the refusal itself is proved.
     - ``nfe_ftq_chk``
     - ``a_no_accept_when_full``
   * - A flagged commit at the commit pointer moves the commit pointer in the
       next cycle.
     - ``nfe_ftq_chk``
     - ``a_commit_moves``
   * - After ``FTQ_DEPTH + 1`` quiet cycles (no commit, no redirect and every
       offered entry taken) training has nothing left.
     - ``nfe_ftq_chk``
     - ``a_training_catches_up``
   * - Training presents an entry only while the metadata row at the read
       port was read in the previous cycle at that entry's index. The proofs
       hold this part in the FTQ formal testbench as an immediate assertion.
       Simulation also checks that s1 wrote the entry, since its allocation,
       before the cycle of that read, which the proofs leave out because the
       formal testbench drives s1 freely.
     - ``nfe_ftq_chk``
     - ``a_train_meta_fresh``
   * - A BTB or bimodal write comes exactly ``TRAIN_LATENCY`` (2) cycles after
       a training take, and its set or index is that of the entry taken then.
     - ``nfe_ctrl_chk``
     - ``a_btb_write_latency``, ``a_bim_write_latency``,
       ``a_btb_write_block``, ``a_bim_write_block``
   * - A back-end redirect is applied in the next cycle and never as a
       predecode correction, so it wins over a correction of the same cycle.
       A redirect is applied only after one arrived.
     - ``nfe_ctrl_chk``
     - ``a_backend_wins``, ``a_redirect_registered``
   * - ``halted`` is a level that changes only with a registered redirect, and
       no correction is applied while it is set.
     - ``nfe_ctrl_chk``
     - ``a_halt_level``, ``a_no_correction_while_halted``
   * - ``flush_all`` is set for every cause except a predecode correction.
     - ``nfe_ctrl_chk``
     - ``a_flush_by_cause``
   * - The micro-op count never exceeds the queue depth and equals a reference
       count of micro-ops taken minus micro-ops delivered.
     - ``nfe_uopq_chk``
     - unnamed, first two of the file
   * - At most one input writes per cycle, and a block is admitted only when
       its FTQ index is the one after the last complete block.
     - ``nfe_uopq_chk``
     - unnamed, admission group
   * - Valid slots are packed from slot 0, and nothing is presented in a flush
       cycle.
     - ``nfe_uopq_chk``
     - unnamed, presentation group
   * - A followed micro-op is presented unchanged in the slot given by the
       number of micro-ops written ahead of it and not yet delivered, so
       micro-ops are neither lost, duplicated nor reordered.
     - ``nfe_uopq_chk``
     - ``a_followed_in_place``

The followed micro-op is the first one written, while none is being followed,
whose instruction bit 0 is set. Because the formal testbench drives that bit
freely, the solver can choose any written micro-op, and the proof covers all
of them. In simulation the checker follows such micro-ops one at a time and
compares all of their fields.

Assumptions and lemmas
----------------------

The proofs assume only what the neighbors of each unit guarantee, and each
assumption is also checked as an assertion in simulation.

=========== ==================================================================
unit        assumption
=========== ==================================================================
nfe_ftq     training takes only an offered entry
nfe_ftq     a redirect names an entry between commit and fetch, and no commit of
            the same cycle lies past the named instruction
nfe_ftq     commits name entries between commit and fetch, in program order
nfe_uopq    the lanes of each input are packed from lane 0
nfe_uopq    each producer writes only by the credit rule: the expected FTQ index,
            a free count that covers the group, the queue open, no reset or
            flushing redirect, and never both producers in one cycle
=========== ==================================================================

Some properties are not inductive on their own and are proved together with a
lemma that strengthens them. The uopq lemmas (write and read pointers agree
with the count, the expected FTQ index equals the reference, and the followed
micro-op is stored at its position) are asserted in both forms
(``a_ring_matches_count``, ``a_expect_matches`` and ``a_followed_stored``). The FTQ lemma
(in every quiet cycle training gains one entry on commit) uses the quiet-cycle
counter of the formal form and has no concurrent twin.

Planted faults
--------------

Each proof was run on a copy of the RTL with one line changed, and failed.
An undecided result counts as a failure in ``make formal``. Where k-induction
stopped at an induction step, a bounded run of the same copy gave the
counterexample from reset shown in the last column. The wrap fault passes at
depth 16, where it does not change the design, and fails at depth 20. Cycles
are counted from the reset cycle, which is cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 8 40 12 40

   * - proof
     - fault
     - result
     - counterexample
   * - ``ftq16``
     - ``s0_accept`` without ``!full``
     - UNKNOWN
     - s0 accepted while full, cycle 18
   * - ``ftq20``
     - pointer wrap decided on index bits 3 to 0
     - UNKNOWN
     - pointer order broken, cycle 7
   * - ``ftq16``
     - ``tr_valid`` compares training with bpu instead of commit
     - UNKNOWN
     - training passes commit, cycle 4
   * - ``ctrl``
     - BTB write enable taken from the stage-1 take
     - FAIL
     - BTB write one cycle early, cycle 3
   * - ``ctrl``
     - ``halted`` written in every cycle, not only on a back-end redirect
     - FAIL
     - halted drops without a redirect, cycle 5
   * - ``ctrl``
     - back-end fields skipped when a correction is also valid
     - FAIL
     - back-end redirect lost, cycle 4
   * - ``uopq``
     - write index not wrapped at ``DEPTH``
     - UNKNOWN
     - write pointer disagrees with head and count, cycle 5
   * - ``uopq``
     - banks below the head bank read the head row instead of the next one
     - FAIL
     - followed micro-op not in its slot, cycle 3

Not proved
----------

- Micro-op cache inclusion is proved for 8 cycles after reset only, at two
  ways and without the data macros and the stream stage. The first line write
  is reachable in cycle 6, so the bound covers a report in the write cycle but
  not the removal of a line that is already valid. Its protocol is also
  model-checked in Murphi, as described in the chapter Micro-op cache
  inclusion.
- FTQ entry contents and read ports (start, prediction, metadata, snapshot and
  the s1 bypass) are left to simulation. Only the pointers are proved.
- The FTQ is proved at depths 16 and 20, not at the build size of 48 or at 64.
- The micro-op queue is proved at a depth of 24, not at its build size of 48.
- The uopq proof carries one payload bit per micro-op, so it shows that
  micro-ops keep their place but not that every field is copied intact. Field
  integrity is checked by the concurrent form in simulation.
- The ctrl proof checks when and where training writes land, not the BTB entry
  or counter values written. Those are compared with the prediction reference
  model in the harness runs.
- Training progress is proved as a bound on quiet cycles. Progress while
  commits and redirects keep arriving is not proved.
- Stall events of ``nfe_ctrl`` are not proved.
