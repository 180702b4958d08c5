// ============================================================================
// dsl_rx_unpk_pos.v : message start decode at one body position
// ============================================================================

module dsl_rx_unpk_pos #(
    parameter integer POS = 0
) (
    input  wire [63:0] head_q0,
    input  wire [63:0] head_q1,
    output wire [ 1:0] pos_vc,
    output wire        pos_err,
    output wire [ 4:0] pos_shift,
    output wire [ 7:0] pos_lo,
    output wire [ 7:0] pos_hi,
    output wire        pos_rd,
    output wire        pos_wrp,
    output wire [ 3:0] pos_mbase,
    output wire [ 5:0] pos_dend
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [6:0] POS7 = POS[6:0];

  // --------------------------------------------------------------------------
  // Common fields
  // --------------------------------------------------------------------------
  wire [MQ_OPC_W-1:0] opcode = head_q0[MQ_OPC_LSB+:MQ_OPC_W];
  wire [  QLEN_W-1:0] len = head_q0[MQ_LEN_LSB+:QLEN_W];
  wire [    VC_W-1:0] vc = opcode[5:4];
  wire                is_req = (vc == VC_REQ);
  wire                is_rsp = (vc == VC_RSP);

  // --------------------------------------------------------------------------
  // Request range and length
  // --------------------------------------------------------------------------
  wire [         7:0] nbm1 = head_q0[RQ_NBM1_LSB+:8];
  wire [         2:0] size = head_q0[RQ_SIZE_LSB+:3];
  wire [         7:0] addr_low = head_q1[RQ_ADDR_LSB-QUANT_W+:8];
  wire                is_rd = (opcode == OPC_RD);
  wire                is_wrp = (opcode == OPC_WRP);
  wire                is_atm = (opcode == OPC_ATM);

  // An atomic's data covers its container, the naturally aligned 2^size bytes
  wire [         7:0] range_lo = is_atm ? (addr_low & ~nbm1) : addr_low;
  wire [         8:0] range_hi = {1'b0, range_lo} + {1'b0, nbm1};
  wire [         8:0] span = {1'b0, nbm1} + {6'd0, range_lo[2:0]} + 9'd8;
  wire [         5:0] req_nq = span[8:3];
  wire [         5:0] req_dq = is_rd ? 6'd0 : req_nq;
  wire [         6:0] req_len = 7'd2 + {1'b0, req_dq} + (is_wrp ? 7'd4 : 7'd0);
  wire [         7:0] atm_nbm1 = (8'd1 << size) - 8'd1;
  wire                atm_bad = is_atm && ((size > 3'd5) || (nbm1 != atm_nbm1));
  wire                req_bad = ({1'b0, len} != req_len) || range_hi[8] || atm_bad;

  // --------------------------------------------------------------------------
  // Response length and status
  // --------------------------------------------------------------------------
  wire [         1:0] status = head_q0[RS_STAT_LSB+:2];
  wire [         7:0] offset = head_q0[RS_OFFS_LSB+:8];
  wire [         5:0] rsp_dq = len - 6'd1;
  wire [         6:0] rsp_top = {2'd0, offset[7:3]} + {1'b0, rsp_dq};
  wire                rsp_fits = (rsp_top <= LINE_QUANTA[6:0]);
  wire                rsp_status_bad = (status == AXI_RESP_EXOKAY);
  wire                rsp_len_bad;

  assign rsp_len_bad = (opcode == OPC_WR_RSP) ? (len != 6'd1) :
      (status != AXI_RESP_OKAY) ? (len != 6'd1) : ((len < 6'd2) || !rsp_fits);

  // --------------------------------------------------------------------------
  // Placement in the body and the line
  // --------------------------------------------------------------------------
  wire [5:0] hdr_quanta = is_req ? 6'd2 : (is_rsp ? 6'd1 : 6'd0);
  wire [5:0] data_quanta = is_req ? req_dq : (is_rsp ? rsp_dq : 6'd0);
  wire [5:0] data_end = hdr_quanta + data_quanta;
  wire [4:0] line_pos0 = is_req ? (range_lo[7:3] - 5'd2) : (offset[7:3] - 5'd1);
  wire [3:0] mask_base = POS7[3:0] + data_end[3:0];

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign pos_vc    = vc;
  assign pos_err   = is_req ? req_bad : (is_rsp ? (rsp_status_bad || rsp_len_bad) : (len != 6'd5));
  assign pos_shift = line_pos0 - POS7[4:0];
  assign pos_lo    = range_lo;
  assign pos_hi    = range_hi[8] ? 8'hFF : range_hi[7:0];
  assign pos_rd    = is_rd;
  assign pos_wrp   = is_wrp;
  assign pos_mbase = mask_base;
  assign pos_dend  = data_end;

  // Only the fields above are decoded here
  wire unused_fields = &{1'b0, head_q0[RQ_PROT_LSB+:3], head_q0[RQ_ATOP_LSB+:6],
                         head_q0[RQ_TAG_LSB+:12], head_q0[MQ_DST_LSB+:20], head_q1[63:8],
                         span[2:0], offset[2:0]};

endmodule
