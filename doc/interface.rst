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
entry after ``FTQ_DEPTH - 1`` is entry 0. The first block after reset takes
entry 0.

Addresses
---------

Fetch addresses are 41-bit values that sign-extend to the 64-bit PC. Every PC
on a port is the sign extension of such a value. Physical addresses are 40 bits
wide. Translation is active when ``satp_i[63:60]`` is 8 (Sv39) and
``priv_i`` is below 3. In that mode an address whose bits 40 to 38 are not all
equal gives an instruction page fault. Without translation, an address with
bit 40 set gives an instruction access fault. A redirect target whose bits 63
to 41 are not all equal to bit 40 is not fetched either. It gives one fault
micro-op whose PC and trap value are the whole 64-bit target, with cause 12
when translation is active and cause 1 otherwise.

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
registered. Blocks fetched after the redirect use the new values. Micro-ops
presented between a change and its redirect are flushed by it, and their
contents are not defined.

``boot_addr_i`` is sampled in the first cycle in which ``enable_i`` is seen
high out of reset, and fetch starts one cycle later. Lowering ``enable_i``
later has no effect until the next reset.

PMP check
~~~~~~~~~

Every fetch block is checked for execute permission on its physical page,
whether its micro-ops are then decoded or streamed from the micro-op cache. The
prefetcher checks each page it walks to, and issues no read for a page that the
check denies. The check works at a granularity of 4 KiB, so one result covers a
block. The address fields of ``pmpcfg_i`` select the mode of each entry:

===== ======= ===========================================================
A     mode    range
===== ======= ===========================================================
0     OFF     none
1     TOR     ``pmpaddr`` of the entry below (0 for entry 0) up to, not including, the entry's ``pmpaddr``
2     NA4     none, NA4 is not selectable at this granularity and reads as OFF
3     NAPOT   naturally aligned power of two given by the trailing ones of ``pmpaddr``
===== ======= ===========================================================

Bits 9 to 0 of ``pmpaddr_i`` lie below the granule. TOR reads them as zeros and
NAPOT reads bits 8 to 0 as ones, so the smallest NAPOT range is one page.
``pmpaddr_i`` carries the bits held in the register rather than its read-back
value, so bit 9 keeps what was last written to it even while the entry is OFF or
TOR, and a NAPOT range may be written before its entry is switched on. The
lowest-numbered entry whose range holds the page decides. It allows the fetch
when its X bit is set, or when ``priv_i`` is 3 and its L bit is clear. When no
entry holds the page, the fetch is allowed in M mode and denied in S and U
mode. A denied fetch gives an instruction access fault (cause 1) with the
address of the first parcel on the denied page as trap value. A page fault of
the translation is reported ahead of the PMP check, which only sees translated
addresses.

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
micro-op of a block only and are 0 on every other micro-op. On a fault
micro-op they are not defined. A fetch block that contains no instruction
start delivers no micro-op. The parcel offset is counted in 2-byte parcels from
the start of the block, so the PC of a micro-op is the block start plus twice
its offset.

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

Predecode corrections
~~~~~~~~~~~~~~~~~~~~~

``nfe_align`` raises a predecode correction for the first instruction of a
decoded block that meets one of the conditions below. It is applied through
``u_redirect_if`` with cause 7, always includes the named instruction, and
repairs the FTQ, the return stack and the history like any other redirect that
includes its instruction. Its fields are:

=============================================== ====== ======== ===== ===================================
condition                                       offset kind     taken target (next block start)
=============================================== ====== ======== ===== ===================================
direct jump or call not predicted taken         its    jump or  1     the jump's target
                                                first  call
                                                parcel
direct branch predicted taken with a target     same   its kind 1     the computed target
other than the predicted one
predicted taken end on an instruction that is   same   none     0     the parcel after the instruction
not a branch
predicted taken end on the first parcel of a    end    none     0     the parcel after that end
32-bit instruction (the instruction is          offset
delivered whole from the next block)
predicted taken end on the tail parcel of an    0      none     0     the parcel after that end
instruction begun in the previous block
=============================================== ====== ======== ===== ===================================

