// Unit testbench of the early redirect arbiter
module cu_tb_early_arb;
  import cu_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinEach = 100;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic slow_valid_i;
  early_redirect_t slow_i;
  logic fast_valid_i;
  early_redirect_t fast_i;
  squash_t squash_i;
  logic early_valid_o;
  early_redirect_t early_o;

  cu_early_arb dut (.*);

  int errors = 0;
  int both = 0;
  int fast_older = 0;
  int slow_older = 0;
  int slow_only = 0;
  int fast_only = 0;
  int dropped = 0;
  int kept_exact = 0;
  int wraps = 0;

  // Age by FTQ order: the same lap compares indices, a later lap is younger
  function automatic bit is_older(ftq_ptr_t a, ftq_ptr_t b);
    if (a.wrap == b.wrap) begin
      return a.idx < b.idx;
    end
    return a.idx > b.idx;
  endfunction

  function automatic ftq_ptr_t ptr_at(ftq_ptr_t base, int unsigned distance);
    ftq_ptr_t ptr;
    int unsigned index;
    index = base.idx + distance;
    ptr.wrap = base.wrap;
    if (index >= FtqDepth) begin
      index    = index - FtqDepth;
      ptr.wrap = ~base.wrap;
    end
    ptr.idx = FtqIdxWidth'(index);
    return ptr;
  endfunction

  function automatic early_redirect_t random_redirect(ftq_ptr_t ptr);
    early_redirect_t redirect;
    redirect            = '0;
    redirect.ptr        = ptr;
    redirect.offset     = BlockOffsetWidth'($urandom);
    redirect.len        = BlockLenWidth'($urandom);
    redirect.br_type    = br_type_e'($urandom_range(0, 4));
    redirect.rvc        = 1'($urandom);
    redirect.taken      = 1'($urandom);
    redirect.target     = {$urandom, $urandom};
    redirect.false_slot = NumSlots'($urandom);
    return redirect;
  endfunction

  // A block survives the squash when it is older than the kept block
  function automatic bit survives(logic valid, early_redirect_t redirect, squash_t squash);
    return valid && (!squash.valid || (!squash.all && is_older(redirect.ptr, squash.keep_ptr)));
  endfunction

  // Two distinct blocks and a squash pointer of one live window. While a
  // redirect is passed on, recovery squashes and keeps at most the older
  // raised block, as it does after taking the redirect.
  task automatic drive();
    ftq_ptr_t base;
    ftq_ptr_t slow_ptr;
    ftq_ptr_t fast_ptr;
    ftq_ptr_t keep_ptr;
    int unsigned slow_distance;
    int unsigned fast_distance;
    base.idx = FtqIdxWidth'($urandom_range(0, FtqDepth - 1));
    base.wrap = 1'($urandom);
    slow_distance = $urandom_range(0, FtqDepth - 1);
    do begin
      fast_distance = $urandom_range(0, FtqDepth - 1);
    end while (fast_distance == slow_distance);
    slow_ptr = ptr_at(base, slow_distance);
    fast_ptr = ptr_at(base, fast_distance);
    if (slow_ptr.wrap != fast_ptr.wrap) begin
      wraps++;
    end

    slow_i = random_redirect(slow_ptr);
    fast_i = random_redirect(fast_ptr);
    slow_valid_i = 1'($urandom_range(0, 3) != 0);
    fast_valid_i = 1'($urandom_range(0, 3) != 0);

    squash_i = '0;
    if (early_valid_o) begin
      squash_i.valid = 1'b1;
      squash_i.all = 1'($urandom_range(0, 3) == 0);
      squash_i.keep_ptr = ptr_at(
          base, $urandom_range(0, (slow_distance < fast_distance) ? slow_distance : fast_distance));
    end else if ($urandom_range(0, 2) == 0) begin
      squash_i.valid = 1'b1;
      squash_i.all   = 1'($urandom_range(0, 4) == 0);
      case ($urandom_range(
          0, 2
      ))
        0: keep_ptr = slow_ptr;
        1: keep_ptr = fast_ptr;
        default: keep_ptr = ptr_at(base, $urandom_range(0, FtqDepth - 1));
      endcase
      squash_i.keep_ptr = keep_ptr;
    end
  endtask

  // What the arbiter must pass on in the next cycle
  logic            expected_valid;
  early_redirect_t expected;

  task automatic predict();
    logic slow_kept;
    logic fast_kept;
    slow_kept = survives(slow_valid_i, slow_i, squash_i);
    fast_kept = survives(fast_valid_i, fast_i, squash_i);
    expected_valid = slow_kept || fast_kept;
    expected = slow_i;
    if (fast_kept && (!slow_kept || is_older(fast_i.ptr, slow_i.ptr))) begin
      expected = fast_i;
    end

    if ((slow_valid_i || fast_valid_i) && !expected_valid) begin
      dropped++;
    end
    if (squash_i.valid && !squash_i.all &&
        ((slow_valid_i && slow_i.ptr == squash_i.keep_ptr) ||
         (fast_valid_i && fast_i.ptr == squash_i.keep_ptr))) begin
      kept_exact++;
    end
    if (slow_kept && fast_kept) begin
      both++;
      if (is_older(fast_i.ptr, slow_i.ptr)) begin
        fast_older++;
      end else begin
        slow_older++;
      end
    end else if (slow_kept) begin
      slow_only++;
    end else if (fast_kept) begin
      fast_only++;
    end
  endtask

  task automatic check();
    if (early_valid_o !== expected_valid || (expected_valid && early_o !== expected)) begin
      errors++;
      if (errors <= 10) begin
        $display("mismatch: expected %0b ptr %0d/%0d, got %0b ptr %0d/%0d", expected_valid,
                 expected.ptr.wrap, expected.ptr.idx, early_valid_o, early_o.ptr.wrap,
                 early_o.ptr.idx);
      end
    end
  endtask

  initial begin
    slow_valid_i = 1'b0;
    fast_valid_i = 1'b0;
    slow_i = '0;
    fast_i = '0;
    squash_i = '0;
    expected_valid = 1'b0;
    expected = '0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check();
      drive();
      #1;
      predict();
    end
    @(negedge clk_i);
    check();

    $display(
        "early arbiter: %0d both kept (%0d fast older, %0d slow older), %0d slow only, %0d fast only, %0d dropped, %0d kept exactly, %0d across a wrap",
        both, fast_older, slow_older, slow_only, fast_only, dropped, kept_exact, wraps);
    if (fast_older < MinEach || slow_older < MinEach || slow_only < MinEach ||
        fast_only < MinEach || dropped < MinEach || kept_exact < MinEach || wraps < MinEach) begin
      $display("TEST FAILED: a case was reached fewer than %0d times", MinEach);
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
