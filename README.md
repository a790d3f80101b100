# Natchez-FE

Natchez-FE is the instruction front end of an out-of-order RV64GC server core.
It predicts one 32-byte fetch block per cycle, keeps up to 48 blocks in a fetch
target queue, fetches them through a 32-entry ITLB and a 32 KiB 8-way I-cache
with an AXI4 read master, and delivers up to six micro-ops per cycle to rename,
either from a 2,304-micro-op cache or from a 6-wide decoder.

```
            redirect, commit                         satp, priv, PMP, enable
                  |                                          |
   +--------------v---------------+                 +--------v--------+     L2 TLB
   | nfe_ctrl  arbitration,       |                 | nfe_itlb  + PMP |<===> req/resp
   |           training, events   |                 +--------^--------+
   +----^-----------+-------------+                          | translate
        |           | repair / train                         |
   +----+-----------v------------------+   blocks   +--------+--------+     AXI4 AR/R
   | nfe_bpu  s0 nfe_ubtb, successor   |==========> | nfe_ftq         |===> nfe_icache <===> L2
   |          s1 nfe_btb, nfe_tage,    |            | bpu, prefetch,  |        | lines, lookup
   |             nfe_ras_ind           |            | fetch, commit   |   +----v------+
   +-----------------------------------+            +---+-------------+   | nfe_align |--> correction
                                                        |   decisions     +----+------+
                                                   +----v-----+  build   +-----v------+
                                                   | nfe_uoc  |<---------| nfe_decode |
                                                   +----+-----+          +-----+------+
                                                        | stream               |
                                                   +----v----------------------v------+
                                                   | nfe_uopq  in-order merge, 6/cycle |==> rename
                                                   +-----------------------------------+
```

## Features

- Two-stage prediction: 32-entry micro-BTB for zero-bubble taken branches, a
  2,048-entry successor table beside the main BTB for loops of more taken
  blocks than the micro-BTB holds, 4,096-entry 4-way main BTB with two branch
  slots per block, TAGE with a bimodal base of 8,192 counters and six
  1,024-entry tagged tables (4 to 8) over a 256-bit global history with folded
  registers, a 512-entry history-indexed indirect target table, and a 32-entry
  return stack. History and stack are checkpointed per block and repaired on
  every redirect.
- Fetch target queue of 48 entries (16 to 64) with prediction, prefetch,
  fetch, commit and training pointers. The metadata that only training reads
  sits in a register file, the rest in flops.
- Commit-time training with a fixed write latency, so a reference model
  reproduces every prediction bit for bit.
- ITLB with Sv39 4 KiB, 2 MiB and 1 GiB pages, ASID tags, SFENCE.VMA and a
  16-entry PMP check at 4 KiB granularity.
- 32 KiB VIPT I-cache with parity per 32 bits and per tag, eight fill buffers,
  out-of-order AXI4 bursts and fetch-directed prefetch.
- Predecode with exact Sklansky target adders and early correction of direct
  jumps, stale slots and blocks cut inside an instruction.
- 6-wide RV64GC decode with RVC expansion and LUI or AUIPC plus ADDI fusion.
- Micro-op cache of `UOC_SETS` sets (16 to 64) of 6 ways with 6 micro-ops per
  line, virtually tagged with ASID, kept a subset of the I-cache, with parity
  and up to 8 micro-ops per cycle into the queue.
- 48-entry micro-op queue delivering six micro-ops per cycle in FTQ order.

The interface is specified in `doc/interface.rst` and the design in
`doc/architecture.rst`. `doc/design_review.rst` keeps the reviews of the plan,
`doc/inclusion.rst` the micro-op cache inclusion protocol and its Murphi models,
`doc/formal.rst` the proofs and `doc/mutants.rst` the planted-fault table.
Software sees the stall event numbers and fault causes in `include/nfe_regs.h`.

## Running

The test command used by CI is `bash .ci/run`. It installs the Debian packages
it needs and Spike into `.venv`. One parallel make (`make builds`) then builds
every harness and unit bench that the later steps run, while the proofs, lint
and elaboration run beside it. That make runs at a lower priority, so that the
proofs keep well within their time limit, and it is not counted, because a
build it misses is made again, and fails, in the step that needs it. When the
builds are done the mutant table starts, and the unit and top-level tests, the
parameter sweeps and coverage run beside it at a lower priority, since only the
mutant table has wall-clock limits. The soak runs, synthesis, layout and the
Murphi models run outside CI.

Every harness is compiled at `-O1` (`HARNESS_OPT`), which takes less than half
the processor time of `-O2` and runs about 15% slower. A sweep end at its
package default (`UOC_SETS` 64) verilates to the same C++ as the default build,
so `make sweep` and `make lint` use the default build for it. A make run with
`-j` shares its jobs with the Verilator builds below it, and a make run without
`-j` gives each harness `HARNESS_JOBS` jobs and each unit bench `TB_JOBS` jobs.

No verdict depends on the machine's load. The harness stops a run at its own
cycle limit, and `dv/run_tests.sh` also limits each harness run to 900 seconds
of processor time (`CPU_LIMIT`). The only wall-clock limits are those of a
proof (540 s in `make formal`) and of a mutant's test run (`MUTANT_TIMEOUT`,
1,200 s, with the build timed apart, which also bounds an equivalence
proof).

`.ci/run` on a clean clone of this release with an empty HOME, on the 8-core
machine with nothing else running, took 20.8 minutes and ended with 296
passed, 0 failed. Coverage was 98.6% of lines and 96.9% of branches, and the
mutant table ended with 115 killed, 5 proved equivalent and 5 surviving (the 2
waived rows and the listed rows 143, 145 and 150), 0 not run.

| command | what it does |
| --- | --- |
| `make` | builds `obj/nfe_harness` and the programs in `sw/` |
| `make lint` | Verilator `-Wall` and slang on the default build and every sweep end |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the prediction model's tests and the top-level runs of `dv/tests/cases/top_runs.txt` |
| `make soak` | the longer runs of `dv/tests/cases/soak_runs.txt` (outside CI) |
| `make sweep P=UOC_SETS V="16 64"` | builds and runs the sweep tests of `dv/tests/cases/sweep_runs.txt` at each value |
| `make -j8 builds` | builds every harness and unit bench of `make test`, the sweeps and `make coverage` |
| `make formal` | SymbiYosys proofs of FTQ ordering and progress, training latency, queue integrity and micro-op cache inclusion |
| `make coverage` | line and branch coverage of the RTL from the runs of `dv/tests/cases/coverage_runs.txt` and two unit benches, fails below 90% |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy and runs its test, or its equivalence miter for a row recorded as equivalent |
| `make mutants-equiv` | the equivalence miters of `dv/mutants/equiv` alone |
| `make model` | runs the Murphi inclusion models (outside CI, needs Debian's rumur) |
| `make synth` | OpenROAD-flow-scripts synthesis on ASAP7 with `syn/config.mk`, then OpenSTA at the slow corner, and a report of the totals, the worst path and each unit (outside CI, about an hour) |
| `make synth UNIT=<module>` | the same for one unit alone, from its partition top in `syn/units`, with the boundary budgets of `syn/unit.sdc` and the exception arrival times of `syn/units/boundary.sdc`, and a table of its submodules instead of the units |
| `make pnr` | the layout of every unit alone with the stock flow and the check of each (outside CI, see "Layout"), `make pnr UNIT=<module>` for one unit |
| `make gates` | the gate-level check of the synthesized netlist, reset from X in Icarus and one harness run (outside CI, see below) |

`obj/nfe_harness --elf sw/calltree.elf --seed 11 --resolve 8:40 --ready 70`
runs a program through the front end after running it in Spike.
The pages that a program's segments occupy outside DRAM (0x80000000 to
0xffffffff) are added to Spike's memory map and to the harness memory, and
every other address outside DRAM still reads with DECERR.

