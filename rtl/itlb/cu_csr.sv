`include "cu_assert.svh"

// Register unit: satp and PMP shadows, privilege, control register and event
// counters.
// An access is decoded at its handshake and answered from a register in the
// next cycle. The counters add their event's increment every cycle.
module cu_csr
  import cu_pkg::*;
#(
    parameter bit UOP_CACHE_EN = 1'b1,
    parameter bit PREFETCH_EN = 1'b1,
    // up to eight micro-ops are delivered a cycle
    localparam int unsigned EventIncWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic      csr_valid_i,
    output logic      csr_ready_o,
    input  csr_req_t  csr_i,
    output logic      csr_resp_valid_o,
    output csr_resp_t csr_resp_o,

    // privilege from recovery
    input logic  priv_valid_i,
    input priv_e priv_i,

    output satp_t                                       satp_o,
    output priv_e                                       priv_o,
    output ctrl_t                                       ctrl_o,
    output pmp_cfg_t [PmpEntries-1:0]                   pmp_cfg_o,
    output logic     [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr_o,

    input logic [NumEvents-1:0][EventIncWidth-1:0] event_inc_i
);

  localparam int unsigned EventIdxWidth = $clog2(NumEvents);
  localparam int unsigned CtrlUopCacheBit = 0;
  localparam int unsigned CtrlPrefetchBit = 1;
  localparam int unsigned PmpIdxWidth = $clog2(PmpEntries);
  localparam int unsigned PmpCfgBits = $bits(pmp_cfg_t);
  // pmpaddr bits below the 64-byte grain
  localparam int unsigned PmpGrainBits = LineOffsetWidth - 2;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic                                        access;
  logic                                        sel_satp;
  logic                                        sel_ctrl;
  logic                                        sel_event;
  logic  [EventIdxWidth-1:0]                   event_idx;
  logic                                        write_satp;
  logic                                        write_ctrl;
  satp_t                                       satp_wdata;
  logic                                        satp_mode_legal;
  logic                                        sel_pmpcfg;
  logic                                        sel_pmpaddr;
  logic                                        pmpcfg_upper;
  logic  [  PmpIdxWidth-1:0]                   pmp_idx;
  logic                                        write_pmpcfg;
  logic                                        write_pmpaddr;

  satp_t                                       satp_q;
  satp_t                                       satp_d;
  ctrl_t                                       ctrl_q;
  ctrl_t                                       ctrl_d;
  priv_e                                       priv_q;
  logic                                        ready_q;
  logic  [    NumEvents-1:0][CounterWidth-1:0] counter_q;

  // Ready comes from a flop and never from rst_ni itself. The reset net is
  // unbuffered until placement, so it must stay out of the port's paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign csr_ready_o = ready_q;
  assign access = csr_valid_i && csr_ready_o;

  assign sel_satp = (csr_i.addr == CsrSatp);
  assign sel_ctrl = (csr_i.addr == CsrCtrl);
  assign sel_event = (csr_i.addr[CsrAddrWidth-1:EventIdxWidth] ==
                      CsrEventBase[CsrAddrWidth-1:EventIdxWidth]);
  assign event_idx = csr_i.addr[EventIdxWidth-1:0];

  // RV64 has only the even pmpcfg registers
  assign sel_pmpcfg = (csr_i.addr == CsrPmpcfg0) || (csr_i.addr == CsrPmpcfg2);
  assign pmpcfg_upper = (csr_i.addr == CsrPmpcfg2);
  assign sel_pmpaddr = (csr_i.addr[CsrAddrWidth-1:PmpIdxWidth] ==
                        CsrPmpaddrBase[CsrAddrWidth-1:PmpIdxWidth]);
  assign pmp_idx = csr_i.addr[PmpIdxWidth-1:0];

  assign write_satp = access && csr_i.write && sel_satp;
  assign write_ctrl = access && csr_i.write && sel_ctrl;
  assign write_pmpcfg = access && csr_i.write && sel_pmpcfg;
  assign write_pmpaddr = access && csr_i.write && sel_pmpaddr;

  assign satp_wdata = satp_t'(csr_i.wdata);
  assign satp_mode_legal = (satp_wdata.mode == SatpBare) || (satp_wdata.mode == SatpSv39) ||
                           (satp_wdata.mode == SatpSv48);

  // ---------------------------------------------------------------------------
  // satp, cuctrl and privilege
  // ---------------------------------------------------------------------------
  // an unsupported MODE keeps the old one while ASID and PPN are written
  always_comb begin
    satp_d = satp_q;
    if (write_satp) begin
      satp_d.asid = satp_wdata.asid;
      satp_d.ppn  = satp_wdata.ppn;
      if (satp_mode_legal) begin
        satp_d.mode = satp_wdata.mode;
      end
    end
  end

  // a bit whose unit is not built stays zero
  always_comb begin
    ctrl_d = ctrl_q;
    if (write_ctrl) begin
      ctrl_d.uop_cache_en = UOP_CACHE_EN && csr_i.wdata[CtrlUopCacheBit];
      ctrl_d.prefetch_en  = PREFETCH_EN && csr_i.wdata[CtrlPrefetchBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satp_q.mode         <= SatpBare;
      satp_q.asid         <= '0;
      satp_q.ppn          <= '0;
      ctrl_q.uop_cache_en <= UOP_CACHE_EN;
      ctrl_q.prefetch_en  <= PREFETCH_EN;
      priv_q              <= PrivM;
    end else begin
      satp_q <= satp_d;
      ctrl_q <= ctrl_d;
      if (priv_valid_i) begin
        priv_q <= priv_i;
      end
    end
  end

  assign satp_o = satp_q;
  assign priv_o = priv_q;
  assign ctrl_o = ctrl_q;

  // ---------------------------------------------------------------------------
  // PMP
  // ---------------------------------------------------------------------------
  pmp_cfg_t [PmpEntries-1:0]                   pmp_cfg_q;
  pmp_cfg_t [PmpEntries-1:0]                   pmp_cfg_d;
  logic     [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr_q;
  logic     [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr_d;
  logic     [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr_view;
  logic     [PmpEntries-1:0]                   pmp_addr_locked;

  // A locked TOR entry also locks the address below it, its base.
  always_comb begin
    for (int e = 0; e < PmpEntries; e++) begin
      pmp_addr_locked[e] = pmp_cfg_q[e].lock;
      if ((e + 1 < PmpEntries) && pmp_cfg_q[(e+1)%PmpEntries].lock &&
          (pmp_cfg_q[(e+1)%PmpEntries].mode == PmpTor)) begin
        pmp_addr_locked[e] = 1'b1;
      end
    end
  end

  // Locked entries ignore writes and the reserved bits stay zero. NA4 cannot
  // be selected at a 64-byte grain, so it is stored as OFF.
  always_comb begin
    pmp_cfg_d  = pmp_cfg_q;
    pmp_addr_d = pmp_addr_q;
    for (int e = 0; e < PmpEntries; e++) begin
      if (write_pmpcfg && (pmpcfg_upper == (e >= PmpCfgPerReg)) && !pmp_cfg_q[e].lock) begin
        pmp_cfg_d[e] = pmp_cfg_t'(csr_i.wdata[(e%PmpCfgPerReg)*PmpCfgBits+:PmpCfgBits]);
        pmp_cfg_d[e].reserved = '0;
        if (pmp_cfg_d[e].mode == PmpNa4) begin
          pmp_cfg_d[e].mode = PmpOff;
        end
      end
      if (write_pmpaddr && (pmp_idx == PmpIdxWidth'(e)) && !pmp_addr_locked[e]) begin
        pmp_addr_d[e] = csr_i.wdata[PmpAddrWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_cfg_q  <= '0;
      pmp_addr_q <= '0;
    end else begin
      pmp_cfg_q  <= pmp_cfg_d;
      pmp_addr_q <= pmp_addr_d;
    end
  end

  // Every written bit is kept. Reads and the check both see the address at the
  // grain, with bits 2:0 set for NAPOT and bits 3:0 clear for OFF and TOR, so a
  // region read back is exactly the region checked.
  always_comb begin
    for (int e = 0; e < PmpEntries; e++) begin
      pmp_addr_view[e] = pmp_addr_q[e];
      if (pmp_cfg_q[e].mode == PmpNapot) begin
        pmp_addr_view[e][PmpGrainBits-2:0] = '1;
      end else begin
        pmp_addr_view[e][PmpGrainBits-1:0] = '0;
      end
    end
  end

  assign pmp_cfg_o  = pmp_cfg_q;
  assign pmp_addr_o = pmp_addr_view;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int e = 0; e < NumEvents; e++) begin
        counter_q[e] <= counter_q[e] + CounterWidth'(event_inc_i[e]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic      resp_valid_q;
  csr_resp_t resp_d;
  csr_resp_t resp_q;

  // writes answer with zero data, and a write to a counter is refused
  always_comb begin
    resp_d.rdata = '0;
    resp_d.error = 1'b0;
    if (sel_satp) begin
      resp_d.rdata = csr_i.write ? '0 : Xlen'(satp_q);
    end else if (sel_ctrl) begin
      if (!csr_i.write) begin
        resp_d.rdata[CtrlUopCacheBit] = ctrl_q.uop_cache_en;
        resp_d.rdata[CtrlPrefetchBit] = ctrl_q.prefetch_en;
      end
    end else if (sel_pmpcfg) begin
      if (!csr_i.write) begin
        resp_d.rdata = pmpcfg_upper ? Xlen'(pmp_cfg_q[PmpEntries-1:PmpCfgPerReg]) :
                                      Xlen'(pmp_cfg_q[PmpCfgPerReg-1:0]);
      end
    end else if (sel_pmpaddr) begin
      if (!csr_i.write) begin
        resp_d.rdata = Xlen'(pmp_addr_view[pmp_idx]);
      end
    end else if (sel_event) begin
      if (csr_i.write) begin
        resp_d.error = 1'b1;
      end else begin
        resp_d.rdata = counter_q[event_idx];
      end
    end else begin
      resp_d.error = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= access;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access) begin
      resp_q <= resp_d;
    end
  end

  assign csr_resp_valid_o = resp_valid_q;
  assign csr_resp_o = resp_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_STABLE_HS(CsrReqStable, csr_valid_i, csr_ready_o, csr_i)
  `CU_ASSERT(RespFollowsAccess, csr_resp_valid_o == $past(access))
  `CU_ASSERT(SatpModeLegal, satp_q.mode inside {SatpBare, SatpSv39, SatpSv48})
  `CU_ASSERT(CtrlAbsentZero,
             (UOP_CACHE_EN || !ctrl_q.uop_cache_en) && (PREFETCH_EN || !ctrl_q.prefetch_en))
  `CU_ASSERT(PrivLegal, priv_q inside {PrivU, PrivS, PrivM})
  `CU_ASSERT_KNOWN(ReqValidKnown, csr_valid_i)
  `CU_ASSERT(ReqKnown, csr_valid_i |-> !$isunknown(csr_i))
  `CU_ASSERT(RespKnown, csr_resp_valid_o |-> !$isunknown(csr_resp_o))
  `CU_ASSERT(PrivInKnown, priv_valid_i |-> !$isunknown(priv_i))

  `CU_COVER(CoverSatpWrite, write_satp)
  `CU_COVER(CoverIllegalMode, write_satp && !satp_mode_legal)
  `CU_COVER(CoverCounterWrite, access && csr_i.write && sel_event)
  `CU_COVER(CoverLockedCfgWrite, write_pmpcfg && (|(pmp_cfg_q &{PmpEntries{8'h80}})))
  `CU_COVER(CoverLockedAddrWrite, write_pmpaddr && pmp_addr_locked[pmp_idx])
  `CU_COVER(CoverNa4Write, write_pmpcfg && (csr_i.wdata[PmpCfgBits-1:0] ==? 8'b???1_0???))

  for (genvar e = 0; e < PmpEntries; e++) begin : gen_pmp_asserts
    `CU_ASSERT(PmpReservedZero, pmp_cfg_q[e].reserved == '0)
    `CU_ASSERT(PmpNeverNa4, pmp_cfg_q[e].mode != PmpNa4)
    `CU_ASSERT(PmpLockHolds, pmp_cfg_q[e].lock |=> (pmp_cfg_q[e] == $past(pmp_cfg_q[e])))
    `CU_ASSERT(PmpAddrLockHolds, pmp_addr_locked[e] |=> (pmp_addr_q[e] == $past(pmp_addr_q[e])))
  end

endmodule
