Natchez-FE interface specification
==================================

Natchez-FE is the instruction front end of an out-of-order RV64GC core. It
predicts one fetch block per cycle, fetches the block through an ITLB and a
32 KiB I-cache, decodes it and hands up to six micro-ops per cycle to rename.
The back end returns redirects and commits. This chapter specifies what is seen
at the ports of ``nfe_top`` and the prediction state that a reference model must
reproduce bit for bit. Internal structure is described in the architecture
chapter.

The block has one clock (``clk_i``) and one synchronous active-high reset
(``rst_i``). Every port is sampled and driven on the rising edge of ``clk_i``.

Parameters
----------

=============== ======= ========== ==============================================
parameter       default range      meaning
=============== ======= ========== ==============================================
``FTQ_DEPTH``   48      16 to 64   fetch target queue entries
``UOC_SETS``    64      16 to 64   micro-op cache sets
``TAGE_TABLES`` 6       4 to 8     tagged TAGE tables
=============== ======= ========== ==============================================

An FTQ index is carried on 6 bits at every port whatever ``FTQ_DEPTH`` is. Its
value is always below ``FTQ_DEPTH``. Entries are used in ring order, so the
entry after ``FTQ_DEPTH - 1`` is entry 0.

Addresses
---------

Fetch addresses are 41-bit values that sign-extend to the 64-bit PC. Every PC
on a port is the sign extension of such a value. Physical addresses are 40 bits
wide. Translation is active when ``satp_i[63:60]`` is 8 (Sv39) and
``priv_i`` is below 3. In that mode an address whose bits 40 to 38 are not all
equal gives an instruction page fault. Without translation, an address with
bit 40 set gives an instruction access fault. A redirect target whose bits 63
to 41 are not all equal to bit 40 cannot be represented, and the behavior for
it is listed as a known issue.

Ports
-----

Control and CSR inputs
~~~~~~~~~~~~~~~~~~~~~~

================= ===== ======== ===============================================
port              dir   width    meaning
================= ===== ======== ===============================================
``clk_i``         in    1        core clock
``rst_i``         in    1        synchronous reset, active high
``enable_i``      in    1        fetch may start at ``boot_addr_i``
``boot_addr_i``   in    64       PC of the first block after reset
``satp_i``        in    64       satp CSR (MODE, ASID, PPN)
``priv_i``        in    2        current privilege (0 U, 1 S, 3 M)
``pmpcfg_i``      in    16 x 8   pmpcfg byte of each PMP entry
``pmpaddr_i``     in    16 x 38  pmpaddr of each PMP entry (PA bits 39 to 2)
================= ===== ======== ===============================================

The CSR inputs may change at any time. The back end sends a context-change
redirect after every write to satp, pmpcfg or pmpaddr and after every xRET, and
the inputs hold their new values by the cycle in which that redirect is
registered. Blocks fetched after the redirect use the new values. The PMP check
is not built yet (see the known-issues list in the README), so the PMP inputs
have no effect.

Fetch starts one cycle after ``enable_i`` is first seen high out of reset.
Lowering ``enable_i`` later has no effect until the next reset.

Micro-op queue
~~~~~~~~~~~~~~

Up to six micro-ops are presented per cycle in slots 0 to 5. Valid slots are
packed from slot 0 and hold consecutive micro-ops in program order, slot 0 the
oldest. Every presented micro-op transfers in a cycle in which ``uop_ready_i``
is high. None transfers when it is low, and the same micro-ops (possibly with
more behind them) are presented again.

