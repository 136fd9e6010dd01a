// One prepared instruction into one or two micro-ops with their queue entries.
// The instruction buffer has already expanded a compressed instruction and
// worked out whether it cracks, so every instruction takes the same 32-bit
// decode here. AMOs other than lr and sc come out as two micro-ops, wr_o[0]
// then wr_o[1] in the next queue entry.
`include "cu_assert.svh"

module cu_decoder
  import cu_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // bits hold the prepared instruction: the expansion of a legal compressed
    // one, the raw parcel of an illegal one, and a 32-bit one as fetched
    input  pd_insn_t          insn_i,
    input  logic              rvc_illegal_i,
    input  logic              crack_i,
    output uopq_write_t [1:0] wr_o
);

  // opcodes
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpMiscMem = 7'b0001111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpMadd = 7'b1000011;
  localparam logic [6:0] OpMsub = 7'b1000111;
  localparam logic [6:0] OpNmsub = 7'b1001011;
  localparam logic [6:0] OpNmadd = 7'b1001111;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  // funct7 of OP and OP-32
  localparam logic [6:0] F7Base = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [6:0] F7MulDiv = 7'b0000001;
  localparam logic [6:0] F7SfenceVma = 7'b0001001;
  localparam logic [5:0] F6Logical = 6'b000000;
  localparam logic [5:0] F6Arith = 6'b010000;

  // AMO operations
  localparam logic [4:0] AmoLr = 5'b00010;
  localparam logic [4:0] AmoSc = 5'b00011;
  localparam logic [4:0] AmoSwap = 5'b00001;
  localparam logic [4:0] AmoAdd = 5'b00000;
  localparam logic [4:0] AmoXor = 5'b00100;
  localparam logic [4:0] AmoAnd = 5'b01100;
  localparam logic [4:0] AmoOr = 5'b01000;
  localparam logic [4:0] AmoMin = 5'b10000;
  localparam logic [4:0] AmoMax = 5'b10100;
  localparam logic [4:0] AmoMinu = 5'b11000;
  localparam logic [4:0] AmoMaxu = 5'b11100;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Double = 3'b011;

  // floating-point operations (funct5)
  localparam logic [4:0] FpAdd = 5'b00000;
  localparam logic [4:0] FpSub = 5'b00001;
  localparam logic [4:0] FpMul = 5'b00010;
  localparam logic [4:0] FpDiv = 5'b00011;
  localparam logic [4:0] FpSgnj = 5'b00100;
  localparam logic [4:0] FpMinMax = 5'b00101;
  localparam logic [4:0] FpCvtFmt = 5'b01000;
  localparam logic [4:0] FpSqrt = 5'b01011;
  localparam logic [4:0] FpCompare = 5'b10100;
  localparam logic [4:0] FpCvtToInt = 5'b11000;
  localparam logic [4:0] FpCvtFromInt = 5'b11010;
  localparam logic [4:0] FpMvToInt = 5'b11100;
  localparam logic [4:0] FpMvFromInt = 5'b11110;
  localparam logic [1:0] FmtSingle = 2'b00;
  localparam logic [1:0] FmtDouble = 2'b01;
  localparam logic [2:0] RmReserved5 = 3'b101;
  localparam logic [2:0] RmReserved6 = 3'b110;

  // SYSTEM funct3 = 0 encodings
  localparam logic [31:0] InsnEcall = 32'h0000_0073;
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;
  localparam logic [31:0] InsnSret = 32'h1020_0073;
  localparam logic [31:0] InsnMret = 32'h3020_0073;
  localparam logic [31:0] InsnWfi = 32'h1050_0073;
  localparam logic [2:0] F3Priv = 3'b000;
  localparam logic [2:0] F3HyperLoad = 3'b100;

  localparam logic [4:0] RegZero = 5'd0;

  logic [31:0] insn;
  assign insn = insn_i.bits;

  // instruction fields
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [1:0] fmt;
  logic [4:0] rd_idx;
  logic [4:0] rs1_idx;
  logic [4:0] rs2_idx;
  logic [4:0] rs3_idx;

  assign opcode  = insn[6:0];
  assign funct3  = insn[14:12];
  assign funct7  = insn[31:25];
  assign funct5  = insn[31:27];
  assign fmt     = insn[26:25];
  assign rd_idx  = insn[11:7];
  assign rs1_idx = insn[19:15];
  assign rs2_idx = insn[24:20];
  assign rs3_idx = insn[31:27];

  // immediates
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic [31:0] imm_shamt;
  logic [31:0] imm_shamt_word;
  logic [31:0] imm_upper12;

  assign imm_i          = {{20{insn[31]}}, insn[31:20]};
  assign imm_s          = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  assign imm_b          = {{20{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
  assign imm_u          = {insn[31:12], 12'b0};
  assign imm_j          = {{12{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};
  assign imm_shamt      = {26'b0, insn[25:20]};
  assign imm_shamt_word = {27'b0, insn[24:20]};
  assign imm_upper12    = {20'b0, insn[31:20]};

  // FP qualifiers
  logic fmt_ok;
  logic rm_ok;

  assign fmt_ok = (fmt == FmtSingle) || (fmt == FmtDouble);
  assign rm_ok  = (funct3 != RmReserved5) && (funct3 != RmReserved6);

  // AMO operations that crack
  logic amo_rmw_op;
  logic amo_width_ok;

  always_comb begin
    unique case (funct5)
      AmoSwap, AmoAdd, AmoXor, AmoAnd, AmoOr, AmoMin, AmoMax, AmoMinu, AmoMaxu: amo_rmw_op = 1'b1;
      default: amo_rmw_op = 1'b0;
    endcase
  end

  assign amo_width_ok = (funct3 == F3Word) || (funct3 == F3Double);

  // main decode
  logic              legal;
  uop_class_e        uclass;
  uop_fn_e           fn;
  logic              word;
  logic              rd_valid;
  logic              rd_fp;
  logic              rs1_valid;
  logic              rs1_fp;
  logic              rs2_valid;
  logic              rs2_fp;
  logic              rs3_valid;
  logic       [31:0] imm;

  always_comb begin
    legal     = 1'b0;
    uclass    = UcAlu;
    fn        = FnAdd;
    word      = 1'b0;
    rd_valid  = 1'b0;
    rd_fp     = 1'b0;
    rs1_valid = 1'b0;
    rs1_fp    = 1'b0;
    rs2_valid = 1'b0;
    rs2_fp    = 1'b0;
    rs3_valid = 1'b0;
    imm       = '0;

    unique case (opcode)
      OpLui: begin
        legal    = 1'b1;
        fn       = FnLui;
        rd_valid = 1'b1;
        imm      = imm_u;
      end

      OpAuipc: begin
        legal    = 1'b1;
        fn       = FnAuipc;
        rd_valid = 1'b1;
        imm      = imm_u;
      end

      OpJal: begin
        legal    = 1'b1;
        uclass   = UcJal;
        rd_valid = 1'b1;
        imm      = imm_j;
      end

      OpJalr: begin
        legal     = (funct3 == 3'b000);
        uclass    = UcJalr;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        imm       = imm_i;
      end

      OpBranch: begin
        legal     = (funct3 != 3'b010) && (funct3 != 3'b011);
        uclass    = UcBranch;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        imm       = imm_b;
        unique case (funct3)
          3'b000:  fn = FnBeq;
          3'b001:  fn = FnBne;
          3'b100:  fn = FnBlt;
          3'b101:  fn = FnBge;
          3'b110:  fn = FnBltu;
          default: fn = FnBgeu;
        endcase
      end

      OpLoad: begin
        legal     = (funct3 != 3'b111);
        uclass    = UcLoad;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        imm       = imm_i;
      end

      OpStore: begin
        legal     = !funct3[2];
        uclass    = UcStore;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        imm       = imm_s;
      end

      OpImm: begin
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        imm       = imm_i;
        legal     = 1'b1;
        unique case (funct3)
          3'b000: fn = FnAdd;
          3'b010: fn = FnSlt;
          3'b011: fn = FnSltu;
          3'b100: fn = FnXor;
          3'b110: fn = FnOr;
          3'b111: fn = FnAnd;
          3'b001: begin
            fn    = FnSll;
            imm   = imm_shamt;
            legal = (insn[31:26] == F6Logical);
          end
          default: begin
            fn    = insn[30] ? FnSra : FnSrl;
            imm   = imm_shamt;
            legal = (insn[31:26] == F6Logical) || (insn[31:26] == F6Arith);
          end
        endcase
      end

      OpImm32: begin
        word      = 1'b1;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        imm       = imm_shamt_word;
        unique case (funct3)
          3'b000: begin
            fn    = FnAdd;
            imm   = imm_i;
            legal = 1'b1;
          end
          3'b001: begin
            fn    = FnSll;
            legal = (funct7 == F7Base);
          end
          3'b101: begin
            fn    = insn[30] ? FnSra : FnSrl;
            legal = (funct7 == F7Base) || (funct7 == F7Alt);
          end
          default: legal = 1'b0;
        endcase
      end

      OpReg: begin
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        unique case (funct7)
          F7Base: begin
            legal = 1'b1;
            unique case (funct3)
              3'b000:  fn = FnAdd;
              3'b001:  fn = FnSll;
              3'b010:  fn = FnSlt;
              3'b011:  fn = FnSltu;
              3'b100:  fn = FnXor;
              3'b101:  fn = FnSrl;
              3'b110:  fn = FnOr;
              default: fn = FnAnd;
            endcase
          end
          F7Alt: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            fn    = (funct3 == 3'b000) ? FnSub : FnSra;
          end
          F7MulDiv: begin
            legal  = 1'b1;
            uclass = funct3[2] ? UcDiv : UcMul;
          end
          default: legal = 1'b0;
        endcase
      end

      OpReg32: begin
        word      = 1'b1;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        unique case (funct7)
          F7Base: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
            unique case (funct3)
              3'b001:  fn = FnSll;
              3'b101:  fn = FnSrl;
              default: fn = FnAdd;
            endcase
          end
          F7Alt: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            fn    = (funct3 == 3'b000) ? FnSub : FnSra;
          end
          F7MulDiv: begin
            legal  = (funct3 == 3'b000) || funct3[2];
            uclass = funct3[2] ? UcDiv : UcMul;
          end
          default: legal = 1'b0;
        endcase
      end

      OpMiscMem: begin
        unique case (funct3)
          3'b000: begin
            legal  = 1'b1;
            uclass = UcFence;
            imm    = imm_upper12;
          end
          3'b001: begin
            legal  = 1'b1;
            uclass = UcFenceI;
          end
          default: legal = 1'b0;
        endcase
      end

      OpAmo: begin
        uclass    = UcAmo;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        unique case (funct5)
          AmoLr: legal = amo_width_ok && (rs2_idx == RegZero);
          AmoSc: begin
            legal     = amo_width_ok;
            rs2_valid = 1'b1;
          end
          default: begin
            legal     = amo_width_ok && amo_rmw_op;
            rs2_valid = 1'b1;
          end
        endcase
      end

      OpLoadFp: begin
        legal     = amo_width_ok;
        uclass    = UcFload;
        rd_valid  = 1'b1;
        rd_fp     = 1'b1;
        rs1_valid = 1'b1;
        imm       = imm_i;
      end

      OpStoreFp: begin
        legal     = amo_width_ok;
        uclass    = UcFstore;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        rs2_fp    = 1'b1;
        imm       = imm_s;
      end

      OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        legal     = fmt_ok && rm_ok;
        uclass    = UcFpu;
        rd_valid  = 1'b1;
        rd_fp     = 1'b1;
        rs1_valid = 1'b1;
        rs1_fp    = 1'b1;
        rs2_valid = 1'b1;
        rs2_fp    = 1'b1;
        rs3_valid = 1'b1;
      end

      OpFp: begin
        uclass    = UcFpu;
        rd_valid  = 1'b1;
        rd_fp     = 1'b1;
        rs1_valid = 1'b1;
        rs1_fp    = 1'b1;
        unique case (funct5)
          FpAdd, FpSub, FpMul, FpDiv: begin
            legal     = fmt_ok && rm_ok;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          FpSgnj: begin
            legal     = fmt_ok && (funct3 <= 3'd2);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          FpMinMax: begin
            legal     = fmt_ok && (funct3 <= 3'd1);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          FpSqrt:  legal = fmt_ok && rm_ok && (rs2_idx == 5'd0);
          FpCvtFmt: begin
            legal = rm_ok &&
                ((fmt == FmtSingle && rs2_idx == 5'd1) || (fmt == FmtDouble && rs2_idx == 5'd0));
          end
          FpCompare: begin
            legal     = fmt_ok && (funct3 <= 3'd2);
            rd_fp     = 1'b0;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          FpCvtToInt: begin
            legal = fmt_ok && rm_ok && (rs2_idx[4:2] == 3'b000);
            rd_fp = 1'b0;
          end
          FpCvtFromInt: begin
            legal  = fmt_ok && rm_ok && (rs2_idx[4:2] == 3'b000);
            rs1_fp = 1'b0;
          end
          FpMvToInt: begin
            legal = fmt_ok && (rs2_idx == 5'd0) && (funct3 <= 3'd1);
            rd_fp = 1'b0;
          end
          FpMvFromInt: begin
            legal  = fmt_ok && (rs2_idx == 5'd0) && (funct3 == 3'd0);
            rs1_fp = 1'b0;
          end
          default: legal = 1'b0;
        endcase
      end

      OpSystem: begin
        unique case (funct3)
          F3Priv: begin
            uclass = UcSystem;
            legal  = 1'b1;
            unique case (insn)
              InsnEcall:  fn = FnEcall;
              InsnEbreak: fn = FnEbreak;
              InsnSret:   fn = FnSret;
              InsnMret:   fn = FnMret;
              InsnWfi:    fn = FnWfi;
              default: begin
                fn        = FnSfence;
                legal     = (funct7 == F7SfenceVma) && (rd_idx == RegZero);
                rs1_valid = 1'b1;
                rs2_valid = 1'b1;
              end
            endcase
          end
          F3HyperLoad: legal = 1'b0;
          default: begin
            legal     = 1'b1;
            uclass    = UcCsr;
            rd_valid  = 1'b1;
            rs1_valid = !funct3[2];
            imm       = imm_upper12;
          end
        endcase
      end

      default: legal = 1'b0;
    endcase
  end

  // micro-op assembly
  logic is_fault;
  logic is_illegal;
  logic rd_writes;

  assign is_fault   = (insn_i.fault != FaultNone);
  assign is_illegal = !legal || (insn_i.rvc && rvc_illegal_i);
  assign rd_writes  = rd_valid && (rd_fp || rd_idx != RegZero);

  uop_t base;

  always_comb begin
    base            = '0;
    base.pc         = {{(Xlen - VaddrWidth) {insn_i.pc[VaddrWidth-1]}}, insn_i.pc};
    base.ftq        = insn_i.ftq;
    base.offset     = insn_i.offset;
    base.rvc        = insn_i.rvc;
    base.fn         = FnAdd;
    base.crack_last = 1'b1;
    base.pred_taken = insn_i.pred_taken;
    base.block_end  = insn_i.block_end;
    base.fault      = FaultNone;

    if (is_fault) begin
      base.uclass       = UcFault;
      base.fault        = insn_i.fault;
      base.fault_second = insn_i.fault_second;
    end else if (is_illegal) begin
      base.uclass = UcIllegal;
      // an illegal compressed instruction was prepared as its raw parcel
      base.insn   = insn_i.rvc ? {16'b0, insn_i.bits[15:0]} : insn_i.bits;
      base.funct3 = base.insn[14:12];
      base.funct7 = base.insn[31:25];
    end else begin
      base.insn      = insn;
      base.uclass    = uclass;
      base.fn        = fn;
      base.funct3    = funct3;
      base.funct7    = funct7;
      base.word      = word;
      base.rd.idx    = rd_writes ? rd_idx : RegZero;
      base.rd.valid  = rd_writes;
      base.rd.fp     = rd_writes && rd_fp;
      base.rs1.idx   = rs1_valid ? rs1_idx : RegZero;
      base.rs1.valid = rs1_valid;
      base.rs1.fp    = rs1_valid && rs1_fp;
      base.rs2.idx   = rs2_valid ? rs2_idx : RegZero;
      base.rs2.valid = rs2_valid;
      base.rs2.fp    = rs2_valid && rs2_fp;
      base.rs3.idx   = rs3_valid ? rs3_idx : RegZero;
      base.rs3.valid = rs3_valid;
      base.rs3.fp    = rs3_valid;
      base.imm       = imm;
    end
  end

  // cracked halves
  always_comb begin
    wr_o[0].slot = insn_i.slot;
    wr_o[0].uop  = base;
    // the queue holds a power-of-two count of entries, so the wrap bit is the carry
    wr_o[1].slot = insn_i.slot + 1'b1;
    wr_o[1].uop  = base;

    if (crack_i) begin
      wr_o[0].uop.rs2        = '0;
      wr_o[0].uop.crack_last = 1'b0;
      wr_o[0].uop.pred_taken = 1'b0;
      wr_o[0].uop.block_end  = 1'b0;

      wr_o[1].uop.crack_idx  = 1'b1;
      wr_o[1].uop.rd         = '0;
      wr_o[1].uop.rs1        = '0;
    end
  end

  // The decoder has no state. The clock only samples the checks below, and the
  // checks that need the lane valid sit in cu_decode, because a lane past the
  // ring's count reads an entry that may never have been written.
  `CU_ASSERT(CompressedNeverCracks, crack_i |-> !insn_i.rvc)
  `CU_ASSERT(FaultNeverCracks, crack_i |-> !is_fault)

endmodule
