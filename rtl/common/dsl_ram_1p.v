// ============================================================================
// dsl_ram_1p.v : one-port synchronous RAM wrapper
// ============================================================================

module dsl_ram_1p #(
    parameter         WIDTH      = 256,
    parameter         DEPTH      = 256,
    // Write-enable granularity, a whole number of macros wide in the macro build
    parameter         COL_WIDTH  = 256,
    // Macro for the SYNTHESIS build, one of "fakeram7_256x256",
    // "fakeram7_64x256", "fakeram7_128x64", "fakeram7_256x32", "fakeram_256x64".
    // The behavioral model leaves it to the checker.
    /* verilator lint_off UNUSEDPARAM */
    parameter [159:0] MACRO      = "fakeram7_256x256",
    /* verilator lint_on UNUSEDPARAM */
    // Derived, keep the default
    parameter         ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                       clk,
    input  wire                       en,
    input  wire                       we,
    input  wire [     ADDR_WIDTH-1:0] addr,
    input  wire [WIDTH/COL_WIDTH-1:0] col_we,
    input  wire [          WIDTH-1:0] wdata,
    output wire [          WIDTH-1:0] rdata
);

`ifndef SYNTHESIS

  // --------------------------------------------------------------------------
  // Behavioral model
  // --------------------------------------------------------------------------

  // Contents start unknown, as in the macro. A write makes rdata of the written
  // columns unknown, as the macro returns the old word there.
  localparam COLS = WIDTH / COL_WIDTH;

  genvar col;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      reg [COL_WIDTH-1:0] mem       [0:DEPTH-1];
      reg [COL_WIDTH-1:0] rdata_col;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            if (col_we[col]) begin
              mem[addr] <= wdata[col*COL_WIDTH+:COL_WIDTH];
              rdata_col <= {COL_WIDTH{1'bx}};
            end
          end else begin
            rdata_col <= mem[addr];
          end
        end
      end

      assign rdata[col*COL_WIDTH+:COL_WIDTH] = rdata_col;
    end
  endgenerate

`else

  // --------------------------------------------------------------------------
  // Macro geometry
  // --------------------------------------------------------------------------

  localparam [159:0] NAME_256X256 = "fakeram7_256x256";
  localparam [159:0] NAME_64X256 = "fakeram7_64x256";
  localparam [159:0] NAME_128X64 = "fakeram7_128x64";
  localparam [159:0] NAME_256X32 = "fakeram7_256x32";
  localparam [159:0] NAME_256X64 = "fakeram_256x64";

  localparam CODE_256X256 = 1;
  localparam CODE_64X256 = 2;
  localparam CODE_128X64 = 3;
  localparam CODE_256X32 = 4;
  localparam CODE_256X64 = 5;

  localparam MACRO_CODE   = (MACRO == NAME_256X256) ? CODE_256X256 :
                            (MACRO == NAME_64X256)  ? CODE_64X256  :
                            (MACRO == NAME_128X64)  ? CODE_128X64  :
                            (MACRO == NAME_256X32)  ? CODE_256X32  :
                            (MACRO == NAME_256X64)  ? CODE_256X64  : 0;

  localparam MACRO_WIDTH  = (MACRO_CODE == CODE_128X64) ? 64 :
                            (MACRO_CODE == CODE_256X32) ? 32 :
                            (MACRO_CODE == CODE_256X64) ? 64 : 256;

  localparam MACRO_DEPTH  = (MACRO_CODE == CODE_64X256) ? 64 :
                            (MACRO_CODE == CODE_128X64) ? 128 : 256;

  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_WIDTH = MACRO_COLS * MACRO_WIDTH;
  localparam ROW_SEL_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  // --------------------------------------------------------------------------
  // Address split and padding
  // --------------------------------------------------------------------------

  wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
  wire [   ROW_SEL_WIDTH-1:0] row_addr;
  wire [       PAD_WIDTH-1:0] wdata_pad;
  // The pad bits of the last column are never read, and one row needs no hits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ROWS*PAD_WIDTH-1:0] rd_rows;
  wire [            ROWS-1:0] row_hits;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_addr_rows
      assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
      assign row_addr   = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else if (ADDR_WIDTH == MACRO_ADDR_WIDTH) begin : g_addr_full
      assign macro_addr = addr;
      assign row_addr   = {ROW_SEL_WIDTH{1'b0}};
    end else begin : g_addr_short
      assign macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      assign row_addr   = {ROW_SEL_WIDTH{1'b0}};
    end

    if (PAD_WIDTH > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Macro array
  // --------------------------------------------------------------------------

  // A write enables only the macros of the written columns, so the others
  // keep their output.
  genvar row;
  genvar col;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_SEL_WIDTH-1:0] ROW_INDEX = row;
      wire row_hit = (row_addr == ROW_INDEX);

      assign row_hits[row] = row_hit;

      for (col = 0; col < MACRO_COLS; col = col + 1) begin : g_col
        wire                   macro_we = col_we[(col*MACRO_WIDTH)/COL_WIDTH];
        wire                   macro_ce = en & row_hit & (~we | macro_we);
        wire [MACRO_WIDTH-1:0] macro_wd = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] macro_rd;

        if (MACRO_CODE == CODE_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (macro_rd),
              .addr_in(macro_addr),
              .we_in  (we),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (macro_ce)
          );
        end else if (MACRO_CODE == CODE_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .rd_out (macro_rd),
              .addr_in(macro_addr),
              .we_in  (we),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (macro_ce)
          );
        end else if (MACRO_CODE == CODE_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (macro_rd),
              .addr_in(macro_addr),
              .we_in  (we),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (macro_ce)
          );
        end else if (MACRO_CODE == CODE_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out (macro_rd),
              .addr_in(macro_addr),
              .we_in  (we),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (macro_ce)
          );
        end else if (MACRO_CODE == CODE_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .rd_out (macro_rd),
              .addr_in(macro_addr),
              .we_in  (we),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (macro_ce)
          );
        end else begin : g_unknown
          // No such module, so an unknown MACRO stops elaboration
          dsl_ram_1p_unknown_macro u_macro ();
        end

        assign rd_rows[row*PAD_WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read row select
  // --------------------------------------------------------------------------

  // One-hot select of the row read last. It follows the macro output
  // registers, which have no reset either.
  generate
    if (ROWS == 1) begin : g_one_row
      assign rdata = rd_rows[WIDTH-1:0];
    end else begin : g_rows
      reg     [ ROWS-1:0] row_read_q;
      reg     [WIDTH-1:0] rd_any;
      integer             read_row;

      always @(posedge clk) begin
        if (en & ~we) begin
          row_read_q <= row_hits;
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