The branch target field carries the computed target for a direct branch and
the next block start otherwise, and the length field is that of the named
instruction (16 bits for the last two rows). A correction for a block that an
applied redirect flushes is dropped.

A direct jump or call that continues into the next block raises no correction
and is resolved by the back end. Where a predicted taken end falls on the first
parcel of a 32-bit direct jump or call, the fourth row (taken end on the first
parcel of a 32-bit instruction) applies, not the first.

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
are handled first. The named micro-op is committed with ``commit_last_i`` set,
so its commit releases the entry, and the redirect cannot follow in a later
cycle. A redirect that names an entry already released in an earlier cycle is
a protocol error, which the bound checker of ``nfe_ftq`` reports.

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
``m_axi_arprot_o``    3     bit 2 set (instruction), bit 1 set (non-secure), bit 0 set when the allocating lookup was above U mode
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
fetch waiting for it receives an instruction access fault. The fault falls on
the first instruction of the block that has a parcel on that line, with the
address of that parcel as trap value, and the older instructions of the block
are delivered.

A line is read once while a read of it is outstanding, so two reads in flight
never carry the same address. The fill of a line completes on AXI even when the
block that needed it was flushed, and it is installed unless a FENCE.I redirect
was registered after the read was issued. A line needed again after such a
FENCE.I gets a new fill buffer at once, and its read is issued after the last
beat of the discarded read. A read whose address is accepted in the cycle in
which the FENCE.I redirect is presented counts as issued before it. When both
lines of a line-crossing block miss, both reads are requested in the same cycle
if two fill buffers are free.

A fill buffer is allocated by a lookup, which is either a demand fetch that
misses or a prefetch probe, and a lookup that finds its line in a busy buffer
waits for that buffer and allocates none. Bit 0 of ``m_axi_arprot_o`` gives the
privilege of the allocating lookup, also when ``priv_i`` has changed before the
read is issued. A lookup has the privilege of its block. A block written by s0
after the redirect of an xRET or a trap has the privilege that ``priv_i`` holds
when that redirect is registered, and a block that the redirect flushes may
have the privilege from before or after the change.

An installed line stays valid until a later fill of its set replaces it, a
parity error invalidates it, or a FENCE.I or reset clears the cache. Every hit
also updates the pseudo-LRU state of its set, so any one later fill of the set
can take the way of a line, including a fill whose read was issued before the
line was installed.

I-cache parity. Every 32 bits of line data and every tag carry an even parity
bit, written with the line. A fetch checks the tags of every valid way in the
set of its first line, and of the next set when the block crosses into the
next line, and the parity of each 32-byte half that it reads from its hit
ways. On an error the line (one way per cycle for tag errors) is invalidated,
together with its micro-op cache windows, and the fetch is handled as a miss,
so the line is read again from AXI. A fetch never delivers a byte or uses a
tag whose parity check failed. Valid bits and replacement state are flops
without parity.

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
``tlb_req_ready_i``, also when ``satp_i`` changes meanwhile. The walker takes
the root table from ``satp_i`` in the cycle it accepts the request. When
``satp_i`` in that cycle is not in Sv39 mode or holds another ASID than the
request, the ITLB keeps nothing of the walk, neither the leaf nor a fault, and
the fetch that needed it walks again. An entry or a fault is therefore always
kept under the ASID whose tables were walked. The response comes one or more
cycles after the request was accepted, always accepted, with no ready. The walker uses the root table of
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
6     redirect recovery        counted in the cycle in which a redirect or predecode correction
                               is applied and in every later cycle until a micro-op transfers,
                               that cycle excluded
7     FTQ full                 prediction stalls on a full FTQ, also in the cycle in which a
                               redirect is applied, not counted during a debug halt
8     queue full               a producer holds a group of the block the queue expects and the
                               queue's free entries do not cover it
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

