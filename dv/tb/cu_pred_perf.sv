// Prediction cycles lost to training writes, reported with +perf_train
module cu_pred_perf (
    input logic clk_i,
    input logic rst_ni,
    input logic p1_valid_q,
    input logic p1_idle,
    input logic p1_fire,
    input logic grant,
    input logic tage_wr_valid_o
);

  bit enabled;
  longint unsigned cycles = 0, ready = 0, stolen = 0, fired = 0, grants = 0, tage_writes = 0;

  initial enabled = $test$plusargs("perf_train");

  // P1 holds a block and nothing but the update buffer could hold it
  always @(posedge clk_i) begin
    if (enabled && rst_ni) begin
      cycles++;
      if (p1_valid_q && !p1_idle) ready++;
      if (p1_valid_q && !p1_idle && grant) stolen++;
      if (p1_fire) fired++;
      if (grant) grants++;
      if (tage_wr_valid_o) tage_writes++;
    end
  end

  final begin
    if (enabled && ready > 0)
      $display(
          "prediction under training: %0d cycles, %0d with P1 free to move, %0d of them taken by a training write (%0.2f%%), %0d blocks fired (%0.3f per free cycle), %0d write grants, %0d direction writes",
          cycles,
          ready,
          stolen,
          100.0 * real'(stolen) / real'(ready),
          fired,
          real'(fired) / real'(ready),
          grants,
          tage_writes
      );
  end

endmodule

bind cu_pred cu_pred_perf u_perf (.*);
