// ============================================================================
// dsl_tx_pack_rot.v : message stream rotator of one virtual channel
// ============================================================================

module dsl_tx_pack_rot #(
    parameter STREAM_W = 2432,
    parameter MAX_POS  = 13,
    parameter SLOTS    = 2,
    // Stream bits from KEEP_LSB up are cleared for a slot whose keep is low
    parameter KEEP_LSB = STREAM_W,
    // Window of the placed stream driven at placed
    parameter OUT_LSB  = 0,
    parameter OUT_W    = STREAM_W + MAX_POS * 64 - OUT_LSB
) (
    input  wire                      start,
    input  wire                      slot,
    input  wire [               3:0] pos,
    input  wire [         SLOTS-1:0] keep,
    input  wire [SLOTS*STREAM_W-1:0] slots,
    output wire [         OUT_W-1:0] placed
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PLACED_W = STREAM_W + MAX_POS * QUANT_W;

  // Stream of the started slot, zero past its message
  wire [STREAM_W-1:0] selected;
  wire                selected_keep;
  wire [STREAM_W-1:0] stream;

  generate
    if (SLOTS == 2) begin : g_two
      assign selected      = slot ? slots[STREAM_W+:STREAM_W] : slots[STREAM_W-1:0];
      assign selected_keep = slot ? keep[1] : keep[0];
    end else begin : g_one
      // A single slot, the select is unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_slot = slot;
      /* verilator lint_on UNUSEDSIGNAL */
      assign selected      = slots;
      assign selected_keep = keep[0];
    end

    if (KEEP_LSB < STREAM_W) begin : g_keep
      assign stream = !start ? {STREAM_W{1'b0}} :
          {selected[STREAM_W-1:KEEP_LSB] & {(STREAM_W - KEEP_LSB) {selected_keep}},
           selected[KEEP_LSB-1:0]};
    end else begin : g_all
      // Nothing is cleared, the keep flags are unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_keep = selected_keep;
      /* verilator lint_on UNUSEDSIGNAL */
      assign stream = start ? selected : {STREAM_W{1'b0}};
    end
  endgenerate

  // Shift by whole quanta to the start position, and keep the window. The
  // bits outside the window are left to synthesis to remove.
  wire [QPOS_W+5:0] shift;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PLACED_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift   = {pos, 6'd0};
  assign shifted = {{(PLACED_W - STREAM_W) {1'b0}}, stream} << shift;
  assign placed  = shifted[OUT_LSB+:OUT_W];

endmodule