Fault micro-ops. A fault micro-op has ``uop_fault_o`` set, fu 15, kind 0
(``uop_br_o``), no valid register, immediate 0, and ``uop_einstr_o`` and
``uop_instr2_o`` 0. For an illegal instruction ``uop_instr_o`` holds its raw
bits and ``uop_rvc_o`` is set when it is 16 bits long. For a fetch fault both
are 0. A fault micro-op is the last micro-op of its block and the last one
presented until the next redirect of the back end. No micro-op of a younger
block follows it, whether the block would be decoded or streamed from the
micro-op cache, and a predecode correction of the fault's block does not end
the stop.

===== ============================ ==========================================================
cause meaning                      PC and trap value
===== ============================ ==========================================================
1     instruction access fault     PC of the instruction, trap value the address of its first parcel that faulted
2     illegal instruction          PC of the instruction, trap value its raw bits
12    instruction page fault       PC of the instruction, trap value the address of its first parcel that faulted
===== ============================ ==========================================================

A 32-bit instruction whose second parcel faults, on a page that faults or that
the PMP denies or at or above 2^40 without translation, therefore has the PC of
its first parcel and PC + 2, the 64-bit sum, as trap value.

Fetch blocks
------------

A fetch block starts at a parcel address S and covers up to 16 parcels. Its
limit L is 16 parcels or the number of parcels to the end of the 4 KiB page,
whichever is smaller. The block ends at its final predicted end, given as the
offset of its last parcel. An instruction belongs to the block that holds its
first parcel, and a 32-bit instruction that starts on the last parcel of a
block takes its second parcel from the next block. Such an instruction is the
last micro-op of its own block, with that block's FTQ index, offset and
prediction fields. When its second parcel faults, its fault micro-op is the
last micro-op delivered before the next redirect. A block whose only parcel is the
second half of such an instruction holds no instruction.

Blocks are numbered by FTQ index in ring order. Micro-ops are delivered in
block order, and within a block in address order.

Prediction
----------

This section defines every final prediction as a function of the commit stream
and of the cycles of lookups and training steps, so that a reference model can
reproduce it bit for bit. A final prediction is made from the main BTB, the
bimodal base, the tagged TAGE tables, the indirect table and the return stack,
over a global history of conditional-branch directions. The micro-BTB and the
successor table of s0 only save bubbles and are not part of this definition.

State
~~~~~

N is ``TAGE_TABLES``.

==================== =====================================================================
state                contents
==================== =====================================================================
BTB                  1,024 sets of 4 ways, each way a valid bit and an entry
BTB entry            tag (20 bits), fall-through count ft (1 to 16), slot 0 and slot 1
BTB slot             valid, kind, end offset (0 to 15), target (41 bits)
bimodal              two tables (slot 0 and slot 1) of 4,096 two-bit counters
tagged tables        T0 to T(N-1), each two slot halves (slot 0 and slot 1) of 512 entries
tagged entry         valid, tag (9 bits), counter ctr (3 bits, 0 to 7), useful u (2 bits)
indirect table       512 entries, each valid, tag (9 bits) and target (41 bits)
global history       buffer G of 512 bits and pointer P of 9 bits
folded registers     I_t (7 bits), C_t (9 bits) and D_t (8 bits) per tagged table, J (7 bits)
return stack         32 entries of 41 bits and a 5-bit pointer
==================== =====================================================================

Reset clears the valid bits of the BTB, the tagged tables and the indirect
table, the return-stack pointer and entries, G, P and every folded register.
Counters, tags and targets are not reset. The definitions below never read a
bimodal counter that has not been written, and a tagged or indirect entry whose
valid bit is clear reads as all zeros.

For a block start S, the BTB set is S[14:5] XOR (S[4:1] shifted left by 6),
the tag is S[30:15] followed by S[4:1], and the bimodal index is S[16:5] XOR
(S[4:1] shifted left by 8). The parcel bits S[4:1] are folded into the upper
index bits because consecutive fall-through blocks share them. Every array of
this section is split into four banks by S[6:5], which is also bits 1 to 0 of
the BTB set and of every index, so consecutive blocks use different banks.

Global history
~~~~~~~~~~~~~~

