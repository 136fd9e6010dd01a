// Unit testbench of the micro-op cache lookup, read stages and arrays
module cu_tb_uc;
  import cu_pkg::*;
  import cu_uc_pkg::*;

  localparam int unsigned RandomCycles = 24000;
  localparam int unsigned WatchdogCycles = 200000;
  // a fill request waits at most this many cycles for the arrays
  localparam int unsigned FillWaitLimit = 7;
  // cycles an allocation may take once the queue is ready
  localparam int unsigned AllocLimit = 12;
  localparam int unsigned Pages = 8;
  localparam int unsigned HotWindows = 10;

  typedef logic [PaddrWidth-1:0] paddr_t;
  typedef logic [VaddrWidth-1:0] vaddr_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                  enable_i;
  logic                                  lookup_valid_i;
  vaddr_t                                lookup_start_i;
  logic                                  steer_valid_i;
  fetch_block_t                          steer_block_i;
  logic                                  steer_fire_i;
  logic                                  steer_load_i;
  steer_cmp_t                            steer_next_i;
  logic                                  p1_fire_i;
  logic            [PageOffsetWidth-1:1] p1_offset_i;
  trans_t                                p2_trans_i;
  logic            [  BlockLenWidth-1:0] p2_len_i;
  logic                                  tags_ready_o;
  logic                                  hit_first_o;
  logic                                  hit_full_o;
  logic                                  fast_valid_i;
  logic                                  fast_ready_o;
  logic                                  cancel_valid_o;
  ftq_ptr_t                              cancel_ptr_o;
  offer_cancel_t                         offer_cancel_i;
  logic                                  p3_choice_valid_i;
  end_choice_t                           p3_choice_i;
  logic                                  final_valid_i;
  ftq_final_t                            final_i;
  squash_t                               squash_i;
  logic                                  alloc_valid_o;
  logic                                  alloc_ready_i;
  ftq_ptr_t                              alloc_next_ptr_i;
  uopq_alloc_t                           alloc_o;
  uop_t            [   MaxBlockUops-1:0] alloc_uops_o;
  logic                                  end_valid_o;
  vaddr_t                                end_pc_o;
  logic                                  end_straddle_o;
  logic                                  early_valid_o;
  early_redirect_t                       early_o;
  logic            [                1:0] kill_valid_i;
  uc_kill_set_t                          kill_set_i;
  uc_kill_way_t                          kill_way_i;
  logic                                  fencei_i;
  logic                                  fill_tag_req_valid_i;
  uc_index_t                             fill_tag_req_i;
  logic                                  fill_tag_req_ready_o;
  logic                                  fill_tag_rsp_valid_o;
  uc_tag_rsp_t                           fill_tag_rsp_o;
  logic                                  fill_inv_valid_i;
  uc_inv_t                               fill_inv_i;
  logic                                  fill_wr_valid_i;
  uc_fill_wr_t                           fill_wr_i;
  logic                                  fill_wr_ready_o;
  uc_touch_t       [                1:0] touch_o;
  logic                                  ev_block_o;

  cu_uc dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .lookup_valid_i      (lookup_valid_i),
      .lookup_start_i      (lookup_start_i),
      .steer_valid_i       (steer_valid_i),
      .steer_block_i       (steer_block_i),
      .steer_fire_i        (steer_fire_i),
      .steer_load_i        (steer_load_i),
      .steer_next_i        (steer_next_i),
      .p1_fire_i           (p1_fire_i),
      .p1_offset_i         (p1_offset_i),
      .p2_trans_i          (p2_trans_i),
      .p2_len_i            (p2_len_i),
      .tags_ready_o        (tags_ready_o),
      .hit_first_o         (hit_first_o),
      .hit_full_o          (hit_full_o),
      .fast_valid_i        (fast_valid_i),
      .fast_ready_o        (fast_ready_o),
      .cancel_valid_o      (cancel_valid_o),
      .cancel_ptr_o        (cancel_ptr_o),
      .offer_cancel_i      (offer_cancel_i),
      .p3_choice_valid_i   (p3_choice_valid_i),
      .p3_choice_i         (p3_choice_i),
      .final_valid_i       (final_valid_i),
      .final_i             (final_i),
      .squash_i            (squash_i),
      .alloc_valid_o       (alloc_valid_o),
      .alloc_ready_i       (alloc_ready_i),
      .alloc_o             (alloc_o),
      .alloc_uops_o        (alloc_uops_o),
      .alloc_next_ptr_i    (alloc_next_ptr_i),
      .end_valid_o         (end_valid_o),
      .end_pc_o            (end_pc_o),
      .end_straddle_o      (end_straddle_o),
      .early_valid_o       (early_valid_o),
      .early_o             (early_o),
      .kill_valid_i        (kill_valid_i),
      .kill_set_i          (kill_set_i),
      .kill_way_i          (kill_way_i),
      .fencei_i            (fencei_i),
      .fill_tag_req_valid_i(fill_tag_req_valid_i),
      .fill_tag_req_i      (fill_tag_req_i),
      .fill_tag_req_ready_o(fill_tag_req_ready_o),
      .fill_tag_rsp_valid_o(fill_tag_rsp_valid_o),
      .fill_tag_rsp_o      (fill_tag_rsp_o),
      .fill_inv_valid_i    (fill_inv_valid_i),
      .fill_inv_i          (fill_inv_i),
      .fill_wr_valid_i     (fill_wr_valid_i),
      .fill_wr_i           (fill_wr_i),
      .fill_wr_ready_o     (fill_wr_ready_o),
      .touch_o             (touch_o),
      .ev_block_o          (ev_block_o)
  );

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned max_errors = 10;
  bit          trace;
  int unsigned trace_from;

  // cover points
  int unsigned cov_append, cov_new_chain, cov_replace, cov_lru_chain, cov_victim, cov_covered;
  int unsigned cov_three, cov_trim, cov_hit_offset[16], cov_hit_cross, cov_hit_17, cov_entry1;
  int unsigned cov_kill_meets_write, cov_fence_meets_write, cov_off_meets_write, cov_wait_grant;
  int unsigned cov_lost_lookup, cov_straddle_kill, cov_owner_kill, cov_bounce, cov_cancel;
  int unsigned cov_multi_line_hit, cov_first_cycle, cov_allocs, cov_resets, cov_tag_reads;
  int unsigned cov_chains_hit, cov_inv_same_way, cov_tags_wait;
  int unsigned cov_hold_ready, cov_hold_hit, cov_hold_tag_read, cov_hold_write;
  int unsigned cov_hold_capture_write, cov_same_pair, cov_p2_offer, cov_p2_held_start;
  int unsigned cov_early_waits;

  // An older slow-path block may still be ahead of the oldest fast block, for a
  // few cycles after that block becomes the oldest.
  ftq_ptr_t older_head;
  int unsigned older_wait;
  bit older_now;
  int unsigned cov_cut_jal, cov_cut_mid, cov_cut_false, cov_cut_none;
  int unsigned cov_steal_wait, cov_preempt, cov_p2_dual, cov_p2_stale, cov_p2_kept;
  int unsigned cov_p2_rows_lost;
  int unsigned cov_p2_changed, cov_p2_dropped, cov_p2_cancelled;

  function automatic void fail(string msg);
    $display("%0t ERROR cycle %0d: %s", $time, cycle, msg);
    errors++;
    if (errors >= max_errors) $fatal(1, "too many mismatches");
  endfunction

  // ---------------------------------------------------------------------------
  // Memory truth. Every physical parcel has the instruction that would start
  // there: its size, cracking and micro-ops, a hash of the address and of the
  // version of its 64-byte line. A line that leaves the I-cache gets a new
  // version, which stands for new bytes. Directed cases may fix the layout.
  // ---------------------------------------------------------------------------
  // Control transfers of a fixed layout, each jumping 64 bytes ahead
  typedef enum int {
    InsnPlain,
    InsnBeq,
    InsnCBeqz,
    InsnJal,
    InsnCall,
    InsnCJ,
    InsnRet
  } insn_kind_e;

  typedef struct {
    int unsigned size[UcWindowParcels];
    bit          crack[UcWindowParcels];
    insn_kind_e  kind[UcWindowParcels];
  } layout_t;

  localparam int unsigned JumpBytes = 64;

  int unsigned     line_version[longint unsigned];
  layout_t         layout      [longint unsigned];
  longint unsigned va_page     [     Pages];
  longint unsigned pa_page     [     Pages];
  int unsigned     hot_window  [HotWindows];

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
    size = (h % 100) < 50 ? 1 : 2;
    crack = size == 2 && ((h >> 8) % 100) < 15;
  endfunction

  function automatic insn_kind_e truth_kind(longint unsigned pa);
    longint unsigned window = pa >> 5;
    if (!layout.exists(window)) return InsnPlain;
    return layout[window].kind[(pa>>1)&15];
  endfunction

  // the type predecode gives the instruction, from its kind alone
  function automatic br_type_e kind_type(insn_kind_e kind);
    case (kind)
      InsnBeq, InsnCBeqz: return BrCond;
      InsnJal, InsnCJ: return BrJump;
      InsnCall: return BrCall;
      InsnRet: return BrRet;
      default: return BrNone;
    endcase
  endfunction

  // Real encodings, so the fast path's prediction check sees plain code: c.addi
  // or c.slli, addi or add, and AMOs that crack. None is a control transfer.
  function automatic uc_uop_t truth_uop(longint unsigned pa, bit half);
    int unsigned            size;
    bit                     crack;
    longint unsigned        h;
    longint unsigned        g;
    logic            [31:0] insn;
    logic            [ 4:0] rd;
    logic            [ 5:0] imm6;
    logic            [ 4:0] funct5;
    uc_uop_t                u;
    truth_insn(pa, size, crack);
    h = mix(pa, version_of(pa), size == 2 ? version_of(pa + 2) : 0, 5);
    g = mix(h, pa, 64'(half) + 3, 5);
    rd = h[4:0];
    imm6 = h[10:5];
    if (size == 1) begin
      // expansions of c.addi and c.slli
      if (h[11]) insn = {{6{imm6[5]}}, imm6, rd, 3'b000, rd, 7'b0010011};
      else insn = {6'b000000, imm6, rd, 3'b001, rd, 7'b0010011};
    end else if (crack) begin
      case (h[14:12])
        3'd0: funct5 = 5'b00000;
        3'd1: funct5 = 5'b00001;
        3'd2: funct5 = 5'b00100;
        3'd3: funct5 = 5'b01100;
        3'd4: funct5 = 5'b01000;
        3'd5: funct5 = 5'b10000;
        3'd6: funct5 = 5'b11000;
        default: funct5 = 5'b11100;
      endcase
      insn = {funct5, h[16:15], h[21:17], h[26:22], 2'b01, h[27], rd, 7'b0101111};
    end else begin
      if (h[11]) insn = {h[31:20], h[36:32], 3'b000, rd, 7'b0010011};
      else insn = {7'b0000000, h[31:27], h[36:32], 3'b000, rd, 7'b0110011};
    end
    u = '0;
    u.parcel = 4'((pa >> 1) & 15);
    u.rvc = size == 1;
    u.insn = insn;
    u.uclass = crack ? UcAmo : UcAlu;
    u.fn = FnAdd;
    u.word = g[40];
    u.rd = '{idx: g[4:0], valid: g[5], fp: 1'b0};
    u.rs1 = '{idx: g[11:7], valid: g[12], fp: 1'b0};
    u.rs2 = '{idx: g[18:14], valid: g[19], fp: 1'b0};
    u.rs3 = '{idx: g[25:21], valid: g[26], fp: g[27]};
    u.imm = g[63:32];
    u.crack_idx = half;
    u.crack_last = !crack || half;
    case (truth_kind(
        pa
    ))
      InsnBeq: begin
        u.insn = {1'b0, 6'd2, 5'd9, 5'd8, 3'b000, 4'd0, 1'b0, 7'b1100011};
        u.uclass = UcBranch;
        u.fn = FnBeq;
        u.imm = JumpBytes;
        u.rd = '0;
      end
      InsnCBeqz: begin
        u.insn = {1'b0, 6'd2, 5'd0, 5'd8, 3'b000, 4'd0, 1'b0, 7'b1100011};
        u.uclass = UcBranch;
        u.fn = FnBeq;
        u.imm = JumpBytes;
        u.rd = '0;
      end
      InsnJal, InsnCall, InsnCJ: begin
        u.rd = '{
            idx: truth_kind(pa) == InsnCall ? 5'd1 : 5'd0,
            valid: truth_kind(pa) == InsnCall,
            fp: 1'b0
        };
        u.insn = {1'b0, 10'd32, 1'b0, 8'd0, u.rd.idx, 7'b1101111};
        u.uclass = UcJal;
        u.fn = FnAdd;
        u.imm = JumpBytes;
      end
      InsnRet: begin
        u.insn = {12'd0, 5'd1, 3'b000, 5'd0, 7'b1100111};
        u.uclass = UcJalr;
        u.fn = FnAdd;
        u.imm = '0;
        u.rd = '0;
        u.rs1 = '{idx: 5'd1, valid: 1'b1, fp: 1'b0};
      end
      default: ;
    endcase
    return u;
  endfunction

  function automatic longint unsigned sext(vaddr_t va);
    return {{(Xlen - VaddrWidth) {va[VaddrWidth-1]}}, va};
  endfunction

  // ---------------------------------------------------------------------------
  // I-cache model: which physical line each way holds
  // ---------------------------------------------------------------------------
  longint unsigned ic_line [IcacheSets][IcacheWays];
  bit              ic_valid[IcacheSets][IcacheWays];

  function automatic int ic_find(longint unsigned line);
    int unsigned set = line & 63;
    for (int w = 0; w < IcacheWays; w++) begin
      if (ic_valid[set][w] && ic_line[set][w] == line) return w;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cache model: every line of both banks with its owner flops
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    uc_tag_t     tag;
    int unsigned owner;
    bit          next_valid;
    int unsigned next_way;
    uc_line_t    data;
  } mline_t;

  mline_t      lines[UcBanks][UcRows][UcWays];
  // bench replacement ages, from touch_o and writes
  int unsigned age  [UcBanks][UcRows][UcWays];

  function automatic void model_clear_all();
    for (int b = 0; b < UcBanks; b++)
    for (int r = 0; r < UcRows; r++) for (int w = 0; w < UcWays; w++) lines[b][r][w].valid = 0;
  endfunction

  // A kill of set k, way w: the owner lines of both windows of the line, and a
  // high window of set k - 1 that straddles into way w.
  function automatic int unsigned model_kill(int unsigned k, int unsigned w);
    int unsigned prev = (k + IcacheSets - 1) % IcacheSets;
    int unsigned n = 0;
    for (int b = 0; b < UcBanks; b++) begin
      for (int v = 0; v < UcWays; v++) begin
        if (lines[b][k%32][v].valid && lines[b][k%32][v].owner == w &&
            lines[b][k%32][v].tag.ptag[0] == k[5]) begin
          lines[b][k%32][v].valid = 0;
          n++;
        end
      end
    end
    for (int v = 0; v < UcWays; v++) begin
      if (lines[1][prev%32][v].valid && lines[1][prev%32][v].next_valid &&
          lines[1][prev%32][v].next_way == w && lines[1][prev%32][v].tag.ptag[0] == prev[5]) begin
        lines[1][prev%32][v].valid = 0;
        cov_straddle_kill++;
        n++;
      end
    end
    return n;
  endfunction

  function automatic longint unsigned line_window(int unsigned bank, int unsigned row,
                                                  uc_tag_t tag);
    return (longint'(tag.ptag) << UcTagLow) | (longint'(row) << 6) | (longint'(bank) << 5);
  endfunction

  // lines of one window in a row
  function automatic bit [UcWays-1:0] window_ways(longint unsigned wpa);
    bit [UcWays-1:0] m = '0;
    uc_index_t idx = uc_index(wpa);
    for (int w = 0; w < UcWays; w++) begin
      if (lines[idx.bank][idx.row][w].valid && lines[idx.bank][idx.row][w].tag.ptag == uc_ptag(wpa))
        m[w] = 1;
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup model. A view holds the hit lines of a block's two windows as the
  // steer cycle sees them, and the masks over its 32-parcel span.
  // ---------------------------------------------------------------------------
  class view_c;
    mline_t                       l         [2] [UcWays];
    bit              [UcWays-1:0] ways      [2];
    longint unsigned              wpa       [2];
    bit              [      32:0] span;
    bit              [      31:0] starts;
    bit                           straddles;
    bit                           zero;

    function void build();
      span = '0;
      starts = '0;
      straddles = 0;
      zero = 0;
      for (int k = 0; k < 2; k++) begin
        for (int w = 0; w < UcWays; w++) begin
          if (!ways[k][w]) continue;
          for (int p = l[k][w].tag.first; p < l[k][w].tag.last_end; p++) span[16*k+p] = 1;
          for (int p = 0; p < 16; p++) if (l[k][w].tag.starts[p]) starts[16*k+p] = 1;
          if (k == 0 && l[k][w].tag.last_end == 17) straddles = 1;
          if (k == 1 && l[k][w].tag.starts[0]) zero = 1;
        end
      end
    endfunction

    function bit covers(int unsigned s, int unsigned e, int unsigned len);
      int unsigned first = s + e;
      int unsigned stop = s + len;
      if (first >= stop || !starts[first]) return 0;
      for (int unsigned p = first; p < stop; p++) if (!span[p]) return 0;
      if (stop > 16 && straddles && zero) return 0;
      return 1;
    endfunction
  endclass

  // Rows of each bank that the read registers and the hold copy may keep. The
  // rows of a lookup are held by the arrays until the next access of the bank,
  // and the hold copy takes the read row while an offered block uses it and is
  // lost to a fill write of its row. Where the specification leaves a read open,
  // the row joins the set and the set is no longer sure, so the bench accepts
  // either answer for the rows in it until the bank is read or taken again.
  bit [UcRows-1:0] read_rows [2];
  bit              read_sure [2];
  bit [UcRows-1:0] hold_rows [2];
  bit              hold_sure [2];

  // the previous steered block fell through, so a start at s + 1 may be the entry
  bit              prev_fell;

  function automatic longint unsigned block_window(fetch_block_t b, int k);
    longint unsigned w0 = (longint'(b.trans.ppn0) << 12) | (longint'(b.start[11:5]) << 5);
    if (k == 0) return w0;
    if (b.start[11:5] == 7'h7f) return longint'(b.trans.ppn1) << 12;
    return w0 + 32;
  endfunction

  function automatic bit block_faulty(fetch_block_t b);
    return b.trans.fault0 != FaultNone || b.trans.fault1 != FaultNone || b.trans.pmp_deny0 ||
        b.trans.pmp_deny1;
  endfunction

  function automatic void lookup_rows(vaddr_t start, output int unsigned row[2]);
    vaddr_t next = start + 32;
    row[start[5]] = start[10:6];
    row[next[5]]  = next[10:6];
  endfunction

  // 0: the bank's read registers do not hold the row for this cycle, 1: they do, 2: either
  function automatic int unsigned row_read(int unsigned b, int unsigned r);
    if (!read_rows[b][r]) return 0;
    return read_sure[b] ? 1 : 2;
  endfunction

  function automatic int unsigned row_hold(int unsigned b, int unsigned r);
    if (!hold_rows[b][r]) return 0;
    return hold_sure[b] ? 1 : 2;
  endfunction

  // the row is held by the read registers or the hold copy
  function automatic int unsigned row_held(int unsigned b, int unsigned r);
    int unsigned read = row_read(b, r);
    int unsigned hold = row_hold(b, r);
    if (read == 1 || hold == 1) return 1;
    if (read == 2 || hold == 2) return 2;
    return 0;
  endfunction

  function automatic int unsigned window_read(longint unsigned wpa);
    return row_held(wpa[5], wpa[10:6]);
  endfunction

  // hit lines of the block's windows, of those windows in avail
  function automatic view_c lookup_view(fetch_block_t b, bit [1:0] avail);
    view_c v = new();
    bit ok = enable_i && !block_faulty(b);
    for (int k = 0; k < 2; k++) begin
      uc_index_t idx;
      v.wpa[k] = block_window(b, k);
      v.ways[k] = '0;
      idx = uc_index(v.wpa[k]);
      for (int w = 0; w < UcWays; w++) begin
        v.l[k][w] = lines[idx.bank][idx.row][w];
        if (ok && avail[k] && v.l[k][w].valid && v.l[k][w].tag.ptag == uc_ptag(v.wpa[k])) begin
          v.ways[k][w] = 1;
        end
      end
    end
    v.build();
    return v;
  endfunction

  function automatic void dump_view(view_c v);
    $display("  read rows %h %h sure %b%b, hold rows %h %h sure %b%b, prev_fell %b", read_rows[0],
             read_rows[1], read_sure[0], read_sure[1], hold_rows[0], hold_rows[1], hold_sure[0],
             hold_sure[1], prev_fell);
    for (int k = 0; k < 2; k++) begin
      uc_index_t idx = uc_index(v.wpa[k]);
      $display("  window %0d pa %h bank %0d row %0d", k, v.wpa[k], idx.bank, idx.row);
      for (int w = 0; w < UcWays; w++) begin
        if (v.l[k][w].valid) begin
          $display("    way %0d %s ptag %h first %0d end %0d starts %b cracks %b owner %0d", w,
                   v.ways[k][w] ? "hit " : "    ", v.l[k][w].tag.ptag, v.l[k][w].tag.first,
                   v.l[k][w].tag.last_end, v.l[k][w].tag.starts, v.l[k][w].tag.cracks,
                   v.l[k][w].owner);
        end
      end
    end
  endfunction

  function automatic int unsigned entry_of(view_c v, fetch_block_t b);
    int unsigned s = b.start[4:1];
    return (prev_fell && !v.starts[s] && v.starts[s+1]) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Fast-path blocks between dispatch and allocation
  // ---------------------------------------------------------------------------
  class frec_c;
    fetch_block_t              blk;
    view_c                     view;
    int unsigned               entry;
    int unsigned               dispatched;
    bit                        resolved;
    bit                        covered;
    int unsigned               waited;
    uopq_alloc_t               alloc;
    uop_t                      uops         [MaxBlockUops];
    vaddr_t                    end_pc;
    bit                        straddle;
    bit           [UcWays-1:0] used         [           2];
    bit                        early;
    bit                        early_seen;
    bit                        early_taken;
    int unsigned               early_offset;
    // A P2 block goes to F1 before its compare. Where the bench is not sure
    // which rows the compare saw, every reading is a candidate, and F1 keeps
    // the block under a reading only when its first instruction hit and no
    // change of its lines in the offer cycle made the compare stale.
    bit                        p2;
    // its final record came, and the cache decides in the next cycle
    bit                        final_seen;
    view_c                     cands        [           $];
    int unsigned               cand_entry   [           $];
    bit                        cand_keep    [           $];

    // expected allocation of the block on its final range
    // size and kind of the instruction at a span parcel, as the bench wrote its line
    function void insn_at(int unsigned pos, output int unsigned size, output br_type_e kind);
      int unsigned k = pos / 16;
      int unsigned p = pos % 16;
      size = 1;
      kind = BrNone;
      for (int w = 0; w < UcWays; w++) begin
        if (view.ways[k][w] && view.l[k][w].tag.starts[p]) begin
          int unsigned slot = 0;
          for (int q = view.l[k][w].tag.first; q < p; q++) begin
            slot += view.l[k][w].tag.starts[q] + view.l[k][w].tag.cracks[q];
          end
          size = view.l[k][w].data[slot].rvc ? 1 : 2;
          kind = br_type_e'(view.l[k][w].tag.kinds[p]);
        end
      end
    endfunction

    // Expected allocation of the block on its final range. The block ends
    // where predecode would end it, found from the instruction kinds that the
    // bench wrote: a predicted slot on an instruction that is not a control
    // transfer of its type and size, a slot inside a 32-bit instruction, or a
    // jal or c.j that the block does not predict taken.
    function void resolve(int unsigned len, br_slot_t [NumSlots-1:0] slots, bit taken,
                          bit taken_slot, vaddr_t target);
      int unsigned s = blk.start[4:1];
      int unsigned count = 0;
      int unsigned exit_len = 0;
      int unsigned end_len = len;
      bit          fell = !taken;
      bit          cut = 0;
      bit          taken_at           [16];
      bit          last_at            [16];
      int          last_k = -1;
      resolved = 1;
      covered = view.covers(s, entry, len);
      used[0] = '0;
      used[1] = '0;
      early = 0;
      early_taken = 0;
      early_offset = 0;
      if (!covered) return;
      for (int k = 0; k < 16; k++) begin
        taken_at[k] = 0;
        last_at[k]  = 0;
      end

      // a slot on the second half of the previous block's last instruction
      if (entry == 1) begin
        foreach (slots[i]) if (slots[i].valid && slots[i].offset == 0 && len > 0) cut = 1;
        if (cut) begin
          early = 1;
          early_offset = 0;
          exit_len = 1;
          end_len = 1;
          fell = 1;
        end
      end

      for (int unsigned k = entry; k < len && !cut; k++) begin
        int unsigned size;
        br_type_e kind;
        bit here;
        bit next_here;
        bit match;
        bit taken_here;
        bit jal;
        here = 0;
        next_here = 0;
        match = 0;
        if (!view.starts[s+k]) continue;
        insn_at(s + k, size, kind);
        for (int i = NumSlots - 1; i >= 0; i--) begin
          if (slots[i].valid && slots[i].offset == k) begin
            here  = 1;
            match = kind != BrNone && slots[i].br_type == kind && slots[i].rvc == (size == 1);
          end
          if (slots[i].valid && slots[i].offset == k + 1 && k + 1 < len) next_here = 1;
        end
        taken_here = taken && slots[taken_slot].valid && slots[taken_slot].offset == k;
        jal = kind == BrJump || kind == BrCall;
        last_k = k;
        exit_len = k + size;
        taken_at[k] = taken_here;
        if ((jal && !(taken_here && match)) || (size == 2 && next_here) || (here && !match)) begin
          cut = 1;
          early = 1;
          early_offset = k;
          early_taken = jal && !(taken_here && match);
          taken_at[k] = early_taken;
          end_len = exit_len > 16 ? 16 : exit_len;
          fell = !early_taken;
          if (early_taken) cov_cut_jal++;
          else if (size == 2 && next_here) cov_cut_mid++;
          else cov_cut_false++;
        end
      end
      if (!cut && taken && slots[taken_slot].valid) begin
        // a wrong target of a taken direct transfer only redirects
        int unsigned k = slots[taken_slot].offset;
        int unsigned size;
        br_type_e kind;
        insn_at(s + k, size, kind);
        if (kind != BrNone && target != blk.start + vaddr_t'(2 * k + JumpBytes)) begin
          if (kind != BrRet) begin
            early = 1;
            early_taken = 1;
            early_offset = k;
          end
        end
      end
      if (last_k >= 0) last_at[last_k] = 1;

      for (
          int unsigned pos = s + entry; pos < s + len && last_k >= 0 && pos <= s + last_k; pos++
      ) begin
        int unsigned k = pos / 16;
        int unsigned p = pos % 16;
        int found;
        int unsigned slot;
        found = -1;
        slot  = 0;
        if (!view.starts[pos]) continue;
        for (int w = 0; w < UcWays; w++) begin
          if (view.ways[k][w] && view.l[k][w].tag.starts[p]) found = w;
        end
        if (found < 0) $fatal(1, "bench: start without a line");
        used[k][found] = 1;
        for (int q = view.l[k][found].tag.first; q < p; q++) begin
          slot += view.l[k][found].tag.starts[q] + view.l[k][found].tag.cracks[q];
        end
        for (int h = 0; h <= view.l[k][found].tag.cracks[p]; h++) begin
          uc_uop_t u = view.l[k][found].data[slot+h];
          uop_t x = '0;
          x.pc = sext(blk.start + vaddr_t'(2 * (pos - s)));
          x.ftq = blk.ptr;
          x.offset = BlockOffsetWidth'(pos - s);
          x.rvc = u.rvc;
          x.insn = u.insn;
          x.uclass = u.uclass;
          x.fn = u.fn;
          x.funct3 = u.insn[14:12];
          x.funct7 = u.insn[31:25];
          x.word = u.word;
          x.rd = u.rd;
          x.rs1 = u.rs1;
          x.rs2 = u.rs2;
          x.rs3 = u.rs3;
          x.imm = u.imm;
          x.crack_idx = u.crack_idx;
          x.crack_last = u.crack_last;
          x.fault = FaultNone;
          x.from_uc = 1;
          if (u.crack_last) begin
            x.pred_taken = taken_at[pos-s];
            x.block_end  = last_at[pos-s];
          end
          if (count >= MaxBlockUops) $fatal(1, "bench: more than 17 micro-ops");
          uops[count++] = x;
        end
      end
      alloc = '0;
      alloc.ptr = blk.ptr;
      alloc.count = BlockUopCntWidth'(count);
      alloc.first_pc = blk.start + vaddr_t'(2 * entry);
      alloc.exit_pc = blk.start + vaddr_t'(2 * exit_len);
      alloc.fell_through = fell;
      alloc.from_fast = 1;
      end_pc = blk.start + vaddr_t'(2 * end_len);
      straddle = fell && exit_len > end_len;
    endfunction
  endclass

  frec_c fq[$];

  // P2 blocks whose final record came in the last cycle. The cache keeps or
  // drops each one in this cycle, and the candidate it may keep it under is
  // known from the record.
  typedef struct {
    frec_c      f;
    ftq_final_t fin;
    int         keep;
    bit         may_drop;
  } p2_final_t;
  p2_final_t p2_final_q[$];

  function automatic string uop_diff(uop_t a, uop_t b);
    string s = "";
    if (a.pc != b.pc) s = {s, $sformatf(" pc %h/%h", a.pc, b.pc)};
    if (a.ftq != b.ftq) s = {s, $sformatf(" ftq %h/%h", a.ftq, b.ftq)};
    if (a.offset != b.offset) s = {s, $sformatf(" offset %0d/%0d", a.offset, b.offset)};
    if (a.rvc != b.rvc) s = {s, $sformatf(" rvc %0d/%0d", a.rvc, b.rvc)};
    if (a.insn != b.insn) s = {s, $sformatf(" insn %h/%h", a.insn, b.insn)};
    if (a.uclass != b.uclass) s = {s, $sformatf(" uclass %0d/%0d", a.uclass, b.uclass)};
    if (a.rd != b.rd || a.rs1 != b.rs1 || a.rs2 != b.rs2 || a.rs3 != b.rs3) s = {s, " regs"};
    if (a.imm != b.imm) s = {s, $sformatf(" imm %h/%h", a.imm, b.imm)};
    if (a.crack_idx != b.crack_idx || a.crack_last != b.crack_last) s = {s, " crack"};
    if (a.pred_taken != b.pred_taken)
      s = {s, $sformatf(" pred_taken %0d/%0d", a.pred_taken, b.pred_taken)};
    if (a.block_end != b.block_end)
      s = {s, $sformatf(" block_end %0d/%0d", a.block_end, b.block_end)};
    if (a.fault != b.fault || a.fault_second != b.fault_second) s = {s, " fault"};
    if (a.from_uc != b.from_uc) s = {s, " from_uc"};
    if (s == "" && a != b) s = " other fields";
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // The bench's fill unit: one window per job, read the row, place the lines
  // by the fill rules and write them through the cache's fill port
  // ---------------------------------------------------------------------------
  typedef enum int {
    JobTag,
    JobRsp,
    JobPlan,
    JobWrite,
    JobDone
  } job_state_e;

  class job_c;
    longint unsigned              wpa;
    uc_index_t                    index;
    int unsigned                  owner;
    int unsigned                  line_set;
    bit                           next_valid;
    int unsigned                  next_set;
    int unsigned                  next_way;
    int unsigned                  n;
    int unsigned                  ip         [17];
    int unsigned                  isz        [17];
    bit                           icr        [17];
    job_state_e                   state;
    int unsigned                  since;
    bit                           fast_busy;
    uc_fill_wr_t                  wr         [ $];
    bit              [UcWays-1:0] inv;
    bit                           inv_sent;
    int unsigned                  delay;
    bit                           meet;
  endclass

  job_c jobs[$];


  // ---------------------------------------------------------------------------
  // Kills of this cycle: [0] eviction, [1] invalidation
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned port;
    int unsigned set;
    int unsigned way;
  } kill_t;

  kill_t kill_q[$];
  bit    kill_now[2];
  kill_t kill_cur[2];

  // The I-cache model loses the line at once, and its bytes get a new version.
  function automatic bit add_kill(int unsigned port, int unsigned set, int unsigned way);
    if (kill_now[port]) return 0;
    kill_now[port] = 1;
    kill_cur[port] = '{port, set, way};
    if (ic_valid[set][way]) begin
      line_version[ic_line[set][way]] = version_of(ic_line[set][way] << 6) + 1;
      ic_valid[set][way] = 0;
    end
    return 1;
  endfunction

  // Installs a line in the I-cache model; a full set loses a way to a fill,
  // which needs this cycle's eviction kill.
  function automatic int ic_ensure(longint unsigned line);
    int found = ic_find(line);
    int unsigned set = line & 63;
    int free = -1;
    if (found >= 0) return found;
    for (int w = 0; w < IcacheWays; w++) if (!ic_valid[set][w] && free < 0) free = w;
    if (free < 0) begin
      free = $urandom() % IcacheWays;
      if (!add_kill(0, set, free)) return -1;
    end
    ic_valid[set][free] = 1;
    ic_line[set][free]  = line;
    return free;
  endfunction

  // A new job for window wpa, instructions from parcel first up to stop
  function automatic job_c make_job(longint unsigned wpa, int unsigned first, int unsigned stop);
    job_c j = new();
    int unsigned p = first;
    int found;
    j.wpa = wpa;
    j.index = uc_index(wpa);
    j.n = 0;
    while (p < 16 && p < stop) begin
      int unsigned size;
      bit crack;
      truth_insn(wpa + 2 * p, size, crack);
      // an instruction that crosses a page is never cached
      if (p + size > 16 && ((wpa >> 5) & 127) == 127) break;
      j.ip[j.n]  = p;
      j.isz[j.n] = size;
      j.icr[j.n] = crack;
      j.n++;
      p += size;
    end
    if (j.n == 0) return null;
    found = ic_ensure(wpa >> 6);
    if (found < 0) return null;
    j.owner = found;
    j.line_set = (wpa >> 6) & 63;
    j.next_valid = wpa[5] && p == 17;
    if (j.next_valid) begin
      found = ic_ensure((wpa >> 6) + 1);
      if (found < 0) return null;
      j.next_way = found;
      j.next_set = ((wpa >> 6) + 1) & 63;
    end
    j.state = JobTag;
    j.since = cycle;
    return j;
  endfunction

  function automatic bit row_busy(uc_index_t idx);
    foreach (jobs[i]) if (jobs[i].state != JobTag && jobs[i].index == idx) return 1;
    return 0;
  endfunction

  function automatic bit [16:0] range_mask(int unsigned first, int unsigned last_end);
    bit [16:0] m = '0;
    for (int unsigned p = first; p < last_end; p++) m[p] = 1;
    return m;
  endfunction

  // Placement by the fill rules, from the tags read
  function automatic void plan(job_c j, uc_tag_rsp_t rsp);
    bit [UcWays-1:0] mine = '0;
    bit [UcWays-1:0] removed = '0;
    bit [UcWays-1:0] kept;
    bit [UcWays-1:0] evicted = '0;
    bit [UcWays-1:0] taken_ways = '0;
    int unsigned chain[UcWays];
    bit [15:0] fill_starts = '0;
    int unsigned fs;
    int unsigned fe;
    int unsigned kept_lines;
    int unsigned new_lines;
    int unsigned lo[$];
    int unsigned hi[$];
    bit [15:0] st[$];
    bit [15:0] cr[$];
    int unsigned nuops;
    bit changed;
    bit adjacent;

    for (int unsigned i = 0; i < j.n; i++) fill_starts[j.ip[i]] = 1;
    fs = j.ip[0];
    fe = j.ip[j.n-1] + j.isz[j.n-1];
    for (int w = 0; w < UcWays; w++) begin
      chain[w] = w;
      if (rsp.valid[w] && rsp.tags[w].ptag == uc_ptag(j.wpa)) mine[w] = 1;
    end

    // chains of lines that meet end to start
    for (int round = 0; round < 3; round++) begin
      for (int a = 0; a < UcWays; a++) begin
        for (int b = 0; b < UcWays; b++) begin
          if (mine[a] && mine[b] && rsp.tags[a].last_end == rsp.tags[b].first) begin
            int unsigned m = chain[a] < chain[b] ? chain[a] : chain[b];
            int unsigned old_a = chain[a];
            int unsigned old_b = chain[b];
            for (int c = 0; c < UcWays; c++)
            if (chain[c] == old_a || chain[c] == old_b) chain[c] = m;
          end
        end
      end
    end

    // clashes remove whole chains
    for (int w = 0; w < UcWays; w++) begin
      bit [16:0] overlap;
      if (!mine[w]) continue;
      overlap = range_mask(rsp.tags[w].first, rsp.tags[w].last_end) & range_mask(fs, fe);
      if (overlap != 0 && ((rsp.tags[w].starts ^ fill_starts) & overlap[15:0]) != 0) begin
        for (int c = 0; c < UcWays; c++) if (mine[c] && chain[c] == chain[w]) removed[c] = 1;
      end
    end
    kept = mine & ~removed;

    // kept lines trim the fill from both ends
    do begin
      changed = 0;
      for (int w = 0; w < UcWays; w++) begin
        if (!kept[w] || fs >= fe) continue;
        if (rsp.tags[w].first <= fs && fs < rsp.tags[w].last_end) begin
          fs = rsp.tags[w].last_end;
          changed = 1;
        end
        if (fs < fe && rsp.tags[w].first <= fe - 1 && fe - 1 < rsp.tags[w].last_end) begin
          fe = rsp.tags[w].first;
          changed = 1;
        end
      end
    end while (changed);
    if (fs != j.ip[0] || fe != j.ip[j.n-1] + j.isz[j.n-1]) cov_trim++;
    if (fs >= fe) begin
      cov_covered++;
      j.state = JobDone;
      return;
    end
    for (int w = 0; w < UcWays; w++) begin
      if (kept[w] && (range_mask(
              rsp.tags[w].first, rsp.tags[w].last_end
          ) & range_mask(
              fs, fe
          )) != 0) begin
        j.state = JobDone;
        return;
      end
    end

    // lines of at most eight micro-ops, a cracked pair never split
    nuops = 0;
    for (int unsigned i = 0; i < j.n; i++) begin
      int unsigned u = 1 + j.icr[i];
      if (j.ip[i] < fs || j.ip[i] >= fe) continue;
      if (j.ip[i] + j.isz[i] > fe) begin
        j.state = JobDone;
        return;
      end
      if (lo.size() == 0 || nuops + u > UcLineUops) begin
        lo.push_back(j.ip[i]);
        hi.push_back(j.ip[i]);
        st.push_back('0);
        cr.push_back('0);
        nuops = 0;
      end
      hi[hi.size()-1] = j.ip[i] + j.isz[i];
      st[st.size()-1][j.ip[i]] = 1;
      cr[cr.size()-1][j.ip[i]] = j.icr[i];
      nuops += u;
    end
    new_lines = lo.size();
    if (new_lines > UcMaxWindowLines) begin
      j.state = JobDone;
      return;
    end
    if (removed != 0) cov_replace++;
    adjacent = 0;
    foreach (lo[i]) begin
      for (int w = 0; w < UcWays; w++) begin
        if (kept[w] && (rsp.tags[w].last_end == lo[i] || rsp.tags[w].first == hi[i])) adjacent = 1;
      end
    end
    if (adjacent) cov_append++;

    // least recently used chains go while the window would pass three lines
    kept_lines = $countones(kept);
    if (kept_lines != 0 && !adjacent) cov_new_chain++;
    while (kept_lines + new_lines > UcMaxWindowLines) begin
      int best = -1;
      int unsigned best_age = 0;
      for (int w = 0; w < UcWays; w++) begin
        int unsigned newest = 0;
        if (!kept[w] || chain[w] != w) continue;
        for (int c = 0; c < UcWays; c++) begin
          if (kept[c] && chain[c] == w && age[j.index.bank][j.index.row][c] >= newest) begin
            newest = age[j.index.bank][j.index.row][c];
          end
        end
        if (best < 0 || newest < best_age) begin
          best = w;
          best_age = newest;
        end
      end
      for (int c = 0; c < UcWays; c++) begin
        if (kept[c] && chain[c] == best) begin
          kept[c] = 0;
          evicted[c] = 1;
          kept_lines--;
        end
      end
      cov_lru_chain++;
    end
    if (kept_lines + new_lines == UcMaxWindowLines) cov_three++;

    // ways: lowest free or freed, else the least recently used outside the window
    j.inv = removed | evicted;
    foreach (lo[i]) begin
      int way = -1;
      uc_fill_wr_t wr;
      for (int w = 0; w < UcWays; w++) begin
        if (way < 0 && !taken_ways[w] && (!rsp.valid[w] || removed[w] || evicted[w])) way = w;
      end
      if (way < 0) begin
        int unsigned best_age = 0;
        for (int w = 0; w < UcWays; w++) begin
          if (taken_ways[w] || kept[w]) continue;
          if (way < 0 || age[j.index.bank][j.index.row][w] < best_age) begin
            way = w;
            best_age = age[j.index.bank][j.index.row][w];
          end
        end
        j.inv[way] = 1;
        cov_victim++;
      end
      taken_ways[way] = 1;
      wr = '0;
      wr.index = j.index;
      wr.way = UcWayWidth'(way);
      wr.tag.ptag = uc_ptag(j.wpa);
      wr.tag.first = UcParcelWidth'(lo[i]);
      wr.tag.last_end = UcEndWidth'(hi[i]);
      wr.tag.starts = st[i];
      wr.tag.cracks = cr[i];
      for (int p = 0; p < UcWindowParcels; p++) begin
        if (st[i][p]) wr.tag.kinds[p] = BrTypeWidth'(kind_type(truth_kind(j.wpa + 2 * p)));
      end
      wr.owner_way = IcacheWayWidth'(j.owner);
      wr.next_valid = j.next_valid && hi[i] == 17;
      wr.next_way = wr.next_valid ? IcacheWayWidth'(j.next_way) : '0;
      nuops = 0;
      for (int p = lo[i]; p < hi[i]; p++) begin
        if (!st[i][p]) continue;
        for (int h = 0; h <= cr[i][p]; h++) wr.line[nuops++] = truth_uop(j.wpa + 2 * p, h[0]);
      end
      j.wr.push_back(wr);
    end
    j.inv &= rsp.valid;
    j.state = JobWrite;
    j.delay = $urandom() % 3;
    j.since = cycle;
  endfunction

  function automatic bit job_hit_by_kill(job_c j, int unsigned set, int unsigned way);
    return (j.line_set == set && j.owner == way) ||
        (j.next_valid && j.next_set == set && j.next_way == way);
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs of the sequences
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned wpa;
    int unsigned     first;
    int unsigned     stop;
  } job_req_t;

  // The BTB entry that P3 holds for a block and the end its final prediction
  // takes: 0 and 1 after that slot, 2 the fallthrough
  typedef struct {
    br_slot_t [NumSlots-1:0] slots;
    int unsigned             fall_len;
    int unsigned             pick;
  } end_spec_t;

  typedef struct {
    ftq_ptr_t    ptr;
    vaddr_t      start;
    int unsigned len;
    bit          override;
    int unsigned due;
    end_spec_t   spec;
  } final_req_t;

  end_spec_t end_spec[vaddr_t];

  function automatic int unsigned spec_len(end_spec_t e);
    int unsigned len;
    if (e.pick == 2) return e.fall_len;
    len = e.slots[e.pick].offset + (e.slots[e.pick].rvc ? 1 : 2);
    return len > 16 ? 16 : len;
  endfunction

  bit                                 rand_steer;
  bit                                 rand_fill;
  bit                                 rand_kill;
  bit                                 rand_squash;
  bit                                 rand_enable;
  int unsigned                        busy_left;
  int unsigned                        ready_pct;
  int unsigned                        sp_ready_pct;
  // share of new blocks offered in their P2 cycle
  int unsigned                        p2_pct = 30;
  int unsigned                        prov_pct;
  int unsigned                        fault_pct;
  int unsigned                        late_final_pct;
  int unsigned                        meet_kind;
  fetch_block_t                       offer_q            [      $];
  int unsigned                        final_len_q        [      $];
  job_req_t                           job_req_q          [      $];
  final_req_t                         fin_q              [      $];
  bit                                 squash_req;
  bit                                 squash_all_req;
  bit                                 fence_req;
  job_c                               tag_cur;
  job_c                               wr_cur;
  int unsigned                        fin_last_due;
  int unsigned                        disable_left;

  // steer state
  bit                                 offer_valid;
  fetch_block_t                       offer;
  // the offer is the P2 enqueue, whose start the cache copies from P1 and whose
  // range and translation it takes in the offer cycle; p2_offset is P2's start
  bit                                 offer_p2;
  bit                                 p2_known;
  logic         [PageOffsetWidth-1:1] p2_offset;
  int unsigned                        offer_final_len;
  bit                                 offer_fresh;
  ftq_ptr_t                           next_ptr;
  ftq_ptr_t                           last_ptr;
  bit                                 last_valid;
  // block offered after the current one, chosen a cycle ahead so that the lookup
  // can name it
  bit                                 upcoming_valid;
  fetch_block_t                       upcoming;
  int unsigned                        upcoming_final_len;
  // lookups as the FTQ makes them, naming the block after one whose tags are ready
  bit                                 rule_lookups;
  // last steer result, for the directed cases
  bit                                 last_hit_first;
  bit                                 last_hit_full;
  bit                                 last_fast;
  bit                                 fired_full         [vaddr_t];
  bit                                 fired_hold         [vaddr_t];
  // bank of last cycle's tag read, and a write into the hold row of a waiting block
  int                                 tag_read_bank;
  bit                                 hold_written;

  // fill port state
  bit                                 rsp_due;
  uc_index_t                          rsp_index;
  bit           [         UcWays-1:0] rsp_valid_before;
  bit           [         UcWays-1:0] rsp_valid_after;
  uc_tag_t                            rsp_tags           [ UcWays];
  job_c                               rsp_job;
  int unsigned                        tag_since;
  bit                                 tag_pending;
  int unsigned                        wr_since;
  // last cycle with fence.i or the cache disabled, which may hold fill grants back,
  // and the last squash with all, after which the fill port waits two cycles
  int unsigned                        last_clear;
  int unsigned                        last_all;
  bit                                 wr_pending;
  bit                                 wr_fast_busy;
  uc_fill_wr_t                        wr_last;

  // allocation port state
  bit                                 alloc_held;
  uopq_alloc_t                        alloc_last;
  typedef struct {
    ftq_ptr_t    ptr;
    int unsigned due;
    bit          optional;
  } cancel_t;
  cancel_t   cancel_q [$];
  uc_touch_t touch_log[int unsigned] [2];
  view_c     disp_view[int unsigned];

  function automatic fetch_block_t random_block(bit provisional);
    fetch_block_t b = '0;
    int unsigned page;
    int unsigned win;
    int unsigned s;
    int unsigned len;
    bit crosses;
    if ($urandom() % 100 < 70) page = 4 * ($urandom() % 2) + $urandom() % 2;
    else page = $urandom() % Pages;
    win = hot_window[$urandom()%HotWindows];
    s   = $urandom() % 16;
    if ($urandom() % 100 < 50) len = 16 - s + $urandom() % (s + 1);
    else len = 1 + $urandom() % 16;
    if (len > 16) len = 16;
    crosses = win == 127 && page % 4 != 3;
    if (win == 127 && !crosses && s + len > 16) len = 16 - s;
    b.ptr = next_ptr;
    b.provisional = provisional;
    b.start = vaddr_t'((va_page[page] << 12) | (win << 5) | (s << 1));
    b.len = BlockLenWidth'(len);
    b.target = b.start + vaddr_t'(2 * len);
    b.trans.ppn0 = PpnWidth'(pa_page[page]);
    b.trans.crosses = crosses;
    b.trans.ppn1 = crosses ? PpnWidth'(pa_page[page+1]) : PpnWidth'({$urandom(), $urandom()});
    if ($urandom() % 100 < fault_pct) begin
      case ($urandom() % 4)
        0: b.trans.fault0 = FaultPage;
        1: b.trans.fault1 = FaultAccess;
        2: b.trans.pmp_deny0 = 1;
        default: b.trans.pmp_deny1 = 1;
      endcase
    end
    return b;
  endfunction

  // fill jobs for the windows of a block sent down the slow path
  function automatic void fill_from_block(fetch_block_t b);
    int unsigned s = b.start[4:1];
    int unsigned stop = s + b.len;
    job_c j;
    if (block_faulty(b)) return;
    j = make_job(block_window(b, 0), s, stop);
    if (j == null) return;
    jobs.push_back(j);
    if (stop > 16) begin
      int unsigned p = j.ip[j.n-1] + j.isz[j.n-1];
      if (p >= 16 && p - 16 < stop - 16) begin
        j = make_job(block_window(b, 1), p - 16, stop - 16);
        if (j != null) jobs.push_back(j);
      end
    end
  endfunction

  function automatic void drop_jobs();
    foreach (jobs[i]) if (jobs[i].state != JobDone) jobs[i].state = JobDone;
    rsp_job = null;
  endfunction

  // squash: blocks younger than keep leave the fast path, and all of them with all
  function automatic void squash_model(ftq_ptr_t keep, bit all);
    frec_c kept[$];
    final_req_t fins[$];
    foreach (fq[i]) if (!all && !ftq_younger(fq[i].blk.ptr, keep)) kept.push_back(fq[i]);
    fq = kept;
    foreach (fin_q[i]) if (!ftq_younger(fin_q[i].ptr, keep)) fins.push_back(fin_q[i]);
    fin_q = fins;
    foreach (cancel_q[i]) if (all || ftq_younger(cancel_q[i].ptr, keep)) cancel_q[i].optional = 1;
    offer_valid = 0;
    upcoming_valid = 0;
    offer_q.delete();
    final_len_q.delete();
    next_ptr  = ftq_inc(keep);
    last_ptr  = keep;
    prev_fell = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle. Inputs are driven after the falling edge; outputs that answer
  // them are read 1 ns later, the rest 4 ns later, and the model then takes
  // this cycle's handshakes as the rising edge will.
  // ---------------------------------------------------------------------------
  event stepped;

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(stepped);
  endtask

  function automatic void drive_kills();
    for (int port = 0; port < 2; port++) begin
      kill_valid_i[port] = kill_now[port];
      kill_set_i[port]   = IcacheSetWidth'(kill_cur[port].set);
      kill_way_i[port]   = IcacheWayWidth'(kill_cur[port].way);
    end
  endfunction

  function automatic void random_kill();
    int unsigned b = $urandom() % UcBanks;
    int unsigned r = $urandom() % UcRows;
    int unsigned w = $urandom() % UcWays;
    int unsigned pick = $urandom() % 100;
    if (pick < 30 || !lines[b][r][w].valid) begin
      void'(add_kill(1, $urandom() % IcacheSets, $urandom() % IcacheWays));
    end else if (pick < 45 && lines[b][r][w].next_valid) begin
      void'(add_kill(1, ((lines[b][r][w].tag.ptag[0] << 5 | r) + 1) % IcacheSets,
                     lines[b][r][w].next_way));
    end else begin
      void'(add_kill(1, lines[b][r][w].tag.ptag[0] << 5 | r, lines[b][r][w].owner));
    end
  endfunction

  // A hit line that loses its valid bit in this cycle. The model may have
  // cleared the bit already, so only the clears are looked at.
  function automatic bit line_lost(int unsigned b, int unsigned r, int unsigned w);
    if (!enable_i || fencei_i) return 1;
    if (fill_inv_valid_i && fill_inv_i.index.bank == b && fill_inv_i.index.row == r &&
        fill_inv_i.ways[w]) begin
      return 1;
    end
    for (int port = 0; port < 2; port++) begin
      int unsigned k = kill_set_i[port];
      int unsigned prev = (k + IcacheSets - 1) % IcacheSets;
      if (!kill_valid_i[port]) continue;
      if (r == k % 32 && lines[b][r][w].owner == kill_way_i[port] &&
          lines[b][r][w].tag.ptag[0] == k[5]) begin
        return 1;
      end
      if (b == 1 && r == prev % 32 && lines[b][r][w].next_valid &&
          lines[b][r][w].next_way == kill_way_i[port] && lines[b][r][w].tag.ptag[0] == prev[5]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic step();
    bit                        do_squash;
    bit                        do_all;
    bit                        go_fast;
    bit                        offer_p2_now;
    view_c                     p2_cands       [$];
    int unsigned               p2_cand_entry  [$];
    bit                        p2_cand_first  [$];
    bit                        sp_ready;
    bit                        fast_hs;
    bit                        slow_take;
    bit                        tag_grant;
    bit                        wr_grant;
    bit                        need;
    bit                        need_open;
    bit                        redirect_gap;
    bit                        busy;
    int unsigned               lookup_row     [2];
    bit                        exp_first;
    bit                        exp_full;
    bit                        exp_ready;
    bit                        hold;
    bit                        hold_used;
    bit                        wr_dropped;
    bit           [       1:0] offer_bank_hit;
    bit                        look_valid;
    fetch_block_t              look;
    int unsigned               held_row       [2];
    int unsigned               offer_row      [2];
    bit                        next_valid;
    int unsigned               meet_now;
    fetch_block_t              next;
    view_c                     view;
    int unsigned               entry;
    ftq_ptr_t                  keep;
    bit           [UcWays-1:0] valid_then;
    uc_fill_wr_t               wr;

    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog");
    if (trace_from != 0 && cycle == trace_from) trace = 1;
    kill_now = '{0, 0};
    squash_i = '0;
    fencei_i = 0;
    final_valid_i = 0;
    final_i = '0;
    fill_tag_req_valid_i = 0;
    fill_tag_req_i = '0;
    fill_inv_valid_i = 0;
    fill_inv_i = '0;
    fill_wr_valid_i = 0;
    fill_wr_i = '0;
    fast_valid_i = 0;
    steer_fire_i = 0;
    steer_load_i = 0;
    steer_next_i = '0;
    p1_fire_i = 0;
    p1_offset_i = '0;
    p2_trans_i = '0;
    p2_len_i = '0;
    lookup_valid_i = 0;
    lookup_start_i = '0;
    steer_valid_i = 0;
    steer_block_i = '0;
    go_fast = 0;
    hold = 0;
    hold_used = 0;
    offer_bank_hit = '0;
    view = null;
    entry = 0;
    offer_p2_now = 0;

    // enable, squashes and fence.i
    if (rand_enable && disable_left == 0 && $urandom() % 1000 < 3)
      disable_left = 2 + $urandom() % 5;
    enable_i = disable_left == 0;
    if (disable_left != 0) disable_left--;
    do_squash = squash_req || squash_all_req || fence_req || (rand_squash && $urandom() % 1000 < 8);
    do_all = squash_all_req || fence_req || (!squash_req && $urandom() % 100 < 40);
    keep = last_ptr;
    if (do_squash) begin
      if (fq.size() != 0) begin
        if (do_all) keep = ftq_dec(fq[0].blk.ptr);
        else keep = fq[$urandom()%fq.size()].blk.ptr;
      end
      squash_i.valid = 1;
      squash_i.all = do_all;
      squash_i.keep_ptr = keep;
      fencei_i = fence_req || (do_all && !squash_all_req && $urandom() % 100 < 50);
      squash_req = 0;
      squash_all_req = 0;
      fence_req = 0;
      offer_valid = 0;
    end

    // new fill jobs, and their eviction kills
    if (enable_i && !fencei_i) begin
      while (job_req_q.size() != 0) begin
        job_c j = make_job(job_req_q[0].wpa, job_req_q[0].first, job_req_q[0].stop);
        if (j == null && kill_now[0]) break;
        void'(job_req_q.pop_front());
        if (j != null) jobs.push_back(j);
      end
      if (rand_fill && jobs.size() < 4 && $urandom() % 100 < 4) fill_from_block(random_block(0));
    end
    if (rand_kill && $urandom() % 1000 < 10) random_kill();
    while (kill_q.size() != 0 && !kill_now[kill_q[0].port]) begin
      kill_t k = kill_q.pop_front();
      void'(add_kill(k.port, k.set, k.way));
    end
    drive_kills();

    // fill port: a tag read is held until granted, a write until granted or dropped
    if (tag_cur == null && enable_i && !fencei_i) begin
      foreach (jobs[i]) begin
        if (tag_cur == null && jobs[i].state == JobTag && !row_busy(jobs[i].index)) begin
          tag_cur   = jobs[i];
          tag_since = cycle;
        end
      end
    end
    if (tag_cur != null) begin
      fill_tag_req_valid_i = 1;
      fill_tag_req_i = tag_cur.index;
    end
    // a write dropped while it waited is withdrawn for a cycle before the next one
    wr_dropped = wr_cur != null && wr_cur.state == JobDone;
    if (wr_dropped) wr_cur = null;
    if (wr_cur == null && !wr_dropped) begin
      foreach (jobs[i]) begin
        if (wr_cur == null && jobs[i].state == JobWrite) begin
          if (jobs[i].delay != 0) begin
            jobs[i].delay--;
            break;
          end
          wr_cur = jobs[i];
          wr_since = cycle;
          wr_fast_busy = 0;
        end
      end
    end
    if (wr_cur != null) begin
      fill_wr_valid_i = 1;
      fill_wr_i = wr_cur.wr[0];
      if (!wr_cur.inv_sent) begin
        fill_inv_valid_i = wr_cur.inv != 0;
        fill_inv_i.index = wr_cur.index;
        fill_inv_i.ways  = wr_cur.inv;
        wr_cur.inv_sent  = 1;
      end
    end

    // P3 holds the oldest block whose record is still to come, with the end
    // that its record will choose
    offer_cancel_i = '0;
    p3_choice_valid_i = fin_q.size() != 0;
    p3_choice_i = '0;
    if (fin_q.size() != 0) begin
      p3_choice_i.ptr = fin_q[0].ptr;
      p3_choice_i.slots = fin_q[0].spec.slots;
      p3_choice_i.fall_len = BlockLenWidth'(fin_q[0].spec.fall_len);
    end

    // The FTQ cancels a P2 offer in the next cycle when it did not keep the
    // block, which is always the case when P3 did not take it. The block's
    // record never comes then.
    foreach (fq[i]) begin
      if (fq[i].p2 && !fq[i].resolved && fq[i].dispatched + 1 == cycle &&
          (!p3_choice_valid_i || p3_choice_i.ptr != fq[i].blk.ptr || $urandom() % 100 < 5)) begin
        final_req_t fins[$];
        offer_cancel_i.valid = 1;
        offer_cancel_i.ptr   = fq[i].blk.ptr;
        foreach (fin_q[j]) if (fin_q[j].ptr != fq[i].blk.ptr) fins.push_back(fin_q[j]);
        fin_q = fins;
        fq.delete(i);
        // F1 still holds the block's lines in this cycle
        wr_fast_busy = 1;
        cov_p2_cancelled++;
        break;
      end
    end

    // P3 records of provisional blocks. The FTQ keeps a record for the offered
    // block to itself and passes it on only after the block leaves.
    if (fin_q.size() != 0 && fin_q[0].due <= cycle && offer_valid && fin_q[0].ptr == offer.ptr) begin
      fin_q[0].due = cycle + 1;
    end
    if (fin_q.size() != 0 && fin_q[0].due <= cycle) begin
      final_req_t f = fin_q.pop_front();
      final_valid_i = 1;
      final_i.ptr = f.ptr;
      final_i.override = f.override;
      final_i.len = BlockLenWidth'(f.len);
      final_i.target = f.start + vaddr_t'(2 * f.len);
      final_i.slots = f.spec.slots;
      if (f.spec.pick != 2) begin
        final_i.taken = 1;
        final_i.taken_slot = f.spec.pick == 1;
        if (f.spec.pick == 0) final_i.slots[1] = '0;
        final_i.target = f.start + vaddr_t'(2 * f.spec.slots[f.spec.pick].offset + JumpBytes);
      end
    end

    if (offer_valid) begin
      steer_valid_i = 1;
      steer_block_i = offer;
      offer_p2_now = offer_p2 && offer.provisional;
      steer_block_i.p2_offer = offer_p2_now;
      if (offer_p2) begin
        p2_trans_i = offer.trans;
        p2_len_i   = offer.len;
        cov_p2_offer++;
      end
    end
    alloc_ready_i = $urandom() % 100 < ready_pct;
    if (fq.size() != 0 && fq[0].blk.ptr != older_head) begin
      older_head = fq[0].blk.ptr;
      older_wait = ($urandom() % 100 < ((fq[0].resolved && fq[0].early) ? 60 : 15)) ?
          1 + $urandom() % 3 : 0;
    end
    older_now = fq.size() != 0 && older_wait > 0;
    alloc_next_ptr_i = (fq.size() != 0) ? fq[0].blk.ptr : '0;
    if (older_now) begin
      alloc_next_ptr_i = ftq_dec(fq[0].blk.ptr);
      alloc_ready_i = 1'b0;
      older_wait--;
    end
    sp_ready = $urandom() % 100 < sp_ready_pct;

    #1;
    exp_first = 0;
    exp_full  = 0;
    p2_cands.delete();
    p2_cand_entry.delete();
    p2_cand_first.delete();
    if (steer_valid_i && offer_p2_now) begin
      int unsigned s = offer.start[4:1];
      int unsigned read[2];
      bit first_now = enable_i && !block_faulty(offer);
      bit rows_lost;
      bit exp_tags;
      for (int k = 0; k < 2; k++) read[k] = window_read(block_window(offer, k));

      // a P2 block whose rows are not both held is not taken, and waits as the head
      rows_lost = enable_i && (read[0] == 0 || read[1] == 0);
      if (!enable_i || (read[0] == 1 && read[1] == 1)) exp_tags = 1;
      else if (rows_lost) exp_tags = 0;
      else exp_tags = tags_ready_o;
      // the hit outputs serve heads only
      if (tags_ready_o !== exp_tags || hit_first_o !== 1'b0 || hit_full_o !== 1'b0) begin
        fail($sformatf(
             "P2 block %h start %h: tags_ready %b hit_first %b hit_full %b, expected %b 0 0",
             offer.ptr,
             offer.start,
             tags_ready_o,
             hit_first_o,
             hit_full_o,
             exp_tags
             ));
      end
      if (rows_lost) begin
        cov_p2_rows_lost++;
        if (fast_ready_o !== 1'b0) begin
          fail($sformatf(
               "P2 block %h start %h: fast_ready_o %b with rows not held",
               offer.ptr,
               offer.start,
               fast_ready_o
               ));
        end
      end
      if (tags_ready_o === 1'b1 && enable_i) begin
        for (int k = 0; k < 2; k++) if (read[k] == 2) read[k] = 1;
      end
      lookup_rows(offer.start, offer_row);
      for (int m = 3; m >= 0; m--) begin
        view_c v;
        int unsigned e;
        if ((read[0] == 0 && m[0]) || (read[0] == 1 && !m[0]) || (read[1] == 0 && m[1]) ||
            (read[1] == 1 && !m[1])) begin
          continue;
        end
        v = lookup_view(offer, m[1:0]);
        e = entry_of(v, offer);
        p2_cands.push_back(v);
        p2_cand_entry.push_back(e);
        p2_cand_first.push_back(first_now && v.starts[s+e]);
        for (int k = 0; k < 2; k++) if (v.ways[k] != 0) offer_bank_hit[v.wpa[k][5]] = 1;
      end
      // touches may name the hit ways of any reading
      view = new();
      foreach (p2_cands[c]) begin
        for (int k = 0; k < 2; k++) begin
          view.wpa[k] = p2_cands[c].wpa[k];
          view.ways[k] |= p2_cands[c].ways[k];
        end
      end
      cov_p2_dual++;
      // like the FTQ, offer a P2 block to the fast path unless the cache is off or it faults
      go_fast = first_now;
      if (go_fast && rand_steer && $urandom() % 100 < 3) go_fast = 0;
      fast_valid_i = go_fast && sp_ready;
    end else if (steer_valid_i) begin
      int unsigned s = offer.start[4:1];
      int unsigned read[2];
      bit matched = 0;
      for (int k = 0; k < 2; k++) read[k] = window_read(block_window(offer, k));
      if (!enable_i || block_faulty(offer)) exp_ready = 1;
      else if (read[0] == 0 || read[1] == 0) exp_ready = 0;
      else if (read[0] == 1 && read[1] == 1) exp_ready = 1;
      else exp_ready = tags_ready_o;
      // a head also waits while a write that has waited its limit may take the arrays
      if (exp_ready && enable_i && !block_faulty(
              offer
          ) && !offer_p2_now && (wr_cur != null || wr_dropped) &&
              cycle - wr_since >= FillWaitLimit) begin
        exp_ready = tags_ready_o;
        if (tags_ready_o === 1'b0) cov_steal_wait++;
      end
      if (tags_ready_o !== exp_ready) begin
        fail($sformatf(
             "block %h start %h: tags_ready_o %b, expected %b",
             offer.ptr,
             offer.start,
             tags_ready_o,
             exp_ready
             ));
        dump_view(lookup_view(offer, 2'b11));
      end

      // ready tags mean that both rows are held, also in a bank the bench lost track of
      if (tags_ready_o === 1'b1 && enable_i && !block_faulty(offer)) begin
        for (int k = 0; k < 2; k++) if (read[k] == 2) read[k] = 1;
      end

      // rows that only the hold copies keep
      lookup_rows(offer.start, offer_row);
      hold_used = 0;
      if (exp_ready && enable_i && !block_faulty(offer)) begin
        for (int b = 0; b < 2; b++) begin
          if (row_read(b, offer_row[b]) == 0 && row_hold(b, offer_row[b]) == 1) begin
            hold_used = 1;
            if (tag_read_bank == b) cov_hold_tag_read++;
          end
        end
      end
      cov_hold_ready += hold_used;
      if (hold_written && !exp_ready) cov_hold_write++;

      // banks where the offered block may hit, whether or not its other bank is held
      begin
        view_c held_view = lookup_view(offer, {read[1] != 0, read[0] != 0});
        for (int k = 0; k < 2; k++) begin
          if (read[k] == 2 || held_view.ways[k] != 0) offer_bank_hit[held_view.wpa[k][5]] = 1;
        end
      end

      // rows not read: the block waits and its lookup is repeated
      hold = tags_ready_o !== 1'b1;
      if (hold) begin
        read = '{0, 0};
        cov_tags_wait++;
      end
      // every reading of the open banks, the most windows first
      for (int m = 3; m >= 0 && !matched; m--) begin
        view_c v;
        int unsigned e;
        bit first;
        bit full;
        if ((read[0] == 0 && m[0]) || (read[0] == 1 && !m[0]) || (read[1] == 0 && m[1]) ||
            (read[1] == 1 && !m[1])) begin
          continue;
        end
        v = lookup_view(offer, m[1:0]);
        e = entry_of(v, offer);
        first = v.starts[s+e];
        full = v.covers(s, e, offer.len);
        if (view == null || (hit_first_o === first && hit_full_o === full)) begin
          view = v;
          entry = e;
          exp_first = first;
          exp_full = full;
          matched = hit_first_o === first && hit_full_o === full;
        end
      end
      if (trace && steer_valid_i) begin
        $display("%0d: offer %h start %h len %0d prov %b entry %0d", cycle, offer.ptr, offer.start,
                 offer.len, offer.provisional, entry);
      end
      if (!matched && !hold) begin
        fail($sformatf(
             "block %h start %h len %0d entry %0d: hit_first %b hit_full %b, expected %b %b",
             offer.ptr,
             offer.start,
             offer.len,
             entry,
             hit_first_o,
             hit_full_o,
             exp_first,
             exp_full
             ));
        dump_view(view);
      end
      last_hit_first = exp_first;
      last_hit_full  = exp_full;
      if (hold_used && matched && (exp_first || exp_full)) cov_hold_hit++;
      go_fast = matched && !hold && (offer.provisional ? exp_first : exp_full);
      if (go_fast && rand_steer && $urandom() % 100 < 3) go_fast = 0;
      fast_valid_i = go_fast && (!offer.provisional || sp_ready);
    end

    #1;
    fast_hs = fast_valid_i && fast_ready_o;
    slow_take = steer_valid_i && !go_fast && !hold && sp_ready;
    steer_fire_i = fast_hs || slow_take;
    if (steer_valid_i) last_fast = fast_hs;

    // the block after the offered one
    if (!upcoming_valid && !do_squash) begin
      if (offer_q.size() != 0) begin
        upcoming = offer_q.pop_front();
        upcoming_final_len = final_len_q.pop_front();
        upcoming_valid = 1;
      end else if (rand_steer && $urandom() % 100 < 80) begin
        upcoming = random_block($urandom() % 100 < prov_pct);
        upcoming_final_len = upcoming.len;
        if (upcoming.provisional && $urandom() % 100 < 30) begin
          upcoming_final_len = 1 + $urandom() % 16;
          if (upcoming.start[11:5] == 7'h7f && !upcoming.trans.crosses &&
              upcoming.start[4:1] + upcoming_final_len > 16) begin
            upcoming_final_len = 16 - upcoming.start[4:1];
          end
        end
        upcoming_valid = 1;
      end
    end

    // the FTQ names the block after one that may go, and otherwise the block it offers next
    look_valid = steer_valid_i || upcoming_valid;
    look = steer_valid_i ? offer : upcoming;
    if (steer_valid_i && tags_ready_o === 1'b1 && (rule_lookups || steer_fire_i)) begin
      look_valid = upcoming_valid;
      look = upcoming;
    end

    // the block offered next
    next_valid = 0;
    next = '0;
    if (steer_valid_i && !steer_fire_i) begin
      next_valid = 1;
      next = offer;
      // a waiting provisional block takes its final range when P3 writes it
      if (offer.provisional) begin
        next.provisional = 0;
        next.len = BlockLenWidth'(offer_final_len);
        next.target = offer.start + vaddr_t'(2 * offer_final_len);
      end
    end else if (!do_squash && upcoming_valid) begin
      int unsigned final_len = upcoming_final_len;
      next = upcoming;
      next_valid = 1;
      upcoming_valid = 0;
      next.ptr = next_ptr;
      next_ptr = ftq_inc(next_ptr);
      offer_final_len = final_len;
      if (next.provisional) begin
        int unsigned due = cycle + 2;
        if ($urandom() % 100 < late_final_pct) due += 1 + $urandom() % 3;
        if (due <= fin_last_due) due = fin_last_due + 1;
        fin_last_due = due;
        begin
          end_spec_t e = '{slots: '0, fall_len: final_len, pick: 2};
          if (end_spec.exists(next.start)) begin
            e = end_spec[next.start];
            final_len = spec_len(e);
          end
          fin_q.push_back('{next.ptr, next.start, final_len, final_len != next.len, due, e});
        end
      end
    end
    // The copy of the next offer. A block that waits is queued in the FTQ, and
    // a new one may come from P2, whose start moved there from P1 in this cycle
    // or earlier.
    steer_load_i = 1;
    steer_next_i.queued = next_valid;
    steer_next_i.offset = next.start[PageOffsetWidth-1:1];
    steer_next_i.len = next.len;
    steer_next_i.ppn0 = next.trans.ppn0;
    steer_next_i.crosses = next.trans.crosses;
    steer_next_i.ppn1 = next.trans.ppn1;
    steer_next_i.fault = block_faulty(next);
    if (next_valid && !(steer_valid_i && !steer_fire_i) && $urandom() % 100 < p2_pct) begin
      // as in the FTQ, only a provisional block comes straight from P2
      steer_next_i.queued = !next.provisional;
      if (!p2_known || p2_offset != next.start[PageOffsetWidth-1:1] || $urandom() % 2) begin
        p1_fire_i   = 1;
        p1_offset_i = next.start[PageOffsetWidth-1:1];
      end else begin
        cov_p2_held_start++;
      end
    end else if ($urandom() % 100 < 30) begin
      p1_fire_i = 1;
      p1_offset_i = upcoming_valid && $urandom() % 2 ? upcoming.start[PageOffsetWidth-1:1] :
          (PageOffsetWidth - 1)'($urandom());
    end
    if (!next_valid) begin
      steer_next_i = '0;
      steer_next_i.offset = (PageOffsetWidth - 1)'($urandom());
    end
    if (p1_fire_i) begin
      p2_offset = p1_offset_i;
      p2_known  = 1;
    end

    if (look_valid && !(do_squash && !rule_lookups)) begin
      int unsigned r = rand_steer ? $urandom() % 100 : 99;
      lookup_valid_i = r >= 4;
      lookup_start_i = look.start;
      if (r >= 4 && r < 7) lookup_start_i[10:5] = lookup_start_i[10:5] ^ (6'd1 << ($urandom() % 6));
      else if (r >= 7 && r < 10) lookup_start_i[VaddrWidth-1:11] = $urandom();
    end else if (rand_steer && $urandom() % 100 < 20) begin
      lookup_valid_i = 1;
      lookup_start_i = {$urandom(), $urandom()};
    end
    if (busy_left != 0) begin
      lookup_valid_i = 1;
      busy_left--;
    end

    #1;
    // a clear in the cycle that grants a write
    meet_now = 0;
    if (meet_kind != 0 && fill_wr_valid_i && fill_wr_ready_o && !steer_valid_i && !do_squash &&
        wr_cur != null) begin
      meet_now = meet_kind;
      case (meet_kind)
        1: void'(add_kill(1, wr_cur.line_set, wr_cur.owner));
        2: begin
          fencei_i = 1;
          squash_i.valid = 1;
          squash_i.all = 1;
          squash_i.keep_ptr = fq.size() != 0 ? ftq_dec(fq[0].blk.ptr) : last_ptr;
          do_squash = 1;
          do_all = 1;
        end
        default: enable_i = 0;
      endcase
      drive_kills();
      wr_cur.meet = 1;
      meet_kind   = 0;
    end

    #1;
    tag_grant = fill_tag_req_valid_i && fill_tag_req_ready_o;
    wr_grant  = fill_wr_valid_i && fill_wr_ready_o;
    if ((fast_valid_i && fast_ready_o) != fast_hs) fail("fast_ready_o changed within the cycle");
    if (fast_hs) disp_view[cycle] = view;
    if (steer_valid_i && fast_hs && view != null && entry == 1) cov_entry1++;

    if (fq.size() != 0) wr_fast_busy = 1;

    // The cache keeps or drops a P2 block in the cycle after its final record.
    foreach (p2_final_q[k]) begin
      p2_final_t d = p2_final_q[k];
      int at = -1;
      foreach (fq[i]) if (at < 0 && fq[i] == d.f) at = i;
      // a squash took it out since
      if (at < 0) continue;
      if (cancel_valid_o === 1'b1 && cancel_ptr_o == d.fin.ptr) begin
        if (d.keep < 0) begin
          fail($sformatf(
               "P2 block %h start %h len %0d kept, which no reading of its rows allows",
               d.fin.ptr,
               d.f.blk.start,
               d.fin.len
               ));
          fq.delete(at);
        end else begin
          d.f.view  = d.f.cands[d.keep];
          d.f.entry = d.f.cand_entry[d.keep];
          d.f.resolve(d.fin.len, d.fin.slots, d.fin.taken, d.fin.taken_slot, d.fin.target);
          cancel_q.push_back('{d.f.blk.ptr, cycle + 1, 0});
          cov_p2_kept++;
          if (d.fin.len != d.f.blk.len) cov_p2_changed++;
        end
      end else begin
        if (!d.may_drop) begin
          fail($sformatf(
               "P2 block %h start %h len %0d dropped, though it hit",
               d.fin.ptr,
               d.f.blk.start,
               d.fin.len
               ));
          dump_view(d.f.cands[0]);
        end
        cov_p2_dropped++;
        fq.delete(at);
      end
    end
    p2_final_q.delete();

    // P3 records reach F1
    if (final_valid_i) begin
      foreach (fq[i]) begin
        if (!fq[i].resolved && !fq[i].final_seen && fq[i].blk.ptr == final_i.ptr && fq[i].p2) begin
          int keep = -1;
          bit may_drop = 0;
          int unsigned s = fq[i].blk.start[4:1];
          foreach (fq[i].cands[c]) begin
            bit covers = fq[i].cands[c].covers(s, fq[i].cand_entry[c], final_i.len);
            if (fq[i].cand_keep[c] && covers && keep < 0) keep = c;
            if (!fq[i].cand_keep[c] || !covers) may_drop = 1;
          end
          // a squash of this cycle drops the block from F1 before its record
          if (squash_i.valid && (squash_i.all || ftq_younger(final_i.ptr, squash_i.keep_ptr))) begin
            may_drop = 1;
          end
          fq[i].final_seen = 1;
          p2_final_q.push_back('{fq[i], final_i, keep, may_drop});
          break;
        end
        if (!fq[i].resolved && fq[i].blk.ptr == final_i.ptr) begin
          fq[i].resolve(final_i.len, final_i.slots, final_i.taken, final_i.taken_slot,
                        final_i.target);
          if (trace) begin
            $display("%0d: final of block %h start %h len %0d -> covered %b", cycle, final_i.ptr,
                     fq[i].blk.start, final_i.len, fq[i].covered);
            dump_view(fq[i].view);
          end
          if (fq[i].covered) begin
            cancel_q.push_back('{fq[i].blk.ptr, cycle + 2, 0});
            cov_cancel++;
          end else begin
            cov_bounce++;
            fq.delete(i);
          end
          break;
        end
      end
    end

    // An offered block that F1 takes in, dispatched or not, or a line write
    // that may change the read data replaces a provisional block still
    // waiting there for its record.
    if (((steer_valid_i && fast_ready_o === 1'b1) || wr_grant) && !do_squash) begin
      for (int i = fq.size() - 1; i >= 0; i--) begin
        if (!fq[i].resolved && !fq[i].final_seen) begin
          fq.delete(i);
          cov_preempt++;
        end
      end
    end

    // tag read answer
    if (rsp_due) begin
      if (fill_tag_rsp_valid_o !== 1'b1) begin
        fail("no tag read answer in the cycle after the grant");
      end else begin
        for (int w = 0; w < UcWays; w++) begin
          if (fill_tag_rsp_o.valid[w] != rsp_valid_before[w] &&
              fill_tag_rsp_o.valid[w] != rsp_valid_after[w]) begin
            fail($sformatf(
                 "tag read of bank %0d row %0d: way %0d valid %b, expected %b",
                 rsp_index.bank,
                 rsp_index.row,
                 w,
                 fill_tag_rsp_o.valid[w],
                 rsp_valid_after[w]
                 ));
          end else if (fill_tag_rsp_o.valid[w] && fill_tag_rsp_o.tags[w] != rsp_tags[w]) begin
            fail($sformatf(
                 "tag read of bank %0d row %0d: way %0d tag %h, expected %h",
                 rsp_index.bank,
                 rsp_index.row,
                 w,
                 fill_tag_rsp_o.tags[w],
                 rsp_tags[w]
                 ));
          end
        end
        if (rsp_job != null && rsp_job.state == JobRsp) plan(rsp_job, fill_tag_rsp_o);
      end
      rsp_due = 0;
      rsp_job = null;
    end else if (fill_tag_rsp_valid_o !== 1'b0) begin
      fail("tag read answer without a grant");
    end

    // Fill grants. A lookup of rows that both banks hold, in their read registers
    // or their hold copies, leaves the arrays free. A hold copy that captures in
    // this cycle is replaced by the read row, so only the read row counts then.
    lookup_rows(lookup_start_i, lookup_row);
    for (int b = 0; b < 2; b++) begin
      int unsigned read = row_read(b, lookup_row[b]);
      int unsigned kept = row_hold(b, lookup_row[b]);
      int unsigned capture = steer_valid_i ? row_read(b, offer_row[b]) : 0;
      if (capture == 1) kept = 0;
      else if (capture == 2 && kept == 1) kept = 2;
      if (read == 1 || kept == 1) held_row[b] = 1;
      else if (read == 2 || kept == 2) held_row[b] = 2;
      else held_row[b] = 0;
    end
    need = lookup_valid_i && enable_i && !(held_row[0] == 1 && held_row[1] == 1);
    // an open bank leaves the need for a read open too, unless the other bank lacks its row
    need_open = need && held_row[0] != 0 && held_row[1] != 0;
    busy = need && !need_open;
    if (lookup_valid_i && steer_valid_i && lookup_row == offer_row && !need &&
        (tag_grant || wr_grant)) begin
      cov_same_pair++;
    end
    if (tag_grant && wr_grant) fail("tag read and line write granted in one cycle");
    redirect_gap = last_all != 0 && cycle <= last_all + 2;
    if (redirect_gap && (tag_grant || wr_grant))
      fail("fill grant in the two cycles after a squash with all");
    if (fill_tag_req_valid_i) begin
      int unsigned waited = cycle - tag_since;
      if (tag_grant && busy && waited < FillWaitLimit) begin
        fail($sformatf("tag read granted over a lookup after %0d cycles", waited));
      end else if (tag_grant && busy) begin
        cov_wait_grant++;
      end else if (!tag_grant && waited >= FillWaitLimit + fill_wr_valid_i &&
                   cycle > last_clear + FillWaitLimit + 1 && cycle > last_all + FillWaitLimit + 3 &&
                   enable_i && !fencei_i) begin
        fail($sformatf("tag read still waiting after %0d cycles", waited));
      end else if (!tag_grant && !need && !wr_grant && !redirect_gap && enable_i && !fencei_i) begin
        fail("tag read refused in a cycle without a lookup");
      end
    end
    if (fill_wr_valid_i) begin
      int unsigned waited = cycle - wr_since;
      if (wr_grant && busy && waited < FillWaitLimit) begin
        fail($sformatf("line write granted over a lookup after %0d cycles", waited));
      end else if (wr_grant && busy) begin
        cov_wait_grant++;
      end else if (!wr_grant && !wr_fast_busy && waited >= FillWaitLimit + fill_tag_req_valid_i &&
                   cycle > last_clear + FillWaitLimit + 1 && cycle > last_all + FillWaitLimit + 3 &&
                   enable_i && !fencei_i) begin
        fail($sformatf("line write still waiting after %0d cycles", waited));
      end else if (!wr_grant && !wr_fast_busy && !need && !fast_hs && !tag_grant && !redirect_gap && enable_i &&
                   !fencei_i && !(offer_bank_hit[fill_wr_i.index.bank] && fast_ready_o === 1'b1) &&
                   !(offer_p2_now && fast_ready_o === 1'b1)) begin
        // a write may also wait for an offered block that hits in its bank while F1 can take it
        fail($sformatf(
             "line write of bank %0d row %0d refused in a free cycle (offered %b, hit banks %b)",
             fill_wr_i.index.bank,
             fill_wr_i.index.row,
             steer_valid_i,
             offer_bank_hit
             ));
        if (steer_valid_i) dump_view(lookup_view(offer, 2'b11));
      end
      if (wr_grant && fast_hs && !offer_p2_now &&
          view.ways[fill_wr_i.index.bank != view.wpa[0][5]] != 0) begin
        fail("line write granted while the fast path reads its bank");
      end
    end

    if (!enable_i || fencei_i) last_clear = cycle;
    if (squash_i.valid && squash_i.all) last_all = cycle;

    check_early();
    check_alloc();
    check_misc();

    // model: invalidation, write, kills, clears
    if (tag_grant) begin
      for (int w = 0; w < UcWays; w++) begin
        valid_then[w] = lines[fill_tag_req_i.bank][fill_tag_req_i.row][w].valid;
      end
    end
    if (fill_inv_valid_i) begin
      for (int w = 0; w < UcWays; w++) begin
        if (fill_inv_i.ways[w]) lines[fill_inv_i.index.bank][fill_inv_i.index.row][w].valid = 0;
      end
    end
    if (wr_grant) begin
      wr = fill_wr_i;
      if (fill_inv_valid_i && fill_inv_i.ways[wr.way]) cov_inv_same_way++;
      lines[wr.index.bank][wr.index.row][wr.way] = '{
          valid: 1,
          tag: wr.tag,
          owner: wr.owner_way,
          next_valid: wr.next_valid,
          next_way: wr.next_way,
          data: wr.line
      };
      age[wr.index.bank][wr.index.row][wr.way] = cycle;
      void'(wr_cur.wr.pop_front());
      wr_since = cycle + 1;
      wr_fast_busy = 0;
      if (wr_cur.wr.size() == 0) begin
        wr_cur.state = JobDone;
        wr_cur = null;
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (kill_valid_i[port]) begin
        int unsigned n = model_kill(kill_set_i[port], kill_way_i[port]);
        foreach (jobs[i]) begin
          if (jobs[i].state != JobDone && job_hit_by_kill(
                  jobs[i], kill_set_i[port], kill_way_i[port]
              )) begin
            jobs[i].state = JobDone;
          end
        end
        if (n != 0) cov_owner_kill++;
      end
    end
    if (fencei_i || !enable_i) begin
      model_clear_all();
      drop_jobs();
    end
    // the clear may also take the grant away, which leaves the line out too
    if (meet_now != 0 && (!wr_grant || !lines[wr.index.bank][wr.index.row][wr.way].valid)) begin
      if (meet_now == 1) cov_kill_meets_write++;
      else if (meet_now == 2) cov_fence_meets_write++;
      else cov_off_meets_write++;
    end
    if (tag_grant) begin
      rsp_due = 1;
      rsp_index = fill_tag_req_i;
      rsp_valid_before = valid_then;
      for (int w = 0; w < UcWays; w++) begin
        rsp_valid_after[w] = lines[rsp_index.bank][rsp_index.row][w].valid;
        rsp_tags[w] = lines[rsp_index.bank][rsp_index.row][w].tag;
      end
      if (tag_cur.state == JobTag) tag_cur.state = JobRsp;
      rsp_job = tag_cur;
      tag_cur = null;
      cov_tag_reads++;
    end

    // fast dispatch
    if (fast_hs) begin
      frec_c f = new();
      f.blk = offer;
      f.view = view;
      f.entry = entry;
      f.dispatched = cycle;
      if (offer_p2_now) begin
        f.p2 = 1;
        foreach (p2_cands[c]) begin
          bit stale = wr_grant || fencei_i;
          for (int k = 0; k < 2; k++) begin
            uc_index_t idx = uc_index(p2_cands[c].wpa[k]);
            for (int w = 0; w < UcWays; w++) begin
              if (p2_cands[c].ways[k][w] && line_lost(idx.bank, idx.row, w)) stale = 1;
            end
          end
          if (stale && p2_cand_first[c]) cov_p2_stale++;
          f.cands.push_back(p2_cands[c]);
          f.cand_entry.push_back(p2_cand_entry[c]);
          f.cand_keep.push_back(p2_cand_first[c] && !stale);
        end
      end
      if (!offer.provisional)
        f.resolve(offer.len, offer.slots, offer.taken, offer.taken_slot, offer.target);
      fq.push_back(f);
    end
    if (steer_fire_i) begin
      fired_full[offer.start] = fast_hs && last_hit_full;
      fired_hold[offer.start] = hold_used;
      prev_fell = !offer.taken;
      last_ptr = offer.ptr;
      if (rand_fill && !fast_hs && jobs.size() < 4 && $urandom() % 100 < 50) fill_from_block(offer);
    end
    offer_valid = next_valid;
    offer = next;
    offer_p2 = !steer_next_i.queued;
    if (do_squash) squash_model(squash_i.keep_ptr, squash_i.all);

    // Hold copies take the read rows of the offered block, and a write of the
    // held row wins over a capture in the same cycle.
    hold_written = 0;
    if (steer_valid_i) lookup_rows(steer_block_i.start, offer_row);
    for (int b = 0; b < 2; b++) begin
      bit write_bank = wr_grant && fill_wr_i.index.bank == b;
      if (steer_valid_i) begin
        int unsigned read = row_read(b, offer_row[b]);
        if (read == 1 && write_bank && fill_wr_i.index.row == offer_row[b])
          cov_hold_capture_write++;
        if (read == 1) begin
          hold_rows[b] = '0;
          hold_rows[b][offer_row[b]] = 1;
          hold_sure[b] = 1;
        end else if (read == 2 && row_hold(b, offer_row[b]) != 1) begin
          hold_rows[b][offer_row[b]] = 1;
          hold_sure[b] = 0;
        end
      end
      if (write_bank && hold_rows[b][fill_wr_i.index.row]) begin
        if (hold_sure[b] && steer_valid_i && !steer_fire_i && offer_row[b] == fill_wr_i.index.row)
          hold_written = 1;
        hold_rows[b][fill_wr_i.index.row] = 0;
      end
    end
    tag_read_bank = tag_grant ? int'(fill_tag_req_i.bank) : -1;

    // A bank taken by the fill port loses the lookup when it needed the bank. A
    // lookup that needs a read, or any lookup in the two cycles after a squash
    // with all, reads both rows.
    for (int b = 0; b < 2; b++) begin
      bit fill_bank = (tag_grant && fill_tag_req_i.bank == b) || (wr_grant && fill_wr_i.index.bank == b);
      if (fill_bank) begin
        read_rows[b] = '0;
        read_sure[b] = 1;
        if (busy) cov_lost_lookup++;
      end else if ((need && (tag_grant || wr_grant)) || (lookup_valid_i && !enable_i)) begin
        read_rows[b][lookup_row[b]] = 1;
        read_sure[b] = 0;
      end else if (lookup_valid_i && (need || redirect_gap) && !need_open) begin
        read_rows[b] = '0;
        read_rows[b][lookup_row[b]] = 1;
        read_sure[b] = 1;
      end else if (need_open && row_read(b, lookup_row[b]) != 1) begin
        read_rows[b][lookup_row[b]] = 1;
        read_sure[b] = 0;
      end
    end

    if (trace) begin
      $display(
          "%0d: look %b %h tag %b/%b wr %b/%b inv %b steer %b %h hit %b%b fast %b/%b alloc %b/%b kill %b fence %b en %b squash %b",
          cycle, lookup_valid_i, lookup_start_i, fill_tag_req_valid_i, fill_tag_req_ready_o,
          fill_wr_valid_i, fill_wr_ready_o, fill_inv_valid_i, steer_valid_i, steer_block_i.start,
          hit_first_o, hit_full_o, fast_valid_i, fast_ready_o, alloc_valid_o, alloc_ready_i,
          kill_valid_i, fencei_i, enable_i, squash_i.valid);
      $display("%0d:   wr bank %0d row %0d way %0d, read %h %h %b%b, hold %h %h %b%b", cycle,
               fill_wr_i.index.bank, fill_wr_i.index.row, fill_wr_i.way, read_rows[0], read_rows[1],
               read_sure[0], read_sure[1], hold_rows[0], hold_rows[1], hold_sure[0], hold_sure[1]);
    end

    // drop finished jobs
    for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].state == JobDone) jobs.delete(i);
  endtask

  function automatic bit touched(int unsigned from, uc_index_t idx, int unsigned way);
    for (int unsigned c = from; c <= from + 2; c++) begin
      if (!touch_log.exists(c)) continue;
      for (int t = 0; t < 2; t++) begin
        if (touch_log[c][t].valid && touch_log[c][t].index == idx && touch_log[c][t].ways[way])
          return 1;
      end
    end
    return 0;
  endfunction

  function automatic void check_early();
    // an early redirect names the block in F2, the oldest one not allocated yet
    if (older_now && fq.size() != 0 && fq[0].resolved && fq[0].early && !fq[0].early_seen)
      cov_early_waits++;
    if (early_valid_o === 1'b1) begin
      if (older_now) begin
        fail($sformatf("early redirect for block %h while an older block is not allocated",
                       early_o.ptr));
      end else if (fq.size() == 0 || !fq[0].resolved || !fq[0].early || early_o.ptr != fq[0].blk.ptr) begin
        fail($sformatf("early redirect for block %h", early_o.ptr));
      end else if (early_o.offset != BlockOffsetWidth'(fq[0].early_offset) ||
                   early_o.taken != fq[0].early_taken) begin
        fail($sformatf(
             "early redirect of block %h at %0d taken %b, expected %0d %b",
             early_o.ptr,
             early_o.offset,
             early_o.taken,
             fq[0].early_offset,
             fq[0].early_taken
             ));
      end
      fq[0].early_seen = 1;
    end else if (early_valid_o !== 1'b0) begin
      fail("early_valid_o unknown");
    end
  endfunction

  function automatic void check_alloc();
    bit hs = alloc_valid_o && alloc_ready_i;
    // a block dropped by the squash of its allocation cycle need not report its end
    bit dropped = squash_i.valid && (squash_i.all || ftq_younger(alloc_o.ptr, squash_i.keep_ptr));
    if (alloc_held && (alloc_valid_o !== 1'b1 || alloc_o != alloc_last)) begin
      fail("allocation withdrawn or changed while it waited");
    end
    if (hs) begin
      if (fq.size() == 0) begin
        fail($sformatf("allocation of block %h with no fast-path block expected", alloc_o.ptr));
      end else if (!fq[0].resolved) begin
        fail($sformatf("allocation of block %h valid_then its final record", alloc_o.ptr));
      end else begin
        frec_c f;
        int unsigned s;
        int later = -1;
        // after a lost block, follow the cache to the block it allocates
        foreach (fq[i])
        if (later < 0 && i > 0 && fq[i].resolved && fq[i].blk.ptr == alloc_o.ptr) later = i;
        if (fq[0].blk.ptr != alloc_o.ptr && later > 0) begin
          fail($sformatf(
               "block %h start %h never allocated, block %h allocated",
               fq[0].blk.ptr,
               fq[0].blk.start,
               alloc_o.ptr
               ));
          repeat (later) void'(fq.pop_front());
        end
        f = fq.pop_front();
        if (f.early && !f.early_seen) begin
          fail($sformatf(
               "block %h start %h len %0d allocated without its early redirect at %0d",
               f.blk.ptr,
               f.blk.start,
               f.blk.len,
               f.early_offset
               ));
        end
        s = f.blk.start[4:1];
        if (alloc_o != f.alloc) begin
          fail($sformatf(
               "block %h start %h: alloc ptr %h count %0d first %h exit %h fell %b fast %b, expected %h %0d %h %h %b %b",
               f.blk.ptr,
               f.blk.start,
               alloc_o.ptr,
               alloc_o.count,
               alloc_o.first_pc,
               alloc_o.exit_pc,
               alloc_o.fell_through,
               alloc_o.from_fast,
               f.alloc.ptr,
               f.alloc.count,
               f.alloc.first_pc,
               f.alloc.exit_pc,
               f.alloc.fell_through,
               f.alloc.from_fast
               ));
          dump_view(f.view);
        end else begin
          for (int i = 0; i < f.alloc.count; i++) begin
            if (alloc_uops_o[i] != f.uops[i]) begin
              fail($sformatf(
                   "block %h start %h len %0d entry %0d: lane %0d differs:%s",
                   f.blk.ptr,
                   f.blk.start,
                   f.blk.len,
                   f.entry,
                   i,
                   uop_diff(
                       alloc_uops_o[i], f.uops[i]
                   )
                   ));
              break;
            end
          end
        end
        if (!dropped && (end_valid_o !== 1'b1 || end_pc_o != f.end_pc || end_straddle_o != f.straddle)) begin
          fail($sformatf(
               "block %h: end valid %b pc %h straddle %b, expected 1 %h %b",
               f.blk.ptr,
               end_valid_o,
               end_pc_o,
               end_straddle_o,
               f.end_pc,
               f.straddle
               ));
        end
        for (int k = 0; k < 2; k++) begin
          for (int w = 0; w < UcWays; w++) begin
            if (f.used[k][w] && !touched(f.dispatched, uc_index(f.view.wpa[k]), w)) begin
              fail($sformatf(
                   "block %h read way %0d of window %h without touch_o", f.blk.ptr, w, f.view.wpa[k]
                   ));
            end
          end
        end
        cov_allocs++;
        cov_hit_offset[s]++;
        if (f.alloc.count == MaxBlockUops) cov_hit_17++;
        if (f.blk.start[4:1] + f.blk.len > 16 && f.used[1] != 0) cov_hit_cross++;
        if ($countones(f.used[0]) + $countones(f.used[1]) > 1) cov_multi_line_hit++;
        if ($countones(f.used[0]) > 1 || $countones(f.used[1]) > 1) cov_chains_hit++;
      end
    end
    if (ev_block_o !== hs && !(hs && dropped)) begin
      fail($sformatf("ev_block_o %b with allocation %b", ev_block_o, hs));
    end
    if (end_valid_o === 1'b1 && !hs) fail("end_valid_o without an allocation");
    alloc_held = alloc_valid_o && !alloc_ready_i && !squash_i.valid;
    alloc_last = alloc_o;
    if (fq.size() != 0 && fq[0].resolved && alloc_ready_i && !hs) begin
      fq[0].waited++;
      if (fq[0].waited == AllocLimit) begin
        fail($sformatf("block %h start %h not allocated", fq[0].blk.ptr, fq[0].blk.start));
      end
    end
    foreach (fq[i]) begin
      if (!fq[i].resolved && cycle - fq[i].dispatched > 60) $fatal(1, "bench: no final record");
    end
  endfunction

  function automatic void check_misc();
    int found = -1;
    if (cancel_valid_o === 1'b1) begin
      foreach (cancel_q[i]) if (found < 0 && cancel_q[i].ptr == cancel_ptr_o) found = i;
      if (found < 0) fail($sformatf("cancel of block %h, which F1 does not keep", cancel_ptr_o));
      else cancel_q.delete(found);
    end
    for (int i = cancel_q.size() - 1; i >= 0; i--) begin
      if (cycle >= cancel_q[i].due) begin
        if (!cancel_q[i].optional) fail($sformatf("no cancel for block %h", cancel_q[i].ptr));
        cancel_q.delete(i);
      end
    end


    // touches come from ways a dispatch of the last three cycles hit
    touch_log[cycle][0] = touch_o[0];
    touch_log[cycle][1] = touch_o[1];
    for (int t = 0; t < 2; t++) begin
      bit [UcWays-1:0] allowed = '0;
      if (!touch_o[t].valid) continue;
      for (int unsigned c = cycle - 2; c <= cycle; c++) begin
        if (!disp_view.exists(c)) continue;
        for (int k = 0; k < 2; k++) begin
          if (uc_index(disp_view[c].wpa[k]) == touch_o[t].index) allowed |= disp_view[c].ways[k];
        end
      end
      if ((touch_o[t].ways & ~allowed) != 0) begin
        fail($sformatf(
             "touch_o[%0d] names ways %b of bank %0d row %0d, hit ways %b",
             t,
             touch_o[t].ways,
             touch_o[t].index.bank,
             touch_o[t].index.row,
             allowed
             ));
      end
      for (int w = 0; w < UcWays; w++) begin
        if (touch_o[t].ways[w]) age[touch_o[t].index.bank][touch_o[t].index.row][w] = cycle;
      end
    end
    begin
      int unsigned oldest = cycle;
      int unsigned keys[$];
      foreach (fq[i]) if (fq[i].dispatched < oldest) oldest = fq[i].dispatched;
      foreach (touch_log[c]) if (c + 4 < oldest) keys.push_back(c);
      foreach (keys[i]) touch_log.delete(keys[i]);
      keys.delete();
      foreach (disp_view[c]) if (c + 4 < cycle) keys.push_back(c);
      foreach (keys[i]) disp_view.delete(keys[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset: asserted at any point of a cycle with traffic in flight, every valid
  // and ready output low while it lasts, whatever the inputs
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    model_clear_all();
    for (int s = 0; s < IcacheSets; s++) begin
      for (int w = 0; w < IcacheWays; w++) begin
        if (ic_valid[s][w]) line_version[ic_line[s][w]] = version_of(ic_line[s][w] << 6) + 1;
        ic_valid[s][w] = 0;
      end
    end
    fq.delete();
    jobs.delete();
    tag_cur = null;
    wr_cur  = null;
    rsp_due = 0;
    rsp_job = null;
    cancel_q.delete();
    p2_final_q.delete();
    fin_q.delete();
    fin_last_due = 0;
    offer_valid = 0;
    p2_known = 0;
    read_rows = '{'0, '0};
    read_sure = '{1, 1};
    hold_rows = '{'0, '0};
    hold_sure = '{1, 1};
    upcoming_valid = 0;
    tag_read_bank = -1;
    hold_written = 0;
    prev_fell = 0;
    alloc_held = 0;
    disable_left = 0;
    meet_kind = 0;
    squash_req = 0;
    squash_all_req = 0;
    fence_req = 0;
    touch_log.delete();
    disp_view.delete();
  endfunction

  task automatic reset_in_traffic(int unsigned cycles);
    @(posedge clk_i);
    #($urandom_range(1, 3));
    rst_ni = 0;
    model_reset();
    repeat (cycles) begin
      @(negedge clk_i);
      enable_i = $urandom();
      lookup_valid_i = $urandom();
      lookup_start_i = {$urandom(), $urandom()};
      steer_valid_i = $urandom();
      steer_block_i = random_block(0);
      steer_fire_i = $urandom();
      fast_valid_i = $urandom();
      final_valid_i = $urandom();
      final_i = '0;
      squash_i = '0;
      squash_i.valid = $urandom();
      alloc_ready_i = $urandom();
      alloc_next_ptr_i = $urandom();
      kill_valid_i = $urandom();
      kill_set_i = $urandom();
      kill_way_i = $urandom();
      fencei_i = $urandom();
      fill_tag_req_valid_i = $urandom();
      fill_tag_req_i = $urandom();
      fill_inv_valid_i = $urandom();
      fill_inv_i = $urandom();
      fill_wr_valid_i = $urandom();
      fill_wr_i.index = $urandom();
      fill_wr_i.way = $urandom();
      #3;
      // inside the block only valid outputs are low in reset, readys are free
      if (fill_tag_rsp_valid_o !== 1'b0 || alloc_valid_o !== 1'b0 || cancel_valid_o !== 1'b0 ||
          end_valid_o !== 1'b0 || early_valid_o !== 1'b0 || touch_o[0].valid !== 1'b0 ||
          touch_o[1].valid !== 1'b0 || ev_block_o !== 1'b0) begin
        fail($sformatf(
             "during reset: fast_ready %b tag_ready %b wr_ready %b rsp %b alloc %b cancel %b end %b early %b touch %b%b ev %b",
             fast_ready_o,
             fill_tag_req_ready_o,
             fill_wr_ready_o,
             fill_tag_rsp_valid_o,
             alloc_valid_o,
             cancel_valid_o,
             end_valid_o,
             early_valid_o,
             touch_o[0].valid,
             touch_o[1].valid,
             ev_block_o
             ));
      end
    end
    @(posedge clk_i);
    #1 rst_ni = 1;
    cov_resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  function automatic longint unsigned window_pa(int unsigned page, int unsigned win);
    return (pa_page[page] << 12) | (win << 5);
  endfunction

  function automatic fetch_block_t make_block(int unsigned page, int unsigned win, int unsigned s,
                                              int unsigned len, bit provisional);
    fetch_block_t b = '0;
    b.provisional = provisional;
    b.start = vaddr_t'((va_page[page] << 12) | (win << 5) | (s << 1));
    b.len = BlockLenWidth'(len);
    b.target = b.start + vaddr_t'(2 * len);
    b.trans.ppn0 = PpnWidth'(pa_page[page]);
    b.trans.crosses = win == 127;
    b.trans.ppn1 = win == 127 ? PpnWidth'(pa_page[page+1]) : PpnWidth'(64'h5A5A5A5A5);
    return b;
  endfunction

  // 0: all compressed, 1: all 32-bit, 2: fifteen compressed and an AMO at parcel 15
  function automatic void set_layout(longint unsigned wpa, int unsigned kind);
    layout_t l;
    for (int p = 0; p < UcWindowParcels; p++) begin
      l.size[p]  = kind == 0 ? 1 : kind == 1 ? 2 : (p == 15 ? 2 : 1);
      l.crack[p] = kind == 2 && p == 15;
    end
    layout[wpa>>5] = l;
  endfunction

  task automatic settle();
    int unsigned n = 0;
    while (job_req_q.size() != 0 || jobs.size() != 0 || tag_cur != null || wr_cur != null ||
           rsp_due || fq.size() != 0 || offer_q.size() != 0 || offer_valid || upcoming_valid ||
           fin_q.size() != 0 ||
           cancel_q.size() != 0) begin
      wait_cycles(1);
      if (++n > 1000) $fatal(1, "bench: traffic does not settle");
    end
    wait_cycles(2);
  endtask

  task automatic fill(longint unsigned wpa, int unsigned first, int unsigned stop);
    job_req_q.push_back('{wpa, first, stop});
    settle();
  endtask

  // offers one block; expect is 1 or 0 for the intended full hit, or -1
  task automatic look(fetch_block_t b, int unsigned final_len, int expect_full, string what);
    offer_q.push_back(b);
    final_len_q.push_back(final_len);
    settle();
    if (expect_full >= 0 && last_hit_full != expect_full[0]) begin
      fail($sformatf(
           "directed case %s: block %h len %0d should %s",
           what,
           b.start,
           b.len,
           expect_full ? "hit" : "miss"
           ));
    end
  endtask

  function automatic int unsigned lines_from(longint unsigned wpa, int unsigned first);
    bit [UcWays-1:0] m = window_ways(wpa);
    uc_index_t idx = uc_index(wpa);
    int unsigned n = 0;
    for (int w = 0; w < UcWays; w++)
    if (m[w] && lines[idx.bank][idx.row][w].tag.first == first) n++;
    return n;
  endfunction

  task automatic directed_offsets();
    longint unsigned w2 = window_pa(0, 2);
    longint unsigned w3 = window_pa(0, 3);
    longint unsigned wa = window_pa(4, 8'h40);
    int unsigned end_p;
    set_layout(w2, 2);
    set_layout(w3, 0);
    fill(w2, 0, 16);
    fill(w3, 1, 16);
    if ($countones(window_ways(w2)) != 3)
      fail("directed case 17 micro-ops: window not in three lines");
    for (int s = 0; s < 16; s++) begin
      look(make_block(0, 2, s, 16, 0), 16, 1, "every offset, crossing");
      look(make_block(0, 2, s, 1 + $urandom() % (16 - s), 0), 0, 1, "every offset, inside");
    end
    look(make_block(0, 2, 3, 4, 1), 16, 1, "provisional, final range covered");
    look(make_block(0, 3, 8, 2, 1), 16, -1, "provisional, final range past the cache");

    // random code, every offset, entries after a straddle
    fill(wa, 0, 16);
    end_p = 16;
    for (int unsigned p = 0; p < 16;) begin
      int unsigned size;
      bit crack;
      truth_insn(wa + 2 * p, size, crack);
      p += size;
      end_p = p;
    end
    fill(wa + 32, end_p - 16, 16);
    for (int s = 0; s < 16; s++) look(make_block(4, 8'h40, s, 16 - $urandom() % 3, 0), 0, -1, "");
  endtask

  task automatic directed_chains();
    longint unsigned w = window_pa(1, 8'h7e);
    set_layout(w, 1);
    fill(w, 0, 6);
    look(make_block(1, 8'h7e, 0, 6, 0), 0, 1, "new chain");
    fill(w, 0, 16);
    if (lines_from(w, 6) != 1) fail("directed case append: no line from parcel 6");
    look(make_block(1, 8'h7e, 0, 16, 0), 0, 1, "chain of two lines");
    look(make_block(1, 8'h7e, 4, 8, 0), 0, 1, "block across two lines of a chain");
    fill(w, 2, 10);
    if ($countones(window_ways(w)) != 2) fail("directed case covered fill: lines changed");
    fill(w, 1, 9);
    if ($countones(window_ways(w)) != 1) fail("directed case clash: old chain kept");
    look(make_block(1, 8'h7e, 1, 8, 0), 0, 1, "replacing chain");
    look(make_block(1, 8'h7e, 10, 4, 0), 0, 0, "removed chain");
    fill(w, 11, 16);
    look(make_block(1, 8'h7e, 11, 5, 0), 0, 1, "second chain");
    look(make_block(1, 8'h7e, 1, 14, 0), 0, 0, "gap between chains");

    // the entry parcel is guessed only after a block that fell through
    squash_req = 1;
    wait_cycles(2);
    look(make_block(1, 8'h7e, 0, 4, 0), 0, 0, "no entry parcel after a squash");
    look(make_block(1, 8'h7e, 0, 4, 0), 0, 1, "entry parcel after a fall-through");
  endtask

  task automatic directed_lru();
    longint unsigned w = window_pa(5, 8'h3f);
    set_layout(w, 0);
    fill(w, 0, 2);
    fill(w, 3, 5);
    fill(w, 6, 8);
    if ($countones(window_ways(w)) != 3) fail("directed case three chains: not three lines");
    look(make_block(5, 8'h3f, 6, 2, 0), 0, 1, "third chain");
    look(make_block(5, 8'h3f, 3, 2, 0), 0, 1, "second chain");
    fill(w, 10, 12);
    if (lines_from(w, 0) != 0)
      fail("directed case fourth line: the least recently used chain stays");
    look(make_block(5, 8'h3f, 0, 2, 0), 0, 0, "evicted chain");
    look(make_block(5, 8'h3f, 3, 2, 0), 0, 1, "kept chain");
    look(make_block(5, 8'h3f, 10, 2, 0), 0, 1, "new chain after eviction");
  endtask

  task automatic directed_kills();
    longint unsigned w0 = window_pa(2, 0);
    longint unsigned w1 = window_pa(2, 1);
    longint unsigned whi = window_pa(2, 8'h3f);
    longint unsigned wnext = window_pa(2, 8'h40);
    int way;
    set_layout(w0, 0);
    set_layout(w1, 1);
    set_layout(whi, 1);
    set_layout(wnext, 0);
    fill(w0, 0, 16);
    fill(w1, 0, 16);
    fill(whi, 1, 16);
    fill(wnext, 1, 16);
    look(make_block(2, 0, 4, 16, 0), 0, 1, "both windows of a line");
    look(make_block(2, 8'h3f, 5, 14, 0), 0, 1, "straddle into the next line");

    // another way of the same set kills nothing
    way = ic_find(w0 >> 6);
    kill_q.push_back('{1, (w0 >> 6) & 63, (way + 1) % IcacheWays});
    wait_cycles(2);
    look(make_block(2, 0, 4, 16, 0), 0, 1, "kill of another way");
    kill_q.push_back('{1, (w0 >> 6) & 63, way});
    wait_cycles(2);
    if (window_ways(w0) != 0 || window_ways(w1) != 0)
      fail("directed case owner kill: model kept a line");
    look(make_block(2, 0, 4, 4, 0), 0, 0, "low window after its kill");
    look(make_block(2, 1, 4, 4, 0), 0, 0, "high window after its kill");
    look(make_block(2, 8'h3f, 5, 4, 0), 0, 1, "other line after a kill");
    way = ic_find(wnext >> 6);
    kill_q.push_back('{0, (wnext >> 6) & 63, way});
    wait_cycles(2);
    look(make_block(2, 8'h3f, 5, 4, 0), 0, 0, "straddling line after a kill of the next line");
  endtask

  task automatic directed_meets();
    for (int kind = 1; kind <= 3; kind++) begin
      longint unsigned w = window_pa(3, 2 * kind);
      set_layout(w, 0);
      meet_kind = kind;
      fill(w, 0, 16);
      if (meet_kind != 0) fail("directed case clear meets write: no write granted");
      look(make_block(3, 2 * kind, 0, 4, 0), 0, 0, "line cleared in its write cycle");
      fill(w, 0, 16);
      look(make_block(3, 2 * kind, 0, 16, 0), 0, 1, "line written again");
    end
  endtask

  task automatic directed_busy();
    longint unsigned w = window_pa(3, 8'h41);
    set_layout(w, 0);
    busy_left = 40;
    job_req_q.push_back('{w, 0, 16});
    settle();
    look(make_block(3, 8'h41, 0, 16, 0), 0, 1, "fill written under lookups");
  endtask

  task automatic wait_fired(fetch_block_t b, string what);
    int unsigned n = 0;
    vaddr_t start = b.start;
    while (!fired_full.exists(
        start
    )) begin
      wait_cycles(1);
      if (++n > 80) begin
        fail($sformatf("directed case %s: block %h never steered", what, b.start));
        break;
      end
    end
  endtask

  task automatic wait_until_written();
    int unsigned n = 0;
    while (job_req_q.size() != 0 || jobs.size() != 0 || tag_cur != null || wr_cur != null) begin
      wait_cycles(1);
      if (++n > 80) $fatal(1, "bench: fill not written");
    end
  endtask

  // A block whose tags are ready waits in the steer stage while the lookup reads the
  // rows of the block after it, so only the hold copies keep its rows.
  task automatic directed_hold();
    longint unsigned wa = window_pa(6, 8);
    longint unsigned wx = window_pa(6, 20);
    longint unsigned wy = window_pa(6, 24);
    longint unsigned wc = window_pa(6, 30);
    fetch_block_t first;
    fetch_block_t other;
    fetch_block_t waiting;
    fetch_block_t second;
    int unsigned ready_before;
    int unsigned tag_read_before;
    int unsigned write_before;
    int unsigned pair_before;
    set_layout(wa, 0);
    set_layout(wx, 0);
    set_layout(wy, 0);
    set_layout(wc, 0);
    fill(wa, 0, 8);
    fill(wx, 0, 8);
    fill(wy, 0, 8);
    rule_lookups = 1;
    fired_full.delete();
    fired_hold.delete();

    // a provisional hit waits for the slow path, then goes fast from the hold copies
    sp_ready_pct = 0;
    first = make_block(6, 8, 0, 4, 1);
    other = make_block(6, 20, 0, 8, 0);
    offer_q.push_back(first);
    final_len_q.push_back(4);
    offer_q.push_back(other);
    final_len_q.push_back(8);
    wait_fired(first, "hold copy hit");
    if (!fired_full[first.start] || !fired_hold[first.start]) begin
      fail("directed case hold copy hit: block not sent fast from the hold copies");
    end
    sp_ready_pct = 100;
    settle();

    // the next block in the same window pair needs no read, so a waiting tag read goes
    pair_before = cov_same_pair;
    job_req_q.push_back('{wc, 0, 16});
    offer_q.push_back(make_block(6, 24, 0, 8, 0));
    final_len_q.push_back(8);
    second = make_block(6, 8, 0, 2, 0);
    offer_q.push_back(second);
    final_len_q.push_back(2);
    offer_q.push_back(make_block(6, 8, 2, 2, 0));
    final_len_q.push_back(2);
    settle();
    if (cov_same_pair == pair_before) fail("directed case same window pair: no fill grant");

    // a fill tag read while a block waits keeps it ready, a write of its row does not
    fired_full.delete();
    fired_hold.delete();
    sp_ready_pct = 0;
    waiting = make_block(6, 8, 0, 16, 0);
    offer_q.push_back(waiting);
    final_len_q.push_back(16);
    offer_q.push_back(make_block(6, 20, 2, 6, 0));
    final_len_q.push_back(6);
    ready_before = cov_hold_ready;
    tag_read_before = cov_hold_tag_read;
    write_before = cov_hold_write;
    wait_cycles(6);
    if (fired_full.exists(waiting.start)) fail("directed case waiting block: block did not wait");
    if (cov_hold_ready == ready_before)
      fail("directed case waiting block: not ready from its hold copies");
    job_req_q.push_back('{wa, 8, 16});
    wait_until_written();
    wait_fired(waiting, "write into the held row");
    if (!fired_full[waiting.start]) fail("directed case write into the held row: new line not hit");
    if (cov_hold_tag_read == tag_read_before) fail("directed case tag read: block not kept ready");
    if (cov_hold_write == write_before)
      fail("directed case write into the held row: tags stayed ready");
    sp_ready_pct = 100;
    settle();
  endtask

  // An AMO at parcel 15 straddles into a window whose own line starts at parcel 0,
  // a decode of the same parcel from another entry. Blocks that end at the
  // straddle hit with the AMO's two micro-ops, and blocks that reach further miss.
  // The windows lie outside the random traffic, so their bytes are the same for
  // every seed.
  // A window with every kind of control transfer, each jumping 64 bytes ahead:
  // parcels 0, 1 and 7 plain compressed, 2 plain 32-bit, 4 beq, 6 c.beqz,
  // 8 jal, 10 c.j, 11 plain compressed, 12 a call and 14 a return.
  function automatic void set_layout_transfers(longint unsigned wpa);
    layout_t l;
    for (int p = 0; p < UcWindowParcels; p++) begin
      l.size[p]  = 1;
      l.crack[p] = 0;
      l.kind[p]  = InsnPlain;
    end
    foreach (l.size[p]) if (p inside {2, 4, 8, 12, 14}) l.size[p] = 2;
    l.kind[4] = InsnBeq;
    l.kind[6] = InsnCBeqz;
    l.kind[8] = InsnJal;
    l.kind[10] = InsnCJ;
    l.kind[12] = InsnCall;
    l.kind[14] = InsnRet;
    layout[wpa>>5] = l;
  endfunction

  function automatic br_slot_t slot_at(int unsigned offset, br_type_e kind, bit rvc);
    br_slot_t slot;
    slot.valid = 1;
    slot.offset = BlockOffsetWidth'(offset);
    slot.br_type = kind;
    slot.rvc = rvc;
    return slot;
  endfunction

  // a final block with one predicted slot, taken with its real target or not taken
  function automatic fetch_block_t slot_block(int unsigned s, int unsigned len, br_slot_t slot,
                                              bit taken);
    fetch_block_t b = make_block(6, 8'h30, s, len, 0);
    b.slots[0] = slot;
    b.taken = taken;
    if (taken) b.target = b.start + vaddr_t'(2 * (slot.offset - 0) + JumpBytes);
    return b;
  endfunction

  // The fast path ends each block where predecode would, with the same early
  // redirect: slots on a real branch, a plain instruction, a 32-bit
  // instruction's second half, with the wrong type or the wrong size, and
  // jumps inside the range that are not predicted.
  task automatic directed_cuts();
    longint unsigned w = window_pa(6, 8'h30);
    int unsigned cuts = cov_cut_jal + cov_cut_mid + cov_cut_false;
    set_layout_transfers(w);
    fill(w, 0, 16);
    look(slot_block(0, 6, slot_at(4, BrCond, 0), 1), 0, 1, "taken branch");
    look(slot_block(0, 16, slot_at(1, BrCond, 1), 0), 0, 1, "slot on a plain instruction");
    look(slot_block(0, 16, slot_at(5, BrCond, 0), 0), 0, 1, "slot inside a 32-bit instruction");
    look(slot_block(0, 8, '0, 0), 0, 1, "branches not predicted");
    look(slot_block(6, 10, '0, 0), 0, 1, "jal not predicted");
    look(slot_block(10, 6, '0, 0), 0, 1, "c.j not predicted");
    look(slot_block(8, 2, slot_at(0, BrJump, 0), 1), 0, 1, "jal predicted");
    look(slot_block(12, 2, slot_at(0, BrJump, 0), 1), 0, 1, "call predicted as a jump");
    look(slot_block(4, 2, slot_at(0, BrCond, 1), 1), 0, 1, "branch predicted compressed");
    look(slot_block(14, 2, slot_at(0, BrRet, 0), 1), 0, 1, "return predicted");
    look(slot_block(0, 6, slot_at(4, BrCond, 0), 0), 0, 1, "branch predicted not taken");
    if (cov_cut_jal + cov_cut_mid + cov_cut_false < cuts + 6) begin
      fail("directed case cuts: blocks were not cut as planned");
    end
  endtask

  // Blocks offered in their P2 cycle whose final prediction takes each end of
  // P3's entry: after the branch at parcel 4, after the jal at parcel 8, or
  // the fallthrough, shortening, keeping and lengthening the guess. The last
  // ones are lengthened into a resident next window.
  task automatic directed_ends();
    longint unsigned w = window_pa(6, 8'h30);
    end_spec_t e;
    int unsigned kept = cov_p2_kept;
    int unsigned guess[3] = '{4, 6, 12};
    p2_pct = 100;
    e.slots[0] = slot_at(4, BrCond, 0);
    e.slots[1] = slot_at(8, BrJump, 0);
    e.fall_len = 16;
    for (int pick = 0; pick < 3; pick++) begin
      foreach (guess[g]) begin
        fetch_block_t b = make_block(6, 8'h30, 0, guess[g], 1);
        e.pick = pick;
        end_spec[b.start] = e;
        look(b, 0, -1, "P2 block with P3's ends");
        end_spec.delete(b.start);
      end
    end
    set_layout(w + 32, 0);
    set_layout(w + 64, 0);
    fill(w + 32, 0, 16);
    fill(w + 64, 0, 16);
    e.slots = '0;
    e.fall_len = 8;
    e.pick = 2;
    for (int n = 0; n < 3; n++) begin
      fetch_block_t b = make_block(6, 8'h31, 12, 4, 1);
      end_spec[b.start] = e;
      look(b, 0, -1, "P2 block lengthened into the next window");
      end_spec.delete(b.start);
    end
    p2_pct = 30;
    if (cov_p2_kept == kept) fail("directed case ends: no P2 block kept on the fast path");
  endtask

  task automatic directed_straddle_into_line();
    int unsigned pages[2] = '{6, 7};
    int unsigned wins [2] = '{8'h10, 8'h1b};
    foreach (pages[i]) begin
      foreach (wins[j]) begin
        longint unsigned w = window_pa(pages[i], wins[j]);
        set_layout(w, 2);
        set_layout(w + 32, 1);
        fill(w + 32, 0, 16);
        fill(w, 0, 16);
        if (lines_from(w + 32, 0) != 1)
          fail("directed case straddle into a line: no line at parcel 0");
        for (int s = 0; s < 16; s++) begin
          look(make_block(pages[i], wins[j], s, 16 - s, 0), 0, 1,
               "straddle into a line, ending there");
        end
        look(make_block(pages[i], wins[j], 4, 2, 1), 12, 1, "straddle into a line, provisional");
        look(make_block(pages[i], wins[j], 2, 16, 0), 0, 0,
             "straddle into a line, reaching past it");
      end
    end
  endtask

  // lookups in the first cycle after reset, of physical window 0 and of a tag
  // of all ones, with a tag read in that cycle that must wait for the lookups
  function automatic void first_access();
    fetch_block_t b;
    b = make_block(0, 0, 0, 16, 0);
    offer_q.push_back(b);
    final_len_q.push_back(16);
    b = make_block(1, 8'h7e, 2, 8, 0);
    offer_q.push_back(b);
    final_len_q.push_back(8);
    job_req_q.push_back('{window_pa(0, 0), 0, 16});
    busy_left = 12;
    cov_first_cycle++;
  endfunction

  task automatic random_traffic(int unsigned cycles);
    rand_steer = 1;
    rand_fill = 1;
    rand_kill = 1;
    rand_squash = 1;
    rand_enable = 1;
    sp_ready_pct = 85;
    late_final_pct = 15;
    fault_pct = 4;
    for (int unsigned c = 0; c < cycles; c += 500) begin
      ready_pct = ($urandom() % 4 == 0) ? 20 : 85;
      if ($urandom() % 8 == 0) meet_kind = 1 + $urandom() % 3;
      rule_lookups = $urandom() % 4 != 0;
      // a busy slow path keeps ready blocks waiting, which the hold copies serve
      sp_ready_pct = ($urandom() % 3 == 0) ? 40 : 85;
      wait_cycles(500);
    end
    rand_steer = 0;
    rand_fill = 0;
    rand_kill = 0;
    rand_squash = 0;
    rand_enable = 0;
    meet_kind = 0;
    rule_lookups = 1;
    ready_pct = 85;
    late_final_pct = 0;
    fault_pct = 0;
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

  task automatic check_cover(string name, int unsigned count);
    if (count == 0) fail($sformatf("cover point %s not reached", name));
    $display("cover %-32s %0d", name, count);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($urandom(seed));
    // two runs of four contiguous virtual pages, the second with bit 47 set,
    // on scattered physical pages that include page 0 and tags of all ones
    for (int p = 0; p < Pages; p++) va_page[p] = (p < 4 ? 64'h10 : 64'hFFFFFFFF0) + 64'(p % 4);
    pa_page = '{
        64'h0,
        64'hFFFFFFFFF,
        64'h123,
        64'h7A5C3,
        64'h1,
        64'hFFFFFFFFE,
        64'h5555,
        64'hAAAAA
    };
    hot_window = '{0, 1, 2, 3, 8'h3e, 8'h3f, 8'h40, 8'h41, 8'h7e, 8'h7f};
    next_ptr = '0;
    last_ptr = ftq_dec(next_ptr);
    ready_pct = 100;
    sp_ready_pct = 100;
    prov_pct = 30;
    rule_lookups = 1;
    enable_i = 1;
    model_reset();
    first_access();
    repeat (3) @(negedge clk_i);
    @(posedge clk_i);
    #1 rst_ni = 1;
    settle();
    $display("%0t directed cases", $time);
    directed_offsets();
    directed_chains();
    directed_lru();
    directed_kills();
    directed_meets();
    directed_busy();
    directed_hold();
    $display("%0t random traffic", $time);
    random_traffic(RandomCycles / 3);
    reset_in_traffic(3);
    first_access();
    random_traffic(RandomCycles / 3);
    reset_in_traffic(2);
    first_access();
    ready_pct = 85;
    random_traffic(RandomCycles / 3);
    settle();
    // after the random traffic, which it would otherwise shift
    directed_straddle_into_line();
    directed_cuts();
    directed_ends();

    check_cover("new chain", cov_new_chain);
    check_cover("append", cov_append);
    check_cover("replaced chain", cov_replace);
    check_cover("least recently used chain", cov_lru_chain);
    check_cover("other window evicted", cov_victim);
    check_cover("fill already covered", cov_covered);
    check_cover("fill trimmed", cov_trim);
    check_cover("three lines", cov_three);
    for (int s = 0; s < 16; s++) check_cover($sformatf("hit at offset %0d", s), cov_hit_offset[s]);
    check_cover("hit across windows", cov_hit_cross);
    check_cover("hit of 17 micro-ops", cov_hit_17);
    check_cover("hit over several lines", cov_multi_line_hit);
    check_cover("hit over a chain", cov_chains_hit);
    check_cover("hit with entry parcel 1", cov_entry1);
    check_cover("kill meets write", cov_kill_meets_write);
    check_cover("fence.i meets write", cov_fence_meets_write);
    check_cover("disable meets write", cov_off_meets_write);
    check_cover("write into a way freed then", cov_inv_same_way);
    check_cover("grant after seven cycles", cov_wait_grant);
    check_cover("lookup lost to a grant", cov_lost_lookup);
    check_cover("block waits for its tags", cov_tags_wait);
    check_cover("ready from a hold copy", cov_hold_ready);
    check_cover("hit from a hold copy", cov_hold_hit);
    check_cover("hold copy kept over a tag read", cov_hold_tag_read);
    check_cover("hold copy lost to a write", cov_hold_write);
    check_cover("write in a capture cycle", cov_hold_capture_write);
    check_cover("lookup of the same window pair", cov_same_pair);
    check_cover("owner kill", cov_owner_kill);
    check_cover("straddle kill", cov_straddle_kill);
    check_cover("cancel", cov_cancel);
    check_cover("bounce", cov_bounce);
    check_cover("allocations", cov_allocs);
    check_cover("tag reads", cov_tag_reads);
    check_cover("first cycle after reset", cov_first_cycle);
    check_cover("resets in traffic", cov_resets);
    check_cover("offer of a P2 block", cov_p2_offer);
    check_cover("early redirect held behind an older block", cov_early_waits);
    check_cover("P2 start moved earlier", cov_p2_held_start);
    check_cover("P2 block offered to both paths", cov_p2_dual);
    check_cover("P2 block held back for its rows", cov_p2_rows_lost);
    check_cover("P2 block kept on the fast path", cov_p2_kept);
    check_cover("P2 block kept on a changed range", cov_p2_changed);
    check_cover("P2 block dropped by F1", cov_p2_dropped);
    check_cover("P2 compare stale", cov_p2_stale);
    check_cover("P2 offer cancelled", cov_p2_cancelled);
    check_cover("head waits for a write steal", cov_steal_wait);
    check_cover("provisional block given way in F1", cov_preempt);
    check_cover("fast block cut at a jump", cov_cut_jal);
    check_cover("fast block cut inside an instruction", cov_cut_mid);
    check_cover("fast block cut at a false slot", cov_cut_false);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
