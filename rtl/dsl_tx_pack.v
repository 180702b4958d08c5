// ============================================================================
// dsl_tx_pack.v : transmit packer, VC queues and flit body filling
// ============================================================================

module dsl_tx_pack (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          lnk_up,
    input  wire          lnk_loss,
    output wire          pack_lnk_ready,
    input  wire          trk_pack_req_valid,
    output wire          trk_pack_req_ready,
    input  wire [ 127:0] trk_pack_req_hdr,
    input  wire [   5:0] trk_pack_req_line,
    output wire          pack_trk_start,
    output wire          pack_trk_start_write,
    output wire [   7:0] pack_trk_start_tag,
    output wire          pack_trk_drop,
    output wire          pack_trk_drop_write,
    output wire [   7:0] pack_trk_drop_tag,
    output wire          pack_axi_rd_valid,
    input  wire          pack_axi_rd_ready,
    output wire [   5:0] pack_axi_rd_line,
    input  wire          axi_pack_rd_data_valid,
    input  wire [2303:0] axi_pack_rd_data,
    output wire          pack_axi_line_free,
    output wire [   5:0] pack_axi_line_idx,
    input  wire          exe_pack_rsp_valid,
    output wire          exe_pack_rsp_ready,
    input  wire [  63:0] exe_pack_rsp_hdr,
    input  wire [2047:0] exe_pack_rsp_data,
    input  wire          mgt_pack_valid,
    output wire          mgt_pack_ready,
    input  wire [ 319:0] mgt_pack_msg,
    input  wire [   2:0] crd_pack_avail,
    input  wire [   2:0] crd_pack_more,
    output wire [   2:0] pack_crd_consume,
    input  wire          crd_pack_ret_valid,
    input  wire [   1:0] crd_pack_ret_vc,
    input  wire [   7:0] crd_pack_ret_cnt,
    output wire          pack_crd_ret_ready,
    output wire          pack_rply_valid,
    input  wire          pack_rply_ready,
    output wire [ 959:0] pack_rply_body,
    output wire [   1:0] pack_rply_cvc,
    output wire [   7:0] pack_rply_ccnt,

    // Responses flushed at a link loss
    output wire [1:0] pack_evt_rsp_flush
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The unit is divided along its registers into six layout partitions.
  // Every signal between the instances leaves a flop, except the response
  // ready, which is formed from flops of the slot control.
  wire [   REQ_HDR_W-1:0] req_hdr0;
  wire [   REQ_HDR_W-1:0] req_hdr1;
  wire [    PK_SLOTS-1:0] req_has_line;
  wire                    line_load;
  wire                    line_partial;
  wire [      QLEN_W-1:0] line_quanta;
  wire [             4:0] line_offset;
  wire [REQ_DATA_Q*QUANT_W-1:0] req_data;
  wire [RSP_STREAM_W-1:0] rsp_stream;
  wire [   MGT_MSG_W-1:0] mgt_msg0;
  wire [   MGT_MSG_W-1:0] mgt_msg1;
  wire                    plan_valid;
  wire                    skid_free;
  wire [      PK_VCS-1:0] plan_start;
  wire [PK_VCS*POS_W-1:0] plan_pos;
  wire [      PK_VCS-1:0] plan_slot;
  wire                    plan_spill;
  wire [        VC_W-1:0] plan_spill_vc;
  wire [        VC_W-1:0] plan_cvc;
  wire [      CCNT_W-1:0] plan_ccnt;
  wire [      BODY_W-1:0] cont_body;
  wire [      BODY_W-1:0] cont_rest_body;

  // --------------------------------------------------------------------------
  // Slot control and fill decision
  // --------------------------------------------------------------------------
  dsl_tx_pack_ctl u_ctl (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .pack_axi_line_free    (pack_axi_line_free),
      .pack_axi_line_idx     (pack_axi_line_idx),
      .exe_pack_rsp_valid    (exe_pack_rsp_valid),
      .exe_pack_rsp_ready    (exe_pack_rsp_ready),
      .exe_pack_rsp_len      (exe_pack_rsp_hdr[MQ_LEN_LSB+:QLEN_W]),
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
      .pack_rply_ready       (pack_rply_ready),
      .pack_evt_rsp_flush    (pack_evt_rsp_flush),
      .req_hdr0              (req_hdr0),
      .req_hdr1              (req_hdr1),
      .req_has_line          (req_has_line),
      .line_load             (line_load),
      .line_partial          (line_partial),
      .line_quanta           (line_quanta),
      .line_offset           (line_offset),
      .mgt_msg0              (mgt_msg0),
      .mgt_msg1              (mgt_msg1),
      .plan_valid            (plan_valid),
      .skid_free             (skid_free),
      .plan_start            (plan_start),
      .plan_pos              (plan_pos),
      .plan_slot             (plan_slot),
      .plan_spill            (plan_spill),
      .plan_spill_vc         (plan_spill_vc),
      .plan_cvc              (plan_cvc),
      .plan_ccnt             (plan_ccnt)
  );

  // --------------------------------------------------------------------------
  // Slot data
  // --------------------------------------------------------------------------
  dsl_tx_pack_line u_line (
      .clk    (clk),
      .load   (line_load),
      .partial(line_partial),
      .quanta (line_quanta),
      .offset (line_offset),
      .rd_data(axi_pack_rd_data),
      .data   (req_data)
  );

  dsl_tx_pack_rsp_data u_rsp_data (
      .clk        (clk),
      .in_valid   (exe_pack_rsp_valid),
      .in_ready   (exe_pack_rsp_ready),
      .in_hdr     (exe_pack_rsp_hdr),
      .in_data    (exe_pack_rsp_data),
      .slot_stream(rsp_stream)
  );

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------
  // The continuation register is held in two bit ranges, the body that
  // leaves next and the rest, one partition each. The shift from the rest
  // into the next body runs from register to register.
  dsl_tx_pack_cont #(
      .LSB  (0),
      .WIDTH(BODY_W)
  ) u_cont_next (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (lnk_loss),
      .plan_valid   (plan_valid),
      .skid_free    (skid_free),
      .plan_start   (plan_start),
      .plan_pos     (plan_pos),
      .plan_slot    (plan_slot),
      .plan_spill   (plan_spill),
      .plan_spill_vc(plan_spill_vc),
      .req_hdr0     (req_hdr0),
      .req_hdr1     (req_hdr1),
      .req_has_line (req_has_line),
      .req_data     (req_data),
      .rsp_stream   (rsp_stream),
      .mgt_msg0     (mgt_msg0),
      .mgt_msg1     (mgt_msg1),
      .shift_in     (cont_rest_body),
      .shift_out    (cont_body)
  );

  dsl_tx_pack_cont #(
      .LSB  (BODY_W),
      .WIDTH(CONT_W - BODY_W)
  ) u_cont_rest (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (lnk_loss),
      .plan_valid   (plan_valid),
      .skid_free    (skid_free),
      .plan_start   (plan_start),
      .plan_pos     (plan_pos),
      .plan_slot    (plan_slot),
      .plan_spill   (plan_spill),
      .plan_spill_vc(plan_spill_vc),
      .req_hdr0     (req_hdr0),
      .req_hdr1     (req_hdr1),
      .req_has_line (req_has_line),
      .req_data     (req_data),
      .rsp_stream   (rsp_stream),
      .mgt_msg0     (mgt_msg0),
      .mgt_msg1     (mgt_msg1),
      .shift_in     ({BODY_W{1'b0}}),
      .shift_out    (cont_rest_body)
  );

  dsl_tx_pack_body u_body (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (lnk_loss),
      .lnk_up      (lnk_up),
      .plan_valid  (plan_valid),
      .plan_start  (plan_start),
      .plan_pos    (plan_pos),
      .plan_slot   (plan_slot),
      .plan_cvc    (plan_cvc),
      .plan_ccnt   (plan_ccnt),
      .req_hdr0    (req_hdr0),
      .req_hdr1    (req_hdr1),
      .req_has_line(req_has_line),
      .req_data    (req_data),
      .rsp_stream  (rsp_stream),
      .mgt_msg0    (mgt_msg0),
      .mgt_msg1    (mgt_msg1),
      .cont_body   (cont_body),
      .out_valid   (pack_rply_valid),
      .out_ready   (pack_rply_ready),
      .out_body    (pack_rply_body),
      .out_cvc     (pack_rply_cvc),
      .out_ccnt    (pack_rply_ccnt)
  );

endmodule