======================= ===== ========================================================
port                    width meaning
======================= ===== ========================================================
``uop_valid_o``         6     slot holds a micro-op
``uop_ready_i``         1     rename takes every presented micro-op
``uop_pc_o``            6x64  PC of the first instruction
``uop_instr_o``         6x32  raw bits of the first instruction (16-bit ones zero-extended)
``uop_einstr_o``        6x32  32-bit form of the first instruction (RVC expanded)
``uop_instr2_o``        6x32  raw bits of the ADDI of a fused pair, else 0
``uop_rvc_o``           6     first instruction is 16 bits long
``uop_fused_o``         6     micro-op is a fused LUI or AUIPC with ADDI
``uop_fu_o``            6x4   functional unit class
``uop_br_o``            6x3   control-transfer kind
``uop_rd_o``            6x5   destination register
``uop_rd_v_o``          6     destination is written
``uop_rd_fp_o``         6     destination is a floating-point register
``uop_rs1_o``           6x5   first source
``uop_rs1_v_o``         6     first source is read
``uop_rs1_fp_o``        6     first source is a floating-point register
``uop_rs2_o``           6x5   second source
``uop_rs2_v_o``         6     second source is read
``uop_rs2_fp_o``        6     second source is a floating-point register
``uop_rs3_o``           6x5   third source (always floating point)
``uop_rs3_v_o``         6     third source is read
``uop_imm_o``           6x64  immediate, sign-extended
``uop_ftq_idx_o``       6x6   FTQ entry of the block
``uop_offset_o``        6x4   parcel offset of the first instruction in its block
``uop_last_o``          6     last micro-op of its block
``uop_pred_taken_o``    6     block predicted to end with a taken branch
``uop_pred_target_o``   6x64  predicted start of the next block
``uop_fault_o``         6     fault micro-op
``uop_cause_o``         6x5   fault cause (mcause code)
``uop_tval_o``          6x64  fault trap value
======================= ===== ========================================================

``uop_pred_taken_o`` and ``uop_pred_target_o`` are meaningful on the last
micro-op of a block only and are 0 on every other micro-op. A fetch block that
contains no instruction start delivers no micro-op. The parcel offset is
counted in 2-byte parcels from the start of the block, so the PC of a micro-op
is the block start plus twice its offset.

Redirect
~~~~~~~~

============================ ===== ===========================================================
port                         width meaning
============================ ===== ===========================================================
``redirect_valid_i``         1     one redirect this cycle
``redirect_cause_i``         3     cause (table below)
``redirect_ftq_idx_i``       6     FTQ entry of the named instruction
``redirect_offset_i``        4     parcel offset of the named instruction
``redirect_target_i``        64    correct next PC
``redirect_kind_i``          3     resolved control-transfer kind of the named instruction
``redirect_taken_i``         1     named branch was taken
``redirect_rvc_i``           1     named instruction is 16 bits long
``redirect_br_target_i``     64    target of the named branch, taken or not
``sfence_vaddr_i``           64    SFENCE.VMA address (rs1 value)
``sfence_asid_i``            16    SFENCE.VMA ASID (rs2 value)
``sfence_rs1_zero_i``        1     SFENCE.VMA rs1 is x0
``sfence_rs2_zero_i``        1     SFENCE.VMA rs2 is x0
============================ ===== ===========================================================

===== ================ ========= ===================================================
value cause            includes  named instruction and target
===== ================ ========= ===================================================
0     mispredict       yes       the mispredicted instruction, target is its correct next PC
1     exception        no        the trapping instruction, target is the trap vector
2     interrupt        no        the next instruction not executed, target is the vector
3     debug halt       no        the next instruction not executed, target is ignored
4     FENCE.I          yes       the FENCE.I, target is its PC plus 4
5     SFENCE.VMA       yes       the SFENCE.VMA, target is its PC plus 4
6     context change   yes       the CSR write or xRET, target is the next PC
7     reserved                   ignored
===== ================ ========= ===================================================

A redirect names a micro-op that has been delivered. "Includes" means that the
named instruction executed and ends its block. An exception, interrupt or debug
halt names a micro-op that has not committed, and every older micro-op has
committed. The kind, taken and branch-target fields are used with cause 0 only.
A mispredict may name an instruction that is not a branch at all (kind 0),
which tells the front end that a predicted branch does not exist.

