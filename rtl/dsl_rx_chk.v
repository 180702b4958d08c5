// ============================================================================
// dsl_rx_chk.v : receive CRC and sequence check, NAK request
// ============================================================================

module dsl_rx_chk (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          pcs_locked,
    input  wire          pcs_rx_valid,
    input  wire [1023:0] pcs_rx_flit,
    input  wire          pcs_rx_uncorr,
    input  wire [   2:0] lnk_state,
    input  wire          lnk_loss,
    input  wire [   7:0] lnk_epoch,
    input  wire [   7:0] lnk_peer_epoch,
    output wire          chk_rply_ack_valid,
    output wire [   9:0] chk_rply_ack_seq,
    output wire          chk_rply_nak,
    output wire [   9:0] chk_rply_rx_ack,
    output wire          chk_rply_nak_req,
    output wire          chk_rply_ack_req,
    output wire          chk_lnk_good,
    output wire          chk_lnk_ctrl_valid,
    output wire [ 959:0] chk_lnk_ctrl_body,
    output wire          chk_unpk_valid,
    output wire [ 991:0] chk_unpk_flit,
    output wire          chk_evt_crc,
    output wire          chk_evt_seq,
    output wire          chk_evt_dup
);

  // Shared table, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [SEQ_W-1:0] SEQ_LAST = SEQ_MOD[SEQ_W-1:0] - 1'b1;
  localparam integer SIDE_W = FLIT_W + 1;

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg              in_valid_q;
  reg [FLIT_W-1:0] in_flit_q;
  reg              in_uncorr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pcs_rx_valid & pcs_locked;
    end
  end

  always @(posedge clk) begin
    if (pcs_rx_valid & pcs_locked) begin
      in_flit_q   <= pcs_rx_flit;
      in_uncorr_q <= pcs_rx_uncorr;
    end
  end

  // ==========================================================================
  // CRC, two stages
  // ==========================================================================
  wire              crc_valid;
  wire [ CRC_W-1:0] crc_value;
  wire [SIDE_W-1:0] crc_side;

  dsl_crc32 #(
      .DATA_WIDTH(CRC_DATA_W),
      .SIDE_WIDTH(SIDE_W)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid_q),
      .in_data  (in_flit_q[CRC_DATA_W-1:0]),
      .in_side  ({in_uncorr_q, in_flit_q}),
      .out_valid(crc_valid),
      .out_crc  (crc_value),
      .out_side (crc_side)
  );

  // ==========================================================================
  // Check stage
  // ==========================================================================
  wire [FLIT_W-1:0] flit = crc_side[FLIT_W-1:0];
  wire uncorr = crc_side[FLIT_W];
  wire crc_good = crc_valid & ~uncorr & (crc_value == flit[CRC_LSB+:CRC_W]);
  wire crc_bad = crc_valid & ~crc_good;

  wire kind_ctrl = flit[FH_KIND];
  wire [SEQ_W-1:0] hdr_seq = flit[FH_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] hdr_ack = flit[FH_ACK_LSB+:SEQ_W];
  wire hdr_nak = flit[FH_NAK];

  wire [3:0] ctrl_type = flit[BODY_LSB+CQ_TYPE_LSB+:4];
  wire ctrl_known = (ctrl_type == CTRL_IDLE) | (ctrl_type == CTRL_PARAM) | (ctrl_type == CTRL_RESUME);
  wire ctrl_current = (flit[BODY_LSB+CQ_MAGIC_LSB+:16] == CTRL_MAGIC) & ctrl_known &
                      (flit[BODY_LSB+CQ_EPOCH_LSB+:EPOCH_W] == lnk_peer_epoch) &
                      (flit[BODY_LSB+CQ_PEPOCH_LSB+:EPOCH_W] == lnk_epoch);

  // DATA is taken in UP, before the peer is known UP, and in RETRAIN
  wire linked = (lnk_state == LST_UP) | (lnk_state == LST_RETRAIN);

  reg [SEQ_W-1:0] expect_q;
  reg [SEQ_W-1:0] rx_ack_q;
  reg discard_q;
  reg retrain_q;

  wire [SEQ_W-1:0] seq_dist = hdr_seq - expect_q;
  wire data_good = crc_good & ~kind_ctrl & linked;
  wire in_order = (seq_dist == {SEQ_W{1'b0}});
  wire behind = (seq_dist[SEQ_W-1:SEQ_W-2] == 2'b11);
  wire deliver = data_good & in_order;
  wire dup = data_good & behind;
  wire gap = data_good & ~in_order & ~behind;
  wire error = (crc_bad & linked) | gap;

  // The NAK-sent state clears when the link resumes from a retrain
  wire resumed = retrain_q & (lnk_state == LST_UP);
  wire discard_now = discard_q & ~resumed;

  // ==========================================================================
  // Output registers
  // ==========================================================================
  reg ack_valid_q;
  reg nak_req_q;
  reg ack_req_q;
  reg good_q;
  reg ctrl_valid_q;
  reg unpk_valid_q;
  reg evt_crc_q;
  reg evt_seq_q;
  reg evt_dup_q;
  reg [CRC_DATA_W-1:0] out_flit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q     <= {SEQ_W{1'b0}};
      rx_ack_q     <= SEQ_LAST;
      discard_q    <= 1'b0;
      retrain_q    <= 1'b0;
      ack_valid_q  <= 1'b0;
      nak_req_q    <= 1'b0;
      ack_req_q    <= 1'b0;
      good_q       <= 1'b0;
      ctrl_valid_q <= 1'b0;
      unpk_valid_q <= 1'b0;
      evt_crc_q    <= 1'b0;
      evt_seq_q    <= 1'b0;
      evt_dup_q    <= 1'b0;
    end else begin
      retrain_q    <= (lnk_state == LST_RETRAIN);
      good_q       <= crc_good;
      ctrl_valid_q <= crc_good & kind_ctrl;
      evt_crc_q    <= crc_bad;
      if (lnk_loss) begin
        expect_q     <= {SEQ_W{1'b0}};
        rx_ack_q     <= SEQ_LAST;
        discard_q    <= 1'b0;
        ack_valid_q  <= 1'b0;
        nak_req_q    <= 1'b0;
        ack_req_q    <= 1'b0;
        unpk_valid_q <= 1'b0;
        evt_seq_q    <= 1'b0;
        evt_dup_q    <= 1'b0;
      end else begin
        ack_valid_q  <= data_good | (crc_good & kind_ctrl & ctrl_current);
        unpk_valid_q <= deliver;
        nak_req_q    <= error & ~discard_now;
        ack_req_q    <= dup;
        evt_seq_q    <= gap;
        evt_dup_q    <= dup;
        if (deliver) begin
          expect_q  <= expect_q + 1'b1;
          rx_ack_q  <= hdr_seq;
          discard_q <= 1'b0;
        end else begin
          discard_q <= discard_now | error;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (crc_valid) begin
      out_flit_q <= flit[CRC_DATA_W-1:0];
    end
  end

  assign chk_rply_ack_valid = ack_valid_q;
  assign chk_rply_ack_seq   = out_flit_q[FH_ACK_LSB+:SEQ_W];
  assign chk_rply_nak       = out_flit_q[FH_NAK];
  assign chk_rply_rx_ack    = rx_ack_q;
  assign chk_rply_nak_req   = nak_req_q;
  assign chk_rply_ack_req   = ack_req_q;
  assign chk_lnk_good       = good_q;
  assign chk_lnk_ctrl_valid = ctrl_valid_q;
  assign chk_lnk_ctrl_body  = out_flit_q[BODY_LSB+:BODY_W];
  assign chk_unpk_valid     = unpk_valid_q;
  assign chk_unpk_flit      = out_flit_q;
  assign chk_evt_crc        = evt_crc_q;
  assign chk_evt_seq        = evt_seq_q;
  assign chk_evt_dup        = evt_dup_q;

  wire unused_ok = &{1'b0, hdr_ack, hdr_nak};

endmodule
