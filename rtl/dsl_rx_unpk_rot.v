// ============================================================================
// dsl_rx_unpk_rot.v : window to line quantum rotator
// ============================================================================

module dsl_rx_unpk_rot (
    input  wire [2047:0] rot_window,
    input  wire [   4:0] rot_shift,
    output wire [2047:0] rot_line
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Rotate left by rot_shift quanta, window quantum w lands on line quantum
  // (w + rot_shift) mod 32
  function automatic [LINE_W-1:0] rotate_line;
    input [LINE_W-1:0] line;
    input integer quanta;
    begin
      rotate_line = (line << (quanta * QUANT_W)) | (line >> (LINE_W - quanta * QUANT_W));
    end
  endfunction

  wire [LINE_W-1:0] line_1 = rot_shift[0] ? rotate_line(rot_window, 1) : rot_window;
  wire [LINE_W-1:0] line_2 = rot_shift[1] ? rotate_line(line_1, 2) : line_1;
  wire [LINE_W-1:0] line_4 = rot_shift[2] ? rotate_line(line_2, 4) : line_2;
  wire [LINE_W-1:0] line_8 = rot_shift[3] ? rotate_line(line_4, 8) : line_4;

  assign rot_line = rot_shift[4] ? rotate_line(line_8, 16) : line_8;

endmodule