The redirect is registered on arrival. Micro-ops presented in the cycle in which
``redirect_valid_i`` is high are younger than the named instruction and must be
dropped by the back end. From the next cycle on, no micro-op of the old path is
presented. A debug halt stops prediction and fetch until the next redirect. The
redirect that ends the halt names the same instruction as the halt, with cause
interrupt, and restarts fetch at its target.

Every cause repairs the front end in the same way. The FTQ entry is cut after
the named instruction (includes) or before it (excludes), every younger entry is
discarded, and prediction restarts at the target with the return stack repaired
as described under Prediction. FENCE.I clears the I-cache. SFENCE.VMA removes
ITLB entries as the privileged architecture defines for its rs1 and rs2
operands.

Commit
~~~~~~

====================== ====== =================================================
port                   width  meaning
====================== ====== =================================================
``commit_valid_i``     6      slot holds a retired micro-op
``commit_ftq_idx_i``   6x6    FTQ entry of the micro-op
``commit_last_i``      6      micro-op ends its block
====================== ====== =================================================

Slots hold retired micro-ops in program order, slot 0 the oldest, and need not
be packed. The back end sets ``commit_last_i`` on a micro-op that was delivered
with ``uop_last_o`` set, and on the named instruction of a mispredict,
FENCE.I, SFENCE.VMA or context-change redirect. The front end releases an entry
when a flagged micro-op of it commits, when a micro-op of a younger entry
commits, or when an exception or interrupt redirect names it. A debug halt
keeps the entry it names until the redirect that ends the halt names it again.
An
entry is freed once training has read it, at most one per cycle after its
release. The FTQ has room for ``FTQ_DEPTH`` entries between the oldest entry not
yet freed and the prediction point, so a back end that never commits stops
prediction once the FTQ is full.

A mispredict, FENCE.I, SFENCE.VMA or context-change redirect must arrive no
later than the cycle in which its named micro-op commits. Commits of that cycle
are handled first. A redirect that names an entry already released in an
earlier cycle is a protocol error, which the bound checker of ``nfe_ftq``
reports.

AXI4 read master
~~~~~~~~~~~~~~~~

===================== ===== ==============================================
port                  width meaning
===================== ===== ==============================================
``m_axi_arvalid_o``   1     read address valid
``m_axi_arready_i``   1     read address ready
``m_axi_araddr_o``    40    line address, 64-byte aligned
``m_axi_arid_o``      3     fill buffer index
``m_axi_arlen_o``     8     always 3 (four beats)
``m_axi_arsize_o``    3     always 4 (16 bytes)
``m_axi_arburst_o``   2     always 1 (INCR)
``m_axi_arprot_o``    3     bit 2 set (instruction), bit 1 set (non-secure), bit 0 set above U mode
``m_axi_arcache_o``   4     always 4'b1111
``m_axi_rvalid_i``    1     read data valid
``m_axi_rready_o``    1     read data ready
``m_axi_rdata_i``     128   read data, lowest address in bits 7 to 0
``m_axi_rid_i``       3     fill buffer index
``m_axi_rresp_i``     2     0 OKAY, 2 SLVERR, 3 DECERR
``m_axi_rlast_i``     1     fourth beat
===================== ===== ==============================================

Every read is one line of four beats. At most eight reads are outstanding, one
per ID, and an ID is not reused before the beat with ``m_axi_rlast_i`` of its
previous read. Beats of one ID return in address order. Beats of different IDs
may return in any order and interleave. ``m_axi_rready_o`` is high in every
cycle out of reset except the first. ``m_axi_arvalid_o``, once high, stays high
with the same address and ID until ``m_axi_arready_i``. A SLVERR or DECERR on
any beat makes the whole line an error. The line is not installed, and a demand
fetch waiting for it receives an instruction access fault.

A line is read once while a read of it is outstanding, so two reads in flight
never carry the same address. The fill of a line completes on AXI even when the
block that needed it was flushed, and it is installed unless a FENCE.I redirect
was registered after the read was issued.

L2 TLB
~~~~~~

