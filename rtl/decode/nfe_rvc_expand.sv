module nfe_rvc_expand
  import nfe_isa_pkg::*;
(
    input logic [15:0] rvc_i,
    output logic [31:0] insn_o,
    output logic illegal_o
);

  logic [ 1:0] quadrant;
  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [11:0] imm6;
  logic [ 5:0] shamt;
  logic [11:0] ofs_word;
  logic [11:0] ofs_double;
  logic [11:0] ofs_word_sp;
  logic [11:0] ofs_double_sp;
  logic [11:0] ofs_store_word_sp;
  logic [11:0] ofs_store_double_sp;
  logic [11:0] addi4spn_imm;
  logic [11:0] addi16sp_imm;
  logic [20:0] jump_imm;
  logic [12:0] branch_imm;

  assign quadrant = rvc_i[1:0];
  assign funct3 = rvc_i[15:13];
  assign rd = rvc_i[11:7];
  assign rs2 = rvc_i[6:2];
  assign rd_short = {2'b01, rvc_i[4:2]};
  assign rs1_short = {2'b01, rvc_i[9:7]};
  assign shamt = {rvc_i[12], rvc_i[6:2]};
  assign imm6 = {{6{rvc_i[12]}}, rvc_i[12], rvc_i[6:2]};

  // scaled offsets
  assign ofs_word = {5'd0, rvc_i[5], rvc_i[12:10], rvc_i[6], 2'b00};
  assign ofs_double = {4'd0, rvc_i[6:5], rvc_i[12:10], 3'b000};
  assign ofs_word_sp = {4'd0, rvc_i[3:2], rvc_i[12], rvc_i[6:4], 2'b00};
  assign ofs_double_sp = {3'd0, rvc_i[4:2], rvc_i[12], rvc_i[6:5], 3'b000};
  assign ofs_store_word_sp = {4'd0, rvc_i[8:7], rvc_i[12:9], 2'b00};
  assign ofs_store_double_sp = {3'd0, rvc_i[9:7], rvc_i[12:10], 3'b000};
  assign addi4spn_imm = {2'b00, rvc_i[10:7], rvc_i[12:11], rvc_i[5], rvc_i[6], 2'b00};
  assign addi16sp_imm = {{3{rvc_i[12]}}, rvc_i[4:3], rvc_i[5], rvc_i[2], rvc_i[6], 4'b0000};
  assign jump_imm = {
    {10{rvc_i[12]}},
    rvc_i[8],
    rvc_i[10:9],
    rvc_i[6],
    rvc_i[7],
    rvc_i[2],
    rvc_i[11],
    rvc_i[5:3],
    1'b0
  };
  assign branch_imm = {{5{rvc_i[12]}}, rvc_i[6:5], rvc_i[2], rvc_i[11:10], rvc_i[4:3], 1'b0};

  always_comb begin
    insn_o = '0;
    illegal_o = 1'b0;

    unique case (quadrant)
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            insn_o = enc_i(addi4spn_imm, REG_SP, 3'b000, rd_short, OPC_OP_IMM);
            illegal_o = (addi4spn_imm == '0);
          end
          3'b001:  insn_o = enc_i(ofs_double, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          3'b010:  insn_o = enc_i(ofs_word, rs1_short, 3'b010, rd_short, OPC_LOAD);
          3'b011:  insn_o = enc_i(ofs_double, rs1_short, 3'b011, rd_short, OPC_LOAD);
          3'b101:  insn_o = enc_s(ofs_double, rd_short, rs1_short, 3'b011, OPC_STORE_FP);
          3'b110:  insn_o = enc_s(ofs_word, rd_short, rs1_short, 3'b010, OPC_STORE);
          3'b111:  insn_o = enc_s(ofs_double, rd_short, rs1_short, 3'b011, OPC_STORE);
          default: illegal_o = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (funct3)
          3'b000:  insn_o = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            insn_o = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal_o = (rd == '0);
          end
          3'b010:  insn_o = enc_i(imm6, 5'd0, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == REG_SP) begin
              insn_o = enc_i(addi16sp_imm, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
              illegal_o = (addi16sp_imm == '0);
            end else begin
              insn_o = {{14{rvc_i[12]}}, shamt, rd, OPC_LUI};
              illegal_o = (shamt == '0);
            end
          end
          3'b100: begin
            unique case (rvc_i[11:10])
              2'b00: insn_o = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b01: insn_o = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b10: insn_o = enc_i(imm6, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              default: begin
                unique case ({
                  rvc_i[12], rvc_i[6:5]
                })
                  3'b000:
                  insn_o = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                  3'b001:
                  insn_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                  3'b010:
                  insn_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                  3'b011:
                  insn_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                  3'b100:
                  insn_o = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  3'b101:
                  insn_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  insn_o = enc_j(jump_imm, 5'd0);
          3'b110:  insn_o = enc_b(branch_imm, 5'd0, rs1_short, 3'b000);
          default: insn_o = enc_b(branch_imm, 5'd0, rs1_short, 3'b001);
        endcase
      end

      2'b10: begin
        unique case (funct3)
          3'b000:  insn_o = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  insn_o = enc_i(ofs_double_sp, REG_SP, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            insn_o = enc_i(ofs_word_sp, REG_SP, 3'b010, rd, OPC_LOAD);
            illegal_o = (rd == '0);
          end
          3'b011: begin
            insn_o = enc_i(ofs_double_sp, REG_SP, 3'b011, rd, OPC_LOAD);
            illegal_o = (rd == '0);
          end
          3'b100: begin
            if (!rvc_i[12]) begin
              if (rs2 == '0) begin
                insn_o = enc_i(12'd0, rd, 3'b000, 5'd0, OPC_JALR);
                illegal_o = (rd == '0);
              end else begin
                insn_o = enc_r(7'b0000000, rs2, 5'd0, 3'b000, rd, OPC_OP);
              end
            end else if (rs2 == '0) begin
              insn_o = (rd == '0) ? INSN_EBREAK : enc_i(12'd0, rd, 3'b000, REG_RA, OPC_JALR);
            end else begin
              insn_o = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101:  insn_o = enc_s(ofs_store_double_sp, rs2, REG_SP, 3'b011, OPC_STORE_FP);
          3'b110:  insn_o = enc_s(ofs_store_word_sp, rs2, REG_SP, 3'b010, OPC_STORE);
          default: insn_o = enc_s(ofs_store_double_sp, rs2, REG_SP, 3'b011, OPC_STORE);
        endcase
      end

      default: illegal_o = 1'b1;
    endcase
  end

endmodule
