// Expansion of a compressed instruction to its 32-bit equivalent
`include "cu_assert.svh"

module cu_rvc_expand (
    input  logic [15:0] parcel_i,
    output logic [31:0] insn_o,
    output logic        illegal_o
);

  // opcodes
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;

  // quadrants
  localparam logic [1:0] Quad0 = 2'b00;
  localparam logic [1:0] Quad1 = 2'b01;
  localparam logic [1:0] Quad2 = 2'b10;

  // 32-bit funct3 values
  localparam logic [2:0] F3Add = 3'b000;
  localparam logic [2:0] F3Sll = 3'b001;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Double = 3'b011;
  localparam logic [2:0] F3Xor = 3'b100;
  localparam logic [2:0] F3Srl = 3'b101;
  localparam logic [2:0] F3Or = 3'b110;
  localparam logic [2:0] F3And = 3'b111;
  localparam logic [2:0] F3Beq = 3'b000;
  localparam logic [2:0] F3Bne = 3'b001;

  localparam logic [6:0] F7Base = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [5:0] F6Logical = 6'b000000;
  localparam logic [5:0] F6Arith = 6'b010000;

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [15:0] c;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [ 4:0] rs2_short;

  assign c         = parcel_i;
  assign funct3    = c[15:13];
  assign rd_full   = c[11:7];
  assign rs2_full  = c[6:2];
  assign rd_short  = {2'b01, c[4:2]};
  assign rs1_short = {2'b01, c[9:7]};
  assign rs2_short = {2'b01, c[4:2]};

  // immediates, already scaled
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_ld;
  logic [11:0] imm_lw;
  logic [11:0] imm_ci;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [ 5:0] shamt;
  logic [20:1] imm_j;
  logic [12:1] imm_b;
  logic [11:0] imm_ldsp;
  logic [11:0] imm_lwsp;
  logic [11:0] imm_sdsp;
  logic [11:0] imm_swsp;

  assign imm_addi4spn = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign imm_ld       = {4'b0000, c[6:5], c[12:10], 3'b000};
  assign imm_lw       = {5'b00000, c[5], c[12:10], c[6], 2'b00};
  assign imm_ci       = {{7{c[12]}}, c[6:2]};
  assign imm_addi16sp = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  assign imm_lui      = {{15{c[12]}}, c[6:2]};
  assign shamt        = {c[12], c[6:2]};
  assign imm_j        = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
  assign imm_b        = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3]};
  assign imm_ldsp     = {3'b000, c[4:2], c[12], c[6:5], 3'b000};
  assign imm_lwsp     = {4'b0000, c[3:2], c[12], c[6:4], 2'b00};
  assign imm_sdsp     = {3'b000, c[9:7], c[12:10], 3'b000};
  assign imm_swsp     = {4'b0000, c[8:7], c[12:9], 2'b00};

  always_comb begin
    insn_o    = '0;
    illegal_o = 1'b0;

    unique case (c[1:0])
      Quad0: begin
        unique case (funct3)
          3'b000: begin
            insn_o    = {imm_addi4spn, RegSp, F3Add, rd_short, OpImm};
            illegal_o = (c[12:5] == '0);
          end
          3'b001:  insn_o = {imm_ld, rs1_short, F3Double, rd_short, OpLoadFp};
          3'b010:  insn_o = {imm_lw, rs1_short, F3Word, rd_short, OpLoad};
          3'b011:  insn_o = {imm_ld, rs1_short, F3Double, rd_short, OpLoad};
          3'b101:  insn_o = {imm_ld[11:5], rs2_short, rs1_short, F3Double, imm_ld[4:0], OpStoreFp};
          3'b110:  insn_o = {imm_lw[11:5], rs2_short, rs1_short, F3Word, imm_lw[4:0], OpStore};
          3'b111:  insn_o = {imm_ld[11:5], rs2_short, rs1_short, F3Double, imm_ld[4:0], OpStore};
          default: illegal_o = 1'b1;
        endcase
      end

      Quad1: begin
        unique case (funct3)
          3'b000: insn_o = {imm_ci, rd_full, F3Add, rd_full, OpImm};
          3'b001: begin
            insn_o    = {imm_ci, rd_full, F3Add, rd_full, OpImm32};
            illegal_o = (rd_full == RegZero);
          end
          3'b010: insn_o = {imm_ci, RegZero, F3Add, rd_full, OpImm};
          3'b011: begin
            if (rd_full == RegSp) begin
              insn_o = {imm_addi16sp, RegSp, F3Add, RegSp, OpImm};
            end else begin
              insn_o = {imm_lui, rd_full, OpLui};
            end
            illegal_o = (imm_ci[5:0] == '0);
          end
          3'b100: begin
            unique case (c[11:10])
              2'b00: insn_o = {F6Logical, shamt, rs1_short, F3Srl, rs1_short, OpImm};
              2'b01: insn_o = {F6Arith, shamt, rs1_short, F3Srl, rs1_short, OpImm};
              2'b10: insn_o = {imm_ci, rs1_short, F3And, rs1_short, OpImm};
              default: begin
                unique case ({
                  c[12], c[6:5]
                })
                  3'b000:  insn_o = {F7Alt, rs2_short, rs1_short, F3Add, rs1_short, OpReg};
                  3'b001:  insn_o = {F7Base, rs2_short, rs1_short, F3Xor, rs1_short, OpReg};
                  3'b010:  insn_o = {F7Base, rs2_short, rs1_short, F3Or, rs1_short, OpReg};
                  3'b011:  insn_o = {F7Base, rs2_short, rs1_short, F3And, rs1_short, OpReg};
                  3'b100:  insn_o = {F7Alt, rs2_short, rs1_short, F3Add, rs1_short, OpReg32};
                  3'b101:  insn_o = {F7Base, rs2_short, rs1_short, F3Add, rs1_short, OpReg32};
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: insn_o = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], RegZero, OpJal};
          3'b110:
          insn_o = {
            imm_b[12], imm_b[10:5], RegZero, rs1_short, F3Beq, imm_b[4:1], imm_b[11], OpBranch
          };
          default:
          insn_o = {
            imm_b[12], imm_b[10:5], RegZero, rs1_short, F3Bne, imm_b[4:1], imm_b[11], OpBranch
          };
        endcase
      end

      Quad2: begin
        unique case (funct3)
          3'b000:  insn_o = {F6Logical, shamt, rd_full, F3Sll, rd_full, OpImm};
          3'b001:  insn_o = {imm_ldsp, RegSp, F3Double, rd_full, OpLoadFp};
          3'b010: begin
            insn_o    = {imm_lwsp, RegSp, F3Word, rd_full, OpLoad};
            illegal_o = (rd_full == RegZero);
          end
          3'b011: begin
            insn_o    = {imm_ldsp, RegSp, F3Double, rd_full, OpLoad};
            illegal_o = (rd_full == RegZero);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2_full == RegZero) begin
                insn_o    = {12'd0, rd_full, F3Add, RegZero, OpJalr};
                illegal_o = (rd_full == RegZero);
              end else begin
                insn_o = {F7Base, rs2_full, RegZero, F3Add, rd_full, OpReg};
              end
            end else begin
              if (rs2_full == RegZero && rd_full == RegZero) begin
                insn_o = InsnEbreak;
              end else if (rs2_full == RegZero) begin
                insn_o = {12'd0, rd_full, F3Add, RegRa, OpJalr};
              end else begin
                insn_o = {F7Base, rs2_full, rd_full, F3Add, rd_full, OpReg};
              end
            end
          end
          3'b101:  insn_o = {imm_sdsp[11:5], rs2_full, RegSp, F3Double, imm_sdsp[4:0], OpStoreFp};
          3'b110:  insn_o = {imm_swsp[11:5], rs2_full, RegSp, F3Word, imm_swsp[4:0], OpStore};
          default: insn_o = {imm_sdsp[11:5], rs2_full, RegSp, F3Double, imm_sdsp[4:0], OpStore};
        endcase
      end

      // a 32-bit instruction never reaches here marked compressed
      default: illegal_o = 1'b1;
    endcase
  end

endmodule
