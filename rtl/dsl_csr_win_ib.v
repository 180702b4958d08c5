// ============================================================================
// dsl_csr_win_ib.v : inbound window registers
// ============================================================================

module dsl_csr_win_ib #(
    parameter integer WINDOWS = 32,
    parameter integer BASE_W  = 36,
    parameter integer ADDR_W  = 16,
    parameter integer DATA_W  = 32
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Software write port
    input  wire                      apb_psel,
    input  wire                      apb_penable,
    input  wire                      sw_apb_armed,
    input  wire                      sw_mgt_we,
    // Byte offset bits are checked by the attribute decode in dsl_csr
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        ADDR_W-1:0] sw_addr,
    input  wire [        DATA_W-1:0] sw_wdata,
    input  wire [        DATA_W-1:0] sw_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    // Windows
    output wire [       WINDOWS-1:0] ibw_en,
    output wire [WINDOWS*BASE_W-1:0] ibw_base,
    output wire [WINDOWS*BASE_W-1:0] ibw_mask
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Address layout
  // ==========================================================================
  localparam integer SIZE_W = WIN_CTRL_SIZE_W;
  localparam integer IDX_LSB = $clog2(REG_IBW_STRIDE);
  localparam integer IDX_W = $clog2(WINDOWS);
  localparam integer REGION_LSB = IDX_LSB + IDX_W;
  localparam integer WORD_W = IDX_LSB - 2;

  localparam [WORD_W-1:0] WORD_CTRL = 0;
  localparam [WORD_W-1:0] WORD_BASE_LO = 1;
  localparam [WORD_W-1:0] WORD_BASE_HI = 2;

  localparam [ADDR_W-REGION_LSB-1:0] REGION = REG_IBW_CTRL[ADDR_W-1:REGION_LSB];

  // Mask of a 2^size byte window, bit b covers address bit 12 + b. Sizes
  // outside 12..47 act as the nearest bound.
  function automatic [BASE_W-1:0] size_mask;
    input [SIZE_W-1:0] size;
    integer b;
    begin
      size_mask = {BASE_W{1'b0}};
      for (b = 0; b < BASE_W; b = b + 1) begin
        size_mask[b] = (b == BASE_W - 1) || (size <= b[SIZE_W-1:0] + WIN_SIZE_MIN[SIZE_W-1:0]);
      end
    end
  endfunction

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire                     ib_we;
  wire [        IDX_W-1:0] ib_index;
  wire [       WORD_W-1:0] ib_word;
  wire                     en_data;
  wire                     en_mask;
  wire [       SIZE_W-1:0] size_data;
  wire                     size_write;
  wire [WIN_BASE_LO_W-1:0] lo_data;
  wire [WIN_BASE_LO_W-1:0] lo_mask;
  wire [WIN_BASE_HI_W-1:0] hi_data;
  wire [WIN_BASE_HI_W-1:0] hi_mask;

  // The write enable is formed from apb_psel and apb_penable here, as in the
  // outbound windows, so no path runs from an APB input through the
  // registers partition into this one
  assign ib_we      = ((apb_psel && apb_penable && sw_apb_armed) || sw_mgt_we) &&
      (sw_addr[ADDR_W-1:REGION_LSB] == REGION);
  assign ib_index = sw_addr[IDX_LSB+:IDX_W];
  assign ib_word = sw_addr[2+:WORD_W];
  assign en_data = sw_wdata[WIN_CTRL_EN];
  assign en_mask = sw_wmask[WIN_CTRL_EN];
  assign size_data = sw_wdata[WIN_CTRL_SIZE_LSB+:SIZE_W];
  assign size_write = sw_wmask[WIN_CTRL_SIZE_LSB];
  assign lo_data = sw_wdata[WIN_BASE_LO_LSB+:WIN_BASE_LO_W];
  assign lo_mask = sw_wmask[WIN_BASE_LO_LSB+:WIN_BASE_LO_W];
  assign hi_data = sw_wdata[WIN_BASE_HI_LSB+:WIN_BASE_HI_W];
  assign hi_mask = sw_wmask[WIN_BASE_HI_LSB+:WIN_BASE_HI_W];

  // ==========================================================================
  // Window registers
  // ==========================================================================
  genvar w;

  generate
    for (w = 0; w < WINDOWS; w = w + 1) begin : g_ib
      reg               en_q;
      reg  [BASE_W-1:0] mask_q;
      reg  [BASE_W-1:0] base_q;
      wire              sel;
      wire              en_next;

      assign sel     = ib_we && (ib_index == w[IDX_W-1:0]);
      assign en_next = en_mask ? en_data : en_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q   <= RST_WIN_CTRL[WIN_CTRL_EN];
          mask_q <= size_mask(RST_WIN_CTRL[WIN_CTRL_SIZE_LSB+:SIZE_W]);
        end else if (sel && (ib_word == WORD_CTRL)) begin
          en_q <= en_next;
          if (size_write) begin
            mask_q <= size_mask(size_data);
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_q <= {BASE_W{1'b0}};
        end else if (sel && (ib_word == WORD_BASE_LO)) begin
          base_q[0+:WIN_BASE_LO_W] <= (base_q[0+:WIN_BASE_LO_W] & ~lo_mask) | (lo_data & lo_mask);
        end else if (sel && (ib_word == WORD_BASE_HI)) begin
          base_q[WIN_BASE_LO_W+:WIN_BASE_HI_W] <=
              (base_q[WIN_BASE_LO_W+:WIN_BASE_HI_W] & ~hi_mask) | (hi_data & hi_mask);
        end
      end

      assign ibw_en[w]                  = en_q;
      assign ibw_base[w*BASE_W+:BASE_W] = base_q;
      assign ibw_mask[w*BASE_W+:BASE_W] = mask_q;
    end
  endgenerate

endmodule
