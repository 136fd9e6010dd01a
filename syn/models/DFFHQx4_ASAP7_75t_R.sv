// Simulation model of the ASAP7 DFFHQx4_ASAP7_75t_R flop, written from its Liberty function
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
