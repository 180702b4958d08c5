// ============================================================================
// tb_xreset.v : gate-level reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_xreset;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam CLOCK_HALF_NS = 1;
  localparam RESET_CYCLES = 8;
  localparam CONTROL_COUNT = 16;

  // Past the quiet period of 2,048 cycles, so the first flits are sent.
  // +check_cycles=<n> changes it, +progress=<n> sets the progress lines.
  localparam CHECK_CYCLES = 2600;
  localparam PROGRESS_CYCLES = 100;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  // With +no_reset, rst_n is never asserted. That run must see unknown
  // outputs, which shows that the check can fail.
  reg clk;
  reg rst_n;
  reg skip_reset;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  // Every input is known. Readies and the PCS lock are high, so the link
  // leaves its quiet period and starts to train.
  wire pcs_tx_valid;
  wire pcs_enable;
  wire pcs_retrain;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  dsl_top_gate u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pcs_tx_valid (pcs_tx_valid),
      .pcs_tx_ready (1'b1),
      .pcs_tx_flit  (),
      .pcs_rx_valid (1'b0),
      .pcs_rx_flit  (1024'd0),
      .pcs_rx_uncorr(1'b0),
      .pcs_enable   (pcs_enable),
      .pcs_retrain  (pcs_retrain),
      .pcs_locked   (1'b1),
      .s_axi_awid   (8'd0),
      .s_axi_awaddr (48'd0),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd0),
      .s_axi_awburst(2'd0),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot (3'd0),
      .s_axi_awqos  (4'd0),
      .s_axi_awatop (6'd0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (1024'd0),
      .s_axi_wstrb  (128'd0),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (),
      .s_axi_bresp  (),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_arid   (8'd0),
      .s_axi_araddr (48'd0),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd0),
      .s_axi_arburst(2'd0),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (1'b1),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_awatop (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    (8'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    (8'd0),
      .m_axi_rdata  (1024'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_paddr    (16'd0),
      .apb_pwdata   (32'd0),
      .apb_pstrb    (4'd0),
      .apb_pprot    (3'd0),
      .apb_pready   (apb_pready),
      .apb_prdata   (),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  wire [CONTROL_COUNT-1:0] control = {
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

  task report_control;
    begin
      $display("  pcs_tx_valid=%b pcs_enable=%b pcs_retrain=%b", pcs_tx_valid, pcs_enable,
               pcs_retrain);
      $display(
          "  s_axi_awready=%b s_axi_wready=%b s_axi_bvalid=%b s_axi_arready=%b s_axi_rvalid=%b",
          s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid);
      $display(
          "  m_axi_awvalid=%b m_axi_wvalid=%b m_axi_bready=%b m_axi_arvalid=%b m_axi_rready=%b",
          m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready);
      $display("  apb_pready=%b apb_pslverr=%b irq=%b", apb_pready, apb_pslverr, irq);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence and check
  // --------------------------------------------------------------------------
  // Outputs are sampled on the falling edge, half a cycle away from the
  // edge that changes them. The run ends at the first unknown output,
  // because the netlist takes about half a second a cycle in Icarus.
  integer cycle;
  integer check_cycles;
  integer progress_cycles;
  integer unknown_cycles;
  integer first_unknown;
  integer toggles;
  reg [CONTROL_COUNT-1:0] last_control;

  initial begin
    skip_reset = $test$plusargs("no_reset");
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = CHECK_CYCLES;
    if (!$value$plusargs("progress=%d", progress_cycles)) progress_cycles = PROGRESS_CYCLES;
    rst_n = skip_reset;
    unknown_cycles = 0;
    first_unknown = -1;
    toggles = 0;
    $display("xreset: simulation started");
    $fflush;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("xreset: reset released");
    $fflush;

    for (cycle = 0; cycle < check_cycles && first_unknown < 0; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle > 0 && cycle % progress_cycles == 0) begin
        $display("progress: cycle %0d of %0d, %0d with an unknown control output", cycle,
                 check_cycles, unknown_cycles);
        $fflush;
      end
      if ((^control) !== 1'b0 && (^control) !== 1'b1) begin
        unknown_cycles = unknown_cycles + 1;
        if (first_unknown < 0) begin
          first_unknown = cycle;
          $display("xreset: unknown control output %0d cycles after reset release", cycle);
          report_control;
        end
      end else if (cycle > 0 && control !== last_control) begin
        toggles = toggles + 1;
      end
      last_control = control;
    end

    $display("xreset: %0d of %0d cycles checked had an unknown control output, %0d changes seen",
             unknown_cycles, cycle, toggles);
    report_control;
    if (unknown_cycles == 0) begin
      $display("XRESET PASS");
    end else begin
      $display("XRESET FAIL");
    end
    $finish;
  end

endmodule
