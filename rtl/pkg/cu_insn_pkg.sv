// Instruction classification shared by predecode and the micro-op cache fill unit
package cu_insn_pkg;

  import cu_pkg::*;

  // major opcodes and compressed fields of the control transfers
  localparam logic [6:0] OpcodeBranch = 7'b1100011;
  localparam logic [6:0] OpcodeJal = 7'b1101111;
  localparam logic [6:0] OpcodeJalr = 7'b1100111;
  localparam logic [1:0] QuadrantC1 = 2'b01;
  localparam logic [1:0] QuadrantC2 = 2'b10;
  localparam logic [2:0] Funct3CJ = 3'b101;
  localparam logic [2:0] Funct3CJr = 3'b100;

  function automatic logic is_link(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  // Control-transfer type of an instruction. With compressed set, word[15:0]
  // holds a compressed instruction, and otherwise word is a 32-bit one.
  // Predecode passes its raw parcels. The fill unit passes the decoder's word
  // as a 32-bit one: the decoder expands a legal compressed instruction (c.j
  // to jal x0, c.jr to jalr x0, c.jalr to jalr x1, c.beqz to beq), and each
  // expansion gets the type of its parcel. An illegal compressed instruction
  // keeps its raw parcel, which is no control transfer either way. Only the
  // opcode, funct3, rd and rs1 of a 32-bit word are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic br_type_e insn_br_type(logic [31:0] word, logic compressed);
    logic [15:0] c;
    logic        jump_register;
    c = word[15:0];
    if (!compressed) begin
      if ((word[6:0] == OpcodeBranch) && (word[14:13] != 2'b01)) return BrCond;
      if (word[6:0] == OpcodeJal) return is_link(word[11:7]) ? BrCall : BrJump;
      if ((word[6:0] == OpcodeJalr) && (word[14:12] == 3'b000)) begin
        if (is_link(word[11:7])) return BrIndCall;
        return is_link(word[19:15]) ? BrRet : BrInd;
      end
      return BrNone;
    end

    // c.j, then c.beqz and c.bnez
    if ((c[1:0] == QuadrantC1) && (c[15:13] == Funct3CJ)) return BrJump;
    if ((c[1:0] == QuadrantC1) && (c[15:14] == 2'b11)) return BrCond;

    // c.jalr and c.jr, whose source register x0 makes c.ebreak or a reserved code
    jump_register = (c[1:0] == QuadrantC2) && (c[15:13] == Funct3CJr) && (c[11:7] != '0) &&
        (c[6:2] == '0);
    if (jump_register) begin
      if (c[12]) return BrIndCall;
      return is_link(c[11:7]) ? BrRet : BrInd;
    end
    return BrNone;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
