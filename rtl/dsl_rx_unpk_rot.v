// ============================================================================
// dsl_rx_unpk_rot.v : body to line quantum rotator
// ============================================================================

module dsl_rx_unpk_rot (
    input  wire [ 959:0] rot_body,
    input  wire [  14:0] rot_bmask,
    input  wire [   4:0] rot_shift,
    output wire [2047:0] rot_line,
    output wire [  31:0] rot_enable
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [LINE_W-1:0] line_in = {{(LINE_W - BODY_W) {1'b0}}, rot_body};
  wire [      31:0] enable_in = {{(LINE_QUANTA - BODY_QUANTA) {1'b0}}, rot_bmask};

  // Rotate left by rot_shift quanta, body quantum b lands on line quantum
  // (b + rot_shift) mod 32
  function automatic [LINE_W-1:0] rotate_line;
    input [LINE_W-1:0] line;
    input integer quanta;
    begin
      rotate_line = (line << (quanta * QUANT_W)) | (line >> (LINE_W - quanta * QUANT_W));
    end
  endfunction

  function automatic [31:0] rotate_enable;
    input [31:0] enable;
    input integer quanta;
    begin
      rotate_enable = (enable << quanta) | (enable >> (LINE_QUANTA - quanta));
    end
  endfunction

  wire [LINE_W-1:0] line_1 = rot_shift[0] ? rotate_line(line_in, 1) : line_in;
  wire [LINE_W-1:0] line_2 = rot_shift[1] ? rotate_line(line_1, 2) : line_1;
  wire [LINE_W-1:0] line_4 = rot_shift[2] ? rotate_line(line_2, 4) : line_2;
  wire [LINE_W-1:0] line_8 = rot_shift[3] ? rotate_line(line_4, 8) : line_4;
  wire [      31:0] enable_1 = rot_shift[0] ? rotate_enable(enable_in, 1) : enable_in;
  wire [      31:0] enable_2 = rot_shift[1] ? rotate_enable(enable_1, 2) : enable_1;
  wire [      31:0] enable_4 = rot_shift[2] ? rotate_enable(enable_2, 4) : enable_2;
  wire [      31:0] enable_8 = rot_shift[3] ? rotate_enable(enable_4, 8) : enable_4;

  assign rot_line   = rot_shift[4] ? rotate_line(line_8, 16) : line_8;
  assign rot_enable = rot_shift[4] ? rotate_enable(enable_8, 16) : enable_8;

endmodule