Spike is not packaged by Debian. The PyPI package `spike`, which ships the
Spike binary, is the nearest served package and is installed into a virtual
environment by `make spike`.

## Gate-level check

`make gates` checks the netlist that `make synth` writes
(`build/orfs/results/asap7/natchez_fe/base/1_2_yosys.v`, or `GATES_NETLIST`)
in two parts and ends with a PASS or FAIL line for each. A part that cannot
run, for a missing tool, netlist or model or a result line it cannot read,
fails. Both parts take the macros from the models in `syn/models`, which read
the old row in a write cycle and hold their output while not enabled. The
Liberty views do not state either behavior.

The reset part compiles the netlist with the platform's RVT cell models in
Icarus, where every flop and macro word starts at X, and runs
`dv/gates/tb_gates_reset.sv`. Reset is held for one cycle, since the
specification sets no minimum, `enable_i` rises two cycles after it, every
read address and walk request is accepted and nothing is returned. For 200
cycles from the first cycle after reset, every `uop_valid_o` bit,
`m_axi_arvalid_o`, `m_axi_rready_o`, `tlb_req_valid_o` and every `event_o`
bit must be 0 or 1, the fields of a valid read or walk request must be known,
and the ports must be quiet in reset and in the cycle after it. The bench
passes on the RTL in Verilator, from random start values, where the first read
is presented in cycle 8 and the FTQ is full from about cycle 53, so the window
covers both. Icarus and Verilator run under an address-space limit
of `GATES_MEM_GB` (10 GB) per process.

The top part runs `dv/gates/gates_loop.S` through the harness built from the
netlist with `NFE_PORTS_ONLY`. That build leaves out the bound monitors,
checkers and flip modules, so the stall-event checks and the prediction model
see nothing, and `arprot` bit 0 is bounded by the privileges that `priv_i`
showed since reset. The back-end model still checks every correct-path
micro-op against Spike's commit log. Verilator takes the combinational cell
models as they are and the flop stand-ins of `dv/gates/asap7_seq.sv`, because
it does not take the UDP tables of the platform's flop models. Each module of
20,000 statements or more is built as a library of its own with
`--lib-create`, bottom up, so that no Verilator process holds the whole
design. The loop runs 9,995 instructions in 5,376 cycles on the RTL, and the
monitored RTL harness streams 1,197 of its 1,204 blocks from the micro-op
cache.

On the netlist of this release (1,655,865 cells, 169,714 flops and 174
macros) neither part has passed. Icarus stopped at an 8 GB limit after 56 seconds. On unit netlists it took
about 10 KB per cell (118 MB for `nfe_ctrl` at 9,686 cells, 335 MB for
`nfe_itlb` at 29,990 and 1.33 GB for `nfe_bpu` at 129,153), which gives about
17 GB for the whole netlist, so the reset part needs the machine to itself
and `GATES_MEM_GB=20`. The split of the netlist took 28 seconds and 1.6 GB.
Nineteen of the twenty libraries were built in 68 minutes of build time, the
largest at 6.5 GB (`nfe_uoc_stream`, 13.9 minutes) and `nfe_ftq` in 17.2
minutes. The micro-op cache tag array (641,817 statements) took 34 minutes and
6.3 GB to verilate, and its compile had not finished after 16 more minutes
when it was ended, so the harness was not linked and the program was not run
on the netlist. Verilator's own `--hierarchical` mode elaborates the whole
design first and stopped at the 10 GB limit after 1 minute 50, which is why
the libraries are built one by one. The library flow was run end to end on the
`nfe_itlb` unit netlist only.

Neither part checks timing (no SDF is read), and the harness run in Verilator
has no X. The libraries are compiled at `-O0` and may start from zeros rather
than random values.

## Layout

`make pnr` lays out every unit alone, one after the other, from its partition
top in `syn/units`, with the same `syn/config.mk` and `syn/unit.sdc` as
`make synth UNIT=<module>`. The whole design (1,656,039 cells in `make synth`)
is far past the 40,000 cells at which the specification allows a layout by
unit or at reduced sizes, and a layout of about 60,000 cells takes 18 GB here.
Units past 40,000 cells are laid out at the smallest sizes of their parameters
(`PNR_PARAMS_<module>` in the Makefile): `nfe_ftq` and `nfe_bpu` with
`FTQ_DEPTH` 16 and `TAGE_TABLES` 4, `nfe_uopq` with `FTQ_DEPTH` 16 and a queue
`DEPTH` of 16, and `nfe_uoc` with `UOC_SETS` 16. The CI sweeps test these sizes
except the queue depth of 16, which no simulation runs. `nfe_icache`,
`nfe_align` and `nfe_decode` have no size parameter and are laid out whole.

After the flow, `syn/pnr_check.tcl` reads the final database with its
extracted parasitics and prints a PASS or FAIL line for each check: every
signal net has a wire, the detailed router ended with no violation, and setup
and hold slack are not negative at the WC and BC corners. A unit passes when
every line passes, and a flow that stops before its final database fails its
unit. `make pnr` ends with `N passed, N failed` and fails when a unit fails.
The check also prints the worst setup path that does not start at `rst_i`,
because the reset gates some valid outputs in the same cycle (see the known
issues).

Until the clock tree is built, the port delays count from the clock at the
unit's clock port, as in synthesis. `syn/cts_reference.tcl` then takes the
register clock pin with the median insertion delay as the reference pin of
every port delay and reads `syn/unit.sdc` again, because the registers of the
neighbouring units that drive and take the ports sit on the same balanced
tree. The delays themselves are unchanged. Counted from the clock port, every
input that reaches a register through a few gates needed about 150 ps of hold
buffers, the first `nfe_ctrl` run stopped at the hold repair's buffer limit,
and a registered output lost the insertion delay from its budget.

| unit | sizes | cells | routing, DRC | setup WC, BC (ps) | hold WC, BC (ps) | worst setup path without `rst_i`, WC (ps) | time, peak memory | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `nfe_ctrl` | whole | 10,854 | pass, 0 | -25.8, +42.3 | +31.2, +37.3 | -25.8, `redirect.ftq_idx` to `redirect_ftq_idx_o` | 11.5 min, 5.6 GB | FAIL |
| `nfe_itlb` | whole | 24,816 | pass, 0 | -123.0, -63.4 | +75.5, +51.6 | +11.1, `csr_satp_i` to the PMP group results | 21.6 min, 10.9 GB | FAIL |
| `nfe_decode` | whole | 56,944 | pass, 0 | +11.5, +479.0 | +50.8, +43.7 | +11.5, `fuse_lead_q` to `uop_uop_o` | 62.3 min, 22.6 GB | PASS |
| `nfe_align` | whole | 56,124 | pass, 0 | -2,100.0, -982.4 | +56.6, +43.2 | -2,100.0, `blk_start_i` to `uoc_dec_pop_o` | 66.9 min, 18.0 GB | FAIL |

The other units were not laid out here (see the known issues). Their floorplans
and power grids were built with the same settings apart from
`REMOVE_ABC_BUFFERS=1`, which skips the timing repair of the floorplan step
to save time: `nfe_bpu` at its reduced sizes (129,215 cells, 62 macros),
`nfe_ftq` at its reduced sizes (76,463 cells, 9 macros) and `nfe_icache`
(16 macros). Each power grid was inserted without an unrepaired channel,
with the macro halo of 2 um unchanged. The channel that stopped the
whole-design layout at its power grid (PDN-0179) lay between macros of the
whole design, whose floorplan is no longer built. The rows above are from
runs of `make pnr UNIT=<module>` with 8 threads, beside other builds.

