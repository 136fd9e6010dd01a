// Shared types of the Culiacan-IFU fetch unit

// entry and row counts, made smaller by the formal proofs and the reduced build
`ifndef CU_FTQ_DEPTH
`define CU_FTQ_DEPTH 48
`endif
`ifndef CU_UOPQ_DEPTH
`define CU_UOPQ_DEPTH 64
`endif
`ifndef CU_TAGE_ROWS
`define CU_TAGE_ROWS 1024
`endif
`ifndef CU_UBTB_ENTRIES
`define CU_UBTB_ENTRIES 32
`endif
`ifndef CU_BTB_ENTRIES
`define CU_BTB_ENTRIES 4096
`endif
`ifndef CU_ICACHE_SETS
`define CU_ICACHE_SETS 64
`endif
`ifndef CU_MSHRS
`define CU_MSHRS 16
`endif
`ifndef CU_ITLB_ENTRIES
`define CU_ITLB_ENTRIES 48
`endif
`ifndef CU_RAS_ENTRIES
`define CU_RAS_ENTRIES 32
`endif
`ifndef CU_RAS_SPEC_ENTRIES
`define CU_RAS_SPEC_ENTRIES 32
`endif
`ifndef CU_PF_QUEUE_DEPTH
`define CU_PF_QUEUE_DEPTH 16
`endif
`ifndef CU_PF_RECENT_LINES
`define CU_PF_RECENT_LINES 8
`endif

