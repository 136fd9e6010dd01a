// Unit testbench of the indirect target table
module cu_tb_ind;
  import cu_pkg::*;
  import cu_pred_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned PhaseCycles = 15000;
  localparam int unsigned DefaultSeed = 32'd101;
  localparam int unsigned StartPool = 6;
  localparam int unsigned HotSets = 6;
  localparam int unsigned ContextsPerHotSet = 7;
  localparam int unsigned ColdContexts = 24;
  localparam int unsigned BufferEntries = 8;
  localparam int unsigned ConfMax = 3;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic rd_req_i;
  logic rd_fire_i;
  logic [IndSetWidth-1:0] rd_set_i;
  logic [IndTagWidth-1:0] cmp_tag_i;
  logic hit_o;
  logic [IndWayWidth-1:0] hit_way_o;
  logic hit_fall_o;
  logic [IndTargetWidth-1:0] hit_target_o;
  ind_chk_t chk_i;
  logic chk_apply_i;
  logic chk_write_o;
  logic [IndWayWidth-1:0] chk_way_o;
  logic wr_valid_i;
  logic [IndSetWidth-1:0] wr_set_i;
  logic [IndWayWidth-1:0] wr_way_i;
  ind_entry_t wr_entry_i;

  cu_ind dut (.*);

  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Bench rules: a fire is a read, and a write takes the single port
  FireIsRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire_i |-> rd_req_i)
  else $fatal(1, "bench fired a lookup without a read");
  WriteAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_req_i && wr_valid_i))
  else $fatal(1, "bench read and wrote in one cycle");

  // ---------------------------------------------------------------------------
  // Set and tag
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [VaddrWidth-1:0] start;
    logic [PathHistWidth-1:0] path;
    int set;
    logic [IndTagWidth-1:0] tag;
  } context_t;

  // Written bit by bit from the specification, apart from the package helpers
  function automatic int spec_set(logic [VaddrWidth-1:0] start, logic [PathHistWidth-1:0] path);
    return int'(start[7:1] ^ path[6:0] ^ path[13:7]);
  endfunction

  function automatic logic [IndTagWidth-1:0] spec_tag(logic [VaddrWidth-1:0] start,
                                                      logic [PathHistWidth-1:0] path);
    return start[17:8] ^ path[15:6];
  endfunction

  function automatic context_t make_context(logic [VaddrWidth-1:0] start,
                                            logic [PathHistWidth-1:0] path);
    context_t c;
    c.start = start;
    c.path  = path;
    c.set   = spec_set(start, path);
    c.tag   = spec_tag(start, path);
    return c;
  endfunction

  // A path that puts the start into the given set, the upper path bits random
  function automatic context_t context_in_set(logic [VaddrWidth-1:0] start, int set);
    logic [PathHistWidth-1:0] path = PathHistWidth'($urandom());
    path[6:0] = 7'(set) ^ start[7:1] ^ path[13:7];
    return make_context(start, path);
  endfunction

  // A context in the set whose tag none of the given ones has
  function automatic context_t fresh_context(int set, int start_index, context_t taken[$]);
    context_t c;
    bit clash;
    do begin
      c = context_in_set(start_pool[start_index%StartPool], set);
      clash = 0;
      foreach (taken[i]) if (taken[i].tag == c.tag) clash = 1;
    end while (clash);
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Table model
  // ---------------------------------------------------------------------------
  // The RAM is not reset, the valid bits and counters are.
  typedef struct {
    bit valid;
    int conf;
    bit written;
    ind_entry_t data;
  } way_t;

  typedef struct {
    bit hit;
    int way;
    ind_entry_t data;
    int set;
    logic [IndTagWidth-1:0] tag;
    bit [IndWays-1:0] duplicates;
  } lookup_t;

  typedef struct {
    int set;
    int way;
    ind_entry_t entry;
  } write_t;

  way_t table_q[IndSets][IndWays];
  write_t pending[$];
  lookup_t recent[$];
  context_t contexts[$];
  logic [VaddrWidth-1:0] start_pool[StartPool];
  int hot_set[HotSets];

  // P1 and P2 of the predictor around the table
  bit p1_full, p2_full;
  context_t p1_block;
  lookup_t p2_look;
  bit looked_since_reset;
  // The cycle in which a duplicate is cleared is not specified, so checks of
  // that set are skipped until the end of the cycle after the compare.
  int clear_set = -1;
  int clear_until = 0;

  int unsigned lookups = 0, hits = 0, held_hits = 0, held_misses = 0, checks = 0;
  int unsigned table_writes = 0, new_victims = 0, conf_victims = 0, hit_replaces = 0;
  int unsigned set_decrements = 0, claimed_skips = 0, reset_cycles = 0, resets = 0;
  int unsigned duplicates_cleared = 0;

  function automatic void model_reset();
    for (int s = 0; s < IndSets; s++)
    for (int w = 0; w < IndWays; w++) begin
      table_q[s][w].valid = 0;
      table_q[s][w].conf = 0;
      table_q[s][w].written = 0;
    end
    pending.delete();
    recent.delete();
    p1_full = 0;
    p2_full = 0;
    looked_since_reset = 0;
    clear_set = -1;
  endfunction

  // The lowest matching way wins, higher matches are duplicates
  function automatic lookup_t model_lookup(int set, logic [IndTagWidth-1:0] tag);
    lookup_t l;
    l.hit = 0;
    l.way = 0;
    l.data = '0;
    l.set = set;
    l.tag = tag;
    l.duplicates = '0;
    for (int w = 0; w < IndWays; w++)
    if (table_q[set][w].valid && table_q[set][w].data.tag == tag) begin
      if (!l.hit) begin
        l.hit  = 1;
        l.way  = w;
        l.data = table_q[set][w].data;
      end else begin
        l.duplicates[w] = 1;
      end
    end
    return l;
  endfunction

  // Way that a wrong target takes: the lowest invalid way, else the lowest
  // with confidence 0, skipping claimed ways. -1 when there is none.
  function automatic int model_victim(ind_chk_t c);
    for (int w = 0; w < IndWays; w++) if (!c.claimed[w] && !table_q[c.set][w].valid) return w;
    for (int w = 0; w < IndWays; w++) if (!c.claimed[w] && table_q[c.set][w].conf == 0) return w;
    return -1;
  endfunction

  function automatic void model_check(ind_chk_t c, output bit write, output int way);
    write = 0;
    way   = 0;
    if (!c.valid || c.correct) return;
    if (c.hit) begin
      write = table_q[c.set][c.way].conf == 0;
      way   = int'(c.way);
    end else begin
      way   = model_victim(c);
      write = way >= 0;
    end
  endfunction

  function automatic void model_apply(ind_chk_t c);
    bit write;
    int way;
    if (!c.valid) return;
    model_check(c, write, way);
    if (c.hit && c.correct) begin
      if (table_q[c.set][c.way].conf < ConfMax) table_q[c.set][c.way].conf++;
    end else if (c.hit && !write) begin
      table_q[c.set][c.way].conf--;
    end else if (!c.hit && !c.correct && !write) begin
      for (int w = 0; w < IndWays; w++) if (table_q[c.set][w].conf > 0) table_q[c.set][w].conf--;
      set_decrements++;
    end
    if (write && c.hit) hit_replaces++;
    else if (write && !table_q[c.set][way].valid) new_victims++;
    else if (write) conf_victims++;
    if (!c.hit && !c.correct && c.claimed != '0) claimed_skips++;
  endfunction

  function automatic void model_write(write_t wr);
    table_q[wr.set][wr.way].valid = 1;
    table_q[wr.set][wr.way].conf = 0;
    table_q[wr.set][wr.way].written = 1;
    table_q[wr.set][wr.way].data = wr.entry;
    table_writes++;
  endfunction

  function automatic logic [IndWays-1:0] claimed_ways(int set);
    logic [IndWays-1:0] claimed = '0;
    foreach (pending[i]) if (pending[i].set == set) claimed[pending[i].way] = 1'b1;
    return claimed;
  endfunction

  // A write that would leave one tag in two ways is left out of the random
  // traffic, because the clear it causes is only checked in its own case.
  function automatic bit makes_duplicate(write_t wr);
    for (int w = 0; w < IndWays; w++)
    if (w != wr.way && table_q[wr.set][w].valid && table_q[wr.set][w].data.tag == wr.entry.tag)
      return 1;
    foreach (pending[i])
    if (pending[i].set == wr.set && pending[i].way != wr.way &&
        pending[i].entry.tag == wr.entry.tag)
      return 1;
    return 0;
  endfunction

  function automatic ind_entry_t rand_entry(logic [IndTagWidth-1:0] tag);
    ind_entry_t e;
    e.tag = tag;
    e.fall = ($urandom() % 8) == 0;
    e.target = {$urandom(), $urandom()};
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  typedef struct {
    bit rd_req;
    bit rd_fire;
    int rd_set;
    bit p2_leave;
    ind_chk_t chk;
    bit chk_apply;
    bit wr;
    write_t wr_rec;
    // reset asserted in the middle of this cycle
    bit reset_in_cycle;
  } stim_t;

  function automatic stim_t quiet();
    stim_t s;
    s.rd_req = 0;
    s.rd_fire = 0;
    s.rd_set = 0;
    s.p2_leave = 0;
    s.chk = '0;
    s.chk_apply = 0;
    s.wr = 0;
    s.wr_rec = '{set: 0, way: 0, entry: '0};
    s.reset_in_cycle = 0;
    return s;
  endfunction

  task automatic idle();
    rd_req_i = 1'b0;
    rd_fire_i = 1'b0;
    rd_set_i = '0;
    cmp_tag_i = '0;
    chk_i = '0;
    chk_apply_i = 1'b0;
    wr_valid_i = 1'b0;
    wr_set_i = '0;
    wr_way_i = '0;
    wr_entry_i = '0;
  endtask

  task automatic check_lookup();
    if (hit_o !== p2_look.hit)
      $fatal(
          1,
          "hit_o %b, want %b (set %0d tag %h, cycle %0d)",
          hit_o,
          p2_look.hit,
          p2_look.set,
          p2_look.tag,
          cycle
      );
    if (p2_look.hit &&
        (hit_way_o !== IndWayWidth'(p2_look.way) || hit_fall_o !== p2_look.data.fall ||
         hit_target_o !== p2_look.data.target))
      $fatal(
          1,
          "hit way %0d fall %b target %h, want way %0d fall %b target %h (set %0d, cycle %0d)",
          hit_way_o,
          hit_fall_o,
          hit_target_o,
          p2_look.way,
          p2_look.data.fall,
          p2_look.data.target,
          p2_look.set,
          cycle
      );
  endtask

  // Drive at the falling edge, check 1 ns later, update the model at the rising edge
  task automatic step(stim_t s);
    lookup_t fired;
    bit expect_write;
    int expect_way;

    rd_req_i  = s.rd_req;
    rd_fire_i = s.rd_fire;
    rd_set_i  = IndSetWidth'(s.rd_set);
    if (p2_full) cmp_tag_i = p2_look.tag;
    chk_i = s.chk;
    chk_apply_i = s.chk_apply;
    wr_valid_i = s.wr;
    wr_set_i = IndSetWidth'(s.wr_rec.set);
    wr_way_i = IndWayWidth'(s.wr_rec.way);
    wr_entry_i = s.wr_rec.entry;
    #1;

    // The specification gives hit_o no value from reset to the first compare
    // after it. We expect it low there, as the result flops of a production
    // table are reset.
    if (!rst_ni) begin
      if (hit_o !== 1'b0) $fatal(1, "hit_o high in reset (cycle %0d)", cycle);
      reset_cycles++;
    end else if (p2_full) begin
      check_lookup();
    end else if (!looked_since_reset && hit_o !== 1'b0) begin
      $fatal(1, "hit_o high before the first lookup after reset (cycle %0d)", cycle);
    end

    if (rst_ni && s.chk.valid && !(clear_set == int'(s.chk.set) && cycle <= clear_until)) begin
      model_check(s.chk, expect_write, expect_way);
      if (chk_write_o !== expect_write)
        $fatal(
            1,
            "chk_write_o %b, want %b (set %0d hit %b way %0d correct %b claimed %b, cycle %0d)",
            chk_write_o,
            expect_write,
            s.chk.set,
            s.chk.hit,
            s.chk.way,
            s.chk.correct,
            s.chk.claimed,
            cycle
        );
      if (expect_write && chk_way_o !== IndWayWidth'(expect_way))
        $fatal(
            1,
            "chk_way_o %0d, want %0d (set %0d hit %b claimed %b, cycle %0d)",
            chk_way_o,
            expect_way,
            s.chk.set,
            s.chk.hit,
            s.chk.claimed,
            cycle
        );
      checks++;
    end

    if (s.rd_fire) fired = model_lookup(s.rd_set, p1_block.tag);

    if (s.reset_in_cycle) begin
      #2 rst_ni = 1'b0;
      model_reset();
      resets++;
    end

    @(posedge clk_i);
    if (rst_ni) begin
      if (p2_full && !s.rd_fire && !s.p2_leave) begin
        if (p2_look.hit) held_hits++;
        else held_misses++;
      end
      // the compare of the new P2 block clears higher duplicates
      if (p2_full && p2_look.duplicates != '0) begin
        for (int w = 0; w < IndWays; w++)
        if (p2_look.duplicates[w]) table_q[p2_look.set][w].valid = 0;
        p2_look.duplicates = '0;
        duplicates_cleared++;
      end
      if (s.rd_fire) begin
        p2_full = 1;
        p2_look = fired;
        p1_full = 0;
        lookups++;
        if (fired.hit) hits++;
        looked_since_reset = 1;
        recent.push_back(fired);
        if (recent.size() > 16) void'(recent.pop_front());
        if (fired.duplicates != '0) begin
          clear_set   = fired.set;
          clear_until = cycle + 2;
        end
      end else if (s.p2_leave) begin
        p2_full = 0;
      end
      if (s.chk_apply) model_apply(s.chk);
      if (s.wr) begin
        model_write(s.wr_rec);
        void'(pending.pop_front());
      end
    end
    @(negedge clk_i);
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    #1 rst_ni = 1'b0;
    model_reset();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic stim_t fire(context_t c);
    stim_t s = quiet();
    p1_block = c;
    p1_full = 1;
    s.rd_req = 1;
    s.rd_fire = 1;
    s.rd_set = c.set;
    s.p2_leave = p2_full;
    return s;
  endfunction

  function automatic stim_t write_now(int set, int way, ind_entry_t entry);
    stim_t s = quiet();
    s.wr = 1;
    s.wr_rec = '{set: set, way: way, entry: entry};
    pending.push_front(s.wr_rec);
    return s;
  endfunction

  // Look a context up and let P2 leave in the next cycle
  task automatic look(context_t c);
    step(fire(c));
    step(quiet());
  endtask

  function automatic ind_chk_t make_check(int set, bit hit, int way, bit correct);
    ind_chk_t c = '0;
    c.valid = 1;
    c.set = IndSetWidth'(set);
    c.hit = hit;
    c.way = IndWayWidth'(way);
    c.correct = correct;
    c.claimed = claimed_ways(set);
    return c;
  endfunction

  // A training check applied alone, with its write (if any) landing right away
  task automatic train(context_t c, bit hit, int way, bit correct, bit expect_write,
                       int expect_way = -1);
    stim_t s = quiet();
    bit write;
    int victim;
    s.chk = make_check(c.set, hit, way, correct);
    s.chk_apply = 1;
    model_check(s.chk, write, victim);
    if (write != expect_write || (expect_way >= 0 && victim != expect_way))
      $fatal(1, "bench: the model chose write %b way %0d in a directed case", write, victim);
    step(s);
    if (write) step(write_now(c.set, victim, rand_entry(c.tag)));
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // The package hashes against the specification, and for one start no two
  // paths share set and tag
  task automatic case_hashes();
    bit seen[bit [IndSetWidth+IndTagWidth-1:0]];
    for (int n = 0; n < 20000; n++) begin
      logic [VaddrWidth-1:0] start = {$urandom(), $urandom()};
      logic [PathHistWidth-1:0] path = PathHistWidth'($urandom());
      if (int'(ind_set(
              start, path
          )) != spec_set(
              start, path
          ) || ind_tag(
              start, path
          ) != spec_tag(
              start, path
          ))
        $fatal(
            1,
            "ind_set/ind_tag of start %h path %h: %0d/%h, want %0d/%h",
            start,
            path,
            ind_set(
                start, path
            ),
            ind_tag(
                start, path
            ),
            spec_set(
                start, path
            ),
            spec_tag(
                start, path
            )
        );
    end
    for (int n = 0; n < 2; n++) begin
      seen.delete();
      for (int p = 0; p < (1 << PathHistWidth); p++) begin
        bit [IndSetWidth+IndTagWidth-1:0] key = {
          IndSetWidth'(spec_set(start_pool[n], PathHistWidth'(p))),
          spec_tag(start_pool[n], PathHistWidth'(p))
        };
        if (seen.exists(key)) $fatal(1, "two paths share set and tag for start %h", start_pool[n]);
        seen[key] = 1;
      end
    end
  endtask

  // A lookup in the first cycle after reset finds nothing, even where the RAM
  // still holds a matching tag from before the reset
  task automatic case_first_cycle(context_t c);
    step(fire(c));
    step(quiet());
    if (p2_look.hit) $fatal(1, "bench: the model hit right after reset");
  endtask

  // Every way of a set written and read back, tags that miss, fall flags
  task automatic case_write_read();
    context_t c[$];
    for (int w = 0; w < IndWays; w++) begin
      c.push_back(fresh_context(hot_set[0], w, c));
      train(c[w], 0, 0, 0, 1, w);
    end
    for (int w = 0; w < IndWays; w++) look(c[w]);
    for (int w = 0; w < IndWays; w++) begin
      // the same set with a tag that is none of the four
      context_t other = c[w];
      other.tag = ~other.tag;
      look(other);
    end
    // a fall entry read back
    step(write_now(c[2].set, 2, '{tag: c[2].tag, fall: 1'b1, target: 47'h1234_5678_9abc}));
    look(c[2]);
    if (!p2_look.hit || !p2_look.data.fall) $fatal(1, "bench: fall entry not read");
  endtask

  // A hit held while P2 waits, with P1 reading other sets and a write landing
  // on the entry that P2 holds
  task automatic case_hold();
    context_t c = context_in_set(start_pool[1], hot_set[1]);
    context_t other = context_in_set(start_pool[2], hot_set[2]);
    stim_t s;
    ind_entry_t old_entry = rand_entry(c.tag);
    ind_entry_t new_entry = rand_entry(c.tag);
    step(write_now(c.set, 1, old_entry));
    step(write_now(other.set, 0, rand_entry(other.tag)));
    step(fire(c));
    p1_block = other;
    p1_full  = 1;
    for (int i = 0; i < 8; i++) begin
      s = quiet();
      if (i == 3) begin
        s = write_now(c.set, 1, new_entry);
      end else begin
        s.rd_req = 1;
        s.rd_set = i % 2 == 0 ? other.set : $urandom() % IndSets;
      end
      step(s);
    end
    if (!p2_look.hit || p2_look.data != old_entry) $fatal(1, "bench: hold case lost its hit");
    // P2 leaves and P1 fires into it in the same cycle
    s = fire(other);
    step(s);
    step(quiet());
    step(fire(c));
    step(quiet());
    if (p2_look.data != new_entry) $fatal(1, "bench: hold case did not read the new entry");
  endtask

  // A write and a lookup of one entry back to back in both orders, a write in
  // the compare cycle that replaces the way with another tag, and a held miss
  // whose entry is written
  task automatic case_meet();
    context_t c = context_in_set(start_pool[3], hot_set[3]);
    context_t d = fresh_context(hot_set[3], 4, '{c});
    context_t e;
    stim_t s;
    // write, then a lookup in the next cycle sees it
    step(write_now(c.set, 2, rand_entry(c.tag)));
    step(fire(c));
    step(quiet());
    // lookup, then a new target written in the compare cycle and held over
    step(fire(c));
    step(write_now(c.set, 2, rand_entry(c.tag)));
    repeat (3) step(quiet());
    look(c);
    // lookup, then the way replaced by another tag in the compare cycle
    step(fire(c));
    step(write_now(c.set, 2, rand_entry(d.tag)));
    step(quiet());
    s = quiet();
    s.p2_leave = 1;
    step(s);
    look(c);
    if (p2_look.hit) $fatal(1, "bench: meet case still hits the old tag");
    look(d);
    // a miss stays a miss while the entry it looked for is written
    e = fresh_context(hot_set[3], 5, '{c, d});
    step(fire(e));
    step(write_now(e.set, 0, rand_entry(e.tag)));
    repeat (2) step(quiet());
    if (p2_look.hit) $fatal(1, "bench: meet case miss turned into a hit");
    look(e);
    if (!p2_look.hit) $fatal(1, "bench: meet case write not read back");
  endtask

  // Victim order, claimed ways, confidence up and down, and a way that keeps
  // predicting right surviving three conflicting misses
  task automatic case_replacement();
    context_t c[$];
    int set = hot_set[4];
    stim_t s;
    for (int i = 0; i < ContextsPerHotSet; i++) c.push_back(fresh_context(set, i, c));
    // ways fill from the lowest invalid one, claimed ways skipped
    s = quiet();
    s.chk = make_check(set, 0, 0, 0);
    s.chk.claimed = 4'b0001;
    s.chk_apply = 1;
    step(s);
    step(write_now(set, 1, rand_entry(c[0].tag)));
    train(c[1], 0, 0, 0, 1, 0);
    train(c[2], 0, 0, 0, 1, 2);
    train(c[3], 0, 0, 0, 1, 3);
    // all valid at confidence 0: the lowest unclaimed way goes
    s = quiet();
    s.chk = make_check(set, 0, 0, 0);
    s.chk.claimed = 4'b0001;
    step(s);
    train(c[4], 0, 0, 0, 1, 0);
    // every way up to 3, one step past the top
    for (int w = 0; w < IndWays; w++) repeat (4) train(c[0], 1, w, 1, 0);
    // three conflicting misses take every way down to 0, the fourth replaces way 0
    repeat (3) train(c[5], 0, 0, 0, 0);
    train(c[5], 0, 0, 0, 1, 0);
    // a wrong hit: down while above 0, then the way itself is rewritten
    train(c[2], 1, 2, 1, 0);
    train(c[2], 1, 2, 0, 0);
    train(c[2], 1, 2, 0, 1, 2);
    train(c[3], 1, 3, 0, 1, 3);
    // a correct miss changes nothing
    train(c[6], 0, 0, 1, 0);
    // all ways claimed: no victim, the decrement stops at 0
    train(c[1], 1, 1, 1, 0);
    s = quiet();
    s.chk = make_check(set, 0, 0, 0);
    s.chk.claimed = 4'b1111;
    s.chk_apply = 1;
    step(s);
    // way 1 came down to 0 and the others did not wrap
    s = quiet();
    s.chk = make_check(set, 0, 0, 0);
    s.chk.claimed = 4'b0001;
    step(s);
    if (model_victim(s.chk) != 1) $fatal(1, "bench: replacement case ended in another state");
    s.chk.claimed = 4'b0010;
    step(s);
    foreach (c[i]) look(c[i]);
  endtask

  // Two ways with one tag: the lookup hits the lower one and clears the
  // higher, so once the lower way is replaced the tag misses
  task automatic case_duplicates();
    int set = hot_set[5];
    context_t c = context_in_set(start_pool[5], set);
    context_t d = fresh_context(set, 0, '{c});
    ind_entry_t lower = rand_entry(c.tag);
    ind_entry_t upper = rand_entry(c.tag);
    step(write_now(set, 1, lower));
    step(write_now(set, 3, upper));
    step(fire(c));
    if (p2_look.way != 1 || p2_look.duplicates != 4'b1000)
      $fatal(1, "bench: duplicate case not set up");
    repeat (4) step(quiet());
    step(write_now(set, 1, rand_entry(d.tag)));
    look(c);
    if (p2_look.hit) $fatal(1, "bench: duplicate still in the model");
    look(d);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic context_t rand_context();
    return contexts[$urandom()%contexts.size()];
  endfunction

  function automatic ind_chk_t rand_check();
    ind_chk_t c;
    lookup_t l;
    context_t x;
    int pick = int'($urandom() % 10);
    c = '0;
    c.valid = pick != 0;
    c.correct = ($urandom() % 2) == 0;
    if (pick < 6 && recent.size() > 0) begin
      // a block that was looked up, with the hit it saw
      l = recent[$urandom()%recent.size()];
      c.set = IndSetWidth'(l.set);
      c.hit = l.hit;
      c.way = IndWayWidth'(l.way);
    end else begin
      x = rand_context();
      c.set = IndSetWidth'(x.set);
    end
    if (pick == 0) begin
      c.set = IndSetWidth'($urandom());
      c.hit = $urandom() % 2;
      c.way = IndWayWidth'($urandom());
    end
    c.claimed = claimed_ways(int'(c.set));
    // a waiting record the bench does not model claims a way now and then
    if (($urandom() % 8) == 0) c.claimed |= IndWays'(1 << ($urandom() % IndWays));
    return c;
  endfunction

  // The tag that a check's write carries: the looked-up block's, or a context's in the set
  function automatic logic [IndTagWidth-1:0] check_tag(ind_chk_t c);
    foreach (recent[i]) if (recent[i].set == int'(c.set)) return recent[i].tag;
    foreach (contexts[i]) if (contexts[i].set == int'(c.set)) return contexts[i].tag;
    return IndTagWidth'($urandom());
  endfunction

  // One cycle of a predictor around the table: P1 reads when it holds a block
  // and the port is free, fires into P2 when P2 is empty or leaving, and
  // training writes take cycles in which P1 would not move, or steal one when
  // the buffer is nearly full.
  function automatic stim_t rand_stim(int stall_pct);
    stim_t s = quiet();
    bit p1_blocked;
    bit write;
    int way;
    if (!p1_full && ($urandom() % 100) < 75) begin
      p1_block = rand_context();
      p1_full  = 1;
    end
    s.p2_leave = p2_full && int'($urandom() % 100) >= stall_pct;
    p1_blocked = !p1_full || (p2_full && !s.p2_leave);
    s.wr = pending.size() > 0 &&
        (p1_blocked ? ($urandom() % 4) != 0 : pending.size() > 6 || ($urandom() % 16) == 0);
    if (s.wr) begin
      s.wr_rec = pending[0];
    end else begin
      s.rd_fire = p1_full && (!p2_full || s.p2_leave) && ($urandom() % 10) != 0;
      s.rd_req  = s.rd_fire || (p1_full && ($urandom() % 4) != 0) || ($urandom() % 10) == 0;
      s.rd_set  = p1_full && ($urandom() % 3) != 0 ? p1_block.set : int'($urandom() % IndSets);
      if (s.rd_fire) s.rd_set = p1_block.set;
    end
    if (($urandom() % 3) != 0) begin
      s.chk = rand_check();
      // a counter change never meets a write of its own set, because which
      // one wins is not specified
      s.chk_apply = !(s.wr && int'(s.chk.set) == s.wr_rec.set) && ($urandom() % 4) != 0 &&
          pending.size() < BufferEntries;
      if (s.wr && int'(s.chk.set) == s.wr_rec.set) s.chk.valid = 0;
      if (s.chk_apply) begin
        model_check(s.chk, write, way);
        if (write) begin
          write_t rec = '{set: int'(s.chk.set), way: way, entry: rand_entry(check_tag(s.chk))};
          if (!makes_duplicate(rec)) pending.push_back(rec);
        end
      end
    end
    return s;
  endfunction

  task automatic random_phase(int unsigned cycles, int stall_pct);
    for (int unsigned n = 0; n < cycles; n++) step(rand_stim(stall_pct));
  endtask

  // Reset at a point inside a cycle with traffic running, random inputs
  // while it is held, and a lookup of a known entry in the first cycle after it
  task automatic case_reset_in_traffic(int unsigned reset_len);
    stim_t s;
    context_t known = contexts[0];
    int known_way = -1;
    for (int w = 0; w < IndWays; w++)
      if (table_q[known.set][w].valid && table_q[known.set][w].data.tag == known.tag) known_way = w;
    if (known_way < 0) begin
      step(write_now(known.set, 0, rand_entry(known.tag)));
      known_way = 0;
    end
    // P2 holds a hit when the reset comes
    step(fire(known));
    s = rand_stim(100);
    s.wr = 0;
    s.rd_fire = 0;
    s.reset_in_cycle = 1;
    step(s);
    // nothing is taken while in reset: writes that would set way 0 of the
    // known set, counter changes and lookups
    for (int unsigned i = 0; i < reset_len; i++) begin
      s = quiet();
      s.wr = 1;
      s.wr_rec = '{
          set: (i % 2) == 0 ? known.set : int'($urandom() % IndSets),
          way: 0,
          entry: rand_entry(known.tag)
      };
      s.chk = '{
          valid: 1'b1,
          set: IndSetWidth'(known.set),
          hit: 1'b1,
          way: '0,
          correct: 1'b1,
          claimed: '0
      };
      s.chk_apply = 1;
      s.rd_req = 1;
      s.rd_fire = 1;
      s.rd_set = known.set;
      p1_block = known;
      step(s);
    end
    idle();
    rst_ni = 1'b1;
    case_first_cycle(known);
    // the way is free again: a miss with nothing claimed takes way 0
    s = quiet();
    s.chk = make_check(known.set, 0, 0, 0);
    step(s);
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    for (int i = 0; i < StartPool; i++) begin
      start_pool[i] = {$urandom(), $urandom()};
      start_pool[i][0] = 1'b0;
    end
    for (int i = 0; i < HotSets; i++) begin
      bit again;
      do begin
        hot_set[i] = int'($urandom() % IndSets);
        again = 0;
        for (int j = 0; j < i; j++) if (hot_set[j] == hot_set[i]) again = 1;
      end while (again);
    end
    for (int i = 0; i < HotSets; i++)
    for (int j = 0; j < ContextsPerHotSet; j++)
    contexts.push_back(context_in_set(start_pool[$urandom()%StartPool], hot_set[i]));
    for (int i = 0; i < ColdContexts; i++)
    contexts.push_back(make_context(start_pool[$urandom()%StartPool], PathHistWidth'($urandom())));

    idle();
    model_reset();
    @(negedge clk_i);
    do_reset();
    case_first_cycle(contexts[0]);
    case_hashes();
    case_write_read();
    case_hold();
    case_meet();
    case_replacement();
    case_duplicates();
    // each phase starts from its own seed, a multiple of the bench's
    for (int i = 0; i < 3; i++) begin
      void'($urandom(seed * (i + 1)));
      random_phase(PhaseCycles / 2, 30);
      case_reset_in_traffic(1 + i);
      random_phase(PhaseCycles / 2, 70);
    end
    // a lookup in the first cycle after a plain reset of a full table
    do_reset(2);
    case_first_cycle(contexts[1]);
    random_phase(2000, 50);

    $display("lookups %0d, %0d hits, %0d held hit cycles, %0d held miss cycles", lookups, hits,
             held_hits, held_misses);
    $display("training %0d checks, %0d writes, %0d new, %0d confidence-0 and %0d hit ways replaced",
             checks, table_writes, new_victims, conf_victims, hit_replaces);
    $display("%0d set decrements, %0d misses with claimed ways, %0d duplicates cleared",
             set_decrements, claimed_skips, duplicates_cleared);
    $display("%0d resets, %0d cycles in reset", resets, reset_cycles);
    if (hits < 1000 || held_hits < 1000 || new_victims == 0 || conf_victims < 50 ||
        hit_replaces < 50 || set_decrements < 50 || claimed_skips == 0 || duplicates_cleared == 0)
      $fatal(1, "bench: an indirect-table case was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
