`include "cu_assert.svh"

// Fill unit of the micro-op cache. The collector turns the decoders' micro-ops
// of cacheable slow-path blocks into windows of contiguous instructions, and the
// writer merges each window into the lines its row already holds. A fence.i or
// a disabled cache drops everything pending.
module cu_uc_fill
  import cu_pkg::*;
  import cu_uc_pkg::*;
  import cu_uc_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,

    input logic     pd_fill_valid_i,
    input pd_fill_t pd_fill_i,

    input logic        [DecodeWriteWidth-1:0] uop_wr_valid_i,
    input uopq_write_t [DecodeWriteWidth-1:0] uop_wr_i,

    input logic    [FillKills-1:0]                     kill_valid_i,
    input logic    [FillKills-1:0][IcacheSetWidth-1:0] kill_set_i,
    input logic    [FillKills-1:0][IcacheWayWidth-1:0] kill_way_i,
    input logic                                        fencei_i,
    input squash_t                                     squash_i,

    output logic        tag_req_valid_o,
    output uc_index_t   tag_req_o,
    input  logic        tag_req_ready_i,
    input  logic        tag_rsp_valid_i,
    input  uc_tag_rsp_t tag_rsp_i,

    output logic    inv_valid_o,
    output uc_inv_t inv_o,

    output logic        wr_valid_o,
    output uc_fill_wr_t wr_o,
    input  logic        wr_ready_i,

    input uc_touch_t [UcBanks-1:0] touch_i
);

  logic         flush;
  logic         window_valid;
  fill_window_t window;
  logic         window_pop;
  logic         hold_valid;
  ring_ptr_t    hold_ptr;
  ring_ptr_t    read_ptr;
  uc_line_t     read_line;
  uc_index_t    lru_index;
  lru_age_t     lru_age;
  logic         lru_write_valid;

  // A back-end redirect only drops the records and lanes of squashed blocks, like
  // any squash. What was collected before it is a correct decode of bytes that
  // are still in the instruction cache (kills drop the rest), and a loop whose
  // back edge mispredicts on every pass would otherwise never be written.
  assign flush = !enable_i || fencei_i;

  cu_uc_fill_collect u_collect (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .squash_i       (squash_i),
      .pd_fill_valid_i(pd_fill_valid_i),
      .pd_fill_i      (pd_fill_i),
      .uop_wr_valid_i (uop_wr_valid_i),
      .uop_wr_i       (uop_wr_i),
      .kill_valid_i   (kill_valid_i),
      .kill_set_i     (kill_set_i),
      .kill_way_i     (kill_way_i),
      .window_valid_o (window_valid),
      .window_o       (window),
      .window_pop_i   (window_pop),
      .hold_valid_i   (hold_valid),
      .hold_ptr_i     (hold_ptr),
      .read_ptr_i     (read_ptr),
      .read_line_o    (read_line)
  );

  cu_uc_fill_write u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .kill_valid_i     (kill_valid_i),
      .kill_set_i       (kill_set_i),
      .kill_way_i       (kill_way_i),
      .window_valid_i   (window_valid),
      .window_i         (window),
      .window_pop_o     (window_pop),
      .hold_valid_o     (hold_valid),
      .hold_ptr_o       (hold_ptr),
      .read_ptr_o       (read_ptr),
      .read_line_i      (read_line),
      .tag_req_valid_o  (tag_req_valid_o),
      .tag_req_o        (tag_req_o),
      .tag_req_ready_i  (tag_req_ready_i),
      .tag_rsp_valid_i  (tag_rsp_valid_i),
      .tag_rsp_i        (tag_rsp_i),
      .inv_valid_o      (inv_valid_o),
      .inv_o            (inv_o),
      .wr_valid_o       (wr_valid_o),
      .wr_o             (wr_o),
      .wr_ready_i       (wr_ready_i),
      .lru_index_o      (lru_index),
      .lru_age_i        (lru_age),
      .lru_write_valid_o(lru_write_valid)
  );

  cu_uc_fill_lru u_lru (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .touch_i      (touch_i),
      .write_valid_i(lru_write_valid),
      .write_index_i(wr_o.index),
      .write_way_i  (wr_o.way),
      .read_index_i (lru_index),
      .read_age_o   (lru_age)
  );

  `CU_ASSERT_KNOWN(EnableKnown, enable_i)
  `CU_ASSERT_KNOWN(FenceiKnown, fencei_i)
  `CU_ASSERT_KNOWN(SquashKnown, squash_i.valid)
  `CU_ASSERT(NoWriteWhileFlushed, flush |=> !wr_valid_o && !inv_valid_o)
  `CU_ASSERT(WriteWithinOneRow, !(inv_valid_o && wr_valid_o) || inv_o.index == wr_o.index)

endmodule
