`include "cu_assert.svh"

// Physical memory protection check of one 64-byte line for instruction fetch.
// The register unit hands over entries legalized at the line grain, so none
// is NA4 and a NAPOT region covers at least a line. TOR bounds use pmpaddr
// bits 53:4. The lowest-numbered matching entry decides, as the privileged
// architecture says, so a line is always wholly allowed or wholly denied.
module cu_pmp
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pmp_cfg_t [PmpEntries-1:0]                   cfg_i,
    input logic     [PmpEntries-1:0][PmpAddrWidth-1:0] addr_i,
    input priv_e                                       priv_i,

    input  logic [LineAddrWidth-1:0] line_i,
    output logic                     deny_o
);

  // pmpaddr bits below the line grain
  localparam int unsigned GrainBits = LineOffsetWidth - 2;
  localparam int unsigned BoundWidth = PmpAddrWidth - GrainBits;

  typedef logic [BoundWidth-1:0] bound_t;

  bound_t                  line;
  bound_t [PmpEntries-1:0] bound;
  logic   [PmpEntries-1:0] below;
  logic   [PmpEntries-1:0] match;

  assign line = BoundWidth'(line_i);

  for (genvar i = 0; i < PmpEntries; i++) begin : gen_entry
    logic   [PmpAddrWidth-1:0] napot_mask;
    bound_t                    care;
    logic                      above_base;

    assign bound[i] = addr_i[i][PmpAddrWidth-1:GrainBits];
    assign below[i] = line < bound[i];

    // a TOR region starts at the previous entry's address, or at zero for entry 0
    if (i == 0) begin : gen_base_zero
      assign above_base = 1'b1;
    end else begin : gen_base_prev
      assign above_base = !below[i-1];
    end

    // the trailing ones of pmpaddr and the zero above them are don't-care bits
    assign napot_mask[0] = 1'b1;
    for (genvar b = 1; b < PmpAddrWidth; b++) begin : gen_mask
      assign napot_mask[b] = napot_mask[b-1] && addr_i[i][b-1];
    end

    assign care = ~napot_mask[PmpAddrWidth-1:GrainBits];

    always_comb begin
      unique case (cfg_i[i].mode)
        PmpTor:   match[i] = below[i] && above_base;
        PmpNapot: match[i] = ((line ^ bound[i]) & care) == '0;
        default:  match[i] = 1'b0;
      endcase
    end
  end

  // Priority by entry number
  logic winner_lock;
  logic winner_exec;
  logic any_match;

  always_comb begin
    winner_lock = 1'b0;
    winner_exec = 1'b0;
    for (int i = PmpEntries - 1; i >= 0; i--) begin
      if (match[i]) begin
        winner_lock = cfg_i[i].lock;
        winner_exec = cfg_i[i].x;
      end
    end
    any_match = |match;
  end

  // M mode is held only by locked entries and passes where nothing matches.
  always_comb begin
    if (!any_match) begin
      deny_o = (priv_i != PrivM);
    end else if ((priv_i == PrivM) && !winner_lock) begin
      deny_o = 1'b0;
    end else begin
      deny_o = !winner_exec;
    end
  end

  `CU_ASSERT(PrivKnown, !$isunknown(priv_i))
  `CU_ASSERT(DenyKnown, !$isunknown(line_i) |-> !$isunknown(deny_o))
  `CU_COVER(CoverNoMatchDeny, !any_match && deny_o)
  `CU_COVER(CoverLockedDenyInM, (priv_i == PrivM) && deny_o)

  for (genvar i = 0; i < PmpEntries; i++) begin : gen_entry_asserts
    `CU_ASSERT(NeverNa4, cfg_i[i].mode != PmpNa4)
  end

endmodule
