package nfe_pkg;

  // build sizes, overridden through nfe_top parameters
  localparam int unsigned FTQ_DEPTH = 48;
  localparam int unsigned UOC_SETS = 64;
  localparam int unsigned TAGE_TABLES = 6;

  // addresses
  localparam int unsigned PC_W = 64;
  localparam int unsigned VA_W = 41;
  localparam int unsigned PA_W = 40;
  localparam int unsigned PPN_W = PA_W - 12;
  localparam int unsigned VPN_W = 27;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PAGE_OFF_W = 12;

  typedef logic [VA_W-1:0] vaddr_t;
  typedef logic [PA_W-1:0] paddr_t;

  // fetch blocks
  localparam int unsigned BLOCK_PARCELS = 16;
  localparam int unsigned OFF_W = 4;
  localparam int unsigned BLOCK_BITS = BLOCK_PARCELS * 16;

  // fixed port width of an FTQ index, enough for the largest FTQ_DEPTH
  localparam int unsigned FTQ_IDX_W = 6;
  localparam int unsigned FTQ_DEPTH_MAX = 64;
  typedef logic [FTQ_IDX_W-1:0] ftq_idx_t;

  // widths of the delivery paths
  localparam int unsigned DELIVER_W = 6;
  localparam int unsigned DECODE_W = 6;
  localparam int unsigned UOPQ_IN_W = 8;
  localparam int unsigned UOPQ_DEPTH = 48;
  localparam int unsigned COMMIT_W = 6;

  // training write lands this many cycles after the training pointer step
  localparam int unsigned TRAIN_LATENCY = 2;

  // main BTB
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned BTB_SETS = 1024;
  localparam int unsigned BTB_SET_W = 10;
  localparam int unsigned BTB_BANKS = 4;
  localparam int unsigned BTB_TAG_W = 20;
  localparam int unsigned BTB_SLOTS = 2;

  // bimodal base, one table per slot
  localparam int unsigned BIM_ENTRIES = 4096;
  localparam int unsigned BIM_IDX_W = 12;

  // micro-BTB and return stack
  localparam int unsigned UBTB_ENTRIES = 32;
  localparam int unsigned RAS_ENTRIES = 32;
  localparam int unsigned RAS_PTR_W = 5;

  // ITLB, PMP and I-cache
  localparam int unsigned ITLB_ENTRIES = 32;
  localparam int unsigned PMP_ENTRIES = 16;
  localparam int unsigned PMP_ADDR_W = PA_W - 2;
  localparam int unsigned IC_SETS = 64;
  localparam int unsigned IC_SET_W = 6;
  localparam int unsigned IC_WAYS = 8;
  localparam int unsigned IC_WAY_W = 3;
  localparam int unsigned IC_LINE_BYTES = 64;
  localparam int unsigned IC_FILL_BUFS = 8;
  localparam int unsigned IC_PREFETCH_LINES = 8;

  // AXI4 read master
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_BEATS = IC_LINE_BYTES * 8 / AXI_DATA_W;

  // TAGE history lengths, row TAGE_TABLES - 4, geometric from 8 to 256
  localparam int unsigned TAGE_MIN_TABLES = 4;
  localparam int unsigned TAGE_MAX_TABLES = 8;
  localparam int unsigned GHIST_LEN = 256;
  localparam int unsigned GHIST_BUF = 512;
  localparam int unsigned GHIST_PTR_W = 9;

  typedef int unsigned tage_len_row_t[TAGE_MAX_TABLES];
  localparam tage_len_row_t TAGE_HIST_LEN[5] = '{
      '{8, 32, 101, 256, 0, 0, 0, 0},
      '{8, 20, 51, 128, 256, 0, 0, 0},
      '{8, 16, 32, 64, 128, 256, 0, 0},
      '{8, 14, 25, 45, 81, 144, 256, 0},
      '{8, 13, 20, 32, 52, 84, 137, 256}
  };

  // tagged tables, one slot half of 512 entries per slot
  localparam int unsigned TAGE_ROWS = 512;
  localparam int unsigned TAGE_IDX_W = 9;
  localparam int unsigned TAGE_FOLD_IDX_W = TAGE_IDX_W - 2;
  localparam int unsigned TAGE_TAG_W = 9;
  localparam int unsigned TAGE_TAG2_W = TAGE_TAG_W - 1;
  localparam int unsigned TAGE_CTR_W = 3;
  localparam int unsigned TAGE_U_W = 2;

  // indirect target table
  localparam int unsigned IND_ENTRIES = 512;
  localparam int unsigned IND_IDX_W = 9;
  localparam int unsigned IND_BANKS = 4;
  localparam int unsigned IND_TAG_W = 9;
  localparam int unsigned IND_HIST_LEN = 16;
  localparam int unsigned IND_FOLD_W = IND_IDX_W - 2;

  // history bits that a block or a repair shifts in
  localparam int unsigned HIST_CNT_W = 2;
  localparam int unsigned REPAIR_CNT_W = 2;
  localparam int unsigned HIST_DROP = 3;

  // history length of tagged table t, or of the indirect table past the last one
  function automatic int unsigned hist_len(int unsigned tables, int unsigned t);
    if (t >= tables) return IND_HIST_LEN;
    return TAGE_HIST_LEN[tables-TAGE_MIN_TABLES][t];
  endfunction

  // redirect causes; PREDECODE is raised inside the block only
  typedef enum logic [2:0] {
    CAUSE_MISPREDICT = 3'd0,
    CAUSE_EXCEPTION  = 3'd1,
    CAUSE_INTERRUPT  = 3'd2,
    CAUSE_DEBUG_HALT = 3'd3,
    CAUSE_FENCE_I    = 3'd4,
    CAUSE_SFENCE_VMA = 3'd5,
    CAUSE_CONTEXT    = 3'd6,
    CAUSE_PREDECODE  = 3'd7
  } redirect_cause_e;

  // control-transfer kinds, as predicted, stored and resolved
  typedef enum logic [2:0] {
    BR_NONE  = 3'd0,
    BR_COND  = 3'd1,
    BR_JUMP  = 3'd2,
    BR_CALL  = 3'd3,
    BR_IND   = 3'd4,
    BR_ICALL = 3'd5,
    BR_RET   = 3'd6
  } br_kind_e;

  // functional unit classes of a micro-op
  typedef enum logic [3:0] {
    FU_ALU    = 4'd0,
    FU_BRANCH = 4'd1,
    FU_JUMP   = 4'd2,
    FU_MUL    = 4'd3,
    FU_DIV    = 4'd4,
    FU_LOAD   = 4'd5,
    FU_STORE  = 4'd6,
    FU_AMO    = 4'd7,
    FU_FPU    = 4'd8,
    FU_FMA    = 4'd9,
    FU_FDIV   = 4'd10,
    FU_CSR    = 4'd11,
    FU_FENCE  = 4'd12,
    FU_SYSTEM = 4'd13,
    FU_FAULT  = 4'd15
  } fu_e;

  // fault causes, as in mcause
  localparam int unsigned CAUSE_W = 5;
  localparam logic [CAUSE_W-1:0] EXC_INSTR_ACCESS_FAULT = 5'd1;
  localparam logic [CAUSE_W-1:0] EXC_ILLEGAL_INSTR = 5'd2;
  localparam logic [CAUSE_W-1:0] EXC_INSTR_PAGE_FAULT = 5'd12;

  // stall events for the core's counters
  localparam int unsigned NUM_EVENTS = 9;
  localparam int unsigned EV_DELIVERY_BUBBLE = 0;
  localparam int unsigned EV_ICACHE_MISS = 1;
  localparam int unsigned EV_ITLB_MISS = 2;
  localparam int unsigned EV_UOC_MISS = 3;
  localparam int unsigned EV_OVERRIDE_BUBBLE = 4;
  localparam int unsigned EV_PREDECODE_CORRECTION = 5;
  localparam int unsigned EV_REDIRECT_RECOVERY = 6;
  localparam int unsigned EV_FTQ_FULL = 7;
  localparam int unsigned EV_UOPQ_FULL = 8;

  // privilege levels
  localparam logic [1:0] PRIV_U = 2'd0;
  localparam logic [1:0] PRIV_S = 2'd1;
  localparam logic [1:0] PRIV_M = 2'd3;

  // satp modes
  localparam logic [3:0] SATP_BARE = 4'd0;
  localparam logic [3:0] SATP_SV39 = 4'd8;

  // micro-op as delivered to rename
  typedef struct packed {
    vaddr_t pc;
    logic [31:0] instr;
    logic [31:0] einstr;
    logic [31:0] instr2;
    logic rvc;
    logic fused;
    fu_e fu;
    br_kind_e br;
    logic [4:0] rd;
    logic rd_v;
    logic rd_fp;
    logic [4:0] rs1;
    logic rs1_v;
    logic rs1_fp;
    logic [4:0] rs2;
    logic rs2_v;
    logic rs2_fp;
    logic [4:0] rs3;
    logic rs3_v;
    logic [63:0] imm;
    ftq_idx_t ftq_idx;
    logic [OFF_W-1:0] offset;
    logic last;
    logic pred_taken;
    vaddr_t pred_target;
    logic fault;
    logic [CAUSE_W-1:0] cause;
    logic [63:0] tval;
  } uop_t;

  // one instruction found by predecode, on its way to the decoder
  typedef struct packed {
    vaddr_t pc;
    logic [31:0] bits;
    logic rvc;
    ftq_idx_t ftq_idx;
    logic [OFF_W-1:0] offset;
    logic last;
    logic pred_taken;
    vaddr_t pred_target;
    logic fault;
    logic [CAUSE_W-1:0] cause;
    logic [63:0] tval;
  } inst_t;

  // main BTB branch slot and entry; the valid bit of an entry is held apart in flops
  typedef struct packed {
    logic v;
    br_kind_e kind;
    logic [OFF_W-1:0] end_off;
    vaddr_t target;
  } btb_slot_t;

  typedef struct packed {
    logic [BTB_TAG_W-1:0] tag;
    logic [OFF_W:0] ft;
    btb_slot_t [BTB_SLOTS-1:0] slot;
  } btb_entry_t;

  // prediction of one block; hist_taken is the last of hist_cnt shifted bits
  typedef struct packed {
    logic [OFF_W-1:0] end_off;
    logic taken;
    logic taken_slot;
    vaddr_t target;
    logic btb_hit;
    btb_slot_t [BTB_SLOTS-1:0] slot;
    logic [HIST_CNT_W-1:0] hist_cnt;
    logic hist_taken;
  } pred_t;

  // tagged entry as stored, and as read with its valid bit
  typedef struct packed {
    logic [TAGE_TAG_W-1:0] tag;
    logic [TAGE_CTR_W-1:0] ctr;
    logic [TAGE_U_W-1:0]   u;
  } tage_entry_t;

  typedef struct packed {
    logic v;
    logic [TAGE_TAG_W-1:0] tag;
    logic [TAGE_CTR_W-1:0] ctr;
    logic [TAGE_U_W-1:0] u;
  } tage_read_t;

  typedef struct packed {
    logic [TAGE_IDX_W-1:0] idx;
    logic [TAGE_TAG_W-1:0] tag;
    tage_read_t [BTB_SLOTS-1:0] slot;
  } tage_meta_t;

  typedef struct packed {
    logic [IND_TAG_W-1:0] tag;
    vaddr_t target;
  } ind_entry_t;

  typedef struct packed {
    logic [IND_IDX_W-1:0] idx;
    logic [IND_TAG_W-1:0] tag;
    logic v;
    ind_entry_t entry;
  } ind_meta_t;

  // state that training needs from the lookup
  typedef struct packed {
    logic [1:0] hit_way;
    logic [BTB_WAYS-1:0] set_valid;
    btb_entry_t entry;
    logic [BTB_SLOTS-1:0][1:0] bim_ctr;
    tage_meta_t [TAGE_MAX_TABLES-1:0] tage;
    ind_meta_t ind;
  } meta_t;

  // folded history of one tagged table
  typedef struct packed {
    logic [TAGE_FOLD_IDX_W-1:0] idx;
    logic [TAGE_TAG_W-1:0] tag1;
    logic [TAGE_TAG2_W-1:0] tag2;
  } tage_fold_t;

  // global history before a block; drop[t] holds the bits that the next three
  // shifts push out of table t's length, element TAGE_MAX_TABLES is the indirect table
  typedef struct packed {
    logic [GHIST_PTR_W-1:0] ptr;
    tage_fold_t [TAGE_MAX_TABLES-1:0] fold;
    logic [IND_FOLD_W-1:0] ind_fold;
    logic [TAGE_MAX_TABLES:0][HIST_DROP-1:0] drop;
  } hist_t;

  // speculative state before a block
  typedef struct packed {
    hist_t hist;
    logic [RAS_PTR_W-1:0] ras_ptr;
    vaddr_t ras_top;
  } snap_t;

  // outcome of the instruction that a redirect named
  typedef struct packed {
    logic v;
    logic [OFF_W-1:0] offset;
    logic inclusive;
    br_kind_e kind;
    logic taken;
    logic rvc;
    vaddr_t target;
    vaddr_t br_target;
  } resolved_t;

  // whole FTQ entry as the training pointer reads it
  typedef struct packed {
    vaddr_t start;
    pred_t pred;
    meta_t meta;
    snap_t snap;
    resolved_t res;
  } ftq_entry_t;

  // parcel bits are folded into the upper index bits because fall-through blocks
  // share them, and the bank comes from the 32-byte block number so that
  // consecutive blocks rotate through the banks
  function automatic logic [BTB_SET_W-1:0] btb_set(vaddr_t start);
    return start[14:5] ^ {start[4:1], 6'b0};
  endfunction

  function automatic logic [BTB_TAG_W-1:0] btb_tag(vaddr_t start);
    return {start[30:15], start[4:1]};
  endfunction

  function automatic logic [BIM_IDX_W-1:0] bim_index(vaddr_t start);
    return start[16:5] ^ {start[4:1], 8'b0};
  endfunction

  // tagged-table and indirect hashes; the bank bits stay the low index bits
  function automatic logic [TAGE_IDX_W-1:0] tage_index(vaddr_t start,
                                                       logic [TAGE_FOLD_IDX_W-1:0] fold);
    return {start[13:7] ^ start[20:14] ^ {start[4:1], 3'b0} ^ fold, start[6:5]};
  endfunction

  function automatic logic [TAGE_TAG_W-1:0] tage_tag(vaddr_t start, tage_fold_t fold);
    return start[29:21] ^ {start[4:1], 5'b0} ^ fold.tag1 ^ {fold.tag2, 1'b0};
  endfunction

  function automatic logic [IND_TAG_W-1:0] ind_tag(vaddr_t start);
    return start[29:21] ^ {start[4:1], 5'b0};
  endfunction

  function automatic logic [1:0] pred_bank(vaddr_t start);
    return start[6:5];
  endfunction

  function automatic logic [1:0] btb_victim(vaddr_t start);
    return start[16:15];
  endfunction

  // parcels from start to the block limit: 16 or the page end
  function automatic logic [OFF_W:0] block_limit(vaddr_t start);
    logic [PAGE_OFF_W-1:0] rest;
    rest = ~start[PAGE_OFF_W-1:0] + 12'd1;
    if (start[PAGE_OFF_W-1:1] >= 11'(2048 - BLOCK_PARCELS))
      return (OFF_W + 1)'(rest[PAGE_OFF_W-1:1]);
    return (OFF_W + 1)'(BLOCK_PARCELS);
  endfunction

  // sign extension of a fetch address to the architectural PC
  function automatic logic [PC_W-1:0] pc_of(vaddr_t va);
    return {{(PC_W - VA_W) {va[VA_W-1]}}, va};
  endfunction

endpackage
