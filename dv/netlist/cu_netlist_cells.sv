`timescale 1ns / 10ps

// Delay of short chains of the flop cells, and the set and reset of DFFASRHQNx1
module cu_netlist_cells;

  typedef enum logic [1:0] {
    StagePlain,
    StageReset,
    StageSet,
    StageRtl
  } stage_e;

  localparam int unsigned NumChains = 3;
  localparam int unsigned NumStages = 6;
  localparam int unsigned MaxDelay = NumStages + 2;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned WarmupCycles = 2 * MaxDelay;
  localparam int unsigned ChainCycles = 200;

  // first stage on the right
  localparam logic [2*NumStages-1:0] PlainChain = {
    StageRtl, StagePlain, StagePlain, StagePlain, StagePlain, StagePlain
  };
  localparam logic [2*NumStages-1:0] ResetChain = {
    StageRtl, StageReset, StageSet, StageReset, StageReset, StageReset
  };
  localparam logic [2*NumStages-1:0] MixedChain = {
    StageRtl, StageSet, StagePlain, StageReset, StagePlain, StageReset
  };

  function automatic stage_e stage_kind(input int unsigned chain, input int unsigned stage);
    logic [2*NumStages-1:0] kinds;
    case (chain)
      0: kinds = PlainChain;
      1: kinds = ResetChain;
      default: kinds = MixedChain;
    endcase
    return stage_e'(kinds[2*stage+:2]);
  endfunction

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hace1;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  // Chains
  wire [NumStages:0] data[NumChains];

  for (genvar chain = 0; chain < NumChains; chain++) begin : g_chain
    assign data[chain][0] = lfsr_q[0];

    for (genvar stage = 0; stage < NumStages; stage++) begin : g_stage
      if (stage_kind(chain, stage) == StagePlain) begin : g_plain
        DFFHQx4_ASAP7_75t_R u_flop (
            .Q  (data[chain][stage+1]),
            .D  (data[chain][stage]),
            .CLK(clk)
        );
      end else if (stage_kind(chain, stage) == StageReset) begin : g_reset
        DFFASRHQNx1_ASAP7_75t_R u_flop (
            .QN    (data[chain][stage+1]),
            .D     (data[chain][stage]),
            .RESETN(rst_n),
            .SETN  (1'b1),
            .CLK   (clk)
        );
      end else if (stage_kind(chain, stage) == StageSet) begin : g_set
        DFFASRHQNx1_ASAP7_75t_R u_flop (
            .QN    (data[chain][stage+1]),
            .D     (data[chain][stage]),
            .RESETN(1'b1),
            .SETN  (rst_n),
            .CLK   (clk)
        );
      end else begin : g_rtl
        logic data_q;

        always_ff @(posedge clk) begin
          data_q <= data[chain][stage];
        end

        assign data[chain][stage+1] = data_q;
      end
    end
  end

  // Set and reset
  logic async_d;
  logic async_resetn;
  logic async_setn;
  logic async_qn;

  DFFASRHQNx1_ASAP7_75t_R u_async (
      .QN    (async_qn),
      .D     (async_d),
      .RESETN(async_resetn),
      .SETN  (async_setn),
      .CLK   (clk)
  );

  int unsigned errors = 0;

  function automatic void report(input string message);
    errors++;
    $display("ERROR: %s", message);
  endfunction

  task automatic expect_qn(input logic value, input string what);
    #1;
    if (async_qn !== value) report($sformatf("%s: QN is %b, expected %b", what, async_qn, value));
  endtask

  // DFFASRHQNx1 drives QN, so a stage holds the stimulus of some cycle
  // inverted once for every DFFASRHQNx1 up to it.
  function automatic logic inverted(input int unsigned chain, input int unsigned stages);
    logic parity;
    parity = 1'b0;
    for (int unsigned stage = 0; stage < stages; stage++) begin
      if (stage_kind(chain, stage) == StageReset || stage_kind(chain, stage) == StageSet)
        parity = ~parity;
    end
    return parity;
  endfunction

  function automatic string stage_name(input stage_e kind);
    case (kind)
      StagePlain: return "DFFHQx4";
      StageReset: return "DFFASRHQNx1 (RESETN)";
      StageSet: return "DFFASRHQNx1 (SETN)";
      default: return "RTL flop";
    endcase
  endfunction

  logic history[$];
  int unsigned mismatches[NumChains][NumStages][MaxDelay+1];

  initial begin
    async_d = 1'b1;
    async_resetn = 1'b1;
    async_setn = 1'b1;

    // reset of the chains
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    for (int unsigned chain = 0; chain < NumChains; chain++) begin
      for (int unsigned stage = 0; stage < NumStages; stage++) begin
        if (stage_kind(chain, stage) == StageReset && data[chain][stage+1] !== 1'b1)
          report($sformatf("chain %0d stage %0d: QN not high in reset", chain, stage + 1));
        if (stage_kind(chain, stage) == StageSet && data[chain][stage+1] !== 1'b0)
          report($sformatf("chain %0d stage %0d: QN not low in reset", chain, stage + 1));
      end
    end
    rst_n = 1'b1;

    // delay of each stage, sampled between edges
    for (int unsigned cycle = 0; cycle < ChainCycles; cycle++) begin
      @(negedge clk);
      history.push_front(lfsr_q[0]);
      if (cycle < WarmupCycles) continue;
      for (int unsigned chain = 0; chain < NumChains; chain++) begin
        for (int unsigned stage = 0; stage < NumStages; stage++) begin
          for (int unsigned delay = 0; delay <= MaxDelay; delay++) begin
            if (data[chain][stage+1] !== (history[delay] ^ inverted(chain, stage + 1)))
              mismatches[chain][stage][delay]++;
          end
        end
      end
    end

    // a stage has a delay when it matches the stimulus of that cycle every time
    for (int unsigned chain = 0; chain < NumChains; chain++) begin
      for (int unsigned stage = 0; stage < NumStages; stage++) begin
        int unsigned closest;
        string kind;
        closest = 0;
        for (int unsigned delay = 1; delay <= MaxDelay; delay++) begin
          if (mismatches[chain][stage][delay] < mismatches[chain][stage][closest]) closest = delay;
        end
        kind = stage_name(stage_kind(chain, stage));
        if (mismatches[chain][stage][closest] == 0) begin
          $display("chain %0d stage %0d %-20s delay %0d cycles", chain, stage + 1, kind, closest);
        end else begin
          $display(
              "chain %0d stage %0d %-20s no fixed delay, closest %0d cycles (%0d of %0d wrong)",
              chain, stage + 1, kind, closest, mismatches[chain][stage][closest],
              ChainCycles - WarmupCycles);
        end
        if (closest != stage + 1 || mismatches[chain][stage][closest] != 0)
          report($sformatf(
                 "chain %0d stage %0d: not delayed by %0d cycles", chain, stage + 1, stage + 1));
      end
    end

    // set and reset, changed between edges
    @(posedge clk);
    expect_qn(1'b0, "clock edge with D high");
    @(negedge clk);
    async_resetn = 1'b0;
    expect_qn(1'b1, "RESETN low");
    async_setn = 1'b0;
    expect_qn(1'b0, "SETN and RESETN low");
    async_setn = 1'b1;
    expect_qn(1'b1, "SETN released under RESETN");
    @(posedge clk);
    expect_qn(1'b1, "clock edge under RESETN");
    @(negedge clk);
    async_resetn = 1'b1;
    expect_qn(1'b1, "RESETN released");
    @(posedge clk);
    expect_qn(1'b0, "clock edge after RESETN released");
    @(negedge clk);
    async_d = 1'b0;
    async_setn = 1'b0;
    expect_qn(1'b0, "SETN low");
    @(posedge clk);
    expect_qn(1'b0, "clock edge under SETN");
    @(negedge clk);
    async_resetn = 1'b0;
    expect_qn(1'b0, "RESETN and SETN low");
    async_resetn = 1'b1;
    expect_qn(1'b0, "RESETN released under SETN");
    async_setn = 1'b1;
    expect_qn(1'b0, "SETN released");
    @(posedge clk);
    expect_qn(1'b1, "clock edge after SETN released");

`ifndef VERILATOR
    // an unknown RESETN leaves QN unknown until the next clock edge
    @(negedge clk);
    async_d = 1'b1;
    @(posedge clk);
    expect_qn(1'b0, "clock edge with D high");
    @(negedge clk);
    async_resetn = 1'bx;
    expect_qn(1'bx, "RESETN unknown");
    async_resetn = 1'b1;
    expect_qn(1'bx, "RESETN known again");
    @(posedge clk);
    expect_qn(1'b0, "clock edge after RESETN known");
`endif

    if (errors != 0) begin
      $display("NETLIST CELL CHECK FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("NETLIST CELL CHECK PASSED");
    $finish;
  end

endmodule