=========================== ===== ================================================
port                        width meaning
=========================== ===== ================================================
``tlb_req_valid_o``         1     walk request
``tlb_req_ready_i``         1     walker accepts the request
``tlb_req_vpn_o``           27    virtual page number (address bits 38 to 12)
``tlb_req_asid_o``          16    ASID from ``satp_i``
``tlb_resp_valid_i``        1     walk result, one cycle
``tlb_resp_ppn_i``          28    PPN of the leaf PTE
``tlb_resp_level_i``        2     leaf level: 0 4 KiB, 1 2 MiB, 2 1 GiB
``tlb_resp_perm_i``         8     leaf PTE bits 7 to 0 (D A G U X W R V)
``tlb_resp_page_fault_i``   1     walk found no valid leaf
``tlb_resp_access_fault_i`` 1     walk read failed
=========================== ===== ================================================

One walk is outstanding at a time. The request holds its VPN and ASID until
``tlb_req_ready_i``. The walker takes the root table from ``satp_i`` in the
cycle it accepts the request, so a walk and the ASID it is installed under
always belong to the same context. The response comes one or more cycles after the request
was accepted, always accepted, with no ready. The walker uses the root table of
``satp_i`` and reports a page fault for an invalid PTE, a reserved W-without-R
leaf, a non-leaf PTE at level 0 and a misaligned superpage. It reports the leaf
as found, and the ITLB checks permissions on every fetch: X must be set, A must
be set, U must be set in U mode and clear in S mode. A failed check gives an
instruction page fault. The ITLB installs the leaf with its ASID unless G is
set. A walk that was outstanding when an SFENCE.VMA redirect was registered
completes but is not installed, and the fetch that needed it walks again.

Stall events
~~~~~~~~~~~~

``event_o`` has one bit per event. A bit is high in the cycle after each cycle
in which its event occurs, because the outputs are registered. The numbers are the bit positions, also given in ``include/nfe_regs.h``.

===== ======================== ====================================================
bit   event                    counted cycle
===== ======================== ====================================================
0     delivery bubble          ``uop_ready_i`` high and no micro-op presented
1     I-cache miss             a demand fetch waits for a fill
2     ITLB miss                a demand fetch waits for a walk
3     UOC miss                 a block goes through the decoder (``dec_pop`` without ``dec_hit``)
4     override bubble          s1 overrides the s0 prediction
5     predecode correction     a correction is applied
6     redirect recovery        between a registered redirect and the next delivered micro-op
7     FTQ full                 prediction stalls on a full FTQ, not counted during a debug halt
8     queue full               a producer waits for room in the micro-op queue
===== ======================== ====================================================

Reset
-----

Reset clears every control state and every valid bit. Array contents are not
reset. While ``rst_i`` is high and in the first cycle after it falls, no port
accepts a transfer: ``m_axi_arvalid_o``, ``m_axi_rready_o``,
``tlb_req_valid_o`` and ``uop_valid_o`` are low, and redirect, commit and
``tlb_resp_valid_i`` are ignored. The AXI interconnect and the L2 TLB must be
reset with the block, because a response to a request from before the reset
cannot be told apart from a new one.

Micro-op fields
---------------

Decoding follows the RISC-V unprivileged ISA for RV64IMAFDC with Zicsr and
Zifencei. A 16-bit instruction is expanded to its standard 32-bit equivalent
(for example C.MV to ADD rd, x0, rs2 and C.J to JAL x0), and every field below
is taken from the 32-bit form in ``uop_einstr_o``.

Register fields. A register field is valid when the format of the instruction
has it, except that an integer rd or rs1 or rs2 equal to x0 is not valid. A
floating-point register is valid whenever the format has it. When a field is
not valid its number and its floating-point flag are 0.

