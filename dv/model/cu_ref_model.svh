// Reference decoder: the micro-ops of the instruction at an address of the
// image, and the prediction check of a block over those instructions
class cu_ref_model;

  // point at which the prediction check cuts a block
  typedef enum int {
    CutNone,
    CutFalseSlot,
    CutMidInsn,
    CutType,
    CutJal,
    CutCj,
    CutTarget
  } cut_kind_e;

  // owned instructions that survive the cut, in address order
  typedef struct {
    int insns;
    int offset[BlockParcels];
    int uops[BlockParcels];
    bit pred_taken[BlockParcels];
    int count;
    cut_kind_e kind;
    // the block ends at its taken slot, which matches its instruction
    bit taken_end;
    longint unsigned redirect_pc;
  } block_check_t;

  cu_mem_image image;

  function new(cu_mem_image image);
    this.image = image;
  endfunction

  // encoders
  static function logic [31:0] enc_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  static function logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                     logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  static function logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  static function logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  static function logic [31:0] enc_j(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  // Expand a compressed parcel. Returns 0 for an illegal encoding.
  static function bit expand(logic [15:0] p, output logic [31:0] insn);
    logic [4:0] rd, rs2, rdp, rs2p, rs1p;
    logic [11:0] imm6;
    logic [ 9:0] uimm;
    logic [ 2:0] f3;
    rd   = p[11:7];
    rs2  = p[6:2];
    rdp  = {2'b01, p[4:2]};
    rs2p = {2'b01, p[4:2]};
    rs1p = {2'b01, p[9:7]};
    imm6 = {{6{p[12]}}, p[12], p[6:2]};
    f3   = p[15:13];
    insn = '0;
    case (p[1:0])
      2'b00: begin
        case (f3)
          3'b000: begin
            uimm = {p[10:7], p[12:11], p[5], p[6], 2'b00};
            if (uimm == 0) return 0;
            insn = enc_i({2'b00, uimm}, 5'd2, 3'b000, rdp, 7'b0010011);
          end
          3'b001:  insn = enc_i({4'b0, p[6:5], p[12:10], 3'b0}, rs1p, 3'b011, rdp, 7'b0000111);
          3'b010:  insn = enc_i({5'b0, p[5], p[12:10], p[6], 2'b0}, rs1p, 3'b010, rdp, 7'b0000011);
          3'b011:  insn = enc_i({4'b0, p[6:5], p[12:10], 3'b0}, rs1p, 3'b011, rdp, 7'b0000011);
          3'b100:  return 0;
          3'b101:  insn = enc_s({4'b0, p[6:5], p[12:10], 3'b0}, rs2p, rs1p, 3'b011, 7'b0100111);
          3'b110:  insn = enc_s({5'b0, p[5], p[12:10], p[6], 2'b0}, rs2p, rs1p, 3'b010, 7'b0100011);
          default: insn = enc_s({4'b0, p[6:5], p[12:10], 3'b0}, rs2p, rs1p, 3'b011, 7'b0100011);
        endcase
      end
      2'b01: begin
        case (f3)
          3'b000: insn = enc_i(imm6, rd, 3'b000, rd, 7'b0010011);
          3'b001: begin
            if (rd == 0) return 0;
            insn = enc_i(imm6, rd, 3'b000, rd, 7'b0011011);
          end
          3'b010: insn = enc_i(imm6, 5'd0, 3'b000, rd, 7'b0010011);
          3'b011: begin
            if (rd == 5'd2) begin
              logic [11:0] nz;
              nz = {{3{p[12]}}, p[4:3], p[5], p[2], p[6], 4'b0};
              if (nz == 0) return 0;
              insn = enc_i(nz, 5'd2, 3'b000, 5'd2, 7'b0010011);
            end else begin
              if ({p[12], p[6:2]} == 0) return 0;
              insn = {{15{p[12]}}, p[6:2], rd, 7'b0110111};
            end
          end
          3'b100: begin
            case (p[11:10])
              2'b00: insn = enc_i({6'b000000, p[12], p[6:2]}, rs1p, 3'b101, rs1p, 7'b0010011);
              2'b01: insn = enc_i({6'b010000, p[12], p[6:2]}, rs1p, 3'b101, rs1p, 7'b0010011);
              2'b10: insn = enc_i(imm6, rs1p, 3'b111, rs1p, 7'b0010011);
              default: begin
                if (!p[12]) begin
                  case (p[6:5])
                    2'b00:   insn = enc_r(7'b0100000, rs2p, rs1p, 3'b000, rs1p, 7'b0110011);
                    2'b01:   insn = enc_r(7'b0000000, rs2p, rs1p, 3'b100, rs1p, 7'b0110011);
                    2'b10:   insn = enc_r(7'b0000000, rs2p, rs1p, 3'b110, rs1p, 7'b0110011);
                    default: insn = enc_r(7'b0000000, rs2p, rs1p, 3'b111, rs1p, 7'b0110011);
                  endcase
                end else begin
                  case (p[6:5])
                    2'b00:   insn = enc_r(7'b0100000, rs2p, rs1p, 3'b000, rs1p, 7'b0111011);
                    2'b01:   insn = enc_r(7'b0000000, rs2p, rs1p, 3'b000, rs1p, 7'b0111011);
                    default: return 0;
                  endcase
                end
              end
            endcase
          end
          3'b101: begin
            insn = enc_j({{10{p[12]}}, p[8], p[10:9], p[6], p[7], p[2], p[11], p[5:3], 1'b0}, 5'd0);
          end
          default: begin
            insn = enc_b(
                {
                  {5{p[12]}}, p[6:5], p[2], p[11:10], p[4:3], 1'b0
                },
                5'd0,
                rs1p,
                f3 == 3'b110 ? 3'b000 : 3'b001
            );
          end
        endcase
      end
      default: begin
        case (f3)
          3'b000:  insn = enc_i({6'b000000, p[12], p[6:2]}, rd, 3'b001, rd, 7'b0010011);
          3'b001:  insn = enc_i({3'b0, p[4:2], p[12], p[6:5], 3'b0}, 5'd2, 3'b011, rd, 7'b0000111);
          3'b010: begin
            if (rd == 0) return 0;
            insn = enc_i({4'b0, p[3:2], p[12], p[6:4], 2'b0}, 5'd2, 3'b010, rd, 7'b0000011);
          end
          3'b011: begin
            if (rd == 0) return 0;
            insn = enc_i({3'b0, p[4:2], p[12], p[6:5], 3'b0}, 5'd2, 3'b011, rd, 7'b0000011);
          end
          3'b100: begin
            if (!p[12]) begin
              if (rs2 == 0) begin
                if (rd == 0) return 0;
                insn = enc_i(12'd0, rd, 3'b000, 5'd0, 7'b1100111);
              end else begin
                insn = enc_r(7'b0, rs2, 5'd0, 3'b000, rd, 7'b0110011);
              end
            end else begin
              if (rs2 == 0) begin
                if (rd == 0) insn = 32'h0010_0073;
                else insn = enc_i(12'd0, rd, 3'b000, 5'd1, 7'b1100111);
              end else begin
                insn = enc_r(7'b0, rs2, rd, 3'b000, rd, 7'b0110011);
              end
            end
          end
          3'b101:  insn = enc_s({3'b0, p[9:7], p[12:10], 3'b0}, rs2, 5'd2, 3'b011, 7'b0100111);
          3'b110:  insn = enc_s({4'b0, p[8:7], p[12:9], 2'b0}, rs2, 5'd2, 3'b010, 7'b0100011);
          default: insn = enc_s({3'b0, p[9:7], p[12:10], 3'b0}, rs2, 5'd2, 3'b011, 7'b0100011);
        endcase
      end
    endcase
    return 1;
  endfunction

  static function reg_ref_t xreg(logic [4:0] idx);
    reg_ref_t r;
    r.idx = idx;
    r.valid = 1'b1;
    r.fp = 1'b0;
    return r;
  endfunction

  static function reg_ref_t xdst(logic [4:0] idx);
    reg_ref_t r;
    r = '0;
    if (idx != 0) r = xreg(idx);
    return r;
  endfunction

  static function reg_ref_t freg(logic [4:0] idx);
    reg_ref_t r;
    r.idx = idx;
    r.valid = 1'b1;
    r.fp = 1'b1;
    return r;
  endfunction

  static function logic [31:0] imm_i(logic [31:0] i);
    return {{20{i[31]}}, i[31:20]};
  endfunction

  static function logic [31:0] imm_s(logic [31:0] i);
    return {{20{i[31]}}, i[31:25], i[11:7]};
  endfunction

  static function logic [31:0] imm_b(logic [31:0] i);
    return {{19{i[31]}}, i[31], i[7], i[30:25], i[11:8], 1'b0};
  endfunction

  static function logic [31:0] imm_u(logic [31:0] i);
    return {i[31:12], 12'b0};
  endfunction

  static function logic [31:0] imm_j(logic [31:0] i);
    return {{11{i[31]}}, i[31], i[19:12], i[20], i[30:21], 1'b0};
  endfunction

  static function bit bad_rm(logic [2:0] rm);
    return rm == 3'd5 || rm == 3'd6;
  endfunction

  // Decode a 32-bit instruction into u (class, fn, word, registers, imm).
  // Returns 0 for an illegal encoding and leaves u untouched then.
  static function bit decode32(logic [31:0] i, ref uop_t u);
    logic [6:0] opcode, funct7;
    logic [2:0] funct3;
    logic [4:0] rd, rs1, rs2, funct5;
    logic [1:0] fmt;
    uop_t d;
    opcode = i[6:0];
    funct3 = i[14:12];
    funct7 = i[31:25];
    funct5 = i[31:27];
    fmt = i[26:25];
    rd = i[11:7];
    rs1 = i[19:15];
    rs2 = i[24:20];
    d = u;
    d.fn = FnAdd;
    d.word = 1'b0;
    d.rd = '0;
    d.rs1 = '0;
    d.rs2 = '0;
    d.rs3 = '0;
    d.imm = '0;
    case (opcode)
      7'b0110111, 7'b0010111: begin
        d.uclass = UcAlu;
        d.fn = opcode[5] ? FnLui : FnAuipc;
        d.rd = xdst(rd);
        d.imm = imm_u(i);
      end
      7'b1101111: begin
        d.uclass = UcJal;
        d.rd = xdst(rd);
        d.imm = imm_j(i);
      end
      7'b1100111: begin
        if (funct3 != 0) return 0;
        d.uclass = UcJalr;
        d.rd = xdst(rd);
        d.rs1 = xreg(rs1);
        d.imm = imm_i(i);
      end
      7'b1100011: begin
        d.uclass = UcBranch;
        case (funct3)
          3'd0: d.fn = FnBeq;
          3'd1: d.fn = FnBne;
          3'd4: d.fn = FnBlt;
          3'd5: d.fn = FnBge;
          3'd6: d.fn = FnBltu;
          3'd7: d.fn = FnBgeu;
          default: return 0;
        endcase
        d.rs1 = xreg(rs1);
        d.rs2 = xreg(rs2);
        d.imm = imm_b(i);
      end
      7'b0000011: begin
        if (funct3 == 3'd7) return 0;
        d.uclass = UcLoad;
        d.rd = xdst(rd);
        d.rs1 = xreg(rs1);
        d.imm = imm_i(i);
      end
      7'b0100011: begin
        if (funct3 > 3'd3) return 0;
        d.uclass = UcStore;
        d.rs1 = xreg(rs1);
        d.rs2 = xreg(rs2);
        d.imm = imm_s(i);
      end
      7'b0010011, 7'b0011011: begin
        d.uclass = UcAlu;
        d.word = opcode[3];
        d.rd = xdst(rd);
        d.rs1 = xreg(rs1);
        d.imm = imm_i(i);
        if (funct3 == 3'd1 || funct3 == 3'd5) begin
          if (opcode[3]) begin
            if (funct7 != 7'b0000000 && !(funct3 == 3'd5 && funct7 == 7'b0100000)) return 0;
            d.imm = {27'b0, i[24:20]};
          end else begin
            if (i[31:26] != 6'b000000 && !(funct3 == 3'd5 && i[31:26] == 6'b010000)) return 0;
            d.imm = {26'b0, i[25:20]};
          end
          d.fn = funct3 == 3'd1 ? FnSll : (i[30] ? FnSra : FnSrl);
        end else if (opcode[3]) begin
          if (funct3 != 3'd0) return 0;
          d.fn = FnAdd;
        end else begin
          case (funct3)
            3'd0: d.fn = FnAdd;
            3'd2: d.fn = FnSlt;
            3'd3: d.fn = FnSltu;
            3'd4: d.fn = FnXor;
            3'd6: d.fn = FnOr;
            default: d.fn = FnAnd;
          endcase
        end
      end
      7'b0110011, 7'b0111011: begin
        d.word = opcode[3];
        d.rd   = xdst(rd);
        d.rs1  = xreg(rs1);
        d.rs2  = xreg(rs2);
        if (funct7 == 7'b0000001) begin
          if (opcode[3] && funct3 inside {3'd1, 3'd2, 3'd3}) return 0;
          d.uclass = funct3[2] ? UcDiv : UcMul;
        end else if (funct7 == 7'b0000000) begin
          d.uclass = UcAlu;
          if (opcode[3]) begin
            case (funct3)
              3'd0: d.fn = FnAdd;
              3'd1: d.fn = FnSll;
              3'd5: d.fn = FnSrl;
              default: return 0;
            endcase
          end else begin
            case (funct3)
              3'd0: d.fn = FnAdd;
              3'd1: d.fn = FnSll;
              3'd2: d.fn = FnSlt;
              3'd3: d.fn = FnSltu;
              3'd4: d.fn = FnXor;
              3'd5: d.fn = FnSrl;
              3'd6: d.fn = FnOr;
              default: d.fn = FnAnd;
            endcase
          end
        end else if (funct7 == 7'b0100000) begin
          d.uclass = UcAlu;
          case (funct3)
            3'd0: d.fn = FnSub;
            3'd5: d.fn = FnSra;
            default: return 0;
          endcase
        end else begin
          return 0;
        end
      end
      7'b0101111: begin
        if (funct3 != 3'd2 && funct3 != 3'd3) return 0;
        d.uclass = UcAmo;
        d.rd = xdst(rd);
        d.rs1 = xreg(rs1);
        case (funct5)
          5'b00010: if (rs2 != 0) return 0;
          5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100,
          5'b11000, 5'b11100:
          d.rs2 = xreg(rs2);
          default: return 0;
        endcase
      end
      7'b0000111: begin
        if (funct3 != 3'd2 && funct3 != 3'd3) return 0;
        d.uclass = UcFload;
        d.rd = freg(rd);
        d.rs1 = xreg(rs1);
        d.imm = imm_i(i);
      end
      7'b0100111: begin
        if (funct3 != 3'd2 && funct3 != 3'd3) return 0;
        d.uclass = UcFstore;
        d.rs1 = xreg(rs1);
        d.rs2 = freg(rs2);
        d.imm = imm_s(i);
      end
      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111: begin
        if (fmt[1] || bad_rm(funct3)) return 0;
        d.uclass = UcFpu;
        d.rd = freg(rd);
        d.rs1 = freg(rs1);
        d.rs2 = freg(rs2);
        d.rs3 = freg(i[31:27]);
      end
      7'b1010011: begin
        if (fmt[1]) return 0;
        d.uclass = UcFpu;
        case (funct5)
          5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
            if (bad_rm(funct3)) return 0;
            d.rd  = freg(rd);
            d.rs1 = freg(rs1);
            d.rs2 = freg(rs2);
          end
          5'b01011: begin
            if (bad_rm(funct3) || rs2 != 0) return 0;
            d.rd  = freg(rd);
            d.rs1 = freg(rs1);
          end
          5'b00100, 5'b00101: begin
            if (funct3 > (funct5[0] ? 3'd1 : 3'd2)) return 0;
            d.rd  = freg(rd);
            d.rs1 = freg(rs1);
            d.rs2 = freg(rs2);
          end
          5'b01000: begin
            if (bad_rm(funct3) || rs2 != (fmt == 2'b00 ? 5'd1 : 5'd0)) return 0;
            d.rd  = freg(rd);
            d.rs1 = freg(rs1);
          end
          5'b10100: begin
            if (funct3 > 3'd2) return 0;
            d.rd  = xdst(rd);
            d.rs1 = freg(rs1);
            d.rs2 = freg(rs2);
          end
          5'b11100: begin
            if (rs2 != 0 || funct3 > 3'd1) return 0;
            d.rd  = xdst(rd);
            d.rs1 = freg(rs1);
          end
          5'b11000: begin
            if (bad_rm(funct3) || rs2 > 5'd3) return 0;
            d.rd  = xdst(rd);
            d.rs1 = freg(rs1);
          end
          5'b11010: begin
            if (bad_rm(funct3) || rs2 > 5'd3) return 0;
            d.rd  = freg(rd);
            d.rs1 = xreg(rs1);
          end
          5'b11110: begin
            if (rs2 != 0 || funct3 != 0) return 0;
            d.rd  = freg(rd);
            d.rs1 = xreg(rs1);
          end
          default: return 0;
        endcase
      end
      7'b0001111: begin
        if (funct3 == 3'd0) begin
          d.uclass = UcFence;
          d.imm = {20'b0, i[31:20]};
        end else if (funct3 == 3'd1) begin
          d.uclass = UcFenceI;
        end else begin
          return 0;
        end
      end
      7'b1110011: begin
        if (funct3 == 3'd0) begin
          d.uclass = UcSystem;
          case (i)
            32'h0000_0073: d.fn = FnEcall;
            32'h0010_0073: d.fn = FnEbreak;
            32'h1020_0073: d.fn = FnSret;
            32'h3020_0073: d.fn = FnMret;
            32'h1050_0073: d.fn = FnWfi;
            default: begin
              if (funct7 != 7'b0001001 || rd != 0) return 0;
              d.fn  = FnSfence;
              d.rs1 = xreg(rs1);
              d.rs2 = xreg(rs2);
            end
          endcase
        end else if (funct3 == 3'd4) begin
          return 0;
        end else begin
          d.uclass = UcCsr;
          d.rd = xdst(rd);
          if (!funct3[2]) d.rs1 = xreg(rs1);
          d.imm = {20'b0, i[31:20]};
        end
      end
      default: return 0;
    endcase
    u = d;
    return 1;
  endfunction

  // an AMO other than lr and sc leaves as two micro-ops
  static function bit is_cracked(logic [31:0] i);
    return i[6:0] == 7'b0101111 && (i[14:12] == 3'd2 || i[14:12] == 3'd3) &&
        i[31:27] inside {5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100,
                         5'b11000, 5'b11100};
  endfunction

  static function logic [63:0] sext_pc(logic [63:0] pc);
    return {{16{pc[47]}}, pc[47:0]};
  endfunction

  // Expected micro-ops of the instruction at pc, with prediction fields zero.
  // Returns the number of micro-ops; size is 2 or 4 bytes.
  function int decode_at(longint unsigned pc, output uop_t uops[2], output int size);
    logic [15:0] p0, p1;
    logic [31:0] insn;
    uop_t u;
    bit legal;
    p0 = image.read16(pc);
    u = '0;
    u.pc = sext_pc(pc);
    u.crack_last = 1'b1;
    u.fault = FaultNone;
    if (p0[1:0] != 2'b11) begin
      size  = 2;
      u.rvc = 1'b1;
      legal = expand(p0, insn);
      if (!legal) insn = {16'b0, p0};
    end else begin
      size = 4;
      p1 = image.read16(pc + 2);
      insn = {p1, p0};
      legal = 1;
    end
    u.insn   = insn;
    u.funct3 = insn[14:12];
    u.funct7 = insn[31:25];
    if (legal) legal = decode32(insn, u);
    if (!legal) begin
      u.uclass = UcIllegal;
      uops[0]  = u;
      return 1;
    end
    if (!u.rvc && is_cracked(insn)) begin
      uop_t second;
      second = u;
      u.crack_last = 1'b0;
      u.rs2 = '0;
      second.crack_idx = 1'b1;
      second.rd = '0;
      second.rs1 = '0;
      uops[0] = u;
      uops[1] = second;
      return 2;
    end
    uops[0] = u;
    return 1;
  endfunction

  static function bit is_direct(uop_t u);
    return u.uclass == UcJal || u.uclass == UcBranch;
  endfunction

  // Prediction check of the block of record t with entry parcel entry, as
  // Slow path and micro-op queue ("Prediction check") defines it for both
  // paths. Faults are left out, so a block with a fault micro-op is not
  // checked. Targets are compared on the low 48 bits.
  function block_check_t check_block(pred_trace_t t, int entry);
    block_check_t r;
    longint unsigned start, pc, target;
    int o, len, parcels, here, count;
    bit in_insn, match, taken_here;
    uop_t uops[2];
    int size;
    br_type_e kind_of;
    start = longint'(t.start);
    len = int'(t.len);
    r.insns = 0;
    r.count = 0;
    r.kind = CutNone;
    r.taken_end = 0;
    r.redirect_pc = 0;

    // a slot on parcel 0 behind a straddle lies in the previous block's instruction
    if (entry == 1) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (t.slots[i].valid && t.slots[i].offset == 0) begin
          r.kind = CutFalseSlot;
          r.redirect_pc = (start + 2) & 64'hFFFF_FFFF_FFFF;
          return r;
        end
      end
    end

    o = entry;
    while (o < len) begin
      pc = (start + 2 * longint'(o)) & 64'hFFFF_FFFF_FFFF;
      count = decode_at(pc, uops, size);
      parcels = size / 2;
      kind_of = br_type_of(uops[0]);
      here = -1;
      in_insn = 0;
      for (int i = 0; i < NumSlots; i++) begin
        if (!t.slots[i].valid) continue;
        if (int'(t.slots[i].offset) == o) here = i;
        else if (int'(t.slots[i].offset) > o && int'(t.slots[i].offset) < o + parcels) in_insn = 1;
      end
      match = here >= 0 && kind_of != BrNone && t.slots[here].br_type == kind_of &&
          t.slots[here].rvc == uops[0].rvc;
      taken_here = match && t.taken && int'(t.taken_slot) == here;
      target = (pc + longint'(signed'(uops[0].imm))) & 64'hFFFF_FFFF_FFFF;

      r.offset[r.insns] = o;
      r.uops[r.insns] = count;
      r.pred_taken[r.insns] = taken_here;
      r.insns++;
      r.count += count;

      // in_insn one instruction a missed jump wins, then a wrong target, then a false slot
      if (uops[0].uclass == UcJal && !taken_here) begin
        r.kind = here >= 0 ? CutType : (uops[0].rvc ? CutCj : CutJal);
        r.pred_taken[r.insns-1] = 1;
        r.redirect_pc = target;
        return r;
      end
      if (taken_here && is_direct(uops[0]) && target != longint'(t.target)) begin
        r.kind = CutTarget;
        r.redirect_pc = target;
        return r;
      end
      if ((here >= 0 && !match) || in_insn) begin
        r.kind = in_insn ? CutMidInsn : (kind_of != BrNone ? CutType : CutFalseSlot);
        r.pred_taken[r.insns-1] = 0;
        r.redirect_pc = (pc + longint'(size)) & 64'hFFFF_FFFF_FFFF;
        return r;
      end
      if (taken_here) begin
        r.taken_end = 1;
        return r;
      end
      o += parcels;
    end
    return r;
  endfunction

  static function bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  // control-transfer type of a decoded micro-op
  static function br_type_e br_type_of(uop_t u);
    case (u.uclass)
      UcBranch: return BrCond;
      UcJal: return is_link(u.insn[11:7]) ? BrCall : BrJump;
      UcJalr: begin
        if (is_link(u.insn[11:7])) return BrIndCall;
        if (is_link(u.insn[19:15])) return BrRet;
        return BrInd;
      end
      default: return BrNone;
    endcase
  endfunction

endclass
