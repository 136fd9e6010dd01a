// Unit testbench of the predictor's training path
module cu_tb_pred_train;
  import cu_pkg::*;
  import cu_pred_pkg::*;

  localparam int unsigned DefaultSeed = 32'd61;
  localparam int unsigned RandomPhases = 1600;
  // a reset and new planted entries every so many phases, new code more often
  localparam int unsigned ResetEvery = 80;
  localparam int unsigned RecodeEvery = 6;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned PoolSets = 8;
  localparam int unsigned StartsPerSet = 3;
  localparam int unsigned PoolStarts = PoolSets * StartsPerSet;
  // the buffer is empty once this many granted cycles pass without a write
  localparam int unsigned DrainQuiet = 24;
  localparam int unsigned DrainLimit = 400;
  // a write that steals a prediction cycle needs more than six waiting records;
  // one less is allowed for the record entering in that cycle
  localparam int unsigned StealAbove = 5;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic snap_valid_i;
  logic [FtqIdxWidth-1:0] snap_idx_i;
  btb_data_t snap_data_i;
  logic train_valid_i;
  train_t train_i;
  logic train_ready_o;
  train_t tage_chk_o;
  logic tage_chk_load_o;
  logic tage_chk_change_i;
  pred_meta_t tage_chk_meta_i;
  logic tage_chk_push_o;
  logic p1_idle_i;
  logic p1_fresh_i;
  logic grant_o;
  logic btb_wr_valid_o;
  logic [BtbSetWidth-1:0] btb_wr_set_o;
  logic [BtbWayWidth-1:0] btb_wr_way_o;
  logic btb_wr_entry_valid_o;
  btb_entry_t btb_wr_entry_o;
  logic [BtbSetWidth-1:0] vld_set_o;
  logic [BtbWays-1:0] vld_i;
  logic tage_wr_valid_o;
  train_t tage_wr_o;
  ind_chk_t ind_chk_o;
  logic ind_chk_apply_o;
  logic ind_chk_write_i;
  logic [IndWayWidth-1:0] ind_chk_way_i;
  logic ind_wr_valid_o;
  logic [IndSetWidth-1:0] ind_wr_set_o;
  logic [IndWayWidth-1:0] ind_wr_way_o;
  ind_entry_t ind_wr_entry_o;

  cu_pred_update #(.INDIRECT_EN(1'b1)) dut (.*);

  // the indirect table never asks for a new target here, so no record writes it
  assign ind_chk_write_i = 1'b0;
  assign ind_chk_way_i   = '0;
  NoIndirectWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ind_wr_valid_o)
  else $fatal(1, "indirect table write with no target asked for");

  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // BTB arrays as cu_pred holds them
  // ---------------------------------------------------------------------------
  btb_entry_t arr_entry[BtbSets][BtbWays];
  logic [BtbWays-1:0] arr_valid[BtbSets];

  assign vld_i = arr_valid[vld_set_o];

  // the direction predictor's answer, decided when the block is made and
  // registered when the block moves into the second training stage
  bit chk_change_of[FtqDepth];
  bit held_change;
  pred_meta_t held_meta;
  assign tage_chk_change_i = held_change;
  assign tage_chk_meta_i = held_meta;

  // The direction predictor hands back the metadata a record is trained from.
  // We alter the base counters by entry so that a record stored with its own
  // metadata is caught.
  function automatic pred_meta_t stored_meta(train_t r);
    pred_meta_t m = r.entry.meta;
    m.bim_ctr = m.bim_ctr ^ ($bits(m.bim_ctr))'(r.ptr.idx);
    return m;
  endfunction
  always @(posedge clk_i) begin
    if (tage_chk_load_o) begin
      held_change <= chk_change_of[tage_chk_o.ptr.idx];
      held_meta   <= stored_meta(tage_chk_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Code behind the pool of block starts
  // ---------------------------------------------------------------------------
  logic [VaddrWidth-1:0] pool_start[PoolStarts];
  bit code_is_start[PoolStarts][BlockParcels];
  br_type_e code_type[PoolStarts][BlockParcels];
  bit code_rvc[PoolStarts][BlockParcels];
  logic [VaddrWidth-1:0] code_target[PoolStarts][BlockParcels];

  function automatic logic [VaddrWidth-1:0] near_target(logic [VaddrWidth-1:0] start);
    logic [VaddrWidth-1:0] t;
    longint offset;
    offset = longint'($urandom() % (1 << 22)) - (1 << 21);
    t = start + VaddrWidth'(offset);
    t[0] = 1'b0;
    return t;
  endfunction

  function automatic void make_code(int s);
    int offset;
    for (int q = 0; q < BlockParcels; q++) code_is_start[s][q] = 0;
    offset = 0;
    while (offset < BlockParcels) begin
      int kind;
      code_is_start[s][offset] = 1;
      code_rvc[s][offset] = ($urandom() % 2) == 0;
      kind = $urandom() % 20;
      case (kind)
        0, 1, 2, 3: code_type[s][offset] = BrCond;
        4: code_type[s][offset] = BrJump;
        5: code_type[s][offset] = BrCall;
        6: code_type[s][offset] = BrRet;
        7: code_type[s][offset] = BrInd;
        8: code_type[s][offset] = BrIndCall;
        default: code_type[s][offset] = BrNone;
      endcase
      code_target[s][offset] = near_target(pool_start[s]);
      // indirect targets far away now and then, which the BTB cannot hold
      if ((code_type[s][offset] == BrInd || code_type[s][offset] == BrIndCall) &&
          ($urandom() % 3) == 0)
        code_target[s][offset] = {$urandom(), $urandom()} & ~48'd1;
      offset += code_rvc[s][offset] ? 1 : 2;
    end
  endfunction

  function automatic void make_pool();
    for (int set = 0; set < PoolSets; set++) begin
      logic [BtbSetWidth-1:0] index;
      index = BtbSetWidth'(set * (BtbSets / PoolSets) + $urandom() % (BtbSets / PoolSets));
      for (int k = 0; k < StartsPerSet; k++) begin
        int s;
        logic [BtbTagWidth-1:0] tag;
        s   = set * StartsPerSet + k;
        tag = {$urandom(), $urandom()};
        // starts just below a 2 MiB boundary, where targets carry
        if (k == 0) tag[9:0] = '1;
        tag[0] = k[0];
        tag[1] = k[1];
        pool_start[s] = {tag, index, 1'b0};
        make_code(s);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Training model, written from the rules of the predictor's specification
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    btb_data_t data;
    int way;
  } model_t;

  model_t model[PoolStarts];

  typedef struct {
    int s;
    bit entry_valid;
    btb_data_t data;
  } btb_expect_t;

  btb_expect_t btb_expect[$];
  train_t tage_expect[$];

  function automatic btb_carry_e carry_of(logic [VaddrWidth-1:0] start,
                                          logic [VaddrWidth-1:0] target);
    longint unsigned high_start, high_target;
    high_start  = longint'(start) >> 21;
    high_target = longint'(target) >> 21;
    if (high_target == high_start) return CarrySame;
    if (high_target == ((high_start + 1) & ((64'd1 << 27) - 1))) return CarryInc;
    if (high_target == ((high_start - 1) & ((64'd1 << 27) - 1))) return CarryDec;
    return CarryNone;
  endfunction

  function automatic btb_slot_t set_target(btb_slot_t slot, logic [VaddrWidth-1:0] start,
                                           logic [VaddrWidth-1:0] target);
    slot.carry = carry_of(start, target);
    slot.target_low = target[20:1];
    return slot;
  endfunction

  function automatic int slot_parcels(btb_slot_t slot);
    return slot.rvc ? 1 : 2;
  endfunction

  // Every field that the rules define. Return targets and the low target of a
  // slot that stores none are free.
  function automatic bit same_data(btb_data_t a, btb_data_t b);
    if (a.fall_len != b.fall_len) return 0;
    for (int i = 0; i < NumSlots; i++) begin
      if (a.slots[i].valid != b.slots[i].valid) return 0;
      if (!a.slots[i].valid) continue;
      if (a.slots[i].offset != b.slots[i].offset || a.slots[i].br_type != b.slots[i].br_type ||
          a.slots[i].rvc != b.slots[i].rvc)
        return 0;
      if (a.slots[i].br_type == BrRet) continue;
      if (a.slots[i].carry != b.slots[i].carry) return 0;
      if (a.slots[i].carry != CarryNone && a.slots[i].target_low != b.slots[i].target_low) return 0;
    end
    return 1;
  endfunction

  function automatic string data_text(btb_data_t d);
    string t;
    t = $sformatf("fall %0d", d.fall_len);
    for (int i = 0; i < NumSlots; i++)
    if (d.slots[i].valid)
      t = {
        t,
        $sformatf(
            " [%0d %s rvc %0d low %h carry %0d]",
            d.slots[i].offset,
            d.slots[i].br_type.name(),
            d.slots[i].rvc,
            d.slots[i].target_low,
            d.slots[i].carry
        )
      };
    return t;
  endfunction

  function automatic btb_data_t pack_slots(btb_slot_t list[$]);
    btb_data_t d;
    d = '0;
    list.sort() with (item.offset);
    foreach (list[i]) d.slots[i] = list[i];
    d.fall_len = BlockLenWidth'(BlockParcels);
    if (list.size() == NumSlots) begin
      int end_len;
      end_len = int'(list[1].offset) + slot_parcels(list[1]);
      d.fall_len = BlockLenWidth'(end_len > BlockParcels ? BlockParcels : end_len);
    end
    return d;
  endfunction

  // The rules in order: remove false slots and non-branches, fix or add the
  // resolved slot pushing out the later of two, then the fallthrough
  function automatic void apply_rules(model_t base, ftq_entry_t e, output btb_data_t result,
                                      output bit result_valid);
    btb_slot_t list[$];
    if (base.valid) begin
      for (int i = 0; i < NumSlots; i++)
      if (base.data.slots[i].valid) list.push_back(base.data.slots[i]);
    end
    for (int i = 0; i < NumSlots; i++) begin
      if (e.resolve.false_slot[i] && e.slots[i].valid) begin
        for (int k = list.size() - 1; k >= 0; k--)
        if (list[k].offset == e.slots[i].offset) list.delete(k);
      end
    end
    if (e.resolve.valid && e.resolve.br_type == BrNone) begin
      for (int k = list.size() - 1; k >= 0; k--)
      if (list[k].offset == e.resolve.offset) list.delete(k);
    end
    if (e.resolve.valid && e.resolve.br_type != BrNone) begin
      int found;
      found = -1;
      foreach (list[k]) if (list[k].offset == e.resolve.offset) found = k;
      if (found >= 0) begin
        list[found].br_type = e.resolve.br_type;
        list[found].rvc = e.resolve.rvc;
        if (e.resolve.taken) list[found] = set_target(list[found], e.start, e.resolve.target);
      end else begin
        btb_slot_t added;
        added = '0;
        added.valid = 1'b1;
        added.offset = e.resolve.offset;
        added.br_type = e.resolve.br_type;
        added.rvc = e.resolve.rvc;
        added.carry = CarryNone;
        if (e.resolve.taken) added = set_target(added, e.start, e.resolve.target);
        // the two lowest offsets stay
        list.push_back(added);
        list.sort() with (item.offset);
        if (list.size() > NumSlots) list.delete(NumSlots);
      end
    end
    result = pack_slots(list);
    result_valid = list.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks as the FTQ hands them over
  // ---------------------------------------------------------------------------
  typedef struct {
    train_t rec;
    int s;
    bit enters;
    bit snap_sent;
  } block_t;

  typedef struct {
    logic [FtqIdxWidth-1:0] idx;
    btb_data_t data;
  } snap_t;

  block_t train_q[$];
  snap_t snap_q[$];
  ftq_ptr_t next_ptr;
  bit trained_in_phase[PoolStarts];
  bit unwritten_in_phase[PoolStarts];
  // records made in the phase, and the count at each start's last record
  int phase_records;
  int last_record[PoolStarts];
  bit trained_since_reset[PoolStarts];

  bit verbose = $test$plusargs("verbose");
  int unsigned blocks_made = 0, records_entered = 0, btb_writes = 0, tage_writes = 0;
  int unsigned clears = 0, forwards_waiting = 0, forwards_history = 0, steals = 0;
  int unsigned past_both = 0, pushes_out = 0, false_slots = 0, allocations = 0, phases_checked = 0;

  function automatic int lookup_way(int s);
    logic [BtbSetWidth-1:0] set;
    set = btb_set(pool_start[s]);
    for (int w = 0; w < BtbWays; w++)
    if (arr_valid[set][w] && arr_entry[set][w].tag == btb_tag(pool_start[s])) return w;
    return -1;
  endfunction

  function automatic br_slot_t view(btb_slot_t slot);
    br_slot_t v;
    v = '0;
    if (!slot.valid) return v;
    v.valid = 1'b1;
    v.offset = slot.offset;
    v.br_type = slot.br_type;
    v.rvc = slot.rvc;
    return v;
  endfunction

  // A committed block of start s: its prediction from what the BTB holds now,
  // and a resolve record that the code behind s allows
  function automatic block_t make_block(int s, int scenario);
    block_t b;
    ftq_entry_t e;
    btb_data_t snap;
    int way, last, pick;
    int candidates[$];
    e = '0;
    e.start = pool_start[s];
    way = lookup_way(s);
    snap = way >= 0 ? arr_entry[btb_set(e.start)][way].data : BtbDataEmpty;
    e.meta.btb_hit = way >= 0;
    e.meta.btb_way = BtbWayWidth'(way >= 0 ? way : $urandom());
    e.meta.ubtb_hit = $urandom() % 2;
    e.meta.bim_ctr = (NumSlots * CtrWidth)'($urandom());
    e.meta.cond_pred = NumSlots'($urandom());
    e.hist = {$urandom(), $urandom(), $urandom(), $urandom()};
    e.len = BlockLenWidth'(way >= 0 ? snap.fall_len : BlockParcels);
    for (int i = 0; i < NumSlots; i++) begin
      bit slot_taken;
      if (!snap.slots[i].valid) break;
      e.slots[i] = view(snap.slots[i]);
      slot_taken = snap.slots[i].br_type == BrCond ? e.meta.cond_pred[i] :
          snap.slots[i].carry != CarryNone || snap.slots[i].br_type == BrRet;
      if (slot_taken) begin
        e.taken = 1'b1;
        e.taken_slot = i[0];
        e.len = slot_end_len(snap.slots[i].offset, snap.slots[i].rvc);
        break;
      end
    end
    e.target = {$urandom(), $urandom()};
    last = int'(e.len) - 1;

    case (scenario)
      // a branch of the code that the prediction got wrong
      1: begin
        for (int q = 0; q <= last && q < BlockParcels; q++)
        if (code_is_start[s][q] && code_type[s][q] != BrNone) candidates.push_back(q);
        if (candidates.size() > 0) begin
          int q;
          int existing;
          q = candidates[$urandom()%candidates.size()];
          existing = -1;
          for (int i = 0; i < NumSlots; i++)
          if (model[s].valid && model[s].data.slots[i].valid && model[s].data.slots[i].offset == q)
            existing = i;
          e.resolve.valid = 1'b1;
          e.resolve.offset = BlockOffsetWidth'(q);
          e.resolve.br_type = code_type[s][q];
          e.resolve.rvc = code_rvc[s][q];
          // only a branch predicted taken can resolve as not taken
          e.resolve.taken = code_type[s][q] != BrCond ||
              !(e.taken && int'(e.slots[e.taken_slot].offset) == q);
          e.resolve.target = code_target[s][q];
          if (existing >= 0) begin
            btb_slot_t old;
            old = model[s].data.slots[existing];
            // A return never trains its target. A slot changing its type
            // learns the target too, and one holding no target keeps it so.
            if (old.br_type == BrRet && code_type[s][q] == BrRet) e.resolve.valid = 1'b0;
            if (old.br_type != code_type[s][q]) e.resolve.taken = 1'b1;
            if (old.carry == CarryNone && carry_of(e.start, e.resolve.target) == CarryNone)
              e.resolve.target = near_target(e.start);
          end
        end
      end
      // a trap on an ordinary instruction, or an early redirect on a false slot
      2, 3: begin
        for (int q = 0; q <= last && q < BlockParcels; q++)
        if (code_is_start[s][q] && code_type[s][q] == BrNone) candidates.push_back(q);
        if (scenario == 2 && candidates.size() > 0) begin
          pick = candidates[$urandom()%candidates.size()];
          e.resolve.valid = 1'b1;
          e.resolve.offset = BlockOffsetWidth'(pick);
          e.resolve.br_type = BrNone;
          e.resolve.rvc = code_rvc[s][pick];
          e.resolve.target = e.start + VaddrWidth'(2 * pick + (code_rvc[s][pick] ? 2 : 4));
        end
        // a false slot names the prediction's slot, so only on a base the block read itself
        if (scenario == 3 && !trained_in_phase[s]) begin
          for (int i = 0; i < NumSlots; i++) begin
            int q;
            if (!e.slots[i].valid) continue;
            q = int'(e.slots[i].offset);
            if (!code_is_start[s][q] || code_type[s][q] != e.slots[i].br_type) begin
              e.resolve.valid = 1'b1;
              e.resolve.offset = e.slots[i].offset;
              e.resolve.br_type = BrNone;
              e.resolve.false_slot[i] = 1'b1;
              e.resolve.target = e.start + VaddrWidth'(2 * q);
              false_slots++;
              break;
            end
          end
        end
      end
      default: ;
    endcase

    b.rec = '0;
    b.rec.ptr = next_ptr;
    b.rec.entry = e;
    b.s = s;
    b.snap_sent = 0;
    chk_change_of[next_ptr.idx] = ($urandom() % 100) < chk_pct;
    begin
      btb_data_t result;
      bit result_valid;
      bit changes;
      apply_rules(model[s], e, result, result_valid);
      changes = result_valid != model[s].valid ||
          (result_valid && !same_data(result, model[s].data));
      if (model[s].valid && model[s].data.slots[1].valid && e.resolve.valid &&
          e.resolve.br_type != BrNone && e.resolve.offset > model[s].data.slots[1].offset)
        past_both++;
      if (changes) begin
        btb_expect.push_back('{s: s, entry_valid: result_valid, data: result});
        if (trained_in_phase[s] && unwritten_in_phase[s]) forwards_waiting++;
        else if (trained_in_phase[s]) forwards_history++;
        if (!result_valid) clears++;
        if (result_valid && model[s].valid && model[s].data.slots[1].valid &&
            e.resolve.valid && e.resolve.br_type != BrNone &&
            model[s].data.slots[0].offset != e.resolve.offset &&
            model[s].data.slots[1].offset > e.resolve.offset)
          pushes_out++;
        unwritten_in_phase[s] = 1;
        model[s].valid = result_valid;
        model[s].data = result;
      end
      if (chk_change_of[next_ptr.idx]) tage_expect.push_back(b.rec);
      b.enters = changes || chk_change_of[next_ptr.idx];
      if (b.enters) phase_records++;
      // only a record that writes the BTB is a base for later records
      if (changes) last_record[s] = phase_records;
    end
    if (verbose)
      $display(
          "block %0d start %h hit %b way %0d taken %b/%0d resolve %b off %0d %s rvc %b taken %b target %h false %b enters %b: %s",
          next_ptr.idx,
          e.start,
          e.meta.btb_hit,
          e.meta.btb_way,
          e.taken,
          e.taken_slot,
          e.resolve.valid,
          e.resolve.offset,
          e.resolve.br_type.name(),
          e.resolve.rvc,
          e.resolve.taken,
          e.resolve.target,
          e.resolve.false_slot,
          b.enters,
          model[s].valid ? data_text(
              model[s].data
          ) : "nothing"
      );
    trained_in_phase[s] = 1;
    trained_since_reset[s] = 1;
    snap_q.push_back('{idx: next_ptr.idx, data: snap});
    next_ptr = ftq_inc(next_ptr);
    blocks_made++;
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  int idle_pct;
  int chk_pct = 30;
  int unsigned waiting;
  bit wr_pending;
  logic [BtbSetWidth-1:0] wr_set;
  logic [BtbWayWidth-1:0] wr_way;
  bit wr_entry_valid;
  btb_entry_t wr_entry;

  task automatic idle_inputs();
    snap_valid_i = 1'b0;
    snap_idx_i = '0;
    snap_data_i = '0;
    train_valid_i = 1'b0;
    train_i = '0;
    p1_idle_i = 1'b0;
    p1_fresh_i = 1'b0;
  endtask

  function automatic void check_btb_write();
    btb_expect_t x;
    int s;
    if (btb_expect.size() == 0)
      $fatal(
          1,
          "BTB write of set %h way %0d with no record due (cycle %0d)",
          btb_wr_set_o,
          btb_wr_way_o,
          cycle
      );
    x = btb_expect.pop_front();
    s = x.s;
    if (btb_wr_set_o !== btb_set(
            pool_start[s]
        ) || btb_wr_entry_valid_o !== x.entry_valid ||
            (x.entry_valid && (btb_wr_entry_o.tag !== btb_tag(
            pool_start[s]
        ) || !same_data(
            btb_wr_entry_o.data, x.data
        ))))
      $fatal(
          1,
          "BTB write for start %h: set %h valid %b tag %h %s, want set %h valid %b tag %h %s (cycle %0d)",
          pool_start[s],
          btb_wr_set_o,
          btb_wr_entry_valid_o,
          btb_wr_entry_o.tag,
          data_text(
              btb_wr_entry_o.data
          ),
          btb_set(
              pool_start[s]
          ),
          x.entry_valid,
          btb_tag(
              pool_start[s]
          ),
          data_text(
              x.data
          ),
          cycle
      );
    if (model[s].way >= 0) begin
      if (int'(btb_wr_way_o) != model[s].way)
        $fatal(
            1,
            "BTB write for start %h to way %0d, its entry is in way %0d (cycle %0d)",
            pool_start[s],
            btb_wr_way_o,
            model[s].way,
            cycle
        );
    end else begin
      if (!x.entry_valid)
        $fatal(1, "BTB clear for start %h that holds no way (cycle %0d)", pool_start[s], cycle);
      // every pool set keeps a free way, so a new entry never evicts
      if (arr_valid[btb_wr_set_o][btb_wr_way_o])
        $fatal(
            1,
            "new entry for start %h evicts tag %h from way %0d while a way is free (cycle %0d)",
            pool_start[s],
            arr_entry[btb_wr_set_o][btb_wr_way_o].tag,
            btb_wr_way_o,
            cycle
        );
      allocations++;
    end
    model[s].way = x.entry_valid ? int'(btb_wr_way_o) : -1;
    btb_writes++;
  endfunction

  function automatic void check_tage_write();
    train_t x;
    ftq_entry_t got, want;
    if (tage_expect.size() == 0)
      $fatal(
          1, "direction write of entry %0d with no record due (cycle %0d)", tage_wr_o.ptr.idx, cycle
      );
    x = tage_expect.pop_front();
    got = tage_wr_o.entry;
    want = x.entry;
    if (tage_wr_o.ptr !== x.ptr || got.start !== want.start || got.slots !== want.slots ||
        got.taken !== want.taken || got.taken_slot !== want.taken_slot ||
        got.hist !== want.hist || got.meta !== stored_meta(x) || got.resolve !== want.resolve)
      $fatal(
          1,
          "direction write of entry %0d start %h, want entry %0d start %h (cycle %0d)",
          tage_wr_o.ptr.idx,
          got.start,
          x.ptr.idx,
          want.start,
          cycle
      );
    tage_writes++;
  endfunction

  // One cycle: drive at the falling edge, check before the rising edge and
  // apply the BTB write after it, as the valid flops of cu_pred would
  task automatic step();
    bit wrote;
    if (wr_pending) begin
      arr_valid[wr_set][wr_way] = wr_entry_valid;
      arr_entry[wr_set][wr_way] = wr_entry;
      wr_pending = 0;
    end
    snap_valid_i = 1'b0;
    if (snap_q.size() > 0) begin
      snap_valid_i = 1'b1;
      snap_idx_i   = snap_q[0].idx;
      snap_data_i  = snap_q[0].data;
    end
    train_valid_i = train_q.size() > 0 && train_q[0].snap_sent;
    train_i = train_valid_i ? train_q[0].rec : '0;
    p1_idle_i = ($urandom() % 100) < idle_pct;
    // now and then P1 holds the first block after a restart
    p1_fresh_i = ($urandom() % 100) < 15;
    #4;

    if (grant_o && !p1_idle_i && p1_fresh_i)
      $fatal(1, "steal in the cycle of the first block after a restart (cycle %0d)", cycle);
    if (grant_o && !p1_idle_i) begin
      if (waiting < StealAbove)
        $fatal(1, "grant without an idle P1 while %0d records wait (cycle %0d)", waiting, cycle);
      steals++;
    end
    wrote = 0;
    if (btb_wr_valid_o) begin
      check_btb_write();
      wr_pending = 1;
      wr_set = btb_wr_set_o;
      wr_way = btb_wr_way_o;
      wr_entry_valid = btb_wr_entry_valid_o;
      wr_entry = btb_wr_entry_o;
      wrote = 1;
    end
    if (tage_wr_valid_o) begin
      check_tage_write();
      wrote = 1;
    end
    if (wrote) begin
      if (waiting == 0) $fatal(1, "write with no record waiting (cycle %0d)", cycle);
      waiting--;
    end
    if (train_valid_i && train_ready_o) begin
      if (train_q[0].enters) begin
        waiting++;
        records_entered++;
      end
      void'(train_q.pop_front());
    end
    if (snap_valid_i) begin
      foreach (train_q[i]) if (train_q[i].rec.ptr.idx == snap_q[0].idx) train_q[i].snap_sent = 1;
      void'(snap_q.pop_front());
    end
    @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // Phases: blocks made from one view of the BTB, handed over, then drained
  // ---------------------------------------------------------------------------
  task automatic check_array();
    for (int s = 0; s < PoolStarts; s++) begin
      int found, way;
      logic [BtbSetWidth-1:0] set;
      set   = btb_set(pool_start[s]);
      found = 0;
      way   = -1;
      for (int w = 0; w < BtbWays; w++)
      if (arr_valid[set][w] && arr_entry[set][w].tag == btb_tag(pool_start[s])) begin
        found++;
        way = w;
      end
      if (found > 1)
        $fatal(1, "start %h held in %0d ways (cycle %0d)", pool_start[s], found, cycle);
      if (model[s].valid != (found == 1) || (found == 1 && !same_data(
              arr_entry[set][way].data, model[s].data
          )))
        $fatal(
            1,
            "start %h: BTB holds %s, want %s (cycle %0d)",
            pool_start[s],
            found == 1 ? data_text(
                arr_entry[set][way].data
            ) : "nothing",
            model[s].valid ? data_text(
                model[s].data
            ) : "nothing",
            cycle
        );
      // take over the free bits, so later comparisons start from the array
      if (found == 1) model[s].data = arr_entry[set][way].data;
    end
    phases_checked++;
  endtask

  task automatic drain();
    int quiet, cycles;
    idle_pct = 100;
    quiet = 0;
    cycles = 0;
    while (quiet < DrainQuiet) begin
      int writes_before;
      writes_before = btb_writes + tage_writes;
      step();
      quiet = (btb_writes + tage_writes == writes_before && train_q.size() == 0) ? quiet + 1 : 0;
      cycles++;
      if (cycles > DrainLimit) $fatal(1, "update buffer did not drain (cycle %0d)", cycle);
    end
    if (btb_expect.size() != 0)
      $fatal(
          1,
          "%0d BTB writes missing after the drain, first start %h valid %b %s (cycle %0d)",
          btb_expect.size(),
          pool_start[btb_expect[0].s],
          btb_expect[0].entry_valid,
          data_text(
              btb_expect[0].data
          ),
          cycle
      );
    if (tage_expect.size() != 0)
      $fatal(
          1,
          "%0d direction writes missing after the drain, first entry %0d (cycle %0d)",
          tage_expect.size(),
          tage_expect[0].ptr.idx,
          cycle
      );
    if (waiting != 0) $fatal(1, "%0d records still counted as waiting", waiting);
    check_array();
  endtask

  function automatic void new_phase();
    foreach (trained_in_phase[s]) begin
      trained_in_phase[s]   = 0;
      unwritten_in_phase[s] = 0;
    end
    phase_records = 0;
  endfunction

  // A written record stays in the buffer until eight newer ones have entered,
  // so a start whose entry changed in this phase comes back only while the
  // record of that change is surely still there.
  task automatic run_phase(int starts[$], int scenarios[$], int hold_pct);
    new_phase();
    foreach (starts[i]) begin
      int s;
      s = starts[i];
      if (unwritten_in_phase[s] && phase_records - last_record[s] > 5) continue;
      train_q.push_back(make_block(s, scenarios[i]));
    end
    idle_pct = hold_pct;
    while (train_q.size() > 0 || snap_q.size() > 0) step();
    drain();
  endtask

  task automatic do_reset(bit first_access);
    rst_ni = 1'b0;
    idle_inputs();
    train_q.delete();
    snap_q.delete();
    btb_expect.delete();
    tage_expect.delete();
    waiting = 0;
    wr_pending = 0;
    foreach (arr_valid[i]) arr_valid[i] = '0;
    foreach (model[s]) begin
      model[s].valid = 0;
      model[s].way = -1;
      trained_since_reset[s] = 0;
    end
    next_ptr = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    if (first_access) begin
      int starts[$];
      int scenarios[$];
      // a snap and a record in the first cycle after reset
      starts = '{0};
      scenarios = '{1};
      new_phase();
      train_q.push_back(make_block(starts[0], scenarios[0]));
      train_q[0].snap_sent = 0;
      idle_pct = 50;
      while (train_q.size() > 0 || snap_q.size() > 0) step();
      drain();
    end
  endtask

  // Plant entries the code does not back: slots on ordinary instructions,
  // slots of the wrong kind and stale targets
  task automatic plant(int count);
    for (int n = 0; n < count; n++) begin
      int s, way;
      btb_slot_t list[$];
      btb_data_t data;
      logic [BtbSetWidth-1:0] set;
      s = $urandom() % PoolStarts;
      if (trained_since_reset[s]) continue;
      set = btb_set(pool_start[s]);
      way = lookup_way(s);
      if (way < 0) begin
        for (int w = 0; w < BtbWays; w++) if (!arr_valid[set][w] && way < 0) way = w;
      end
      for (int i = 0; i < 1 + $urandom() % 2; i++) begin
        btb_slot_t slot;
        slot = '0;
        slot.valid = 1'b1;
        slot.offset = BlockOffsetWidth'($urandom());
        slot.br_type = br_type_e'(1 + $urandom() % 6);
        slot.rvc = $urandom() % 2;
        slot = set_target(slot, pool_start[s], near_target(pool_start[s]));
        if (list.size() == 0 || list[0].offset != slot.offset) list.push_back(slot);
      end
      data = pack_slots(list);
      arr_valid[set][way] = 1'b1;
      arr_entry[set][way] = '{tag: btb_tag(pool_start[s]), data: data};
      model[s] = '{valid: 1, data: data, way: way};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // A block that missed is trained twice while both records wait: the second
  // record must build on the first, in the same way.
  task automatic case_twice_after_miss();
    int s;
    block_t first, second;
    s = 3;
    code_is_start[s][1] = 1;
    code_type[s][1] = BrCond;
    code_rvc[s][1] = 0;
    code_is_start[s][3] = 1;
    code_type[s][3] = BrJump;
    code_rvc[s][3] = 0;
    new_phase();
    first = make_block(s, 0);
    first.rec.entry.resolve = '0;
    first.rec.entry.resolve.valid = 1'b1;
    first.rec.entry.resolve.offset = 4'd3;
    first.rec.entry.resolve.br_type = BrJump;
    first.rec.entry.resolve.taken = 1'b1;
    first.rec.entry.resolve.target = code_target[s][3];
    second = make_block(s, 0);
    second.rec.entry.resolve = '0;
    second.rec.entry.resolve.valid = 1'b1;
    second.rec.entry.resolve.offset = 4'd1;
    second.rec.entry.resolve.br_type = BrCond;
    second.rec.entry.resolve.taken = 1'b1;
    second.rec.entry.resolve.target = code_target[s][1];
    // the model saw the blocks without resolve records, so redo it by hand
    btb_expect.delete();
    tage_expect.delete();
    chk_change_of[first.rec.ptr.idx] = 0;
    chk_change_of[second.rec.ptr.idx] = 0;
    model[s].valid = 0;
    apply_rules(model[s], first.rec.entry, model[s].data, model[s].valid);
    btb_expect.push_back('{s: s, entry_valid: 1, data: model[s].data});
    apply_rules(model[s], second.rec.entry, model[s].data, model[s].valid);
    btb_expect.push_back('{s: s, entry_valid: 1, data: model[s].data});
    if (!model[s].data.slots[0].valid || !model[s].data.slots[1].valid)
      $fatal(1, "bench: the directed case must end with two slots");
    first.enters  = 1;
    second.enters = 1;
    train_q.push_back(first);
    train_q.push_back(second);
    idle_pct = 0;
    while (train_q.size() > 0 || snap_q.size() > 0) step();
    repeat (6) step();
    forwards_waiting++;
    drain();
  endtask

  // A block held in the BTB is trained twice from one read: the second
  // record retargets the first slot and must keep the slot the first added.
  task automatic case_twice_after_hit();
    int s;
    block_t first, second;
    btb_slot_t slot;
    s = 7;
    slot = '0;
    slot.valid = 1'b1;
    slot.offset = 4'd5;
    slot.br_type = BrCond;
    slot = set_target(slot, pool_start[s], near_target(pool_start[s]));
    begin
      btb_slot_t list[$];
      logic [BtbSetWidth-1:0] set;
      list.push_back(slot);
      set = btb_set(pool_start[s]);
      arr_valid[set][2] = 1'b1;
      arr_entry[set][2] = '{tag: btb_tag(pool_start[s]), data: pack_slots(list)};
      model[s] = '{valid: 1, data: pack_slots(list), way: 2};
    end
    new_phase();
    first  = make_block(s, 0);
    second = make_block(s, 0);
    btb_expect.delete();
    tage_expect.delete();
    chk_change_of[first.rec.ptr.idx] = 0;
    chk_change_of[second.rec.ptr.idx] = 0;
    first.rec.entry.resolve = '0;
    first.rec.entry.resolve.valid = 1'b1;
    first.rec.entry.resolve.offset = 4'd9;
    first.rec.entry.resolve.br_type = BrJump;
    first.rec.entry.resolve.rvc = 1'b1;
    first.rec.entry.resolve.taken = 1'b1;
    first.rec.entry.resolve.target = near_target(pool_start[s]);
    second.rec.entry.resolve = '0;
    second.rec.entry.resolve.valid = 1'b1;
    second.rec.entry.resolve.offset = 4'd5;
    second.rec.entry.resolve.br_type = BrCond;
    second.rec.entry.resolve.taken = 1'b1;
    second.rec.entry.resolve.target = near_target(pool_start[s]);
    apply_rules(model[s], first.rec.entry, model[s].data, model[s].valid);
    btb_expect.push_back('{s: s, entry_valid: 1, data: model[s].data});
    apply_rules(model[s], second.rec.entry, model[s].data, model[s].valid);
    btb_expect.push_back('{s: s, entry_valid: 1, data: model[s].data});
    first.enters  = 1;
    second.enters = 1;
    train_q.push_back(first);
    train_q.push_back(second);
    idle_pct = 0;
    while (train_q.size() > 0 || snap_q.size() > 0) step();
    repeat (6) step();
    forwards_waiting++;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic random_phases(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int starts[$];
      int scenarios[$];
      int blocks, hold;
      // other code behind a start, as after a remap, keeps the BTB learning
      if ((n % RecodeEvery) == RecodeEvery - 1) begin
        for (int i = 0; i < 3; i++) make_code($urandom() % PoolStarts);
      end
      if ((n % ResetEvery) == ResetEvery - 1) begin
        do_reset(($urandom() % 2) == 0);
        plant(12);
      end
      // up to six records may wait with P1 busy, more make the buffer steal
      case ($urandom() % 4)
        0: begin
          blocks = 2 + $urandom() % 5;
          hold = 0;
          chk_pct = 30;
        end
        1: begin
          blocks = 6 + $urandom() % 8;
          hold = $urandom() % 10;
          chk_pct = 80;
        end
        default: begin
          blocks = 1 + $urandom() % 8;
          hold = 20 + $urandom() % 70;
          chk_pct = 30;
        end
      endcase
      for (int i = 0; i < blocks; i++) begin
        int s;
        // a few starts, so blocks of one start meet in the buffer
        s = ($urandom() % 3) == 0 && starts.size() > 0 ? starts[$urandom()%starts.size()] :
            $urandom() % PoolStarts;
        starts.push_back(s);
        case ($urandom() % 20)
          0, 1, 2, 3, 4, 5: scenarios.push_back(0);
          16, 17: scenarios.push_back(2);
          18, 19: scenarios.push_back(3);
          default: scenarios.push_back(1);
        endcase
      end
      run_phase(starts, scenarios, hold);
    end
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    idle_inputs();
    make_pool();
    foreach (chk_change_of[i]) chk_change_of[i] = 0;
    @(negedge clk_i);
    do_reset(0);
    case_twice_after_miss();
    case_twice_after_hit();
    // planted entries only right after a reset, when no record of theirs is kept
    do_reset(0);
    plant(8);
    random_phases(RandomPhases / 2);
    // reset with records waiting, then a snap and a record in the first cycle after it
    begin
      int starts[$];
      starts = '{1, 4, 1, 9};
      new_phase();
      foreach (starts[i]) train_q.push_back(make_block(starts[i], 1));
      idle_pct = 0;
      repeat (6) step();
    end
    do_reset(1);
    plant(8);
    random_phases(RandomPhases / 2);
    $display(
        "blocks %0d, records %0d, BTB writes %0d (%0d clears, %0d new ways), direction writes %0d",
        blocks_made, records_entered, btb_writes, clears, allocations, tage_writes);
    $display(
        "second records of a start %0d while the first waited, %0d after it was written, %0d slots pushed out, %0d added past two and dropped, %0d false slots, %0d steals, %0d phases checked",
        forwards_waiting, forwards_history, pushes_out, past_both, false_slots, steals,
        phases_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
