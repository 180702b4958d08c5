// ============================================================================
// dsl_mgt.v : management agent, requests executed through dsl_csr
// ============================================================================

module dsl_mgt (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  9:0] cfg_node_id,
    input  wire         lnk_loss,
    input  wire         lnk_attach,
    input  wire         lnk_detach,
    input  wire [127:0] cfg_ntf_registrant,
    input  wire [511:0] cfg_ntf_route,
    input  wire [ 63:0] cfg_ntf_interval,
    input  wire [ 63:0] cfg_ntf_timeout,
    input  wire         unpk_mgt_valid,
    input  wire [319:0] unpk_mgt_msg,
    output wire         mgt_crd_free,
    output wire         mgt_pack_valid,
    input  wire         mgt_pack_ready,
    output wire [319:0] mgt_pack_msg,
    output wire         mgt_csr_req_valid,
    input  wire         mgt_csr_req_ready,
    output wire [  2:0] mgt_csr_req_op,
    output wire [ 15:0] mgt_csr_req_addr,
    output wire [ 31:0] mgt_csr_req_wdata,
    output wire [ 31:0] mgt_csr_req_mgr,
    input  wire         csr_mgt_rsp_valid,
    input  wire [  1:0] csr_mgt_rsp_status,
    input  wire [ 31:0] csr_mgt_rsp_rdata,
    output wire         mgt_evt_bad,
    output wire         mgt_evt_ntf_sent,
    output wire         mgt_evt_ntf_resent,
    output wire         mgt_evt_ntf_tmo
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Packet buffer, one entry per MGT credit
  // --------------------------------------------------------------------------
  localparam integer ENTRIES = MGT_SLOTS;
  localparam integer PTR_W = 2;
  localparam integer VALUE_W = 32;
  localparam integer TID_W = 16;
  localparam integer ROUTE_W = 128;
  localparam integer KIND_W = 2;

  localparam [KIND_W-1:0] KIND_REQ = 2'd0;
  localparam [KIND_W-1:0] KIND_ACK = 2'd1;
  localparam [KIND_W-1:0] KIND_BAD = 2'd2;
  localparam [KIND_W-1:0] KIND_MAL = 2'd3;

  // Fields read at issue, low to high
  localparam integer IS_OP = 0;
  localparam integer IS_MGR = IS_OP + 3;
  localparam integer IS_PADDR = IS_MGR + MG_MGR_W;
  localparam integer IS_VALUE = IS_PADDR + MG_PADDR_W;
  localparam integer ISSUE_W = IS_VALUE + VALUE_W;

  // Fields read at retire, low to high
  localparam integer RT_PATH = 0;
  localparam integer RT_OP = RT_PATH + 1;
  localparam integer RT_TID = RT_OP + 3;
  localparam integer RT_SRC = RT_TID + TID_W;
  localparam integer RT_MGR = RT_SRC + NODE_W;
  localparam integer RT_PADDR = RT_MGR + MG_MGR_W;
  localparam integer RT_ROUTE = RT_PADDR + MG_PADDR_W;
  localparam integer RETIRE_W = RT_ROUTE + ROUTE_W;

  localparam [QLEN_W-1:0] MGT_LEN = MGT_MSG_QUANTA[QLEN_W-1:0];

  // Packet decode
  wire [MQ_OPC_W-1:0] in_opcode = unpk_mgt_msg[MQ_OPC_LSB+:MQ_OPC_W];
  reg  [  KIND_W-1:0] in_kind;
  wire [ ISSUE_W-1:0] in_issue;
  wire [RETIRE_W-1:0] in_retire;

  always @* begin
    case (in_opcode)
      OPC_MGT_REQ:     in_kind = KIND_REQ;
      OPC_MGT_NTF_ACK: in_kind = KIND_ACK;
      // The unpacker zeroes the opcode of a malformed message it has counted
      OPC_PAD:         in_kind = KIND_MAL;
      default:         in_kind = KIND_BAD;
    endcase
  end

  assign in_issue = {
    unpk_mgt_msg[MG_VALUE_LSB+:VALUE_W],
    unpk_mgt_msg[MG_PADDR_LSB+:MG_PADDR_W],
    unpk_mgt_msg[MG_MGR_LSB+:MG_MGR_W],
    unpk_mgt_msg[MG_OP_LSB+:3]
  };

  assign in_retire = {
    unpk_mgt_msg[MG_RLEN_LSB+:ROUTE_W],
    unpk_mgt_msg[MG_PADDR_LSB+:MG_PADDR_W],
    unpk_mgt_msg[MG_MGR_LSB+:MG_MGR_W],
    unpk_mgt_msg[MQ_SRC_LSB+:NODE_W],
    unpk_mgt_msg[MG_TID_LSB+:TID_W],
    unpk_mgt_msg[MG_OP_LSB+:3],
    unpk_mgt_msg[MG_PATH]
  };

  // Acknowledgements act on arrival and are retired like any dropped packet
  wire ack_valid = unpk_mgt_valid && (in_kind == KIND_ACK);

  // Status, reserved fields and the value's upper half are not used
  wire unused_msg = &{
    1'b0,
    unpk_mgt_msg[MQ_LEN_LSB+:QLEN_W],
    unpk_mgt_msg[MQ_DST_LSB+:NODE_W],
    unpk_mgt_msg[MG_STAT_LSB+:12],
    unpk_mgt_msg[MG_PADDR_LSB+MG_PADDR_W+:16],
    unpk_mgt_msg[MGT_MSG_W-1:MG_VALUE_LSB+VALUE_W]
  };

  // The issue and retire sides each read their own copy of the packet, so
  // each array has one write port and one read port
  reg [ISSUE_W-1:0] issue_q[0:ENTRIES-1];
  reg [RETIRE_W-1:0] retire_q[0:ENTRIES-1];
  reg [KIND_W-1:0] kind_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] used_q;
  reg [ENTRIES-1:0] issued_q;
  reg [ENTRIES-1:0] done_q;
  reg [ENTRIES-1:0] stale_q;
  reg [1:0] status_q[0:ENTRIES-1];
  reg [VALUE_W-1:0] rdata_q[0:ENTRIES-1];
  reg [NODE_W-1:0] node_q[0:ENTRIES-1];
  reg [PTR_W-1:0] write_ptr_q;
  reg [PTR_W-1:0] issue_ptr_q;
  reg [PTR_W-1:0] retire_ptr_q;

  // --------------------------------------------------------------------------
  // Issue to dsl_csr, one operation at a time, in arrival order
  // --------------------------------------------------------------------------
  reg req_valid_q;
  reg [2:0] req_op_q;
  reg [15:0] req_addr_q;
  reg [VALUE_W-1:0] req_wdata_q;
  reg [MG_MGR_W-1:0] req_mgr_q;
  reg [PTR_W-1:0] req_entry_q;
  reg busy_q;

  wire [ISSUE_W-1:0] issue_entry = issue_q[issue_ptr_q];
  wire issue_ready = used_q[issue_ptr_q] && !issued_q[issue_ptr_q] && !busy_q && !lnk_loss;
  wire issue_exec = issue_ready && (kind_q[issue_ptr_q] == KIND_REQ) && !stale_q[issue_ptr_q];
  wire issue_skip = issue_ready && !issue_exec;

  // --------------------------------------------------------------------------
  // Notifications
  // --------------------------------------------------------------------------
  wire ntf_valid;
  wire ntf_take;
  wire ntf_grant;
  wire ntf_resend;
  wire [MGT_MSG_W-1:0] ntf_msg;
  wire ntf_tmo;

  dsl_mgt_ntf u_ntf (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_node_id       (cfg_node_id),
      .cfg_ntf_registrant(cfg_ntf_registrant),
      .cfg_ntf_route     (cfg_ntf_route),
      .cfg_ntf_interval  (cfg_ntf_interval),
      .cfg_ntf_timeout   (cfg_ntf_timeout),
      .lnk_attach        (lnk_attach),
      .lnk_detach        (lnk_detach),
      .ack_valid         (ack_valid),
      .ack_tid           (unpk_mgt_msg[MG_TID_LSB+:TID_W]),
      .ack_mgr           (unpk_mgt_msg[MG_MGR_LSB+:MG_MGR_W]),
      .ntf_valid         (ntf_valid),
      .ntf_grant         (ntf_grant),
      .ntf_resend        (ntf_resend),
      .ntf_msg           (ntf_msg),
      .ntf_tmo           (ntf_tmo)
  );

  // --------------------------------------------------------------------------
  // Retire in order: a response to tx_pack, or a drop
  // --------------------------------------------------------------------------
  reg out_valid_q;
  reg out_ntf_q;
  reg out_resend_q;
  reg [MGT_MSG_W-1:0] out_msg_q;
  reg turn_ntf_q;
  reg crd_free_q;
  reg evt_bad_q;
  reg evt_sent_q;
  reg evt_resent_q;

  wire [RETIRE_W-1:0] retire_entry = retire_q[retire_ptr_q];
  wire [KIND_W-1:0] retire_kind = kind_q[retire_ptr_q];
  wire retire_ready = used_q[retire_ptr_q] && done_q[retire_ptr_q];
  wire retire_answer = (retire_kind == KIND_REQ) && !stale_q[retire_ptr_q];
  wire out_taken = out_valid_q && mgt_pack_ready;
  wire rsp_taken = out_taken && !out_ntf_q;
  wire out_free = !out_valid_q || mgt_pack_ready;

  // Responses and notifications take the output register in turn while both
  // wait. No notification is loaded at a loss, which ends its round.
  wire rsp_want = retire_ready && retire_answer;
  wire ntf_want = ntf_valid && !lnk_loss;
  wire pick_ntf = ntf_want && (!rsp_want || turn_ntf_q);
  wire retire_send = rsp_want && !pick_ntf && out_free;
  assign ntf_grant = !lnk_loss && (!rsp_want || turn_ntf_q) && out_free;
  assign ntf_take  = ntf_valid && ntf_grant;

  // A drop frees its credit, so it waits for a cycle in which no response
  // is taken and mgt_crd_free stays a single pulse
  wire retire_drop = retire_ready && !retire_answer && !rsp_taken;

  // Response message
  wire answer_path = retire_entry[RT_PATH];
  wire [MGT_MSG_W-1:0] answer;

  assign answer[MQ_OPC_LSB+:MQ_OPC_W] = OPC_MGT_RSP;
  assign answer[MQ_LEN_LSB+:QLEN_W] = MGT_LEN;
  assign answer[MQ_DST_LSB+:NODE_W] = retire_entry[RT_SRC+:NODE_W];
  assign answer[MQ_SRC_LSB+:NODE_W] = node_q[retire_ptr_q];
  assign answer[MG_PATH] = answer_path;
  assign answer[MG_OP_LSB+:3] = retire_entry[RT_OP+:3];
  assign answer[MG_STAT_LSB+:2] = status_q[retire_ptr_q];
  assign answer[MG_TID_LSB-1:MG_STAT_LSB+2] = {(MG_TID_LSB - MG_STAT_LSB - 2) {1'b0}};
  assign answer[MG_TID_LSB+:TID_W] = retire_entry[RT_TID+:TID_W];
  assign answer[MG_MGR_LSB+:MG_MGR_W] = retire_entry[RT_MGR+:MG_MGR_W];
  assign answer[MG_PADDR_LSB+:MG_PADDR_W] = retire_entry[RT_PADDR+:MG_PADDR_W];
  assign answer[MG_RLEN_LSB-1:MG_PADDR_LSB+MG_PADDR_W] = {(MG_RLEN_LSB - MG_PADDR_LSB - MG_PADDR_W) {1'b0}};
  assign answer[MG_RLEN_LSB+:ROUTE_W]   = answer_path ? retire_entry[RT_ROUTE+:ROUTE_W] : {ROUTE_W{1'b0}};
  assign answer[MG_VALUE_LSB+:VALUE_W] = rdata_q[retire_ptr_q];
  assign answer[MGT_MSG_W-1:MG_VALUE_LSB+VALUE_W] = {(MGT_MSG_W - MG_VALUE_LSB - VALUE_W) {1'b0}};

  // --------------------------------------------------------------------------
  // Buffer control
  // --------------------------------------------------------------------------
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q       <= {ENTRIES{1'b0}};
      issued_q     <= {ENTRIES{1'b0}};
      done_q       <= {ENTRIES{1'b0}};
      stale_q      <= {ENTRIES{1'b0}};
      write_ptr_q  <= {PTR_W{1'b0}};
      issue_ptr_q  <= {PTR_W{1'b0}};
      retire_ptr_q <= {PTR_W{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        kind_q[e]   <= KIND_MAL;
        status_q[e] <= MGT_ST_OK;
      end
    end else begin
      // Requests of a lost session are dropped without an answer
      if (lnk_loss) begin
        stale_q <= {ENTRIES{1'b1}};
      end

      if (unpk_mgt_valid) begin
        used_q[write_ptr_q]   <= 1'b1;
        kind_q[write_ptr_q]   <= in_kind;
        issued_q[write_ptr_q] <= 1'b0;
        done_q[write_ptr_q]   <= 1'b0;
        stale_q[write_ptr_q]  <= lnk_loss;
        write_ptr_q           <= write_ptr_q + 1'b1;
      end

      if (issue_ready) begin
        issued_q[issue_ptr_q] <= 1'b1;
        issue_ptr_q           <= issue_ptr_q + 1'b1;
        if (issue_skip) begin
          done_q[issue_ptr_q] <= 1'b1;
        end
      end

      if (csr_mgt_rsp_valid) begin
        done_q[req_entry_q]   <= 1'b1;
        status_q[req_entry_q] <= csr_mgt_rsp_status;
      end

      if (retire_send || retire_drop) begin
        used_q[retire_ptr_q] <= 1'b0;
        retire_ptr_q         <= retire_ptr_q + 1'b1;
      end
    end
  end

  // Entry data, written before it is read, so it needs no reset
  always @(posedge clk) begin
    if (unpk_mgt_valid) begin
      issue_q[write_ptr_q]  <= in_issue;
      retire_q[write_ptr_q] <= in_retire;
    end
    if (csr_mgt_rsp_valid) begin
      rdata_q[req_entry_q] <= csr_mgt_rsp_rdata;
      // The node ID in effect after the operation, a changed DEV_ID included
      node_q[req_entry_q]  <= cfg_node_id;
    end
  end

  // --------------------------------------------------------------------------
  // CSR request register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_op_q    <= MGT_OP_READ;
      req_addr_q  <= {MG_PADDR_W{1'b0}};
      req_wdata_q <= {VALUE_W{1'b0}};
      req_mgr_q   <= {MG_MGR_W{1'b0}};
      req_entry_q <= {PTR_W{1'b0}};
      busy_q      <= 1'b0;
    end else begin
      if (issue_exec) begin
        req_valid_q <= 1'b1;
        req_op_q    <= issue_entry[IS_OP+:3];
        req_addr_q  <= issue_entry[IS_PADDR+:MG_PADDR_W];
        req_wdata_q <= issue_entry[IS_VALUE+:VALUE_W];
        req_mgr_q   <= issue_entry[IS_MGR+:MG_MGR_W];
        req_entry_q <= issue_ptr_q;
        busy_q      <= 1'b1;
      end else if (req_valid_q && mgt_csr_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (csr_mgt_rsp_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register to tx_pack
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_ntf_q    <= 1'b0;
      out_resend_q <= 1'b0;
      turn_ntf_q   <= 1'b0;
      crd_free_q   <= 1'b0;
      evt_bad_q    <= 1'b0;
      evt_sent_q   <= 1'b0;
      evt_resent_q <= 1'b0;
    end else begin
      // A notification still offered at a loss is dropped with its round
      if (retire_send || ntf_take) begin
        out_valid_q  <= 1'b1;
        out_ntf_q    <= ntf_take;
        out_resend_q <= ntf_take && ntf_resend;
        turn_ntf_q   <= retire_send;
      end else if (out_taken || (lnk_loss && out_ntf_q)) begin
        out_valid_q <= 1'b0;
      end
      crd_free_q   <= rsp_taken || retire_drop;
      evt_bad_q    <= retire_drop && (retire_kind == KIND_BAD);
      evt_sent_q   <= out_taken && out_ntf_q && !out_resend_q;
      evt_resent_q <= out_taken && out_ntf_q && out_resend_q;
    end
  end

  // The message register loads in every cycle in which it is free, and its
  // value only counts while out_valid_q is set. Neither the load nor the
  // choice waits for the output arbitration, because both would otherwise
  // run from NTF_REG through the notification pick into 320 enables.
  wire load_answer = rsp_want && !(turn_ntf_q && ntf_want);

  always @(posedge clk) begin
    if (out_free) begin
      out_msg_q <= load_answer ? answer : ntf_msg;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign mgt_crd_free       = crd_free_q;
  assign mgt_pack_valid     = out_valid_q;
  assign mgt_pack_msg       = out_msg_q;
  assign mgt_csr_req_valid  = req_valid_q;
  assign mgt_csr_req_op     = req_op_q;
  assign mgt_csr_req_addr   = req_addr_q;
  assign mgt_csr_req_wdata  = req_wdata_q;
  assign mgt_csr_req_mgr    = req_mgr_q;
  assign mgt_evt_bad        = evt_bad_q;
  assign mgt_evt_ntf_sent   = evt_sent_q;
  assign mgt_evt_ntf_resent = evt_resent_q;
  assign mgt_evt_ntf_tmo    = ntf_tmo;

endmodule
