// ============================================================================
// dsl_rx_unpk_line.v : header and line assembly for one VC
// ============================================================================

module dsl_rx_unpk_line #(
    parameter integer HDR_QUANTA   = 2,
    parameter integer FORCE_STATUS = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     lnk_loss,
    input  wire [            959:0] cont_body,
    input  wire                     cont_valid,
    input  wire                     cont_done,
    input  wire                     cont_err,
    input  wire [              4:0] cont_first,
    input  wire [              5:0] cont_end,
    input  wire [            959:0] start_body,
    input  wire                     start_here,
    input  wire                     start_done,
    input  wire                     start_err,
    input  wire [              3:0] start_pos,
    input  wire [              4:0] line_shift,
    output wire                     out_valid,
    output wire                     out_err,
    output wire [HDR_QUANTA*64-1:0] out_hdr,
    output wire [           2047:0] out_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ASM_HDR_W = HDR_QUANTA * QUANT_W;

  // --------------------------------------------------------------------------
  // Header select
  // --------------------------------------------------------------------------
  wire [(BODY_QUANTA+1)*QUANT_W-1:0] body_ext = {{QUANT_W{1'b0}}, start_body};
  wire [              ASM_HDR_W-1:0] start_hdr;

  genvar h;
  generate
    for (h = 0; h < HDR_QUANTA; h = h + 1) begin : g_hdr
      wire [3:0] index = start_pos + h[3:0];
      assign start_hdr[h*QUANT_W+:QUANT_W] = body_ext[index*QUANT_W+:QUANT_W];
    end
  endgenerate

  // Responses that failed the length or status check are passed on as SLVERR
  function automatic [ASM_HDR_W-1:0] mark_error;
    input [ASM_HDR_W-1:0] hdr;
    input err;
    begin
      mark_error = hdr;
      if ((FORCE_STATUS != 0) && err) begin
        mark_error[RS_STAT_LSB+:2] = AXI_RESP_SLVERR;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Line rotation
  // --------------------------------------------------------------------------
  // The start body fills window quanta 0 to 14 and the continuation body
  // quanta 15 to 29. The shift is the start shift when a message starts and
  // otherwise the start shift of the continuing message plus 15 for every
  // flit taken since, so a start and its own continuation meeting at one
  // edge share one rotation.
  wire [LINE_W-1:0] window = {{(LINE_W - 2 * BODY_W) {1'b0}}, cont_body, start_body};
  wire [LINE_W-1:0] line;

  dsl_rx_unpk_rot u_rot (
      .rot_window(window),
      .rot_shift (line_shift),
      .rot_line  (line)
  );

  // A continuation writes the line quanta from cont_first up to cont_end,
  // modulo the line, which the parse module registers from its next state.
  // Quanta past the data of the message are left out.
  wire                   cont_wrap = cont_end[5];
  wire [LINE_QUANTA-1:0] line_enable;

  // The first and last quanta compare against constants
  /* verilator lint_off CMPCONST */
  /* verilator lint_off UNSIGNED */
  genvar q;
  generate
    for (q = 0; q < LINE_QUANTA; q = q + 1) begin : g_enable
      localparam [4:0] Q5 = q;
      wire above_first = (Q5 >= cont_first);
      wire below_end = (Q5 < cont_end[4:0]);
      assign line_enable[q] = cont_wrap ? (above_first || below_end) : (above_first && below_end);
    end
  endgenerate
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on CMPCONST */

  // --------------------------------------------------------------------------
  // Line register
  // --------------------------------------------------------------------------
  // One register assembles the line and is the output. A continuation is
  // merged one stage ahead of a start, so the start of the next message
  // lands in the cycle after the previous one was delivered. A start writes
  // every quantum.
  wire                 cont_here = cont_valid && !lnk_loss;
  wire                 deliver_cont = cont_here && cont_done;
  wire                 deliver_start = start_here && start_done;
  wire                 deliver = deliver_cont || deliver_start;

  reg                  valid_q;
  reg                  err_q;
  reg  [ASM_HDR_W-1:0] hdr_q;
  reg  [   LINE_W-1:0] line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      err_q   <= 1'b0;
    end else begin
      valid_q <= deliver && !lnk_loss;
      err_q   <= deliver_cont ? cont_err : start_err;
    end
  end

  always @(posedge clk) begin
    if (start_here) begin
      hdr_q <= mark_error(start_hdr, start_err);
    end
  end

  generate
    for (q = 0; q < LINE_QUANTA; q = q + 1) begin : g_quantum
      always @(posedge clk) begin
        if (start_here || (cont_here && line_enable[q])) begin
          line_q[q*QUANT_W+:QUANT_W] <= line[q*QUANT_W+:QUANT_W];
        end
      end
    end
  endgenerate

  assign out_valid = valid_q;
  assign out_err   = err_q;
  assign out_hdr   = hdr_q;
  assign out_data  = line_q;

endmodule