The global history h is the sequence of conditional-branch directions shifted
in by final predictions and repairs, h[0] the newest. It is held in G with the
pointer P, and h[i] is G[(P - i) mod 512] for i from 0 to 255. Shifting in a bit
b increments P modulo 512 and then writes b to G[P]. Bits of G other than h[0]
to h[255] are left over from discarded paths and are not defined.

The final prediction of a block shifts in one bit for each active cond slot,
slot 0 first, up to and including the first taken slot: 1 for a taken slot and
0 for a slot not taken. A block therefore shifts in 0, 1 or 2 bits, and only
the last of them can be 1. The prediction reports this update as ``hist_cnt``
(0 to 2) and ``hist_taken`` (the last bit, 0 when ``hist_cnt`` is 0).

Tagged table t uses the history length L_t from the row of N below. The
indirect table uses the length 16.

== ===== ===== ===== ===== ===== ===== ===== =====
N  L_0   L_1   L_2   L_3   L_4   L_5   L_6   L_7
== ===== ===== ===== ===== ===== ===== ===== =====
4  8     32    101   256
5  8     20    51    128   256
6  8     16    32    64    128   256
7  8     14    25    45    81    144   256
8  8     13    20    32    52    84    137   256
== ===== ===== ===== ===== ===== ===== ===== =====

A folded register of length L and width W holds the XOR of h[i] shifted left by
(i mod W), over i from 0 to L - 1. I_t, C_t and D_t fold the length L_t to 7, 9
and 8 bits, and J folds the length 16 to 7 bits. Shifting in a bit b changes a
folded register F to rotl(F, 1) XOR b XOR (h[L - 1] shifted left by (L mod W)),
where rotl rotates left within W bits and h[L - 1] is the bit that leaves the
length. Both forms give the same value.

Tagged tables
~~~~~~~~~~~~~

For a block start S and the history before the block, table t is read at the
9-bit index idx_t and compared with the 9-bit tag tag_t:

- idx_t[8:2] = S[13:7] XOR S[20:14] XOR (S[4:1] shifted left by 3) XOR I_t
- idx_t[1:0] = S[6:5]
- tag_t = S[29:21] XOR (S[4:1] shifted left by 5) XOR C_t XOR (D_t shifted
  left by 1)

Both slot halves of table t are read at idx_t. The entry of slot s hits when
its valid bit is set and its tag equals tag_t. For slot s, the provider is the
hitting table with the largest t, and the alternate is the hitting table with
the largest t below the provider. The TAGE direction of slot s is the
provider's: taken when its ctr is 4 or more. Without a provider it is the
bimodal direction: taken when the slot's bimodal counter is 2 or 3. The
alternate is used only in training.

Indirect table
~~~~~~~~~~~~~~

For a block start S the indirect table is read at the 9-bit index idx_J and
compared with the 9-bit tag tag_J:

- idx_J[8:2] = S[13:7] XOR S[20:14] XOR (S[4:1] shifted left by 3) XOR J
- idx_J[1:0] = S[6:5]
- tag_J = S[29:21] XOR (S[4:1] shifted left by 5)

The entry hits when its valid bit is set and its tag equals tag_J. A hit gives
the target of an ind or icall slot, which only slot 1 can hold. Returns use the
return stack.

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
   TAGE direction is taken. A slot of any other kind is always taken.
5. The first taken slot ends the block at its end offset. The next block
   starts at the return-stack top for a ret slot, at the indirect table's target
   for an ind or icall slot when the indirect table hits, and at the slot's
   target otherwise.
6. Without a taken slot the block ends at F - 1 and the next block starts at
   S + 2F.

The final prediction is reported as follows. The target is always the start
of the next block, taken or not. The taken slot is 0 when the block is not
taken. On a miss both slots are reported as 0. Slot targets are reported as the
BTB holds them, also when the indirect table gave the next start. The history
update is reported as ``hist_cnt`` and ``hist_taken``.

The metadata holds:

- the way that hit (0 on a miss), the valid bits of the four ways of the set at
  the launch of the lookup, and the entry read (0 on a miss),