## Measured results

Every figure comes from a line of `dv/tests/cases/top_runs.txt`, run by
`make test` (the harness prints the figures at the end of each run), unless
the run column names another target. Targets are the specification's. The
delivery targets hold for every kernel that fits the micro-op cache, whatever
its addresses and branch kinds. Sustained delivery is taken over the last
20,000-cycle window with `uop_ready_i` always high and no mispredict. The
harness also counts the blocks of that window that `u_uoc_align_if.dec_pop`
sent to the decoder, and `--expect-no-uoc-miss` fails a run in which there is
one, so that a kernel meant to fit the micro-op cache is seen to fit. The
option also fails a run without such a window or without that observation
point.

| figure | target | measured | run |
| --- | --- | --- | --- |
| sustained micro-ops per cycle, 8-instruction blocks, always ready | 5.4 | 5.99 | `--elf sw/bb8.elf --seed 1 --ready 100 --expect-delivery 5.4` |
| sustained micro-ops per cycle, taken branch every 4 instructions | 3.7 | 3.99 | `--elf sw/bb4.elf --seed 1 --ready 100 --expect-delivery 3.7` |
| sustained micro-ops per cycle, taken-branch loops that fit the micro-op cache, with no block of the window decoded | 5.4 with 8-instruction blocks, 3.7 with 4 | 5.990 to 5.994 on 8 and 20 blocks of 8 instructions 64 bytes apart and on 8-instruction blocks 32 bytes apart from byte 4 of a window. 3.992 to 3.998 on 8 and 20 blocks of 4 instructions 64 bytes apart, on blocks of 4 instructions 96 bytes apart from byte 20, on 3, 15 and 31 window-aligned blocks of 4 instructions 32 bytes apart that each end in a taken BEQ, and on 3 and 31 such blocks that end in a JAL with a BNEZ back edge | the 13 `uoc_fit_*` lines, e.g. `--elf obj/cases/uoc_fit_b8_stride64_n8.elf --seed 1 --ready 100 --expect-delivery 5.4 --expect-no-uoc-miss` (`make test`) |
| sustained micro-ops per cycle, 128 taken blocks of 4 and of 8 instructions | 3.7, 5.4 | 3.99, 4.99. The 8-instruction loop does not fit. Its 257 lines fall in the 32 even sets, 8 lines to a set of 6 ways, so at most 193 lines (75%) stay resident, and 64.12% of its blocks were streamed | `--elf sw/bb4_128.elf --seed 1 --ready 100 --upc-target 3.7`, `sw/bb8_128.elf` likewise |
| sustained micro-ops per cycle, 200 and 576 taken blocks of 4 instructions | 3.7 | 3.96, 3.83. The 576-block loop does not fit. It needs 577 lines of the 384 that the cache has, 9 or 10 to a set, so at most 384 lines (67%) stay resident, and 49.02% of its blocks were streamed | `sw/bb4_200.elf`, `sw/bb4_576.elf` with `--seed 1 --ready 100` |
| micro-ops per cycle, 128 blocks of 4 with one mispredicted branch per iteration | result only | 2.93 | `--elf sw/bb4_128_mispredict.elf --seed 1 --ready 100 --expect-hit-latency 5` |
| prediction bubbles per taken block predicted by the micro-BTB | 0 | 0 (max 0) on every run | all runs, e.g. `--elf sw/calltree.elf --seed 11 --resolve 8:40 --ready 70` |
| prediction bubbles per taken block predicted by the main BTB only, direction from TAGE or not | at most 1 | 1.0 (max 1) on every run | same |
| successor-table hits | result only | 15,205 (bb4_128), 18,474 (bb4_576), 6,604 (succ_chain) | the kernel lines above and `--elf obj/cases/succ_chain.elf --seed 1 --ready 100` |
| redirect to first micro-op at the queue head, micro-op cache hit | 5 cycles | 5 (all 162 redirects of bb4_128_mispredict, all 1,107 of calltree, all 532, 450, 140, 104, 87, 100 and 62 of the seven random lines with `--expect-hit-latency 5`, all 407 of the seed 41 line, all 599 of `redirect_meets_training`, all 1,007 and 1,010 of the two `decode_redirect_page_end` lines). `uoc_hit_itlb_walk` counts 20 hit redirects and sets apart those whose first block waited for a walk | bb4_128_mispredict line above, calltree, the random lines with `--expect-hit-latency 5`, `--elf obj/cases/uoc_hit_itlb_walk.elf --seed 1 --expect-hit-latency 5`, `--elf obj/cases/redirect_meets_training.elf --seed 1 --ready 100 --expect-hit-latency 5` |
| redirect to first micro-op, I-cache and decoder, with the block's lines in the I-cache and its translation in the ITLB | 8 cycles | 8 on every counted redirect: all 489 of `decode_redirect_page_end` and all 494 of `decode_redirect_page_end_sv39`, among them those to a 32-bit instruction on the last parcel of a page, all 15 of calltree, 1 of bb4_128_mispredict, 8 of `uoc_hit_itlb_walk`, 604 of `redirect_meets_training` and all 363, 480, 197, 233, 101, 108, 115 and 537 of the eight random lines. Redirects whose block's lines were read or whose pages were walked are counted apart | `--elf obj/cases/decode_redirect_page_end.elf --seed 1 --expect-hit-latency 5 --expect-decode-latency 8`, `decode_redirect_page_end_sv39` likewise, calltree and the lines with `--expect-hit-latency 5`, each with `--expect-decode-latency 8` (`make test`) |
| micro-op cache hit rate, footprint half the capacity, with the lines it needs when every window is packed six micro-ops to a line | 95% | 95.75% (uoc_half, 24 iterations, including the cold first pass, 289 lines); 94.04% and 93.10% with random entry offsets and 8- and 4-instruction blocks (325 lines with three sets over six, and 397 lines, more than the cache has); 38.10% on a straight loop of 32-bit instructions with its head at byte 4 of a window (289 lines); 97.45% on RVC-dense windows with fused pairs (266 lines) | `--elf sw/uoc_half.elf --seed 1 --ready 100 --expect-hit-rate 95`, `obj/cases/uoc_half_b8_offsets.elf`, `obj/cases/uoc_half_b4_offsets.elf`, `obj/cases/uoc_half_straight_head4.elf`, `obj/cases/uoc_half_rvc_fused.elf` likewise |
| micro-ops per cycle, RVC-dense straight loop in which every block completes a 32-bit instruction begun on parcel 15 of the block before | result only | 4.207, sustained 4.477. It was 4.290 (4.570) before the micro-op cache decision was registered, 3.528 (3.702) while a hit kept its data macros until it streamed and `nfe_align` completed such an instruction only with the next block's decision. The micro-op cache streamed 34.03% of the blocks | `--elf obj/cases/decode_straddle_groups.elf --seed 1 --ready 100` |
| branch MPKI, calltree | result only | 22.4 (39.7 with the bimodal base alone, measured before this release) | `--elf sw/calltree.elf --seed 11 --resolve 8:40 --ready 70` |
| branch MPKI, switch dispatch and function-table calls | result only | 43.1, mostly indirect calls of which half are random | `--elf sw/indirect.elf --seed 1 --resolve 8:40 --ready 70` |
| micro-ops per cycle, calltree | result only | 0.98 | calltree |
| micro-ops per cycle, decoder path, RVC-dense fall-through loop in which 63 of 64 blocks end inside a 32-bit instruction | result only | 4.27 (4.99 sustained), against 3.74 (3.76) in the release before, whose changes to the decoder, the queue admission and the micro-op cache decision all touch this path; which of them gives the gain has not been measured | `--elf obj/cases/rvc_straddle_decode.elf --seed 1 --ready 100` |
| lookups replayed by a BTB or indirect-table write | result only | 2 in 150 cycles with such a write (uoc_half), 34 in 797 (calltree), where 232 further lookups read a bimodal or tagged row in the cycle of its write | same lines |
| block-start traps, exception and interrupt redirects at offset 0 with training caught up | result only | 435, 463 and 448 of 480 traps (`trap_block_starts`), of which the next entry's training step wrote an array in 252, 257 and 265, and 59 of 97 redirects at offset 0 (`exception_interrupt_block_start`) | `--elf obj/cases/trap_block_starts.elf --seed 1 --ready 100 --resolve 2:12 --expect-block-start-traps 350` and the two lines after it, `--elf obj/cases/exception_interrupt_block_start.elf --seed 9 --ready 100 --resolve 2:12 --interrupts 40 --debug-halts 10 --expect-block-start-traps 40` |
| micro-op cache hits held behind a fault micro-op | result only | 166 held hits behind 83 of the 84 fault micro-ops (`fault_hit_younger`, the first blocks of the hot code). With `uop_ready_i` high half of the time, 127 of the 166 were decided before the fault was delivered | `--elf obj/cases/fault_hit_younger.elf --seed 1 --expect-held-hits 70` and the line after it with `--ready 50` |
| line and branch coverage of the RTL | 90% | 98.6% of lines and 96.9% of branches (Verilator counts procedural blocks as lines; the package's branch count of 2 of 4 is below 90% on its own) | `make coverage` |
| synthesis of the whole design at the slow corner, 2.5 ns, before placement | no negative slack | worst setup slack -3,869.0 ps, 1,656,039 cells, 361,695 um2, 174 macros, 169,714 flop bits. At the start of this release's work, -5,900.4 ps, 2,274,288 cells, 416,925 um2, 174 macros, 154,244 flop bits. The worst path runs inside the micro-op cache build, from its write-phase register through the tag search and line assembly to the metadata register files, and the worst input path from `satp_i` through the I-cache, the decision stage and the build to the same register files (-2,004.7 ps). No path leaves a register of the decision stage for `nfe_align` | `make synth` |
| synthesis of each unit alone at the slow corner, 2.5 ns, with the boundary budgets | no negative slack | see the table below; only `nfe_itlb` and `nfe_decode` meet it | `make synth UNIT=<module>` |
| synthesis before the micro-op cache and the tagged tables were merged | no negative slack | worst setup slack -340.3 ps (from `satp_i` through the ITLB match into the I-cache PLRU state), 1,053,512 cells, 171,343 um2, 32 macros | `make synth` of an earlier release |

`make synth` and `make synth UNIT=<module>` print cells, area, flop bits and
macros per unit. The whole-design figures below are from `make synth` at the
start of this release's work and at its end. The unit figures are the worst
setup slack of each unit synthesized alone (`make synth UNIT=<module>`) at the
start of this release's work and now. The whole design, `nfe_icache`,
`nfe_uoc`, `nfe_uoc_decide` and `nfe_uoc_stream` were synthesized on the
release tree, and `nfe_decode`, `nfe_align` and `nfe_itlb` again on the tree
after the decoder's fusion and packing moved into its first stage and the PMP
compares moved into the ITLB lookup cycle. The other units were synthesized on
earlier trees of this release and were not run again. All
were taken with the default budgets of `syn/unit.sdc` (40% of the cycle in the
driving unit, 60% in the receiving one) and the exception arrival times of
`syn/units/boundary.sdc`, which hold the driver and every named receiver of
an exception signal to the same time. The figures before were taken with unit
files in which several receivers timed such a signal earlier than its driver
was held to. A failing unit alone also fails on paths that the whole design
would time differently, and the report lists only the 20 worst endpoints of
each path group, so the known issues give the worst path of every failing
exception port as well.

| unit | cells in the whole design, before / after | flop bits, before / after | alone, worst slack before / after (ps) | alone, cells after | worst path alone after |
| --- | --- | --- | --- | --- | --- |
| `nfe_uoc` (decision, stream, build, tags) | 1,025,848 / 691,115 | 47,413 / 61,670 | not run / -4,037.1 | 690,866 | build register `part_q` through the write phase to the write data of the metadata register files (register to register) |
| `nfe_uoc_decide` | | | -4,005.4 / -1,212.3 | 71,673 | the launch `lookup_read_i` to the data macro read enables `rd_en_o` (input to output) |
| `nfe_uoc_stream` | | | -768.8 / -407.8 | 134,370 | the one-hot selects `load_take_i` of the registered hit through the capture-register select to the queue write `stream_uop_o` (input to output) |
| `nfe_uoc_build` | | | -4,223.9 / -4,273.2 | 145,979 | tags of the target set through the write phase to the metadata write (input to output); -1,916.5 register to register |
| `nfe_uoc_tags` | | | -559.4 / -1,509.4 | 338,183 | I-cache report `inval_way_i` to the launch-cycle kill `lk_kill_o` (input to output) |
| `nfe_icache` | 318,848 / 258,082 | 31,048 / 31,069 | -924.6 / -18.7 | 262,812 | final end (`ftq_rd_pred_i`) through the line-crossing compare to `uoc_lookup_line_way_o` (input to output) |
| `nfe_uopq` | 352,036 / 131,202 | 17,305 / 17,309 | -643.1 / -532.4 | 129,773 | `dec_uop_v_i` to `ev_full_o`, and the redirect to `uop_valid_o` (input to output) |
| `nfe_ftq` | 242,179 / 241,583 | 24,515 / 24,515 | -553.2 / -487.3 | 243,171 | read ports, from the index to `rd_icache_start_o` and `rd_align_start_o` (input to output) |
| `nfe_bpu` | 141,295 / 141,588 | 19,389 / 19,389 | -728.1 / -670.5 | 142,423 | BTB macro through the s1 override and the return-stack push to `s0_snap` |
| `nfe_decode` | 85,779 / 91,314 | 5,075 / 6,272 | -467.1 / +283.3 | 62,499 | `hold_valid_q` to `uop_uop_o` (register to output, passes) |
| `nfe_align` | 50,224 / 49,760 | 1,581 / 1,581 | -2,115.9 / -2,080.6 | 51,977 | block and decision inputs to the pop and the straddle report (input to output) |
| `nfe_itlb` | 30,165 / 30,158 | 3,652 / 3,639 | -422.4 / +273.4 | 25,310 | `csr_satp_i` through the PMP compare to the registered group results (input to register, passes) |
| `nfe_ctrl` | 9,696 / 9,700 | 1,370 / 1,370 | -31.0 / -9.3 | 9,686 | redirect register to `redirect_ftq_idx_o`, which the FTQ takes at 100 ps |
| decode skid, then decode-side queue register | 16,414 / 9,423 | 2,896 / 2,900 | | | |
| top level | 1,804 / 2,114 | 0 / 0 | | | |

Prediction bubbles are counted by the harness from the observation points:
the cycles without an s0 write between a taken block's s0 write and the s0
write of its target, excluding cycles of a full FTQ, an applied redirect or a
replayed lookup, which are reported apart.

Block-start traps are also counted from the observation points. Such a trap is
an exception or interrupt redirect that names offset 0 of an FTQ entry T when
training has caught up with commit, which means that T is the only released
entry still waiting for its training step at the end of the redirect cycle.
It is counted only when s0 writes entry T + 1 in the next cycle and that block
later takes its own training step. The training pointer then reaches T + 1
in the cycle in which the entry is written, so a design that reads training
metadata ahead would read the entry's previous contents there, and the
prediction model would see the wrong training writes. The option
`--expect-block-start-traps N` fails a run with fewer than N such traps, and
also fails it in a build without the prediction model, where they cannot be
counted.

Held hits are counted from the observation points too. A held hit is a block
that s0 wrote after the block of a delivered fault micro-op, that
`u_uoc_align_if.dec_pop` decided as a hit, and that `u_uoc_wr_if` has not
written when the back-end redirect after the fault is applied. Fetch order is
taken from the order of the s0 writes, so a decision counts whether it comes
before or after the delivery of the fault. A write at `u_uoc_wr_if` of any
block that s0 wrote after the fault's block and before that redirect fails the
run, also when it was seen before the fault was delivered, because the queue
admits blocks in FTQ order. The option `--expect-held-hits N` fails a run with
fewer than N held hits.

The outputs `m_axi_arvalid_o`, `m_axi_rready_o`, `tlb_req_valid_o` and
`uop_valid_o` are checked in every cycle with `rst_i` high and in the first
cycle after it falls. The power-up reset is checked from its second cycle,
because no clock edge precedes its first, and from its first with
`--check-power-up`. In the first cycle after every reset the harness presents
a redirect, a commit in all six slots, a TLB response and a read beat, and
raises every ready, all of which the interface has ignored. A redirect that
was taken shows as a wrong first micro-op and the read beat cannot transfer
while `m_axi_rready_o` is low, but a commit or a TLB response that was taken
is caught only by its later effects. The option `--reset-on-held N` holds
`uop_ready_i` low a few hundred cycles after each reset until the queue
presents six micro-ops, or any micro-op after 200 cycles, and raises `rst_i`
in the next cycle. It places N such resets and fails a run that ends before
them.

The L2 TLB model answers every walk from the root of `satp_i` in the cycle in
which it accepts the request, and counts the walk as stale when `satp_i` then
holds another ASID than the request or no Sv39 mode. After a stale walk of a
page, a micro-op delivered from that page under the request's ASID fails the
run, unless a walk of that page under that ASID was accepted with a matching
`satp_i` in between (its superpage or a global leaf also counts). The option
`--satp-race early` drives the value of a delivered satp write onto `satp_i`
in the cycle after it sees a walk request waiting, and keeps `tlb_req_ready_i`
low until two to five cycles after that cycle. With `--satp-race redirect`,
`satp_i` changes with the context-change redirect, and the waiting request is
held until that cycle or up to two cycles after it. With either option every
request waits at least one cycle. When one of the next 48 instructions writes
satp, a request for a page that the program does not fetch before that write
waits up to 64 cycles, so that it is still waiting when the write is
delivered. `--expect-stale-walks N` fails a run with fewer than N stale walks.

The I-cache miss event (bit 1 of `event_o`) is accepted in a cycle that lies
within three cycles of an AXI read, from the first cycle of its
`m_axi_arvalid_o` to its last beat, or of a cycle in which a completed line may
still wait in its fill buffer. Installs are not visible at the ports, so the
harness places every install as late as the install hold allows. Completed
lines are installed one per cycle. An install is held in the four cycles after
an applied redirect unless the miss event was high in the cycle before, for
at most four held cycles in a row, and it is always held in the cycle after a
redirect. A line whose read returned an error response, or whose read was
accepted no later than the cycle of a FENCE.I redirect, is never queued, and
FENCE.I and reset empty the queue. An event in the cycle of an applied
redirect or in the cycle before it, or up to three cycles before a reset, is
accepted too, because the fetch can be flushed before its read leaves.

The redirect latency runs from the cycle in which `redirect_valid_i` is high
to the first cycle that presents a micro-op, and it counts as a micro-op cache
hit when `u_uoc_align_if.dec_pop` streamed the block of that micro-op. A hit
redirect whose target page is walked on the L2 TLB port in that time is
counted apart. For every other hit redirect over 5 cycles the harness prints
the stage that held the block and what the ports showed meanwhile, and a table
of counts and worst latencies by stage and cause. The stage is judged against
a redirect without a stall, which the observation points show as the s0 write
of the block two cycles after the redirect, its decision and first queue write
two cycles later and the head one cycle after that. The evidence is taken from
AXI fills and the I-cache set they fill, walks, BTB and indirect-table writes
to the bank of the block, s1 overrides, the stall events and `uop_ready_i`.

A redirect counts on the decoder path when `dec_pop` took the block of its
first micro-op without `dec_hit` after the redirect. It is held to the bound of
8 cycles only when the block's lines are in the I-cache and its translation is
in the ITLB, which the harness takes from the ports as follows. No AXI read of
a line of the block waits for its address, is outstanding, or ended less than
5 cycles before any cycle from the redirect to the first micro-op, since a
completed fill may wait that long for its install. Every such line was filled
since the last reset. No page of the block is walked on the L2 TLB port in that
time, and with translation on every page was walked since the reset, whose
leaves also give the physical lines. The block's lines run from its start to
the end of its last micro-op, or to its limit when a redirect or a predecode
correction of the block comes first, because the I-cache reads the extent of
the block's prediction, which a correction cuts after the read, and they
include the line of the next block's first parcel when the first instruction
straddles the limit. The other decoded redirects are counted apart. The option
`--expect-decode-latency N` fails a run in which a counted redirect takes more
than N cycles, or in which none is counted. For every counted redirect over 8
cycles the harness prints the cycles of the block's s0 write, decision and
head, its lines and their last fill, and the fills, walks, I-cache and ITLB
misses, s1 overrides, predecode corrections, training writes, full events and
low `uop_ready_i` seen meanwhile.

## Known issues

Each line is a missing feature, a missed target, a failing test or a known
weakness, with its reason. Failing tests stay in the suites and are listed in
`dv/tests/known_failing.txt`, so that they do not fail CI.

| issue | reason |
| --- | --- |
| micro-op cache hit rate 94.04% and 93.10% on the half-capacity kernels with random entry offsets (target 95%) | sets that the loop overfills, and a footprint of 4-instruction blocks that needs more lines than the cache has while a line holds micro-ops of one window only. No window of these kernels is built by two blocks, so the fill of a chain's last line leaves both figures unchanged. The 4-instruction figure was 92.16% while the build buffer took a decoder group in the cycle of its arrival, and the cycle that it waits before its first line write cost it 1.23 points (90.93%). Both rose (from 93.41% and 91.92%) when hits began to follow each other in every cycle through the capture registers, which has not been analysed; listed as failing runs |
| micro-op cache hit rate 38.10% on `uoc_half_straight_head4` (`--elf obj/cases/uoc_half_straight_head4.elf --seed 1 --ready 100 --expect-hit-rate 95`, target 95%; the loop needs 289 lines) | every block of the loop falls through to the next, and a fall-through block after a decoded block that does not straddle into it is decoded too, so one miss takes the rest of a pass to the decoder. Looking such a block up at its start, once the straddle report of the decoded block is known, raised the figure to 90.02%, but failed the random run of seed 3 of `tb-uoc` at 64 and 16 sets: at cycle 136 block 35 at 0x2000 hit after the decoded block 34 and streamed the micro-ops of a window built at cycle 88 (0x688c0b03 at 0x2000) where the bench's model expects 0x7d41, with no fence, context change or I-cache report of that line between. Not analysed further, so the rule was not changed. In the 90.02% run the same nine blocks, all in sets 2 to 18 that hold three of the loop's windows of two lines, missed in every pass until cycle 8,500, because the fill of their window's last line did not take place and the append took a third way. Listed as a failing run |
| sustained delivery of 4.99 micro-ops per cycle on 128 blocks of 8 with gaps, a loop that does not fit the micro-op cache (target 5.4, `--elf sw/bb8_128.elf --seed 1 --ready 100 --upc-target 5.4` in `make test`) | the loop needs 257 lines in 32 sets, of which at most 75% can stay resident, and the micro-op cache streamed 64% of its blocks. The share was 71% (5.39 micro-ops per cycle) while the round-robin victim search of `nfe_uoc_build` skipped one or two of the six ways at pointer values 3 to 5, and 73% (4.61) while a hit kept its data macros from the next read. A macro that a lookup reads in every cycle is busy for the build, which probably declines or moves more line writes in an overfilled set now that hits follow each other in every cycle. Neither effect has been analysed |
| the whole design misses 400 MHz at the slow corner by 3,869.0 ps before placement, with 1,656,039 cells against a budget of 1.2 million (`make synth`) | the chain from the micro-op cache decision through `nfe_align` back into the decision stage is cut: the decision is registered before `nfe_align` reads it, the tag compare runs in the I-cache launch cycle, the coverage test is computed for all 16 ends, the stream stage selects from the capture registers of the data macros, and the queue admits by credit from its own registers. What is left: the build's write phase searches the tags of its set, chooses append, skip and victim and assembles the line and its metadata in one cycle (-3,869.0 ps, and -4,273.2 ps alone); the decision stage, the stream stage and `nfe_align` still have paths from an input port to an output port (the launch start through the tag compare to the data macro read enables, the registered hit to the queue write, and the block and decision inputs to align's pop); the fetch replay is not built (see below); every unit but `nfe_itlb` misses alone (see the lines below). `make synth` maps every module with an ABC script without choice computation (`syn/abc_light.script`), because the stock script ran for hours on these modules, so its netlist is larger and slower than a stock mapping would be. The last run took 32 minutes beside other builds. |
| `nfe_ctrl` alone misses 400 MHz at the slow corner by 9.3 ps (`make synth UNIT=nfe_ctrl`, worst path from the redirect register `redirect.ftq_idx` to `redirect_ftq_idx_o`) | the FTQ's repair read takes the index at 100 ps, and the register reaches the port in 109.3 ps. `redirect_valid_o` and `redirect_cause_o` meet their 200 ps with 95.1 ps to spare |
| `nfe_icache` alone misses 400 MHz at the slow corner by 18.7 ps (`make synth UNIT=nfe_icache`, worst path from the final end `ftq_rd_pred_i` to `uoc_lookup_line_way_o`) | the final end arrives at 1,600 ps and leaves the I-cache 350 ps for the crossing compare and the selects at the ports. `inval_valid_o` misses on the same path by 15.5 ps. `inval_set_o`, `uoc_lookup_valid_o`, `uoc_lookup_fault_o`, `uoc_lookup_line_set_o` and `inval_way_o` pass by 2.5, 6.8, 7.1, 9.7 and 27.6 ps, `blk_next_valid_o` by 241.9 ps and `ftq_pf_take_o` by 69.9 ps |
| `nfe_ftq` alone misses 400 MHz at the slow corner by 487.3 ps (`make synth UNIT=nfe_ftq`, worst path from `rd_align_idx_i` to `rd_align_start_o`) | the read ports return an entry for an index given in the same cycle (see the line on the read ports below), and the s1 rewrite reaches `rd_align_pred_o` from `bpu_s1_pred_i` within the same cycle (-123.4 ps). Every exception port passes, the closest being `fetch_pf_start_o` (+5.1 ps) |
| `nfe_bpu` alone misses 400 MHz at the slow corner by 670.5 ps (`make synth UNIT=nfe_bpu`, worst path from the BTB macro through `u_ras_ind` to `ftq_s0_snap_o`) | the return-stack snapshot of the s0 block takes the push or pop of the s1 block, so `s0_snap` waits on the BTB macro and the s1 override. The same macro output reaches `ftq_s1_pred_o` 439.1 ps late for its 1,000 ps and `ftq_s0_wr_o` 182.3 ps late for its 1,500 ps, and `ftq_s0_pred_o` leaves the successor-hint register `u_succ.buf_hit_q` 244.4 ps late for the 800 ps that the prefetch take leaves it |
| `nfe_uopq` alone misses 400 MHz at the slow corner by 532.4 ps (`make synth UNIT=nfe_uopq`, worst path from `dec_uop_v_i` to `ev_full_o`) | the full event and the delivered valids are computed from the writes and the redirect of the same cycle (`uop_valid_o` from `redirect_valid_i`, -147.8 ps), both input to output. The credit outputs and the producers' valids pass (+90.2 and +327.3 ps) |
| `nfe_uoc_decide` alone misses 400 MHz at the slow corner by 1,213.3 ps (`make synth UNIT=nfe_uoc_decide`, worst path from `lookup_read_i` to `rd_en_o`) | the launch (`lookup_read_i`, at 1,950 ps) and the tag match of the launch cycle (`lookup_asid_i`, at 1,350 ps) drive the data macro read enables `rd_en_o` and `data_busy_o` in the same cycle, an input-to-output path (-1,213.3, -1,179.6 and, from `lookup_asid_i`, -1,142.1 ps). The tag-stage prediction `lookup_pred_i` reaches the decision registers 394.9 ps late, the worst register-to-register path runs from the coverage register `t2_match_q` to `hit_seq_q` (-103.3 ps), and `rd_row_o` leaves the pending count 39.6 ps late |
| `nfe_uoc_stream` alone misses 400 MHz at the slow corner by 407.8 ps (`make synth UNIT=nfe_uoc_stream`, worst path from `load_take_i` to `stream_uop_o`) | a hit decided in the cycle before is selected from the capture registers into the queue write in the cycle it arrives when no hit waits. The registered decision of `nfe_uoc_decide` therefore reaches the queue through the stream stage within one cycle, and under the default budgets every such path is an input-to-output path with no time at all. The decision now registers the one-hot select, page offset and block offset of each lane of the first group, and what is left on the way is the 72-way OR of the capture registers with its fanout (-407.8 ps), the count compares for the lane valids, `last` and the predicted target (-297.8 ps), the FTQ index (-133.3 ps), the predicted taken bit (-108.2 ps) and `held` (-78.1 ps from the redirect). The picks cannot be handed over before the decision's register, because the coverage stage has them only 1,680 ps after the clock. The path needs a boundary exception across `nfe_uoc_decide`, `nfe_uoc_stream` and `nfe_uopq`, which has not been set. From the registers, `stream_uop_o` passes by 119.9 ps and `stream_valid_o` by 953.3 ps, and `stream_valid_o` passes by 172.6 ps from the decision inputs |
| `nfe_uoc_tags` alone misses 400 MHz at the slow corner by 1,509.4 ps (`make synth UNIT=nfe_uoc_tags`, worst path from `inval_way_i` to `lk_kill_o`) | the I-cache report of the tag stage (1,950 ps) reaches the kill bits of the launch-cycle lookup in the same cycle, an input-to-output path. `lk_set_i` to `lk_kill_o` and `lk_tag_o` (-488.7 ps) and `clr_valid_i` to `lk_kill_o` (-502.9 ps) are input to output under the default budgets between the parts of `nfe_uoc`. `lk_read_i` passes at its 1,950 ps (+500.0 ps) |
| `nfe_align` alone misses 400 MHz at the slow corner by 2,080.6 ps (`make synth UNIT=nfe_align`, worst path from `blk_start_i` to `uoc_dec_pop_o`) | the block and decision inputs reach the pop, the ready (`blk_ready_o`, -2,053.6 ps) and the straddle report in the same cycle, and `lookup_ftq_idx_i` is passed on to `ftq_rd_idx_o` (-21.4 ps), all input to output. `lookup_valid_i` passes at its 1,950 ps (+261.0 ps), and so do `blk_next_valid_i` and `blk_next_parcel_i` from the I-cache tag stage (+303.2 and +464.3 ps) |
| `nfe_uoc` as a whole alone misses 400 MHz at the slow corner by 4,037.1 ps (`make synth UNIT=nfe_uoc`, 690,866 cells, worst path from `u_build.part_q` to the write data of a metadata register file in `u_tags`) | the write phase of the build (see the next line) is the worst path, and the same path gives -3,869.0 ps in `make synth`. The inputs reach the same register files through the decision stage and the build (`lookup_read_i` -2,655.3 ps, `inval_set_i` -2,561.5 ps, `lookup_asid_i` -2,494.7 ps, `lookup_read_start_i` -2,414.5 ps) and the credit input through the stream stage, the decision stage and the build (`stream_free_i` -1,632.8 ps). `stream_valid_o` passes (+195.4 ps) |
| the micro-op cache build alone misses 400 MHz at the slow corner (`make synth UNIT=nfe_uoc_build`: worst slack -4,273.2 ps from `bc_tag_i` to `wr_meta_o`, register to output -3,489.9 ps, register to register -1,916.5 ps, -2,699.0 ps from the I-cache report `inval_set_i` at its 1,950 ps, 145,979 cells) | the write phase searches the tags of its set, decides append, skip and victim and assembles the line, its tag and its metadata row in one cycle, and `lock_ways_i`, `data_busy_i`, the I-cache report and the redirect gate the line write, clears, ageing and fill read in that cycle. The decoder groups, the block records and the macro outputs now reach registers only, with 860 ps or more of slack at the unit's input budget. Splitting the write phase needs a registered search and a registered line, with a check of the tags and locks that change between them, which has not been done |
| the fetch replay on a micro-op cache data parity error is not built | a data parity error is still found beside the coverage test, over every stored micro-op of the lines a block uses, and turns the block into a miss that invalidates its window, so the parity check has not moved into the stream stage. The replay's priority against redirects, its directed cases (a replay meeting a back-end redirect in the same cycle and in the next), the `--parity-flips` run on streamed data that would exercise it, and the assertion that no micro-op of a block with a parity error reaches the queue are not written. Review findings R24 and R25 wait for it |
| the rewritten micro-op cache decision and stream stages, their data capture registers, the handshake of `nfe_align` with its completion of a lone straddler from the I-cache tag stage, the drop of an ITLB walk accepted under another context and the reset term of the queue valids have no mutant rows of their own | rows 34, 36, 42, 133 and 135 to 142 left the table with their lines, and no draw has been made over the new lines |
| `nfe_bpu` drives `s0_wr` to the FTQ from its inputs `ftq.full`, `redirect.valid`, `redirect.halted` and the BTB and indirect-table write enables and banks of `nfe_ctrl`, and the two read ports of `nfe_ftq` (`rd_icache`, `rd_align`) return an entry for an index given in the same cycle, with the s1 rewrite bypassed into it. Neither is one of the boundary exceptions of "Unit boundaries" in the architecture document | the bank conflict would need the banks that training writes in the next cycle from `nfe_ctrl`, registered in `nfe_bpu`, and the BPU bench presents its writes in the cycle of the lookup they meet. The read ports would need `nfe_icache` and `nfe_align` to give the index a cycle early, so that the FTQ registers the entry and the s1 rewrite |
| `make pnr` fails: of the four units laid out, only `nfe_decode` passes its check | see "Layout". `nfe_ctrl` misses setup at WC by 25.8 ps on `redirect_ftq_idx_o`, whose 100 ps budget is less than the 110 ps clock-to-output of its register at WC. `nfe_itlb` misses by 123.0 ps at WC and 63.4 ps at BC on the path from `rst_i` to `l2tlb_req_valid_o` (see the next line), and passes on every other path (+11.1 ps at WC). `nfe_align` misses by 2,100.0 ps at WC on its input-to-output path from the block inputs to the pop (see its synthesis line above). `nfe_decode` passes every check. |
| `rst_i` gates valid outputs in the same cycle (`l2tlb_req_valid_o` of `nfe_itlb`, and the valids of the other units that must be quiet in the first reset cycle) | the port must be quiet from the first cycle of reset, before any register has been reset, so the path from `rst_i` to the port is combinational. Under the unit budgets an input-to-output path has no time, and synthesis does not time paths from `rst_i` because the reset is buffered only in the layout |
| `nfe_ftq`, `nfe_uopq`, `nfe_bpu`, `nfe_icache` and `nfe_uoc` have not been laid out | at the sizes of `make pnr` they synthesize to 76,463, 68,651, 129,215, 262,812 and 483,935 cells, and the layouts run here took 5.6 GB for 10,854 cells and 10.9 GB for 24,816, so the larger units would need more memory than the 24 GB of this machine (`nfe_decode` peaked at 22.6 GB for 56,944 cells) or many hours each. Each of these units also misses 400 MHz in synthesis alone at these sizes (`NFE_PARAMS="<sizes>" make synth UNIT=<module>`: -429.0 ps for `nfe_ftq`, -185.0 for `nfe_uopq`, -670.5 for `nfe_bpu`, -3,212.4 for `nfe_uoc`, and the full-size figure of `nfe_icache` above), so its layout would fail the setup check. `make pnr` runs them all, one after the other |
| the gate-level check (`make gates`) has not passed on the synthesized netlist | Icarus needs about 17 GB for the 1.66 million cells and stopped at its limit, and the Verilator build of the harness from the netlist was not completed (see "Gate-level check") |
| the observation point `u_icache_fill_if` of the interface specification, which shows each fill buffer allocation with the FTQ entry of the allocating lookup, is not in the design | the harness cannot see which lookup allocated a read, so its check of `arprot` bit 0 falls back on the blocks of the read's line (see the weaknesses). `dv/harness/nfe_fill_monitor.sv` is built in, and the check takes the allocations from it, once `nfe_top` declares the instance |
| mutant rows 143, 145 and 150 of the ITLB and the I-cache tag stage survive | rows 143 and 145 let a walk fault record clear early or a lookup beside an install start a walk, which only adds walks. Row 150 drops the wrong set on a data parity error in the second line of a crossing block, which no run produces; see the notes of the rows |
| no stall event counts replayed lookups | the nine events of the interface have no such event; the harness counts them from the observation points |
| `--axi-errors` fails a run that reads no line outside the executed code | the harness puts errors only on lines the program never executes, and small programs may read none; such lines are kept out of the lists |

