// Unit testbench of the slow-path predecode stages
module cu_tb_predecode;
  import cu_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StuckCycles = 300;
  localparam int unsigned RandomBlocks = 8000;
  localparam int unsigned PoolPages = 8;
  localparam logic [VpnWidth-1:0] PoolVpn = VpnWidth'('h40000);
  localparam logic [15:0] CNop = 16'h0001;

  typedef logic [VaddrWidth-1:0] addr_t;
  typedef logic [PaddrWidth-1:0] paddr_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic blk_valid_i;
  // also raised for blocks that the steer stage offers to the fast path alone
  logic blk_may_valid_i;
  logic blk_ready_o;
  fetch_block_t blk_i;
  logic final_valid_i;
  ftq_final_t final_i;
  squash_t squash_i;
  logic ic_req_valid_o;
  logic ic_req_may_valid_o;
  logic ic_req_ready_i;
  ic_req_t ic_req_o;
  logic ic_resp_valid_i;
  ic_resp_t ic_resp_i;
  logic ic_flush_o;
  logic alloc_valid_o;
  logic alloc_ready_i;
  uopq_alloc_t alloc_o;
  uopq_ptr_t alloc_slot_i;
  // next block the queue takes; an older fast-path block may still be ahead
  ftq_ptr_t alloc_next_ptr_i;
  logic [MaxBlockInsns-1:0] insn_valid_o;
  pd_insn_t [MaxBlockInsns-1:0] insn_o;
  logic insn_ready_i;
  logic early_valid_o;
  early_redirect_t early_o;
  // fill tap, unused here
  logic fill_valid_o;
  pd_fill_t fill_o;
  logic [1:0] kill_valid_i = '0;
  cu_uc_pkg::uc_kill_set_t kill_set_i = '0;
  cu_uc_pkg::uc_kill_way_t kill_way_i = '0;
  // the micro-op cache keeps a provisional block, and the FTQ cancels a P2 offer
  logic cancel_valid_i;
  ftq_ptr_t cancel_ptr_i;
  offer_cancel_t offer_cancel_i;
  // end of an older block allocated by the fast path
  logic fast_end_valid_i;
  logic [VaddrWidth-1:0] fast_end_pc_i;
  logic fast_end_straddle_i;

  cu_predecode dut (.*);

  // Expected result of one block in S2
  class cu_expect;
    int entry;
    int n;
    pd_insn_t insn[MaxBlockInsns];
    int uops_before[MaxBlockInsns];
    bit check_lo[MaxBlockInsns];
    bit check_hi[MaxBlockInsns];
    bit check_rvc[MaxBlockInsns];
    bit check_taken[MaxBlockInsns];
    int count;
    addr_t first_pc;
    addr_t exit_pc;
    bit check_exit;
    bit fell;
    bit redirect;
    bit check_early_rvc;
    early_redirect_t early;
    string kind;
    bit straddle;
    addr_t end_pc;
  endclass

  // One block of the steer stage, and its life in the slow path
  class cu_block;
    fetch_block_t blk;
    fetch_block_t fin;
    bit provisional;
    int final_delay;
    bit wait_drain;
    int disp_cycle;
    bit final_known;
    int final_cycle;
    bit req_hi[$];
    // taken while the cache port was busy, so the request waits in S1
    bit unsent;
    bit load_hi;
    int resp_cycle[$];
    bit resp_hi[$];
    bit in_s2;
    bit answered;
    int early_delay;
    // cycles in S2 behind an older block that has not allocated
    int wait_older;
    // that older block is a fast-path block straddling into this one
    bit fast_before;
    cu_expect exp;
  endclass

  typedef struct {
    int cycle;
    ftq_final_t rec;
  } final_event_t;

  // Memory image and translation
  logic [15:0] pmem[paddr_t];
  bit err_half[paddr_t];
  // physical lines that PMP denies
  bit deny_line[paddr_t];
  fault_e fault_map[logic [VpnWidth-1:0]];

  // Slow-path model
  cu_block flight[$];
  bit rec_straddle;
  addr_t rec_end;
  bit out_valid;
  cu_block out_blk;
  bit out_hi;
  int out_due;
  ic_req_t out_req;

  // Steer and recovery state
  cu_block plan[$];
  cu_block cur;
  bit cur_presented;
  bit cur_refused;
  ftq_ptr_t steer_ptr;
  addr_t steer_pc;
  bit random_steer;
  int hold_until;
  int next_present;
  final_event_t finals[$];
  // P2 offer taken in the last cycle that the FTQ cancels in this one
  cu_block offer_victim;
  // the next provisional block taken is cancelled too
  bit victim_next;
  // a block the micro-op cache keeps, cancelled in the cycle after its record
  bit uc_keep_due;
  ftq_ptr_t uc_keep_ptr;
  // a P2 offer in a squash cycle, which the squash drops on arrival
  bit squash_offer;

  // Knobs
  bit noise;
  bit squash_noise;
  int hit_pct;
  int unsigned seed;
  bit trace;

  // Cycle bookkeeping
  int now = 0;
  int last_fire = 0;
  int allocated = 0;
  bit squash_this;
  bit release_reset = 0;
  bit early_squash;
  bit back_squash;
  bit cont_squash;
  cu_block cont_block;

  // Coverage counts
  int seen_entry = 0;
  int seen_empty = 0;
  int seen_fault = 0;
  int seen_fault_second = 0;
  int seen_access = 0;
  int seen_missed = 0;
  int seen_target = 0;
  int seen_false = 0;
  int seen_rereq = 0;
  int seen_flush = 0;
  int seen_seventeen = 0;
  int seen_late_squash = 0;
  int seen_cont = 0;
  int seen_back = 0;
  int seen_refused_prov = 0;
  int seen_fast_offers = 0;
  int seen_offer_cancel = 0;
  int seen_offer_flush = 0;
  int seen_offer_reload = 0;
  int seen_uc_cancel = 0;
  int seen_both_cancels = 0;
  int seen_s2_cancel = 0;
  int seen_waits = 0;
  int seen_wait_cache = 0;
  int seen_wait_rereq = 0;
  int seen_wait_unsent = 0;
  int seen_unsent_sent = 0;
  int seen_unsent_rereq = 0;
  int seen_squash_offer = 0;
  int seen_early_wait = 0;
  int seen_fast_straddle = 0;

  function automatic void fail(string msg);
    $fatal(1, "cycle %0d: %s", now, msg);
  endfunction

  // Handshake rules
  InsnLanesFromZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((insn_valid_o + 1'b1) & insn_valid_o) == '0)
  else $fatal(1, "insn_valid lanes not packed from lane 0: %b", insn_valid_o);
  AllocGatedByDecoders :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |-> insn_ready_i)
  else $fatal(1, "alloc_valid while the decoders are not ready");
  InsnGatedByQueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |insn_valid_o |-> alloc_ready_i)
  else $fatal(1, "insn_valid while the queue is not ready");
  FlushOnlyOnSquash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_flush_o |-> squash_i.valid || cancel_valid_i || offer_cancel_i.valid)
  else $fatal(1, "ic_flush without a squash or cancel");
  EarlyHeldUntilSquash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (early_valid_o && !squash_i.valid) |=> (early_valid_o && $stable(
      early_o
  )))
  else $fatal(1, "early redirect withdrawn or changed before recovery took it");

  // ---------------------------------------------------------------------------
  // Encoders
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] enc_jal(int rd, int imm);
    logic [20:0] i;
    i = 21'(imm);
    return {i[20], i[10:1], i[11], i[19:12], 5'(rd), 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_branch(int f3, int rs1, int rs2, int imm);
    logic [12:0] i;
    i = 13'(imm);
    return {i[12], i[10:5], 5'(rs2), 5'(rs1), 3'(f3), i[4:1], i[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_jalr(int rd, int rs1);
    return {12'h0, 5'(rs1), 3'b000, 5'(rd), 7'b1100111};
  endfunction

  function automatic logic [31:0] enc_addi(int rd, int rs1, int imm);
    return {12'(imm), 5'(rs1), 3'b000, 5'(rd), 7'b0010011};
  endfunction

  function automatic logic [31:0] enc_amo(int f5, int f3, int rd, int rs1, int rs2);
    return {5'(f5), 2'b00, 5'(rs2), 5'(rs1), 3'(f3), 5'(rd), 7'b0101111};
  endfunction

  function automatic logic [15:0] enc_cj(int imm);
    logic [11:0] i;
    i = 12'(imm);
    return {3'b101, i[11], i[4], i[9:8], i[10], i[6], i[7], i[3:1], i[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cb(int f3, int rs1p, int imm);
    logic [8:0] i;
    i = 9'(imm);
    return {3'(f3), i[8], i[4:3], 3'(rs1p), i[7:6], i[2:1], i[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cjr(int rs1);
    return {4'b1000, 5'(rs1), 5'b0, 2'b10};
  endfunction

  function automatic logic [15:0] enc_cjalr(int rs1);
    return {4'b1001, 5'(rs1), 5'b0, 2'b10};
  endfunction

  function automatic logic [15:0] enc_caddiw(int rd, int imm);
    logic [5:0] i;
    i = 6'(imm);
    return {3'b001, i[5], 5'(rd), i[4:0], 2'b01};
  endfunction

  function automatic logic [15:0] enc_caddi(int rd, int imm);
    logic [5:0] i;
    i = 6'(imm);
    return {3'b000, i[5], 5'(rd), i[4:0], 2'b01};
  endfunction

  // ---------------------------------------------------------------------------
  // Predecode of one instruction
  // ---------------------------------------------------------------------------
  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic bit cracked(logic [31:0] bits);
    if (bits[1:0] != 2'b11 || bits[6:0] != 7'b0101111) return 0;
    if (bits[14:12] != 3'd2 && bits[14:12] != 3'd3) return 0;
    case (bits[31:27])
      5'b00000, 5'b00001, 5'b00100, 5'b01000, 5'b01100, 5'b10000, 5'b10100, 5'b11000, 5'b11100:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic void decode(input logic [31:0] bits, input addr_t pc, output int size,
                                 output br_type_e kind, output addr_t target);
    logic [20:0] j;
    logic [12:0] b;
    logic [11:0] cj;
    logic [ 8:0] cb;
    kind   = BrNone;
    target = '0;
    if (bits[1:0] == 2'b11) begin
      size = 2;
      case (bits[6:0])
        7'b1101111: begin
          j = {bits[31], bits[19:12], bits[20], bits[30:21], 1'b0};
          kind = is_link(bits[11:7]) ? BrCall : BrJump;
          target = pc + addr_t'(signed'(j));
        end
        // illegal funct3 values are not control transfers
        7'b1100111:
        if (bits[14:12] == 3'd0)
          kind = is_link(bits[11:7]) ? BrIndCall : (is_link(bits[19:15]) ? BrRet : BrInd);
        7'b1100011:
        if (bits[14:13] != 2'b01) begin
          b = {bits[31], bits[7], bits[30:25], bits[11:8], 1'b0};
          kind = BrCond;
          target = pc + addr_t'(signed'(b));
        end
        default: ;
      endcase
    end else begin
      size = 1;
      case ({
        bits[15:13], bits[1:0]
      })
        5'b101_01: begin
          cj = {
            bits[12], bits[8], bits[10:9], bits[6], bits[7], bits[2], bits[11], bits[5:3], 1'b0
          };
          kind = BrJump;
          target = pc + addr_t'(signed'(cj));
        end
        5'b110_01, 5'b111_01: begin
          cb = {bits[12], bits[6:5], bits[2], bits[11:10], bits[4:3], 1'b0};
          kind = BrCond;
          target = pc + addr_t'(signed'(cb));
        end
        5'b100_10:
        if (bits[6:2] == 5'd0 && bits[11:7] != 5'd0)
          kind = bits[12] ? BrIndCall : (is_link(bits[11:7]) ? BrRet : BrInd);
        default: ;
      endcase
    end
  endfunction

  function automatic bit is_direct(br_type_e kind);
    return kind == BrCond || kind == BrJump || kind == BrCall;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory image
  // ---------------------------------------------------------------------------
  function automatic logic [VpnWidth-1:0] ppn_of(logic [VpnWidth-1:0] vpn);
    logic [VpnWidth-1:0] h;
    h = vpn * VpnWidth'(40503);
    return h ^ VpnWidth'('h5_a5a5_a5a5);
  endfunction

  function automatic fault_e fault_of(logic [VpnWidth-1:0] vpn);
    return fault_map.exists(vpn) ? fault_map[vpn] : FaultNone;
  endfunction

  function automatic paddr_t phys(addr_t v);
    return {ppn_of(v[VaddrWidth-1:PageOffsetWidth]), v[PageOffsetWidth-1:0]};
  endfunction

  // Parcels never written read as a fixed hash of the address. Longer encodings are avoided.
  function automatic logic [15:0] pread(paddr_t a);
    logic [63:0] h;
    logic [15:0] r;
    if (pmem.exists(a >> 1)) return pmem[a>>1];
    h = 64'(a >> 1) * 64'h9e37_79b9_7f4a_7c15;
    r = h[47:32];
    if (r[4:0] == 5'b11111) r[2] = 1'b0;
    return r;
  endfunction

  function automatic logic [15:0] vread(addr_t v);
    return pread(phys(v));
  endfunction

  function automatic void vwrite(addr_t v, logic [15:0] parcel);
    pmem[phys(v)>>1] = parcel;
  endfunction

  function automatic bit vwritten(addr_t v);
    return pmem.exists(phys(v) >> 1);
  endfunction

  function automatic void put32(addr_t v, logic [31:0] bits);
    vwrite(v, bits[15:0]);
    vwrite(v + 2, bits[31:16]);
  endfunction

  function automatic void fill_nops(addr_t v, int parcels);
    for (int i = 0; i < parcels; i++) vwrite(v + addr_t'(2 * i), CNop);
  endfunction

  function automatic void set_err(addr_t v, bit on);
    if (on) err_half[phys(v)>>5] = 1;
    else err_half.delete(phys(v) >> 5);
  endfunction

  function automatic bit half_err(paddr_t a);
    return err_half.exists(a >> 5);
  endfunction

  function automatic void set_deny(addr_t v, bit on);
    if (on) deny_line[phys(v)>>6] = 1;
    else deny_line.delete(phys(v) >> 6);
  endfunction

  function automatic bit line_denied(addr_t v);
    return deny_line.exists(phys(v) >> 6);
  endfunction

  // Random code of the pool pages
  function automatic int pick_reg();
    return 1 + $urandom() % 31;
  endfunction

  function automatic void emit(addr_t a);
    int r;
    int f5;
    logic [31:0] w;
    logic [15:0] c;
    bit wide;
    int amo_f5[13];
    int branch_f3[6];
    int amo_f3[6];
    int links[5];
    int sources[4];
    amo_f5 = '{0, 1, 4, 8, 12, 16, 20, 24, 28, 2, 3, 5, 31};
    branch_f3 = '{0, 1, 4, 5, 6, 7};
    amo_f3 = '{2, 3, 2, 3, 0, 6};
    links = '{0, 0, 1, 5, 7};
    sources = '{1, 5, 6, 12};
    r = $urandom() % 100;
    wide = 0;
    c = CNop;
    w = '0;
    if (r < 30) begin
      case ($urandom() % 4)
        0: c = enc_caddi(pick_reg(), $urandom());
        1: c = enc_caddiw(pick_reg(), $urandom());
        2: c = {4'b1000, 5'(pick_reg()), 5'(pick_reg()), 2'b10};
        default: c = CNop;
      endcase
    end else if (r < 55) begin
      wide = 1;
      w = enc_addi(pick_reg(), pick_reg(), $urandom());
    end else if (r < 62) begin
      wide = 1;
      w = enc_branch(branch_f3[$urandom()%6], pick_reg(), pick_reg(),
                     2 * (int'($urandom() % 128) - 64));
    end else if (r < 67) begin
      c = enc_cb(6 + $urandom() % 2, $urandom() % 8, 2 * (int'($urandom() % 128) - 64));
    end else if (r < 72) begin
      wide = 1;
      w = enc_jal(links[$urandom()%5], 2 * (int'($urandom() % 256) - 128));
    end else if (r < 77) begin
      c = enc_cj(2 * (int'($urandom() % 256) - 128));
    end else if (r < 81) begin
      wide = 1;
      w = enc_jalr(links[$urandom()%5], sources[$urandom()%4]);
    end else if (r < 85) begin
      c = ($urandom() % 2) ? enc_cjr(sources[$urandom()%4]) : enc_cjalr(sources[$urandom()%4]);
    end else if (r < 95) begin
      wide = 1;
      f5 = amo_f5[$urandom()%13];
      w = enc_amo(f5, amo_f3[$urandom()%6], pick_reg(), pick_reg(), f5 == 2 ? 0 : pick_reg());
    end else begin
      wide = 1;
      w = {20'($urandom()), 5'(pick_reg()), 7'b0110111};
    end
    if (wide && vwritten(a + 2)) begin
      wide = 0;
      c = CNop;
    end
    if (wide) put32(a, w);
    else vwrite(a, c);
  endfunction

  function automatic void fill_pool();
    addr_t a;
    for (int p = 0; p < PoolPages; p++) begin
      a = {PoolVpn + VpnWidth'(p), 12'h000};
      for (int i = 0; i < 2048; i++) begin
        if (!vwritten(a)) emit(a);
        a += 2;
      end
    end
    // a few access errors on pool half-lines
    for (int i = 0; i < 12; i++)
    set_err({PoolVpn + VpnWidth'($urandom() % PoolPages), 7'($urandom()), 5'b0}, 1);
  endfunction

  function automatic addr_t pool_pc();
    logic [11:0] off;
    case ($urandom() % 10)
      0, 1, 2, 3: off = 12'hfc0 + 12'(2 * ($urandom() % 32));
      4, 5, 6: off = {7'($urandom()), 5'(2 * (8 + $urandom() % 8))};
      default: off = 12'(2 * $urandom());
    endcase
    return {PoolVpn + VpnWidth'($urandom() % PoolPages), off};
  endfunction

  // ---------------------------------------------------------------------------
  // Block construction
  // ---------------------------------------------------------------------------
  function automatic trans_t make_trans(addr_t start, int len);
    trans_t t;
    logic [VpnWidth-1:0] vpn;
    vpn = start[VaddrWidth-1:PageOffsetWidth];
    t.ppn0 = ppn_of(vpn);
    t.fault0 = fault_of(vpn);
    t.ppn1 = ppn_of(vpn + 1);
    t.fault1 = fault_of(vpn + 1);
    t.crosses = int'(start[11:1]) + len + 1 > 2048;
    t.pmp_deny0 = line_denied(start);
    t.pmp_deny1 = line_denied({start[VaddrWidth-1:6] + 1'b1, 6'b0});
    return t;
  endfunction

  function automatic cu_block make_block(addr_t start, int len);
    cu_block b;
    b = new;
    b.fin = '0;
    b.fin.start = start;
    b.fin.len = BlockLenWidth'(len);
    b.fin.trans = make_trans(start, len);
    b.blk = b.fin;
    b.provisional = 0;
    b.final_delay = 1;
    b.wait_drain = 0;
    return b;
  endfunction

  function automatic br_slot_t slot(int offset, br_type_e kind, bit rvc);
    br_slot_t s;
    s.valid = 1;
    s.offset = BlockOffsetWidth'(offset);
    s.br_type = kind;
    s.rvc = rvc;
    return s;
  endfunction

  function automatic cu_block copy_block(cu_block b);
    cu_block c;
    c = make_block(b.fin.start, b.fin.len);
    c.fin = b.fin;
    c.blk = b.fin;
    return c;
  endfunction

  // Put both slots in offset order and keep the block ending after its taken slot
  function automatic fetch_block_t tidy(fetch_block_t f);
    br_slot_t s;
    int end_parcel;
    for (int i = 0; i < NumSlots; i++)
    if (f.slots[i].valid && f.slots[i].offset >= f.len) begin
      f.slots[i].valid = 0;
      if (f.taken && f.taken_slot == 1'(i)) f.taken = 0;
    end
    if (f.slots[1].valid && (!f.slots[0].valid || f.slots[1].offset < f.slots[0].offset)) begin
      s = f.slots[0];
      f.slots[0] = f.slots[1];
      f.slots[1] = s;
      f.taken_slot = ~f.taken_slot;
    end
    if (f.slots[1].valid && f.slots[1].offset == f.slots[0].offset) begin
      f.slots[1].valid = 0;
      if (f.taken && f.taken_slot) f.taken = 0;
    end
    if (f.taken && !f.slots[f.taken_slot].valid) f.taken = 0;
    if (f.taken) begin
      if (f.slots[1].valid && !f.taken_slot) f.slots[1].valid = 0;
      end_parcel = int'(f.slots[f.taken_slot].offset) + (f.slots[f.taken_slot].rvc ? 1 : 2);
      f.len = BlockLenWidth'(end_parcel > BlockParcels ? BlockParcels : end_parcel);
    end
    if (!f.taken) begin
      f.taken_slot = 0;
      f.target = '0;
    end
    return f;
  endfunction

  // A prediction as the BTB would make it, with some of it wrong on purpose
  function automatic cu_block random_block(addr_t pc);
    cu_block b;
    fetch_block_t f;
    int k;
    int size;
    int used;
    int pick;
    br_type_e kind;
    addr_t target;
    f = '0;
    f.start = pc;
    f.len = BlockLenWidth'(BlockParcels);
    k = 0;
    used = 0;
    while (k < BlockParcels) begin
      decode({vread(pc + addr_t'(2 * k + 2)), vread(pc + addr_t'(2 * k))}, pc + addr_t'(2 * k),
             size, kind, target);
      if (kind != BrNone) begin
        f.slots[used] = slot(k, kind, size == 1);
        if (kind != BrCond || ($urandom() % 2)) begin
          f.taken = 1;
          f.taken_slot = 1'(used);
          f.target = is_direct(kind) ? target : pool_pc();
          break;
        end
        used++;
        if (used == NumSlots) begin
          f.len = BlockLenWidth'(k + size > BlockParcels ? BlockParcels : k + size);
          break;
        end
      end
      k += size;
    end

    if ($urandom() % 100 < 40) begin
      pick = $urandom() % NumSlots;
      case ($urandom() % 6)
        0: f.slots[pick].valid = 0;
        1: if (f.slots[pick].valid) f.slots[pick].offset = BlockOffsetWidth'($urandom() % f.len);
        2: f.slots[pick].br_type = br_type_e'(1 + $urandom() % 6);
        3: if (f.taken) f.target ^= addr_t'(2 * (1 + $urandom() % 64));
        4: f.len = BlockLenWidth'(1 + $urandom() % BlockParcels);
        default:
        if (!f.slots[pick].valid) begin
          f.slots[pick] = slot($urandom() % f.len, br_type_e'(1 + $urandom() % 6), $urandom());
          if (f.taken && f.taken_slot == 1'(pick)) f.taken = 0;
        end
      endcase
    end
    f = tidy(f);
    f.trans = make_trans(pc, f.len);

    b = make_block(pc, f.len);
    b.fin = f;
    b.blk = f;
    b.provisional = $urandom() % 2;
    b.final_delay = ($urandom() % 100 < 80) ? 1 : 2 + $urandom() % 3;
    case ($urandom() % 10)
      0, 1: begin
        b.blk.len = BlockLenWidth'(BlockParcels);
        b.blk.slots = '0;
        b.blk.taken = 0;
        b.blk.taken_slot = 0;
        b.blk.target = '0;
      end
      2, 3: begin
        b.blk.len = BlockLenWidth'(1 + $urandom() % BlockParcels);
        b.blk = tidy(b.blk);
      end
      default: ;
    endcase
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of S1 and S2
  // ---------------------------------------------------------------------------
  function automatic bit hi_crosses(addr_t start);
    return &start[11:5];
  endfunction

  function automatic paddr_t lo_addr(fetch_block_t f);
    return {f.trans.ppn0, f.start[11:5], 5'b0};
  endfunction

  function automatic paddr_t hi_addr(fetch_block_t f);
    if (hi_crosses(f.start)) return {f.trans.ppn1, 12'h000};
    return {f.trans.ppn0, f.start[11:5] + 7'd1, 5'b0};
  endfunction

  // no request at all: the start's page faults or PMP denies the start's line
  function automatic bit lo_blocked(trans_t t);
    return t.fault0 != FaultNone || t.pmp_deny0;
  endfunction

  function automatic bit needs_hi(fetch_block_t f, int len);
    if (lo_blocked(f.trans)) return 0;
    if (hi_crosses(f.start) && f.trans.fault1 != FaultNone) return 0;
    if (f.start[5] ? f.trans.pmp_deny1 : f.trans.pmp_deny0) return 0;
    return int'(f.start[4:1]) + len >= BlockParcels;
  endfunction

  function automatic cu_expect model_block(fetch_block_t f, ftq_ptr_t ptr, int entry);
    cu_expect e;
    int p;
    int k;
    int size;
    int uops;
    int len_cut;
    br_type_e kind;
    addr_t target;
    fault_e fault_lo, fault_hi, page_hi, first_fault;
    logic [15:0] parcel[BlockParcels+1];
    logic [31:0] bits;
    logic [NumSlots-1:0] false_slots;
    bit taken_match, missed, wrong, first_unknown;
    int i;

    e = new;
    p = int'(f.start[4:1]);
    for (int n = 0; n <= BlockParcels; n++)
    parcel[n] = (p + n < BlockParcels) ? pread(lo_addr(f) + paddr_t'(2 * (p + n))) :
        pread(hi_addr(f) + paddr_t'(2 * (p + n - BlockParcels)));
    // a page fault of a half wins, then a PMP denial of its line, then a cache error
    page_hi = hi_crosses(f.start) ? f.trans.fault1 : f.trans.fault0;
    fault_lo = f.trans.fault0 != FaultNone ?
        f.trans.fault0 : (f.trans.pmp_deny0 || half_err(lo_addr(f))) ? FaultAccess : FaultNone;
    fault_hi = page_hi != FaultNone ? page_hi :
        ((f.start[5] ? f.trans.pmp_deny1 : f.trans.pmp_deny0) || half_err(hi_addr(f))) ?
        FaultAccess : FaultNone;

    e.entry = entry;
    e.first_pc = f.start + addr_t'(2 * entry);
    e.n = 0;
    e.redirect = 0;
    e.early = '0;
    e.early.ptr = ptr;
    e.check_early_rvc = 1;
    e.kind = "none";
    e.check_exit = 1;
    uops = 0;
    k = entry;
    first_unknown = 0;
    len_cut = int'(f.len);

    // a slot on the parcel that the previous block's instruction covers
    if (entry == 1) begin
      for (int s = 0; s < NumSlots; s++)
      if (f.slots[s].valid && f.slots[s].offset == 0) e.early.false_slot[s] = 1;
      if (|e.early.false_slot) begin
        e.redirect = 1;
        e.kind = "false";
        e.early.offset = 0;
        e.early.len = 1;
        e.early.br_type = BrNone;
        e.early.rvc = 1;
        e.check_early_rvc = 0;
        e.early.taken = 0;
        e.early.target = f.start + 2;
        len_cut = 1;
        k = len_cut;
      end
    end

    while (e.kind == "none" && k < int'(f.len)) begin
      i = e.n;
      e.insn[i] = '0;
      e.insn[i].pc = f.start + addr_t'(2 * k);
      e.insn[i].ftq = ptr;
      e.insn[i].offset = BlockOffsetWidth'(k);
      e.uops_before[i] = uops;
      e.check_lo[i] = 1;
      e.check_hi[i] = 0;
      e.check_rvc[i] = 1;
      e.check_taken[i] = 1;
      e.n++;
      uops++;
      first_fault = (p + k < BlockParcels) ? fault_lo : fault_hi;
      bits = {parcel[k+1], parcel[k]};
      size = bits[1:0] == 2'b11 ? 2 : 1;

      // fault on the instruction's first or second parcel
      if (first_fault != FaultNone || (size == 2 && (p + k + 1 >= BlockParcels ? fault_hi : fault_lo)
                                        != FaultNone)) begin
        e.kind = "fault";
        e.insn[i].fault = first_fault != FaultNone ? first_fault : fault_hi;
        e.insn[i].fault_second = first_fault == FaultNone;
        e.check_lo[i] = e.insn[i].fault_second;
        e.check_rvc[i] = e.insn[i].fault_second;
        e.insn[i].bits = {16'h0, bits[15:0]};
        e.insn[i].rvc = 0;
        e.insn[i].pred_taken = f.taken && int'(f.slots[f.taken_slot].offset) == k;
        for (int s = 0; s < NumSlots; s++)
        if (f.slots[s].valid && (int'(f.slots[s].offset) == k || int'(f.slots[s].offset) == k + 1))
          e.check_taken[i] = 0;
        if (e.insn[i].fault_second) k += 2;
        else first_unknown = 1;
        break;
      end

      decode(bits, e.insn[i].pc, size, kind, target);
      e.insn[i].bits = size == 2 ? bits : {16'h0, bits[15:0]};
      e.check_hi[i]  = size == 2;
      e.insn[i].rvc  = size == 1;
      if (cracked(bits)) uops++;

      // prediction check, where a slot of the right type but the wrong size counts as false
      taken_match = f.taken && f.slots[f.taken_slot].valid &&
          int'(f.slots[f.taken_slot].offset) == k &&
          f.slots[f.taken_slot].br_type == kind && f.slots[f.taken_slot].rvc == (size == 1);
      false_slots = '0;
      for (int s = 0; s < NumSlots; s++)
      if (f.slots[s].valid && ((int'(f.slots[s].offset) == k &&
                                (f.slots[s].br_type != kind || f.slots[s].rvc != (size == 1))) ||
                               (size == 2 && int'(f.slots[s].offset) == k + 1)))
        false_slots[s] = 1;
      missed = (kind == BrJump || kind == BrCall) && !taken_match;
      wrong = taken_match && is_direct(kind) && target != f.target;
      e.insn[i].pred_taken = f.taken && int'(f.slots[f.taken_slot].offset) == k;

      if (missed || wrong || |false_slots) begin
        e.redirect = 1;
        e.early.offset = BlockOffsetWidth'(k);
        e.early.len = BlockLenWidth'(k + size > BlockParcels ? BlockParcels : k + size);
        e.early.rvc = size == 1;
        e.early.false_slot = false_slots;
        len_cut = int'(e.early.len);
        if (missed || wrong) begin
          e.kind = missed ? "missed" : "target";
          e.early.br_type = kind;
          e.early.taken = 1;
          e.early.target = target;
          e.insn[i].pred_taken = 1;
        end else begin
          e.kind = "false";
          e.early.br_type = BrNone;
          e.early.taken = 0;
          e.early.target = e.insn[i].pc + addr_t'(2 * size);
          e.insn[i].pred_taken = 0;
        end
      end
      k += size;
    end

    if (e.n > 0) e.insn[e.n-1].block_end = 1;
    e.count = uops;
    e.exit_pc = f.start + addr_t'(2 * k);
    e.check_exit = !first_unknown;
    e.fell = (e.kind == "none" && !f.taken) || e.kind == "false";
    e.straddle = e.fell && e.n > 0 && k > len_cut;
    e.end_pc = f.start + addr_t'(2 * len_cut);
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic bit chance(int pct);
    return noise && ($urandom() % 100 < pct);
  endfunction

  function automatic cu_block s2_block();
    if (flight.size() > 0 && flight[0].in_s2) return flight[0];
    return null;
  endfunction

  function automatic int s1_count();
    int n;
    n = 0;
    foreach (flight[i]) if (!flight[i].in_s2) n++;
    return n;
  endfunction

  function automatic cu_block next_block();
    cu_block b;
    if (random_steer) begin
      b = random_block(steer_pc);
      steer_pc = b.fin.taken ? b.fin.target : b.fin.start + addr_t'(2 * b.fin.len);
      return b;
    end
    if (plan.size() == 0) return null;
    if (plan[0].wait_drain && (flight.size() > 0 || out_valid)) return null;
    return plan.pop_front();
  endfunction

  function automatic void drive_idle();
    fast_end_valid_i = 0;
    fast_end_pc_i = '0;
    fast_end_straddle_i = 0;
    blk_valid_i = 0;
    blk_may_valid_i = 0;
    blk_i = '0;
    final_valid_i = 0;
    final_i = '0;
    squash_i = '0;
    ic_req_ready_i = 0;
    ic_resp_valid_i = 0;
    ic_resp_i = '0;
    alloc_ready_i = 0;
    alloc_slot_i = '0;
    insn_ready_i = 0;
    cancel_valid_i = 0;
    cancel_ptr_i = '0;
    offer_cancel_i = '0;
  endfunction

  function automatic cu_block s1_block(ftq_ptr_t ptr);
    foreach (flight[i]) if (!flight[i].in_s2 && flight[i].blk.ptr == ptr) return flight[i];
    return null;
  endfunction

  function automatic logic [HalfLineBits-1:0] half_data(paddr_t a);
    logic [HalfLineBits-1:0] d;
    for (int i = 0; i < BlockParcels; i++)
    d[16*i+:16] = pread({a[PaddrWidth-1:5], 5'b0} + paddr_t'(2 * i));
    return d;
  endfunction

  function automatic ftq_final_t final_of(cu_block b);
    ftq_final_t r;
    r = '0;
    r.ptr = b.blk.ptr;
    r.override = $urandom();
    r.len = b.fin.len;
    r.slots = b.fin.slots;
    r.taken = b.fin.taken;
    r.taken_slot = b.fin.taken_slot;
    r.target = b.fin.target;
    return r;
  endfunction

  function automatic void drive();
    cu_block s2;
    drive_idle();
    squash_this = 0;
    squash_offer = 0;
    early_squash = 0;
    back_squash = 0;
    cont_squash = 0;
    s2 = s2_block();

    // cache
    if (out_valid && out_due == now) begin
      ic_resp_valid_i = 1;
      if (out_req.need_lo) begin
        ic_resp_i.err_lo  = half_err(out_req.paddr_lo);
        ic_resp_i.data_lo = ic_resp_i.err_lo ? {8{$urandom()}} : half_data(out_req.paddr_lo);
      end
      if (out_req.need_hi) begin
        ic_resp_i.err_hi  = half_err(out_req.paddr_hi);
        ic_resp_i.data_hi = ic_resp_i.err_hi ? {8{$urandom()}} : half_data(out_req.paddr_hi);
      end
    end
    ic_req_ready_i = !(out_valid && out_due != now) && !chance(10);

    // queue and decoders
    alloc_ready_i  = !chance(25);
    insn_ready_i   = !chance(25);
    alloc_slot_i   = uopq_ptr_t'($urandom());
    if (s2 != null && s2.exp.redirect && !s2.answered && s2.early_delay > 0) alloc_ready_i = 0;
    alloc_next_ptr_i = (s2 != null) ? s2.blk.ptr : steer_ptr;
    if (s2 != null && s2.wait_older > 0) begin
      alloc_next_ptr_i = ftq_dec(s2.blk.ptr);
      alloc_ready_i = 0;
    end

    // the cancel of last cycle's P2 offer, which no squash holds back
    if (offer_victim != null) begin
      offer_cancel_i.valid = 1;
      offer_cancel_i.ptr   = offer_victim.blk.ptr;
    end

    // The micro-op cache keeps a block in the cycle after its final record, when
    // our copy is still in S1 or has just moved into S2. A squash of the record's
    // cycle that dropped the block leaves nothing to cancel.
    if (uc_keep_due) begin
      foreach (flight[i]) begin
        if (flight[i].blk.ptr == uc_keep_ptr) begin
          cancel_valid_i = 1;
          cancel_ptr_i   = uc_keep_ptr;
        end
      end
      uc_keep_due = 0;
    end

    // final records, on which the micro-op cache may keep the block
    if (finals.size() > 0 && finals[0].cycle == now) begin
      final_valid_i = 1;
      final_i = finals[0].rec;
      void'(finals.pop_front());
      if (random_steer && s1_block(final_i.ptr) != null && chance(10)) begin
        uc_keep_due = 1;
        uc_keep_ptr = final_i.ptr;
      end
    end

    // back-end and continuity squashes
    if (squash_noise && now >= hold_until && $urandom() % 1000 < 12) begin
      back_squash = 1;
      squash_i.valid = 1;
      squash_i.all = 1;
      squash_i.keep_ptr = ftq_dec(steer_ptr);
      for (int i = $urandom() % 3; i > 0; i--) squash_i.keep_ptr = ftq_dec(squash_i.keep_ptr);
    end else if (squash_noise && random_steer && s2 != null && $urandom() % 100 < 2) begin
      cont_squash = 1;
      cont_block = s2;
      squash_i.valid = 1;
      squash_i.all = 0;
      squash_i.keep_ptr = ftq_dec(s2.blk.ptr);
    end

    // the older block allocates from the fast path in the last cycle of the wait
    if (s2 != null && s2.fast_before && s2.wait_older == 1 && !squash_i.valid) begin
      fast_end_valid_i = 1;
      fast_end_pc_i = s2.fin.start;
      fast_end_straddle_i = 1;
      if (trace) $display("  fast end %h before S2 %h", fast_end_pc_i, s2.blk.ptr);
    end
    if (squash_i.valid) begin
      squash_this = 1;
      alloc_ready_i = 0;
      ic_req_ready_i = 0;
      // The FTQ offers no head now, but a P2 offer may still come, always younger
      // than the block the squash keeps.
      if (random_steer && s1_count() < 2 && chance(30)) begin
        squash_offer = 1;
        blk_valid_i = 1;
        blk_may_valid_i = 1;
        blk_i = random_block(pool_pc()).blk;
        blk_i.ptr = steer_ptr;
        blk_i.provisional = 1;
        blk_i.p2_offer = 1;
      end
      return;
    end

    // steer
    if (now < hold_until || now < next_present) return;
    if (cur == null) begin
      cur = next_block();
      cur_presented = 0;
      cur_refused = 0;
    end
    if (cur == null) return;
    if (chance(10)) begin
      // offered, but to the fast path alone
      blk_may_valid_i = 1;
      blk_i = cur.blk;
      blk_i.provisional = cur.provisional;
      seen_fast_offers++;
      return;
    end
    if (!cur_presented) begin
      cur.blk.ptr   = steer_ptr;
      cur.fin.ptr   = steer_ptr;
      cur_presented = 1;
    end
    if (cur_refused && cur.provisional) begin
      // the FTQ now dispatches it from the queue with the final record bypassed
      cur.provisional = 0;
      cur.blk = cur.fin;
      if (!final_valid_i) begin
        final_valid_i = 1;
        final_i = final_of(cur);
      end
      seen_refused_prov++;
    end else if (!cur.provisional) begin
      cur.blk = cur.fin;
      if (!final_valid_i && $urandom() % 4 == 0) begin
        final_valid_i = 1;
        final_i = final_of(cur);
      end
    end
    blk_valid_i = 1;
    blk_may_valid_i = 1;
    blk_i = cur.blk;
    blk_i.provisional = cur.provisional;
  endfunction

  // Recovery answers an early redirect once it sees it
  function automatic void answer_early();
    cu_block s2;
    s2 = s2_block();
    if (squash_this || s2 == null || !s2.exp.redirect || s2.answered || s2.early_delay > 0 ||
        s2.wait_older > 0)
      return;
    if (!early_valid_o) return;
    early_squash = 1;
    squash_this = 1;
    squash_i.valid = 1;
    squash_i.all = 0;
    squash_i.keep_ptr = s2.blk.ptr;
    blk_valid_i = 0;
    blk_may_valid_i = 0;
    squash_offer = 0;
    ic_req_ready_i = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  function automatic bit dropped_by(cu_block b, squash_t s);
    return s.valid && (s.all || ftq_younger(b.blk.ptr, s.keep_ptr));
  endfunction

  // an S1 copy that a squash or a cancel of this cycle removes
  function automatic bit s1_gone(cu_block b);
    return dropped_by(b, squash_i) || (offer_cancel_i.valid && b.blk.ptr == offer_cancel_i.ptr) ||
        (cancel_valid_i && b.blk.ptr == cancel_ptr_i);
  endfunction

  function automatic bit hi_asked(cu_block b);
    if (b.unsent) return b.load_hi;
    return b.req_hi.size() > 0 && b.req_hi[$];
  endfunction

  function automatic cu_block rereq_block();
    foreach (flight[i]) begin
      if (flight[i].in_s2 || s1_gone(flight[i])) continue;
      if (!(flight[i].final_known || (final_valid_i && flight[i].provisional &&
                                      final_i.ptr == flight[i].blk.ptr)))
        continue;
      if (!needs_hi(flight[i].fin, flight[i].fin.len)) continue;
      if (hi_asked(flight[i])) continue;
      return flight[i];
    end
    return null;
  endfunction

  // The oldest S1 block whose request still waits. With live set it is returned
  // only when no squash or cancel removes it in this cycle, and then S1 sends it.
  function automatic cu_block unsent_block(bit live);
    foreach (flight[i]) begin
      if (flight[i].in_s2 || !flight[i].unsent) continue;
      if (live && s1_gone(flight[i])) return null;
      return flight[i];
    end
    return null;
  endfunction

  function automatic void check_req(fetch_block_t f, int len, bit again, string what);
    if (!ic_req_o.need_lo) fail($sformatf("%s: need_lo low", what));
    if (ic_req_o.paddr_lo[PaddrWidth-1:5] != lo_addr(f) [PaddrWidth-1:5])
      fail($sformatf("%s: paddr_lo %h, expected %h", what, ic_req_o.paddr_lo, lo_addr(f)));
    if (ic_req_o.need_hi !== (again ? 1'b1 : needs_hi(f, len)))
      fail($sformatf("%s: need_hi %b for start %h len %0d", what, ic_req_o.need_hi, f.start, len));
    if (ic_req_o.need_hi && ic_req_o.paddr_hi[PaddrWidth-1:5] != hi_addr(f) [PaddrWidth-1:5])
      fail($sformatf("%s: paddr_hi %h, expected %h", what, ic_req_o.paddr_hi, hi_addr(f)));
  endfunction

  function automatic void check_insn(int lane, cu_expect e);
    pd_insn_t got, want;
    uopq_ptr_t slot_want;
    got = insn_o[lane];
    want = e.insn[lane];
    slot_want = alloc_slot_i + uopq_ptr_t'(e.uops_before[lane]);
    if (got.pc != want.pc || got.ftq != want.ftq || got.offset != want.offset ||
        got.fault != want.fault || got.fault_second != want.fault_second ||
        got.block_end != want.block_end || got.slot != slot_want ||
        (e.check_lo[lane] && got.bits[15:0] != want.bits[15:0]) ||
        (e.check_hi[lane] && got.bits[31:16] != want.bits[31:16]) ||
        (e.check_rvc[lane] && got.rvc != want.rvc) ||
        (e.check_taken[lane] && got.pred_taken != want.pred_taken))
      fail($sformatf(
           "lane %0d: pc %h ftq %h off %0d bits %h rvc %b fault %s second %b taken %b end %b slot %h; expected pc %h ftq %h off %0d bits %h rvc %b fault %s second %b taken %b end %b slot %h",
           lane,
           got.pc,
           got.ftq,
           got.offset,
           got.bits,
           got.rvc,
           got.fault.name(),
           got.fault_second,
           got.pred_taken,
           got.block_end,
           got.slot,
           want.pc,
           want.ftq,
           want.offset,
           want.bits,
           want.rvc,
           want.fault.name(),
           want.fault_second,
           want.pred_taken,
           want.block_end,
           slot_want
           ));
  endfunction

  function automatic void check_outputs();
    cu_block s2;
    cu_block rb;
    cu_expect e;
    bit dont_care;
    bit fire;
    bit blk_hs;
    bit req_hs;
    bit flush_want;
    bit may_want;
    bit req_want;
    bit blk_want;
    cu_block ub;
    logic [MaxBlockInsns-1:0] mask;

    s2 = s2_block();

    // a cancelled S2 block neither allocates nor redirects
    if (s2 != null && cancel_valid_i && s2.blk.ptr == cancel_ptr_i) begin
      if (alloc_valid_o || early_valid_o || |insn_valid_o)
        fail($sformatf(
             "block %h cancelled in S2: alloc %b early %b insn %b",
             s2.blk.ptr,
             alloc_valid_o,
             early_valid_o,
             insn_valid_o
             ));
      s2 = null;
    end
    e = s2 == null ? null : s2.exp;

    // early redirect, raised only once every older block has allocated
    if (early_valid_o !== (e != null && e.redirect && !s2.answered && s2.wait_older == 0))
      fail($sformatf(
           "early_valid %b, expected %b (early_o off %0d len %0d %s taken %b target %h false %b)",
           early_valid_o,
           (e != null && e.redirect && !s2.answered && s2.wait_older == 0),
           early_o.offset,
           early_o.len,
           early_o.br_type.name(),
           early_o.taken,
           early_o.target,
           early_o.false_slot
           ));
    if (early_valid_o && (early_o.ptr != e.early.ptr || early_o.offset != e.early.offset ||
                          early_o.len != e.early.len || early_o.br_type != e.early.br_type ||
                          (e.check_early_rvc && early_o.rvc != e.early.rvc) ||
                          early_o.taken != e.early.taken || early_o.target != e.early.target ||
                          early_o.false_slot != e.early.false_slot))
      fail($sformatf(
           "early redirect ptr %h off %0d len %0d %s rvc %b taken %b target %h false %b; expected ptr %h off %0d len %0d %s rvc %b taken %b target %h false %b (%s)",
           early_o.ptr,
           early_o.offset,
           early_o.len,
           early_o.br_type.name(),
           early_o.rvc,
           early_o.taken,
           early_o.target,
           early_o.false_slot,
           e.early.ptr,
           e.early.offset,
           e.early.len,
           e.early.br_type.name(),
           e.early.rvc,
           e.early.taken,
           e.early.target,
           e.early.false_slot,
           e.kind
           ));

    // allocation
    dont_care = s2 != null && ((e.redirect && !s2.answered) || dropped_by(s2, squash_i));
    if (!dont_care && alloc_valid_o !== (s2 != null && insn_ready_i))
      fail($sformatf(
           "alloc_valid %b, expected %b (block in S2 %b, insn_ready %b)",
           alloc_valid_o,
           s2 != null && insn_ready_i,
           s2 != null,
           insn_ready_i
           ));
    // The queue ignores the record of a block that is not next, and behind a
    // fast-path block that has not allocated it may still use the old entry parcel.
    if (alloc_valid_o && s2 == null) fail("alloc_valid with no block in S2");
    if (alloc_valid_o && s2.wait_older == 0) begin
      if (alloc_o.ptr != s2.blk.ptr || alloc_o.count != BlockUopCntWidth'(e.count) ||
          alloc_o.first_pc != e.first_pc || (e.check_exit && alloc_o.exit_pc != e.exit_pc) ||
          alloc_o.fell_through != e.fell || alloc_o.from_fast)
        fail($sformatf(
             "alloc ptr %h count %0d first %h exit %h fell %b fast %b; expected ptr %h count %0d first %h exit %h fell %b (start %h len %0d entry %0d, %s)",
             alloc_o.ptr,
             alloc_o.count,
             alloc_o.first_pc,
             alloc_o.exit_pc,
             alloc_o.fell_through,
             alloc_o.from_fast,
             s2.blk.ptr,
             e.count,
             e.first_pc,
             e.exit_pc,
             e.fell,
             s2.fin.start,
             s2.fin.len,
             e.entry,
             e.kind
             ));
    end
    fire = alloc_valid_o && alloc_ready_i;

    // hand-off to the decoders
    mask = '0;
    if (e != null) for (int i = 0; i < e.n; i++) mask[i] = 1;
    if (fire && insn_valid_o !== mask)
      fail($sformatf("insn_valid %b at allocation, expected %b", insn_valid_o, mask));
    if (!fire && |insn_valid_o && insn_ready_i) fail("instructions taken without allocation");
    if (|insn_valid_o) begin
      if (s2 == null || (insn_valid_o & ~mask) != '0)
        fail($sformatf("insn_valid %b, expected at most %b", insn_valid_o, mask));
      if (!alloc_ready_i) fail("insn_valid while alloc_ready is low");
      for (int i = 0; i < MaxBlockInsns; i++) if (insn_valid_o[i]) check_insn(i, e);
    end

    // The ready follows S1's occupancy alone. The port serves a re-request first,
    // then the oldest waiting request, then the offered block.
    if (blk_ready_o !== (s1_count() < 2))
      fail($sformatf("blk_ready %b with %0d S1 entries used", blk_ready_o, s1_count()));
    blk_hs = blk_valid_i && blk_ready_o;
    req_hs = ic_req_valid_o && ic_req_ready_i;
    rb = rereq_block();
    ub = unsent_block(1);
    flush_want = out_valid && !ic_resp_valid_i &&
        (dropped_by(out_blk, squash_i) ||
         (offer_cancel_i.valid && out_blk.blk.ptr == offer_cancel_i.ptr) ||
         (cancel_valid_i && out_blk.blk.ptr == cancel_ptr_i));
    blk_want = s1_count() < 2 && unsent_block(0) == null && !lo_blocked(blk_i.trans);
    req_want = !squash_i.valid && !flush_want && (rb != null || ub != null ||
                                                  (blk_valid_i && blk_want));
    if (ic_req_valid_o !== req_want)
      fail($sformatf(
           "ic_req_valid %b, expected %b (re-request %b, waiting %b)",
           ic_req_valid_o,
           req_want,
           rb != null,
           ub != null
           ));
    if (blk_hs && s1_count() >= 2) fail("block accepted with both S1 entries full");
    if (blk_hs && squash_i.valid && !squash_offer) fail("head accepted in a squash cycle");
    if (req_hs) begin
      if (rb != null) check_req(rb.fin, rb.fin.len, 1, "re-request");
      else if (ub != null) check_req(ub.blk, ub.blk.len, 0, "waiting request");
      else check_req(blk_i, blk_i.len, 0, "request");
    end

    // flush of a dropped request
    if (ic_flush_o !== flush_want)
      fail($sformatf("ic_flush %b, expected %b", ic_flush_o, flush_want));

    // the request a block offered to the fast path alone would have made here
    may_want = !squash_i.valid && !flush_want && (rb != null || ub != null ||
                                                  (blk_may_valid_i && blk_want));
    if (ic_req_may_valid_o !== may_want)
      fail($sformatf("ic_req_may_valid %b, expected %b", ic_req_may_valid_o, may_want));
  endfunction

  // ---------------------------------------------------------------------------
  // Model update at the end of the cycle
  // ---------------------------------------------------------------------------
  function automatic void count_block(cu_expect e);
    allocated++;
    seen_entry += e.entry;
    seen_empty += e.n == 0;
    seen_seventeen += e.count == MaxBlockUops;
    if (e.kind == "fault") begin
      seen_fault++;
      seen_fault_second += e.insn[e.n-1].fault_second;
      seen_access += e.insn[e.n-1].fault == FaultAccess;
    end
    seen_missed += e.kind == "missed";
    seen_target += e.kind == "target";
    seen_false += e.kind == "false";
  endfunction

  function automatic void update();
    cu_block s2;
    cu_block b;
    cu_block rb;
    cu_block ub;
    bit blk_hs;
    bit req_hs;
    bit resp_ok;
    bit head_gone;
    cu_block early_blk;

    s2 = s2_block();
    early_blk = early_squash ? s2 : null;
    blk_hs = blk_valid_i && blk_ready_o;
    req_hs = ic_req_valid_o && ic_req_ready_i;
    rb = rereq_block();
    ub = unsent_block(1);
    head_gone = 0;

    // the older fast-path block allocates
    if (fast_end_valid_i && !(squash_i.valid && squash_i.all)) begin
      rec_straddle = fast_end_straddle_i;
      rec_end = fast_end_pc_i;
    end

    // S2 fires, or its block is cancelled
    if (alloc_valid_o && alloc_ready_i) begin
      rec_straddle = s2.exp.straddle;
      rec_end = s2.exp.end_pc;
      count_block(s2.exp);
      void'(flight.pop_front());
      last_fire = now;
    end else if (s2 != null && cancel_valid_i && s2.blk.ptr == cancel_ptr_i) begin
      void'(flight.pop_front());
      last_fire = now;
      seen_s2_cancel++;
    end

    // response
    if (ic_resp_valid_i) begin
      out_valid = 0;
      out_blk.resp_cycle.push_back(now);
      out_blk.resp_hi.push_back(out_hi);
    end

    // final record
    if (final_valid_i)
      foreach (flight[i])
      if (flight[i].provisional && !flight[i].final_known && flight[i].blk.ptr == final_i.ptr) begin
        flight[i].final_known = 1;
        flight[i].final_cycle = now;
      end

    // Cancels drop the S1 copies they name. A block taken in this cycle is a new
    // copy and stays.
    if (offer_cancel_i.valid || cancel_valid_i) begin
      if (offer_cancel_i.valid) seen_offer_cancel++;
      if (cancel_valid_i) seen_uc_cancel++;
      if (offer_cancel_i.valid && cancel_valid_i) seen_both_cancels++;
      if (offer_cancel_i.valid && blk_hs && blk_i.ptr == offer_cancel_i.ptr) seen_offer_reload++;
      if (ic_flush_o && !squash_i.valid) begin
        out_valid = 0;
        seen_offer_flush += offer_cancel_i.valid && out_blk.blk.ptr == offer_cancel_i.ptr;
      end
      for (int i = flight.size() - 1; i >= 0; i--)
      if (!flight[i].in_s2 && ((offer_cancel_i.valid && flight[i].blk.ptr == offer_cancel_i.ptr) ||
                               (cancel_valid_i && flight[i].blk.ptr == cancel_ptr_i))) begin
        // the S1 entry behind a cancelled head becomes the head only next cycle
        if (i == 0 || (i == 1 && flight[0].in_s2)) head_gone = 1;
        flight.delete(i);
      end
    end
    offer_victim = null;

    // requests and blocks taken
    if (req_hs) begin
      out_valid = 1;
      out_req = ic_req_o;
      out_hi = ic_req_o.need_hi;
      out_due = now + ((noise && $urandom() % 100 >= hit_pct) ? 2 + $urandom() % 12 : 1);
    end
    if (req_hs && rb != null) begin
      out_blk = rb;
      rb.req_hi.push_back(ic_req_o.need_hi);
      seen_unsent_rereq += rb.unsent;
      rb.unsent = 0;
      seen_rereq++;
    end else if (req_hs && ub != null) begin
      out_blk = ub;
      ub.req_hi.push_back(ic_req_o.need_hi);
      ub.unsent = 0;
      seen_unsent_sent++;
    end
    if (squash_offer) begin
      // dropped on arrival, and cancelled by the FTQ in the next cycle
      if (blk_hs) begin
        b = new;
        b.blk = blk_i;
        offer_victim = b;
        seen_squash_offer++;
      end
    end else if (blk_hs) begin
      b = cur;
      b.blk = blk_i;
      b.disp_cycle = now;
      b.final_known = !cur.provisional;
      b.final_cycle = now;
      b.in_s2 = 0;
      b.answered = 0;
      b.req_hi.delete();
      b.resp_cycle.delete();
      b.resp_hi.delete();
      b.unsent = 0;
      if (lo_blocked(blk_i.trans)) begin
        b.resp_cycle.push_back(now + 1);
        b.resp_hi.push_back(1);
      end else if (req_hs && rb == null && ub == null) begin
        out_blk = b;
        b.req_hi.push_back(ic_req_o.need_hi);
      end else begin
        b.unsent  = 1;
        b.load_hi = needs_hi(blk_i, blk_i.len);
        seen_waits++;
        seen_wait_cache += !ic_req_ready_i;
        seen_wait_rereq += rb != null;
        seen_wait_unsent += unsent_block(0) != null;
      end
      flight.push_back(b);
      steer_ptr = ftq_inc(blk_i.ptr);
      if (cur.provisional && random_steer && (victim_next || chance(8))) begin
        // The FTQ did not enqueue this P2 offer. It is cancelled next cycle and
        // offered again under the same pointer, from that cycle on.
        offer_victim = b;
        victim_next = 0;
        cur = copy_block(b);
        cur.blk = b.blk;
        cur.provisional = 1;
        cur.final_delay = b.final_delay;
        cur_presented = 0;
        cur_refused = 0;
        steer_ptr = b.blk.ptr;
        next_present = now + 1;
      end else if (cur.provisional) begin
        finals.push_back('{now + cur.final_delay, final_of(cur)});
        next_present = now + cur.final_delay;
        // Sometimes the next block comes with this record and is cancelled, so
        // its cancel can arrive with the micro-op cache's cancel of this one.
        if (random_steer && cur.final_delay > 1 && chance(30)) victim_next = 1;
        cur = null;
      end else begin
        next_present = now + 1;
        cur = null;
      end
    end else if (blk_valid_i && cur != null && cur.provisional) begin
      cur_refused  = 1;
      next_present = now + 1;
    end

    // squash
    if (squash_i.valid) begin
      victim_next = 0;
      if (ic_flush_o) begin
        out_valid = 0;
        seen_flush++;
      end
      for (int i = flight.size() - 1; i >= 0; i--)
      if (dropped_by(flight[i], squash_i)) flight.delete(i);
      if (squash_i.all) rec_straddle = 0;
      if (early_squash) early_blk.answered = 1;
      finals.delete();
      if (!random_steer && cur != null) begin
        cur_presented = 0;
        cur_refused   = 0;
      end else begin
        cur = null;
      end
      hold_until = now + 2;
      steer_ptr  = ftq_inc(squash_i.keep_ptr);
      if (early_squash) begin
        steer_pc = early_blk.exp.early.target;
        if (early_blk.early_delay < 0) seen_late_squash++;
      end else if (back_squash) begin
        seen_back++;
        steer_pc = ($urandom() % 4 == 0) ? rec_end : pool_pc();
      end else if (cont_squash) begin
        seen_cont++;
        if (random_steer) begin
          cur = copy_block(cont_block);
          cur_presented = 0;
          cur_refused = 0;
          steer_ptr = cont_block.blk.ptr;
          steer_pc = cont_block.fin.taken ? cont_block.fin.target :
              cont_block.fin.start + addr_t'(2 * cont_block.fin.len);
        end
      end
    end

    // waiting early redirect
    s2 = s2_block();
    if (s2 != null && s2.wait_older > 0 && !squash_i.valid) begin
      s2.wait_older--;
    end else if (s2 != null && s2.early_delay > 0 && !squash_i.valid) begin
      s2.early_delay--;
      if (s2.early_delay == 0) s2.early_delay = -1;
    end

    // next block into S2
    if (s2_block() == null && flight.size() > 0 && !head_gone) begin
      b = flight[0];
      resp_ok = 0;
      foreach (b.resp_cycle[i])
      if (b.resp_cycle[i] <= now && (b.resp_hi[i] || !needs_hi(b.fin, b.fin.len))) resp_ok = 1;
      if (b.final_known && b.final_cycle <= now && resp_ok) begin
        b.in_s2 = 1;
        b.exp = model_block(b.fin, b.blk.ptr, (rec_straddle && b.fin.start == rec_end) ? 1 : 0);
        b.wait_older = chance(15) ? 1 + $urandom() % 3 : 0;
        // Parcel 0 would hold the second half of the older block's last instruction,
        // so no older block straddles into a start page that faults or a start line
        // that PMP denies. It would have ended on a fault there instead.
        b.fast_before = b.wait_older > 0 && chance(50) && b.fin.trans.fault0 == FaultNone &&
            !b.fin.trans.pmp_deny0;
        if (b.fast_before) begin
          cu_expect plain;
          plain = b.exp;
          b.exp = model_block(b.fin, b.blk.ptr, 1);
          if (plain.redirect != b.exp.redirect || plain.early != b.exp.early) seen_fast_straddle++;
        end
        b.early_delay = (b.exp.redirect && chance(25)) ? 1 + $urandom() % 4 : 0;
        if (b.exp.redirect && b.wait_older > 0) seen_early_wait++;
        if (trace)
          $display(
              "  S2 %h: start %h len %0d slots %h taken %b/%0d target %h entry %0d: %0d insns, %0d uops, %s, early off %0d len %0d target %h false %b",
              b.blk.ptr,
              b.fin.start,
              b.fin.len,
              b.fin.slots,
              b.fin.taken,
              b.fin.taken_slot,
              b.fin.target,
              b.exp.entry,
              b.exp.n,
              b.exp.count,
              b.exp.kind,
              b.exp.early.offset,
              b.exp.early.len,
              b.exp.early.target,
              b.exp.early.false_slot
          );
        if (trace)
          for (int i = 0; i <= BlockParcels; i++)
          $write(" %h", vread(b.fin.start + addr_t'(2 * i)));
        if (trace) $write("\n");
      end
    end
  endfunction

  function automatic void show_cycle();
    cu_block s2;
    string   held;
    s2   = s2_block();
    held = "-";
    if (s2 != null)
      held = $sformatf("%h %s%s", s2.blk.ptr, s2.exp.kind, s2.answered ? " answered" : "");
    $display(
        "%0d: blk %b/%b ptr %h start %h len %0d prov %b | req %b/%b hi %b | resp %b | final %b ptr %h len %0d | squash %b all %b keep %h flush %b | s2 %s | alloc %b/%b insn %b | early %b",
        now, blk_valid_i, blk_ready_o, blk_i.ptr, blk_i.start, blk_i.len, blk_i.provisional,
        ic_req_valid_o, ic_req_ready_i, ic_req_o.need_hi, ic_resp_valid_i, final_valid_i,
        final_i.ptr, final_i.len, squash_i.valid, squash_i.all, squash_i.keep_ptr, ic_flush_o,
        held, alloc_valid_o, alloc_ready_i, insn_ready_i, early_valid_o);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk_i);
    if (release_reset) begin
      rst_ni = 1;
      release_reset = 0;
    end
    drive();
    #1;
    answer_early();
    #1;
    if (trace) show_cycle();
    check_outputs();
    update();
    now++;
    if (now > WatchdogCycles) fail("watchdog");
    if (flight.size() > 0 && now - last_fire > StuckCycles) fail("no block allocated for too long");
  endtask

  task automatic model_reset();
    flight.delete();
    finals.delete();
    rec_straddle = 0;
    rec_end = '0;
    out_valid = 0;
    cur = null;
    plan.delete();
    hold_until   = 0;
    next_present = 0;
    offer_victim = null;
    victim_next  = 0;
    uc_keep_due  = 0;
  endtask

  // The next step releases the reset and drives a block in the same cycle
  task automatic do_reset(int cycles);
    @(negedge clk_i);
    rst_ni = 0;
    drive_idle();
    model_reset();
    repeat (cycles - 1) @(negedge clk_i);
    release_reset = 1;
    now += cycles;
    last_fire = now;
    hold_until = 0;
    next_present = 0;
  endtask

  task automatic run_plan();
    random_steer = 0;
    last_fire = now;
    while (plan.size() > 0 || cur != null || flight.size() > 0 || out_valid) step();
    repeat (3) step();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  function automatic void expect_equal(string what, longint got, longint want);
    if (got != want) fail($sformatf("model of %s: %0h, expected %0h", what, got, want));
  endfunction

  function automatic cu_expect offline(cu_block b, int entry);
    return model_block(b.fin, '0, entry);
  endfunction

  function automatic void add(cu_block b, bit provisional = 0, int guess_len = 0);
    b.provisional = provisional;
    if (guess_len > 0) b.blk.len = BlockLenWidth'(guess_len);
    plan.push_back(b);
  endfunction

  task automatic check_encoders();
    addr_t t;
    int size;
    br_type_e kind;
    if (enc_jal(
            0, 'h40
        ) != 32'h0400006f || enc_jal(
            1, -'h7fe
        ) != 32'h803ff0ef || enc_branch(
            0, 5, 6, 'h44
        ) != 32'h04628263 || enc_branch(
            1, 7, 8, -'h1000
        ) != 32'h80839063 || enc_jalr(
            0, 1
        ) != 32'h00008067 || enc_amo(
            0, 3, 3, 5, 4
        ) != 32'h0042b1af || enc_addi(
            10, 11, -5
        ) != 32'hffb58513 || enc_cj(
            -12
        ) != 16'hbfd5 || enc_cj(
            'h7fe
        ) != 16'haffd || enc_cb(
            6, 0, 'hfe
        ) != 16'hcc7d || enc_cb(
            7, 7, -'h100
        ) != 16'hf381 || enc_cjr(
            5
        ) != 16'h8282 || enc_cjalr(
            7
        ) != 16'h9382 || enc_caddiw(
            9, -3
        ) != 16'h34f5)
      fail("encoder differs from the assembler");
    decode(32'h803ff0ef, 48'h1000, size, kind, t);
    if (kind != BrCall || t != 48'h1000 - 48'h7fe) fail("decode of jal ra");
    decode({16'h0, 16'hf381}, 48'h1000, size, kind, t);
    if (kind != BrCond || size != 1 || t != 48'h0f00) fail("decode of c.bnez");
    decode({16'h0, 16'haffd}, 48'h1000, size, kind, t);
    if (kind != BrJump || t != 48'h17fe) fail("decode of c.j");
    decode({16'h0, 16'h8282}, 48'h1000, size, kind, t);
    if (kind != BrRet) fail("decode of c.jr t0");
    decode({16'h0, 16'h9382}, 48'h1000, size, kind, t);
    if (kind != BrIndCall) fail("decode of c.jalr");
    decode({16'h0, 16'h34f5}, 48'h1000, size, kind, t);
    if (kind != BrNone) fail("decode of c.addiw");
    if (!cracked(
            32'h0042b1af
        ) || cracked(
            enc_amo(2, 3, 1, 2, 0)
        ) || cracked(
            enc_amo(3, 2, 1, 2, 3)
        ) || cracked(
            enc_amo(5, 2, 1, 2, 3)
        ) || cracked(
            enc_amo(0, 1, 1, 2, 3)
        ))
      fail("AMO cracking rule");
  endtask

  // Mixed sizes, straddles across a block end, a line and a page, and entry parcels
  task automatic case_mixed();
    cu_block b;
    cu_expect e;
    addr_t a;
    fill_nops(48'h1000, 2048);
    fill_nops(48'h2000, 2048);
    a = 48'h1000;
    for (int i = 0; i < 5; i++) begin
      put32(a, enc_addi(1 + i, 2, i));
      vwrite(a + 4, enc_caddiw(3, i));
      a += 6;
    end
    put32(48'h1020, enc_addi(5, 5, 1));
    put32(48'h1026, enc_addi(6, 6, 2));
    put32(48'h102e, enc_addi(7, 7, 3));
    put32(48'h1036, enc_addi(8, 8, 4));
    put32(48'h103c, enc_addi(9, 9, 5));
    add(make_block(48'h1000, 15));
    add(make_block(48'h101e, 16));
    add(make_block(48'h103e, 16));
    add(make_block(48'h105e, 16));
    b = make_block(48'h101e, 16);
    e = offline(b, 0);
    expect_equal("exit of [0x101E, 0x103E)", e.exit_pc, 'h1040);
    expect_equal("straddle at 0x103C", e.straddle, 1);
    e = offline(make_block(48'h103e, 16), 1);
    expect_equal("first pc after the straddle", e.first_pc, 'h1040);

    // across a line, then across a page with ppn1, then an empty block
    put32(48'h107e, enc_addi(10, 10, 1));
    add(make_block(48'h1070, 8), 1, 2);
    add(make_block(48'h1080, 16));
    put32(48'h1ffe, enc_addi(11, 11, 1));
    add(make_block(48'h1fe0, 16));
    add(make_block(48'h2000, 16));
    put32(48'h181e, enc_addi(12, 12, 1));
    add(make_block(48'h1800, 16));
    add(make_block(48'h1820, 1));
    e = offline(make_block(48'h1820, 1), 1);
    expect_equal("instructions of an empty block", e.n, 0);
    expect_equal("exit of an empty block", e.exit_pc, 'h1822);
    b = make_block(48'h1822, 16);
    b.wait_drain = 1;
    add(b);
    run_plan();
  endtask

  // Faults on the second page, on an unreached page and on either half-line
  task automatic case_faults();
    cu_block  b;
    cu_expect e;
    fill_nops(48'h3000, 2048);
    fill_nops(48'h4000, 2048);
    fill_nops(48'h6000, 2048);

    // straddle into a faulting page
    fault_map[3] = FaultPage;
    put32(48'h2ffe, enc_addi(1, 1, 1));
    b = make_block(48'h2fe0, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("instructions before the page fault", e.n, 16);
    expect_equal("fault_second at 0x2FFE", e.insn[15].fault_second, 1);
    expect_equal("fault pc", e.insn[15].pc, 'h2ffe);
    add(b);
    run_plan();

    // a block ending at the page boundary, then the faulting page
    fault_map.delete(3);
    fault_map[4] = FaultPage;
    b = make_block(48'h3fe0, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("fault in a block ending at the page", e.kind == "fault", 0);
    add(b);
    add(make_block(48'h4000, 16));
    e = offline(make_block(48'h4000, 16), 0);
    expect_equal("fault at 0x4000", e.insn[0].fault, FaultPage);
    expect_equal("fault_second at 0x4000", e.insn[0].fault_second, 0);
    run_plan();

    // straddle into a page whose walk gave an access fault, provisional
    put32(48'h3ffe, enc_addi(2, 2, 2));
    b = make_block(48'h3ffc, 16);
    b.fin.trans.fault1 = FaultAccess;
    b.blk = b.fin;
    e = offline(b, 0);
    expect_equal("walker access fault at 0x3FFE", e.insn[1].fault, FaultAccess);
    expect_equal("fault_second at 0x3FFE", e.insn[1].fault_second, 1);
    add(b, 1, 1);
    run_plan();
    fill_nops(48'h3ffe, 1);

    // fault on an unreached page
    fault_map.delete(4);
    fault_map[2] = FaultPage;
    fill_nops(48'h1ff0, 16);
    vwrite(48'h1ffc, enc_cj(-12));
    b = make_block(48'h1ff0, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("cut length at the jump", e.early.len, 7);
    expect_equal("target of c.j -12", e.early.target, 'h1ff0);
    expect_equal("kind at 0x1FFC", e.kind == "missed", 1);
    add(b);
    run_plan();
    fault_map.delete(2);

    // access errors on the second, then the first half-line
    fill_nops(48'h6010, 7);
    put32(48'h601e, enc_addi(3, 3, 3));
    set_err(48'h6020, 1);
    b = make_block(48'h6010, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("access fault at 0x601E", e.insn[7].fault, FaultAccess);
    expect_equal("fault_second at 0x601E", e.insn[7].fault_second, 1);
    add(b);
    b = make_block(48'h6000, 8);
    b.wait_drain = 1;
    add(b);
    run_plan();
    set_err(48'h6020, 0);
    set_err(48'h6000, 1);
    b = make_block(48'h6010, 16);
    e = offline(b, 0);
    expect_equal("access fault at 0x6010", e.insn[0].fault, FaultAccess);
    add(b);
    run_plan();
    set_err(48'h6000, 0);
  endtask

  // Provisional blocks whose final range needs more, or less, of the cache
  task automatic case_provisional();
    cu_block b;
    fill_nops(48'h1400, 64);
    put32(48'h141e, enc_addi(4, 4, 4));
    b = make_block(48'h1400, 16);
    add(b, 1, 4);
    b = make_block(48'h1420, 16);
    b.final_delay = 3;
    add(b, 1, 16);
    b = make_block(48'h1450, 16);
    b.wait_drain = 1;
    add(b, 1, 2);
    b = make_block(48'h1470, 4);
    add(b, 1, 16);
    run_plan();
  endtask

  // Each kind of early redirect
  task automatic case_redirects();
    cu_block  b;
    cu_expect e;
    fill_nops(48'h5000, 2048);
    fill_nops(48'h6000, 2048);
    fill_nops(48'h1ff0, 16);
    vwrite(48'h1ffc, enc_cj(-12));
    b = make_block(48'h1ff0, 16);
    b.wait_drain = 1;
    add(b);

    // taken conditional slot on a c.nop
    put32(48'h5000, enc_addi(1, 1, 1));
    b = make_block(48'h5000, 3);
    b.fin.slots[0] = slot(2, BrCond, 1);
    b.fin.taken = 1;
    b.fin.target = 48'h5100;
    b.blk = b.fin;
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("false slot length", e.early.len, 3);
    expect_equal("false slot target", e.early.target, 'h5006);
    expect_equal("false slot bits", e.early.false_slot, 1);
    expect_equal("fell through after a false slot", e.fell, 1);
    add(b);

    // taken beq with a wrong target
    put32(48'h6000, enc_addi(1, 1, 1));
    put32(48'h6004, enc_branch(0, 1, 2, 'h40));
    b = make_block(48'h6000, 4);
    b.fin.slots[0] = slot(2, BrCond, 0);
    b.fin.taken = 1;
    b.fin.target = 48'h6100;
    b.blk = b.fin;
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("wrong target", e.early.target, 'h6044);
    expect_equal("wrong target kind", e.kind == "target", 1);
    add(b);

    // jal call the block did not predict, and one under a not-taken slot
    put32(48'h5208, enc_jal(1, 'h100));
    b = make_block(48'h5200, 16);
    b.wait_drain = 1;
    add(b);
    b = make_block(48'h5200, 16);
    b.fin.slots[0] = slot(4, BrCall, 0);
    b.blk = b.fin;
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("jal under a not-taken slot", e.kind == "missed", 1);
    add(b);

    // slot on the second half of an addi
    put32(48'h5300, enc_addi(2, 2, 2));
    b = make_block(48'h5300, 16);
    b.fin.slots[0] = slot(1, BrCond, 1);
    b.blk = b.fin;
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("second-half slot offset", e.early.offset, 0);
    expect_equal("second-half slot target", e.early.target, 'h5304);
    add(b);

    // wrong kinds: BrRet on jalr t1, BrCall on c.j
    put32(48'h5400, enc_jalr(0, 6));
    b = make_block(48'h5400, 2);
    b.fin.slots[0] = slot(0, BrRet, 0);
    b.fin.taken = 1;
    b.fin.target = 48'h5500;
    b.blk = b.fin;
    b.wait_drain = 1;
    add(b);
    vwrite(48'h5440, enc_cj('h20));
    b = make_block(48'h5440, 1);
    b.fin.slots[0] = slot(0, BrCall, 1);
    b.fin.taken = 1;
    b.fin.target = 48'h5460;
    b.blk = b.fin;
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("c.j under a BrCall slot", e.kind == "missed", 1);
    expect_equal("false bit under a missed jump", e.early.false_slot, 1);
    add(b);

    // correct taken indirect jump
    b = make_block(48'h5400, 2);
    b.fin.slots[0] = slot(0, BrInd, 0);
    b.fin.taken = 1;
    b.fin.target = 48'h5500;
    b.blk = b.fin;
    b.wait_drain = 1;
    add(b);

    // slot on the entry parcel
    put32(48'h551e, enc_addi(3, 3, 3));
    b = make_block(48'h5500, 16);
    b.wait_drain = 1;
    add(b);
    b = make_block(48'h5520, 16);
    b.fin.slots[0] = slot(0, BrCond, 1);
    b.blk = b.fin;
    e = offline(b, 1);
    expect_equal("entry slot length", e.early.len, 1);
    expect_equal("entry slot target", e.early.target, 'h5522);
    expect_equal("entry slot instructions", e.n, 0);
    add(b);

    // false slot on a straddling last instruction
    put32(48'h561e, enc_addi(4, 4, 4));
    b = make_block(48'h5600, 16);
    b.fin.slots[1] = slot(15, BrCond, 0);
    b.blk = b.fin;
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("straddling false slot length", e.early.len, 16);
    expect_equal("straddling false slot exit", e.exit_pc, 'h5622);
    add(b);
    b = make_block(48'h5622, 16);
    b.wait_drain = 1;
    add(b);
    run_plan();
  endtask

  // 15 compressed instructions and an AMO in the last parcel
  task automatic case_seventeen();
    cu_block  b;
    cu_expect e;
    for (int i = 0; i < 15; i++) vwrite(48'h5700 + addr_t'(2 * i), enc_caddi(1 + i, i));
    put32(48'h571e, enc_amo(1, 3, 5, 6, 7));
    b = make_block(48'h5700, 16);
    e = offline(b, 0);
    expect_equal("micro-ops of the full block", e.count, MaxBlockUops);
    expect_equal("instructions of the full block", e.n, 16);
    b.wait_drain = 1;
    add(b);
    add(make_block(48'h5720, 16));
    put32(48'h575e, enc_amo(2, 3, 5, 6, 0));
    for (int i = 0; i < 15; i++) vwrite(48'h5740 + addr_t'(2 * i), CNop);
    b = make_block(48'h5740, 16);
    b.wait_drain = 1;
    add(b, 1, 16);
    run_plan();
  endtask

  // Lines that PMP denies: every half-line in one is an access fault, after a page
  // fault of the same half
  task automatic case_pmp();
    cu_block  b;
    cu_expect e;
    fill_nops(48'h7000, 2048);
    fill_nops(48'h8000, 2048);

    // a block reaching into a denied second line, final and provisional
    set_deny(48'h7040, 1);
    b = make_block(48'h7030, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("instructions before the denied line", e.n, 9);
    expect_equal("fault in the denied line", e.insn[8].fault, FaultAccess);
    expect_equal("fault pc in the denied line", e.insn[8].pc, 'h7040);
    expect_equal("fault_second in the denied line", e.insn[8].fault_second, 0);
    add(b);
    b = make_block(48'h7030, 16);
    b.wait_drain = 1;
    add(b, 1, 4);
    run_plan();
    set_deny(48'h7040, 0);

    // a straddle whose second half is in a denied line
    set_deny(48'h7080, 1);
    put32(48'h707e, enc_addi(5, 5, 5));
    b = make_block(48'h7060, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("instructions up to the straddle", e.n, 16);
    expect_equal("straddle into a denied line", e.insn[15].fault, FaultAccess);
    expect_equal("fault_second of the straddle", e.insn[15].fault_second, 1);
    expect_equal("fault pc of the straddle", e.insn[15].pc, 'h707e);
    add(b);
    run_plan();
    set_deny(48'h7080, 0);
    fill_nops(48'h707e, 2);

    // a block ending exactly at a denied line, then the block in that line
    set_deny(48'h7100, 1);
    b = make_block(48'h70e0, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("fault in a block ending at the denied line", e.kind == "fault", 0);
    expect_equal("exit at the denied line", e.exit_pc, 'h7100);
    add(b);
    b = make_block(48'h7100, 16);
    e = offline(b, 0);
    expect_equal("fault at the start of the denied line", e.insn[0].fault, FaultAccess);
    expect_equal("fault_second at the denied line", e.insn[0].fault_second, 0);
    expect_equal("instructions of the denied block", e.n, 1);
    add(b);
    run_plan();
    set_deny(48'h7100, 0);

    // a page fault of the same half wins over the denial
    fault_map[8] = FaultPage;
    set_deny(48'h8000, 1);
    put32(48'h7ffe, enc_addi(6, 6, 6));
    b = make_block(48'h7fe0, 16);
    b.wait_drain = 1;
    e = offline(b, 0);
    expect_equal("page fault over a denied line", e.insn[15].fault, FaultPage);
    expect_equal("fault_second into the next page", e.insn[15].fault_second, 1);
    add(b);
    run_plan();
    set_deny(48'h8000, 0);
    fault_map.delete(8);
    fill_nops(48'h7ffe, 2);
  endtask

  task automatic directed(bit with_noise);
    noise = with_noise;
    squash_noise = 0;
    $display("%0t directed, noise %0d", $time, with_noise);
    case_mixed();
    case_faults();
    case_provisional();
    case_redirects();
    case_seventeen();
    case_pmp();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic random_traffic(int blocks);
    int target;
    int resets;
    noise = 1;
    squash_noise = 1;
    random_steer = 1;
    steer_pc = pool_pc();
    target = allocated + blocks;
    resets = 0;
    last_fire = now;
    while (allocated < target) begin
      step();
      if (resets < 3 && allocated > target - blocks + (resets + 1) * blocks / 4) begin
        resets++;
        do_reset(2 + $urandom() % 3);
        random_steer = 1;
        steer_pc = pool_pc();
      end
    end
    random_steer = 0;
    cur = null;
    squash_noise = 0;
    while (flight.size() > 0 || out_valid) step();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    hit_pct = 70;
    drive_idle();
    model_reset();
    fault_map[PoolVpn+3] = FaultPage;
    fault_map[PoolVpn+6] = FaultAccess;
    check_encoders();
    fill_pool();
    steer_ptr = '0;
    do_reset(3);

    directed(0);
    directed(1);
    random_traffic(RandomBlocks);

    $display(
        "blocks %0d: entry 1 %0d, empty %0d, faults %0d (second %0d, access %0d), missed %0d, target %0d, false %0d",
        allocated, seen_entry, seen_empty, seen_fault, seen_fault_second, seen_access, seen_missed,
        seen_target, seen_false);
    $display(
        "re-requests %0d, flushes %0d, 17 micro-ops %0d, late squashes %0d, continuity %0d, back end %0d, refused provisional %0d",
        seen_rereq, seen_flush, seen_seventeen, seen_late_squash, seen_cont, seen_back,
        seen_refused_prov);
    $display("blocks offered to the fast path alone %0d", seen_fast_offers);
    $display(
        "P2 offers cancelled %0d (request flushed %0d, taken again at once %0d), kept by the fast path %0d, both in one cycle %0d",
        seen_offer_cancel, seen_offer_flush, seen_offer_reload, seen_uc_cancel, seen_both_cancels);
    $display("fast-path keeps that found the block in S2 %0d", seen_s2_cancel);
    $display("early redirects held behind an older block %0d, outcomes changed by a fast-path straddle %0d",
             seen_early_wait, seen_fast_straddle);
    $display(
        "blocks taken with the request held %0d (cache busy %0d, behind a re-request %0d, behind a held request %0d), held requests sent %0d, re-requested %0d, P2 offers dropped on arrival %0d",
        seen_waits, seen_wait_cache, seen_wait_rereq, seen_wait_unsent, seen_unsent_sent,
        seen_unsent_rereq, seen_squash_offer);
    if (seen_entry == 0 || seen_empty == 0 || seen_fault_second == 0 || seen_access == 0 ||
        seen_missed == 0 || seen_target == 0 || seen_false == 0 || seen_rereq == 0 ||
        seen_flush == 0 || seen_seventeen == 0 || seen_late_squash == 0 || seen_cont == 0 ||
        seen_fast_offers == 0 || seen_offer_cancel == 0 || seen_offer_flush == 0 ||
        seen_offer_reload == 0 || seen_uc_cancel == 0 || seen_both_cancels == 0 || seen_s2_cancel == 0 ||
        seen_waits == 0 || seen_wait_cache == 0 || seen_wait_rereq == 0 || seen_wait_unsent == 0 ||
        seen_unsent_sent == 0 || seen_squash_offer == 0 || seen_early_wait == 0 ||
        seen_fast_straddle == 0)
      fail("a case was never reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