- for each slot its bimodal counter when the slot is active and cond, and 0
  otherwise,
- for each tagged table t below N: idx_t, tag_t and, for each slot, the entry
  read (valid, tag, ctr and u, all 0 when its valid bit is clear),
- for the indirect table: idx_J, tag_J and the entry read (valid, tag and
  target, all 0 when its valid bit is clear).

Metadata fields of tables t at or above N are 0. The tagged and indirect
metadata are recorded for every block, whatever its slots.

The return stack is then updated by the taken slot: a call or icall pushes
S + 2(end + 1), and a ret pops. A push increments the pointer modulo 32 and
writes the entry at the new pointer, overwriting the oldest entry when the stack
is full. A pop decrements the pointer modulo 32. The top is the entry at the
pointer. The history then shifts in the block's update.

Final predictions are made in the order in which s1 handles blocks, wrong path
included. A block in s1 or s0 when a redirect is registered is discarded and
has no effect on the return stack or the history. The lookup of a block
therefore uses the history and return stack left by every earlier final
prediction and repair.

Snapshot and repair
~~~~~~~~~~~~~~~~~~~

Each block records a snapshot of the state before its own update:

- the return-stack pointer and top entry,
- P, and I_t, C_t and D_t of every table t below N, and J (0 for t at or above
  N),
- for every table t below N, the bits h[L_t - 1], h[L_t - 2] and h[L_t - 3],
  and for the indirect table h[15], h[14] and h[13] (0 for t at or above N).

The last item is what the next three shifts drop from each folded register. It
follows from the history and needs no separate check.

A redirect that names entry k at offset o restores the pointer and the top
entry of the return stack from the snapshot of k. If the redirect includes the
named instruction, a call or icall at o then pushes its PC plus its length,
and a ret at o pops. The named instruction's kind comes from a mispredict
redirect or from predecode for a predecode correction. Other causes restore the
snapshot only.

The same redirect restores P and every folded register from the snapshot of k
and then shifts in, in order:

1. a 0 for each active cond slot of k's final prediction whose end offset is
   below o, slot 0 first (such a slot was predicted not taken, because the taken
   slot of a block ends at or after every offset that a redirect can name),
2. the redirect's taken bit, when the redirect includes the named instruction
   and its kind is cond (the kind is none for every cause but mispredict and
   predecode correction).

A repair therefore shifts in up to three bits, and only the last can be 1. It
is done in full in the cycle in which the redirect is applied. The history bits
h[0] to h[255] after the repair are those before k's block followed by the
shifted bits, because blocks younger than k write at most 2 (FTQ_DEPTH + 2)
bits past k's pointer, which leaves the 256 bits before it intact in G.

The next block predicted after the redirect starts at the redirect target and
sees the repaired stack and history.

Training
~~~~~~~~

The training pointer visits committed entries in order, one per cycle at most.
An entry released by a commit or redirect presented in cycle c can be taken
from cycle c + 2. The training step of the entry taken in cycle t writes the
BTB, bimodal, tagged and indirect arrays in cycle t + 2, one cycle later for
each cycle in which training is held in between (see below). A lookup launched
in a cycle after the write sees it. Every write of one step lies in the bank
S[6:5] of its block. When a cycle holds a BTB or indirect-table write and a
lookup of the same bank, the writes of that cycle are done and the lookup is
launched again in the next cycle. A bimodal or tagged-table write never delays
a lookup. A lookup launched in the cycle of such a write reads every counter
and entry as it was before that write, including the one being written. The
launch cycle of a block is the cycle before its final prediction.

The first lookup after a redirect takes precedence. When a redirect other
than a debug halt is applied in cycle r, and the writes due in cycle r + 1
include a BTB or indirect-table write to the bank S[6:5] of the redirect
target, training is held in cycle r + 1. The lookup of the target is launched
in r + 1, no array is written in r + 1, and the training pointer takes no
entry in r + 1. Every step already taken then writes one cycle later than it was
due, so the step due in r + 1 writes all its arrays in r + 2, and a step taken
in cycle r writes in r + 3. In every other cycle the rule above applies, and
a held step meets the lookups of the cycle in which it now writes under the
same rules, so it can be held again after a redirect in r + 1. A lookup
therefore sees exactly the writes of the cycles before its launch.

