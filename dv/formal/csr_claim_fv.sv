// ============================================================================
// csr_claim_fv.sv : compare-and-write proof of the port owner claim
// ============================================================================

module csr_claim_fv (
    input logic clk,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    input logic exe_csr_fw_done,
    input logic [63:0] exe_csr_fw_rdata,
    input logic mgt_csr_req_valid,
    input logic [2:0] mgt_csr_req_op,
    input logic [15:0] mgt_csr_req_addr,
    input logic [31:0] mgt_csr_req_wdata,
    input logic [31:0] mgt_csr_req_mgr,
    input logic [2:0] lnk_state,
    input logic lnk_attach,
    input logic lnk_detach,
    input logic chk_evt_crc,
    input logic chk_evt_seq,
    input logic chk_evt_dup,
    input logic rply_evt_replay,
    input logic rply_evt_retrain,
    input logic unpk_evt_malformed,
    input logic trk_evt_stale,
    input logic trk_evt_timeout,
    input logic exe_evt_denied,
    input logic exe_evt_nowin,
    input logic exe_evt_dstmis,
    input logic exe_evt_stale,
    input logic exe_evt_stray,
    input logic [1:0] pack_evt_rsp_flush,
    input logic trk_evt_abort,
    input logic mgt_evt_bad,
    input logic mgt_evt_ntf_sent,
    input logic mgt_evt_ntf_resent,
    input logic mgt_evt_ntf_tmo,
    input logic axi_evt_decerr,
    input logic axi_evt_slverr
);

  // Shared definitions, few of them used here
  `include "dsl_defs.vh"
  `include "dsl_regs.vh"

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic       apb_pready;
  logic       mgt_csr_req_ready;
  logic       csr_mgt_rsp_valid;
  logic [1:0] csr_mgt_rsp_status;

  dsl_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .exe_csr_fw_done(exe_csr_fw_done),
      .exe_csr_fw_rdata(exe_csr_fw_rdata),
      .mgt_csr_req_valid(mgt_csr_req_valid),
      .mgt_csr_req_op(mgt_csr_req_op),
      .mgt_csr_req_addr(mgt_csr_req_addr),
      .mgt_csr_req_wdata(mgt_csr_req_wdata),
      .mgt_csr_req_mgr(mgt_csr_req_mgr),
      .lnk_state(lnk_state),
      .lnk_attach(lnk_attach),
      .lnk_detach(lnk_detach),
      .chk_evt_crc(chk_evt_crc),
      .chk_evt_seq(chk_evt_seq),
      .chk_evt_dup(chk_evt_dup),
      .rply_evt_replay(rply_evt_replay),
      .rply_evt_retrain(rply_evt_retrain),
      .unpk_evt_malformed(unpk_evt_malformed),
      .trk_evt_stale(trk_evt_stale),
      .trk_evt_timeout(trk_evt_timeout),
      .exe_evt_denied(exe_evt_denied),
      .exe_evt_nowin(exe_evt_nowin),
      .exe_evt_dstmis(exe_evt_dstmis),
      .exe_evt_stale(exe_evt_stale),
      .exe_evt_stray(exe_evt_stray),
      .pack_evt_rsp_flush(pack_evt_rsp_flush),
      .trk_evt_abort(trk_evt_abort),
      .mgt_evt_bad(mgt_evt_bad),
      .mgt_evt_ntf_sent(mgt_evt_ntf_sent),
      .mgt_evt_ntf_resent(mgt_evt_ntf_resent),
      .mgt_evt_ntf_tmo(mgt_evt_ntf_tmo),
      .axi_evt_decerr(axi_evt_decerr),
      .axi_evt_slverr(axi_evt_slverr),
      .apb_pready(apb_pready),
      .apb_prdata(),
      .apb_pslverr(),
      .irq(),
      .cfg_node_id(),
      .cfg_id_set(),
      .cfg_link_en(),
      .cfg_obw_en(),
      .cfg_obw_base(),
      .cfg_obw_mask(),
      .cfg_obw_dst(),
      .cfg_obw_rbase(),
      .cfg_ibw_en(),
      .cfg_ibw_base(),
      .cfg_ibw_mask(),
      .cfg_tmo_tick(),
      .cfg_abort_bound(),
      .cfg_quarantine(),
      .cfg_replay_tmo(),
      .cfg_retrain_limit(),
      .cfg_ack_count(),
      .cfg_ack_timer(),
      .cfg_param_interval(),
      .cfg_retrain_tmo(),
      .cfg_ntf_registrant(),
      .cfg_ntf_route(),
      .cfg_ntf_interval(),
      .cfg_ntf_timeout(),
      .csr_exe_fw_req(),
      .csr_exe_fw_we(),
      .csr_exe_fw_row(),
      .csr_exe_fw_wdata(),
      .mgt_csr_req_ready(mgt_csr_req_ready),
      .csr_mgt_rsp_valid(csr_mgt_rsp_valid),
      .csr_mgt_rsp_status(csr_mgt_rsp_status),
      .csr_mgt_rsp_rdata()
  );

  // ==========================================================================
  // APB protocol
  // ==========================================================================
  logic        apb_busy_q;
  logic        apb_write_q;
  logic [15:0] apb_addr_q;
  logic [31:0] apb_wdata_q;
  logic [ 3:0] apb_strb_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_busy_q <= 1'b0;
    end else begin
      apb_busy_q  <= apb_psel && !(apb_penable && apb_pready);
      apb_write_q <= apb_pwrite;
      apb_addr_q  <= apb_paddr;
      apb_wdata_q <= apb_pwdata;
      apb_strb_q  <= apb_pstrb;
    end
  end

  // A setup cycle is followed by access cycles with the same request
  always_comb begin
    if (rst_n) begin
      assume (!apb_penable || apb_psel);
      assume (apb_penable == apb_busy_q);
      if (apb_busy_q) begin
        assume (apb_psel);
        assume (apb_pwrite == apb_write_q);
        assume (apb_paddr == apb_addr_q);
        assume (apb_pwdata == apb_wdata_q);
        assume (apb_pstrb == apb_strb_q);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [31:0] owner = dut.port_owner_q;
  wire        mgt_write = dut.mgt_commit;
  wire [ 2:0] mgt_op = dut.u_mgt.op_q;
  wire [31:0] mgt_mgr = dut.u_mgt.mgr_q;
  wire [ 2:0] mgt_access = dut.mgt_attr[REG_DATA_W+:ACC_W];
  wire [31:0] mgt_reset = dut.mgt_attr[0+:REG_DATA_W];
  wire        owner_write = mgt_write && (dut.mgt_addr == REG_PORT_OWNER);

  always_comb begin
    if (rst_n) begin
      // A conditional write of a claim register lands only on its reset value
      if (mgt_write && mgt_op == MGT_OP_CWRITE && mgt_access == ACC_CLAIM) begin
        assert (dut.mgt_rd_data == mgt_reset);
      end

      // An owned port changes hands only by its holder's reset
      if (owner_write && owner != RST_PORT_OWNER) begin
        assert (mgt_op == MGT_OP_RESET && mgt_mgr == owner);
        assert (dut.mgt_value == RST_PORT_OWNER);
      end

      // Helper: the value compared at commit is the value in the register
      if (dut.mgt_in_commit && mgt_access == ACC_CLAIM) begin
        assert (dut.u_mgt.cur_q == dut.mgt_rd_data);
      end
    end
  end

endmodule
