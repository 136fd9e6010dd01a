`include "cu_assert.svh"

// Plants one violation of the chosen assertion macro (+plant=NAME) and expects
// the run to stop on it; without +plant every property holds.
module cu_tb_macros;
  logic       clk_i;
  logic       rst_ni;
  logic       valid;
  logic       ready;
  logic [7:0] payload;
  logic [3:0] grant;
  logic       never;
  string      plant;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  `CU_ASSERT(AssertNever, !never)
  `CU_ASSERT_STABLE_HS(StableHandshake, valid, ready, payload)
  `CU_ASSERT_ONEHOT0(GrantOneHot, grant)
  `CU_ASSUME(AssumeNever, !(never && valid))

  initial begin
    if (!$value$plusargs("plant=%s", plant)) plant = "none";
    rst_ni  = 1'b0;
    valid   = 1'b0;
    ready   = 1'b0;
    payload = '0;
    grant   = '0;
    never   = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // a legal handshake and grant
    valid   = 1'b1;
    payload = 8'h5a;
    grant   = 4'b0100;
    repeat (2) @(negedge clk_i);
    ready = 1'b1;
    @(negedge clk_i);
    valid = 1'b0;
    ready = 1'b0;

    // the planted violation
    case (plant)
      "assert": never = 1'b1;
      "stable_hs": begin
        valid = 1'b1;
        @(negedge clk_i);
        payload = 8'ha5;
      end
      "onehot0": grant = 4'b0110;
      "assume": begin
        never = 1'b1;
        valid = 1'b1;
      end
      default: ;
    endcase
    repeat (3) @(negedge clk_i);
    $display("TEST PASSED");
    $finish;
  end
endmodule
