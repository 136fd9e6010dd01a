// Unit testbench of the micro-op cache fill unit
module cu_tb_uc_fill;
  import cu_pkg::*;
  import cu_uc_pkg::*;

  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam longint unsigned VaBase = 64'h10000;
  localparam int unsigned Pages = 4;
  localparam int unsigned HotStarts = 24;
  // cycles a request may wait before the bench grants it
  localparam int unsigned GrantLimit = 7;
  // quiet cycles after which a directed fill must be written
  localparam int unsigned SettleCycles = 40;

  typedef logic [PaddrWidth-1:0] paddr_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                   enable_i;
  logic                                                   pd_fill_valid_i;
  pd_fill_t                                               pd_fill_i;
  logic        [DecodeWriteWidth-1:0]                     uop_wr_valid_i;
  uopq_write_t [DecodeWriteWidth-1:0]                     uop_wr_i;
  logic        [                 1:0]                     kill_valid_i;
  logic        [                 1:0][IcacheSetWidth-1:0] kill_set_i;
  logic        [                 1:0][IcacheWayWidth-1:0] kill_way_i;
  logic                                                   fencei_i;
  squash_t                                                squash_i;
  logic                                                   tag_req_valid_o;
  uc_index_t                                              tag_req_o;
  logic                                                   tag_req_ready_i;
  logic                                                   tag_rsp_valid_i;
  uc_tag_rsp_t                                            tag_rsp_i;
  logic                                                   inv_valid_o;
  uc_inv_t                                                inv_o;
  logic                                                   wr_valid_o;
  uc_fill_wr_t                                            wr_o;
  logic                                                   wr_ready_i;
  uc_touch_t   [                 1:0]                     touch_i;

  cu_uc_fill dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .pd_fill_valid_i(pd_fill_valid_i),
      .pd_fill_i      (pd_fill_i),
      .uop_wr_valid_i (uop_wr_valid_i),
      .uop_wr_i       (uop_wr_i),
      .kill_valid_i   (kill_valid_i),
      .kill_set_i     (kill_set_i),
      .kill_way_i     (kill_way_i),
      .fencei_i       (fencei_i),
      .squash_i       (squash_i),
      .tag_req_valid_o(tag_req_valid_o),
      .tag_req_o      (tag_req_o),
      .tag_req_ready_i(tag_req_ready_i),
      .tag_rsp_valid_i(tag_rsp_valid_i),
      .tag_rsp_i      (tag_rsp_i),
      .inv_valid_o    (inv_valid_o),
      .inv_o          (inv_o),
      .wr_valid_o     (wr_valid_o),
      .wr_o           (wr_o),
      .wr_ready_i     (wr_ready_i),
      .touch_i        (touch_i)
  );

  // ---------------------------------------------------------------------------
  // Memory truth: instruction sizes and micro-ops per physical parcel. A line
  // that leaves the I-cache gets a new version, which stands for new bytes.
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned size[UcWindowParcels];
    bit          crack[UcWindowParcels];
  } layout_t;

  int unsigned     line_version[longint unsigned];
  layout_t         layout      [longint unsigned];
  longint unsigned page_map    [Pages + 1];
  int unsigned     cycle = 0;

  function automatic longint unsigned mix(longint unsigned a, longint unsigned b,
                                          longint unsigned c, longint unsigned d);
    longint unsigned h;
    h = a * 64'h9E3779B97F4A7C15 ^ b * 64'hC2B2AE3D27D4EB4F ^ c * 64'h165667B19E3779F9 ^
        d * 64'h27D4EB2F165667C5;
    h ^= h >> 29;
    h *= 64'hBF58476D1CE4E5B9;
    h ^= h >> 32;
    return h;
  endfunction

  function automatic int unsigned version_of(longint unsigned pa);
    longint unsigned line = pa >> 6;
    return line_version.exists(line) ? line_version[line] : 0;
  endfunction

  // size in parcels and cracking of the instruction whose first parcel is pa
  function automatic void truth_insn(longint unsigned pa, output int unsigned size,
                                     output bit crack);
    longint unsigned window = pa >> 5;
    int unsigned parcel = (pa >> 1) & 15;
    longint unsigned h;
    if (layout.exists(window)) begin
      size  = layout[window].size[parcel];
      crack = layout[window].crack[parcel];
      return;
    end
    h = mix(pa, version_of(pa), 1, 0);
    size = (h % 100) < 45 ? 1 : 2;
    crack = size == 2 && ((h >> 8) % 100) < 12;
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction words. A compressed instruction is picked as a 16-bit parcel,
  // typed from that parcel and sent as its expansion, which is what the
  // decoders write. The types follow the RISC-V encoding and the return-address
  // hints (x1 and x5 are link registers).
  // ---------------------------------------------------------------------------
  function automatic bit link_reg(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic br_type_e spec_kind32(logic [31:0] w);
    case (w[6:0])
      7'b1100011: return (w[14:12] == 3'b010 || w[14:12] == 3'b011) ? BrNone : BrCond;
      7'b1101111: return link_reg(w[11:7]) ? BrCall : BrJump;
      7'b1100111: begin
        if (w[14:12] != 3'b000) return BrNone;
        if (link_reg(w[11:7])) return BrIndCall;
        if (link_reg(w[19:15])) return BrRet;
        return BrInd;
      end
      default: return BrNone;
    endcase
  endfunction

  function automatic br_type_e spec_kind16(logic [15:0] c);
    if (c[1:0] == 2'b01 && c[15:13] == 3'b101) return BrJump;
    if (c[1:0] == 2'b01 && (c[15:13] == 3'b110 || c[15:13] == 3'b111)) return BrCond;
    if (c[1:0] == 2'b10 && c[15:13] == 3'b100 && c[6:2] == 5'd0 && c[11:7] != 5'd0) begin
      if (c[12]) return BrIndCall;
      return link_reg(c[11:7]) ? BrRet : BrInd;
    end
    return BrNone;
  endfunction

  // expansion of the parcels that the bench picks, or the raw parcel when it
  // is reserved
  function automatic logic [31:0] expand16(logic [15:0] c);
    logic [20:0] j;
    logic [12:0] b;
    logic [ 4:0] rs1;
    if (c[1:0] == 2'b01 && c[15:13] == 3'b101) begin
      j = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
      return {j[20], j[10:1], j[11], j[19:12], 5'd0, 7'b1101111};
    end
    if (c[1:0] == 2'b01 && c[15:14] == 2'b11) begin
      b   = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
      rs1 = {2'b01, c[9:7]};
      return {b[12], b[10:5], 5'd0, rs1, 2'b00, c[13], b[4:1], b[11], 7'b1100011};
    end
    if (c[1:0] == 2'b10 && c[15:13] == 3'b100 && c[6:2] == 5'd0) begin
      if (c[11:7] == 5'd0) return c[12] ? 32'h0010_0073 : {16'd0, c};
      return {12'd0, c[11:7], 3'b000, c[12] ? 5'd1 : 5'd0, 7'b1100111};
    end
    // c.add rd, rs2 with rs2 != 0
    return {7'd0, c[6:2], c[11:7], 3'b000, c[11:7], 7'b0110011};
  endfunction

  // register fields that hit the link registers often
  function automatic logic [4:0] pick_reg(longint unsigned h);
    case (h % 4)
      0: return 5'd0;
      1: return 5'd1;
      2: return 5'd5;
      default: return 5'((h >> 2) % 32);
    endcase
  endfunction

  // The word sent for the instruction at pa, and its control-transfer type.
  // Both halves of a cracked AMO carry the same AMO word.
  function automatic void truth_code(longint unsigned pa, output logic [31:0] word,
                                     output br_type_e kind);
    int unsigned            size;
    bit                     crack;
    longint unsigned        h;
    int unsigned            pick;
    logic            [15:0] c;
    truth_insn(pa, size, crack);
    h = mix(pa, version_of(pa), size == 2 ? version_of(pa + 2) : 0, 11);
    pick = h % 100;
    word = h[63:32];
    if (crack) begin
      word = {
        5'(h >> 40), h[45:44], 5'(h >> 46), 5'(h >> 51), 2'b01, h[56], 5'(h >> 57), 7'b0101111
      };
    end else if (size == 2) begin
      if (pick < 15) begin
        word[6:0] = 7'b1100011;
      end else if (pick < 25) begin
        word[6:0]  = 7'b1101111;
        word[11:7] = pick_reg(h >> 8);
      end else if (pick < 40) begin
        word[6:0]   = 7'b1100111;
        word[11:7]  = pick_reg(h >> 8);
        word[19:15] = pick_reg(h >> 16);
        if (pick >= 37) word[14:12] = 3'(1 + (h >> 24) % 7);
        else word[14:12] = 3'b000;
      end
    end else begin
      c = 16'(h >> 32);
      if (pick < 10) begin
        c[15:13] = 3'b101;
        c[1:0]   = 2'b01;
      end else if (pick < 22) begin
        c[15:14] = 2'b11;
        c[1:0]   = 2'b01;
      end else if (pick < 40) begin
        c[15:12] = {3'b100, pick >= 32};
        c[11:7]  = pick_reg(h >> 8);
        c[6:0]   = 7'b0000010;
      end else begin
        c[15:12] = 4'b1001;
        c[6:2]   = (c[6:2] == 5'd0) ? 5'd3 : c[6:2];
        c[1:0]   = 2'b10;
      end
      word = expand16(c);
    end
    kind = crack ? BrNone : (size == 2) ? spec_kind32(word) : spec_kind16(c);
  endfunction

  function automatic br_type_e truth_kind(longint unsigned pa);
    logic [31:0] word;
    br_type_e    kind;
    truth_code(pa, word, kind);
    return kind;
  endfunction

  function automatic uc_uop_t truth_uop(longint unsigned pa, bit half);
    int unsigned            size;
    bit                     crack;
    longint unsigned        h;
    longint unsigned        g;
    uc_uop_t                u;
    logic            [31:0] word;
    br_type_e               kind;
    truth_insn(pa, size, crack);
    truth_code(pa, word, kind);
    h = mix(pa, version_of(pa), size == 2 ? version_of(pa + 2) : 0, 64'(half) + 7);
    g = mix(h, pa, 3, 5);
    u = '0;
    u.parcel = 4'((pa >> 1) & 15);
    u.rvc = size == 1;
    u.insn = word;
    u.uclass = uop_class_e'(5'((h >> 32) % 17));
    u.fn = FnAdd;
    u.word = h[40];
    u.rd = '{idx: g[4:0], valid: g[5], fp: g[6]};
    u.rs1 = '{idx: g[11:7], valid: g[12], fp: g[13]};
    u.rs2 = '{idx: g[18:14], valid: g[19], fp: g[20]};
    u.rs3 = '{idx: g[25:21], valid: g[26], fp: g[27]};
    u.imm = g[63:32];
    u.crack_idx = half;
    u.crack_last = !crack || half;
    return u;
  endfunction

  function automatic longint unsigned va_to_pa(longint unsigned va);
    return (page_map[(va-VaBase)>>12] << 12) | (va & 12'hFFF);
  endfunction

  // ---------------------------------------------------------------------------
  // I-cache model: which physical line each way holds
  // ---------------------------------------------------------------------------
  longint unsigned ic_line     [IcacheSets] [IcacheWays];
  bit              ic_valid    [IcacheSets] [IcacheWays];
  // kills of this cycle: [0] eviction, [1] invalidation
  bit              kill_now    [         2];
  int unsigned     kill_set_now[         2];
  int unsigned     kill_way_now[         2];

  function automatic int ic_find(longint unsigned line);
    int unsigned set = line & 63;
    for (int w = 0; w < IcacheWays; w++) begin
      if (ic_valid[set][w] && ic_line[set][w] == line) return w;
    end
    return -1;
  endfunction

  function automatic void ic_remove(int unsigned set, int unsigned way, int unsigned kind);
    if (!ic_valid[set][way]) return;
    line_version[ic_line[set][way]] = version_of(ic_line[set][way] << 6) + 1;
    ic_valid[set][way] = 0;
    kill_now[kind] = 1;
    kill_set_now[kind] = set;
    kill_way_now[kind] = way;
  endfunction

  // Installs a line if needed; fails when that needs an eviction and this
  // cycle's eviction kill is taken.
  function automatic bit ic_ensure(longint unsigned line, output int unsigned way);
    int found = ic_find(line);
    int unsigned set = line & 63;
    int free = -1;
    if (found >= 0) begin
      way = found;
      return 1;
    end
    for (int w = 0; w < IcacheWays; w++) if (!ic_valid[set][w] && free < 0) free = w;
    if (free < 0) begin
      if (kill_now[0]) return 0;
      free = $urandom() % IcacheWays;
      ic_remove(set, free, 0);
    end
    ic_valid[set][free] = 1;
    ic_line[set][free] = line;
    way = free;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Micro-op cache model: what the arrays hold after every cycle
  // ---------------------------------------------------------------------------
  localparam int unsigned Rows = 64;

  typedef struct {
    bit          valid[UcWays];
    uc_tag_t     tag[UcWays];
    int unsigned owner_way[UcWays];
    bit          next_valid[UcWays];
    int unsigned next_way[UcWays];
    uc_line_t    data[UcWays];
    longint      stamp[UcWays];
  } row_t;

  row_t        rows         [Rows];
  int unsigned tag_wait = 0;
  int unsigned wr_wait = 0;
  bit          rsp_due = 0;
  int unsigned rsp_row;

  // the I-cache set of a window's line is paddr bits 11:6
  function automatic int unsigned row_set(int unsigned row, uc_tag_t tag);
    return {tag.ptag[0], 5'(row >> 1)};
  endfunction

  function automatic int unsigned row_of(uc_index_t index);
    return {index.row, index.bank};
  endfunction

  // ---------------------------------------------------------------------------
  // Provenance: parcels delivered in cacheable blocks since the last fence.i or disable
  // ---------------------------------------------------------------------------
  int unsigned epoch = 0;
  int unsigned seen_epoch[longint unsigned];

  function automatic longint unsigned prov_key(longint unsigned pa);
    return {pa[47:0], 16'(version_of(pa))};
  endfunction

  // ---------------------------------------------------------------------------
  // Block stream
  // ---------------------------------------------------------------------------
  typedef struct {
    ftq_ptr_t        ptr;
    pd_fill_t        fill;
    uop_t            uops[$];
    int unsigned     insns;
    int unsigned     delay;
    longint unsigned line_lo;
    longint unsigned line_hi;
  } block_t;

  block_t          taps                  [             $];
  uop_t            decode_q              [             $];
  bit              decode_new            [             $];
  ftq_ptr_t        next_ptr;
  bit              prev_valid;
  longint unsigned prev_end;
  longint unsigned prev_exit;
  longint unsigned hot                   [     HotStarts];
  // address of each block's first micro-op, and the first decoder write of
  // the latest cycle that had one
  longint unsigned block_first_pc        [     ftq_ptr_t];
  uop_t            last_wr_first;

  // stimulus knobs
  int unsigned     gen_pct = 60;
  int unsigned     seq_pct = 70;
  int unsigned     stall_pct = 20;
  int unsigned     grant_pct = 60;
  int unsigned     touch_pct = 10;
  int unsigned     inval_permille = 10;
  int unsigned     fault_pct = 3;
  int unsigned     fence_permille = 2;
  int unsigned     redirect_permille = 3;
  int unsigned     squash_permille = 3;
  int unsigned     disable_permille = 1;

  // counters
  int unsigned     blocks_sent = 0;
  int unsigned     lines_written = 0;
  int unsigned     ways_invalidated = 0;
  int unsigned     max_lines_seen = 0;
  int unsigned     kinds_checked = 0;
  int unsigned     kind_lines = 0;
  int unsigned     kind_seen             [1<<BrTypeWidth];

  // Builds a block from its virtual start, length in parcels and entry parcel.
  // Returns 0 when its lines cannot be installed this cycle.
  function automatic bit make_block(longint unsigned start, int unsigned len, bit entry,
                                    bit allow_fault, output block_t b);
    longint unsigned pa_start = va_to_pa(start);
    longint unsigned end_va = start + 2 * len;
    longint unsigned a = start + 2 * entry;
    int unsigned     p = (start >> 1) & 15;
    bit              need_hi = p + len >= 16;
    int unsigned     way_lo;
    int unsigned     way_hi;
    bit              crosses = 0;
    bit              fault = allow_fault && ($urandom() % 100) < fault_pct;
    int unsigned     fault_at = $urandom() % 16;
    b.line_lo = pa_start >> 6;
    b.line_hi = va_to_pa((start & ~64'h1F) + 32) >> 6;
    if (!ic_ensure(b.line_lo, way_lo)) return 0;
    way_hi = way_lo;
    if (need_hi && !ic_ensure(b.line_hi, way_hi)) return 0;
    b.ptr = next_ptr;
    block_first_pc[next_ptr] = a;
    b.uops.delete();
    b.insns = 0;
    while (a < end_va) begin
      int unsigned size;
      bit crack;
      longint unsigned pa = va_to_pa(a);
      truth_insn(pa, size, crack);
      if (size == 2 && ((a + 2) >> 12) != (a >> 12)) crosses = 1;
      for (int half = 0; half < (crack ? 2 : 1); half++) begin
        uc_uop_t u = truth_uop(pa, half[0]);
        uop_t full;
        full = '0;
        full.pc = Xlen'(a);
        full.ftq = next_ptr;
        full.offset = BlockOffsetWidth'((a - start) >> 1);
        full.rvc = u.rvc;
        full.insn = u.insn;
        full.uclass = u.uclass;
        full.fn = u.fn;
        full.funct3 = u.insn[14:12];
        full.funct7 = u.insn[31:25];
        full.word = u.word;
        full.rd = u.rd;
        full.rs1 = u.rs1;
        full.rs2 = u.rs2;
        full.rs3 = u.rs3;
        full.imm = u.imm;
        full.crack_idx = u.crack_idx;
        full.crack_last = u.crack_last;
        full.pred_taken = $urandom() % 2;
        full.block_end = $urandom() % 2;
        if (fault && b.insns == fault_at) begin
          full.uclass = UcFault;
          full.fault  = FaultPage;
        end
        b.uops.push_back(full);
        if (fault && b.insns == fault_at) break;
      end
      b.insns++;
      a += 2 * size;
      if (fault && b.insns > fault_at) break;
    end
    b.fill = '0;
    b.fill.ptr = next_ptr;
    b.fill.start = VaddrWidth'(start);
    b.fill.paddr = PaddrWidth'(pa_start);
    b.fill.ppn_next = PpnWidth'(va_to_pa(((start >> 12) + 1) << 12) >> 12);
    b.fill.entry_parcel = entry;
    b.fill.exit_parcels = 6'((a - start) >> 1);
    b.fill.count = BlockUopCntWidth'(b.uops.size());
    b.fill.way_lo = IcacheWayWidth'(way_lo);
    b.fill.way_hi = IcacheWayWidth'(way_hi);
    b.fill.hi_used = need_hi;
    b.fill.cacheable = !crosses && !(fault && b.insns > fault_at);
    prev_valid = 1;
    prev_end = end_va;
    prev_exit = a;
    next_ptr = ftq_inc(next_ptr);
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one line write
  // ---------------------------------------------------------------------------
  function automatic void check_write(uc_fill_wr_t w);
    int unsigned row = row_of(w.index);
    longint unsigned window = {w.tag.ptag, w.index.row, w.index.bank};
    longint unsigned wpa = window << 5;
    int unsigned set = (wpa >> 6) & 63;
    int unsigned p = w.tag.first;
    int unsigned k = 0;
    logic [UcWindowParcels-1:0] starts = '0;
    logic [UcWindowParcels-1:0] cracks = '0;
    logic [UcWindowParcels-1:0][BrTypeWidth-1:0] kinds = '0;
    // instruction starts follow the sizes from the first one
    while (p < w.tag.last_end) begin
      int unsigned size;
      bit crack;
      longint unsigned pa = wpa + 2 * p;
      if (p >= UcWindowParcels) $fatal(1, "line runs past its window (cycle %0d)", cycle);
      truth_insn(pa, size, crack);
      starts[p] = 1;
      cracks[p] = crack;
      kinds[p]  = truth_kind(pa);
      for (int half = 0; half < (crack ? 2 : 1); half++) begin
        uc_uop_t expected = truth_uop(pa, half[0]);
        if (k >= UcLineUops) $fatal(1, "line holds more than eight micro-ops (cycle %0d)", cycle);
        if (w.line[k] !== expected)
          $fatal(
              1,
              "window %h parcel %0d half %0d: wrote %h, expected %h (cycle %0d)",
              wpa,
              p,
              half,
              w.line[k],
              expected,
              cycle
          );
        k++;
      end
      if (!seen_epoch.exists(prov_key(pa)) || seen_epoch[prov_key(pa)] != epoch)
        $fatal(
            1,
            "window %h parcel %0d written without a cacheable block since the last flush (cycle %0d, seen in %0d, now %0d)",
            wpa,
            p,
            cycle,
            seen_epoch.exists(
                prov_key(pa)
            ) ? int'(seen_epoch[prov_key(
                pa
            )]) : -1,
            epoch
        );
      p += size;
    end
    if (p != w.tag.last_end)
      $fatal(
          1,
          "window %h: last_end %0d is inside an instruction (cycle %0d)",
          wpa,
          w.tag.last_end,
          cycle
      );
    if (starts != w.tag.starts || cracks != w.tag.cracks)
      $fatal(
          1,
          "window %h: starts %h cracks %h, expected %h %h (cycle %0d)",
          wpa,
          w.tag.starts,
          w.tag.cracks,
          starts,
          cracks,
          cycle
      );

    if (kinds != w.tag.kinds)
      $fatal(
          1,
          "window %h first %0d end %0d: kinds %h, expected %h (cycle %0d)",
          wpa,
          w.tag.first,
          w.tag.last_end,
          w.tag.kinds,
          kinds,
          cycle
      );
    kinds_checked++;
    if (uc_cti_mask(w.tag) != '0) kind_lines++;
    for (int q = 0; q < UcWindowParcels; q++) kind_seen[kinds[q]]++;

    // inclusion: the owner way holds the window's line, and the next way the
    // line a last instruction straddles into
    if (!ic_valid[set][w.owner_way] || ic_line[set][w.owner_way] != (wpa >> 6))
      $fatal(
          1,
          "window %h written with owner way %0d that no longer holds its line (cycle %0d)",
          wpa,
          w.owner_way,
          cycle
      );
    if (w.tag.last_end > UcWindowParcels && w.index.bank) begin
      if (!w.next_valid)
        $fatal(1, "straddle into the next line without next_way (cycle %0d)", cycle);
      if (!ic_valid[set+1][w.next_way] || ic_line[set+1][w.next_way] != (wpa >> 6) + 1)
        $fatal(
            1,
            "window %h: next way %0d does not hold the next line (cycle %0d)",
            wpa,
            w.next_way,
            cycle
        );
    end else if (w.next_valid) begin
      $fatal(1, "next_valid without a straddle into the next line (cycle %0d)", cycle);
    end
    if (rows[row].valid[w.way]) $fatal(1, "write into valid way %0d (cycle %0d)", w.way, cycle);
  endfunction

  function automatic bit killed_now(uc_fill_wr_t w);
    int unsigned set = {w.tag.ptag[0], w.index.row};
    for (int k = 0; k < 2; k++) begin
      if (kill_now[k] && kill_set_now[k] == set && kill_way_now[k] == w.owner_way) return 1;
      if (kill_now[k] && w.next_valid && kill_set_now[k] == set + 1 && kill_way_now[k] == w.next_way)
        return 1;
    end
    return 0;
  endfunction

  // No window holds more than three lines or two lines that overlap.
  function automatic void check_row(int unsigned row);
    for (int a = 0; a < UcWays; a++) begin
      int n = 0;
      if (!rows[row].valid[a]) continue;
      for (int b = 0; b < UcWays; b++) begin
        if (!rows[row].valid[b] || rows[row].tag[b].ptag != rows[row].tag[a].ptag) continue;
        n++;
        if (a != b && rows[row].tag[a].first < rows[row].tag[b].last_end &&
            rows[row].tag[b].first < rows[row].tag[a].last_end)
          $fatal(1, "row %0d ways %0d and %0d overlap (cycle %0d)", row, a, b, cycle);
      end
      if (n > UcMaxWindowLines)
        $fatal(1, "row %0d holds %0d lines of one window (cycle %0d)", row, n, cycle);
      if (n > max_lines_seen) max_lines_seen = n;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of one window fill on a row, from the placement rules
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned first;
    int unsigned last_end;
    logic [UcWindowParcels-1:0] starts;
    logic [UcWindowParcels-1:0] cracks;
    logic [UcWindowParcels-1:0][BrTypeWidth-1:0] kinds;
  } span_t;

  function automatic bit spans_overlap(span_t a, span_t b);
    return a.first < b.last_end && b.first < a.last_end;
  endfunction

  function automatic int unsigned uops_at(span_t s, int unsigned p);
    return s.starts[p] ? (s.cracks[p] ? 2 : 1) : 0;
  endfunction

  function automatic span_t cut_span(span_t s, int unsigned lo, int unsigned hi);
    span_t r;
    r.first = lo;
    r.last_end = hi;
    r.starts = '0;
    r.cracks = '0;
    r.kinds = '0;
    for (int p = lo; p < hi && p < UcWindowParcels; p++) begin
      r.starts[p] = s.starts[p];
      r.cracks[p] = s.cracks[p];
      r.kinds[p]  = s.kinds[p];
    end
    return r;
  endfunction

  function automatic row_t ref_fill(row_t prior, longint unsigned ptag, span_t fill, longint now);
    row_t        result = prior;
    bit          line               [UcWays];
    bit          gone               [UcWays];
    int          group              [UcWays];
    int unsigned lo = fill.first;
    int unsigned hi = fill.last_end;
    span_t       pieces             [     $];
    int unsigned kept;
    bit          changed;
    for (int w = 0; w < UcWays; w++) begin
      line[w]  = prior.valid[w] && prior.tag[w].ptag == ptag;
      gone[w]  = 0;
      group[w] = w;
    end
    // chains: lines joined end to start
    do begin
      changed = 0;
      for (int a = 0; a < UcWays; a++) begin
        for (int b = 0; b < UcWays; b++) begin
          if (line[a] && line[b] && prior.tag[a].last_end == prior.tag[b].first &&
              group[a] != group[b]) begin
            int g = group[a] < group[b] ? group[a] : group[b];
            int old_a = group[a];
            int old_b = group[b];
            for (int c = 0; c < UcWays; c++)
            if (group[c] == old_a || group[c] == old_b) group[c] = g;
            changed = 1;
          end
        end
      end
    end while (changed);
    // a chain with a line that disagrees on the starts goes
    for (int w = 0; w < UcWays; w++) begin
      span_t s;
      s.first = prior.tag[w].first;
      s.last_end = prior.tag[w].last_end;
      s.starts = prior.tag[w].starts;
      if (line[w] && spans_overlap(s, fill)) begin
        int unsigned olo = s.first > fill.first ? s.first : fill.first;
        int unsigned ohi = s.last_end < fill.last_end ? s.last_end : fill.last_end;
        for (int p = olo; p < ohi && p < UcWindowParcels; p++) begin
          if (s.starts[p] != fill.starts[p]) begin
            for (int c = 0; c < UcWays; c++) if (line[c] && group[c] == group[w]) gone[c] = 1;
          end
        end
      end
    end
    // what the kept lines hold is not written again
    for (int round = 0; round < UcWays; round++) begin
      for (int w = 0; w < UcWays; w++) begin
        if (line[w] && !gone[w] && prior.tag[w].first <= lo && lo < prior.tag[w].last_end)
          lo = prior.tag[w].last_end;
      end
    end
    for (int round = 0; round < UcWays; round++) begin
      for (int w = 0; w < UcWays; w++) begin
        if (line[w] && !gone[w] && lo < hi && prior.tag[w].first < hi &&
            hi <= prior.tag[w].last_end)
          hi = prior.tag[w].first;
      end
    end
    if (lo >= hi) return prior;
    // a chain inside what is left is written again with the fill
    for (int w = 0; w < UcWays; w++) begin
      if (line[w] && !gone[w] && prior.tag[w].first < hi && lo < prior.tag[w].last_end) begin
        for (int c = 0; c < UcWays; c++) if (line[c] && group[c] == group[w]) gone[c] = 1;
      end
    end
    // lines of up to eight micro-ops, cut between instructions
    begin
      int unsigned from = lo;
      int unsigned count = 0;
      for (int p = lo; p < hi && p < UcWindowParcels; p++) begin
        if (fill.starts[p] && count + uops_at(fill, p) > UcLineUops) begin
          pieces.push_back(cut_span(fill, from, p));
          from  = p;
          count = 0;
        end
        count += uops_at(fill, p);
      end
      pieces.push_back(cut_span(fill, from, hi));
    end
    // the least recently used chains go past three lines
    forever begin
      longint newest            [UcWays];
      int     oldest_group = -1;
      longint oldest_stamp = 0;
      kept = 0;
      for (int w = 0; w < UcWays; w++) if (line[w] && !gone[w]) kept++;
      if (kept + pieces.size() <= UcMaxWindowLines) break;
      for (int w = 0; w < UcWays; w++) newest[w] = -1;
      for (int w = 0; w < UcWays; w++) begin
        if (line[w] && !gone[w] && prior.stamp[w] > newest[group[w]])
          newest[group[w]] = prior.stamp[w];
      end
      for (int g = 0; g < UcWays; g++) begin
        if (newest[g] >= 0 && (oldest_group < 0 || newest[g] < oldest_stamp)) begin
          oldest_group = g;
          oldest_stamp = newest[g];
        end
      end
      for (int w = 0; w < UcWays; w++) if (line[w] && group[w] == oldest_group) gone[w] = 1;
    end
    for (int w = 0; w < UcWays; w++) if (gone[w]) result.valid[w] = 0;
    // free ways in index order, then the least recently used other way
    foreach (pieces[j]) begin
      int way = -1;
      for (int w = 0; w < UcWays; w++) if (!result.valid[w] && way < 0) way = w;
      if (way < 0) begin
        for (int w = 0; w < UcWays; w++) begin
          if (line[w] && !gone[w]) continue;
          if (way < 0 || result.stamp[w] < result.stamp[way]) way = w;
        end
      end
      result.valid[way] = 1;
      result.tag[way].ptag = UcTagWidth'(ptag);
      result.tag[way].first = UcParcelWidth'(pieces[j].first);
      result.tag[way].last_end = UcEndWidth'(pieces[j].last_end);
      result.tag[way].starts = pieces[j].starts;
      result.tag[way].cracks = pieces[j].cracks;
      result.tag[way].kinds = pieces[j].kinds;
      result.stamp[way] = now + j;
      line[way] = 0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of stimulus and of the array model
  // ---------------------------------------------------------------------------
  bit                           do_fence;
  bit                           do_redirect;
  bit                           do_squash;
  ftq_ptr_t                     squash_keep;
  bit                           do_disable;
  bit                           gen_block;
  longint unsigned              gen_start;
  int unsigned                  gen_len;
  bit                           gen_entry;
  bit                           gen_fault_ok = 1;
  bit                           directed = 0;
  bit                           trace = 0;
  bit                           dir_touch = 0;
  bit                           grant_hold = 0;
  int unsigned                  dir_touch_row;
  logic            [UcWays-1:0] dir_touch_ways;

  function automatic void drop_younger(ftq_ptr_t keep, bit all);
    block_t kept_taps[$];
    uop_t   kept_uops[$];
    bit     kept_new [$];
    foreach (taps[i]) if (!all && !ftq_younger(taps[i].ptr, keep)) kept_taps.push_back(taps[i]);
    foreach (decode_q[i]) begin
      if (!all && !ftq_younger(decode_q[i].ftq, keep)) begin
        kept_uops.push_back(decode_q[i]);
        kept_new.push_back(decode_new[i]);
      end
    end
    taps = kept_taps;
    decode_q = kept_uops;
    decode_new = kept_new;
  endfunction

  event stepped;

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(stepped);
  endtask

  // The bench's whole cycle runs in one process after each falling edge, and
  // the sequences only set its knobs between rising edges.
  task automatic step();
    bit tag_grant;
    bit wr_grant;
    bit flush;
    bit restart;
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog");
    kill_now = '{0, 0};
    pd_fill_valid_i = 0;
    pd_fill_i = '0;
    uop_wr_valid_i = '0;
    uop_wr_i = '0;
    squash_i = '0;
    fencei_i = 0;
    touch_i = '0;
    tag_req_ready_i = 0;
    wr_ready_i = 0;

    // Redirects and fences. Every one restarts the block stream, but only
    // fence.i and a disable clear what the fill unit has collected.
    flush = do_fence || do_disable;
    restart = flush || do_redirect;
    enable_i = !do_disable;
    fencei_i = do_fence;
    if (do_redirect) begin
      squash_i.valid = 1;
      squash_i.all = 1;
      squash_i.keep_ptr = ftq_dec(next_ptr);
    end else if (do_squash) begin
      squash_i.valid = 1;
      squash_i.keep_ptr = squash_keep;
      drop_younger(squash_keep, 0);
      next_ptr   = ftq_inc(squash_keep);
      prev_valid = 0;
    end
    if (restart) begin
      if (trace)
        $display(
            "cycle %0d flush fence %b redirect %b disable %b",
            cycle,
            do_fence,
            do_redirect,
            do_disable
        );
      drop_younger('0, 1);
      prev_valid = 0;
    end

    // random invalidation
    if (!directed && ($urandom() % 1000) < inval_permille) begin
      int unsigned set = $urandom() % IcacheSets;
      int unsigned way = $urandom() % IcacheWays;
      if (ic_valid[set][way]) ic_remove(set, way, 1);
    end

    // a block read from the cache; its record arrives after S1 and S2
    if (trace && gen_block)
      $display("cycle %0d gen %h len %0d flush %b", cycle, gen_start, gen_len, restart);
    if (gen_block && !restart) begin
      block_t b;
      if (make_block(gen_start, gen_len, gen_entry, gen_fault_ok, b)) begin
        b.delay = directed ? 0 : $urandom() % 3;
        taps.push_back(b);
        blocks_sent++;
      end
    end

    // kills while a block waits before its record: predecode drops it
    foreach (taps[i]) begin
      for (int k = 0; k < 2; k++) begin
        if (kill_now[k] && !(i == 0 && taps[0].delay == 0)) begin
          if ((taps[i].line_lo & 63) == kill_set_now[k] && taps[i].fill.way_lo == kill_way_now[k])
            taps[i].fill.cacheable = 0;
          if (taps[i].fill.hi_used && (taps[i].line_hi & 63) == kill_set_now[k] &&
              taps[i].fill.way_hi == kill_way_now[k])
            taps[i].fill.cacheable = 0;
        end
      end
    end

    // decoder writes of earlier records, up to eight micro-ops and six instructions
    for (int i = 0; i < decode_new.size(); i++) decode_new[i] = 0;
    if (($urandom() % 100) >= stall_pct) begin
      int lane = 0;
      int insns = 0;
      while (decode_q.size() > 0 && !decode_new[0] && lane < DecodeWriteWidth) begin
        if (decode_q[0].crack_idx == 0) begin
          if (insns == DecodeWidth) break;
          if (decode_q[0].crack_last == 0 && lane == DecodeWriteWidth - 1) break;
          insns++;
        end
        uop_wr_valid_i[lane] = 1;
        uop_wr_i[lane].uop   = decode_q.pop_front();
        if (lane == 0) last_wr_first = uop_wr_i[lane].uop;
        void'(decode_new.pop_front());
        lane++;
      end
    end

    // records, in order
    if (taps.size() > 0 && taps[0].delay == 0) begin
      block_t b = taps.pop_front();
      pd_fill_valid_i = 1;
      pd_fill_i = b.fill;
      if (trace)
        $display(
            "cycle %0d tap ptr %h pa %h exit %0d count %0d cacheable %b ways %0d %0d hi %b",
            cycle,
            b.fill.ptr,
            b.fill.paddr,
            b.fill.exit_parcels,
            b.fill.count,
            b.fill.cacheable,
            b.fill.way_lo,
            b.fill.way_hi,
            b.fill.hi_used
        );
      if (b.fill.cacheable) begin
        foreach (b.uops[i]) seen_epoch[prov_key(va_to_pa(b.uops[i].pc))] = epoch;
      end
      foreach (b.uops[i]) begin
        decode_q.push_back(b.uops[i]);
        decode_new.push_back(1);
      end
    end
    foreach (taps[i]) if (taps[i].delay > 0) taps[i].delay--;

    if (trace && (kill_now[0] || kill_now[1]))
      $display(
          "cycle %0d kill %b %b set %0d %0d way %0d %0d",
          cycle,
          kill_now[0],
          kill_now[1],
          kill_set_now[0],
          kill_set_now[1],
          kill_way_now[0],
          kill_way_now[1]
      );
    kill_valid_i = {kill_now[1], kill_now[0]};
    kill_set_i[0] = IcacheSetWidth'(kill_set_now[0]);
    kill_set_i[1] = IcacheSetWidth'(kill_set_now[1]);
    kill_way_i[0] = IcacheWayWidth'(kill_way_now[0]);
    kill_way_i[1] = IcacheWayWidth'(kill_way_now[1]);

    // tag read response for last cycle's grant
    tag_rsp_valid_i = rsp_due;
    tag_rsp_i = '0;
    if (rsp_due) begin
      for (int w = 0; w < UcWays; w++) begin
        tag_rsp_i.valid[w] = rows[rsp_row].valid[w];
        tag_rsp_i.tags[w]  = rows[rsp_row].tag[w];
      end
    end

    if (dir_touch) begin
      touch_i[dir_touch_row&1].valid = 1;
      touch_i[dir_touch_row&1].index = '{bank: dir_touch_row[0], row: 5'(dir_touch_row >> 1)};
      touch_i[dir_touch_row&1].ways = dir_touch_ways;
      dir_touch = 0;
    end

    // fast-path reads touch valid lines
    if (!directed && ($urandom() % 100) < touch_pct) begin
      int unsigned row = $urandom() % Rows;
      touch_i[row&1].valid = 1;
      touch_i[row&1].index = '{bank: row[0], row: 5'(row >> 1)};
      for (int w = 0; w < UcWays; w++)
      touch_i[row&1].ways[w] = rows[row].valid[w] && $urandom() % 2;
    end

    // grants
    #1;
    tag_grant = 0;
    wr_grant  = 0;
    if (tag_req_valid_o && !grant_hold) begin
      tag_wait++;
      tag_grant = tag_wait > GrantLimit || ($urandom() % 100) < grant_pct;
    end
    if (wr_valid_o && !tag_grant && enable_i && !grant_hold) begin
      wr_wait++;
      wr_grant = wr_wait > GrantLimit || ($urandom() % 100) < grant_pct;
    end
    tag_req_ready_i = tag_grant;
    wr_ready_i = wr_grant;
    if (tag_grant) tag_wait = 0;
    if (wr_grant) wr_wait = 0;
    #1;

    // array model: invalidation, then the write, then kills and clears
    rsp_due = tag_grant;
    rsp_row = row_of(tag_req_o);
    if (inv_valid_o) begin
      int unsigned row = row_of(inv_o.index);
      for (int w = 0; w < UcWays; w++) begin
        if (inv_o.ways[w]) begin
          ways_invalidated += rows[row].valid[w];
          rows[row].valid[w] = 0;
        end
      end
    end
    if (trace && inv_valid_o)
      $display("cycle %0d inv row %0d ways %b", cycle, row_of(inv_o.index), inv_o.ways);
    if (trace && wr_grant)
      $display(
          "cycle %0d write row %0d way %0d first %0d end %0d starts %h",
          cycle,
          row_of(
              wr_o.index
          ),
          wr_o.way,
          wr_o.tag.first,
          wr_o.tag.last_end,
          wr_o.tag.starts
      );
    if (wr_grant) begin
      int unsigned row = row_of(wr_o.index);
      // a kill of the line in the same cycle beats the write, so the model
      // clears it below and its contents do not matter
      if (!killed_now(wr_o)) check_write(wr_o);
      rows[row].valid[wr_o.way] = 1;
      rows[row].tag[wr_o.way] = wr_o.tag;
      rows[row].owner_way[wr_o.way] = wr_o.owner_way;
      rows[row].next_valid[wr_o.way] = wr_o.next_valid;
      rows[row].next_way[wr_o.way] = wr_o.next_way;
      rows[row].data[wr_o.way] = wr_o.line;
      rows[row].stamp[wr_o.way] = cycle;
      lines_written++;
    end
    for (int t = 0; t < 2; t++) begin
      if (touch_i[t].valid) begin
        int unsigned row = row_of(touch_i[t].index);
        for (int w = 0; w < UcWays; w++) if (touch_i[t].ways[w]) rows[row].stamp[w] = cycle;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (!kill_now[k]) continue;
      for (int row = 0; row < Rows; row++) begin
        for (int w = 0; w < UcWays; w++) begin
          if (!rows[row].valid[w]) continue;
          if (row_set(
                  row, rows[row].tag[w]
              ) == kill_set_now[k] && rows[row].owner_way[w] == kill_way_now[k])
            rows[row].valid[w] = 0;
          if ((row & 1) && rows[row].next_valid[w] && row_set(
                  row, rows[row].tag[w]
              ) + 1 == kill_set_now[k] && rows[row].next_way[w] == kill_way_now[k])
            rows[row].valid[w] = 0;
        end
      end
    end
    if (fencei_i || !enable_i) begin
      for (int row = 0; row < Rows; row++) for (int w = 0; w < UcWays; w++) rows[row].valid[w] = 0;
    end
    if (wr_grant) check_row(row_of(wr_o.index));
    // A write granted in the cycle of a fence.i is cleared with the rest, so the
    // new epoch starts after this cycle.
    if (flush) epoch++;
    do_fence = 0;
    do_redirect = 0;
    do_squash = 0;
    do_disable = 0;
    gen_block = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_ni = 0;
    enable_i = 1;
    do_fence = 0;
    do_redirect = 0;
    do_squash = 0;
    do_disable = 0;
    gen_block = 0;
    pd_fill_valid_i = 0;
    pd_fill_i = '0;
    uop_wr_valid_i = '0;
    uop_wr_i = '0;
    kill_valid_i = '0;
    kill_set_i = '0;
    kill_way_i = '0;
    fencei_i = 0;
    squash_i = '0;
    tag_req_ready_i = 0;
    tag_rsp_valid_i = 0;
    tag_rsp_i = '0;
    wr_ready_i = 0;
    touch_i = '0;
    rsp_due = 0;
    taps.delete();
    decode_q.delete();
    decode_new.delete();
    for (int row = 0; row < Rows; row++) begin
      for (int w = 0; w < UcWays; w++) begin
        rows[row].valid[w] = 0;
        rows[row].stamp[w] = 0;
      end
    end
    tag_wait = 0;
    wr_wait  = 0;
    epoch++;
    prev_valid = 0;
    repeat (3) @(negedge clk_i);
    #4 rst_ni = 1;
  endtask

  function automatic void pick_block();
    longint unsigned va_end = VaBase + Pages * 4096;
    if (prev_valid && ($urandom() % 100) < seq_pct && prev_end + 32 <= va_end) begin
      gen_start = prev_end;
      gen_entry = prev_exit > prev_end;
    end else begin
      gen_start = ($urandom() % 100) < 80 ? hot[$urandom() % HotStarts]
                                          : VaBase + 2 * ($urandom() % (Pages * 2048 - 16));
      gen_entry = 0;
    end
    gen_len   = 1 + $urandom() % 16;
    gen_block = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases: one block at a time, each fill checked against the rules
  // ---------------------------------------------------------------------------
  longint unsigned dir_base;

  function automatic void set_layout(longint unsigned pa_window, string shape);
    layout_t l;
    for (int p = 0; p < UcWindowParcels; p++) begin
      l.size[p]  = (shape.len() > p && (shape[p] == "4" || shape[p] == "A")) ? 2 : 1;
      l.crack[p] = shape.len() > p && shape[p] == "A";
    end
    layout[pa_window] = l;
  endfunction

  typedef struct {
    longint unsigned va;
    int unsigned     len;
    bit              fence;
    bit              touch;
  } case_t;

  // Sends one block inside one window and checks the row afterwards. A fence
  // first empties the cache, and a touch first reads the row's line at parcel 0.
  task automatic directed_block(case_t c);
    longint unsigned pa = va_to_pa(c.va);
    int unsigned     row = (pa >> 5) & 63;
    longint unsigned ptag = pa >> 11;
    row_t            expected;
    span_t           fill;
    longint unsigned a = c.va;
    if (c.fence || c.touch) begin
      do_fence = c.fence;
      dir_touch = c.touch;
      dir_touch_row = row;
      dir_touch_ways = '0;
      for (int w = 0; w < UcWays; w++) begin
        if (rows[row].valid[w] && rows[row].tag[w].first == 0) dir_touch_ways[w] = 1;
      end
      wait_cycles(1);
    end
    fill.first  = (a >> 1) & 15;
    fill.starts = '0;
    fill.cracks = '0;
    fill.kinds  = '0;
    while (a < c.va + 2 * c.len) begin
      int unsigned size;
      bit crack;
      truth_insn(va_to_pa(a), size, crack);
      fill.starts[(a>>1)&15] = 1;
      fill.cracks[(a>>1)&15] = crack;
      fill.kinds[(a>>1)&15]  = truth_kind(va_to_pa(a));
      a += 2 * size;
    end
    fill.last_end = fill.first + ((a - c.va) >> 1);
    expected = ref_fill(rows[row], ptag, fill, cycle + 1);
    gen_start = c.va;
    gen_len = c.len;
    gen_entry = 0;
    gen_block = 1;
    gen_fault_ok = 0;
    wait_cycles(1 + SettleCycles);
    for (int w = 0; w < UcWays; w++) begin
      if (rows[row].valid[w] != expected.valid[w] ||
          (expected.valid[w] && rows[row].tag[w] != expected.tag[w]))
        $fatal(
            1,
            "directed block %h+%0d: row %0d way %0d holds %b %p, expected %b %p",
            c.va,
            c.len,
            row,
            w,
            rows[row].valid[w],
            rows[row].tag[w],
            expected.valid[w],
            expected.tag[w]
        );
    end
    gen_fault_ok = 1;
  endtask

  // Lines of the window at va, as ways of its row whose tag matches
  function automatic int unsigned window_lines(longint unsigned va, int unsigned first,
                                               int unsigned last_end);
    longint unsigned pa = va_to_pa(va);
    int unsigned     row = (pa >> 5) & 63;
    int unsigned     n = 0;
    for (int w = 0; w < UcWays; w++) begin
      if (rows[row].valid[w] && rows[row].tag[w].ptag == UcTagWidth'(pa >> 11) &&
          rows[row].tag[w].first == first && rows[row].tag[w].last_end == last_end)
        n++;
    end
    return n;
  endfunction

  task automatic send_block(longint unsigned va, int unsigned len);
    gen_start = va;
    gen_len   = len;
    gen_entry = 0;
    gen_block = 1;
    wait_cycles(1);
  endtask

  // Lines of the window at va, whatever their range
  function automatic int unsigned window_all_lines(longint unsigned va);
    longint unsigned pa = va_to_pa(va);
    int unsigned     row = (pa >> 5) & 63;
    int unsigned     n = 0;
    for (int w = 0; w < UcWays; w++) begin
      if (rows[row].valid[w] && rows[row].tag[w].ptag == UcTagWidth'(pa >> 11)) n++;
    end
    return n;
  endfunction

  // The rule for a window that writes refused for room would have continued:
  // it is kept and written when the first refused micro-op starts its block or
  // belongs to a block that the squash of the refusal's cycle drops. Otherwise
  // the window is cut inside a block and dropped.
  function automatic bit refusal_keeps_window(uop_t first_refused, bit squash, ftq_ptr_t keep);
    bit starts_block;
    bit squashed;
    starts_block = !first_refused.crack_idx && block_first_pc.exists(first_refused.ftq) &&
        block_first_pc[first_refused.ftq] == longint'(first_refused.pc);
    squashed = squash && ftq_younger(first_refused.ftq, keep);
    return starts_block || squashed;
  endfunction

  // The ring is filled to 24 micro-ops while the writer gets no grant. Block X
  // of compressed instructions starts a window and still fits, and the next
  // cycle of writes finds no room and is refused. At a block boundary X has
  // four instructions and block Y falls through from it one cycle later. Inside
  // a block X has eight, written as six and two. The squash comes in the cycle
  // of the refusal and keeps X at the boundary or the block before X inside it.
  task automatic directed_refusal(bit mid_block, bit squash);
    longint unsigned       base = VaBase + 4096 * 3 + 1024;
    string                 name;
    ftq_ptr_t              x_ptr;
    ftq_ptr_t              keep;
    uop_t                  refused;
    bit                    kept;
    int unsigned           cut_at;
    int unsigned           lines;
    logic            [5:0] held;
    if (mid_block) name = "refusal inside a block";
    else name = "refusal at the end of a block";
    if (squash) name = {name, " with a squash"};
    set_layout(va_to_pa(base) >> 5, "1111111111111111");
    set_layout(va_to_pa(base + 64) >> 5, "1111111111111111");
    set_layout(va_to_pa(base + 128) >> 5, "1111111111111111");
    do_fence = 1;
    wait_cycles(1);
    gen_fault_ok = 0;
    grant_hold   = 1;
    send_block(base, 16);
    while (decode_q.size() > 0) wait_cycles(1);
    send_block(base + 64, 8);
    while (decode_q.size() > 0) wait_cycles(1);
    wait_cycles(2);
    held = dut.u_collect.tail_q - dut.u_collect.head;
    if (dut.u_collect.room !== 1'b1 || held != 24)
      $fatal(1, "%s: ring holds %0d micro-ops before X, expected 24", name, held);
    x_ptr = next_ptr;
    if (mid_block) begin
      send_block(base + 128, 8);
      wait_cycles(1);
    end else begin
      send_block(base + 128, 4);
      send_block(base + 136, 4);
    end
    wait_cycles(1);
    // the refused writes are registered at the next edge and scanned with the squash
    refused = last_wr_first;
    keep = mid_block ? ftq_dec(x_ptr) : x_ptr;
    kept = refusal_keeps_window(refused, squash, keep);
    cut_at = (refused.pc >> 1) & 15;
    do_squash = squash;
    squash_keep = keep;
    wait_cycles(1);
    if (dut.u_collect.room !== 1'b0 || dut.u_collect.cut_short !== 1'b1)
      $fatal(1, "%s: the writes were not refused as a cut (room %b)", name, dut.u_collect.room);
    grant_hold = 0;
    wait_cycles(SettleCycles);
    lines = window_lines(base + 128, 0, cut_at);
    if (lines != (kept ? 1 : 0) || window_all_lines(base + 128) != lines)
      $fatal(
          1,
          "%s: X's window has %0d lines, %0d of them [0, %0d), expected %0d",
          name,
          window_all_lines(
              base + 128
          ),
          lines,
          cut_at,
          kept ? 1 : 0
      );
    if (window_lines(base, 0, 16) + window_lines(base + 64, 0, 8) == 0)
      $fatal(1, "%s: the windows that filled the ring were not written", name);
    gen_fault_ok = 1;
  endtask

  // Window A has 32-bit instructions at every parcel, so entering at an odd
  // parcel decodes another stream. Window B is all compressed, and window C
  // holds 15 compressed instructions and an AMO at parcel 15.
  task automatic directed_cases();
    longint unsigned a = dir_base;
    longint unsigned b = dir_base + 32;
    longint unsigned c = dir_base + 96;
    case_t           cases             [$];
    directed  = 1;
    grant_pct = 100;
    stall_pct = 0;
    set_layout(va_to_pa(a) >> 5, "4444444444444444");
    set_layout(va_to_pa(b) >> 5, "1111111111111111");
    set_layout(va_to_pa(c) >> 5, "111111111111111A");
    // new chain, append, covered head with a new tail
    cases.push_back('{a, 4, 1, 0});
    cases.push_back('{a + 8, 8, 0, 0});
    cases.push_back('{a, 16, 0, 0});
    // trimmed head, then trimmed tail
    cases.push_back('{a, 6, 1, 0});
    cases.push_back('{a, 16, 0, 0});
    cases.push_back('{a + 16, 8, 1, 0});
    cases.push_back('{a, 16, 0, 0});
    // separate chains, then a fill around a chain in its middle
    cases.push_back('{a, 4, 1, 0});
    cases.push_back('{a + 20, 6, 0, 0});
    cases.push_back('{a + 8, 4, 0, 0});
    cases.push_back('{a, 16, 0, 0});
    cases.push_back('{a + 8, 4, 1, 0});
    cases.push_back('{a, 16, 0, 0});
    // a fill entering at parcel 1 clashes with the chain from parcel 0
    cases.push_back('{a, 8, 1, 0});
    cases.push_back('{a + 2, 8, 0, 0});
    // three chains, the first read again, then a fourth line
    cases.push_back('{b, 2, 1, 0});
    cases.push_back('{b + 8, 2, 0, 0});
    cases.push_back('{b + 16, 2, 0, 0});
    cases.push_back('{b + 24, 4, 0, 1});
    // seventeen micro-ops in three lines, straddling into the next line
    cases.push_back('{c, 16, 1, 0});
    // ten windows in one row of eight ways
    for (int i = 0; i < 10; i++) begin
      longint unsigned va = VaBase + 4096 * (i % (Pages + 1)) + 2048 * (i / (Pages + 1)) + 128;
      set_layout(va_to_pa(va) >> 5, "1111111111111111");
      cases.push_back('{va, 8, i == 0, 0});
    end
    foreach (cases[i]) begin
      if (cases[i].fence) $display("%0t directed case %0d", $time, i);
      directed_block(cases[i]);
    end
    $display("%0t directed refusals for room, with and without a squash", $time);
    directed_refusal(0, 0);
    directed_refusal(0, 1);
    directed_refusal(1, 0);
    directed_refusal(1, 1);
    directed  = 0;
    grant_pct = 60;
    stall_pct = 20;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic random_traffic(int unsigned cycles);
    for (int c = 0; c < cycles; c++) begin
      if (decode_q.size() < 40 && ($urandom() % 100) < gen_pct) pick_block();
      if (($urandom() % 1000) < fence_permille) do_fence = 1;
      if (($urandom() % 1000) < redirect_permille) do_redirect = 1;
      if (($urandom() % 1000) < disable_permille) do_disable = 1;
      if (($urandom() % 1000) < squash_permille && !do_redirect) begin
        do_squash   = 1;
        squash_keep = ftq_dec(ftq_dec(next_ptr));
      end
      wait_cycles(1);
    end
  endtask

  initial begin : cycles
    forever begin
      @(negedge clk_i);
      if (rst_ni) begin
        step();
        ->stepped;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    // virtual pages on scattered physical pages, so a block that crosses a
    // page takes its second window from ppn_next
    for (int p = 0; p <= Pages; p++) page_map[p] = 64'h80 + 64'(3 * p + (p % 2) * 7);
    for (int h = 0; h < HotStarts; h++) hot[h] = VaBase + 2 * ($urandom() % (Pages * 2048 - 16));
    dir_base = VaBase + 4096 * 2 + 512;
    next_ptr = '0;
    reset_all();
    directed_cases();
    $display("%0t random traffic", $time);
    random_traffic(RandomCycles / 2);
    $display("%0t random traffic with a reset in between", $time);
    reset_all();
    inval_permille = 40;
    random_traffic(RandomCycles / 2);
    if (lines_written < 1000) $fatal(1, "only %0d lines written", lines_written);
    if (max_lines_seen < UcMaxWindowLines) $fatal(1, "no window reached three lines");
    if (kind_lines < 100) $fatal(1, "only %0d lines written with a control transfer", kind_lines);
    for (int k = BrCond; k <= BrIndCall; k++) begin
      if (kind_seen[k] == 0) $fatal(1, "no line written with kind %s", br_type_e'(k));
    end
    $display("blocks %0d, lines written %0d, ways invalidated %0d", blocks_sent, lines_written,
             ways_invalidated);
    $display("kinds checked on %0d lines, %0d with a control transfer", kinds_checked, kind_lines);
    $display("TEST PASSED");
    $finish;
  end

endmodule