============================================ ========== ===== ===== ===== ===== =====
instruction group                            fu         rd    rs1   rs2   rs3   imm
============================================ ========== ===== ===== ===== ===== =====
LUI, AUIPC                                   ALU (0)    x     .     .     .     U
JAL                                          JUMP (2)   x     .     .     .     J
JALR                                         JUMP (2)   x     x     .     .     I
BEQ to BGEU                                  BRANCH(1)  .     x     x     .     B
LB to LWU, LD                                LOAD (5)   x     x     .     .     I
FLW, FLD                                     LOAD (5)   f     x     .     .     I
SB to SD                                     STORE (6)  .     x     x     .     S
FSW, FSD                                     STORE (6)  .     x     f     .     S
OP-IMM, OP-IMM-32                            ALU (0)    x     x     .     .     I
OP, OP-32 without M                          ALU (0)    x     x     x     .     0
MUL, MULH, MULHSU, MULHU, MULW               MUL (3)    x     x     x     .     0
DIV, DIVU, REM, REMU and their W forms       DIV (4)    x     x     x     .     0
LR                                           AMO (7)    x     x     .     .     0
SC, AMOs                                     AMO (7)    x     x     x     .     0
FMADD, FMSUB, FNMSUB, FNMADD                 FMA (9)    f     f     f     f     0
FDIV, FSQRT                                  FDIV (10)  f     f     f/.   .     0
FADD, FSUB, FMUL, FSGNJ*, FMIN, FMAX         FPU (8)    f     f     f     .     0
FCVT between S and D                         FPU (8)    f     f     .     .     0
FEQ, FLT, FLE                                FPU (8)    x     f     f     .     0
FCVT to integer, FMV.X.W, FMV.X.D, FCLASS    FPU (8)    x     f     .     .     0
FCVT from integer, FMV.W.X, FMV.D.X          FPU (8)    f     x     .     .     0
CSRRW, CSRRS, CSRRC                          CSR (11)   x     x     .     .     Z
CSRRWI, CSRRSI, CSRRCI                       CSR (11)   x     .     .     .     Z
FENCE, FENCE.I                               FENCE(12)  .     .     .     .     0
SFENCE.VMA                                   FENCE(12)  .     x     x     .     0
ECALL, EBREAK, MRET, SRET, WFI               SYSTEM(13) .     .     .     .     0
============================================ ========== ===== ===== ===== ===== =====

In the table x is an integer register, f a floating-point register and a dot a
field that is not used. FSQRT has no rs2. The immediates are the standard I, S,
B, U and J immediates sign-extended to 64 bits. Z is the CSR address
(bits 31 to 20) zero-extended.

The control-transfer kind follows the return-address hints of the
unprivileged ISA, where a link register is x1 or x5.

===== ======== ===========================================================
value kind     instructions
===== ======== ===========================================================
0     none     every other instruction
1     cond     BEQ to BGEU
2     jump     JAL whose rd is not a link register
3     call     JAL whose rd is a link register
4     ind      JALR that is neither call nor return
5     icall    JALR whose rd is a link register
6     ret      JALR whose rs1 is a link register and whose rd is not
===== ======== ===========================================================

Fusion. A LUI or AUIPC and the ADDI that directly follows it are delivered as
one micro-op when both are 32 bits long, both belong to the same fetch block,
the ADDI's rd and rs1 equal the LUI or AUIPC's rd, and that rd is not x0. The
fused micro-op has the PC, raw bits and expanded bits of the LUI or AUIPC,
``uop_instr2_o`` holds the ADDI, rd is valid, no source is valid, and the
immediate is the U immediate plus the sign-extended ADDI immediate, as a 64-bit
sum. The pair is always fused when these conditions hold.

Illegal instructions. An encoding that is not an instruction of RV64IMAFDC,
Zicsr or Zifencei is illegal. This includes the all-zero parcel and the
reserved RVC encodings (for example C.ADDI4SPN with a zero immediate, C.LUI and
C.ADDI16SP with a zero immediate, C.LWSP and C.LDSP with rd x0, C.JR with rs1
x0). HINT encodings are legal. Rounding-mode values, CSR numbers and privilege
are checked by the back end, not here. An illegal instruction becomes a fault
micro-op with cause 2 and the raw instruction bits as trap value.