Training uses only what the entry recorded at prediction time, never a new
array read:

========== ===============================================================================
item       contents
========== ===============================================================================
S          block start
P          final prediction: hit, end, taken, taken slot, target, slots as reported
M          the metadata of the final prediction
R          the last redirect that named the entry: offset o, includes, kind, taken, length,
           branch target
========== ===============================================================================

M is the metadata of the entry's s1 write. Every micro-op of a block is
delivered after that write, so no entry is released before its metadata is
written.

The last executed parcel X of the block is P's end without a redirect, o plus
the length of the named instruction minus one parcel when R includes it, and
o - 1 when R excludes it. A slot of P executed when its end offset is at most
X, except that nothing executed when R excludes the instruction at offset 0.
The direction of an executed cond slot is:

- R's taken bit when R includes the slot's instruction (end equals X) and R's
  kind is cond,
- taken when there is no redirect and the slot is P's taken slot,
- not taken otherwise.

BTB and bimodal base
^^^^^^^^^^^^^^^^^^^^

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

The bimodal counters follow these rules whether or not a tagged table provided
the direction. Counters are written in the same cycle as the entry's BTB write,
two cycles after the training step, whether or not the BTB entry itself is
written. Cleared, invalid and dropped slots are written as all zeros.

Tagged tables
^^^^^^^^^^^^^

Each slot position s at which P has an active, executed cond slot trains the
tagged tables with the slot's direction d and the metadata of slot s. Other
slot positions leave the tagged tables unchanged. Slot positions are those of
P, so a branch that training moves to the other BTB slot starts afresh in the
other slot half.

The hits, provider p and alternate a are found again from M: an entry hits
when M shows it valid with a tag equal to M's tag_t. The provider's prediction
is taken when its ctr is 4 or more. The alternate's prediction is taken when
its ctr is 4 or more, or without an alternate when the slot's bimodal counter in
M is 2 or 3. The slot was mispredicted when d differs from its TAGE direction
found again from M: the provider's prediction, or without a provider taken when
the slot's bimodal counter in M is 2 or 3. P's taken bit is not used for this.

1. Provider: ctr moves one step toward d, saturating at 0 and 7. When the
   provider's and the alternate's predictions differ, u moves one step up when
   the provider's prediction equals d and one step down otherwise, saturating
   at 0 and 3.
2. Alternate: when the provider's u in M is 0 and there is an alternate, the
   alternate's ctr moves one step toward d, saturating at 0 and 7.
3. Allocation: when the slot was mispredicted, the candidates are the tables
   above p (every table below N without a provider). If a candidate's entry is
   invalid or has u 0 in M, the lowest such table gets a new entry: valid, tag
   tag_t, ctr 4 when d is taken and 3 otherwise, u 0. Otherwise the u of every
   candidate is decremented by one.

A table takes at most one of these roles for one slot. Its entry of slot s is
written at idx_t, with the valid bit set, when the new contents differ from
the contents in M (valid, tag, ctr and u). Tables that take no role are not
written.

Indirect table
^^^^^^^^^^^^^^

When R includes an instruction of kind ind or icall that does not cross the
block limit (X below L), the indirect entry at idx_J gets valid, tag tag_J and
R's branch target. It is written unless M shows the entry valid with the same
tag and target. Nothing else writes the indirect table.

Observation points
------------------

A monitor bound into ``nfe_top`` reads the following interface instances. They
are part of the specification, and their names do not change.

============================== =================================================================
signal                         meaning in the cycle it is high
============================== =================================================================
``u_bpu_ftq_if.s0_wr``         a block is written: ``s0_idx``, ``s0_start``, ``s0_snap``,
                               ``s0_ghist``
