// ============================================================================
// dsl_mgt_tb.sv : management agent joined to the register block
// ============================================================================

module dsl_mgt_tb (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         lnk_loss,
    input  logic         lnk_attach,
    input  logic         lnk_detach,
    input  logic         unpk_mgt_valid,
    input  logic [319:0] unpk_mgt_msg,
    output logic         mgt_crd_free,
    output logic         mgt_pack_valid,
    input  logic         mgt_pack_ready,
    output logic [319:0] mgt_pack_msg,
    output logic         mgt_evt_bad,
    output logic         mgt_evt_ntf_sent,
    output logic         mgt_evt_ntf_resent,
    output logic         mgt_evt_ntf_tmo,
    output logic         irq,
    output logic [  9:0] cfg_node_id,
    input  logic         apb_psel,
    input  logic         apb_penable,
    input  logic         apb_pwrite,
    input  logic [ 15:0] apb_paddr,
    input  logic [ 31:0] apb_pwdata,
    output logic         apb_pready,
    output logic [ 31:0] apb_prdata,
    output logic         apb_pslverr
);

  logic         mgt_csr_req_valid;
  logic         mgt_csr_req_ready;
  logic [  2:0] mgt_csr_req_op;
  logic [ 15:0] mgt_csr_req_addr;
  logic [ 31:0] mgt_csr_req_wdata;
  logic [ 31:0] mgt_csr_req_mgr;
  logic         csr_mgt_rsp_valid;
  logic [  1:0] csr_mgt_rsp_status;
  logic [ 31:0] csr_mgt_rsp_rdata;
  logic [127:0] cfg_ntf_registrant;
  logic [511:0] cfg_ntf_route;
  logic [ 63:0] cfg_ntf_interval;
  logic [ 63:0] cfg_ntf_timeout;

  dsl_mgt u_mgt (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_node_id       (cfg_node_id),
      .lnk_loss          (lnk_loss),
      .lnk_attach        (lnk_attach),
      .lnk_detach        (lnk_detach),
      .cfg_ntf_registrant(cfg_ntf_registrant),
      .cfg_ntf_route     (cfg_ntf_route),
      .cfg_ntf_interval  (cfg_ntf_interval),
      .cfg_ntf_timeout   (cfg_ntf_timeout),
      .unpk_mgt_valid    (unpk_mgt_valid),
      .unpk_mgt_msg      (unpk_mgt_msg),
      .mgt_crd_free      (mgt_crd_free),
      .mgt_pack_valid    (mgt_pack_valid),
      .mgt_pack_ready    (mgt_pack_ready),
      .mgt_pack_msg      (mgt_pack_msg),
      .mgt_csr_req_valid (mgt_csr_req_valid),
      .mgt_csr_req_ready (mgt_csr_req_ready),
      .mgt_csr_req_op    (mgt_csr_req_op),
      .mgt_csr_req_addr  (mgt_csr_req_addr),
      .mgt_csr_req_wdata (mgt_csr_req_wdata),
      .mgt_csr_req_mgr   (mgt_csr_req_mgr),
      .csr_mgt_rsp_valid (csr_mgt_rsp_valid),
      .csr_mgt_rsp_status(csr_mgt_rsp_status),
      .csr_mgt_rsp_rdata (csr_mgt_rsp_rdata),
      .mgt_evt_bad       (mgt_evt_bad),
      .mgt_evt_ntf_sent  (mgt_evt_ntf_sent),
      .mgt_evt_ntf_resent(mgt_evt_ntf_resent),
      .mgt_evt_ntf_tmo   (mgt_evt_ntf_tmo)
  );

  dsl_csr u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pwrite ? 4'hF : 4'h0),
      .apb_pprot         (3'd0),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .cfg_node_id       (cfg_node_id),
      .cfg_id_set        (),
      .cfg_link_en       (),
      .cfg_obw_en        (),
      .cfg_obw_base      (),
      .cfg_obw_mask      (),
      .cfg_obw_dst       (),
      .cfg_obw_rbase     (),
      .cfg_ibw_en        (),
      .cfg_ibw_base      (),
      .cfg_ibw_mask      (),
      .cfg_tmo_tick      (),
      .cfg_abort_bound   (),
      .cfg_quarantine    (),
      .cfg_replay_tmo    (),
      .cfg_retrain_limit (),
      .cfg_ack_count     (),
      .cfg_ack_timer     (),
      .cfg_param_interval(),
      .cfg_retrain_tmo   (),
      .cfg_ntf_registrant(cfg_ntf_registrant),
      .cfg_ntf_route     (cfg_ntf_route),
      .cfg_ntf_interval  (cfg_ntf_interval),
      .cfg_ntf_timeout   (cfg_ntf_timeout),
      .csr_exe_fw_req    (),
      .csr_exe_fw_we     (),
      .csr_exe_fw_row    (),
      .csr_exe_fw_wdata  (),
      .exe_csr_fw_done   (1'b0),
      .exe_csr_fw_rdata  (64'd0),
      .mgt_csr_req_valid (mgt_csr_req_valid),
      .mgt_csr_req_ready (mgt_csr_req_ready),
      .mgt_csr_req_op    (mgt_csr_req_op),
      .mgt_csr_req_addr  (mgt_csr_req_addr),
      .mgt_csr_req_wdata (mgt_csr_req_wdata),
      .mgt_csr_req_mgr   (mgt_csr_req_mgr),
      .csr_mgt_rsp_valid (csr_mgt_rsp_valid),
      .csr_mgt_rsp_status(csr_mgt_rsp_status),
      .csr_mgt_rsp_rdata (csr_mgt_rsp_rdata),
      .lnk_state         (3'd0),
      .lnk_attach        (lnk_attach),
      .lnk_detach        (lnk_detach),
      .chk_evt_crc       (1'b0),
      .chk_evt_seq       (1'b0),
      .chk_evt_dup       (1'b0),
      .rply_evt_replay   (1'b0),
      .rply_evt_retrain  (1'b0),
      .unpk_evt_malformed(1'b0),
      .trk_evt_stale     (1'b0),
      .trk_evt_timeout   (1'b0),
      .exe_evt_denied    (1'b0),
      .exe_evt_nowin     (1'b0),
      .exe_evt_dstmis    (1'b0),
      .exe_evt_stale     (1'b0),
      .exe_evt_stray     (1'b0),
      .pack_evt_rsp_flush(2'd0),
      .trk_evt_abort     (1'b0),
      .mgt_evt_bad       (mgt_evt_bad),
      .mgt_evt_ntf_sent  (mgt_evt_ntf_sent),
      .mgt_evt_ntf_resent(mgt_evt_ntf_resent),
      .mgt_evt_ntf_tmo   (mgt_evt_ntf_tmo),
      .axi_evt_decerr    (1'b0),
      .axi_evt_slverr    (1'b0)
  );

endmodule