Fault micro-ops. A fault micro-op has ``uop_fault_o`` set, fu 15, no valid
register, immediate 0, ``uop_einstr_o`` and ``uop_instr2_o`` 0, and
``uop_instr_o`` 0 except for an illegal instruction. It is the last micro-op of
its block, and fetch stops after it until the next redirect.

===== ============================ ==========================================================
cause meaning                      PC and trap value
===== ============================ ==========================================================
1     instruction access fault     PC of the instruction, trap value the address of its first parcel that faulted
2     illegal instruction          PC of the instruction, trap value its raw bits
12    instruction page fault       PC of the instruction, trap value the address of its first parcel that faulted
===== ============================ ==========================================================

A 32-bit instruction whose second parcel lies on a page that faults therefore
has the PC of its first parcel and the address of the second page as trap value.

Fetch blocks
------------

A fetch block starts at a parcel address S and covers up to 16 parcels. Its
limit L is 16 parcels or the number of parcels to the end of the 4 KiB page,
whichever is smaller. The block ends at its final predicted end, given as the
offset of its last parcel. An instruction belongs to the block that holds its
first parcel, and a 32-bit instruction that starts on the last parcel of a
block takes its second parcel from the next block. A block whose only parcel is
the second half of such an instruction holds no instruction.

Blocks are numbered by FTQ index in ring order. Micro-ops are delivered in
block order, and within a block in address order.

Prediction
----------

This section defines every prediction of the main BTB, the bimodal base and the
return stack as a function of the commit stream and of the cycles of lookups
and training steps, so that a reference model can reproduce it. The micro-BTB
(s0) only saves a bubble and is not part of this definition.

State
~~~~~

==================== =====================================================================
state                contents
==================== =====================================================================
BTB                  1,024 sets of 4 ways, each way a valid bit and an entry
BTB entry            tag (20 bits), fall-through count ft (1 to 16), slot 0 and slot 1
BTB slot             valid, kind, end offset (0 to 15), target (41 bits)
bimodal              two tables (slot 0 and slot 1) of 4,096 two-bit counters
return stack         32 entries of 41 bits and a 5-bit pointer
==================== =====================================================================

Reset clears the BTB valid bits, the return-stack pointer and the return-stack
entries. Counters are not reset. The definitions below never read a counter
that has not been written.

For a block start S, the BTB set is S[14:5] XOR (S[4:1] shifted left by 6),
the tag is S[30:15] followed by S[4:1], and the bimodal index is S[16:5] XOR
(S[4:1] shifted left by 8). The parcel bits S[4:1] are folded into the upper
index bits because consecutive fall-through blocks share them. The BTB and
bimodal arrays are split into four banks by S[6:5], which is also bits 1 to 0
of the set and of the index, so consecutive blocks use different banks.

Final prediction
~~~~~~~~~~~~~~~~

The final prediction of a block start S with limit L is made in s1 from the
state described below.

1. The set of S is read. The entry hits if a way is valid and its tag equals
   the tag of S. The lowest such way is used.
2. On a miss the block ends at L - 1 and is not taken. The next block starts at
   S + 2L.
3. On a hit, F = min(ft, L). A slot is active when it is valid and its end
   offset is below F. Inactive slots are reported with their valid bit clear.
4. Active slots are tried in order, slot 0 first. A cond slot is taken when its
   counter is 2 or 3. A slot of any other kind is always taken.
5. The first taken slot ends the block at its end offset. The next block
   starts at the return-stack top for a ret slot and at the slot's target for
   every other kind.
6. Without a taken slot the block ends at F - 1 and the next block starts at
   S + 2F.

The final prediction is reported as follows. The target is always the start
of the next block, taken or not. The taken slot is 0 when the block is not
taken. On a miss both slots are reported as 0. The metadata holds the way that
hit (0 on a miss), the valid bits of the four ways of the set at the launch of
the lookup, the entry read (0 on a miss), and for each slot its counter when the
slot is active and cond, and 0 otherwise.

The return stack is then updated by the taken slot: a call or icall pushes
S + 2(end + 1), and a ret pops. A push increments the pointer modulo 32 and
writes the entry at the new pointer, overwriting the oldest entry when the stack
is full. A pop decrements the pointer modulo 32. The top is the entry at the
pointer.