package cu_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned Xlen = 64;
  localparam int unsigned VaddrWidth = 48;
  localparam int unsigned PaddrWidth = 48;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned VpnWidth = VaddrWidth - PageOffsetWidth;
  localparam int unsigned PpnWidth = PaddrWidth - PageOffsetWidth;
  localparam int unsigned VpnLevelWidth = 9;
  localparam int unsigned AsidWidth = 16;

  localparam int unsigned ParcelBytes = 2;
  localparam int unsigned BlockBytes = 32;
  localparam int unsigned BlockParcels = BlockBytes / ParcelBytes;
  localparam int unsigned BlockOffsetWidth = $clog2(BlockParcels);
  // lengths run from 0 to BlockParcels, so one bit wider than an offset
  localparam int unsigned BlockLenWidth = BlockOffsetWidth + 1;
  localparam int unsigned WindowBytes = 32;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned HalfLineBytes = 32;
  localparam int unsigned LineOffsetWidth = $clog2(LineBytes);
  localparam int unsigned HalfLineBits = HalfLineBytes * 8;
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned LineAddrWidth = PaddrWidth - LineOffsetWidth;
  localparam int unsigned NumSlots = 2;

  // fetch target queue
  localparam int unsigned FtqDepth = `CU_FTQ_DEPTH;
  localparam int unsigned FtqIdxWidth = $clog2(FtqDepth);

  // micro-op queue and delivery
  localparam int unsigned UopqDepth = `CU_UOPQ_DEPTH;
  localparam int unsigned UopqIdxWidth = $clog2(UopqDepth);
  localparam int unsigned DeliverWidth = 8;
  localparam int unsigned DecodeWidth = 6;
  localparam int unsigned DecodeWriteWidth = 8;
  // 15 compressed instructions plus an AMO whose first parcel is the last one
  localparam int unsigned MaxBlockUops = 17;
  localparam int unsigned MaxBlockInsns = BlockParcels;
  localparam int unsigned BlockUopCntWidth = $clog2(MaxBlockUops + 1);

  // direction predictor and history
  localparam int unsigned TageTables = 6;
  localparam int unsigned TageTableEntries = `CU_TAGE_ROWS;
  localparam int unsigned TageIdxWidth = $clog2(TageTableEntries);
  localparam int unsigned TageTagWidth = 11;
  // second tag fold, narrower than the index fold of the full tables
  localparam int unsigned TageTag1Width = TageTagWidth - 2;
  localparam int unsigned TageCtrWidth = 3;
  localparam int unsigned TageUsefulWidth = 2;
  // provider and alternate numbers: 0 is the bimodal base, t + 1 is tagged table t
  localparam int unsigned TageProviderWidth = $clog2(TageTables + 1);
  // a history update adds at most two bits
  localparam int unsigned HistUpdBits = 2;
  localparam int unsigned GhistBufLen = 512;
  localparam int unsigned GhistPtrWidth = $clog2(GhistBufLen);
  localparam int unsigned GhistRecentWidth = 16;
  localparam int unsigned PathHistWidth = 16;
  localparam int unsigned BimEntries = 2048;
  localparam int unsigned BimIdxWidth = $clog2(BimEntries);
  localparam int unsigned CtrWidth = 2;

  // next-fetch predictor
  localparam int unsigned UbtbEntries = `CU_UBTB_ENTRIES;
  localparam int unsigned BtbEntries = `CU_BTB_ENTRIES;
  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbSets = BtbEntries / BtbWays;
  localparam int unsigned BtbWayWidth = $clog2(BtbWays);
  localparam int unsigned BtbTargetLowWidth = 20;
  localparam int unsigned BtbCarryWidth = 2;

  // indirect target table
  localparam int unsigned IndEntries = 512;
  localparam int unsigned IndWays = 4;
  localparam int unsigned IndSets = IndEntries / IndWays;
  localparam int unsigned IndWayWidth = $clog2(IndWays);
  localparam int unsigned IndTagWidth = 10;

  // return stack
  localparam int unsigned RasEntries = `CU_RAS_ENTRIES;
  localparam int unsigned RasSpecEntries = `CU_RAS_SPEC_ENTRIES;
  // speculative store index plus epoch bits that tell a freed entry from a live one
  localparam int unsigned RasPtrWidth = 8;
  localparam int unsigned RasDepthWidth = $clog2(RasEntries + 1);

  // instruction cache
  localparam int unsigned IcacheWays = 8;
  localparam int unsigned IcacheSets = `CU_ICACHE_SETS;
  localparam int unsigned IcacheSetWidth = $clog2(IcacheSets);
  localparam int unsigned IcacheWayWidth = $clog2(IcacheWays);
  localparam int unsigned IcacheTagWidth = LineAddrWidth - IcacheSetWidth;
  localparam int unsigned NumMshrs = `CU_MSHRS;
  localparam int unsigned MshrIdxWidth = $clog2(NumMshrs);

  // prefetcher
  localparam int unsigned PfQueueDepth = `CU_PF_QUEUE_DEPTH;
  localparam int unsigned PfRecentLines = `CU_PF_RECENT_LINES;

  // ITLB
  localparam int unsigned ItlbEntries = `CU_ITLB_ENTRIES;

  // AXI4 read master
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiAddrWidth = PaddrWidth;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiBeatsPerLine = LineBits / AxiDataWidth;

  // register unit
  localparam int unsigned CsrAddrWidth = 12;
  localparam int unsigned NumEvents = 16;
  localparam int unsigned CounterWidth = 64;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PrivU = 2'd0,
    PrivS = 2'd1,
    PrivM = 2'd3
  } priv_e;

  typedef enum logic [3:0] {
    SatpBare = 4'd0,
    SatpSv39 = 4'd8,
    SatpSv48 = 4'd9
  } satp_mode_e;

  // control-transfer type of a branch slot or of a resolved instruction
  typedef enum logic [2:0] {
    BrNone    = 3'd0,
    BrCond    = 3'd1,
    BrJump    = 3'd2,
    BrCall    = 3'd3,
    BrRet     = 3'd4,
    BrInd     = 3'd5,
    BrIndCall = 3'd6
  } br_type_e;

  typedef enum logic [1:0] {
    FaultNone   = 2'd0,
    FaultPage   = 2'd1,
    FaultAccess = 2'd2
  } fault_e;

  typedef enum logic [2:0] {
    CauseMispredict = 3'd0,
    CauseException  = 3'd1,
    CauseTrapReturn = 3'd2,
    CauseFenceI     = 3'd3,
    CauseSfenceVma  = 3'd4,
    CauseCsrWrite   = 3'd5
  } redirect_cause_e;

  typedef enum logic [1:0] {
    RasNop  = 2'd0,
    RasPush = 2'd1,
    RasPop  = 2'd2
  } ras_op_e;

  // micro-op classes
  typedef enum logic [4:0] {
    UcAlu     = 5'd0,
    UcBranch  = 5'd1,
    UcJal     = 5'd2,
    UcJalr    = 5'd3,
    UcLoad    = 5'd4,
    UcStore   = 5'd5,
    UcAmo     = 5'd6,
    UcMul     = 5'd7,
    UcDiv     = 5'd8,
    UcFpu     = 5'd9,
    UcFload   = 5'd10,
    UcFstore  = 5'd11,
    UcCsr     = 5'd12,
    UcFence   = 5'd13,
    UcFenceI  = 5'd14,
    UcSystem  = 5'd15,
    UcIllegal = 5'd16,
    UcFault   = 5'd17
  } uop_class_e;

  // operation within a class; the encoding per class is listed in the interface specification
  typedef enum logic [5:0] {
    // integer ALU
    FnAdd    = 6'd0,
    FnSub    = 6'd1,
    FnSll    = 6'd2,
    FnSlt    = 6'd3,
    FnSltu   = 6'd4,
    FnXor    = 6'd5,
    FnSrl    = 6'd6,
    FnSra    = 6'd7,
    FnOr     = 6'd8,
    FnAnd    = 6'd9,
    FnLui    = 6'd10,
    FnAuipc  = 6'd11,
    // conditional branches
    FnBeq    = 6'd16,
    FnBne    = 6'd17,
    FnBlt    = 6'd18,
    FnBge    = 6'd19,
    FnBltu   = 6'd20,
    FnBgeu   = 6'd21,
    // system
    FnEcall  = 6'd24,
    FnEbreak = 6'd25,
    FnMret   = 6'd26,
    FnSret   = 6'd27,
    FnWfi    = 6'd28,
    FnSfence = 6'd29
  } uop_fn_e;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   wrap;
    logic [FtqIdxWidth-1:0] idx;
  } ftq_ptr_t;

  typedef struct packed {
    logic                    wrap;
    logic [UopqIdxWidth-1:0] idx;
  } uopq_ptr_t;

  // true when a is younger than b; both must lie within one queue's span
  function automatic logic ftq_younger(ftq_ptr_t a, ftq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx > b.idx) : (a.idx < b.idx);
  endfunction

  function automatic ftq_ptr_t ftq_inc(ftq_ptr_t p);
    ftq_ptr_t r;
    if (p.idx == FtqIdxWidth'(FtqDepth - 1)) begin
      r.idx  = '0;
      r.wrap = ~p.wrap;
    end else begin
      r.idx  = p.idx + 1'b1;
      r.wrap = p.wrap;
    end
    return r;
  endfunction

  function automatic ftq_ptr_t ftq_dec(ftq_ptr_t p);
    ftq_ptr_t r;
    if (p.idx == '0) begin
      r.idx  = FtqIdxWidth'(FtqDepth - 1);
      r.wrap = ~p.wrap;
    end else begin
      r.idx  = p.idx - 1'b1;
      r.wrap = p.wrap;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Prediction records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                        valid;
    logic [BlockOffsetWidth-1:0] offset;
    br_type_e                    br_type;
    logic                        rvc;
  } br_slot_t;

  typedef struct packed {
    logic [TageIdxWidth-1:0]  idx;
    logic [TageTagWidth-1:0]  tag0;
    logic [TageTag1Width-1:0] tag1;
  } tage_fold_t;

  // history state before a block
  typedef struct packed {
    logic [GhistPtrWidth-1:0]    ptr;
    logic [GhistRecentWidth-1:0] recent;
    logic [PathHistWidth-1:0]    path;
    tage_fold_t [TageTables-1:0] folds;
    // per table, the bits at ptr - L and ptr + 1 - L, which leave the fold next
    logic [TageTables-1:0][HistUpdBits-1:0] leaving;
  } hist_ckpt_t;

  // return-stack state before a block
  typedef struct packed {
    logic [RasPtrWidth-1:0]   top_ptr;
    logic [RasDepthWidth-1:0] depth;
    logic [VaddrWidth-1:0]    top_addr;
  } ras_ckpt_t;

  // TAGE state read at prediction time
  typedef struct packed {
    logic [TageProviderWidth-1:0]          provider;
    logic [NumSlots-1:0][TageCtrWidth-1:0] provider_ctr;
    logic [TageUsefulWidth-1:0]            provider_useful;
    logic [NumSlots-1:0]                   alt_taken;
    // tables whose indexed entry was free to allocate (invalid or useful 0)
    logic [TageTables-1:0]                 free;
  } tage_meta_t;

  // indirect table hit that supplied the target of an indirect slot
  typedef struct packed {
    logic                   hit;
    logic [IndWayWidth-1:0] way;
  } ind_meta_t;

  // metadata read at prediction time and used for training at commit
  typedef struct packed {
    logic                              ubtb_hit;
    logic                              btb_hit;
    logic [BtbWayWidth-1:0]            btb_way;
    logic [NumSlots-1:0][CtrWidth-1:0] bim_ctr;
    logic [NumSlots-1:0]               cond_pred;
    tage_meta_t                        tage;
    ind_meta_t                         ind;
  } pred_meta_t;

  // translation of a block: page 0 holds the start, page 1 the following page
  typedef struct packed {
    logic [PpnWidth-1:0] ppn0;
    fault_e              fault0;
    logic                crosses;
    logic [PpnWidth-1:0] ppn1;
    fault_e              fault1;
    // PMP denies the line holding the start, and the line after it
    logic                pmp_deny0;
    logic                pmp_deny1;
  } trans_t;

  // block as the P2 stage enqueues it, with the micro-BTB's guess of its range
  typedef struct packed {
    logic [VaddrWidth-1:0]    start;
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
    trans_t                   trans;
    hist_ckpt_t               hist;
  } ftq_enq_t;

  // final prediction of the block at P3, written for every block
  typedef struct packed {
    ftq_ptr_t                 ptr;
    logic                     override;
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
    pred_meta_t               meta;
    ras_ckpt_t                ras;
  } ftq_final_t;

  // outcome written into an entry by a redirect that names it
  typedef struct packed {
    logic                        valid;
    logic [BlockOffsetWidth-1:0] offset;
    br_type_e                    br_type;
    logic                        rvc;
    logic                        taken;
    logic [VaddrWidth-1:0]       target;
    // a predicted slot that predecode found to hold no branch
    logic [NumSlots-1:0]         false_slot;
  } resolve_t;

  typedef struct packed {
    logic [VaddrWidth-1:0]    start;
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
    trans_t                   trans;
    hist_ckpt_t               hist;
    pred_meta_t               meta;
    ras_ckpt_t                ras;
    resolve_t                 resolve;
  } ftq_entry_t;

  // block handed to a fetch path by the steer stage
  typedef struct packed {
    ftq_ptr_t                 ptr;
    logic                     provisional;
    // offered to both paths in its P2 cycle, before its own compare
    logic                     p2_offer;
    logic [VaddrWidth-1:0]    start;
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
    trans_t                   trans;
  } fetch_block_t;

  // A block with its final range, as the FTQ and the fast path apply a final
  // record. The record's pointer, override flag, metadata and return-stack
  // checkpoint only matter to the FTQ's entry, so they are left unread here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fetch_block_t block_final(fetch_block_t block, ftq_final_t fin);
    fetch_block_t result;
    result             = block;
    result.provisional = 1'b0;
    result.len         = fin.len;
    result.slots       = fin.slots;
    result.taken       = fin.taken;
    result.taken_slot  = fin.taken_slot;
    result.target      = fin.target;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare fields of the block the steer stage offers in the next cycle, which
  // the micro-op cache copies at the edge that loads the FTQ's steer head. With
  // queued low that block is the P2 enqueue, and the cache ignores the other
  // fields: it keeps its own copy of P2's start and takes the rest from P2.
  typedef struct packed {
    logic                       queued;
    logic [PageOffsetWidth-1:1] offset;
    logic [BlockLenWidth-1:0]   len;
    logic [PpnWidth-1:0]        ppn0;
    logic                       crosses;
    logic [PpnWidth-1:0]        ppn1;
    // any page fault or PMP deny
    logic                       fault;
  } steer_cmp_t;

  // A P2 offer that the FTQ did not keep (an override of the block ahead, a
  // redirect or restart, or no translation in that cycle). It is sent from a
  // register in the cycle after the offer, and every path drops the block.
  typedef struct packed {
    logic     valid;
    ftq_ptr_t ptr;
  } offer_cancel_t;

  // The block in P3 and its BTB entry, from P3's registers. Every end that
  // the final prediction can choose follows from it (after either slot, or
  // at the recorded fallthrough, which is start + 32 on a BTB miss).
  typedef struct packed {
    ftq_ptr_t                 ptr;
    br_slot_t [NumSlots-1:0]  slots;
    logic [BlockLenWidth-1:0] fall_len;
  } end_choice_t;

  // training record of one committed block
  typedef struct packed {
    ftq_ptr_t   ptr;
    ftq_entry_t entry;
  } train_t;

  // ---------------------------------------------------------------------------
  // Redirect, squash and commit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ftq_ptr_t                    ptr;
    logic [BlockOffsetWidth-1:0] offset;
    redirect_cause_e             cause;
    br_type_e                    br_type;
    logic                        rvc;
    logic                        taken;
    logic [Xlen-1:0]             target;
    logic                        priv_valid;
    priv_e                       priv;
    logic [VaddrWidth-1:0]       sfence_vaddr;
    logic                        sfence_vaddr_valid;
    logic [AsidWidth-1:0]        sfence_asid;
    logic                        sfence_asid_valid;
  } redirect_t;

  typedef struct packed {ftq_ptr_t ptr;} commit_t;

  // early redirect raised by predecode for the block it holds
  typedef struct packed {
    ftq_ptr_t                    ptr;
    logic [BlockOffsetWidth-1:0] offset;
    logic [BlockLenWidth-1:0]    len;
    br_type_e                    br_type;
    logic                        rvc;
    logic                        taken;
    logic [VaddrWidth-1:0]       target;
    logic [NumSlots-1:0]         false_slot;
  } early_redirect_t;

  // continuity failure found by the micro-op queue at allocation
  typedef struct packed {ftq_ptr_t ptr;} cont_redirect_t;

  // squash broadcast: entries younger than keep_ptr die; all also empties the delivery side
  typedef struct packed {
    logic     valid;
    logic     all;
    ftq_ptr_t keep_ptr;
  } squash_t;

  // history bits a block adds: count bits, bits[0] shifted in first, and its taken
  // control transfer for the path history
  typedef struct packed {
    logic [1:0]             count;
    logic [HistUpdBits-1:0] bits;
    logic                   path_valid;
    logic [VaddrWidth-1:0]  path_pc;
  } hist_upd_t;

  // predictor restart: the named block's checkpoints plus its resolved outcome
  typedef struct packed {
    logic [VaddrWidth-1:0] pc;
    // target bits 63:47 were not all equal
    logic                  noncanonical;
    hist_ckpt_t            hist;
    hist_upd_t             hist_upd;
    ras_ckpt_t             ras;
    ras_op_e               ras_op;
    logic [VaddrWidth-1:0] ras_push_addr;
  } restart_t;

  // ---------------------------------------------------------------------------
  // Micro-op format
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0] idx;
    logic       valid;
    logic       fp;
  } reg_ref_t;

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
    logic                        pred_taken;
    logic                        block_end;
    fault_e                      fault;
    logic                        fault_second;
    // written by the micro-op cache rather than the decoders
    logic                        from_uc;
  } uop_t;

  // instruction handed from predecode to the decoders
  typedef struct packed {
    logic [VaddrWidth-1:0]       pc;
    ftq_ptr_t                    ftq;
    logic [BlockOffsetWidth-1:0] offset;
    logic [31:0]                 bits;
    logic                        rvc;
    fault_e                      fault;
    logic                        fault_second;
    logic                        pred_taken;
    logic                        block_end;
    uopq_ptr_t                   slot;
  } pd_insn_t;

  // prediction check of a block for one entry parcel, lanes in instruction order
  typedef struct packed {
    logic [BlockUopCntWidth-1:0]                    count;
    logic [BlockLenWidth-1:0]                       exit_len;
    logic [BlockLenWidth-1:0]                       end_len;
    logic                                           fell_through;
    logic                                           straddle;
    logic                                           early;
    logic [BlockOffsetWidth-1:0]                    point_offset;
    br_type_e                                       point_type;
    logic                                           point_rvc;
    logic                                           point_taken;
    logic [VaddrWidth-1:0]                          point_target;
    logic [NumSlots-1:0]                            false_slot;
    logic [MaxBlockInsns-1:0]                       lane_valid;
    logic [MaxBlockInsns-1:0]                       lane_taken;
    logic [MaxBlockInsns-1:0]                       lane_end;
    logic [MaxBlockInsns-1:0][BlockOffsetWidth-1:0] lane_offset;
    logic [MaxBlockInsns-1:0][BlockUopCntWidth-1:0] lane_uops;
  } pd_outcome_t;

  // check results that predecode carries from S1 into S2, for entry parcel 0
  // and 1, and the fault of an instruction starting at each parcel
  typedef struct packed {
    pd_outcome_t [1:0]         outcome;
    fault_e [BlockParcels-1:0] fault;
    logic [BlockParcels-1:0]   fault_second;
  } pd_check_t;

  // placeholder allocation request of one block
  typedef struct packed {
    ftq_ptr_t                    ptr;
    logic [BlockUopCntWidth-1:0] count;
    logic [VaddrWidth-1:0]       first_pc;
    logic [VaddrWidth-1:0]       exit_pc;
    logic                        fell_through;
    logic                        from_fast;
  } uopq_alloc_t;

  typedef struct packed {
    uopq_ptr_t slot;
    uop_t      uop;
  } uopq_write_t;

  // slow-path block as predecode allocates it, for the micro-op cache's fill unit
  typedef struct packed {
    ftq_ptr_t                    ptr;
    logic [VaddrWidth-1:0]       start;
    // physical address of the block start, and page of the line after it
    logic [PaddrWidth-1:0]       paddr;
    logic [PpnWidth-1:0]         ppn_next;
    // first instruction starts at parcel 1 (the previous block's straddle)
    logic                        entry_parcel;
    // parcels owned up to the exit, counted from the block start
    logic [BlockLenWidth:0]      exit_parcels;
    logic [BlockUopCntWidth-1:0] count;
    // I-cache ways of the half-lines read; hi is valid only when hi_used
    logic [IcacheWayWidth-1:0]   way_lo;
    logic [IcacheWayWidth-1:0]   way_hi;
    logic                        hi_used;
    // any fault, or an instruction that crosses a page, keeps the block out
    logic                        cacheable;
  } pd_fill_t;

  // ---------------------------------------------------------------------------
  // Translation and protection
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [VpnWidth-1:0]  vpn;
    satp_mode_e           mode;
    logic [AsidWidth-1:0] asid;
  } ptw_req_t;

  typedef struct packed {
    logic [PpnWidth-1:0] ppn;
    // 0: 4 KiB, 1: 2 MiB, 2: 1 GiB, 3: 512 GiB
    logic [1:0]          level;
    logic                r;
    logic                w;
    logic                x;
    logic                u;
    logic                g;
    logic                a;
    logic                d;
    fault_e              fault;
  } ptw_resp_t;

  typedef struct packed {
    logic [VaddrWidth-1:0] start;
    logic                  crosses;
    logic                  noncanonical;
  } itlb_req_t;

  typedef struct packed {
    logic [VaddrWidth-1:0] vaddr;
    logic                  vaddr_valid;
    logic [AsidWidth-1:0]  asid;
    logic                  asid_valid;
  } sfence_t;

  // physical memory protection: pmpaddr holds physical address bits 55:2
  localparam int unsigned PmpEntries = 16;
  localparam int unsigned PmpAddrWidth = 54;
  localparam int unsigned PmpCfgPerReg = 8;

  typedef enum logic [1:0] {
    PmpOff   = 2'd0,
    PmpTor   = 2'd1,
    PmpNa4   = 2'd2,
    PmpNapot = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    pmp_mode_e  mode;
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  // ---------------------------------------------------------------------------
  // Register unit
  // ---------------------------------------------------------------------------
  localparam logic [CsrAddrWidth-1:0] CsrSatp = 12'h180;
  localparam logic [CsrAddrWidth-1:0] CsrCtrl = 12'h7C0;
  localparam logic [CsrAddrWidth-1:0] CsrEventBase = 12'hFC0;
  localparam logic [CsrAddrWidth-1:0] CsrPmpcfg0 = 12'h3A0;
  localparam logic [CsrAddrWidth-1:0] CsrPmpcfg2 = 12'h3A2;
  localparam logic [CsrAddrWidth-1:0] CsrPmpaddrBase = 12'h3B0;

  typedef struct packed {
    logic [CsrAddrWidth-1:0] addr;
    logic                    write;
    logic [Xlen-1:0]         wdata;
  } csr_req_t;

  typedef struct packed {
    logic [Xlen-1:0] rdata;
    logic            error;
  } csr_resp_t;

  typedef struct packed {
    satp_mode_e           mode;
    logic [AsidWidth-1:0] asid;
    logic [43:0]          ppn;
  } satp_t;

  typedef struct packed {
    logic uop_cache_en;
    logic prefetch_en;
  } ctrl_t;

  typedef enum logic [3:0] {
    EvBlocks       = 4'd0,
    EvOverrides    = 4'd1,
    EvRedirects    = 4'd2,
    EvIcacheMiss   = 4'd3,
    EvUops         = 4'd4,
    EvItlbMiss     = 4'd5,
    EvEarlyRedir   = 4'd6,
    EvDeliverIdle  = 4'd7,
    // blocks steered to the micro-op cache and confirmed there
    EvUcBlocks     = 4'd8,
    // delivered micro-ops whose path differs from the micro-op delivered before
    EvPathSwitch   = 4'd9,
    // cycles the slow path waits on a demand miss
    EvIcacheStall  = 4'd10,
    EvPrefetchReq  = 4'd11,
    // prefetch candidates dropped by the probe, MSHR or queue filter
    EvPrefetchDrop = 4'd12,
    EvPmpDeny      = 4'd13,
    EvReserved14   = 4'd14,
    EvReserved15   = 4'd15
  } event_e;

  // ---------------------------------------------------------------------------
  // AXI4 read channels
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32B = 3'd5;
  localparam logic [2:0] AxiProtInsn = 3'b100;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [2:0]              prot;
  } axi_ar_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  // ---------------------------------------------------------------------------
  // Instruction cache fetch port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // physical address of the half-line holding the block start, and of the next half-line
    logic [PaddrWidth-1:0] paddr_lo;
    logic                  need_lo;
    logic [PaddrWidth-1:0] paddr_hi;
    logic                  need_hi;
  } ic_req_t;

  typedef struct packed {
    logic [HalfLineBits-1:0]   data_lo;
    logic [HalfLineBits-1:0]   data_hi;
    logic                      err_lo;
    logic                      err_hi;
    // way that held each half-line, for the micro-op cache's inclusion
    logic [IcacheWayWidth-1:0] way_lo;
    logic [IcacheWayWidth-1:0] way_hi;
  } ic_resp_t;

  // ---------------------------------------------------------------------------
  // Trace of the predictor state, for the testbench's history check
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ftq_ptr_t                    ptr;
    logic [VaddrWidth-1:0]       start;
    logic [BlockLenWidth-1:0]    len;
    br_slot_t [NumSlots-1:0]     slots;
    logic                        taken;
    logic                        taken_slot;
    logic [VaddrWidth-1:0]       target;
    logic [GhistPtrWidth-1:0]    ghist_ptr;
    logic [GhistRecentWidth-1:0] ghist_recent;
    logic [PathHistWidth-1:0]    path;
    logic [RasDepthWidth-1:0]    ras_depth;
    logic [VaddrWidth-1:0]       ras_top;
  } pred_trace_t;

endpackage
