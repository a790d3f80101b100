package nfe_uoc_pkg;
  import nfe_pkg::*;

  // geometry
  localparam int unsigned UOC_WAYS = 6;
  localparam int unsigned LINE_UOPS = 6;
  localparam int unsigned CHAIN_LINES = 3;
  localparam int unsigned WIN_PARCELS = 16;
  localparam int unsigned WIN_W = VA_W - 5;
  localparam int unsigned VTAG_W = WIN_W - 4;
  localparam int unsigned SET_W_MAX = 6;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned NEXT_W = 5;
  localparam int unsigned PARCEL_W = 5;
  localparam int unsigned BLOCK_UOPS = 16;
  localparam int unsigned BLOCK_UOP_W = 5;
  localparam int unsigned STREAM_W = 8;
  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned STREAM_DEPTH_W = 2;
  localparam int unsigned HIT_SEQ_W = 4;

  // the data arrays sit in 64-row macros, the shallowest shape the RAM wrapper maps
  localparam int unsigned DATA_ROWS = 64;
  localparam int unsigned DATA_ROW_W = 6;

  typedef logic [WIN_W-1:0] win_t;
  typedef logic [UOC_WAYS-1:0] ways_t;

  // tag of one line in flops, valid bit held apart
  typedef struct packed {
    logic [VTAG_W-1:0] vtag;
    logic [ASID_W-1:0] asid;
    logic translated;
    logic [1:0] level;
    logic global_page;
    logic [OFF_W-1:0] first;
    logic [NEXT_W-1:0] next;
    logic [WIN_PARCELS-1:0] starts;
    logic [IC_WAY_W-1:0] way_a;
    logic has_b;
    logic [IC_WAY_W-1:0] way_b;
    logic parity;
  } uoc_tag_t;

  // per-parcel metadata of one line, in a register file read by the lookup; a branch ends at
  // every parcel whose kind is not BR_NONE
  typedef struct packed {
    logic [WIN_PARCELS-1:0] cont;
    logic [WIN_PARCELS-1:0] fint;
    br_kind_e [WIN_PARCELS:0] bkind;
    logic parity;
  } uoc_meta_t;

  // stored micro-op; pc, offset, ftq index and prediction come from the block
  typedef struct packed {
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
    logic parity;
  } uoc_uop_t;

  localparam int unsigned LINE_BITS = LINE_UOPS * $bits(uoc_uop_t);

  typedef uoc_uop_t [LINE_UOPS-1:0] uoc_line_t;

  // source of one streamed micro-op: combined parcel of both windows, way and slot
  typedef struct packed {
    logic [PARCEL_W-1:0] parcel;
    logic [SLOT_W-1:0]   way;
    logic [SLOT_W-1:0]   slot;
  } uoc_pick_t;

  // line write from the build buffer
  typedef struct packed {
    logic [SET_W_MAX-1:0] set;
    logic [SLOT_W-1:0] way;
    uoc_tag_t tag;
    uoc_line_t data;
  } uoc_write_t;

  // block record handed from the decision to the build buffer
  typedef struct packed {
    ftq_idx_t ftq_idx;
    vaddr_t start;
    logic [OFF_W-1:0] end_off;
    logic translated;
    logic [ASID_W-1:0] asid;
    logic [1:0] level;
    logic global_page;
    logic line_cross;
    logic [1:0][IC_WAY_W-1:0] line_way;
    logic buildable;
  } uoc_brec_t;

  // helpers take whole records and use some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uoc_uop_t pack_uop(uop_t uop);
    uoc_uop_t stored;
    stored.instr = uop.instr;
    stored.einstr = uop.einstr;
    stored.instr2 = uop.instr2;
    stored.rvc = uop.rvc;
    stored.fused = uop.fused;
    stored.fu = uop.fu;
    stored.br = uop.br;
    stored.rd = uop.rd;
    stored.rd_v = uop.rd_v;
    stored.rd_fp = uop.rd_fp;
    stored.rs1 = uop.rs1;
    stored.rs1_v = uop.rs1_v;
    stored.rs1_fp = uop.rs1_fp;
    stored.rs2 = uop.rs2;
    stored.rs2_v = uop.rs2_v;
    stored.rs2_fp = uop.rs2_fp;
    stored.rs3 = uop.rs3;
    stored.rs3_v = uop.rs3_v;
    stored.imm = uop.imm;
    stored.parity = 1'b0;
    stored.parity = ^stored;
    return stored;
  endfunction

  function automatic uoc_tag_t tag_seal(uoc_tag_t tag);
    uoc_tag_t sealed;
    sealed = tag;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  function automatic uoc_meta_t meta_seal(uoc_meta_t meta);
    uoc_meta_t sealed;
    sealed = meta;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  // parcels of a micro-op: 1 for RVC, 2 for a 32-bit instruction, 4 for a fused pair
  function automatic logic [2:0] uop_len(uop_t uop);
    if (uop.fused) return 3'd4;
    if (uop.rvc) return 3'd1;
    return 3'd2;
  endfunction

  function automatic logic [2:0] stored_len(uoc_uop_t uop);
    if (uop.fused) return 3'd4;
    if (uop.rvc) return 3'd1;
    return 3'd2;
  endfunction

  // the window and I-cache set of a line follow from its tag and set bits
  function automatic win_t tag_window(logic [VTAG_W-1:0] vtag, logic [3:0] set_low);
    return {vtag, set_low};
  endfunction

  function automatic logic tag_matches(uoc_tag_t tag, win_t window, logic translated,
                                       logic [ASID_W-1:0] asid);
    return (tag.vtag == window[WIN_W-1:4]) && (tag.translated == translated) &&
        (!translated || tag.global_page || (tag.asid == asid));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
