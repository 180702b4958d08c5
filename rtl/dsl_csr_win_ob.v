// ============================================================================
// dsl_csr_win_ob.v : outbound window registers
// ============================================================================

module dsl_csr_win_ob #(
    parameter integer WINDOWS = 32,
    parameter integer BASE_W  = 36,
    parameter integer DST_W   = 10,
    parameter integer ADDR_W  = 16,
    parameter integer DATA_W  = 32
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Software write port. The APB strobes come straight from the pins and
    // the rest of the APB write condition from flops of dsl_csr.
    input  wire                      apb_psel,
    input  wire                      apb_penable,
    input  wire                      sw_apb_armed,
    input  wire                      sw_mgt_we,
    // Byte offset bits are checked by the attribute decode in dsl_csr
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        ADDR_W-1:0] sw_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        DATA_W-1:0] sw_wdata,
    input  wire [        DATA_W-1:0] sw_wmask,
    // Windows
    output wire [       WINDOWS-1:0] obw_en,
    output wire [WINDOWS*BASE_W-1:0] obw_base,
    output wire [WINDOWS*BASE_W-1:0] obw_mask,
    output wire [ WINDOWS*DST_W-1:0] obw_dst,
    output wire [WINDOWS*BASE_W-1:0] obw_rbase
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Address layout
  // ==========================================================================
  localparam integer SIZE_W = WIN_CTRL_SIZE_W;
  localparam integer IDX_LSB = $clog2(REG_OBW_STRIDE);
  localparam integer IDX_W = $clog2(WINDOWS);
  localparam integer REGION_LSB = IDX_LSB + IDX_W;
  localparam integer WORD_W = IDX_LSB - 2;

  localparam [WORD_W-1:0] WORD_CTRL = 0;
  localparam [WORD_W-1:0] WORD_LBASE_LO = 1;
  localparam [WORD_W-1:0] WORD_LBASE_HI = 2;
  localparam [WORD_W-1:0] WORD_RBASE_LO = 3;
  localparam [WORD_W-1:0] WORD_RBASE_HI = 4;

  localparam [ADDR_W-REGION_LSB-1:0] REGION = REG_OBW_CTRL[ADDR_W-1:REGION_LSB];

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
  wire                     ob_we;
  wire [        IDX_W-1:0] ob_index;
  wire [       WORD_W-1:0] ob_word;
  wire                     en_data;
  wire                     en_mask;
  wire [       SIZE_W-1:0] size_data;
  wire                     size_write;
  wire [        DST_W-1:0] dst_data;
  wire [        DST_W-1:0] dst_mask;
  wire [WIN_BASE_LO_W-1:0] lo_data;
  wire [WIN_BASE_LO_W-1:0] lo_mask;
  wire [WIN_BASE_HI_W-1:0] hi_data;
  wire [WIN_BASE_HI_W-1:0] hi_mask;

  assign ob_we      = ((apb_psel && apb_penable && sw_apb_armed) || sw_mgt_we) &&
      (sw_addr[ADDR_W-1:REGION_LSB] == REGION);
  assign ob_index = sw_addr[IDX_LSB+:IDX_W];
  assign ob_word = sw_addr[2+:WORD_W];
  assign en_data = sw_wdata[WIN_CTRL_EN];
  assign en_mask = sw_wmask[WIN_CTRL_EN];
  assign size_data = sw_wdata[WIN_CTRL_SIZE_LSB+:SIZE_W];
  assign size_write = sw_wmask[WIN_CTRL_SIZE_LSB];
  assign dst_data = sw_wdata[OBW_CTRL_DST_LSB+:DST_W];
  assign dst_mask = sw_wmask[OBW_CTRL_DST_LSB+:DST_W];
  assign lo_data = sw_wdata[WIN_BASE_LO_LSB+:WIN_BASE_LO_W];
  assign lo_mask = sw_wmask[WIN_BASE_LO_LSB+:WIN_BASE_LO_W];
  assign hi_data = sw_wdata[WIN_BASE_HI_LSB+:WIN_BASE_HI_W];
  assign hi_mask = sw_wmask[WIN_BASE_HI_LSB+:WIN_BASE_HI_W];

  // ==========================================================================
  // Window registers
  // ==========================================================================
  genvar w;

  generate
    for (w = 0; w < WINDOWS; w = w + 1) begin : g_ob
      reg               en_q;
      reg  [BASE_W-1:0] mask_q;
      reg  [ DST_W-1:0] dst_q;
      reg  [BASE_W-1:0] base_q;
      reg  [BASE_W-1:0] rbase_q;
      wire              sel;
      wire              en_next;

      assign sel     = ob_we && (ob_index == w[IDX_W-1:0]);
      assign en_next = en_mask ? en_data : en_q;

      // SIZE sits in one byte, so its strobe is one bit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q   <= RST_WIN_CTRL[WIN_CTRL_EN];
          mask_q <= size_mask(RST_WIN_CTRL[WIN_CTRL_SIZE_LSB+:SIZE_W]);
          dst_q  <= RST_WIN_CTRL[OBW_CTRL_DST_LSB+:DST_W];
        end else if (sel && (ob_word == WORD_CTRL)) begin
          en_q <= en_next;
          if (size_write) begin
            mask_q <= size_mask(size_data);
          end
          dst_q <= (dst_q & ~dst_mask) | (dst_data & dst_mask);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_q <= {BASE_W{1'b0}};
        end else if (sel && (ob_word == WORD_LBASE_LO)) begin
          base_q[0+:WIN_BASE_LO_W] <= (base_q[0+:WIN_BASE_LO_W] & ~lo_mask) | (lo_data & lo_mask);
        end else if (sel && (ob_word == WORD_LBASE_HI)) begin
          base_q[WIN_BASE_LO_W+:WIN_BASE_HI_W] <=
              (base_q[WIN_BASE_LO_W+:WIN_BASE_HI_W] & ~hi_mask) | (hi_data & hi_mask);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rbase_q <= {BASE_W{1'b0}};
        end else if (sel && (ob_word == WORD_RBASE_LO)) begin
          rbase_q[0+:WIN_BASE_LO_W] <= (rbase_q[0+:WIN_BASE_LO_W] & ~lo_mask) | (lo_data & lo_mask);
        end else if (sel && (ob_word == WORD_RBASE_HI)) begin
          rbase_q[WIN_BASE_LO_W+:WIN_BASE_HI_W] <=
              (rbase_q[WIN_BASE_LO_W+:WIN_BASE_HI_W] & ~hi_mask) | (hi_data & hi_mask);
        end
      end

      assign obw_en[w]                   = en_q;
      assign obw_base[w*BASE_W+:BASE_W]  = base_q;
      assign obw_mask[w*BASE_W+:BASE_W]  = mask_q;
      assign obw_dst[w*DST_W+:DST_W]     = dst_q;
      assign obw_rbase[w*BASE_W+:BASE_W] = rbase_q;
    end
  endgenerate

endmodule
