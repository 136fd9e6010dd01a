// Signals of the fetch unit as the testbench agents see them
interface cu_tb_if
  import cu_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic [VaddrWidth-1:0] reset_pc;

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

endinterface
