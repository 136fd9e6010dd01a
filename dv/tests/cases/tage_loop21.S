# Inner loop of 21 trips at 0x80b0002a inside an outer loop at 0x80b00022
  .set trips, 21
  .include "tage_loop_far.inc"
