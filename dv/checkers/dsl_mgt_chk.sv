// ============================================================================
// dsl_mgt_chk.sv : handshakes, buffer and credit checks for dsl_mgt
// ============================================================================

module dsl_mgt_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lnk_loss,
    input logic         unpk_mgt_valid,
    input logic         mgt_crd_free,
    input logic         mgt_pack_valid,
    input logic         mgt_pack_ready,
    input logic [319:0] mgt_pack_msg,
    input logic         mgt_csr_req_valid,
    input logic         mgt_csr_req_ready,
    input logic [  2:0] mgt_csr_req_op,
    input logic [ 15:0] mgt_csr_req_addr,
    input logic [ 31:0] mgt_csr_req_wdata,
    input logic [ 31:0] mgt_csr_req_mgr,
    input logic         csr_mgt_rsp_valid,
    input logic         mgt_evt_bad,
    input logic         mgt_evt_ntf_sent,
    input logic         mgt_evt_ntf_resent,
    input logic [  3:0] used,
    input logic [  1:0] write_ptr,
    input logic         busy,
    input logic         out_ntf
);

  // Assertions start with the first reset, so random power-up state before
  // it is not checked
  // The reset record is a queue because it starts empty, while a flag would
  // start random. Time 0 is skipped, because there each port copy of rst_n
  // starts at its own random value and can show an edge that the design
  // never saw.
  logic reset_seen[$];
  logic armed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end
  assign armed = rst_n && (reset_seen.size() != 0);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  // A notification still offered at a loss is withdrawn with its round
  a_pack_hold :
  assert property (@(posedge clk) disable iff (!armed)
                   mgt_pack_valid && !mgt_pack_ready && !(lnk_loss && out_ntf) |=>
                   mgt_pack_valid && $stable(
      mgt_pack_msg
  ))
  else $error("dsl_mgt_chk: message withdrawn or changed before tx_pack took it");

  a_csr_hold :
  assert property (@(posedge clk) disable iff (!armed)
                   mgt_csr_req_valid && !mgt_csr_req_ready |=> mgt_csr_req_valid &&
                   $stable(
      {mgt_csr_req_op, mgt_csr_req_addr, mgt_csr_req_wdata, mgt_csr_req_mgr}
  ))
  else $error("dsl_mgt_chk: register operation withdrawn or changed before acceptance");

  a_response_format :
  assert property (@(posedge clk) disable iff (!armed)
                   mgt_pack_valid |-> mgt_pack_msg[11:0] == {6'd5, out_ntf ? 6'h32 : 6'h31})
  else $error("dsl_mgt_chk: output is not a five-quantum MGT_RSP or MGT_NTF");

  a_ntf_count_once :
  assert property (@(posedge clk) disable iff (!armed) !(mgt_evt_ntf_sent && mgt_evt_ntf_resent))
  else $error("dsl_mgt_chk: one notification counted as sent and resent");

  // --------------------------------------------------------------------------
  // Buffer and credits
  // --------------------------------------------------------------------------
  a_buffer_overflow :
  assert property (@(posedge clk) disable iff (!armed) unpk_mgt_valid |-> !used[write_ptr])
  else $error("dsl_mgt_chk: packet arrived with the buffer full");

  a_one_operation :
  assert property (@(posedge clk) disable iff (!armed) csr_mgt_rsp_valid |-> busy)
  else $error("dsl_mgt_chk: register response without an operation outstanding");

  a_bad_frees :
  assert property (@(posedge clk) disable iff (!armed) mgt_evt_bad |-> mgt_crd_free)
  else $error("dsl_mgt_chk: dropped packet counted without freeing its slot");

  // Packets held, from arrival to the credit free
  int held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + int'(unpk_mgt_valid) - int'(mgt_crd_free);
    end
  end

  a_credit_bounds :
  assert property (@(posedge clk) disable iff (!armed) held >= 0 && held <= 4)
  else $error("dsl_mgt_chk: %0d packets held against four credits", held);

  a_free_with_packet :
  assert property (@(posedge clk) disable iff (!armed) mgt_crd_free |-> held > 0)
  else $error("dsl_mgt_chk: slot freed with no packet held");

  c_four_held :
  cover property (@(posedge clk) armed && held == 4);
  c_pack_stall :
  cover property (@(posedge clk) armed && mgt_pack_valid && !mgt_pack_ready && held == 4);
  c_ntf_behind_stall :
  cover property (@(posedge clk) armed && mgt_pack_valid && !mgt_pack_ready && out_ntf && held > 0);

  // Responses sent, by addressing, operation and status
  logic        rsp_out;
  logic        rsp_path;
  logic [ 2:0] rsp_op;
  logic [ 1:0] rsp_status;
  logic [15:0] rsp_paddr;

  assign rsp_out    = armed && mgt_pack_valid && mgt_pack_ready && mgt_pack_msg[5:0] == 6'h31;
  assign rsp_path   = mgt_pack_msg[32];
  assign rsp_op     = mgt_pack_msg[35:33];
  assign rsp_status = mgt_pack_msg[37:36];
  assign rsp_paddr  = mgt_pack_msg[111:96];

  c_mgt_path_read :
  cover property (@(posedge clk) rsp_out && rsp_path && rsp_op == 3'd0 && rsp_status == 2'd0);
  c_mgt_path_write :
  cover property (@(posedge clk) rsp_out && rsp_path && rsp_op == 3'd1 && rsp_status == 2'd0);
  c_mgt_id_read :
  cover property (@(posedge clk) rsp_out && !rsp_path && rsp_op == 3'd0 && rsp_status == 2'd0);
  c_mgt_id_write :
  cover property (@(posedge clk) rsp_out && !rsp_path && rsp_op == 3'd1 && rsp_status == 2'd0);
  c_mgt_claim_won :
  cover property (@(posedge clk) rsp_out && rsp_op == 3'd2 && rsp_paddr == 16'h000C &&
                  rsp_status == 2'd0);
  c_mgt_claim_lost :
  cover property (@(posedge clk) rsp_out && rsp_op == 3'd2 && rsp_paddr == 16'h000C &&
                  rsp_status == 2'd1 && mgt_pack_msg[287:256] != 32'd0);

endmodule

bind dsl_mgt dsl_mgt_chk u_dsl_mgt_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_loss          (lnk_loss),
    .unpk_mgt_valid    (unpk_mgt_valid),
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
    .mgt_evt_bad       (mgt_evt_bad),
    .mgt_evt_ntf_sent  (mgt_evt_ntf_sent),
    .mgt_evt_ntf_resent(mgt_evt_ntf_resent),
    .used              (used_q),
    .write_ptr         (write_ptr_q),
    .busy              (busy_q),
    .out_ntf           (out_ntf_q)
);
