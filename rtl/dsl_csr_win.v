// ============================================================================
// dsl_csr_win.v : outbound and inbound window registers
// ============================================================================

module dsl_csr_win #(
    parameter integer OB_WINDOWS = 32,
    parameter integer IB_WINDOWS = 32,
    parameter integer BASE_W     = 36,
    parameter integer DST_W      = 10,
    parameter integer ADDR_W     = 16,
    parameter integer DATA_W     = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Software write port
    input  wire                         apb_psel,
    input  wire                         apb_penable,
    input  wire                         sw_apb_armed,
    input  wire                         sw_mgt_we,
    input  wire [           ADDR_W-1:0] sw_addr,
    input  wire [           DATA_W-1:0] sw_wdata,
    input  wire [           DATA_W-1:0] sw_wmask,
    // Read ports
    input  wire [           ADDR_W-1:0] rd_addr_apb,
    output wire [           DATA_W-1:0] rd_data_apb,
    input  wire [           ADDR_W-1:0] rd_addr_mgt,
    output wire [           DATA_W-1:0] rd_data_mgt,
    // Outbound windows
    output wire [       OB_WINDOWS-1:0] obw_en,
    output wire [OB_WINDOWS*BASE_W-1:0] obw_base,
    output wire [OB_WINDOWS*BASE_W-1:0] obw_mask,
    output wire [ OB_WINDOWS*DST_W-1:0] obw_dst,
    output wire [OB_WINDOWS*BASE_W-1:0] obw_rbase,
    // Inbound windows
    output wire [       IB_WINDOWS-1:0] ibw_en,
    output wire [IB_WINDOWS*BASE_W-1:0] ibw_base,
    output wire [IB_WINDOWS*BASE_W-1:0] ibw_mask
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The outbound and the inbound registers each sit in a layout partition of
  // their own, which holds flops and write decode only. Their read
  // multiplexers are here, next to the read data registers of dsl_csr, so no
  // path runs through either partition.
  localparam integer SIZE_W = WIN_CTRL_SIZE_W;
  localparam integer OB_IDX_LSB = $clog2(REG_OBW_STRIDE);
  localparam integer OB_IDX_W = $clog2(OB_WINDOWS);
  localparam integer OB_REGION_LSB = OB_IDX_LSB + OB_IDX_W;
  localparam integer OB_WORD_W = OB_IDX_LSB - 2;
  localparam integer IB_IDX_LSB = $clog2(REG_IBW_STRIDE);
  localparam integer IB_IDX_W = $clog2(IB_WINDOWS);
  localparam integer IB_REGION_LSB = IB_IDX_LSB + IB_IDX_W;
  localparam integer IB_WORD_W = IB_IDX_LSB - 2;

  localparam [OB_WORD_W-1:0] WORD_CTRL = 0;
  localparam [OB_WORD_W-1:0] WORD_LBASE_LO = 1;
  localparam [OB_WORD_W-1:0] WORD_LBASE_HI = 2;
  localparam [OB_WORD_W-1:0] WORD_RBASE_LO = 3;
  localparam [OB_WORD_W-1:0] WORD_RBASE_HI = 4;

  localparam [IB_WORD_W-1:0] WORD_IB_CTRL = 0;
  localparam [IB_WORD_W-1:0] WORD_IB_BASE_LO = 1;
  localparam [IB_WORD_W-1:0] WORD_IB_BASE_HI = 2;

  localparam [ADDR_W-OB_REGION_LSB-1:0] OB_REGION = REG_OBW_CTRL[ADDR_W-1:OB_REGION_LSB];
  localparam [ADDR_W-IB_REGION_LSB-1:0] IB_REGION = REG_IBW_CTRL[ADDR_W-1:IB_REGION_LSB];

  // Size in effect, from the mask: 12 plus the number of clear low bits
  function automatic [SIZE_W-1:0] mask_size;
    input [BASE_W-1:0] mask;
    integer b;
    begin
      mask_size = WIN_SIZE_MAX[SIZE_W-1:0];
      for (b = BASE_W - 1; b >= 0; b = b - 1) begin
        if (mask[b]) begin
          mask_size = b[SIZE_W-1:0] + WIN_SIZE_MIN[SIZE_W-1:0];
        end
      end
    end
  endfunction

  wire [DATA_W-1:0] ob_rd_apb;
  wire [DATA_W-1:0] ob_rd_mgt;
  wire [DATA_W-1:0] ib_rd_apb;
  wire [DATA_W-1:0] ib_rd_mgt;

  // ==========================================================================
  // Outbound windows
  // ==========================================================================
  dsl_csr_win_ob #(
      .WINDOWS(OB_WINDOWS),
      .BASE_W (BASE_W),
      .DST_W  (DST_W),
      .ADDR_W (ADDR_W),
      .DATA_W (DATA_W)
  ) u_ob (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .sw_apb_armed(sw_apb_armed),
      .sw_mgt_we   (sw_mgt_we),
      .sw_addr     (sw_addr),
      .sw_wdata    (sw_wdata),
      .sw_wmask    (sw_wmask),
      .obw_en      (obw_en),
      .obw_base    (obw_base),
      .obw_mask    (obw_mask),
      .obw_dst     (obw_dst),
      .obw_rbase   (obw_rbase)
  );

  // Read images, zero outside the outbound group
  genvar p;

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_ob_rd
      wire [   ADDR_W-1:0] addr;
      wire [ OB_IDX_W-1:0] index;
      wire [OB_WORD_W-1:0] part;
      wire [   BASE_W-1:0] base;
      wire [   BASE_W-1:0] rbase;
      reg  [   DATA_W-1:0] data;

      assign addr  = (p == 0) ? rd_addr_apb : rd_addr_mgt;
      assign index = addr[OB_IDX_LSB+:OB_IDX_W];
      assign part  = addr[2+:OB_WORD_W];
      assign base  = obw_base[index*BASE_W+:BASE_W];
      assign rbase = obw_rbase[index*BASE_W+:BASE_W];

      always @* begin
        data = {DATA_W{1'b0}};
        if ((addr[1:0] == 2'b00) && (addr[ADDR_W-1:OB_REGION_LSB] == OB_REGION)) begin
          case (part)
            WORD_CTRL: begin
              data[WIN_CTRL_EN] = obw_en[index];
              data[OBW_CTRL_DST_LSB+:DST_W] = obw_dst[index*DST_W+:DST_W];
              data[WIN_CTRL_SIZE_LSB+:SIZE_W] = mask_size(obw_mask[index*BASE_W+:BASE_W]);
            end
            WORD_LBASE_LO: data[WIN_BASE_LO_LSB+:WIN_BASE_LO_W] = base[0+:WIN_BASE_LO_W];
            WORD_LBASE_HI:
            data[WIN_BASE_HI_LSB+:WIN_BASE_HI_W] = base[WIN_BASE_LO_W+:WIN_BASE_HI_W];
            WORD_RBASE_LO: data[WIN_BASE_LO_LSB+:WIN_BASE_LO_W] = rbase[0+:WIN_BASE_LO_W];
            WORD_RBASE_HI:
            data[WIN_BASE_HI_LSB+:WIN_BASE_HI_W] = rbase[WIN_BASE_LO_W+:WIN_BASE_HI_W];
            default: data = {DATA_W{1'b0}};
          endcase
        end
      end
    end
  endgenerate

  assign ob_rd_apb = g_ob_rd[0].data;
  assign ob_rd_mgt = g_ob_rd[1].data;

  // ==========================================================================
  // Inbound windows
  // ==========================================================================
  dsl_csr_win_ib #(
      .WINDOWS(IB_WINDOWS),
      .BASE_W (BASE_W),
      .ADDR_W (ADDR_W),
      .DATA_W (DATA_W)
  ) u_ib (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .sw_apb_armed(sw_apb_armed),
      .sw_mgt_we   (sw_mgt_we),
      .sw_addr     (sw_addr),
      .sw_wdata    (sw_wdata),
      .sw_wmask    (sw_wmask),
      .ibw_en      (ibw_en),
      .ibw_base    (ibw_base),
      .ibw_mask    (ibw_mask)
  );

  // Read images, zero outside the inbound group
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_ib_rd
      wire [   ADDR_W-1:0] addr;
      wire [ IB_IDX_W-1:0] index;
      wire [IB_WORD_W-1:0] part;
      wire [   BASE_W-1:0] base;
      reg  [   DATA_W-1:0] data;

      assign addr  = (p == 0) ? rd_addr_apb : rd_addr_mgt;
      assign index = addr[IB_IDX_LSB+:IB_IDX_W];
      assign part  = addr[2+:IB_WORD_W];
      assign base  = ibw_base[index*BASE_W+:BASE_W];

      always @* begin
        data = {DATA_W{1'b0}};
        if ((addr[1:0] == 2'b00) && (addr[ADDR_W-1:IB_REGION_LSB] == IB_REGION)) begin
          case (part)
            WORD_IB_CTRL: begin
              data[WIN_CTRL_EN] = ibw_en[index];
              data[WIN_CTRL_SIZE_LSB+:SIZE_W] = mask_size(ibw_mask[index*BASE_W+:BASE_W]);
            end
            WORD_IB_BASE_LO: data[WIN_BASE_LO_LSB+:WIN_BASE_LO_W] = base[0+:WIN_BASE_LO_W];
            WORD_IB_BASE_HI:
            data[WIN_BASE_HI_LSB+:WIN_BASE_HI_W] = base[WIN_BASE_LO_W+:WIN_BASE_HI_W];
            default: data = {DATA_W{1'b0}};
          endcase
        end
      end
    end
  endgenerate

  assign ib_rd_apb   = g_ib_rd[0].data;
  assign ib_rd_mgt   = g_ib_rd[1].data;

  assign rd_data_apb = ob_rd_apb | ib_rd_apb;
  assign rd_data_mgt = ob_rd_mgt | ib_rd_mgt;

endmodule
