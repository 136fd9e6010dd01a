`include "cu_assert.svh"

// Direction predictor: the bimodal base and the speculative history that the
// tagged TAGE tables will index with. The history keeps the checkpoint of the
// block in P1 and is moved by restarts, P3 repairs and the P1 guess, in that
// order of priority. The bimodal counters are read at P1 and handed out at P3.
module cu_tage
  import cu_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset synchronously in their disable clause,
    // which Verilator reports against the asynchronous flops.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                  p1_valid_i,
    input logic [VaddrWidth-1:0] p1_pc_i,
    input logic                  p1_fire_i,
    input logic                  p2_fire_i,
    input logic                  flush_i,

    input logic      spec_valid_i,
    input hist_upd_t spec_i,

    input logic       repair_valid_i,
    input hist_ckpt_t repair_ckpt_i,
    input hist_upd_t  repair_upd_i,

    input logic       restart_valid_i,
    input hist_ckpt_t restart_ckpt_i,
    input hist_upd_t  restart_upd_i,

    output hist_ckpt_t ckpt_o,

    output logic [NumSlots-1:0]               p3_taken_o,
    output logic [NumSlots-1:0][CtrWidth-1:0] p3_ctr_o,

    input  train_t chk_i,
    output logic   chk_change_o,
    input  logic   wr_valid_i,
    input  train_t wr_i
);

  cu_ghist u_ghist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .spec_valid_i   (spec_valid_i),
      .spec_i         (spec_i),
      .repair_valid_i (repair_valid_i),
      .repair_ckpt_i  (repair_ckpt_i),
      .repair_upd_i   (repair_upd_i),
      .restart_valid_i(restart_valid_i),
      .restart_ckpt_i (restart_ckpt_i),
      .restart_upd_i  (restart_upd_i),
      .ckpt_o         (ckpt_o)
  );

  cu_bim u_bim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .p1_valid_i  (p1_valid_i),
      .p1_pc_i     (p1_pc_i),
      .p1_fire_i   (p1_fire_i),
      .p2_fire_i   (p2_fire_i),
      .flush_i     (flush_i),
      .p3_taken_o  (p3_taken_o),
      .p3_ctr_o    (p3_ctr_o),
      .chk_i       (chk_i),
      .chk_change_o(chk_change_o),
      .wr_valid_i  (wr_valid_i),
      .wr_i        (wr_i)
  );

  // The history moves with the P1 block, so the P1 guess and the bimodal
  // read fire together.
  `CU_ASSERT(SpecWithP1Fire, spec_valid_i |-> p1_fire_i)
  `CU_ASSERT_KNOWN(P1ValidKnown, p1_valid_i)

endmodule
