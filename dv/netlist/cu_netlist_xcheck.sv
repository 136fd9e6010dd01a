`timescale 1ns / 10ps

// Reset of the synthesized netlist from an unknown power-up state. Every flop
// and macro starts at X, the inputs sit idle, and the control outputs must be
// low in reset after the first clock edge and known on every cycle after it.
module cu_netlist_xcheck
  import cu_pkg::*;
;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned DefaultCycles = 200;
  localparam int unsigned NumControl = 8;
  localparam int unsigned MaxReports = 20;
  localparam logic [VaddrWidth-1:0] ResetPc = VaddrWidth'(64'h8000_0000);

  logic clk;
  logic rst_n;

  logic [DeliverWidth-1:0] deliver_valid;
  uop_t [DeliverWidth-1:0] deliver_uop;
  logic deliver_ready;
  logic be_redirect_valid;
  redirect_t be_redirect;
  logic commit_valid;
  commit_t commit;
  logic arvalid;
  logic arready;
  axi_ar_t ar;
  logic rvalid;
  logic rready;
  axi_r_t r;
  logic inval_valid;
  logic inval_ready;
  logic [PaddrWidth-1:0] inval_addr;
  logic ptw_req_valid;
  logic ptw_req_ready;
  ptw_req_t ptw_req;
  logic ptw_resp_valid;
  ptw_resp_t ptw_resp;
  logic csr_valid;
  logic csr_ready;
  csr_req_t csr;
  logic csr_resp_valid;
  csr_resp_t csr_resp;
  logic trace_valid;
  pred_trace_t trace;

  cu_ifu dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .reset_pc_i         (ResetPc),
      .deliver_valid_o    (deliver_valid),
      .deliver_uop_o      (deliver_uop),
      .deliver_ready_i    (deliver_ready),
      .be_redirect_valid_i(be_redirect_valid),
      .be_redirect_i      (be_redirect),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .m_axi_arvalid_o    (arvalid),
      .m_axi_arready_i    (arready),
      .m_axi_ar_o         (ar),
      .m_axi_rvalid_i     (rvalid),
      .m_axi_rready_o     (rready),
      .m_axi_r_i          (r),
      .inval_valid_i      (inval_valid),
      .inval_ready_o      (inval_ready),
      .inval_addr_i       (inval_addr),
      .ptw_req_valid_o    (ptw_req_valid),
      .ptw_req_ready_i    (ptw_req_ready),
      .ptw_req_o          (ptw_req),
      .ptw_resp_valid_i   (ptw_resp_valid),
      .ptw_resp_i         (ptw_resp),
      .csr_valid_i        (csr_valid),
      .csr_ready_o        (csr_ready),
      .csr_i              (csr),
      .csr_resp_valid_o   (csr_resp_valid),
      .csr_resp_o         (csr_resp),
      .trace_valid_o      (trace_valid),
      .trace_o            (trace)
  );

  // Idle inputs
  // The back end and both request channels are ready, so the unit starts
  // fetching from the reset address and its requests stay outstanding.
  assign deliver_ready = 1'b1;
  assign be_redirect_valid = 1'b0;
  assign be_redirect = '0;
  assign commit_valid = 1'b0;
  assign commit = '0;
  assign arready = 1'b1;
  assign rvalid = 1'b0;
  assign r = '0;
  assign inval_valid = 1'b0;
  assign inval_addr = '0;
  assign ptw_req_ready = 1'b1;
  assign ptw_resp_valid = 1'b0;
  assign ptw_resp = '0;
  assign csr_valid = 1'b0;
  assign csr = '0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned payload_x_idle = 0;
  int unsigned bad_cycles[NumControl];

  function automatic string control_name(input int unsigned index);
    case (index)
      0: return "deliver_valid_o";
      1: return "m_axi_arvalid_o";
      2: return "m_axi_rready_o";
      3: return "inval_ready_o";
      4: return "ptw_req_valid_o";
      5: return "csr_ready_o";
      6: return "csr_resp_valid_o";
      default: return "trace_valid_o";
    endcase
  endfunction

  function automatic bit control_bad(input int unsigned index, input bit must_be_low);
    logic [DeliverWidth-1:0] value;
    case (index)
      0: value = deliver_valid;
      1: value = DeliverWidth'(arvalid);
      2: value = DeliverWidth'(rready);
      3: value = DeliverWidth'(inval_ready);
      4: value = DeliverWidth'(ptw_req_valid);
      5: value = DeliverWidth'(csr_ready);
      6: value = DeliverWidth'(csr_resp_valid);
      default: value = DeliverWidth'(trace_valid);
    endcase
    return $isunknown(value) || (must_be_low && value != '0);
  endfunction

  function automatic void report(input string message);
    errors++;
    if (errors <= MaxReports) $display("ERROR: %s", message);
  endfunction

  // Control outputs, each a valid or a ready of the port list
  function automatic void check_control(input string phase, input int cycle, input bit must_be_low);
    string bad;
    bad = "";
    for (int unsigned index = 0; index < NumControl; index++) begin
      if (control_bad(index, must_be_low)) begin
        bad = {bad, " ", control_name(index)};
        bad_cycles[index]++;
      end
    end
    if (bad != "") begin
      if (must_be_low) report($sformatf("%s cycle %0d: not low:%s", phase, cycle, bad));
      else report($sformatf("%s cycle %0d: unknown:%s", phase, cycle, bad));
    end
  endfunction

  // Payloads under a high valid
  function automatic void check_payload(input int cycle);
    string bad;
    bit idle_x;
    bad = "";
    for (int lane = 0; lane < DeliverWidth; lane++) begin
      if (deliver_valid[lane] === 1'b1 && $isunknown(deliver_uop[lane]))
        bad = {bad, $sformatf(" deliver_uop_o[%0d]", lane)};
    end
    if (arvalid === 1'b1 && $isunknown(ar)) bad = {bad, " m_axi_ar_o"};
    if (ptw_req_valid === 1'b1 && $isunknown(ptw_req)) bad = {bad, " ptw_req_o"};
    if (csr_resp_valid === 1'b1 && $isunknown(csr_resp)) bad = {bad, " csr_resp_o"};
    if (trace_valid === 1'b1 && $isunknown(trace)) bad = {bad, " trace_o"};
    if (bad != "")
      report($sformatf("after reset cycle %0d: unknown under a high valid:%s", cycle, bad));
    idle_x = arvalid === 1'b0 && $isunknown(ar);
    idle_x |= ptw_req_valid === 1'b0 && $isunknown(ptw_req);
    idle_x |= trace_valid === 1'b0 && $isunknown(trace);
    if (idle_x) payload_x_idle++;
  endfunction

  // The ready outputs of the spec's table must be high in cycle 1
  function automatic void check_first_ready();
    string bad;
    bad = "";
    if (csr_ready !== 1'b1) bad = {bad, " csr_ready_o"};
    if (inval_ready !== 1'b1) bad = {bad, " inval_ready_o"};
    if (rready !== 1'b1) bad = {bad, " m_axi_rready_o"};
    if (bad != "") report($sformatf("after reset cycle 1: not high:%s", bad));
  endfunction

  int unsigned cycles;
  int unsigned activity;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DefaultCycles;

    // reset low from power-up, released between two edges
    rst_n = 1'b0;
    @(posedge clk);
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_control("in reset", cycle, 1'b1);
    end
    rst_n = 1'b1;

    // cycle n ends at the n+1th rising edge after release
    activity = 0;
    for (int cycle = 0; cycle < int'(cycles); cycle++) begin
      if (cycle == 0) #1;
      else @(negedge clk);
      check_control("after reset", cycle, 1'b0);
      check_payload(cycle);
      if (cycle == 1) check_first_ready();
      if (arvalid === 1'b1 || |deliver_valid === 1'b1 || trace_valid === 1'b1) activity++;
    end

    $display("cycles checked after reset: %0d, cycles with a request, delivery or trace: %0d",
             cycles, activity);
    $display("cycles with an unknown payload under a low valid (allowed): %0d", payload_x_idle);
    for (int unsigned index = 0; index < NumControl; index++) begin
      if (bad_cycles[index] != 0)
        $display("%s failed in %0d cycles", control_name(index), bad_cycles[index]);
    end
    if (errors != 0) begin
      $display("NETLIST X CHECK FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("NETLIST X CHECK PASSED");
    $finish;
  end

endmodule
