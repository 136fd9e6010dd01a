// Top of the fetch unit testbench
module cu_tb_top
  import cu_pkg::*;
  import cu_tb_pkg::*;
#(
    parameter bit UOP_CACHE_EN = 1'b1,
    parameter bit PREFETCH_EN  = 1'b1,
    parameter bit INDIRECT_EN  = 1'b1
);



  logic clk;
  cu_tb_if tb_if (.clk(clk));

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cu_ifu #(
      .UOP_CACHE_EN(UOP_CACHE_EN),
      .PREFETCH_EN (PREFETCH_EN),
      .INDIRECT_EN (INDIRECT_EN)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (tb_if.rst_n),
      .reset_pc_i         (tb_if.reset_pc),
      .deliver_valid_o    (tb_if.deliver_valid),
      .deliver_uop_o      (tb_if.deliver_uop),
      .deliver_ready_i    (tb_if.deliver_ready),
      .be_redirect_valid_i(tb_if.be_redirect_valid),
      .be_redirect_i      (tb_if.be_redirect),
      .commit_valid_i     (tb_if.commit_valid),
      .commit_i           (tb_if.commit),
      .m_axi_arvalid_o    (tb_if.arvalid),
      .m_axi_arready_i    (tb_if.arready),
      .m_axi_ar_o         (tb_if.ar),
      .m_axi_rvalid_i     (tb_if.rvalid),
      .m_axi_rready_o     (tb_if.rready),
      .m_axi_r_i          (tb_if.r),
      .inval_valid_i      (tb_if.inval_valid),
      .inval_ready_o      (tb_if.inval_ready),
      .inval_addr_i       (tb_if.inval_addr),
      .ptw_req_valid_o    (tb_if.ptw_req_valid),
      .ptw_req_ready_i    (tb_if.ptw_req_ready),
      .ptw_req_o          (tb_if.ptw_req),
      .ptw_resp_valid_i   (tb_if.ptw_resp_valid),
      .ptw_resp_i         (tb_if.ptw_resp),
      .csr_valid_i        (tb_if.csr_valid),
      .csr_ready_o        (tb_if.csr_ready),
      .csr_i              (tb_if.csr),
      .csr_resp_valid_o   (tb_if.csr_resp_valid),
      .csr_resp_o         (tb_if.csr_resp),
      .trace_valid_o      (tb_if.trace_valid),
      .trace_o            (tb_if.trace)
  );

  cu_tb_props props (
      .clk_i            (clk),
      .rst_ni           (tb_if.rst_n),
      .deliver_valid    (tb_if.deliver_valid),
      .deliver_uop      (tb_if.deliver_uop),
      .deliver_ready    (tb_if.deliver_ready),
      .be_redirect_valid(tb_if.be_redirect_valid),
      .arvalid          (tb_if.arvalid),
      .arready          (tb_if.arready),
      .ar               (tb_if.ar),
      .rready           (tb_if.rready),
      .ptw_req_valid    (tb_if.ptw_req_valid),
      .ptw_req_ready    (tb_if.ptw_req_ready),
      .ptw_req          (tb_if.ptw_req),
      .csr_valid        (tb_if.csr_valid),
      .csr_ready        (tb_if.csr_ready),
      .csr_resp_valid   (tb_if.csr_resp_valid),
      .trace_valid      (tb_if.trace_valid),
      .trace            (tb_if.trace)
  );

  initial begin
    cu_env env;
    // reset falls at 1 ns, unless the test holds it low from time zero
    if ($test$plusargs("reset_no_edge")) begin
      tb_if.rst_n = 1'b0;
    end else begin
      tb_if.rst_n = 1'b1;
      #1 tb_if.rst_n = 1'b0;
    end
    tb_if.reset_pc = '0;
    env = new(tb_if);
    env.build(UOP_CACHE_EN, PREFETCH_EN);
    env.drive_idle();
    env.run();
    if (env.total_errors() != 0 || !env.backend.done) $fatal(1, "test failed");
    $finish;
  end

endmodule
