// Types of the micro-op queue
package cu_uopq_pkg;

  import cu_pkg::*;

  // Entries are interleaved over as many banks as there are delivery lanes, so
  // the eight lanes from the head always fall in eight different banks.
  localparam int unsigned UopqBanks = DeliverWidth;
  localparam int unsigned UopqBankWidth = $clog2(UopqBanks);
  localparam int unsigned UopqBankRows = UopqDepth / UopqBanks;
  // groups of consecutive fast-path lanes, one lane of each group per bank
  localparam int unsigned UopqFastGroups = (MaxBlockUops + UopqBanks - 1) / UopqBanks;

  // a micro-op as the queue stores it, without the flags of the flag array
  typedef struct packed {
    logic [Xlen-1:0]             pc;
    ftq_ptr_t                    ftq;
    logic [BlockOffsetWidth-1:0] offset;
    logic                        rvc;
    logic [31:0]                 insn;
    uop_class_e                  uclass;
    uop_fn_e                     fn;
    logic [2:0]                  funct3;
    logic [6:0]                  funct7;
    logic                        word;
    reg_ref_t                    rd;
    reg_ref_t                    rs1;
    reg_ref_t                    rs2;
    reg_ref_t                    rs3;
    logic [31:0]                 imm;
    logic                        crack_idx;
    logic                        crack_last;
    fault_e                      fault;
    logic                        fault_second;
    logic                        from_uc;
  } uopq_entry_t;

  // the flags of the flag array
  typedef struct packed {
    logic pred_taken;
    logic block_end;
  } uopq_flags_t;

  // one entry as a bank reads it for delivery
  typedef struct packed {
    uopq_entry_t entry;
    uopq_flags_t flags;
    logic        filled;
  } uopq_read_t;

  function automatic uopq_entry_t uopq_entry(uop_t uop);
    uopq_entry_t entry;
    logic        unused_flags;
    unused_flags       = uop.pred_taken ^ uop.block_end;
    entry.pc           = uop.pc;
    entry.ftq          = uop.ftq;
    entry.offset       = uop.offset;
    entry.rvc          = uop.rvc;
    entry.insn         = uop.insn;
    entry.uclass       = uop.uclass;
    entry.fn           = uop.fn;
    entry.funct3       = uop.funct3;
    entry.funct7       = uop.funct7;
    entry.word         = uop.word;
    entry.rd           = uop.rd;
    entry.rs1          = uop.rs1;
    entry.rs2          = uop.rs2;
    entry.rs3          = uop.rs3;
    entry.imm          = uop.imm;
    entry.crack_idx    = uop.crack_idx;
    entry.crack_last   = uop.crack_last;
    entry.fault        = uop.fault;
    entry.fault_second = uop.fault_second;
    entry.from_uc      = uop.from_uc;
    return entry;
  endfunction

  function automatic uop_t uopq_uop(uopq_entry_t entry, uopq_flags_t flags);
    uop_t uop;
    uop.pc           = entry.pc;
    uop.ftq          = entry.ftq;
    uop.offset       = entry.offset;
    uop.rvc          = entry.rvc;
    uop.insn         = entry.insn;
    uop.uclass       = entry.uclass;
    uop.fn           = entry.fn;
    uop.funct3       = entry.funct3;
    uop.funct7       = entry.funct7;
    uop.word         = entry.word;
    uop.rd           = entry.rd;
    uop.rs1          = entry.rs1;
    uop.rs2          = entry.rs2;
    uop.rs3          = entry.rs3;
    uop.imm          = entry.imm;
    uop.crack_idx    = entry.crack_idx;
    uop.crack_last   = entry.crack_last;
    uop.pred_taken   = flags.pred_taken;
    uop.block_end    = flags.block_end;
    uop.fault        = entry.fault;
    uop.fault_second = entry.fault_second;
    uop.from_uc      = entry.from_uc;
    return uop;
  endfunction

endpackage
