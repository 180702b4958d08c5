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
    input  wire                         sw_we,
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

  // The two groups sit in separate layout partitions. Each decodes its own
  // address region and reads zero outside it, so the read data are ORed.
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
      .clk        (clk),
      .rst_n      (rst_n),
      .sw_we      (sw_we),
      .sw_addr    (sw_addr),
      .sw_wdata   (sw_wdata),
      .sw_wmask   (sw_wmask),
      .rd_addr_apb(rd_addr_apb),
      .rd_data_apb(ob_rd_apb),
      .rd_addr_mgt(rd_addr_mgt),
      .rd_data_mgt(ob_rd_mgt),
      .obw_en     (obw_en),
      .obw_base   (obw_base),
      .obw_mask   (obw_mask),
      .obw_dst    (obw_dst),
      .obw_rbase  (obw_rbase)
  );

  // ==========================================================================
  // Inbound windows
  // ==========================================================================
  dsl_csr_win_ib #(
      .WINDOWS(IB_WINDOWS),
      .BASE_W (BASE_W),
      .ADDR_W (ADDR_W),
      .DATA_W (DATA_W)
  ) u_ib (
      .clk        (clk),
      .rst_n      (rst_n),
      .sw_we      (sw_we),
      .sw_addr    (sw_addr),
      .sw_wdata   (sw_wdata),
      .sw_wmask   (sw_wmask),
      .rd_addr_apb(rd_addr_apb),
      .rd_data_apb(ib_rd_apb),
      .rd_addr_mgt(rd_addr_mgt),
      .rd_data_mgt(ib_rd_mgt),
      .ibw_en     (ibw_en),
      .ibw_base   (ibw_base),
      .ibw_mask   (ibw_mask)
  );

  assign rd_data_apb = ob_rd_apb | ib_rd_apb;
  assign rd_data_mgt = ob_rd_mgt | ib_rd_mgt;

endmodule
