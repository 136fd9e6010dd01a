// Simulation model of the ASAP7 DFFASRHQNx1_ASAP7_75t_R flop, written from its Liberty function
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  // Both controls are active low and SETN wins when both are low, so QN is
  // low then. An unknown control makes QN unknown, as in the cell.
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (SETN === 1'b0) QN <= 1'b0;
    else if (RESETN === 1'b0) QN <= SETN === 1'b1 ? 1'b1 : 1'bx;
    else if (SETN !== 1'b1 || RESETN !== 1'b1) QN <= 1'bx;
    else QN <= ~D;
  end

  // Releasing SETN while RESETN is still low hands the flop to the reset.
  // The process above only wakes on falling controls, so it misses this.
  always @(posedge SETN) begin
    if (RESETN !== 1'b1) QN <= RESETN === 1'b0 && SETN === 1'b1 ? 1'b1 : 1'bx;
  end

endmodule
