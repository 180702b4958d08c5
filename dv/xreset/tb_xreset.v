// ============================================================================
// tb_xreset.v : control outputs known after reset from X
// ============================================================================

module tb_xreset;

  // --------------------------------------------------------------------------
  // Run length
  // --------------------------------------------------------------------------
  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 400;
  localparam integer CONTROL_W    = 16;

  reg  clk;
  reg  rst_n;

  // Inputs
  reg  pcs_tx_ready;
  reg  pcs_rx_valid;
  reg  pcs_locked;
  reg  s_axi_awvalid;
  reg  s_axi_wvalid;
  reg  s_axi_bready;
  reg  s_axi_arvalid;
  reg  s_axi_rready;
  reg  m_axi_awready;
  reg  m_axi_wready;
  reg  m_axi_bvalid;
  reg  m_axi_arready;
  reg  m_axi_rvalid;
  reg  apb_psel;
  reg  apb_penable;

  // Control outputs
  wire pcs_tx_valid;
  wire pcs_enable;
  wire pcs_retrain;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire s_axi_rlast;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  wire [CONTROL_W-1:0] control;

  integer cycle;
  integer errors;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  dsl_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pcs_tx_valid  (pcs_tx_valid),
      .pcs_tx_ready  (pcs_tx_ready),
      .pcs_tx_flit   (),
      .pcs_rx_valid  (pcs_rx_valid),
      .pcs_rx_flit   ({1024{1'b0}}),
      .pcs_rx_uncorr (1'b0),
      .pcs_enable    (pcs_enable),
      .pcs_retrain   (pcs_retrain),
      .pcs_locked    (pcs_locked),
      .s_axi_awid    (8'd0),
      .s_axi_awaddr  (48'd0),
      .s_axi_awlen   (8'd0),
      .s_axi_awsize  (3'd0),
      .s_axi_awburst (2'd1),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (4'd0),
      .s_axi_awatop  (6'd0),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   ({1024{1'b0}}),
      .s_axi_wstrb   ({128{1'b0}}),
      .s_axi_wlast   (1'b1),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (),
      .s_axi_bresp   (),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (8'd0),
      .s_axi_araddr  (48'd0),
      .s_axi_arlen   (8'd0),
      .s_axi_arsize  (3'd0),
      .s_axi_arburst (2'd1),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (4'd0),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (),
      .s_axi_rdata   (),
      .s_axi_rresp   (),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awlock  (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awqos   (),
      .m_axi_awatop  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (8'd0),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arlock  (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arqos   (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (8'd0),
      .m_axi_rdata   ({1024{1'b0}}),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (1'b0),
      .apb_paddr     (16'd0),
      .apb_pwdata    (32'd0),
      .apb_pstrb     (4'd0),
      .apb_pprot     (3'd0),
      .apb_pready    (apb_pready),
      .apb_prdata    (),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq)
  );

  assign control = {
    pcs_tx_valid,
    pcs_enable,
    pcs_retrain,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    apb_pready,
    apb_pslverr,
    irq
  };

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus and check
  // --------------------------------------------------------------------------
  // Inputs stay idle and known, and change on the falling edge. The only
  // access is an APB read of address 0 in the first cycle after reset.
  initial begin
    errors        = 0;
    rst_n         = 1'b0;
    pcs_tx_ready  = 1'b1;
    pcs_rx_valid  = 1'b0;
    pcs_locked    = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axi_bready  = 1'b1;
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_bvalid  = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rvalid  = 1'b0;
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    apb_psel = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      // rlast and wlast only matter while their valid is high
      if ((^control === 1'bx) || (s_axi_rvalid && s_axi_rlast === 1'bx) ||
          (m_axi_wvalid && m_axi_wlast === 1'bx)) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("tb_xreset: cycle %0d after reset, unknown control output", cycle);
          $display("  pcs tx_valid enable retrain   %b %b %b", pcs_tx_valid, pcs_enable, pcs_retrain);
          $display("  s_axi aw w b ar r rlast       %b %b %b %b %b %b", s_axi_awready, s_axi_wready,
                   s_axi_bvalid, s_axi_arready, s_axi_rvalid, s_axi_rlast);
          $display("  m_axi aw w wlast b ar r       %b %b %b %b %b %b", m_axi_awvalid, m_axi_wvalid,
                   m_axi_wlast, m_axi_bready, m_axi_arvalid, m_axi_rready);
          $display("  apb pready pslverr, irq       %b %b %b", apb_pready, apb_pslverr, irq);
        end
      end

      // APB access finishes when pready is seen
      if (apb_psel && apb_penable && apb_pready === 1'b1) begin
        apb_psel    = 1'b0;
        apb_penable = 1'b0;
      end else if (apb_psel) begin
        apb_penable = 1'b1;
      end
    end

    if (errors != 0) begin
      $display("tb_xreset: FAIL, %0d cycles with an unknown control output", errors);
      $fatal(1);
    end
    $display("tb_xreset: PASS, %0d cycles checked", CHECK_CYCLES);
    $finish;
  end

endmodule
