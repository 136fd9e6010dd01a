`include "cu_assert.svh"

// Handshake and delivery properties at the ports of the fetch unit
module cu_tb_props
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [DeliverWidth-1:0] deliver_valid,
    input uop_t [DeliverWidth-1:0] deliver_uop,
    input logic deliver_ready,
    input logic be_redirect_valid,
    input logic arvalid,
    input logic arready,
    input axi_ar_t ar,
    input logic rready,
    input logic ptw_req_valid,
    input logic ptw_req_ready,
    input ptw_req_t ptw_req,
    input logic csr_valid,
    input logic csr_ready,
    input logic csr_resp_valid,
    input logic trace_valid,
    input pred_trace_t trace
);

  // valid lanes contiguous from lane 0
  `CU_ASSERT(DeliverContiguous, (deliver_valid & (deliver_valid + 1'b1)) == '0)
  `CU_ASSERT_KNOWN(DeliverValidKnown, deliver_valid)
  `CU_ASSERT_KNOWN(ArValidKnown, arvalid)
  `CU_ASSERT_KNOWN(RReadyKnown, rready)
  `CU_ASSERT_KNOWN(PtwValidKnown, ptw_req_valid)
  `CU_ASSERT_KNOWN(CsrReadyKnown, csr_ready)
  `CU_ASSERT_KNOWN(TraceValidKnown, trace_valid)

  // lanes not taken stay, and may only gain at the top, unless a redirect clears them
  `CU_ASSERT(DeliverHold,
             (|deliver_valid && !deliver_ready && !be_redirect_valid) |=> ((deliver_valid & $past
             (deliver_valid)) == $past(deliver_valid)))

  for (genvar lane = 0; lane < DeliverWidth; lane++) begin : gen_lane
    `CU_ASSERT(DeliverLaneStable,
               (deliver_valid[lane] && !deliver_ready && !be_redirect_valid) |=>
                   (deliver_uop[lane] == $past(
                   deliver_uop[lane]
               )))
    `CU_ASSERT_KNOWN(DeliverUopKnown, deliver_valid[lane] ? deliver_uop[lane] : '0)
  end

  `CU_ASSERT_STABLE_HS(ArStable, arvalid, arready, ar)
  `CU_ASSERT_STABLE_HS(PtwReqStable, ptw_req_valid, ptw_req_ready, ptw_req)

  // one response in the cycle after each accepted access, none otherwise
  `CU_ASSERT(CsrResponds, (csr_valid && csr_ready) |=> csr_resp_valid)
  `CU_ASSERT(CsrNoStrayResponse, csr_resp_valid |-> $past(csr_valid && csr_ready))

  `CU_ASSERT(TraceIndexInRange, trace_valid |-> (32'(trace.ptr.idx) < FtqDepth))

  `CU_COVER(DeliverEightLanes, deliver_ready && deliver_valid == 8'hff)
  `CU_COVER(DeliverStalledFull, !deliver_ready && deliver_valid == 8'hff)
  `CU_COVER(RedirectWhileDelivering, be_redirect_valid && deliver_ready && |deliver_valid)
  `CU_COVER(ArBackpressure, arvalid && !arready)
  `CU_COVER(RStalled, !rready)

endmodule