Final predictions are made in the order in which s1 handles blocks, wrong path
included. A block in s1 or s0 when a redirect is registered is discarded and
has no effect on the return stack.

Snapshot and repair
~~~~~~~~~~~~~~~~~~~

Each block records a snapshot of the return stack before its own update: the
pointer and the top entry. A redirect that names entry k at offset o restores
the pointer and the top entry from the snapshot of k. If the redirect includes
the named instruction, a call or icall at o then pushes its PC plus its length,
and a ret at o pops. The named instruction's kind comes from a mispredict
redirect or from predecode for a predecode correction. Other causes restore the
snapshot only. The next block predicted after the
redirect starts at the redirect target and sees the repaired stack.

Training
~~~~~~~~

The training pointer visits committed entries in order, one per cycle at most.
The training step of the entry taken in cycle t writes the BTB and bimodal
arrays in cycle t + 2. A lookup launched in a cycle after the write sees it.
When a write and a lookup need the same bank in one cycle, the write is done and
the lookup is launched again in the next cycle. A lookup therefore sees exactly
the writes of the cycles before its launch. The launch cycle of a block is the
cycle before its final prediction.

Training uses only what the entry recorded at prediction time, never a new
array read:

========== ===============================================================================
item       contents
========== ===============================================================================
S          block start
P          final prediction: hit, end, taken, taken slot, target, slots as reported
M          way that hit, valid bits of the 4 ways of the set, the entry read, both counters
R          the last redirect that named the entry: offset o, includes, kind, taken, length,
           branch target
========== ===============================================================================

The last executed parcel X of the block is P's end without a redirect, o plus
the length of the named instruction minus one parcel when R includes it, and
o - 1 when R excludes it. A slot of P executed when its end offset is at most
X. The direction of an executed cond slot is:

- R's taken bit when R includes the slot's instruction (end equals X) and R's
  kind is cond,
- taken when there is no redirect and the slot is P's taken slot,
- not taken otherwise.

The new entry E' starts as M's entry on a hit, or on a miss as an empty entry
with the tag of S, ft 16 and both slots invalid. When R includes an
instruction, R changes E' as follows, with e = X:

- Kind none: a valid slot whose end offset is e is cleared.
- Any other kind, when the instruction would cross the block limit (e at least
  L): if it crosses the 4 KiB page, nothing changes. Otherwise ft is set to o
  and every slot whose end offset is at least o is cleared.
- A valid slot whose end offset is e takes R's kind and branch target. A
  slot 0 that would take a kind other than cond is cleared instead, and the
  branch is inserted as below.
- Otherwise, if R's branch was taken, a slot of R's kind with end e and R's
  branch target is inserted, and ft is set to 16 if it was at most e.

Insertion lists the valid slots of E' and the new slot by end offset. With
three in the list, the one with the largest end that is not the new slot is
dropped. One slot goes to slot 0 if it is cond and to slot 1 otherwise. With
two, the first goes to slot 0 and the second to slot 1 if the first is cond.
Otherwise the first goes to slot 1 and the second is dropped.

The way written is M's way on a hit. On a miss it is the lowest way whose valid
bit was clear in M, or S[16:15] when all four were valid. E' is written with its
valid bit set when it differs from M's entry or when the lookup missed, and
only when R includes an instruction of a kind other than none, or clears a
slot. An entry is never written for a block whose lookup missed unless a slot
is inserted.

Each cond slot of E' has a counter written in the bimodal table of its slot
at the index of S when its value changes:

- a slot that was an active cond slot in P at the same slot position, with the
  same end offset, starts from its counter in M. Executed, it moves one step
  toward its direction, saturating at 0 and 3.
- a slot that was an active cond slot in P at the other position, with the same
  end offset, starts from that counter, moves in the same way, and is always
  written.
- any other cond slot (new, changed in kind, or not active in P) gets 2 when it
  executed taken, and 1 otherwise. It is always written.

