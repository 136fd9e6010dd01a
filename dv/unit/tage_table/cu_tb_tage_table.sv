// Unit testbench of one tagged TAGE table
module cu_tb_tage_table;
  import cu_pkg::*;
  import cu_tage_pkg::*;

  localparam int unsigned Entries = TageTableEntries;
  localparam int unsigned UsefulTop = (1 << TageUsefulWidth) - 1;
  localparam int unsigned PhaseCycles = 12000;
  localparam int unsigned Phases = 3;
  localparam int unsigned ResetsPerPhase = 4;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned HotEntries = 12;

  typedef logic [TageUsefulWidth-1:0] useful_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk_i = ~clk_i;

  logic rd_req_i;
  logic rd_fire_i;
  logic [TageIdxWidth-1:0] rd_idx_i;
  tage_entry_t p2_entry_o;
  logic p2_valid_o;
  useful_t p2_useful_o;
  logic wr_ram_i;
  tage_state_op_e wr_state_op_i;
  logic [TageIdxWidth-1:0] wr_idx_i;
  tage_entry_t wr_entry_i;
  useful_t wr_useful_i;
  logic age_i;

  cu_tage_table dut (.*);

  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Bench rules: a fire is a read, and a RAM write has the single port alone
  FireIsRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire_i |-> rd_req_i)
  else $fatal(1, "bench fired a read without a request");
  WriteAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_req_i && wr_ram_i))
  else $fatal(1, "bench read and wrote the RAM in one cycle");

  // ---------------------------------------------------------------------------
  // Table model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit rd_req;
    bit rd_fire;
    int rd_idx;
    bit wr_ram;
    tage_state_op_e op;
    int wr_idx;
    tage_entry_t entry;
    useful_t useful;
    bit age;
    // reset asserted this many ns after the falling edge, 0 for none
    int reset_at;
  } stim_t;

  // Valid bits and useful counters are reset, the RAM is not, so a word
  // written before a reset stays known after it.
  class table_model;
    bit valid[Entries];
    useful_t useful[Entries];
    bit known[Entries];
    tage_entry_t word[Entries];

    bit p2_valid;
    useful_t p2_useful;
    bit p2_known;
    tage_entry_t p2_entry;
    int p2_idx;
    bit read_since_reset;

    function new();
      for (int i = 0; i < Entries; i++) known[i] = 0;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < Entries; i++) begin
        valid[i]  = 0;
        useful[i] = '0;
      end
      p2_valid = 0;
      p2_useful = '0;
      p2_known = 0;
      p2_idx = -1;
      read_since_reset = 0;
    endfunction

    // One rising edge out of reset. The read takes the flops as they are in
    // its cycle. Aging halves every counter, a state write replaces the
    // halved value, and a decrement starts from the value before halving.
    function void clock(stim_t s);
      useful_t previous;
      if (s.rd_fire) begin
        p2_valid = valid[s.rd_idx];
        p2_useful = useful[s.rd_idx];
        p2_known = known[s.rd_idx];
        p2_entry = word[s.rd_idx];
        p2_idx = s.rd_idx;
        read_since_reset = 1;
      end

      previous = useful[s.wr_idx];
      if (s.age) for (int i = 0; i < Entries; i++) useful[i] = useful[i] >> 1;
      case (s.op)
        StateWrite: begin
          valid[s.wr_idx]  = 1;
          useful[s.wr_idx] = s.useful;
        end
        StateDec: useful[s.wr_idx] = (previous == 0) ? '0 : previous - 1'b1;
        default:  ;
      endcase

      if (s.wr_ram) begin
        word[s.wr_idx]  = s.entry;
        known[s.wr_idx] = 1;
      end
    endfunction
  endclass

  table_model model = new();

  // ---------------------------------------------------------------------------
  // Scoreboard and cover points
  // ---------------------------------------------------------------------------
  int unsigned compares = 0, entry_compares = 0, reset_cycles = 0, resets = 0;
  int unsigned reads = 0, reads_unwritten = 0, held_over_write = 0, held_over_req = 0;
  int unsigned read_useful[UsefulTop+1];
  int unsigned dec_at_zero = 0, agings = 0, age_with_write = 0, age_with_dec = 0;
  int unsigned first_reads_stale = 0, state_meets_read = 0, reads_held = 0;

  string phase = "reset";

  task automatic check_outputs(string where);
    compares++;
    if (!rst_ni) begin
      if (p2_valid_o !== 1'b0 || p2_useful_o !== '0)
        $fatal(
            1,
            "%s, %s: in reset p2_valid_o %b p2_useful_o %0d, want 0 and 0 (cycle %0d)",
            phase,
            where,
            p2_valid_o,
            p2_useful_o,
            cycle
        );
      return;
    end
    if (p2_valid_o !== model.p2_valid || p2_useful_o !== model.p2_useful)
      $fatal(
          1,
          "%s, %s: p2_valid_o %b p2_useful_o %0d, want %b and %0d (entry %0d, read since reset %b, cycle %0d)",
          phase,
          where,
          p2_valid_o,
          p2_useful_o,
          model.p2_valid,
          model.p2_useful,
          model.p2_idx,
          model.read_since_reset,
          cycle
      );
    if (model.p2_known) begin
      entry_compares++;
      if (p2_entry_o !== model.p2_entry)
        $fatal(
            1,
            "%s, %s: p2_entry_o tag %h ctr %h, want tag %h ctr %h (entry %0d, cycle %0d)",
            phase,
            where,
            p2_entry_o.tag,
            p2_entry_o.ctr,
            model.p2_entry.tag,
            model.p2_entry.ctr,
            model.p2_idx,
            cycle
        );
    end
  endtask

  function automatic void count_covers(stim_t s);
    if (s.rd_fire) begin
      reads++;
      if (!model.known[s.rd_idx] && !model.valid[s.rd_idx]) reads_unwritten++;
      if (model.valid[s.rd_idx]) read_useful[model.useful[s.rd_idx]]++;
      if (s.op != StateKeep && s.wr_idx == s.rd_idx) state_meets_read++;
    end else if (model.read_since_reset) begin
      reads_held++;
      if (s.wr_ram && s.wr_idx == model.p2_idx) held_over_write++;
      if (s.rd_req && s.rd_idx != model.p2_idx) held_over_req++;
    end
    if (s.op == StateDec && model.useful[s.wr_idx] == 0) dec_at_zero++;
    if (s.age) begin
      agings++;
      if (s.op == StateWrite) age_with_write++;
      if (s.op == StateDec && model.useful[s.wr_idx] > 1) age_with_dec++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  function automatic stim_t quiet();
    stim_t s;
    s.rd_req = 0;
    s.rd_fire = 0;
    s.rd_idx = 0;
    s.wr_ram = 0;
    s.op = StateKeep;
    s.wr_idx = 0;
    s.entry = '0;
    s.useful = '0;
    s.age = 0;
    s.reset_at = 0;
    return s;
  endfunction

  function automatic tage_entry_t rand_entry();
    tage_entry_t e;
    e.tag = TageTagWidth'($urandom());
    for (int s = 0; s < NumSlots; s++) e.ctr[s] = TageCtrWidth'($urandom());
    return e;
  endfunction

  // +trace prints the inputs of every cycle
  bit trace = 0;

  // Drive at the falling edge, check 1 ns later, apply the cycle to the model
  // at the rising edge. A reset may fall before or after that edge.
  task automatic step(stim_t s);
    if (trace)
      $display(
          "%0d rst %b req %b fire %b idx %0d ram %b op %0d wr %0d use %0d age %b reset_at %0d",
          cycle,
          rst_ni,
          s.rd_req,
          s.rd_fire,
          s.rd_idx,
          s.wr_ram,
          s.op,
          s.wr_idx,
          s.useful,
          s.age,
          s.reset_at
      );
    rd_req_i = s.rd_req;
    rd_fire_i = s.rd_fire;
    rd_idx_i = TageIdxWidth'(s.rd_idx);
    wr_ram_i = s.wr_ram;
    wr_state_op_i = s.op;
    wr_idx_i = TageIdxWidth'(s.wr_idx);
    wr_entry_i = s.entry;
    wr_useful_i = s.useful;
    age_i = s.age;
    #1;
    check_outputs("cycle");
    if (!rst_ni) reset_cycles++;

    if (s.reset_at > 1 && s.reset_at < 5) begin
      #(s.reset_at - 1);
      rst_ni = 1'b0;
      model.reset();
      resets++;
      #0.5 check_outputs("reset edge");
    end

    @(posedge clk_i);
    if (rst_ni) begin
      count_covers(s);
      model.clock(s);
    end

    if (s.reset_at > 5 && s.reset_at < 10) begin
      #(s.reset_at - 5);
      rst_ni = 1'b0;
      model.reset();
      resets++;
      #0.5 check_outputs("reset edge");
    end
    @(negedge clk_i);
  endtask

  // Traffic of all kinds while reset is held, then release at a falling edge
  task automatic hold_reset(int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) step(rand_stim(1));
    rst_ni = 1'b1;
  endtask

  task automatic do_reset(int unsigned cycles);
    stim_t s = quiet();
    s.reset_at = 2;
    step(s);
    hold_reset(cycles);
  endtask

  function automatic stim_t read(int idx);
    stim_t s = quiet();
    s.rd_req  = 1;
    s.rd_fire = 1;
    s.rd_idx  = idx;
    return s;
  endfunction

  function automatic stim_t state_write(int idx, int useful);
    stim_t s = quiet();
    s.op = StateWrite;
    s.wr_idx = idx;
    s.useful = useful_t'(useful);
    return s;
  endfunction

  function automatic stim_t state_dec(int idx);
    stim_t s = quiet();
    s.op = StateDec;
    s.wr_idx = idx;
    return s;
  endfunction

  function automatic stim_t ram_write(int idx, tage_entry_t entry);
    stim_t s = quiet();
    s.wr_ram = 1;
    s.wr_idx = idx;
    s.entry  = entry;
    return s;
  endfunction

  // An allocation: RAM word, valid set and useful cleared in one cycle
  function automatic stim_t allocate(int idx, int useful = 0);
    stim_t s = ram_write(idx, rand_entry());
    s.op = StateWrite;
    s.useful = useful_t'(useful);
    return s;
  endfunction

  function automatic stim_t aging();
    stim_t s = quiet();
    s.age = 1;
    return s;
  endfunction

  task automatic expect_read(int idx, bit valid, int useful);
    if (model.p2_idx != idx || model.p2_valid != valid || int'(model.p2_useful) != useful)
      $fatal(
          1,
          "bench: entry %0d reads as valid %b useful %0d in the model, the case wants %b and %0d",
          model.p2_idx,
          model.p2_valid,
          model.p2_useful,
          valid,
          useful
      );
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int hot[HotEntries];

  function automatic int rand_idx();
    return ($urandom() % 4) != 0 ? hot[$urandom()%HotEntries] : int'($urandom() % Entries);
  endfunction

  // One cycle of a predictor around the table. A RAM write never meets a
  // read request, but a state write or aging may meet a fire. In reset every
  // input is random.
  function automatic stim_t rand_stim(bit in_reset);
    stim_t s = quiet();
    int pick = int'($urandom() % 100);
    if (pick < 35 || in_reset) begin
      s.rd_req  = 1;
      s.rd_fire = in_reset ? ($urandom() % 2) != 0 : 1;
    end else if (pick < 50) begin
      s.rd_req = 1;
    end
    s.rd_idx = rand_idx();
    // the predictor's update buffer is reset too, so no RAM write comes in reset
    s.wr_ram = !s.rd_req && !in_reset && ($urandom() % 3) != 0;
    s.wr_idx = ($urandom() % 4) == 0 ? s.rd_idx : rand_idx();
    s.entry  = rand_entry();
    pick = int'($urandom() % 10);
    s.op = pick < 3 ? StateWrite : pick < 6 ? StateDec : StateKeep;
    if (s.rd_fire && !in_reset && ($urandom() % 3) != 0) s.op = StateKeep;
    s.useful = useful_t'($urandom());
    s.age = ($urandom() % 40) == 0 || in_reset;
    return s;
  endfunction

  task automatic random_phase(int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) step(rand_stim(0));
  endtask

  // A valid entry, allocated here if the hot ones are all empty
  task automatic pick_valid(output int idx);
    idx = -1;
    foreach (hot[i]) if (model.valid[hot[i]] && model.known[hot[i]]) idx = hot[i];
    if (idx < 0) begin
      idx = hot[0];
      step(allocate(idx, 2));
    end
  endtask

  // Reset at a random point of a busy cycle, traffic while it is held, and a
  // read of an entry that was valid before the reset in the first cycle after
  task automatic reset_in_traffic();
    stim_t s;
    int idx;
    pick_valid(idx);
    s = rand_stim(0);
    s.reset_at = ($urandom() % 2) != 0 ? 2 + int'($urandom() % 3) : 6 + int'($urandom() % 4);
    if (s.reset_at < 5 && model.known[s.wr_idx]) s.entry = model.word[s.wr_idx];
    step(s);
    hold_reset(1 + $urandom() % 4);
    step(read(idx));
    expect_read(idx, 0, 0);
    first_reads_stale++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // From reset until the first read, whatever else the table takes
  task automatic case_before_first_read();
    repeat (10) step(quiet());
    for (int i = 0; i < 8; i++) step(allocate(hot[i], i % 4));
    step(aging());
    step(state_dec(hot[3]));
    for (int i = 0; i < 6; i++) begin
      stim_t s = quiet();
      s.rd_req = 1;
      s.rd_idx = hot[i];
      step(s);
    end
    repeat (4) step(quiet());
    if (model.read_since_reset) $fatal(1, "bench: read before the first read case");
  endtask

  // Written and unwritten entries read back and held over idle cycles, reads
  // that do not fire and RAM writes, the held one included
  task automatic case_read_hold();
    tage_entry_t first = rand_entry();
    tage_entry_t second = rand_entry();
    stim_t s;
    int idx = hot[8];
    int other = hot[9];
    int unwritten = -1;
    for (int i = 0; i < Entries; i++) if (!model.known[i] && !model.valid[i]) unwritten = i;

    step(ram_write(idx, first));
    step(state_write(idx, 3));
    step(read(idx));
    expect_read(idx, 1, 3);
    repeat (3) step(quiet());

    // the RAM output moves under P2, the held word must not
    s = quiet();
    s.rd_req = 1;
    s.rd_idx = other;
    repeat (3) step(s);
    step(ram_write(idx, second));
    step(allocate(idx, 1));
    step(state_dec(idx));
    repeat (2) step(quiet());
    expect_read(idx, 1, 3);

    // a RAM write right in the cycle after the fire
    step(read(idx));
    step(ram_write(idx, rand_entry()));
    step(ram_write(other, rand_entry()));
    step(quiet());

    // a write then a read of that entry in the next cycle
    step(allocate(other, 2));
    step(read(other));
    expect_read(other, 1, 2);
    step(read(idx));
    step(read(other));
    step(read(idx));
    step(quiet());

    // an entry never written since reset
    step(read(unwritten));
    expect_read(unwritten, 0, 0);
    repeat (2) step(quiet());
    step(state_write(unwritten, 1));
    step(read(unwritten));
    expect_read(unwritten, 1, 1);
    step(quiet());
  endtask

  // Useful counter written, decremented to 0 and not below, valid kept
  task automatic case_useful();
    int idx = hot[10];
    int never = -1;
    for (int i = 0; i < Entries; i++) if (!model.valid[i]) never = i;
    step(allocate(idx, 3));
    for (int n = 3; n >= 0; n--) begin
      step(read(idx));
      expect_read(idx, 1, n);
      step(state_dec(idx));
    end
    step(state_dec(idx));
    step(read(idx));
    expect_read(idx, 1, 0);
    step(state_write(idx, 2));
    step(read(idx));
    expect_read(idx, 1, 2);
    // a decrement of an invalid entry leaves it invalid at 0
    step(state_dec(never));
    step(read(never));
    expect_read(never, 0, 0);
    // back-to-back decrements and a write in one run
    step(state_write(idx, 3));
    step(state_dec(idx));
    step(state_dec(idx));
    step(read(idx));
    expect_read(idx, 1, 1);
    step(quiet());
  endtask

  // Every counter halved in one cycle, with a write and a decrement of
  // other entries in that cycle, a read in it, and a sweep of the table
  task automatic case_aging();
    stim_t s;
    for (int i = 0; i < Entries; i += 3) step(state_write(i, i % 4));
    for (int i = 0; i < HotEntries; i++) step(allocate(hot[i], 3 - (i % 4)));

    s = aging();
    s.op = StateWrite;
    s.wr_idx = hot[0];
    s.useful = 3;
    step(s);
    step(read(hot[0]));
    expect_read(hot[0], 1, 3);

    step(state_write(hot[1], 3));
    s = aging();
    s.op = StateDec;
    s.wr_idx = hot[1];
    step(s);
    step(read(hot[1]));
    expect_read(hot[1], 1, 2);

    // a read in the aging cycle sees the counter before it
    step(state_write(hot[2], 3));
    s = read(hot[2]);
    s.age = 1;
    step(s);
    expect_read(hot[2], 1, 3);
    step(read(hot[2]));
    expect_read(hot[2], 1, 1);

    // two agings in a row, with a write of the read entry in the fire cycle
    step(aging());
    s = aging();
    s.op = StateWrite;
    s.wr_idx = hot[3];
    s.useful = 2;
    step(s);
    s = read(hot[3]);
    s.op = StateWrite;
    s.wr_idx = hot[3];
    s.useful = 1;
    step(s);
    expect_read(hot[3], 1, 2);
    step(read(hot[3]));
    expect_read(hot[3], 1, 1);

    for (int i = 0; i < Entries; i += 3) step(state_write(i, i % 4));
    step(aging());
    for (int i = 0; i < Entries; i++) step(read(i));
    step(quiet());
  endtask

  // Reset while P2 holds a valid entry and a write and an aging are driven.
  // In reset the entry is rewritten, decremented and read, none of which may
  // be taken. A read in the first cycle after the reset finds the entry
  // invalid with the word it had.
  task automatic case_reset_valid_entry();
    tage_entry_t kept = rand_entry();
    stim_t s;
    int idx = hot[4];
    step(ram_write(idx, kept));
    step(state_write(idx, 3));
    step(read(idx));
    expect_read(idx, 1, 3);
    s = allocate(hot[5], 2);
    if (model.known[hot[5]]) s.entry = model.word[hot[5]];
    s.age = 1;
    s.reset_at = 3;
    step(s);
    for (int i = 0; i < 3; i++) begin
      s = ram_write(idx, kept);
      s.op = i == 1 ? StateDec : StateWrite;
      s.useful = 2;
      s.age = i == 2;
      step(s);
      s = read(idx);
      s.op = StateWrite;
      s.wr_idx = idx;
      s.useful = 1;
      step(s);
    end
    rst_ni = 1'b1;
    step(read(idx));
    expect_read(idx, 0, 0);
    if (!model.p2_known || model.p2_entry != kept) $fatal(1, "bench: reset case lost its word");
    first_reads_stale++;
    repeat (5) step(quiet());
    step(read(hot[5]));
    expect_read(hot[5], 0, 0);
    step(state_write(idx, 2));
    step(read(idx));
    expect_read(idx, 1, 2);
    step(quiet());
  endtask

  // The RAM is not reset and its port is not gated by reset, so a word
  // written before a reset is read back after it, and a write in the first
  // cycle after reset is taken while the entry stays invalid.
  task automatic case_ram_write_after_reset();
    tage_entry_t kept = rand_entry();
    tage_entry_t other = rand_entry();
    int idx = hot[6];
    other.tag = ~kept.tag;
    step(allocate(idx, 1));
    step(ram_write(idx, kept));
    step(ram_write(hot[7], kept));
    do_reset(2);
    step(ram_write(hot[7], other));
    step(read(idx));
    expect_read(idx, 0, 0);
    step(quiet());
    step(read(hot[7]));
    expect_read(hot[7], 0, 0);
    repeat (2) step(quiet());
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    for (int i = 0; i < HotEntries; i++) begin
      bit again;
      do begin
        hot[i] = int'($urandom() % Entries);
        again  = 0;
        for (int j = 0; j < i; j++) if (hot[j] == hot[i]) again = 1;
      end while (again);
    end
    foreach (read_useful[i]) read_useful[i] = 0;

    // Reset falls before the first clock edge. Held low from time zero it
    // would reach the flops only at that edge in simulation.
    #1 rst_ni = 1'b0;
    @(negedge clk_i);
    hold_reset(4);
    phase = "before the first read";
    case_before_first_read();
    phase = "read and hold";
    case_read_hold();
    phase = "useful counter";
    case_useful();
    phase = "aging";
    case_aging();
    phase = "reset of a valid entry";
    case_reset_valid_entry();

    for (int unsigned p = 0; p < Phases; p++) begin
      phase = $sformatf("random phase %0d", p);
      void'($urandom(seed * 100 + p + 1));
      for (int unsigned r = 0; r < ResetsPerPhase; r++) begin
        random_phase(PhaseCycles / ResetsPerPhase);
        reset_in_traffic();
      end
    end
    phase = "final reset";
    do_reset(2);
    case_before_first_read();
    random_phase(1000);

    $display("%0d cycles, %0d compares, %0d of them of the entry", cycle, compares, entry_compares);
    $display("reads %0d (%0d unwritten), useful 0..3 on valid reads %0d %0d %0d %0d", reads,
             reads_unwritten, read_useful[0], read_useful[1], read_useful[2], read_useful[3]);
    $display("held cycles %0d, %0d over a RAM write of the held entry, %0d over other reads",
             reads_held, held_over_write, held_over_req);
    $display("state writes meeting a read of their entry %0d, decrements at 0 %0d",
             state_meets_read, dec_at_zero);
    $display("agings %0d, %0d with a write, %0d with a decrement", agings, age_with_write,
             age_with_dec);
    $display("resets %0d, %0d cycles in reset, %0d first reads of a stale entry", resets,
             reset_cycles, first_reads_stale);
    if (reads_unwritten < 20 || read_useful[0] < 100 || read_useful[1] < 100 ||
        read_useful[2] < 100 || read_useful[3] < 100 || held_over_write < 100 ||
        held_over_req < 100 || state_meets_read < 50 || dec_at_zero < 100 || agings < 100 ||
        age_with_write < 20 || age_with_dec < 5 || resets < 12 || first_reads_stale < 12)
      $fatal(1, "bench: a cover point of the tagged table was not reached");
    phase = "RAM write after reset";
    case_ram_write_after_reset();
    $display("TEST PASSED");
    $finish;
  end

endmodule
