// Unit testbench of the return stack
module cu_tb_ras;
  import cu_pkg::*;

  localparam int unsigned DefaultSeed = 32'd11;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [VaddrWidth-1:0] addr_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic p3_valid_i;
  ras_op_e p3_op_i;
  addr_t p3_push_addr_i;
  addr_t top_addr_o;
  ras_ckpt_t ckpt_o;
  logic full_o;
  logic hold_o;
  addr_t cmp_new_addr_i;
  addr_t cmp_held_addr_i;
  logic top_differs_new_o;
  logic top_differs_held_o;
  logic restart_valid_i;
  ras_ckpt_t restart_ckpt_i;
  ras_op_e restart_op_i;
  addr_t restart_push_addr_i;
  logic commit_valid_i;
  ras_op_e commit_op_i;
  addr_t commit_push_addr_i;

  cu_ras dut (.*);

  // The compare ports see a push's own address and the current top, so both
  // matches and misses occur. The stack's assertions check the answers.
  assign cmp_new_addr_i  = p3_push_addr_i;
  assign cmp_held_addr_i = top_addr_o;

  // Model blocks and stack
  class cu_ras_block;
    ras_op_e op;
    addr_t addr;
    ras_ckpt_t ckpt;
    addr_t snapshot[$];
  endclass

  class cu_ras_model;
    addr_t stack[$];
    cu_ras_block path[$];
    logic [RasPtrWidth-1:0] top_ptr;
    bit top_ptr_known;
    // A restart is applied the cycle after it is driven, and a push waits
    // there while the pushes live before its block fill the store.
    bit pending;
    bit arriving;
    bit pending_push;
    int pending_live;
    bit apply_now;
    // A committed push frees its store entry at the second edge after it is
    // driven, so it counts as live for one more cycle.
    bit commit_now;
    bit commit_waiting;

    function void reset();
      stack.delete();
      path.delete();
      top_ptr_known = 0;
      pending = 0;
      commit_now = 0;
      commit_waiting = 0;
    endfunction

    function void apply(ras_op_e op, addr_t addr);
      if (op == RasPush) begin
        if (stack.size() == RasEntries) void'(stack.pop_front());
        stack.push_back(addr);
      end else if (op == RasPop && stack.size() > 0) begin
        void'(stack.pop_back());
      end
    endfunction

    function addr_t top();
      return stack.size() == 0 ? '0 : stack[$];
    endfunction

    // live store entries are the uncommitted pushes on the path
    function int live(int upto = -1);
      int n = 0;
      if (upto < 0) upto = path.size();
      for (int i = 0; i < upto; i++) if (path[i].op == RasPush) n++;
      return n;
    endfunction

    // called at the start of each cycle, before its commit is taken
    function void begin_cycle();
      apply_now = pending && !arriving && !(pending_push && pending_live == RasSpecEntries);
    endfunction

    // store entries of committed pushes that are not yet free
    function int unfreed();
      return int'(commit_waiting) + int'(commit_now);
    endfunction

    // called after each rising edge
    function void end_cycle();
      if (apply_now) pending = 0;
      arriving = 0;
      if (commit_waiting) pending_live--;
      commit_waiting = commit_now;
      commit_now = 0;
    endfunction

    function void p3(ras_op_e op, addr_t addr, ras_ckpt_t ckpt);
      cu_ras_block b = new();
      b.op = op;
      b.addr = addr;
      b.ckpt = ckpt;
      b.snapshot = stack;
      path.push_back(b);
      apply(op, addr);
      if (op == RasPush) top_ptr++;
    endfunction

    function void restart(int index, ras_op_e op, addr_t addr);
      cu_ras_block b = path[index];
      stack  = b.snapshot;
      b.op   = op;
      b.addr = addr;
      while (path.size() > index + 1) void'(path.pop_back());
      pending = 1;
      arriving = 1;
      pending_push = op == RasPush;
      pending_live = live(index) + unfreed();
      apply(op, addr);
      top_ptr = b.ckpt.top_ptr + RasPtrWidth'(op == RasPush);
    endfunction
  endclass

  cu_ras_model model = new();
  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned seen_full = 0;
  int unsigned seen_deep = 0;
  int unsigned seen_restarts = 0;
  int unsigned seen_waits = 0;
  int unsigned wait_cycles = 0;

  // Watchdog
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Bench-side rules of the port
  NoPushWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(full_o && p3_valid_i && p3_op_i == RasPush))
  else $fatal(1, "bench pushed at P3 into a full store");
  NoP3WhenHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hold_o && p3_valid_i))
  else $fatal(1, "bench drove P3 while the stack was held");
  DepthInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_o.depth <= RasEntries)
  else $fatal(1, "depth above %0d", RasEntries);

  task automatic idle();
    p3_valid_i = 1'b0;
    p3_op_i = RasNop;
    p3_push_addr_i = '0;
    restart_valid_i = 1'b0;
    restart_ckpt_i = '0;
    restart_op_i = RasNop;
    restart_push_addr_i = '0;
    commit_valid_i = 1'b0;
    commit_op_i = RasNop;
    commit_push_addr_i = '0;
  endtask

  // Outputs against the model, sampled before the inputs of the cycle change
  task automatic check(string where);
    checks++;
    if (hold_o !== model.pending)
      $fatal(1, "%s: hold %b, expected %b (cycle %0d)", where, hold_o, model.pending, cycle);
    // the state is not defined for P3 while a restart is pending
    if (model.pending) return;
    if (ckpt_o.depth != RasDepthWidth'(model.stack.size()))
      $fatal(
          1,
          "%s: depth %0d, expected %0d (cycle %0d)",
          where,
          ckpt_o.depth,
          model.stack.size(),
          cycle
      );
    if (top_addr_o !== model.top() || ckpt_o.top_addr !== model.top())
      $fatal(
          1,
          "%s: top %h ckpt top %h, expected %h at depth %0d (cycle %0d)",
          where,
          top_addr_o,
          ckpt_o.top_addr,
          model.top(),
          model.stack.size(),
          cycle
      );
    if (full_o !== (model.live() + model.unfreed() == RasSpecEntries))
      $fatal(
          1,
          "%s: full %b with %0d live entries and %0d committed (cycle %0d)",
          where,
          full_o,
          model.live(),
          model.unfreed(),
          cycle
      );
    if (model.top_ptr_known && ckpt_o.top_ptr != model.top_ptr)
      $fatal(
          1, "%s: top_ptr %h, expected %h (cycle %0d)", where, ckpt_o.top_ptr, model.top_ptr, cycle
      );
    if (!model.top_ptr_known) begin
      model.top_ptr = ckpt_o.top_ptr;
      model.top_ptr_known = 1;
    end
  endtask

  // One cycle: inputs are driven at the falling edge and take effect at the rising edge
  task automatic step();
    model.begin_cycle();
    wait_cycles += model.pending && !model.arriving && !model.apply_now;
    @(posedge clk_i);
    model.end_cycle();
    @(negedge clk_i);
  endtask

  // cycles until a pending restart has been applied, with no traffic
  task automatic settle(string where);
    while (model.pending) begin
      check(where);
      idle();
      step();
    end
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    @(negedge clk_i);
    #1 rst_ni = 1'b0;
    idle();
    model.reset();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Single-operation helpers: each checks, drives one cycle and updates the model
  task automatic p3(ras_op_e op, addr_t addr = '0, string where = "p3");
    // the predictor holds a pushing block while the store is full
    while (op == RasPush && full_o) begin
      check({where, ", held on a full store"});
      idle();
      step();
    end
    check(where);
    idle();
    p3_valid_i = 1'b1;
    p3_op_i = op;
    p3_push_addr_i = addr;
    model.p3(op, addr, ckpt_o);
    step();
    idle();
  endtask

  task automatic commit_oldest(string where = "commit");
    cu_ras_block b;
    check(where);
    idle();
    b = model.path.pop_front();
    if (b.op != RasNop) begin
      commit_valid_i = 1'b1;
      commit_op_i = b.op;
      commit_push_addr_i = b.addr;
      model.commit_now = b.op == RasPush;
    end
    step();
    idle();
  endtask

  // drive a restart, then wait until it has been applied unless told not to
  task automatic restart(int index, ras_op_e op, addr_t addr = '0, string where = "restart",
                         bit wait_applied = 1);
    check(where);
    idle();
    restart_valid_i = 1'b1;
    restart_ckpt_i = model.path[index].ckpt;
    restart_op_i = op;
    restart_push_addr_i = addr;
    model.restart(index, op, addr);
    step();
    idle();
    if (wait_applied) settle({where, ", applying"});
  endtask

  function automatic addr_t rand_addr();
    return {$urandom(), $urandom()} & {{(VaddrWidth - 1) {1'b1}}, 1'b0};
  endfunction

  // Directed cases
  task automatic case_first_cycle();
    do_reset();
    @(negedge clk_i);
    p3(RasPush, 48'h1000_0004, "push in the first cycle after reset");
    check("after the first push");
    p3(RasPop);
    check("pop to depth 0");
    p3(RasPop);
    check("pop at depth 0");
    while (model.path.size() > 0) commit_oldest();
  endtask

  task automatic case_depth_rules();
    do_reset();
    @(negedge clk_i);
    for (int i = 0; i < 40; i++) begin
      p3(RasPush, 48'h2000_0000 + 48'(i * 4), "saturating push");
      commit_oldest();
    end
    check("depth saturates at 32");
    for (int i = 0; i < 34; i++) begin
      p3(RasPop, '0, "pop down to zero");
      commit_oldest();
    end
    check("depth stays at 0");
  endtask

  // Design review case: g calls a leaf 40 times, then g returns
  task automatic case_calls40();
    addr_t ret_g = 48'h0000_8000_1234;
    do_reset();
    @(negedge clk_i);
    p3(RasPush, 48'h0000_8000_0010);
    p3(RasPush, 48'h0000_8000_0020);
    p3(RasPush, ret_g, "call into g");
    while (model.path.size() > 0) commit_oldest();
    for (int i = 0; i < 40; i++) begin
      p3(RasPush, 48'h0000_9000_0004 + 48'(i * 8), "leaf call");
      p3(RasNop);
      if (top_addr_o != 48'h0000_9000_0004 + 48'(i * 8))
        $fatal(1, "leaf %0d return predicted %h", i, top_addr_o);
      p3(RasPop, '0, "leaf return");
      // commits trail by a varying number of blocks
      while (model.path.size() > (i % 5)) commit_oldest();
    end
    while (model.path.size() > 0) commit_oldest();
    if (top_addr_o != ret_g) $fatal(1, "g's return predicted %h, expected %h", top_addr_o, ret_g);
    p3(RasPop, '0, "g's return");
    check("after g's return");
  endtask

  // A wrong path fills the store and saturates the depth, then a restart to an older block
  task automatic case_deep_wrong_path();
    int x;
    do_reset();
    @(negedge clk_i);
    for (int i = 0; i < 3; i++) p3(RasPush, 48'h3000_0000 + 48'(i * 4));
    while (model.path.size() > 0) commit_oldest();
    for (int i = 0; i < 3; i++) p3(RasPush, 48'h3100_0000 + 48'(i * 4));
    x = model.path.size();
    p3(RasNop, '0, "block X");
    while (!full_o) p3(RasPush, 48'h3200_0000 + 48'(model.path.size() * 4), "wrong path push");
    check("store full");
    if (ckpt_o.depth != RasEntries) $fatal(1, "wrong path depth %0d", ckpt_o.depth);
    repeat (3) p3(RasNop, '0, "blocks behind the held push");
    repeat (4) p3(RasPop, '0, "wrong path pop");
    check("wrong path popped");
    restart(x, RasNop, '0, "restart to X");
    check("after the restart to X");
    if (ckpt_o.depth != 6) $fatal(1, "depth %0d after the restart, expected 6", ckpt_o.depth);
    for (int i = 0; i < 7; i++) p3(RasPop, '0, "pop after the restart");
    check("popped below the committed entries");
    while (model.path.size() > 0) commit_oldest();
  endtask

  // Restarts that push and pop, then a restart pushing into a full store
  task automatic case_restart_ops();
    do_reset();
    @(negedge clk_i);
    for (int i = 0; i < 8; i++) p3(RasPush, 48'h4000_0000 + 48'(i * 4));
    restart(5, RasPush, 48'h4100_0000, "restart with push");
    check("after the restart with push");
    p3(RasNop);
    p3(RasPush, 48'h4200_0000);
    restart(2, RasPop, '0, "restart with pop");
    check("after the restart with pop");
    p3(RasPush, 48'h4300_0000);
    restart(3, RasPop, '0, "restart with pop of the newest push");
    restart(1, RasNop, '0, "restart without an operation");
    for (int i = 0; i < 4; i++) p3(RasPop);
    restart(0, RasPush, 48'h4400_0000, "restart of the oldest block");
    while (model.path.size() > 0) commit_oldest();
    check("drained");
  endtask

  // A restart pushes into a full store while the oldest live entry is still on
  // the stack. The push waits, with the stack held, until a commit frees an entry.
  task automatic case_restart_into_full();
    int x;
    do_reset();
    @(negedge clk_i);
    p3(RasPush, 48'h5000_0000, "bottom push");
    for (int i = 1; i < RasSpecEntries; i++) begin
      p3(RasPush, 48'h5100_0000 + 48'(i * 4));
      p3(RasPop);
    end
    check("store full at depth 1");
    x = model.path.size();
    p3(RasNop, '0, "block X");
    restart(x, RasPush, 48'h5200_0000, "restart push into a full store", 0);
    repeat (5) begin
      check("restart push waiting");
      step();
    end
    if (!hold_o) $fatal(1, "restart push into a full store did not wait");
    commit_oldest("commit that frees an entry");
    settle("restart push after the commit");
    check("after the restart push");
    p3(RasPop, '0, "pop of the restart push");
    check("bottom entry on top");
    p3(RasPop, '0, "pop of the bottom entry");
    check("empty again");
    while (model.path.size() > 0) commit_oldest();
    check("drained");
  endtask

  // Overflow on a wrong path, a restart push into the full store, and then a
  // repair to an older block. Every pop afterwards must return exactly what
  // that block saw, down to the committed stack.
  task automatic case_overflow_then_repair();
    int x;
    int y;
    do_reset();
    @(negedge clk_i);
    for (int i = 0; i < 4; i++) p3(RasPush, 48'h6000_0000 + 48'(i * 4), "committed push");
    while (model.path.size() > 0) commit_oldest();
    for (int i = 0; i < 5; i++) p3(RasPush, 48'h6100_0000 + 48'(i * 4), "older live push");
    x = model.path.size();
    p3(RasNop, '0, "block X");
    for (int i = 0; i < 3; i++) p3(RasPop, '0, "pop after X");
    while (!full_o) p3(RasPush, 48'h6200_0000 + 48'(model.path.size() * 4), "wrong path push");
    if (ckpt_o.depth != RasEntries) $fatal(1, "wrong path depth %0d", ckpt_o.depth);
    y = model.path.size() - 1;
    p3(RasNop, '0, "block after the overflow");
    restart(y, RasPush, 48'h6300_0000, "restart push at depth 32 into a full store", 0);
    repeat (3) begin
      check("waiting");
      step();
    end
    commit_oldest("free one entry");
    settle("restart push applied");
    check("after the wrong-path restart push");
    p3(RasPush, 48'h6400_0000, "push behind the restart");
    restart(x, RasPop, '0, "repair to X with a pop");
    check("after the repair");
    while (model.stack.size() > 0) p3(RasPop, '0, "pop after the repair");
    check("empty after the repair");
    while (model.path.size() > 0) commit_oldest();
    check("drained");
  endtask

  // Commits reach the committed stack a cycle late. A pop, a restart in the
  // same cycle as a commit and a restart in the cycle after one must still
  // see the committed entries.
  task automatic case_commit_meets_restart();
    addr_t addr_a = 48'h0000_7000_0a00;
    cu_ras_block b;
    do_reset();
    @(negedge clk_i);
    p3(RasPush, addr_a, "call A");
    p3(RasPush, 48'h0000_7000_0b00, "call B");
    commit_oldest("commit of call A");
    p3(RasPop, '0, "return from B while the commit of A waits");
    if (top_addr_o != addr_a) $fatal(1, "top %h after the return from B, expected A", top_addr_o);
    p3(RasPop, '0, "return from A as its commit lands");
    p3(RasPush, 48'h0000_7000_0c00, "wrong-path call C");

    // commit of call B and a restart to the return from B in one cycle
    check("before the commit beside a restart");
    idle();
    b = model.path.pop_front();
    commit_valid_i = 1'b1;
    commit_op_i = b.op;
    commit_push_addr_i = b.addr;
    model.commit_now = b.op == RasPush;
    restart_valid_i = 1'b1;
    restart_ckpt_i = model.path[0].ckpt;
    restart_op_i = RasPop;
    restart_push_addr_i = '0;
    model.restart(0, RasPop, '0);
    step();
    idle();
    settle("restart beside a commit, applying");
    check("after the restart beside a commit");
    if (top_addr_o != addr_a) $fatal(1, "top %h after the repair, expected A", top_addr_o);

    // a restart in the cycle after a committed return
    p3(RasPush, 48'h0000_7000_0e00, "call E");
    commit_oldest("commit of the return from B");
    restart(0, RasPush, 48'h0000_7000_0f00, "restart to call E right after a commit");
    check("after the restart behind a commit");
    p3(RasPop, '0, "return from F");
    p3(RasPop, '0, "return from A");
    check("empty after the returns");
    while (model.path.size() > 0) commit_oldest();
    check("drained");
  endtask

  // Random traffic with commits, restarts and a reset in the middle
  task automatic random_traffic();
    int unsigned reset_at = RandomCycles / 2 + ($urandom() % 1000);
    int unsigned commit_lag = 4;
    int unsigned restart_pct = 8;
    int unsigned push_pct = 40;
    do_reset();
    @(negedge clk_i);
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      int r;
      bit do_restart, do_commit, do_p3;
      int index;
      ras_op_e op;
      addr_t addr;

      if (n == reset_at) begin
        do_reset(1 + $urandom() % 4);
        // the next cycle drives traffic at once
      end
      if (n % 500 == 0) begin
        commit_lag = $urandom() % 80;
        restart_pct = 1 + $urandom() % 8;
        push_pct = 30 + $urandom() % 40;
      end

      check("random");
      idle();
      seen_full += full_o && !hold_o;
      seen_deep += ckpt_o.depth == RasEntries && !hold_o;

      do_commit = model.path.size() > commit_lag && ($urandom() % 100) < 60;
      // a waiting push is freed only by commits
      if (model.pending && model.pending_push && model.pending_live == RasSpecEntries)
        do_commit = do_commit || ($urandom() % 100) < 30;
      // the block of a pending restart, always the youngest, is not yet committed
      if (model.pending && model.path.size() == 1) do_commit = 0;
      do_restart = model.path.size() > 0 && ($urandom() % 100) < restart_pct;
      index = 0;
      if (do_restart) begin
        index = $urandom() % model.path.size();
        if (do_commit && index == 0) do_commit = 0;
      end
      do_p3 = !hold_o && ($urandom() % 100) < 75;

      if (do_commit && model.path.size() > 0) begin
        cu_ras_block b = model.path.pop_front();
        if (do_restart) index--;
        if (b.op != RasNop) begin
          commit_valid_i = 1'b1;
          commit_op_i = b.op;
          commit_push_addr_i = b.addr;
          model.commit_now = b.op == RasPush;
        end
      end

      addr = rand_addr();
      r = $urandom() % 100;
      op = r < push_pct ? RasPush : (r < push_pct + 30 ? RasPop : RasNop);

      // aim some restarts at the youngest block of a full store, pushing
      if (do_restart && model.live() == RasSpecEntries && ($urandom() % 2) == 0) begin
        index = model.path.size() - 1;
        op = RasPush;
      end

      if (do_restart) begin
        seen_waits += op == RasPush && model.live(index) + model.unfreed() >= RasSpecEntries;
        restart_valid_i = 1'b1;
        restart_ckpt_i = model.path[index].ckpt;
        restart_op_i = op;
        restart_push_addr_i = addr;
        // a P3 block in the restart cycle is squashed but still reaches the stack
        if (do_p3) begin
          p3_valid_i = 1'b1;
          p3_op_i = full_o ? RasPop : RasPush;
          p3_push_addr_i = rand_addr();
        end
        model.restart(index, op, addr);
        seen_restarts++;
      end else if (do_p3) begin
        if (op == RasPush && full_o) op = RasNop;
        p3_valid_i = 1'b1;
        p3_op_i = op;
        p3_push_addr_i = addr;
        model.p3(op, addr, ckpt_o);
      end
      step();
    end
    idle();
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    idle();
    case_first_cycle();
    case_depth_rules();
    case_calls40();
    case_deep_wrong_path();
    case_restart_ops();
    case_restart_into_full();
    case_overflow_then_repair();
    case_commit_meets_restart();
    random_traffic();
    $display(
        "checks %0d, random cycles full %0d, at depth 32 %0d, restarts %0d, restart pushes into a full store %0d, cycles waited %0d",
        checks, seen_full, seen_deep, seen_restarts, seen_waits, wait_cycles);
    if (seen_waits == 0) $fatal(1, "no random restart pushed into a full store");
    $display("TEST PASSED");
    $finish;
  end

endmodule