Weaknesses found by the unit designers, the verifiers, the reviews and the
runs, none of which fails a test:

| weakness | effect |
| --- | --- |
| the carry register of `nfe_decode` holds up to seven micro-ops, the rest of a group whose lane 0 completes the block before | about 2,540 flops. The second stage also stops for one cycle when a block that holds nothing but a straddler follows a block whose micro-ops still wait in the carry register |
| the FTQ trusts the back end to commit in order and to name live entries | only the bound checker catches a protocol error, such as a mispredict that arrives after the commit of its named micro-op, whose entry would then not be trained |
| training uses the FTQ metadata row read in the cycle before, so an entry must not be released in or before the cycle of its s1 write | the interface allows no such release, because a redirect or commit names a delivered micro-op; `a_train_meta_fresh` checks it in simulation, and the FTQ proofs cover only the read address, since the property with the s1 write did not finish an induction step in 5 minutes |
| the micro-BTB keeps full 41-bit tags and targets | about 2,800 flops |
| an inclusive redirect at a 32-bit instruction on the last parcel before a page end sets the entry's end one parcel past the block limit | no stage reads that end afterwards, since training uses the recorded redirect |
| `tb-uoc` offers the stream stage a free count of 0 or 8 only | a variant that offered counts from 0 to 8 made seed 4 at 64 sets stream wrong micro-ops at cycle 12,819 on the stream stage of the release before, which was not analysed. The present stream stage passed seeds 1 to 6 at 64 sets with that variant on a scratch copy, which was not committed |
| the harness commits a micro-op only after its successor is delivered | commits closer to delivery are not exercised at the top level |
| the stop after a fault micro-op is checked at `u_uoc_wr_if` for streamed blocks, and for decoded blocks only when one of their micro-ops is presented | a decoded block written behind a fault and flushed by the redirect before it reaches the head is not seen by the harness, nor is a fault micro-op that an interrupt flushes before its delivery. The bound queue checker (`nfe_uopq_chk`) asserts that neither producer writes while the queue's own `open` is low, which does not catch an `open` that stays high after a fault |
| without `u_icache_fill_if`, the harness takes every block of a read's line that was in fetch after the buffer's previous last beat as a possible allocating lookup, with every privilege that `priv_i` showed while the block was in fetch, and takes a block's lines from the page tables in memory and from every L2 TLB walk of its page since reset | a read first presented after a privilege change, whose line belongs to a block that the change flushed, is accepted with either privilege (44 of 1,446 reads on the seed 41 line, 16 of 299 on seed 34 and 12 of 130 on `priv_change_fills`). A read presented before the change is held to the privilege before it |
| stall events 1, 2 and 8 are checked by the harness against windows and bounds, not cycle by cycle | their conditions are not visible at the ports |
| the harness names the stage that held a slow hit redirect from the cycles of the s0 write, decision and first queue write of its block, and lists what the ports showed in those cycles | that evidence coincides with the delay and is not shown to cause it |
| the I-cache miss event is matched against the reads and queued installs of every line, not of the line that the missing block needs | an event of a block whose own line is already installed is accepted while another line is read or waits for its install |
| an install released after four held cycles in a row, when a second redirect falls within them, can meet the launch of the second to fourth block after that redirect | that block reads again, two cycles late. The first block after a redirect never meets an install, and no run showed a slow hit redirect from it |
| a training hold delays every step already taken by one cycle | a lookup after the hold may miss a write that it would otherwise have seen |
| when the successor write buffer is full, its oldest write takes the bank and the lookup it meets gets no hint | costs at most the bubble that a replay would |
| a block reached by falling through across 2^40 without translation takes the sign extension of its 41-bit start as PC and trap value of its access fault (0xffffff0000000000 where Spike gives 0x0000010000000000) | only the trap value of a straddler into such a block is built on 64 bits. Spike's default memory ends far below 2^40, so no harness run reaches it |
| the micro-op cache misses by design on a straddling instruction whose tail lies beyond its own block's line, on a fall-through boundary between a LUI or AUIPC and its ADDI, and on a decoded block that arrives while the build buffer is still writing | lower hit rate |
| the micro-op cache tags are about 33,000 flops (87 a line), and at `UOC_SETS` 64 half of each 64-row data macro is unused | area |
| the micro-op cache flip monitor of the harness (`nfe_uoc_flip`) takes the last read of a data macro as the read that a hit streams from | a macro can now be read for another row while a captured line waits for its load, so a flip made in a captured line after its read and before that later read would be reported as streamed without detection, although the capture register holds the line from before the flip. No run has shown it |
| every micro-op cache data macro has a capture register of 1,176 flops, 14,112 in all, and their parity results, rows and the capture bits of the undecided blocks take 204 more | area, for one hit per cycle whatever the windows and ways of consecutive blocks |
| the I-cache data check bits are 8,192 flops, and a tag parity error clears one way per cycle | area, and a re-read per way on a multi-way error |
| Spike turns an NA4 write into NAPOT at 4 KiB granularity, so no harness run shows the design an NA4 entry | the NA4-reads-as-OFF rule rests on the directed PMP bench |
| the pipeline Murphi model folds align and the two decode stages into two stages, before a third for the build's group register | see `doc/inclusion.rst` |
| the FTQ proofs run at depths 16 and 20 only, the queue proof runs at a depth of 24 and carries one payload bit, and the micro-op cache proof runs at two ways and is bounded at 8 cycles without the data macros and stream stage | the first line write is reachable in cycle 6, so the bound never reaches the removal of a line that was already valid; see `doc/formal.rst` |
| Verilator 5.052 does not bound a write through a variable index into a field of a packed array element, where SystemVerilog ignores an index out of range | before reset, registers start from random values, and such a write in `nfe_align` wrote past its array and crashed the TAGE_TABLES 8 sweep at seed 44. That write is now decoded. The other writes through a variable index have not been checked for it, and no sanitizer build of the harness is run |
| a unit bench of `make test` has no time limit of its own, and a harness run blocked in a call does not use processor time | it would hold CI until the run's overall time limit, which fails it |
| the `ftq-smoke` bench of the mutant table takes Verilator's default seed | its runs repeat only while that default stays fixed |
| mutants 4 and 28 are waived; their miters prove them equivalent only under an assumption on the BTB entries that hit, which `nfe_ctrl_chk` and `nfe_bpu_chk` assert in simulation and no proof covers | the assumption would need an invariant over every way and set of the BTB and over the FTQ metadata; see `doc/mutants.rst` |
| the proof of mutant row 115 assumes that no redirect is applied in the first cycle after reset, which rests on `nfe_ctrl` clearing the redirect valid at reset | a redirect there would keep the flag unloaded for a cycle more, which the proof's reset task does not cover; see `doc/mutants.rst` |
| the proofs of mutant rows 87 and 107 set undriven bits of their netlist to 0 in both copies, and that the design never reads them rests on reading | with a free value in each copy the induction did not finish; see `doc/mutants.rst` |
| the proof of mutant row 49 covers the BTB outputs in the cycles after a lookup, and that `nfe_bpu` uses them in no other cycle rests on reading | a miter of two whole copies of `nfe_bpu` would hold two copies of every prediction array |
| the proof of mutant row 61 covers the outputs of `nfe_tage` after a lookup since the last reset, at six tagged tables only, and that `nfe_bpu` uses them only while s1 is valid rests on reading | as for row 49 |
| `nfe_ram_1r1w` keeps its read data between reads only because the fakeregfile macros are taken to hold `rdata_out` while `ren_in` is low, which their Liberty view does not state | the macro models in `syn/models` assume it and no test of the real macros has checked it |
| the 32- and 64-deep macro builds of `nfe_ram_1r1w` are not run by any bench, and no test checks the elaboration error of an unsupported depth | only the 128-deep macro (single and stacked) is checked by `make tb-prim` |
| the stale-walk check takes a walk request as proof that the ITLB does not hold the page under the request's ASID | a design that walks a page it already holds, for a prefetch for example, would fail a run after a stale walk of that page although it kept nothing of the walk |
| a fault kept from a stale walk shows only when the page is fetched under the request's ASID again before a walk replaces the record | in `walk_asid_race` the new space's own path walks the page that faults there, and in `walk_bare_race` every return to ASID 0xf1 is a context-change redirect. Neither case showed a kept fault on the present design, which may keep none or lose it at either event |
