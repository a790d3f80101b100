module nfe_predecode
  import nfe_pkg::*;
  import nfe_isa_pkg::*;
(
    input logic [31:0] bits_i,
    input vaddr_t pc_i,
    output br_kind_e kind_o,
    output logic direct_o,
    output vaddr_t target_o
);

  logic [VA_W-1:0] offset;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rvc_rs2;
  logic [VA_W-1:0] rvc_jump_offset;
  logic [VA_W-1:0] rvc_branch_offset;
  logic unused_carry;

  assign rd = bits_i[11:7];
  assign rs1 = bits_i[19:15];
  assign rvc_rs2 = bits_i[6:2];

  assign rvc_jump_offset = {
    {(VA_W - 11) {bits_i[12]}},
    bits_i[8],
    bits_i[10:9],
    bits_i[6],
    bits_i[7],
    bits_i[2],
    bits_i[11],
    bits_i[5:3],
    1'b0
  };
  assign rvc_branch_offset = {
    {(VA_W - 8) {bits_i[12]}}, bits_i[6:5], bits_i[2], bits_i[11:10], bits_i[4:3], 1'b0
  };

  // control-transfer class of the instruction that would start here
  always_comb begin
    kind_o   = BR_NONE;
    direct_o = 1'b0;
    offset   = '0;

    if (bits_i[1:0] == 2'b11) begin
      unique case (bits_i[6:0])
        OPC_JAL: begin
          kind_o   = is_link(rd) ? BR_CALL : BR_JUMP;
          direct_o = 1'b1;
          offset   = imm_j(bits_i) [VA_W-1:0];
        end
        OPC_BRANCH: begin
          if ((bits_i[14:12] != 3'b010) && (bits_i[14:12] != 3'b011)) begin
            kind_o   = BR_COND;
            direct_o = 1'b1;
          end
          offset = imm_b(bits_i) [VA_W-1:0];
        end
        OPC_JALR: begin
          if (bits_i[14:12] == 3'b000) begin
            kind_o = is_link(rd) ? BR_ICALL : is_link(rs1) ? BR_RET : BR_IND;
          end
        end
        default: ;
      endcase
    end else begin
      unique case ({
        bits_i[15:13], bits_i[1:0]
      })
        5'b101_01: begin
          kind_o   = BR_JUMP;
          direct_o = 1'b1;
          offset   = rvc_jump_offset;
        end
        5'b110_01, 5'b111_01: begin
          kind_o   = BR_COND;
          direct_o = 1'b1;
          offset   = rvc_branch_offset;
        end
        5'b100_10: begin
          if ((rvc_rs2 == '0) && (rd != '0)) begin
            kind_o = bits_i[12] ? BR_ICALL : is_link(rd) ? BR_RET : BR_IND;
          end
        end
        default: ;
      endcase
    end
  end

  // exact target adder
  nfe_sklansky_add #(
      .WIDTH(VA_W)
  ) u_target_add (
      .a_i(pc_i),
      .b_i(offset),
      .sum_o(target_o),
      .carry_o(unused_carry)
  );

endmodule
