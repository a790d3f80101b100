module nfe_decode_slot
  import nfe_pkg::*;
  import nfe_isa_pkg::*;
(
    input  inst_t inst_i,
    output uop_t  uop_o
);

  typedef enum logic [1:0] {
    USE_NONE = 2'd0,
    USE_INT  = 2'd1,
    USE_FP   = 2'd2
  } reg_use_e;

  typedef enum logic [2:0] {
    IMM_ZERO = 3'd0,
    IMM_I    = 3'd1,
    IMM_S    = 3'd2,
    IMM_B    = 3'd3,
    IMM_U    = 3'd4,
    IMM_J    = 3'd5,
    IMM_CSR  = 3'd6
  } imm_sel_e;

  typedef struct packed {
    logic legal;
    fu_e fu;
    br_kind_e br;
    reg_use_e rd_use;
    reg_use_e rs1_use;
    reg_use_e rs2_use;
    logic rs3_use;
    imm_sel_e imm_sel;
  } decoded_t;

  logic [31:0] expanded;
  logic rvc_illegal;
  logic [31:0] insn;
  // only the legal bit of the fetched word and the other fields of the expanded word are read
  /* verilator lint_off UNUSEDSIGNAL */
  decoded_t decoded;
  decoded_t fetched;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [63:0] imm;
  logic illegal;

  nfe_rvc_expand u_expand (
      .rvc_i(inst_i.bits[15:0]),
      .insn_o(expanded),
      .illegal_o(rvc_illegal)
  );

  // opcode decode of a 32-bit word
  function automatic decoded_t decode_word(logic [31:0] word);
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [4:0] funct5;
    logic [1:0] fp_fmt;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic legal;
    fu_e fu;
    br_kind_e br;
    reg_use_e rd_use;
    reg_use_e rs1_use;
    reg_use_e rs2_use;
    logic rs3_use;
    imm_sel_e imm_sel;

    opcode = word[6:0];
    funct3 = word[14:12];
    funct7 = word[31:25];
    funct5 = word[31:27];
    fp_fmt = word[26:25];
    rd = word[11:7];
    rs1 = word[19:15];
    rs2 = word[24:20];

    legal = 1'b0;
    fu = FU_ALU;
    br = BR_NONE;
    rd_use = USE_NONE;
    rs1_use = USE_NONE;
    rs2_use = USE_NONE;
    rs3_use = 1'b0;
    imm_sel = IMM_ZERO;

    unique case (opcode)
      OPC_LUI, OPC_AUIPC: begin
        legal   = 1'b1;
        rd_use  = USE_INT;
        imm_sel = IMM_U;
      end

      OPC_JAL: begin
        legal = 1'b1;
        fu = FU_JUMP;
        br = is_link(rd) ? BR_CALL : BR_JUMP;
        rd_use = USE_INT;
        imm_sel = IMM_J;
      end

      OPC_JALR: begin
        legal = (funct3 == 3'b000);
        fu = FU_JUMP;
        br = is_link(rd) ? BR_ICALL : is_link(rs1) ? BR_RET : BR_IND;
        rd_use = USE_INT;
        rs1_use = USE_INT;
        imm_sel = IMM_I;
      end

      OPC_BRANCH: begin
        legal = (funct3 != 3'b010) && (funct3 != 3'b011);
        fu = FU_BRANCH;
        br = BR_COND;
        rs1_use = USE_INT;
        rs2_use = USE_INT;
        imm_sel = IMM_B;
      end

      OPC_LOAD: begin
        legal = (funct3 != 3'b111);
        fu = FU_LOAD;
        rd_use = USE_INT;
        rs1_use = USE_INT;
        imm_sel = IMM_I;
      end

      OPC_LOAD_FP: begin
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
        fu = FU_LOAD;
        rd_use = USE_FP;
        rs1_use = USE_INT;
        imm_sel = IMM_I;
      end

      OPC_STORE: begin
        legal = !funct3[2];
        fu = FU_STORE;
        rs1_use = USE_INT;
        rs2_use = USE_INT;
        imm_sel = IMM_S;
      end

      OPC_STORE_FP: begin
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
        fu = FU_STORE;
        rs1_use = USE_INT;
        rs2_use = USE_FP;
        imm_sel = IMM_S;
      end

      OPC_OP_IMM: begin
        unique case (funct3)
          3'b001:  legal = (word[31:26] == 6'b000000);
          3'b101:  legal = (word[31:26] == 6'b000000) || (word[31:26] == 6'b010000);
          default: legal = 1'b1;
        endcase
        rd_use  = USE_INT;
        rs1_use = USE_INT;
        imm_sel = IMM_I;
      end

      OPC_OP_IMM_32: begin
        unique case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = (funct7 == 7'b0000000);
          3'b101:  legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
          default: legal = 1'b0;
        endcase
        rd_use  = USE_INT;
        rs1_use = USE_INT;
        imm_sel = IMM_I;
      end

      OPC_OP: begin
        unique case (funct7)
          7'b0000000: legal = 1'b1;
          7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          7'b0000001: begin
            legal = 1'b1;
            fu = funct3[2] ? FU_DIV : FU_MUL;
          end
          default: legal = 1'b0;
        endcase
        rd_use  = USE_INT;
        rs1_use = USE_INT;
        rs2_use = USE_INT;
      end

      OPC_OP_32: begin
        unique case (funct7)
          7'b0000000: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
          7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          7'b0000001: begin
            legal = (funct3 == 3'b000) || funct3[2];
            fu = funct3[2] ? FU_DIV : FU_MUL;
          end
          default: legal = 1'b0;
        endcase
        rd_use  = USE_INT;
        rs1_use = USE_INT;
        rs2_use = USE_INT;
      end

      OPC_AMO: begin
        fu = FU_AMO;
        rd_use = USE_INT;
        rs1_use = USE_INT;
        if (funct5 == 5'b00010) begin
          legal = (rs2 == '0);
        end else begin
          legal = (funct5 inside {5'b00000, 5'b00001, 5'b00011, 5'b00100, 5'b01000, 5'b01100,
                                  5'b10000, 5'b10100, 5'b11000, 5'b11100});
          rs2_use = USE_INT;
        end
        legal = legal && ((funct3 == 3'b010) || (funct3 == 3'b011));
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        legal = !fp_fmt[1];
        fu = FU_FMA;
        rd_use = USE_FP;
        rs1_use = USE_FP;
        rs2_use = USE_FP;
        rs3_use = 1'b1;
      end

      OPC_OP_FP: begin
        fu = FU_FPU;
        unique case (funct5)
          5'b00000, 5'b00001, 5'b00010: begin
            legal   = 1'b1;
            rd_use  = USE_FP;
            rs1_use = USE_FP;
            rs2_use = USE_FP;
          end
          5'b00011: begin
            legal = 1'b1;
            fu = FU_FDIV;
            rd_use = USE_FP;
            rs1_use = USE_FP;
            rs2_use = USE_FP;
          end
          5'b01011: begin
            legal = (rs2 == '0);
            fu = FU_FDIV;
            rd_use = USE_FP;
            rs1_use = USE_FP;
          end
          5'b00100: begin
            legal   = (funct3 <= 3'b010);
            rd_use  = USE_FP;
            rs1_use = USE_FP;
            rs2_use = USE_FP;
          end
          5'b00101: begin
            legal   = (funct3 <= 3'b001);
            rd_use  = USE_FP;
            rs1_use = USE_FP;
            rs2_use = USE_FP;
          end
          5'b01000: begin
            legal   = (rs2 == {4'b0000, !fp_fmt[0]});
            rd_use  = USE_FP;
            rs1_use = USE_FP;
          end
          5'b10100: begin
            legal   = (funct3 <= 3'b010);
            rd_use  = USE_INT;
            rs1_use = USE_FP;
            rs2_use = USE_FP;
          end
          5'b11000: begin
            legal   = (rs2 <= 5'd3);
            rd_use  = USE_INT;
            rs1_use = USE_FP;
          end
          5'b11010: begin
            legal   = (rs2 <= 5'd3);
            rd_use  = USE_FP;
            rs1_use = USE_INT;
          end
          5'b11100: begin
            legal   = (rs2 == '0) && (funct3 <= 3'b001);
            rd_use  = USE_INT;
            rs1_use = USE_FP;
          end
          5'b11110: begin
            legal   = (rs2 == '0) && (funct3 == 3'b000);
            rd_use  = USE_FP;
            rs1_use = USE_INT;
          end
          default: legal = 1'b0;
        endcase
        legal = legal && !fp_fmt[1];
      end

      OPC_MISC_MEM: begin
        legal = (funct3 <= 3'b001);
        fu = FU_FENCE;
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          if (word inside {INSN_ECALL, INSN_EBREAK, INSN_SRET, INSN_MRET, INSN_WFI}) begin
            legal = 1'b1;
            fu = FU_SYSTEM;
          end else if ((funct7 == 7'b0001001) && (rd == '0)) begin
            legal = 1'b1;
            fu = FU_FENCE;
            rs1_use = USE_INT;
            rs2_use = USE_INT;
          end
        end else begin
          legal = (funct3 != 3'b100);
          fu = FU_CSR;
          rd_use = USE_INT;
          rs1_use = funct3[2] ? USE_NONE : USE_INT;
          imm_sel = IMM_CSR;
        end
      end

      default: legal = 1'b0;
    endcase
    return '{legal, fu, br, rd_use, rs1_use, rs2_use, rs3_use, imm_sel};
  endfunction

  // The legal bit comes from the fetched word, which is the decoded word whenever the bit is
  // read, so that the fault, the latest result of the slot, does not wait for the expansion.
  assign insn = inst_i.rvc ? expanded : inst_i.bits;
  assign decoded = decode_word(insn);
  assign fetched = decode_word(inst_i.bits);

  // immediate
  always_comb begin
    unique case (decoded.imm_sel)
      IMM_I:   imm = imm_i(insn);
      IMM_S:   imm = imm_s(insn);
      IMM_B:   imm = imm_b(insn);
      IMM_U:   imm = imm_u(insn);
      IMM_J:   imm = imm_j(insn);
      IMM_CSR: imm = {52'd0, insn[31:20]};
      default: imm = '0;
    endcase
  end

  assign illegal = inst_i.rvc ? rvc_illegal : !fetched.legal;

  // micro-op
  always_comb begin
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [4:0] rs3;
    reg_use_e rd_use;
    reg_use_e rs1_use;
    reg_use_e rs2_use;
    logic rs3_use;

    rd = insn[11:7];
    rs1 = insn[19:15];
    rs2 = insn[24:20];
    rs3 = insn[31:27];
    rd_use = decoded.rd_use;
    rs1_use = decoded.rs1_use;
    rs2_use = decoded.rs2_use;
    rs3_use = decoded.rs3_use;

    uop_o = '0;
    uop_o.pc = inst_i.pc;
    uop_o.ftq_idx = inst_i.ftq_idx;
    uop_o.offset = inst_i.offset;
    uop_o.last = inst_i.last;
    uop_o.pred_taken = inst_i.pred_taken;
    uop_o.pred_target = inst_i.pred_target;

    if (inst_i.fault) begin
      uop_o.fu = FU_FAULT;
      uop_o.fault = 1'b1;
      uop_o.cause = inst_i.cause;
      uop_o.tval = inst_i.tval;
      uop_o.last = 1'b1;
    end else if (illegal) begin
      uop_o.instr = inst_i.bits;
      uop_o.rvc = inst_i.rvc;
      uop_o.fu = FU_FAULT;
      uop_o.fault = 1'b1;
      uop_o.cause = EXC_ILLEGAL_INSTR;
      uop_o.tval = {32'd0, inst_i.bits};
      uop_o.last = 1'b1;
    end else begin
      uop_o.instr = inst_i.bits;
      uop_o.einstr = insn;
      uop_o.rvc = inst_i.rvc;
      uop_o.fu = decoded.fu;
      uop_o.br = decoded.br;
      uop_o.imm = imm;

      uop_o.rd_v = (rd_use == USE_FP) || ((rd_use == USE_INT) && (rd != '0));
      uop_o.rd = uop_o.rd_v ? rd : '0;
      uop_o.rd_fp = (rd_use == USE_FP);
      uop_o.rs1_v = (rs1_use == USE_FP) || ((rs1_use == USE_INT) && (rs1 != '0));
      uop_o.rs1 = uop_o.rs1_v ? rs1 : '0;
      uop_o.rs1_fp = (rs1_use == USE_FP);
      uop_o.rs2_v = (rs2_use == USE_FP) || ((rs2_use == USE_INT) && (rs2 != '0));
      uop_o.rs2 = uop_o.rs2_v ? rs2 : '0;
      uop_o.rs2_fp = (rs2_use == USE_FP);
      uop_o.rs3_v = rs3_use;
      uop_o.rs3 = rs3_use ? rs3 : '0;
    end
  end

endmodule