``u_bpu_ftq_if.s1_wr``         final prediction ``s1_pred`` and metadata ``s1_meta`` of ``s1_idx``
``u_bpu_ftq_if.s1_override``   the s0 block of this cycle is discarded and s0 restarts
``u_redirect_if.valid``        a registered redirect is applied (all its fields)
``u_ftq_ctrl_if.tr_take``      training step of ``tr_idx`` with the entry ``tr_entry``
``u_train_if.btb_we``          BTB write of ``btb_entry`` to ``btb_set``, ``btb_way``
``u_train_if.bim_we``          counter writes of ``bim_ctr`` at ``bim_idx``
``u_train_if.tage_we[t][s]``   write of ``tage_entry[t][s]`` to slot half s of table t at
                               ``tage_idx[t]``, valid bit set
``u_train_if.ind_we``          write of ``ind_entry`` to the indirect table at ``ind_idx``,
                               valid bit set
``u_bpu.s0_succ_used``         the block written in s0 took its prediction from the successor
                               table (a hint outside the bit-exact definition)
``u_uoc_align_if.dec_pop``     the fetch path takes block ``dec_ftq_idx``, streamed by the
                               micro-op cache when ``dec_hit`` is high and decoded otherwise
``u_uoc_wr_if.valid``          streamed micro-ops enter the queue
``u_icache_fill_if.alloc[i]``  fill buffer i (AXI ID i) is allocated by a lookup of block
                               ``alloc_ftq_idx[i]``, a demand fetch miss or a prefetch probe
============================== =================================================================

``u_icache_fill_if`` carries the allocations of the eight fill buffers of the
I-cache, up to one per buffer in a cycle, so that the privilege of each read
can be traced to the block whose lookup allocated it. ``alloc_ftq_idx`` is an
array of eight FTQ indices.

The micro-ops of a hit can enter the queue before the cycle in which
``dec_pop`` takes its block, because the micro-op cache decides a block before
``nfe_align`` reads the decision.

``s0_snap`` is the snapshot of the written block, so the first block written
after a redirect shows the repaired return stack and history. ``s0_ghist`` is
G as the block's lookup sees it, and bit (P - i) mod 512 of it, with P from
``s0_snap``, is h[i] for i from 0 to 255. Its other bits are not defined.

The fields of the structures in ``nfe_pkg`` map onto the names used above as
follows. Arrays over tables have ``TAGE_MAX_TABLES`` (8) elements, and elements
at or above N are 0.

=============================================== =================================================
field                                           meaning
=============================================== =================================================
``pred.hist_cnt``, ``pred.hist_taken``          history update of the block
``snap.ras_ptr``, ``snap.ras_top``              return-stack pointer and top
``snap.hist.ptr``                               P
``snap.hist.fold[t].idx``, ``.tag1``, ``.tag2`` I_t, C_t, D_t
``snap.hist.ind_fold``                          J
``snap.hist.drop[t][j]``                        h[L_t - 1 - j], j from 0 to 2; element 8 for
                                                the indirect table (h[15 - j])
``meta.tage[t].idx``, ``meta.tage[t].tag``      idx_t, tag_t
``meta.tage[t].slot[s]``                        entry of slot s read: ``v``, ``tag``, ``ctr``,
                                                ``u``
``meta.ind.idx``, ``meta.ind.tag``              idx_J, tag_J
``meta.ind.v``, ``meta.ind.entry``              indirect entry read: valid, ``tag``, ``target``
``tage_entry[t][s]``                            ``tag``, ``ctr``, ``u`` written
``ind_entry``                                   ``tag``, ``target`` written
=============================================== =================================================

``u_bpu.s0_succ_used`` is a signal of ``nfe_bpu`` rather than of an interface
instance. Like the micro-BTB, the successor table only decides which block s0
writes next and never a final prediction, so a model reproduces every final
prediction without it. The count of cycles in which it is high is a
performance figure only.

Where requests meet
-------------------

