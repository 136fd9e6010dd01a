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
  logic early_valid_o;
  early_redirect_t early_o;

  cu_early_arb dut (.*);

  int errors = 0;
  int both = 0;
  int fast_older = 0;
  int slow_older = 0;
  int slow_only = 0;
  int fast_only = 0;
  int wraps = 0;

  // Age by FTQ order: the same lap compares indices, a later lap is younger
  function automatic bit is_older(ftq_ptr_t a, ftq_ptr_t b);
    if (a.wrap == b.wrap) begin
      return a.idx < b.idx;
    end
    return a.idx > b.idx;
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

  // Two distinct blocks of a live window, at most FtqDepth - 1 apart
  task automatic drive_pair();
    ftq_ptr_t base;
    ftq_ptr_t other;
    int unsigned distance;
    int unsigned index;
    base.idx   = FtqIdxWidth'($urandom_range(0, FtqDepth - 1));
    base.wrap  = 1'($urandom);
    distance   = $urandom_range(1, FtqDepth - 1);
    index      = base.idx + distance;
    other.wrap = base.wrap;
    if (index >= FtqDepth) begin
      index      = index - FtqDepth;
      other.wrap = ~base.wrap;
    end
    other.idx = FtqIdxWidth'(index);
    if ($urandom_range(0, 1) == 0) begin
      slow_i = random_redirect(base);
      fast_i = random_redirect(other);
    end else begin
      slow_i = random_redirect(other);
      fast_i = random_redirect(base);
    end
    slow_valid_i = 1'($urandom_range(0, 3) != 0);
    fast_valid_i = 1'($urandom_range(0, 3) != 0);
    if (other.wrap != base.wrap) begin
      wraps++;
    end
  endtask

  task automatic check();
    early_redirect_t expected;
    logic expected_valid;
    expected_valid = slow_valid_i || fast_valid_i;
    expected = slow_i;
    if (fast_valid_i && (!slow_valid_i || is_older(fast_i.ptr, slow_i.ptr))) begin
      expected = fast_i;
    end
    if (early_valid_o !== expected_valid || (expected_valid && early_o !== expected)) begin
      errors++;
      if (errors <= 10) begin
        $display("mismatch: slow %0b ptr %0d/%0d fast %0b ptr %0d/%0d, valid %0b ptr %0d/%0d",
                 slow_valid_i, slow_i.ptr.wrap, slow_i.ptr.idx, fast_valid_i, fast_i.ptr.wrap,
                 fast_i.ptr.idx, early_valid_o, early_o.ptr.wrap, early_o.ptr.idx);
      end
    end
    if (slow_valid_i && fast_valid_i) begin
      both++;
      if (is_older(fast_i.ptr, slow_i.ptr)) begin
        fast_older++;
      end else begin
        slow_older++;
      end
    end else if (slow_valid_i) begin
      slow_only++;
    end else if (fast_valid_i) begin
      fast_only++;
    end
  endtask

  initial begin
    slow_valid_i = 1'b0;
    fast_valid_i = 1'b0;
    slow_i = '0;
    fast_i = '0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    // the same block on both ports is outside the contract, so pairs differ
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      drive_pair();
      #1;
      check();
    end

    $display(
        "early arbiter: %0d both (%0d fast older, %0d slow older), %0d slow only, %0d fast only, %0d across a wrap",
        both, fast_older, slow_older, slow_only, fast_only, wraps);
    if (fast_older < MinEach || slow_older < MinEach || slow_only < MinEach ||
        fast_only < MinEach || wraps < MinEach) begin
      $display("TEST FAILED: a case was reached fewer than %0d times", MinEach);
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
