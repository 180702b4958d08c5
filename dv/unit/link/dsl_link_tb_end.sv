// ============================================================================
// dsl_link_tb_end.sv : one link-layer end of the link testbench
// ============================================================================

module dsl_link_tb_end #(
    parameter int WITH_LNK = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] cfg_replay_tmo,
    input logic [3:0] cfg_retrain_limit,
    input logic [7:0] cfg_ack_count,
    input logic [7:0] cfg_ack_timer,
    input logic cfg_link_en,
    input logic [11:0] cfg_param_interval,
    input logic [23:0] cfg_retrain_tmo,
    input logic pcs_locked,
    input logic pcs_tx_ready,
    input logic pcs_rx_valid,
    input logic [1023:0] pcs_rx_flit,
    input logic pcs_rx_uncorr,
    input logic pack_rply_valid,
    input logic [959:0] pack_rply_body,
    input logic [1:0] pack_rply_cvc,
    input logic [7:0] pack_rply_ccnt,
    input logic tb_lnk_up,
    input logic tb_lnk_loss,
    input logic tb_lnk_resume,
    input logic [2:0] tb_lnk_state,
    input logic [7:0] tb_lnk_epoch,
    input logic [7:0] tb_lnk_peer_epoch,
    input logic tb_ctrl_valid,
    input logic [959:0] tb_ctrl_body,
    input logic exe_lnk_ready,
    input logic pack_lnk_ready,
    input logic [8:0] crd_adv,
    input logic ovr_en,
    input logic ovr_ack_valid,
    input logic [9:0] ovr_ack_seq,
    input logic ovr_nak,
    output logic pcs_tx_valid,
    output logic [1023:0] pcs_tx_flit,
    output logic pcs_enable,
    output logic pcs_retrain,
    output logic pack_rply_ready,
    output logic chk_unpk_valid,
    output logic [991:0] chk_unpk_flit,
    output logic chk_evt_crc,
    output logic chk_evt_seq,
    output logic chk_evt_dup,
    output logic rply_evt_replay,
    output logic rply_evt_retrain,
    output logic lnk_up,
    output logic lnk_loss,
    output logic lnk_resume,
    output logic lnk_attach,
    output logic lnk_detach,
    output logic lnk_capture,
    output logic lnk_peer_valid,
    output logic [8:0] lnk_peer_req,
    output logic [2:0] lnk_state,
    output logic [7:0] lnk_epoch,
    output logic [7:0] lnk_peer_epoch,
    output logic lnk_ctrl_valid,
    output logic lnk_ctrl_ready,
    output logic retrain_req,
    output logic chk_nak_req,
    output logic [9:0] chk_rx_ack,
    output logic chk_good,
    output logic chk_ctrl_valid,
    output logic [3:0] chk_ctrl_type,
    output logic chk_ack_valid,
    output logic dbg_rply_active,
    output logic [9:0] dbg_read_seq,
    output logic [9:0] dbg_ack_seq,
    output logic [9:0] dbg_next_seq,
    output logic dbg_tmr_expire,
    output logic dbg_retrain_req,
    output logic [2:0] dbg_occ,
    output logic dbg_ram_en,
    output logic dbg_ram_we,
    output logic [7:0] dbg_ram_addr,
    output logic [1023:0] dbg_ram_wdata,
    output logic dbg_sel_rply,
    output logic dbg_sel_new
);

  `include "dsl_defs.vh"

  logic         tx_ack_valid;
  logic [  9:0] tx_ack_seq;
  logic         tx_nak;
  logic [  9:0] chk_ack_seq;
  logic         chk_nak;
  logic         chk_ack_req;
  logic [959:0] chk_ctrl_body;
  logic [ 63:0] lnk_ctrl_q0;
  logic [959:0] lnk_ctrl_body;

  // Ack path from the paired receiver or from the testbench
  assign tx_ack_valid = ovr_en ? ovr_ack_valid : chk_ack_valid;
  assign tx_ack_seq   = ovr_en ? ovr_ack_seq : chk_ack_seq;
  assign tx_nak       = ovr_en ? ovr_nak : chk_nak;

  if (WITH_LNK != 0) begin : g_lnk
    logic [8:0] peer_rsp;
    logic [8:0] peer_mgt;

    dsl_lnk u_lnk (
        .clk                 (clk),
        .rst_n               (rst_n),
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
        .lnk_rply_ctrl_valid (lnk_ctrl_valid),
        .lnk_rply_ctrl_ready (lnk_ctrl_ready),
        .lnk_rply_ctrl_body  (lnk_ctrl_body),
        .rply_lnk_retrain_req(retrain_req),
        .chk_lnk_good        (chk_good),
        .chk_lnk_ctrl_valid  (chk_ctrl_valid),
        .chk_lnk_ctrl_body   (chk_ctrl_body),
        .exe_lnk_ready       (exe_lnk_ready),
        .pack_lnk_ready      (pack_lnk_ready),
        .lnk_crd_capture     (lnk_capture),
        .crd_lnk_adv_req     (crd_adv),
        .crd_lnk_adv_rsp     (crd_adv + 9'd1),
        .crd_lnk_adv_mgt     (9'd4),
        .lnk_crd_peer_valid  (lnk_peer_valid),
        .lnk_crd_peer_req    (lnk_peer_req),
        .lnk_crd_peer_rsp    (peer_rsp),
        .lnk_crd_peer_mgt    (peer_mgt)
    );
  end else begin : g_no_lnk
    assign lnk_up = tb_lnk_up;
    assign lnk_loss = tb_lnk_loss;
    assign lnk_resume = tb_lnk_resume;
    assign lnk_state = tb_lnk_state;
    assign lnk_epoch = tb_lnk_epoch;
    assign lnk_peer_epoch = tb_lnk_peer_epoch;
    assign lnk_ctrl_q0 = {
      CTRL_MAGIC, 24'd0, tb_lnk_peer_epoch, tb_lnk_epoch, 1'b0, tb_lnk_state, 4'd0
    };
    assign lnk_ctrl_valid = tb_ctrl_valid;
    assign lnk_ctrl_body = tb_ctrl_body;
    assign pcs_enable = 1'b1;
    assign pcs_retrain = 1'b0;
    assign lnk_attach = 1'b0;
    assign lnk_detach = 1'b0;
    assign lnk_capture = 1'b0;
    assign lnk_peer_valid = 1'b0;
    assign lnk_peer_req = 9'd0;
  end

  dsl_tx_rply u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_replay_tmo      (cfg_replay_tmo),
      .cfg_retrain_limit   (cfg_retrain_limit),
      .cfg_ack_count       (cfg_ack_count),
      .cfg_ack_timer       (cfg_ack_timer),
      .lnk_up              (lnk_up),
      .lnk_loss            (lnk_loss),
      .lnk_resume          (lnk_resume),
      .lnk_ctrl_q0         (lnk_ctrl_q0),
      .lnk_rply_ctrl_valid (lnk_ctrl_valid),
      .lnk_rply_ctrl_ready (lnk_ctrl_ready),
      .lnk_rply_ctrl_body  (lnk_ctrl_body),
      .rply_lnk_retrain_req(retrain_req),
      .pack_rply_valid     (pack_rply_valid),
      .pack_rply_ready     (pack_rply_ready),
      .pack_rply_body      (pack_rply_body),
      .pack_rply_cvc       (pack_rply_cvc),
      .pack_rply_ccnt      (pack_rply_ccnt),
      .chk_rply_ack_valid  (tx_ack_valid),
      .chk_rply_ack_seq    (tx_ack_seq),
      .chk_rply_nak        (tx_nak),
      .chk_rply_rx_ack     (chk_rx_ack),
      .chk_rply_nak_req    (chk_nak_req),
      .chk_rply_ack_req    (chk_ack_req),
      .pcs_locked          (pcs_locked),
      .pcs_tx_valid        (pcs_tx_valid),
      .pcs_tx_ready        (pcs_tx_ready),
      .pcs_tx_flit         (pcs_tx_flit),
      .rply_evt_replay     (rply_evt_replay),
      .rply_evt_retrain    (rply_evt_retrain)
  );

  dsl_rx_chk u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .pcs_locked        (pcs_locked),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_flit       (pcs_rx_flit),
      .pcs_rx_uncorr     (pcs_rx_uncorr),
      .lnk_state         (lnk_state),
      .lnk_loss          (lnk_loss),
      .lnk_epoch         (lnk_epoch),
      .lnk_peer_epoch    (lnk_peer_epoch),
      .chk_rply_ack_valid(chk_ack_valid),
      .chk_rply_ack_seq  (chk_ack_seq),
      .chk_rply_nak      (chk_nak),
      .chk_rply_rx_ack   (chk_rx_ack),
      .chk_rply_nak_req  (chk_nak_req),
      .chk_rply_ack_req  (chk_ack_req),
      .chk_lnk_good      (chk_good),
      .chk_lnk_ctrl_valid(chk_ctrl_valid),
      .chk_lnk_ctrl_body (chk_ctrl_body),
      .chk_unpk_valid    (chk_unpk_valid),
      .chk_unpk_flit     (chk_unpk_flit),
      .chk_evt_crc       (chk_evt_crc),
      .chk_evt_seq       (chk_evt_seq),
      .chk_evt_dup       (chk_evt_dup)
  );

  assign chk_ctrl_type   = chk_ctrl_body[3:0];

  // Internal state, used only to time stimulus
  assign dbg_rply_active = u_tx.rply_active_q;
  assign dbg_read_seq    = u_tx.read_seq_q;
  assign dbg_ack_seq     = u_tx.ack_seq_q;
  assign dbg_next_seq    = u_tx.next_seq_q;
  assign dbg_tmr_expire  = u_tx.tmr_expire_q;
  assign dbg_retrain_req = u_tx.retrain_req_q;
  assign dbg_occ         = u_tx.occ_q;
  assign dbg_ram_en      = u_tx.u_ram.en;
  assign dbg_ram_we      = u_tx.u_ram.we;
  assign dbg_ram_addr    = u_tx.u_ram.addr;
  assign dbg_ram_wdata   = u_tx.u_ram.wdata;
  assign dbg_sel_rply    = u_tx.sel_rply;
  assign dbg_sel_new     = u_tx.sel_new;

endmodule