=============================================== ================================================================
collision                                       outcome
=============================================== ================================================================
back-end redirect and predecode correction      the back-end redirect is applied and the correction is dropped
in one cycle
predecode correction for a block that an        dropped
applied redirect flushes
BTB or indirect-table write and a lookup of     the writes are done, the lookup is launched again next cycle
its bank
BTB or indirect-table write and the first       the lookup is launched, training is held for one cycle and
lookup after a redirect (not a debug halt) of   writes nothing in it, and every step already taken writes one
its bank                                        cycle later
bimodal or tagged-table write and a lookup      both are done, the lookup reads the contents from before the
                                                write
fill write and fetch read of one data macro     the fill is written, and a fetch that hits in that way reads
                                                again in the next cycle; fetches that hit in other ways go on
completed fill and the fetch reads of the four  the install waits in its fill buffer while no demand miss
cycles after a redirect                         waits, four cycles in a row at most, but always in the cycle
                                                after a redirect, so the first blocks read every way
FENCE.I and a fill in flight                    the fill completes on AXI and is discarded, a fetch or prefetch
                                                of its line allocates a new buffer, whose read waits for the
                                                last beat of the discarded one
parity error and fill install in one cycle      the install and its replacement report go first, the parity
                                                invalidation waits and the fetch reads again
parity error and FENCE.I in one cycle           FENCE.I invalidates every line, the fetch is flushed
two parity errors in one fetch                  one way is invalidated per cycle, the fetch reads again until
                                                none is left
fill install and a fetch of that line at once   the fetch misses and reads again, it issues no second read
both lines of one block missing                 both reads requested together when two buffers are free
PMP or satp write and fetch in flight           blocks fetched before the context-change redirect are flushed,
                                                later blocks use the new values
SFENCE.VMA and a walk in flight                 the walk completes and is not installed
redirect in the cycle a fill returns            the fill is installed, the flushed fetch does not use it
two fetches of one line                         one read, both wait for it
prefetch and demand fetch of one line           one read, the demand fetch waits for the prefetch fill
xRET or trap that changes ``priv_i`` and a      the read carries the privilege of the lookup that allocated
fill buffer allocated before it                 the buffer, also when it is issued after the change
commit and redirect in one cycle                commits are handled first, then the redirect
I-cache line report and the cycle in which a    the block misses in the micro-op cache and is decoded, and it is
block leaves the tag stage, naming a line that  not built
the block reads
I-cache line report and a UOC window matched    the window is invalidated and the block misses
by a tag compare in the same cycle
I-cache read again from the tag stage and its   the lookup is dropped, and the block is looked up again when it
UOC lookup                                      is launched again
I-cache line report and a UOC line write that   the line is left invalid and the rest of that build is dropped
names the reported line
I-cache line report between a UOC lookup and    the decision is a miss
its decision
I-cache line report after a hit decision        the hit is delivered, from data read before the report
UOC line write and a lookup of the same set     the lookup ignores the written way, and the metadata rows it
                                                reads hold the contents from before the write
UOC line write and a data read of its macro     the read is done, the write waits
UOC data read and a macro whose output a block  the read is done in the cycle in which the output is loaded
in flight still needs with another row          into the macro's capture register, which takes a register that
                                                no block holds. Otherwise the read waits and the block reads
                                                that window later. A block that needs a held row shares the
                                                register or the output
UOC read of a chain's last line for an append   the lookup read is done, and the append takes a new way
and a data read of its macro
I-cache report, FENCE.I or SFENCE.VMA and the   the rewrite is dropped, and a line that the report or fence
read or rewrite of a chain's last line          names is left invalid
FENCE.I or SFENCE.VMA and a UOC build           the build is dropped and writes nothing
predecode correction and a hit that             the hit is delivered, and hits decided after the corrected
``nfe_align`` took before the corrected block   block are dropped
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
instruction is always decoded. A line that an append has filled holds
micro-ops of two blocks, and every invalidation that covers the bytes of
either block removes it. A fall-through block after a decoded block is
decoded too, unless the decoded block ended with an instruction that continues
into it. The UOC miss event (bit 3 of ``event_o``) counts the blocks decoded
this way.
