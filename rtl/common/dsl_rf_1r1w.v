// ============================================================================
// dsl_rf_1r1w.v : one-read one-write register-file wrapper
// ============================================================================

module dsl_rf_1r1w #(
    parameter         WIDTH      = 64,
    parameter         DEPTH      = 128,
    // Macro for the SYNTHESIS build, one of "fakeregfile_128x64",
    // "fakeregfile_64x64", "fakeregfile_32x46". The behavioral model leaves
    // it to the checker.
    /* verilator lint_off UNUSEDPARAM */
    parameter [159:0] MACRO      = "fakeregfile_128x64",
    /* verilator lint_on UNUSEDPARAM */
    // Derived, keep the default
    parameter         ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    // Write port
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wmask,
    input  wire [     WIDTH-1:0] wdata,
    // Read port
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata
);

`ifndef SYNTHESIS

  // --------------------------------------------------------------------------
  // Behavioral model
  // --------------------------------------------------------------------------

  // Contents start unknown, as in the macro. rdata is valid only in the cycle
  // after a read, and a read of the word written in the same cycle returns
  // unknown, so users capture the data and forward new values themselves.
  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
    end
    if (re && !(we && (waddr == raddr))) begin
      rdata_q <= mem[raddr];
    end else begin
      rdata_q <= {WIDTH{1'bx}};
    end
  end

  assign rdata = rdata_q;

`else

  // --------------------------------------------------------------------------
  // Macro geometry
  // --------------------------------------------------------------------------

  localparam [159:0] NAME_128X64 = "fakeregfile_128x64";
  localparam [159:0] NAME_64X64 = "fakeregfile_64x64";
  localparam [159:0] NAME_32X46 = "fakeregfile_32x46";

  localparam CODE_128X64 = 1;
  localparam CODE_64X64 = 2;
  localparam CODE_32X46 = 3;

  localparam MACRO_CODE  = (MACRO == NAME_128X64) ? CODE_128X64 :
                           (MACRO == NAME_64X64)  ? CODE_64X64  :
                           (MACRO == NAME_32X46)  ? CODE_32X46  : 0;

  localparam MACRO_WIDTH = (MACRO_CODE == CODE_32X46) ? 46 : 64;

  localparam MACRO_DEPTH = (MACRO_CODE == CODE_128X64) ? 128 : (MACRO_CODE == CODE_64X64) ? 64 : 32;

  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_WIDTH = MACRO_COLS * MACRO_WIDTH;
  localparam ROW_SEL_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  // --------------------------------------------------------------------------
  // Address split and padding
  // --------------------------------------------------------------------------

  wire [MACRO_ADDR_WIDTH-1:0] macro_waddr;
  wire [MACRO_ADDR_WIDTH-1:0] macro_raddr;
  wire [   ROW_SEL_WIDTH-1:0] wrow_addr;
  wire [   ROW_SEL_WIDTH-1:0] rrow_addr;
  wire [       PAD_WIDTH-1:0] wdata_pad;
  wire [       PAD_WIDTH-1:0] wmask_pad;
  // The pad bits of the last column are never read, and one row needs no hits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ROWS*PAD_WIDTH-1:0] rd_rows;
  wire [            ROWS-1:0] rrow_hits;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_addr_rows
      assign macro_waddr = waddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_WIDTH-1:0];
      assign wrow_addr   = waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign rrow_addr   = raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else if (ADDR_WIDTH == MACRO_ADDR_WIDTH) begin : g_addr_full
      assign macro_waddr = waddr;
      assign macro_raddr = raddr;
      assign wrow_addr   = {ROW_SEL_WIDTH{1'b0}};
      assign rrow_addr   = {ROW_SEL_WIDTH{1'b0}};
    end else begin : g_addr_short
      assign macro_waddr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
      assign macro_raddr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
      assign wrow_addr   = {ROW_SEL_WIDTH{1'b0}};
      assign rrow_addr   = {ROW_SEL_WIDTH{1'b0}};
    end

    if (PAD_WIDTH > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      assign wmask_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wmask};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
      assign wmask_pad = wmask;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Macro array
  // --------------------------------------------------------------------------

  genvar row;
  genvar col;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_SEL_WIDTH-1:0] ROW_INDEX = row;
      wire wrow_hit = (wrow_addr == ROW_INDEX);
      wire rrow_hit = (rrow_addr == ROW_INDEX);

      assign rrow_hits[row] = rrow_hit;

      for (col = 0; col < MACRO_COLS; col = col + 1) begin : g_col
        wire                   macro_we = we & wrow_hit;
        wire                   macro_re = re & rrow_hit;
        wire [MACRO_WIDTH-1:0] macro_wd = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] macro_wm = wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] macro_rd;

        if (MACRO_CODE == CODE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(macro_rd),
              .raddr_in (macro_raddr),
              .ren_in   (macro_re),
              .rclk     (clk),
              .waddr_in (macro_waddr),
              .wen_in   (macro_we),
              .wmask_in (macro_wm),
              .wdata_in (macro_wd),
              .wclk     (clk)
          );
        end else if (MACRO_CODE == CODE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(macro_rd),
              .raddr_in (macro_raddr),
              .ren_in   (macro_re),
              .rclk     (clk),
              .waddr_in (macro_waddr),
              .wen_in   (macro_we),
              .wmask_in (macro_wm),
              .wdata_in (macro_wd),
              .wclk     (clk)
          );
        end else if (MACRO_CODE == CODE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(macro_rd),
              .raddr_in (macro_raddr),
              .ren_in   (macro_re),
              .rclk     (clk),
              .waddr_in (macro_waddr),
              .wen_in   (macro_we),
              .wmask_in (macro_wm),
              .wdata_in (macro_wd),
              .wclk     (clk)
          );
        end else begin : g_unknown
          // No such module, so an unknown MACRO stops elaboration
          dsl_rf_1r1w_unknown_macro u_macro ();
        end

        assign rd_rows[row*PAD_WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read row select
  // --------------------------------------------------------------------------

  // One-hot select of the row read last, following the macro output
  // registers, which have no reset either
  generate
    if (ROWS == 1) begin : g_one_row
      assign rdata = rd_rows[WIDTH-1:0];
    end else begin : g_rows
      reg     [ ROWS-1:0] row_read_q;
      reg     [WIDTH-1:0] rd_any;
      integer             read_row;

      always @(posedge clk) begin
        if (re) begin
          row_read_q <= rrow_hits;
        end
      end

      always @(*) begin
        rd_any = {WIDTH{1'b0}};
        for (read_row = 0; read_row < ROWS; read_row = read_row + 1) begin
          rd_any = rd_any | (rd_rows[read_row*PAD_WIDTH+:WIDTH] & {WIDTH{row_read_q[read_row]}});
        end
      end

      assign rdata = rd_any;
    end
  endgenerate

`endif

endmodule
