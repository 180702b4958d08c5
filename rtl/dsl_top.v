// ============================================================================
// dsl_top.v : Dardanelles-SUL scale-up link controller
// ============================================================================

module dsl_top (
    input wire clk,
    input wire rst_n,

    // PCS transmit
    output wire          pcs_tx_valid,
    input  wire          pcs_tx_ready,
    output wire [1023:0] pcs_tx_flit,

    // PCS receive
    input wire          pcs_rx_valid,
    input wire [1023:0] pcs_rx_flit,
    input wire          pcs_rx_uncorr,

    // PCS control
    output wire pcs_enable,
    output wire pcs_retrain,
    input  wire pcs_locked,

    // AXI5 subordinate
    input  wire [   7:0] s_axi_awid,
    input  wire [  47:0] s_axi_awaddr,
    input  wire [   7:0] s_axi_awlen,
    input  wire [   2:0] s_axi_awsize,
    input  wire [   1:0] s_axi_awburst,
    input  wire          s_axi_awlock,
    input  wire [   3:0] s_axi_awcache,
    input  wire [   2:0] s_axi_awprot,
    input  wire [   3:0] s_axi_awqos,
    input  wire [   5:0] s_axi_awatop,
    input  wire          s_axi_awvalid,
    output wire          s_axi_awready,
    input  wire [1023:0] s_axi_wdata,
    input  wire [ 127:0] s_axi_wstrb,
    input  wire          s_axi_wlast,
    input  wire          s_axi_wvalid,
    output wire          s_axi_wready,
    output wire [   7:0] s_axi_bid,
    output wire [   1:0] s_axi_bresp,
    output wire          s_axi_bvalid,
    input  wire          s_axi_bready,
    input  wire [   7:0] s_axi_arid,
    input  wire [  47:0] s_axi_araddr,
    input  wire [   7:0] s_axi_arlen,
    input  wire [   2:0] s_axi_arsize,
    input  wire [   1:0] s_axi_arburst,
    input  wire          s_axi_arlock,
    input  wire [   3:0] s_axi_arcache,
    input  wire [   2:0] s_axi_arprot,
    input  wire [   3:0] s_axi_arqos,
    input  wire          s_axi_arvalid,
    output wire          s_axi_arready,
    output wire [   7:0] s_axi_rid,
    output wire [1023:0] s_axi_rdata,
    output wire [   1:0] s_axi_rresp,
    output wire          s_axi_rlast,
    output wire          s_axi_rvalid,
    input  wire          s_axi_rready,

    // AXI5 manager
    output wire [   7:0] m_axi_awid,
    output wire [  47:0] m_axi_awaddr,
    output wire [   7:0] m_axi_awlen,
    output wire [   2:0] m_axi_awsize,
    output wire [   1:0] m_axi_awburst,
    output wire          m_axi_awlock,
    output wire [   3:0] m_axi_awcache,
    output wire [   2:0] m_axi_awprot,
    output wire [   3:0] m_axi_awqos,
    output wire [   5:0] m_axi_awatop,
    output wire          m_axi_awvalid,
    input  wire          m_axi_awready,
    output wire [1023:0] m_axi_wdata,
    output wire [ 127:0] m_axi_wstrb,
    output wire          m_axi_wlast,
    output wire          m_axi_wvalid,
    input  wire          m_axi_wready,
    input  wire [   7:0] m_axi_bid,
    input  wire [   1:0] m_axi_bresp,
    input  wire          m_axi_bvalid,
    output wire          m_axi_bready,
    output wire [   7:0] m_axi_arid,
    output wire [  47:0] m_axi_araddr,
    output wire [   7:0] m_axi_arlen,
    output wire [   2:0] m_axi_arsize,
    output wire [   1:0] m_axi_arburst,
    output wire          m_axi_arlock,
    output wire [   3:0] m_axi_arcache,
    output wire [   2:0] m_axi_arprot,
    output wire [   3:0] m_axi_arqos,
    output wire          m_axi_arvalid,
    input  wire          m_axi_arready,
    input  wire [   7:0] m_axi_rid,
    input  wire [1023:0] m_axi_rdata,
    input  wire [   1:0] m_axi_rresp,
    input  wire          m_axi_rlast,
    input  wire          m_axi_rvalid,
    output wire          m_axi_rready,

    // APB4 registers
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [15:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire        apb_pready,
    output wire [31:0] apb_prdata,
    output wire        apb_pslverr,

    // Interrupt
    output wire irq
);

  // Shared definitions, most of them used in the units
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_sync_n;

  dsl_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // ==========================================================================
  // Configuration from dsl_csr
  // ==========================================================================
  wire [           NODE_W-1:0] cfg_node_id;
  wire                         cfg_id_set;
  wire                         cfg_link_en;
  wire [       NUM_OB_WIN-1:0] cfg_obw_en;
  wire [ NUM_OB_WIN*WIN_W-1:0] cfg_obw_base;
  wire [ NUM_OB_WIN*WIN_W-1:0] cfg_obw_mask;
  wire [NUM_OB_WIN*NODE_W-1:0] cfg_obw_dst;
  wire [ NUM_OB_WIN*WIN_W-1:0] cfg_obw_rbase;
  wire [       NUM_IB_WIN-1:0] cfg_ibw_en;
  wire [ NUM_IB_WIN*WIN_W-1:0] cfg_ibw_base;
  wire [ NUM_IB_WIN*WIN_W-1:0] cfg_ibw_mask;
  wire [                 23:0] cfg_tmo_tick;
  wire [                 23:0] cfg_abort_bound;
  wire [                 15:0] cfg_quarantine;
  wire [                 15:0] cfg_replay_tmo;
  wire [                  3:0] cfg_retrain_limit;
  wire [                  7:0] cfg_ack_count;
  wire [                  7:0] cfg_ack_timer;
  wire [                 11:0] cfg_param_interval;
  wire [                 23:0] cfg_retrain_tmo;

  // Firewall indirect access
  wire                         csr_exe_fw_req;
  wire                         csr_exe_fw_we;
  wire [                  9:0] csr_exe_fw_row;
  wire [         FW_ROW_W-1:0] csr_exe_fw_wdata;
  wire                         exe_csr_fw_done;
  wire [         FW_ROW_W-1:0] exe_csr_fw_rdata;

  // Management compare-and-write port
  wire                         mgt_csr_req_valid;
  wire                         mgt_csr_req_ready;
  wire [                  2:0] mgt_csr_req_op;
  wire [                 15:0] mgt_csr_req_addr;
  wire [                 31:0] mgt_csr_req_wdata;
  wire [         MG_MGR_W-1:0] mgt_csr_req_mgr;
  wire                         csr_mgt_rsp_valid;
  wire [                  1:0] csr_mgt_rsp_status;
  wire [                 31:0] csr_mgt_rsp_rdata;

  // ==========================================================================
  // Link control
  // ==========================================================================
  wire [            LST_W-1:0] lnk_state;
  wire                         lnk_up;
  wire                         lnk_loss;
  wire                         lnk_attach;
  wire                         lnk_detach;
  wire                         lnk_resume;
  wire [          QUANT_W-1:0] lnk_ctrl_q0;
  wire [          EPOCH_W-1:0] lnk_epoch;
  wire [          EPOCH_W-1:0] lnk_peer_epoch;
  wire                         lnk_rply_ctrl_valid;
  wire                         lnk_rply_ctrl_ready;
  wire [           BODY_W-1:0] lnk_rply_ctrl_body;
  wire                         rply_lnk_retrain_req;
  wire                         exe_lnk_ready;
  wire                         pack_lnk_ready;

  // ==========================================================================
  // Credits
  // ==========================================================================
  wire                         lnk_crd_capture;
  wire [            ADV_W-1:0] crd_lnk_adv_req;
  wire [            ADV_W-1:0] crd_lnk_adv_rsp;
  wire [            ADV_W-1:0] crd_lnk_adv_mgt;
  wire                         lnk_crd_peer_valid;
  wire [            ADV_W-1:0] lnk_crd_peer_req;
  wire [            ADV_W-1:0] lnk_crd_peer_rsp;
  wire [            ADV_W-1:0] lnk_crd_peer_mgt;
  wire [                  2:0] crd_pack_avail;
  wire [                  2:0] crd_pack_more;
  wire [                  2:0] pack_crd_consume;
  wire                         crd_pack_ret_valid;
  wire [             VC_W-1:0] crd_pack_ret_vc;
  wire [           CCNT_W-1:0] crd_pack_ret_cnt;
  wire                         pack_crd_ret_ready;
  wire                         unpk_crd_ret_valid;
  wire [             VC_W-1:0] unpk_crd_ret_vc;
  wire [           CCNT_W-1:0] unpk_crd_ret_cnt;
  wire [                  2:0] unpk_crd_msg;
  wire                         exe_crd_free;
  wire                         trk_crd_free;
  wire                         mgt_crd_free;

  // ==========================================================================
  // Outbound path
  // ==========================================================================
  wire                         axi_trk_rd_valid;
  wire                         axi_trk_rd_ready;
  wire [        AXI_SID_W-1:0] axi_trk_rd_id;
  wire [           NODE_W-1:0] axi_trk_rd_dst;
  wire [           ADDR_W-1:0] axi_trk_rd_addr;
  wire [                  7:0] axi_trk_rd_nbm1;
  wire [                  1:0] axi_trk_rd_err;
  wire                         axi_trk_rd_last;
  wire [                  7:0] axi_trk_rd_beat_addr;
  wire [                  2:0] axi_trk_rd_size;
  wire [                  7:0] axi_trk_rd_beats_m1;
  wire [                  7:0] axi_trk_rd_wrap_mask;
  wire [                  2:0] axi_trk_rd_prot;
  wire [                  3:0] axi_trk_rd_cache;
  wire [                  3:0] axi_trk_rd_qos;

  wire                         axi_trk_wr_valid;
  wire                         axi_trk_wr_ready;
  wire                         axi_trk_wr_atomic;
  wire [        AXI_SID_W-1:0] axi_trk_wr_id;
  wire [           NODE_W-1:0] axi_trk_wr_dst;
  wire [           ADDR_W-1:0] axi_trk_wr_addr;
  wire [                  7:0] axi_trk_wr_nbm1;
  wire                         axi_trk_wr_full;
  wire [        OWL_IDX_W-1:0] axi_trk_wr_line;
  wire [                  1:0] axi_trk_wr_err;
  wire                         axi_trk_wr_last;
  wire [                  7:0] axi_trk_wr_beat_addr;
  wire [                  2:0] axi_trk_wr_size;
  wire [                  7:0] axi_trk_wr_beats_m1;
  wire [                  7:0] axi_trk_wr_wrap_mask;
  wire [       AXI_ATOP_W-1:0] axi_trk_wr_atop;
  wire [                  2:0] axi_trk_wr_prot;
  wire [                  3:0] axi_trk_wr_cache;
  wire [                  3:0] axi_trk_wr_qos;

  wire                         trk_axi_line_free;
  wire [        OWL_IDX_W-1:0] trk_axi_line_idx;
  wire                         pack_axi_line_free;
  wire [        OWL_IDX_W-1:0] pack_axi_line_idx;
  wire                         pack_axi_rd_valid;
  wire                         pack_axi_rd_ready;
  wire [        OWL_IDX_W-1:0] pack_axi_rd_line;
  wire                         axi_pack_rd_data_valid;
  wire [      LINE_MASK_W-1:0] axi_pack_rd_data;

  wire                         trk_axi_r_valid;
  wire                         trk_axi_r_ready;
  wire [        AXI_SID_W-1:0] trk_axi_r_id;
  wire [       AXI_DATA_W-1:0] trk_axi_r_data;
  wire [                  1:0] trk_axi_r_resp;
  wire                         trk_axi_r_last;
  wire                         trk_axi_b_valid;
  wire                         trk_axi_b_ready;
  wire [        AXI_SID_W-1:0] trk_axi_b_id;
  wire [                  1:0] trk_axi_b_resp;

  wire                         trk_pack_req_valid;
  wire                         trk_pack_req_ready;
  wire [        REQ_HDR_W-1:0] trk_pack_req_hdr;
  wire [        OWL_IDX_W-1:0] trk_pack_req_line;
  wire                         pack_trk_start;
  wire                         pack_trk_start_write;
  wire [            TAG_W-1:0] pack_trk_start_tag;
  wire                         pack_trk_drop;
  wire                         pack_trk_drop_write;
  wire [            TAG_W-1:0] pack_trk_drop_tag;

  wire                         exe_pack_rsp_valid;
  wire                         exe_pack_rsp_ready;
  wire [        RSP_HDR_W-1:0] exe_pack_rsp_hdr;
  wire [           LINE_W-1:0] exe_pack_rsp_data;
  wire                         mgt_pack_valid;
  wire                         mgt_pack_ready;
  wire [        MGT_MSG_W-1:0] mgt_pack_msg;

  wire                         pack_rply_valid;
  wire                         pack_rply_ready;
  wire [           BODY_W-1:0] pack_rply_body;
  wire [             VC_W-1:0] pack_rply_cvc;
  wire [           CCNT_W-1:0] pack_rply_ccnt;

  // ==========================================================================
  // Receive path
  // ==========================================================================
  wire                         chk_rply_ack_valid;
  wire [            SEQ_W-1:0] chk_rply_ack_seq;
  wire                         chk_rply_nak;
  wire [            SEQ_W-1:0] chk_rply_rx_ack;
  wire                         chk_rply_nak_req;
  wire                         chk_rply_ack_req;
  wire                         chk_lnk_good;
  wire                         chk_lnk_ctrl_valid;
  wire [           BODY_W-1:0] chk_lnk_ctrl_body;
  wire                         chk_unpk_valid;
  wire [          CRC_LSB-1:0] chk_unpk_flit;

  wire                         unpk_trk_valid;
  wire [        RSP_HDR_W-1:0] unpk_trk_hdr;
  wire [           LINE_W-1:0] unpk_trk_data;
  wire                         unpk_exe_valid;
  wire                         unpk_exe_err;
  wire [        REQ_HDR_W-1:0] unpk_exe_hdr;
  wire [           LINE_W-1:0] unpk_exe_data;
  wire [           MASK_W-1:0] unpk_exe_mask;
  wire                         unpk_mgt_valid;
  wire [        MGT_MSG_W-1:0] unpk_mgt_msg;

  // ==========================================================================
  // Events for counters
  // ==========================================================================
  wire                         chk_evt_crc;
  wire                         chk_evt_seq;
  wire                         chk_evt_dup;
  wire                         rply_evt_replay;
  wire                         rply_evt_retrain;
  wire                         unpk_evt_malformed;
  wire                         trk_evt_stale;
  wire                         trk_evt_timeout;
  wire                         trk_evt_abort;
  wire                         exe_evt_denied;
  wire                         exe_evt_nowin;
  wire                         exe_evt_dstmis;
  wire                         exe_evt_stale;
  wire                         exe_evt_stray;
  wire [                  1:0] pack_evt_rsp_flush;
  wire                         mgt_evt_bad;
  wire                         mgt_evt_ntf_sent;
  wire                         mgt_evt_ntf_resent;
  wire                         mgt_evt_ntf_tmo;
  wire [                127:0] cfg_ntf_registrant;
  wire [                511:0] cfg_ntf_route;
  wire [                 63:0] cfg_ntf_interval;
  wire [                 63:0] cfg_ntf_timeout;
  wire                         axi_evt_decerr;
  wire                         axi_evt_slverr;

  // ==========================================================================
  // Register block
  // ==========================================================================
  dsl_csr u_csr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .cfg_node_id       (cfg_node_id),
      .cfg_id_set        (cfg_id_set),
      .cfg_link_en       (cfg_link_en),
      .cfg_obw_en        (cfg_obw_en),
      .cfg_obw_base      (cfg_obw_base),
      .cfg_obw_mask      (cfg_obw_mask),
      .cfg_obw_dst       (cfg_obw_dst),
      .cfg_obw_rbase     (cfg_obw_rbase),
      .cfg_ibw_en        (cfg_ibw_en),
      .cfg_ibw_base      (cfg_ibw_base),
      .cfg_ibw_mask      (cfg_ibw_mask),
      .cfg_tmo_tick      (cfg_tmo_tick),
      .cfg_abort_bound   (cfg_abort_bound),
      .cfg_quarantine    (cfg_quarantine),
      .cfg_replay_tmo    (cfg_replay_tmo),
      .cfg_retrain_limit (cfg_retrain_limit),
      .cfg_ack_count     (cfg_ack_count),
      .cfg_ack_timer     (cfg_ack_timer),
      .cfg_param_interval(cfg_param_interval),
      .cfg_retrain_tmo   (cfg_retrain_tmo),
      .cfg_ntf_registrant(cfg_ntf_registrant),
      .cfg_ntf_route     (cfg_ntf_route),
      .cfg_ntf_interval  (cfg_ntf_interval),
      .cfg_ntf_timeout   (cfg_ntf_timeout),
      .csr_exe_fw_req    (csr_exe_fw_req),
      .csr_exe_fw_we     (csr_exe_fw_we),
      .csr_exe_fw_row    (csr_exe_fw_row),
      .csr_exe_fw_wdata  (csr_exe_fw_wdata),
      .exe_csr_fw_done   (exe_csr_fw_done),
      .exe_csr_fw_rdata  (exe_csr_fw_rdata),
      .mgt_csr_req_valid (mgt_csr_req_valid),
      .mgt_csr_req_ready (mgt_csr_req_ready),
      .mgt_csr_req_op    (mgt_csr_req_op),
      .mgt_csr_req_addr  (mgt_csr_req_addr),
      .mgt_csr_req_wdata (mgt_csr_req_wdata),
      .mgt_csr_req_mgr   (mgt_csr_req_mgr),
      .csr_mgt_rsp_valid (csr_mgt_rsp_valid),
      .csr_mgt_rsp_status(csr_mgt_rsp_status),
      .csr_mgt_rsp_rdata (csr_mgt_rsp_rdata),
      .lnk_state         (lnk_state),
      .lnk_attach        (lnk_attach),
      .lnk_detach        (lnk_detach),
      .chk_evt_crc       (chk_evt_crc),
      .chk_evt_seq       (chk_evt_seq),
      .chk_evt_dup       (chk_evt_dup),
      .rply_evt_replay   (rply_evt_replay),
      .rply_evt_retrain  (rply_evt_retrain),
      .unpk_evt_malformed(unpk_evt_malformed),
      .trk_evt_stale     (trk_evt_stale),
      .trk_evt_timeout   (trk_evt_timeout),
      .exe_evt_denied    (exe_evt_denied),
      .exe_evt_nowin     (exe_evt_nowin),
      .exe_evt_dstmis    (exe_evt_dstmis),
      .exe_evt_stale     (exe_evt_stale),
      .exe_evt_stray     (exe_evt_stray),
      .pack_evt_rsp_flush(pack_evt_rsp_flush),
      .trk_evt_abort     (trk_evt_abort),
      .mgt_evt_bad       (mgt_evt_bad),
      .mgt_evt_ntf_sent  (mgt_evt_ntf_sent),
      .mgt_evt_ntf_resent(mgt_evt_ntf_resent),
      .mgt_evt_ntf_tmo   (mgt_evt_ntf_tmo),
      .axi_evt_decerr    (axi_evt_decerr),
      .axi_evt_slverr    (axi_evt_slverr)
  );

  // ==========================================================================
  // Link state machine
  // ==========================================================================
  dsl_lnk u_lnk (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_link_en         (cfg_link_en),
      .cfg_param_interval  (cfg_param_interval),
      .cfg_retrain_tmo     (cfg_retrain_tmo),
      .pcs_enable          (pcs_enable),
      .pcs_retrain         (pcs_retrain),
      .pcs_locked          (pcs_locked),
      .lnk_state           (lnk_state),
      .lnk_up              (lnk_up),
      .lnk_loss            (lnk_loss),
      .lnk_attach          (lnk_attach),
      .lnk_detach          (lnk_detach),
      .lnk_resume          (lnk_resume),
      .lnk_ctrl_q0         (lnk_ctrl_q0),
      .lnk_epoch           (lnk_epoch),
      .lnk_peer_epoch      (lnk_peer_epoch),
      .lnk_rply_ctrl_valid (lnk_rply_ctrl_valid),
      .lnk_rply_ctrl_ready (lnk_rply_ctrl_ready),
      .lnk_rply_ctrl_body  (lnk_rply_ctrl_body),
      .rply_lnk_retrain_req(rply_lnk_retrain_req),
      .chk_lnk_good        (chk_lnk_good),
      .chk_lnk_ctrl_valid  (chk_lnk_ctrl_valid),
      .chk_lnk_ctrl_body   (chk_lnk_ctrl_body),
      .exe_lnk_ready       (exe_lnk_ready),
      .pack_lnk_ready      (pack_lnk_ready),
      .lnk_crd_capture     (lnk_crd_capture),
      .crd_lnk_adv_req     (crd_lnk_adv_req),
      .crd_lnk_adv_rsp     (crd_lnk_adv_rsp),
      .crd_lnk_adv_mgt     (crd_lnk_adv_mgt),
      .lnk_crd_peer_valid  (lnk_crd_peer_valid),
      .lnk_crd_peer_req    (lnk_crd_peer_req),
      .lnk_crd_peer_rsp    (lnk_crd_peer_rsp),
      .lnk_crd_peer_mgt    (lnk_crd_peer_mgt)
  );

  // ==========================================================================
  // Transmit replay and receive check
  // ==========================================================================
  dsl_tx_rply u_tx_rply (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_replay_tmo      (cfg_replay_tmo),
      .cfg_retrain_limit   (cfg_retrain_limit),
      .cfg_ack_count       (cfg_ack_count),
      .cfg_ack_timer       (cfg_ack_timer),
      .lnk_up              (lnk_up),
      .lnk_loss            (lnk_loss),
      .lnk_resume          (lnk_resume),
      .lnk_ctrl_q0         (lnk_ctrl_q0),
      .lnk_rply_ctrl_valid (lnk_rply_ctrl_valid),
      .lnk_rply_ctrl_ready (lnk_rply_ctrl_ready),
      .lnk_rply_ctrl_body  (lnk_rply_ctrl_body),
      .rply_lnk_retrain_req(rply_lnk_retrain_req),
      .pack_rply_valid     (pack_rply_valid),
      .pack_rply_ready     (pack_rply_ready),
      .pack_rply_body      (pack_rply_body),
      .pack_rply_cvc       (pack_rply_cvc),
      .pack_rply_ccnt      (pack_rply_ccnt),
      .chk_rply_ack_valid  (chk_rply_ack_valid),
      .chk_rply_ack_seq    (chk_rply_ack_seq),
      .chk_rply_nak        (chk_rply_nak),
      .chk_rply_rx_ack     (chk_rply_rx_ack),
      .chk_rply_nak_req    (chk_rply_nak_req),
      .chk_rply_ack_req    (chk_rply_ack_req),
      .pcs_tx_valid        (pcs_tx_valid),
      .pcs_tx_ready        (pcs_tx_ready),
      .pcs_tx_flit         (pcs_tx_flit),
      .pcs_locked          (pcs_locked),
      .rply_evt_replay     (rply_evt_replay),
      .rply_evt_retrain    (rply_evt_retrain)
  );

  dsl_rx_chk u_rx_chk (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_flit       (pcs_rx_flit),
      .pcs_rx_uncorr     (pcs_rx_uncorr),
      .pcs_locked        (pcs_locked),
      .lnk_state         (lnk_state),
      .lnk_loss          (lnk_loss),
      .lnk_epoch         (lnk_epoch),
      .lnk_peer_epoch    (lnk_peer_epoch),
      .chk_rply_ack_valid(chk_rply_ack_valid),
      .chk_rply_ack_seq  (chk_rply_ack_seq),
      .chk_rply_nak      (chk_rply_nak),
      .chk_rply_rx_ack   (chk_rply_rx_ack),
      .chk_rply_nak_req  (chk_rply_nak_req),
      .chk_rply_ack_req  (chk_rply_ack_req),
      .chk_lnk_good      (chk_lnk_good),
      .chk_lnk_ctrl_valid(chk_lnk_ctrl_valid),
      .chk_lnk_ctrl_body (chk_lnk_ctrl_body),
      .chk_unpk_valid    (chk_unpk_valid),
      .chk_unpk_flit     (chk_unpk_flit),
      .chk_evt_crc       (chk_evt_crc),
      .chk_evt_seq       (chk_evt_seq),
      .chk_evt_dup       (chk_evt_dup)
  );

  // ==========================================================================
  // Credits
  // ==========================================================================
  dsl_crd u_crd (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .lnk_up            (lnk_up),
      .lnk_loss          (lnk_loss),
      .lnk_crd_capture   (lnk_crd_capture),
      .crd_lnk_adv_req   (crd_lnk_adv_req),
      .crd_lnk_adv_rsp   (crd_lnk_adv_rsp),
      .crd_lnk_adv_mgt   (crd_lnk_adv_mgt),
      .lnk_crd_peer_valid(lnk_crd_peer_valid),
      .lnk_crd_peer_req  (lnk_crd_peer_req),
      .lnk_crd_peer_rsp  (lnk_crd_peer_rsp),
      .lnk_crd_peer_mgt  (lnk_crd_peer_mgt),
      .crd_pack_avail    (crd_pack_avail),
      .crd_pack_more     (crd_pack_more),
      .pack_crd_consume  (pack_crd_consume),
      .crd_pack_ret_valid(crd_pack_ret_valid),
      .crd_pack_ret_vc   (crd_pack_ret_vc),
      .crd_pack_ret_cnt  (crd_pack_ret_cnt),
      .pack_crd_ret_ready(pack_crd_ret_ready),
      .unpk_crd_ret_valid(unpk_crd_ret_valid),
      .unpk_crd_ret_vc   (unpk_crd_ret_vc),
      .unpk_crd_ret_cnt  (unpk_crd_ret_cnt),
      .unpk_crd_msg      (unpk_crd_msg),
      .exe_crd_free      (exe_crd_free),
      .trk_crd_free      (trk_crd_free),
      .mgt_crd_free      (mgt_crd_free)
  );

  // ==========================================================================
  // Outbound AXI subordinate
  // ==========================================================================
  dsl_ob_axi u_ob_axi (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .s_axi_awid            (s_axi_awid),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awlen           (s_axi_awlen),
      .s_axi_awsize          (s_axi_awsize),
      .s_axi_awburst         (s_axi_awburst),
      .s_axi_awlock          (s_axi_awlock),
      .s_axi_awcache         (s_axi_awcache),
      .s_axi_awprot          (s_axi_awprot),
      .s_axi_awqos           (s_axi_awqos),
      .s_axi_awatop          (s_axi_awatop),
      .s_axi_awvalid         (s_axi_awvalid),
      .s_axi_awready         (s_axi_awready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_wlast           (s_axi_wlast),
      .s_axi_wvalid          (s_axi_wvalid),
      .s_axi_wready          (s_axi_wready),
      .s_axi_bid             (s_axi_bid),
      .s_axi_bresp           (s_axi_bresp),
      .s_axi_bvalid          (s_axi_bvalid),
      .s_axi_bready          (s_axi_bready),
      .s_axi_arid            (s_axi_arid),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arlen           (s_axi_arlen),
      .s_axi_arsize          (s_axi_arsize),
      .s_axi_arburst         (s_axi_arburst),
      .s_axi_arlock          (s_axi_arlock),
      .s_axi_arcache         (s_axi_arcache),
      .s_axi_arprot          (s_axi_arprot),
      .s_axi_arqos           (s_axi_arqos),
      .s_axi_arvalid         (s_axi_arvalid),
      .s_axi_arready         (s_axi_arready),
      .s_axi_rid             (s_axi_rid),
      .s_axi_rdata           (s_axi_rdata),
      .s_axi_rresp           (s_axi_rresp),
      .s_axi_rlast           (s_axi_rlast),
      .s_axi_rvalid          (s_axi_rvalid),
      .s_axi_rready          (s_axi_rready),
      .cfg_obw_en            (cfg_obw_en),
      .cfg_obw_base          (cfg_obw_base),
      .cfg_obw_mask          (cfg_obw_mask),
      .cfg_obw_dst           (cfg_obw_dst),
      .cfg_obw_rbase         (cfg_obw_rbase),
      .axi_trk_rd_valid      (axi_trk_rd_valid),
      .axi_trk_rd_ready      (axi_trk_rd_ready),
      .axi_trk_rd_id         (axi_trk_rd_id),
      .axi_trk_rd_dst        (axi_trk_rd_dst),
      .axi_trk_rd_addr       (axi_trk_rd_addr),
      .axi_trk_rd_nbm1       (axi_trk_rd_nbm1),
      .axi_trk_rd_err        (axi_trk_rd_err),
      .axi_trk_rd_last       (axi_trk_rd_last),
      .axi_trk_rd_beat_addr  (axi_trk_rd_beat_addr),
      .axi_trk_rd_size       (axi_trk_rd_size),
      .axi_trk_rd_beats_m1   (axi_trk_rd_beats_m1),
      .axi_trk_rd_wrap_mask  (axi_trk_rd_wrap_mask),
      .axi_trk_rd_prot       (axi_trk_rd_prot),
      .axi_trk_rd_cache      (axi_trk_rd_cache),
      .axi_trk_rd_qos        (axi_trk_rd_qos),
      .axi_trk_wr_valid      (axi_trk_wr_valid),
      .axi_trk_wr_ready      (axi_trk_wr_ready),
      .axi_trk_wr_atomic     (axi_trk_wr_atomic),
      .axi_trk_wr_id         (axi_trk_wr_id),
      .axi_trk_wr_dst        (axi_trk_wr_dst),
      .axi_trk_wr_addr       (axi_trk_wr_addr),
      .axi_trk_wr_nbm1       (axi_trk_wr_nbm1),
      .axi_trk_wr_full       (axi_trk_wr_full),
      .axi_trk_wr_line       (axi_trk_wr_line),
      .axi_trk_wr_err        (axi_trk_wr_err),
      .axi_trk_wr_last       (axi_trk_wr_last),
      .axi_trk_wr_beat_addr  (axi_trk_wr_beat_addr),
      .axi_trk_wr_size       (axi_trk_wr_size),
      .axi_trk_wr_beats_m1   (axi_trk_wr_beats_m1),
      .axi_trk_wr_wrap_mask  (axi_trk_wr_wrap_mask),
      .axi_trk_wr_atop       (axi_trk_wr_atop),
      .axi_trk_wr_prot       (axi_trk_wr_prot),
      .axi_trk_wr_cache      (axi_trk_wr_cache),
      .axi_trk_wr_qos        (axi_trk_wr_qos),
      .trk_axi_line_free     (trk_axi_line_free),
      .trk_axi_line_idx      (trk_axi_line_idx),
      .pack_axi_line_free    (pack_axi_line_free),
      .pack_axi_line_idx     (pack_axi_line_idx),
      .pack_axi_rd_valid     (pack_axi_rd_valid),
      .pack_axi_rd_ready     (pack_axi_rd_ready),
      .pack_axi_rd_line      (pack_axi_rd_line),
      .axi_pack_rd_data_valid(axi_pack_rd_data_valid),
      .axi_pack_rd_data      (axi_pack_rd_data),
      .trk_axi_r_valid       (trk_axi_r_valid),
      .trk_axi_r_ready       (trk_axi_r_ready),
      .trk_axi_r_id          (trk_axi_r_id),
      .trk_axi_r_data        (trk_axi_r_data),
      .trk_axi_r_resp        (trk_axi_r_resp),
      .trk_axi_r_last        (trk_axi_r_last),
      .trk_axi_b_valid       (trk_axi_b_valid),
      .trk_axi_b_ready       (trk_axi_b_ready),
      .trk_axi_b_id          (trk_axi_b_id),
      .trk_axi_b_resp        (trk_axi_b_resp),
      .axi_evt_decerr        (axi_evt_decerr),
      .axi_evt_slverr        (axi_evt_slverr)
  );

  // ==========================================================================
  // Outbound tracker
  // ==========================================================================
  dsl_ob_trk u_ob_trk (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_node_id         (cfg_node_id),
      .cfg_id_set          (cfg_id_set),
      .cfg_tmo_tick        (cfg_tmo_tick),
      .cfg_abort_bound     (cfg_abort_bound),
      .cfg_quarantine      (cfg_quarantine),
      .lnk_up              (lnk_up),
      .lnk_loss            (lnk_loss),
      .axi_trk_rd_valid    (axi_trk_rd_valid),
      .axi_trk_rd_ready    (axi_trk_rd_ready),
      .axi_trk_rd_id       (axi_trk_rd_id),
      .axi_trk_rd_dst      (axi_trk_rd_dst),
      .axi_trk_rd_addr     (axi_trk_rd_addr),
      .axi_trk_rd_nbm1     (axi_trk_rd_nbm1),
      .axi_trk_rd_err      (axi_trk_rd_err),
      .axi_trk_rd_last     (axi_trk_rd_last),
      .axi_trk_rd_beat_addr(axi_trk_rd_beat_addr),
      .axi_trk_rd_size     (axi_trk_rd_size),
      .axi_trk_rd_beats_m1 (axi_trk_rd_beats_m1),
      .axi_trk_rd_wrap_mask(axi_trk_rd_wrap_mask),
      .axi_trk_rd_prot     (axi_trk_rd_prot),
      .axi_trk_rd_cache    (axi_trk_rd_cache),
      .axi_trk_rd_qos      (axi_trk_rd_qos),
      .axi_trk_wr_valid    (axi_trk_wr_valid),
      .axi_trk_wr_ready    (axi_trk_wr_ready),
      .axi_trk_wr_atomic   (axi_trk_wr_atomic),
      .axi_trk_wr_id       (axi_trk_wr_id),
      .axi_trk_wr_dst      (axi_trk_wr_dst),
      .axi_trk_wr_addr     (axi_trk_wr_addr),
      .axi_trk_wr_nbm1     (axi_trk_wr_nbm1),
      .axi_trk_wr_full     (axi_trk_wr_full),
      .axi_trk_wr_line     (axi_trk_wr_line),
      .axi_trk_wr_err      (axi_trk_wr_err),
      .axi_trk_wr_last     (axi_trk_wr_last),
      .axi_trk_wr_beat_addr(axi_trk_wr_beat_addr),
      .axi_trk_wr_size     (axi_trk_wr_size),
      .axi_trk_wr_beats_m1 (axi_trk_wr_beats_m1),
      .axi_trk_wr_wrap_mask(axi_trk_wr_wrap_mask),
      .axi_trk_wr_atop     (axi_trk_wr_atop),
      .axi_trk_wr_prot     (axi_trk_wr_prot),
      .axi_trk_wr_cache    (axi_trk_wr_cache),
      .axi_trk_wr_qos      (axi_trk_wr_qos),
      .trk_axi_line_free   (trk_axi_line_free),
      .trk_axi_line_idx    (trk_axi_line_idx),
      .trk_axi_r_valid     (trk_axi_r_valid),
      .trk_axi_r_ready     (trk_axi_r_ready),
      .trk_axi_r_id        (trk_axi_r_id),
      .trk_axi_r_data      (trk_axi_r_data),
      .trk_axi_r_resp      (trk_axi_r_resp),
      .trk_axi_r_last      (trk_axi_r_last),
      .trk_axi_b_valid     (trk_axi_b_valid),
      .trk_axi_b_ready     (trk_axi_b_ready),
      .trk_axi_b_id        (trk_axi_b_id),
      .trk_axi_b_resp      (trk_axi_b_resp),
      .trk_pack_req_valid  (trk_pack_req_valid),
      .trk_pack_req_ready  (trk_pack_req_ready),
      .trk_pack_req_hdr    (trk_pack_req_hdr),
      .trk_pack_req_line   (trk_pack_req_line),
      .pack_trk_start      (pack_trk_start),
      .pack_trk_start_write(pack_trk_start_write),
      .pack_trk_start_tag  (pack_trk_start_tag),
      .pack_trk_drop       (pack_trk_drop),
      .pack_trk_drop_write (pack_trk_drop_write),
      .pack_trk_drop_tag   (pack_trk_drop_tag),
      .unpk_trk_valid      (unpk_trk_valid),
      .unpk_trk_hdr        (unpk_trk_hdr),
      .unpk_trk_data       (unpk_trk_data),
      .trk_crd_free        (trk_crd_free),
      .trk_evt_stale       (trk_evt_stale),
      .trk_evt_timeout     (trk_evt_timeout),
      .trk_evt_abort       (trk_evt_abort)
  );

  // ==========================================================================
  // Transmit packer
  // ==========================================================================
  dsl_tx_pack u_tx_pack (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .lnk_up                (lnk_up),
      .lnk_loss              (lnk_loss),
      .pack_lnk_ready        (pack_lnk_ready),
      .trk_pack_req_valid    (trk_pack_req_valid),
      .trk_pack_req_ready    (trk_pack_req_ready),
      .trk_pack_req_hdr      (trk_pack_req_hdr),
      .trk_pack_req_line     (trk_pack_req_line),
      .pack_trk_start        (pack_trk_start),
      .pack_trk_start_write  (pack_trk_start_write),
      .pack_trk_start_tag    (pack_trk_start_tag),
      .pack_trk_drop         (pack_trk_drop),
      .pack_trk_drop_write   (pack_trk_drop_write),
      .pack_trk_drop_tag     (pack_trk_drop_tag),
      .pack_axi_rd_valid     (pack_axi_rd_valid),
      .pack_axi_rd_ready     (pack_axi_rd_ready),
      .pack_axi_rd_line      (pack_axi_rd_line),
      .axi_pack_rd_data_valid(axi_pack_rd_data_valid),
      .axi_pack_rd_data      (axi_pack_rd_data),
      .pack_axi_line_free    (pack_axi_line_free),
      .pack_axi_line_idx     (pack_axi_line_idx),
      .exe_pack_rsp_valid    (exe_pack_rsp_valid),
      .exe_pack_rsp_ready    (exe_pack_rsp_ready),
      .exe_pack_rsp_hdr      (exe_pack_rsp_hdr),
      .exe_pack_rsp_data     (exe_pack_rsp_data),
      .mgt_pack_valid        (mgt_pack_valid),
      .mgt_pack_ready        (mgt_pack_ready),
      .mgt_pack_msg          (mgt_pack_msg),
      .crd_pack_avail        (crd_pack_avail),
      .crd_pack_more         (crd_pack_more),
      .pack_crd_consume      (pack_crd_consume),
      .crd_pack_ret_valid    (crd_pack_ret_valid),
      .crd_pack_ret_vc       (crd_pack_ret_vc),
      .crd_pack_ret_cnt      (crd_pack_ret_cnt),
      .pack_crd_ret_ready    (pack_crd_ret_ready),
      .pack_rply_valid       (pack_rply_valid),
      .pack_rply_ready       (pack_rply_ready),
      .pack_rply_body        (pack_rply_body),
      .pack_rply_cvc         (pack_rply_cvc),
      .pack_rply_ccnt        (pack_rply_ccnt),
      .pack_evt_rsp_flush    (pack_evt_rsp_flush)
  );

  // ==========================================================================
  // Receive unpacker
  // ==========================================================================
  dsl_rx_unpk u_rx_unpk (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .lnk_loss          (lnk_loss),
      .chk_unpk_valid    (chk_unpk_valid),
      .chk_unpk_flit     (chk_unpk_flit),
      .unpk_crd_ret_valid(unpk_crd_ret_valid),
      .unpk_crd_ret_vc   (unpk_crd_ret_vc),
      .unpk_crd_ret_cnt  (unpk_crd_ret_cnt),
      .unpk_crd_msg      (unpk_crd_msg),
      .unpk_trk_valid    (unpk_trk_valid),
      .unpk_trk_hdr      (unpk_trk_hdr),
      .unpk_trk_data     (unpk_trk_data),
      .unpk_exe_valid    (unpk_exe_valid),
      .unpk_exe_err      (unpk_exe_err),
      .unpk_exe_hdr      (unpk_exe_hdr),
      .unpk_exe_data     (unpk_exe_data),
      .unpk_exe_mask     (unpk_exe_mask),
      .unpk_mgt_valid    (unpk_mgt_valid),
      .unpk_mgt_msg      (unpk_mgt_msg),
      .unpk_evt_malformed(unpk_evt_malformed)
  );

  // ==========================================================================
  // Inbound executor
  // ==========================================================================
  dsl_ib_exe u_ib_exe (
      .clk               (clk),
      .rst_n             (rst_sync_n),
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
      .exe_csr_fw_rdata  (exe_csr_fw_rdata),
      .unpk_exe_valid    (unpk_exe_valid),
      .unpk_exe_err      (unpk_exe_err),
      .unpk_exe_hdr      (unpk_exe_hdr),
      .unpk_exe_data     (unpk_exe_data),
      .unpk_exe_mask     (unpk_exe_mask),
      .exe_crd_free      (exe_crd_free),
      .exe_pack_rsp_valid(exe_pack_rsp_valid),
      .exe_pack_rsp_ready(exe_pack_rsp_ready),
      .exe_pack_rsp_hdr  (exe_pack_rsp_hdr),
      .exe_pack_rsp_data (exe_pack_rsp_data),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awatop      (m_axi_awatop),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .exe_evt_denied    (exe_evt_denied),
      .exe_evt_nowin     (exe_evt_nowin),
      .exe_evt_dstmis    (exe_evt_dstmis),
      .exe_evt_stale     (exe_evt_stale),
      .exe_evt_stray     (exe_evt_stray)
  );

  // ==========================================================================
  // Management agent
  // ==========================================================================
  dsl_mgt u_mgt (
      .clk               (clk),
      .rst_n             (rst_sync_n),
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

endmodule
