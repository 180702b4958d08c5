// ============================================================================
// dsl_tx_pack_rot.v : message stream rotator of one virtual channel
// ============================================================================

module dsl_tx_pack_rot #(
    parameter STREAM_W = 2432,
    parameter MAX_POS  = 13,
    parameter SLOTS    = 2,
    // Derived, keep the default
    parameter PLACED_W = STREAM_W + MAX_POS * 64
) (
    input  wire                      start,
    input  wire                      slot,
    input  wire [               3:0] pos,
    input  wire [SLOTS*STREAM_W-1:0] slots,
    output wire [      PLACED_W-1:0] placed
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Stream of the started slot, zero past its message
  wire [STREAM_W-1:0] stream;

  generate
    if (SLOTS == 2) begin : g_two
      assign stream = !start ? {STREAM_W{1'b0}} :
          slot ? slots[STREAM_W+:STREAM_W] : slots[STREAM_W-1:0];
    end else begin : g_one
      // A single slot, the select is unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_slot = slot;
      /* verilator lint_on UNUSEDSIGNAL */
      assign stream = start ? slots : {STREAM_W{1'b0}};
    end
  endgenerate

  // Shift by whole quanta to the start position
  wire [QPOS_W+5:0] shift;

  assign shift  = {pos, 6'd0};
  assign placed = {{(PLACED_W - STREAM_W) {1'b0}}, stream} << shift;

endmodule