Counters are written in the same cycle as the entry's BTB write, two cycles
after the training step, whether or not the BTB entry itself is written.
Cleared, invalid and dropped slots are written as all zeros.

Observation points
------------------

A monitor bound into ``nfe_top`` reads the following interface instances. They
are part of the specification, and their names do not change.

============================== =================================================================
signal                         meaning in the cycle it is high
============================== =================================================================
``u_bpu_ftq_if.s0_wr``         a block is written: ``s0_idx``, ``s0_start``, ``s0_snap``
``u_bpu_ftq_if.s1_wr``         final prediction ``s1_pred`` and metadata ``s1_meta`` of ``s1_idx``
``u_bpu_ftq_if.s1_override``   the s0 block of this cycle is discarded and s0 restarts
``u_redirect_if.valid``        a registered redirect is applied (all its fields)
``u_ftq_ctrl_if.tr_take``      training step of ``tr_idx`` with the entry ``tr_entry``
``u_train_if.btb_we``          BTB write of ``btb_entry`` to ``btb_set``, ``btb_way``
``u_train_if.bim_we``          counter writes of ``bim_ctr`` at ``bim_idx``
``u_uoc_align_if.dec_pop``     the fetch path takes block ``dec_ftq_idx``, streamed by the
                               micro-op cache when ``dec_hit`` is high and decoded otherwise
``u_uoc_wr_if.valid``          with ``u_uoc_wr_if.ready``, streamed micro-ops enter the queue
============================== =================================================================

``s0_snap`` is the return-stack pointer and top before the written block, so
the first block written after a redirect shows the repaired stack.

Where requests meet
-------------------

=============================================== ================================================================
collision                                       outcome
=============================================== ================================================================
back-end redirect and predecode correction      the back-end redirect is applied and the correction is dropped
in one cycle
predecode correction for a block that an        dropped
applied redirect flushes
training write and lookup on one bank           the write is done, the lookup is launched again next cycle
fill write and fetch read of one data macro     the fill is written, the fetch read waits one cycle
FENCE.I and a fill in flight                    the fill completes on AXI and is discarded, a demand fetch for
                                                its line reads it again
SFENCE.VMA and a walk in flight                 the walk completes and is not installed
redirect in the cycle a fill returns            the fill is installed, the flushed fetch does not use it
two fetches of one line                         one read, both wait for it
prefetch and demand fetch of one line           one read, the demand fetch waits for the prefetch fill
commit and redirect in one cycle                commits are handled first, then the redirect
I-cache line report and a UOC lookup whose      the block misses in the micro-op cache and is decoded, and it is
block reads that line                           not built
I-cache line report and a UOC window matched    the window is invalidated and the block misses
by a lookup in the same cycle
I-cache line report and a UOC line write that   the line is left invalid and the rest of that build is dropped
names the reported line
I-cache line report between a UOC lookup and    the decision is a miss
its decision
I-cache line report after a hit decision        the hit is delivered, from data read before the report
UOC line write and a lookup of the same set     the lookup ignores the written way
UOC line write and a data read of its macro     the read is done, the write waits
FENCE.I or SFENCE.VMA and a UOC build           the build is dropped and writes nothing
predecode correction and a hit decided before   the hit is delivered
the corrected block
=============================================== ================================================================

Micro-op cache
~~~~~~~~~~~~~~

No micro-op is delivered from a window whose bytes are no longer valid in the
I-cache or whose translation was fenced. A micro-op delivered from the
micro-op cache equals what the decode path delivers for the same block, and
the micro-op queue cannot tell the two paths apart. A block is streamed only
when the decision observed at ``u_uoc_align_if.dec_pop`` says so, and a block
whose fetch faulted, whose taken end is not a stored branch of the predicted
kind, whose end falls inside a fused pair, or whose end lies before its first
instruction is always decoded. A fall-through block after a decoded block is
decoded too, unless the decoded block ended with an instruction that continues
into it. The UOC miss event (bit 3 of ``event_o``) counts the blocks decoded
this way.
