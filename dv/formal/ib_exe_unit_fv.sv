// ============================================================================
// ib_exe_unit_fv.sv : inbound write order and slot proof
// ============================================================================

module ib_exe_unit_fv (
    input logic          clk,
    input logic          lnk_up,
    input logic          lnk_loss,
    input logic          csr_exe_fw_req,
    input logic          csr_exe_fw_we,
    input logic [   9:0] csr_exe_fw_row,
    input logic [  63:0] csr_exe_fw_wdata,
    input logic          unpk_exe_valid,
    input logic          unpk_exe_err,
    input logic [ 127:0] unpk_exe_hdr,
    input logic          exe_pack_rsp_ready,
    input logic          m_axi_awready,
    input logic          m_axi_wready,
    input logic [   7:0] m_axi_bid,
    input logic [   1:0] m_axi_bresp,
    input logic          m_axi_bvalid,
    input logic          m_axi_arready,
    input logic [   7:0] m_axi_rid,
    input logic [   1:0] m_axi_rresp,
    input logic          m_axi_rlast,
    input logic          m_axi_rvalid
);

  localparam int SLOTS = 128;
  localparam int SLOT_W = 7;
  localparam int COUNT_W = 8;
  localparam int SRC_LSB = 22;
  localparam int ADDR_LSB = 64;
  localparam logic [5:0] OPC_RD = 6'h10;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design, with a free and constant configuration
  // ==========================================================================
  logic [   9:0] cfg_node_id;
  logic          cfg_id_set;
  logic [  31:0] cfg_ibw_en;
  logic [1151:0] cfg_ibw_base;
  logic [1151:0] cfg_ibw_mask;

  always_ff @(posedge clk) begin
    cfg_node_id  <= cfg_node_id;
    cfg_id_set   <= cfg_id_set;
    cfg_ibw_en   <= cfg_ibw_en;
    cfg_ibw_base <= cfg_ibw_base;
    cfg_ibw_mask <= cfg_ibw_mask;
  end

  logic        exe_lnk_ready;
  logic        exe_csr_fw_done;
  logic        exe_crd_free;
  logic        exe_pack_rsp_valid;
  logic [ 7:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic        m_axi_awvalid;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic        m_axi_arvalid;
  logic        m_axi_rready;

  dsl_ib_exe dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_node_id       (cfg_node_id),
      .cfg_id_set        (cfg_id_set),
      .cfg_ibw_en        (cfg_ibw_en),
      .cfg_ibw_base      (cfg_ibw_base),
      .cfg_ibw_mask      (cfg_ibw_mask),
      .lnk_up            (lnk_up),
      .lnk_loss          (lnk_loss),
      .exe_lnk_ready     (exe_lnk_ready),
      .csr_exe_fw_req    (csr_exe_fw_req),
      .csr_exe_fw_we     (csr_exe_fw_we),
      .csr_exe_fw_row    (csr_exe_fw_row),
      .csr_exe_fw_wdata  (csr_exe_fw_wdata),
      .exe_csr_fw_done   (exe_csr_fw_done),
      .exe_csr_fw_rdata  (),
      .unpk_exe_valid    (unpk_exe_valid),
      .unpk_exe_err      (unpk_exe_err),
      .unpk_exe_hdr      (unpk_exe_hdr),
      .unpk_exe_data     ('0),
      .unpk_exe_mask     ('0),
      .exe_crd_free      (exe_crd_free),
      .exe_pack_rsp_valid(exe_pack_rsp_valid),
      .exe_pack_rsp_ready(exe_pack_rsp_ready),
      .exe_pack_rsp_hdr  (),
      .exe_pack_rsp_data (),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (),
      .m_axi_awsize      (),
      .m_axi_awburst     (),
      .m_axi_awlock      (),
      .m_axi_awcache     (),
      .m_axi_awprot      (),
      .m_axi_awqos       (),
      .m_axi_awatop      (),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (),
      .m_axi_wstrb       (),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (),
      .m_axi_araddr      (),
      .m_axi_arlen       (),
      .m_axi_arsize      (),
      .m_axi_arburst     (),
      .m_axi_arlock      (),
      .m_axi_arcache     (),
      .m_axi_arprot      (),
      .m_axi_arqos       (),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       ('0),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .exe_evt_denied    (),
      .exe_evt_nowin     (),
      .exe_evt_dstmis    (),
      .exe_evt_stale     (),
      .exe_evt_stray     ()
  );

  // ==========================================================================
  // Environment of dsl_ib_exe
  // ==========================================================================
  // A request arrives only with a REQ credit, so a slot is free, and only
  // after the firewall clear. The lookup queue has room, as the checker
  // asserts in simulation.
  always_comb begin
    if (rst_n) begin
      assume (!unpk_exe_valid || dut.slot_avail);
      assume (!unpk_exe_valid || dut.sweep_done);
      assume (!unpk_exe_valid || dut.u_fw.lk_push_ready);
    end
  end

  // ==========================================================================
  // Slots held from arrival to release
  // ==========================================================================
  wire              arrive = unpk_exe_valid;
  wire [SLOT_W-1:0] arrive_slot = dut.arr_slot;
  wire              release_valid = dut.slot_free_valid;
  wire [SLOT_W-1:0] release_slot = dut.slot_free_index;

  // The count follows the bits, as long as no slot is taken twice or
  // released while free
  logic [  SLOTS-1:0] held_q;
  logic [COUNT_W-1:0] held_count_q;
  logic [COUNT_W-1:0] credits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= '0;
      held_count_q <= '0;
      credits_q    <= '0;
    end else begin
      if (release_valid) begin
        held_q[release_slot] <= 1'b0;
      end
      if (arrive) begin
        held_q[arrive_slot] <= 1'b1;
      end
      held_count_q <= held_count_q + COUNT_W'(arrive) - COUNT_W'(release_valid);
      credits_q    <= credits_q + COUNT_W'(arrive) - COUNT_W'(exe_crd_free);
    end
  end

  // ==========================================================================
  // Two tracked writes of one source
  // ==========================================================================
  // Two addresses are picked freely at the start. Each is carried by at most
  // one request of the run, a write, and the second arrives after the first
  // from the same source, so the addresses name the two writes at the AW port.
  wire [ 5:0] arrive_opc = unpk_exe_hdr[5:0];
  wire [ 9:0] arrive_src = unpk_exe_hdr[SRC_LSB+:10];
  wire [47:0] arrive_addr = unpk_exe_hdr[ADDR_LSB+:48];
  wire        aw_fire = m_axi_awvalid && m_axi_awready;

  logic [47:0] first_addr;
  logic [47:0] second_addr;

  always_ff @(posedge clk) begin
    first_addr  <= first_addr;
    second_addr <= second_addr;
  end

  logic       first_q;
  logic       second_q;
  logic [9:0] src_q;
  logic       first_out_q;
  logic       second_out_q;

  wire take_first = arrive && (arrive_addr == first_addr);
  wire take_second = arrive && (arrive_addr == second_addr);
  wire aw_first = aw_fire && (m_axi_awaddr == first_addr);
  wire aw_second = aw_fire && (m_axi_awaddr == second_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q      <= 1'b0;
      second_q     <= 1'b0;
      first_out_q  <= 1'b0;
      second_out_q <= 1'b0;
    end else begin
      if (take_first) begin
        first_q <= 1'b1;
        src_q   <= arrive_src;
      end
      if (take_second) begin
        second_q <= 1'b1;
      end
      if (aw_first) begin
        first_out_q <= 1'b1;
      end
      if (aw_second) begin
        second_out_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (first_addr != second_addr);
      if (arrive) begin
        assume (arrive_opc inside {6'h10, 6'h11, 6'h12, 6'h13});
      end
      if (take_first) begin
        assume (!first_q && arrive_opc != OPC_RD);
      end
      if (take_second) begin
        assume (first_q && !second_q && arrive_opc != OPC_RD && arrive_src == src_q);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [COUNT_W-1:0] fresh = dut.u_slot_free.init_active_q ?
      COUNT_W'(SLOTS) - COUNT_W'(dut.u_slot_free.init_index_q) : '0;

  always_comb begin
    if (rst_n) begin
      // A slot is taken only while free and released only while held
      if (arrive) begin
        assert (!held_q[arrive_slot]);
      end
      if (release_valid) begin
        assert (held_q[release_slot]);
      end

      // Free and held slots add up to the slot count, and every release
      // returns one REQ credit
      assert (fresh + dut.u_slot_free.u_ring.count + held_count_q == COUNT_W'(SLOTS));
      assert (credits_q == held_count_q + COUNT_W'(exe_crd_free));

      // Writes of one source leave in arrival order, each once
      if (aw_first) begin
        assert (first_q && !first_out_q);
        assert (!second_out_q);
      end
      if (aw_second) begin
        assert (second_q && !second_out_q);
      end
    end
  end

endmodule
