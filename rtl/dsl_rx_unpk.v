// ============================================================================
// dsl_rx_unpk.v : receive unpacker, message parse and steering
// ============================================================================

module dsl_rx_unpk (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          lnk_loss,
    input  wire          chk_unpk_valid,
    input  wire [ 991:0] chk_unpk_flit,
    output wire          unpk_crd_ret_valid,
    output wire [   1:0] unpk_crd_ret_vc,
    output wire [   7:0] unpk_crd_ret_cnt,
    output wire [   2:0] unpk_crd_msg,
    output wire          unpk_trk_valid,
    output wire [  63:0] unpk_trk_hdr,
    output wire [2047:0] unpk_trk_data,
    output wire          unpk_exe_valid,
    output wire          unpk_exe_err,
    output wire [ 127:0] unpk_exe_hdr,
    output wire [2047:0] unpk_exe_data,
    output wire [ 255:0] unpk_exe_mask,
    output wire          unpk_mgt_valid,
    output wire [ 319:0] unpk_mgt_msg,
    output wire          unpk_evt_malformed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = QPOS_W;
  localparam integer REM_W = QLEN_W;
  localparam integer SLOTS = 3;
  localparam integer LINE_VCS = 2;
  localparam integer MSG_VCS = 3;
  localparam integer MAL_W = 3;
  localparam integer PEND_W = 4;
  localparam [POS_W-1:0] BODY_END = 4'd15;
  localparam [REM_W-1:0] BODY_REM = 6'd15;
  localparam integer REQ_I = 0;
  localparam integer RSP_I = 1;
  localparam integer MGT_I = 2;

  // Start record fields
  localparam integer RF_ERR = 0;
  localparam integer RF_SHIFT = RF_ERR + 1;
  localparam integer RF_LO = RF_SHIFT + 5;
  localparam integer RF_HI = RF_LO + 8;
  localparam integer RF_RD = RF_HI + 8;
  localparam integer RF_WRP = RF_RD + 1;
  localparam integer RF_MIDX = RF_WRP + 1;
  localparam integer RF_DEND = RF_MIDX + 16;
  localparam integer RF_LPOS = RF_DEND + 6;
  localparam integer REC_W = RF_LPOS + 5;

  function automatic opcode_listed;
    input [MQ_OPC_W-1:0] opcode;
    begin
      case (opcode)
        OPC_RD, OPC_WR, OPC_WRP, OPC_ATM, OPC_RD_RSP, OPC_WR_RSP, OPC_ATM_RSP, OPC_MGT_REQ,
            OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK:
        opcode_listed = 1'b1;
        default: opcode_listed = 1'b0;
      endcase
    end
  endfunction

  function automatic [2:0] header_quanta;
    input [VC_W-1:0] vc;
    begin
      case (vc)
        VC_REQ:  header_quanta = 3'd2;
        VC_RSP:  header_quanta = 3'd1;
        default: header_quanta = 3'd4;
      endcase
    end
  endfunction

  // ==========================================================================
  // Stage A: flit register, credit field, next start per position
  // ==========================================================================
  reg                          valid_a_q;
  reg  [           BODY_W-1:0] body_a_q;
  reg  [      BODY_QUANTA-1:0] pad_a_q;
  reg  [      BODY_QUANTA-1:0] ok_a_q;
  reg  [BODY_QUANTA*POS_W-1:0] next_a_q;
  reg  [BODY_QUANTA*REM_W-1:0] rem_a_q;
  reg                          crd_valid_q;
  reg  [             VC_W-1:0] crd_vc_q;
  reg  [           CCNT_W-1:0] crd_cnt_q;

  wire [      BODY_QUANTA-1:0] in_pad;
  wire [      BODY_QUANTA-1:0] in_ok;
  wire [BODY_QUANTA*POS_W-1:0] in_next;
  wire [BODY_QUANTA*REM_W-1:0] in_rem;
  wire [             VC_W-1:0] in_cvc = chk_unpk_flit[FH_CVC_LSB+:VC_W];

  genvar p;
  generate
    for (p = 0; p < BODY_QUANTA; p = p + 1) begin : g_predecode
      localparam [6:0] P7 = p;
      wire [ QUANT_W-1:0] quantum = chk_unpk_flit[BODY_LSB+p*QUANT_W+:QUANT_W];
      wire [MQ_OPC_W-1:0] opcode = quantum[MQ_OPC_LSB+:MQ_OPC_W];
      wire [  QLEN_W-1:0] len = quantum[MQ_LEN_LSB+:QLEN_W];
      wire [         2:0] hdr_quanta = header_quanta(opcode[5:4]);
      wire [         6:0] msg_end = P7 + {1'b0, len};
      assign in_pad[p] = ~|quantum;
      assign in_ok[p] = opcode_listed(
          opcode
      ) && (len >= {3'd0, hdr_quanta}) && ((P7 + {4'd0, hdr_quanta}) <= 7'd15);
      assign in_next[p*POS_W+:POS_W] = (!in_ok[p] || (msg_end >= 7'd15)) ? BODY_END : msg_end[3:0];
      assign in_rem[p*REM_W+:REM_W] = (in_ok[p] && (msg_end > 7'd15)) ? (msg_end[5:0] - BODY_REM) :
          {REM_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a_q   <= 1'b0;
      crd_valid_q <= 1'b0;
      crd_vc_q    <= {VC_W{1'b0}};
      crd_cnt_q   <= {CCNT_W{1'b0}};
    end else begin
      valid_a_q   <= chk_unpk_valid && !lnk_loss;
      crd_valid_q <= chk_unpk_valid && !lnk_loss && (in_cvc != VC_NONE);
      crd_vc_q    <= in_cvc;
      crd_cnt_q   <= chk_unpk_flit[FH_CCNT_LSB+:CCNT_W];
    end
  end

  always @(posedge clk) begin
    if (chk_unpk_valid) begin
      body_a_q <= chk_unpk_flit[BODY_LSB+:BODY_W];
      pad_a_q  <= in_pad;
      ok_a_q   <= in_ok;
      next_a_q <= in_next;
      rem_a_q  <= in_rem;
    end
  end

  // Header bits other than the credit field belong to rx_chk
  wire                                   unused_header = &{1'b0, chk_unpk_flit[FH_CVC_LSB-1:0]};

  // ==========================================================================
  // Message start records, one per position
  // ==========================================================================
  // Entry 15 of every table stands for the end of the body
  wire [       (BODY_QUANTA+1)*VC_W-1:0] rec_vc;
  wire [                  BODY_QUANTA:0] rec_err;
  wire [          (BODY_QUANTA+1)*5-1:0] rec_shift;
  wire [(BODY_QUANTA+1)*BODY_QUANTA-1:0] rec_bmask;
  wire [          (BODY_QUANTA+1)*8-1:0] rec_lo;
  wire [          (BODY_QUANTA+1)*8-1:0] rec_hi;
  wire [                  BODY_QUANTA:0] rec_rd;
  wire [                  BODY_QUANTA:0] rec_wrp;
  wire [         (BODY_QUANTA+1)*16-1:0] rec_midx;
  wire [          (BODY_QUANTA+1)*4-1:0] rec_mval;
  wire [          (BODY_QUANTA+1)*6-1:0] rec_dend;
  wire [          (BODY_QUANTA+1)*5-1:0] rec_lpos;
  wire [    (BODY_QUANTA+1)*QUANT_W-1:0] body_ext = {{QUANT_W{1'b0}}, body_a_q};

  generate
    for (p = 0; p < BODY_QUANTA; p = p + 1) begin : g_record
      dsl_rx_unpk_pos #(
          .POS(p)
      ) u_pos (
          .head_q0  (body_ext[p*QUANT_W+:QUANT_W]),
          .head_q1  (body_ext[(p+1)*QUANT_W+:QUANT_W]),
          .pos_vc   (rec_vc[p*VC_W+:VC_W]),
          .pos_err  (rec_err[p]),
          .pos_shift(rec_shift[p*5+:5]),
          .pos_bmask(rec_bmask[p*BODY_QUANTA+:BODY_QUANTA]),
          .pos_lo   (rec_lo[p*8+:8]),
          .pos_hi   (rec_hi[p*8+:8]),
          .pos_rd   (rec_rd[p]),
          .pos_wrp  (rec_wrp[p]),
          .pos_midx (rec_midx[p*16+:16]),
          .pos_mval (rec_mval[p*4+:4]),
          .pos_dend (rec_dend[p*6+:6]),
          .pos_lpos (rec_lpos[p*5+:5])
      );
    end
  endgenerate

  // Records packed per position: lpos, dend, midx, wrp, rd, hi, lo, shift,
  // err
  wire [(BODY_QUANTA+1)*REC_W-1:0] rec_all;

  generate
    for (p = 0; p <= BODY_QUANTA; p = p + 1) begin : g_pack
      assign rec_all[p*REC_W+:REC_W] = {
        rec_lpos[p*5+:5],
        rec_dend[p*6+:6],
        rec_midx[p*16+:16],
        rec_wrp[p],
        rec_rd[p],
        rec_hi[p*8+:8],
        rec_lo[p*8+:8],
        rec_shift[p*5+:5],
        rec_err[p]
      };
    end
  endgenerate

  assign rec_vc[BODY_QUANTA*VC_W+:VC_W]                  = VC_NONE;
  assign rec_err[BODY_QUANTA]                            = 1'b0;
  assign rec_shift[BODY_QUANTA*5+:5]                     = 5'd0;
  assign rec_bmask[BODY_QUANTA*BODY_QUANTA+:BODY_QUANTA] = {BODY_QUANTA{1'b0}};
  assign rec_lo[BODY_QUANTA*8+:8]                        = 8'd0;
  assign rec_hi[BODY_QUANTA*8+:8]                        = 8'd0;
  assign rec_rd[BODY_QUANTA]                             = 1'b0;
  assign rec_wrp[BODY_QUANTA]                            = 1'b0;
  assign rec_midx[BODY_QUANTA*16+:16]                    = 16'd0;
  assign rec_mval[BODY_QUANTA*4+:4]                      = 4'd0;
  assign rec_dend[BODY_QUANTA*6+:6]                      = 6'd0;
  assign rec_lpos[BODY_QUANTA*5+:5]                      = 5'd0;

  // ==========================================================================
  // Parse loop
  // ==========================================================================
  reg  [   REM_W-1:0] rem_q;
  reg  [    VC_W-1:0] cs_vc_q;
  reg  [   REM_W-1:0] cs_k0_q;
  reg                 cs_drop_q;
  reg                 cs_err_q;
  reg  [         7:0] cs_lo_q;
  reg  [         7:0] cs_hi_q;
  reg                 cs_rd_q;
  reg                 cs_wrp_q;
  reg  [         5:0] cs_dend_q;
  reg  [         4:0] cs_lpos_q;

  wire [16*POS_W-1:0] next_ext = {BODY_END, next_a_q};
  wire [16*REM_W-1:0] rem_ext = {{REM_W{1'b0}}, rem_a_q};
  wire [        15:0] pad_ext = {1'b1, pad_a_q};
  wire [        15:0] ok_ext = {1'b0, ok_a_q};

  wire                cont_on = (rem_q != {REM_W{1'b0}});
  wire                cont_full = (rem_q >= BODY_REM);
  wire                cont_done = cont_on && (rem_q <= BODY_REM);
  wire                cont_live = cont_on && !cs_drop_q;
  wire [   POS_W-1:0] slot0;
  wire [   POS_W-1:0] slot1;
  wire [   POS_W-1:0] slot2;
  wire [   POS_W-1:0] slot3;
  wire [   POS_W-1:0] slot                                       [0:SLOTS];
  wire [   REM_W-1:0] rem_next;

  // Three chained selects find the new message starts in body order
  assign slot0 = cont_full ? BODY_END : rem_q[POS_W-1:0];
  assign slot1 = next_ext[slot0*POS_W+:POS_W];
  assign slot2 = next_ext[slot1*POS_W+:POS_W];
  assign slot3 = next_ext[slot2*POS_W+:POS_W];
  assign rem_next = cont_full ? (rem_q - BODY_REM) :
      (rem_ext[slot0*REM_W+:REM_W] | rem_ext[slot1*REM_W+:REM_W] | rem_ext[slot2*REM_W+:REM_W]);
  assign slot[0] = slot0;
  assign slot[1] = slot1;
  assign slot[2] = slot2;
  assign slot[3] = slot3;

  // ==========================================================================
  // Slot checks and packing rules
  // ==========================================================================
  // A message that breaks rule 2 or 3 is dropped and counted, and its credit
  // is not returned because the peer is already out of step. Framing still
  // follows its length, so a dropped message that runs on is skipped in the
  // next flit.
  wire [SLOTS-1:0] slot_cand;
  wire [SLOTS-1:0] slot_ok;
  wire [SLOTS-1:0] slot_spill;
  wire [SLOTS-1:0] slot_keep;
  wire [SLOTS-1:0] slot_rule2;
  wire [SLOTS-1:0] slot_rule3;
  wire [ VC_W-1:0] slot_vc                          [0:SLOTS-1];
  wire [REC_W-1:0] slot_rec                         [0:SLOTS-1];
  wire             fourth_start = !pad_ext[slot[3]];

  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      assign slot_cand[i] = !pad_ext[slot[i]];
      assign slot_ok[i] = ok_ext[slot[i]];
      assign slot_spill[i] = (rem_ext[slot[i]*REM_W+:REM_W] != {REM_W{1'b0}});
      assign slot_vc[i] = rec_vc[slot[i]*VC_W+:VC_W];
      assign slot_rec[i] = rec_all[slot[i]*REC_W+:REC_W];
      assign slot_rule3[i] = slot_ok[i] && !slot_spill[i] && cont_live && cont_done &&
          (cs_vc_q == slot_vc[i]);
      assign slot_keep[i] = slot_ok[i] && !slot_rule2[i] && !slot_rule3[i];
    end
  endgenerate

  assign slot_rule2[0] = 1'b0;
  assign slot_rule2[1] = slot_ok[1] && slot_ok[0] && (slot_vc[1] == slot_vc[0]);
  assign slot_rule2[2] = slot_ok[2] && ((slot_ok[0] && (slot_vc[2] == slot_vc[0])) ||
                                        (slot_ok[1] && (slot_vc[2] == slot_vc[1])));

  // ==========================================================================
  // Steering: one new message per VC
  // ==========================================================================
  wire [MSG_VCS-1:0] st_here;
  wire [MSG_VCS-1:0] st_done;
  wire [MSG_VCS-1:0] st_err;
  wire [  POS_W-1:0] st_pos  [0:MSG_VCS-1];
  wire [  REC_W-1:0] st_rec  [0:MSG_VCS-1];

  genvar v;
  generate
    for (v = 0; v < MSG_VCS; v = v + 1) begin : g_vc
      localparam [VC_W-1:0] VC = v + 1;
      wire [SLOTS-1:0] hit;
      assign hit[0] = slot_keep[0] && (slot_vc[0] == VC);
      assign hit[1] = slot_keep[1] && (slot_vc[1] == VC);
      assign hit[2] = slot_keep[2] && (slot_vc[2] == VC);
      assign st_here[v] = |hit;
      assign st_done[v] = |(hit & ~slot_spill);
      assign st_pos[v] = ({POS_W{hit[0]}} & slot[0]) | ({POS_W{hit[1]}} & slot[1]) |
          ({POS_W{hit[2]}} & slot[2]);
      assign st_rec[v] = ({REC_W{hit[0]}} & slot_rec[0]) | ({REC_W{hit[1]}} & slot_rec[1]) |
          ({REC_W{hit[2]}} & slot_rec[2]);
      assign st_err[v] = st_rec[v][RF_ERR];
    end
  endgenerate

  // The message that runs into the next flit, if any
  wire [SLOTS-1:0] spill_hit = slot_ok & slot_spill;
  wire spill_any = |spill_hit;
  wire spill_keep = |(spill_hit & slot_keep);
  wire [POS_W-1:0] spill_pos = ({POS_W{spill_hit[0]}} & slot[0]) |
      ({POS_W{spill_hit[1]}} & slot[1]) | ({POS_W{spill_hit[2]}} & slot[2]);
  wire [VC_W-1:0] spill_vc = ({VC_W{spill_hit[0]}} & slot_vc[0]) |
      ({VC_W{spill_hit[1]}} & slot_vc[1]) | ({VC_W{spill_hit[2]}} & slot_vc[2]);
  wire [REC_W-1:0] spill_rec = ({REC_W{spill_hit[0]}} & slot_rec[0]) |
      ({REC_W{spill_hit[1]}} & slot_rec[1]) | ({REC_W{spill_hit[2]}} & slot_rec[2]);

  // Malformed messages found in this flit
  wire [SLOTS-1:0] slot_bad = (slot_cand & ~slot_ok) | (slot_ok & ~slot_keep);
  wire [MAL_W-1:0] mal_count = {2'd0, slot_bad[0]} + {2'd0, slot_bad[1]} +
      {2'd0, slot_bad[2]} + {2'd0, fourth_start} + {2'd0, st_here[0] && st_err[0]} +
      {2'd0, st_here[1] && st_err[1]} + {2'd0, st_here[2] && st_err[2]};

  // ==========================================================================
  // Continuation segment from the parse state
  // ==========================================================================
  wire [POS_W-1:0] cont_lim = cont_full ? BODY_END : rem_q[POS_W-1:0];
  wire [4:0] cont_shift = cs_lpos_q + cs_k0_q[4:0];
  wire [BODY_QUANTA-1:0] cont_bmask;
  wire [15:0] cont_midx;
  wire [3:0] cont_mval;
  wire [19:0] cont_kidx;
  wire [4:0] cont_kval;

  genvar b;
  generate
    for (b = 0; b < BODY_QUANTA; b = b + 1) begin : g_cont_bmask
      localparam [6:0] B7 = b;
      assign cont_bmask[b] = (B7[POS_W-1:0] < cont_lim) &&
          ((B7 + {1'b0, cs_k0_q}) < {1'b0, cs_dend_q});
    end
    for (b = 0; b < REQ_MASK_QUANTA; b = b + 1) begin : g_cont_mask
      localparam [6:0] B7 = b;
      wire [6:0] msg_index = {1'b0, cs_dend_q} + B7;
      wire [6:0] body_index = msg_index - {1'b0, cs_k0_q};
      assign cont_midx[b*4+:4] = body_index[3:0];
      assign cont_mval[b] = cs_wrp_q && (cs_vc_q == VC_REQ) && (msg_index >= {1'b0, cs_k0_q}) &&
          (body_index < {3'd0, cont_lim});
    end
    for (b = 0; b < MGT_MSG_QUANTA; b = b + 1) begin : g_cont_mgt
      localparam [6:0] B7 = b;
      wire [6:0] body_index = B7 - {1'b0, cs_k0_q};
      assign cont_kidx[b*4+:4] = body_index[3:0];
      assign cont_kval[b] = (cs_vc_q == VC_MGT) && (B7 >= {1'b0, cs_k0_q}) &&
          (body_index < {3'd0, cont_lim});
    end
  endgenerate

  // ==========================================================================
  // Parse state update
  // ==========================================================================
  wire parse = valid_a_q && !lnk_loss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q     <= {REM_W{1'b0}};
      cs_vc_q   <= VC_NONE;
      cs_k0_q   <= {REM_W{1'b0}};
      cs_drop_q <= 1'b0;
      cs_err_q  <= 1'b0;
      cs_lo_q   <= 8'd0;
      cs_hi_q   <= 8'd0;
      cs_rd_q   <= 1'b0;
      cs_wrp_q  <= 1'b0;
      cs_dend_q <= 6'd0;
      cs_lpos_q <= 5'd0;
    end else if (lnk_loss) begin
      rem_q     <= {REM_W{1'b0}};
      cs_vc_q   <= VC_NONE;
      cs_drop_q <= 1'b0;
    end else if (valid_a_q) begin
      rem_q <= rem_next;
      if (spill_any) begin
        cs_vc_q   <= spill_vc;
        cs_k0_q   <= BODY_REM - {2'd0, spill_pos};
        cs_drop_q <= !spill_keep;
        cs_err_q  <= spill_rec[RF_ERR];
        cs_lo_q   <= spill_rec[RF_LO+:8];
        cs_hi_q   <= spill_rec[RF_HI+:8];
        cs_rd_q   <= spill_rec[RF_RD];
        cs_wrp_q  <= spill_rec[RF_WRP];
        cs_dend_q <= spill_rec[RF_DEND+:6];
        cs_lpos_q <= spill_rec[RF_LPOS+:5];
      end else if (cont_full) begin
        cs_k0_q <= cs_k0_q + BODY_REM;
      end
    end
  end

  // ==========================================================================
  // Stage B: continuation segment and start records
  // ==========================================================================
  // The continuation is placed by the parse state alone, so it is rotated
  // from the stage A body in the parse cycle. New messages go one stage on.
  wire [LINE_W-1:0] cont_line;
  wire [      31:0] cont_enable;

  wire              cont_req = parse && cont_live && (cs_vc_q == VC_REQ);
  wire              cont_rsp = parse && cont_live && (cs_vc_q == VC_RSP);
  wire              cont_mgt = parse && cont_live && (cs_vc_q == VC_MGT);

  dsl_rx_unpk_rot u_rot_cont (
      .rot_body  (body_a_q),
      .rot_bmask (cont_bmask),
      .rot_shift (cont_shift),
      .rot_line  (cont_line),
      .rot_enable(cont_enable)
  );

  reg [       BODY_W-1:0] body_b_q;
  reg [      MSG_VCS-1:0] st_b_q;
  reg [      MSG_VCS-1:0] sdone_b_q;
  reg [      MSG_VCS-1:0] serr_b_q;
  reg [MSG_VCS*POS_W-1:0] spos_b_q;
  reg [   LINE_VCS*5-1:0] sshift_b_q;
  reg [             15:0] smidx_b_q;
  reg [              7:0] slo_b_q;
  reg [              7:0] shi_b_q;
  reg                     srd_b_q;
  reg                     swrp_b_q;
  reg [        MAL_W-1:0] mal_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_b_q    <= {MSG_VCS{1'b0}};
      sdone_b_q <= {MSG_VCS{1'b0}};
      mal_b_q   <= {MAL_W{1'b0}};
    end else begin
      st_b_q    <= parse ? st_here : {MSG_VCS{1'b0}};
      sdone_b_q <= st_done;
      mal_b_q   <= parse ? mal_count : {MAL_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (valid_a_q) begin
      body_b_q   <= body_a_q;
      serr_b_q   <= st_err;
      spos_b_q   <= {st_pos[MGT_I], st_pos[RSP_I], st_pos[REQ_I]};
      sshift_b_q <= {st_rec[RSP_I][RF_SHIFT+:5], st_rec[REQ_I][RF_SHIFT+:5]};
      smidx_b_q  <= st_rec[REQ_I][RF_MIDX+:16];
      slo_b_q    <= st_rec[REQ_I][RF_LO+:8];
      shi_b_q    <= st_rec[REQ_I][RF_HI+:8];
      srd_b_q    <= st_rec[REQ_I][RF_RD];
      swrp_b_q   <= st_rec[REQ_I][RF_WRP];
    end
  end

  // Mask validity of a new request is implied by its segment, see the mask
  // unit. The start rotators write whole lines, so no enables are needed.
  wire              unused_rec = &{1'b0, rec_mval, rec_bmask};

  // ==========================================================================
  // Stage C: new messages, assembly and delivery
  // ==========================================================================
  wire [LINE_W-1:0] req_line;
  wire [      31:0] req_enable;
  wire [LINE_W-1:0] rsp_line;
  wire [      31:0] rsp_enable;

  dsl_rx_unpk_rot u_rot_req (
      .rot_body  (body_b_q),
      .rot_bmask ({BODY_QUANTA{1'b0}}),
      .rot_shift (sshift_b_q[0+:5]),
      .rot_line  (req_line),
      .rot_enable(req_enable)
  );

  dsl_rx_unpk_rot u_rot_rsp (
      .rot_body  (body_b_q),
      .rot_bmask ({BODY_QUANTA{1'b0}}),
      .rot_shift (sshift_b_q[5+:5]),
      .rot_line  (rsp_line),
      .rot_enable(rsp_enable)
  );

  wire unused_enable = &{1'b0, req_enable, rsp_enable};

  dsl_rx_unpk_line #(
      .HDR_QUANTA  (REQ_HDR_QUANTA),
      .FORCE_STATUS(0)
  ) u_line_req (
      .clk        (clk),
      .rst_n      (rst_n),
      .lnk_loss   (lnk_loss),
      .start_body (body_b_q),
      .cont_here  (cont_req),
      .cont_done  (cont_done),
      .cont_err   (cs_err_q),
      .cont_line  (cont_line),
      .cont_enable(cont_enable),
      .start_here (st_b_q[REQ_I]),
      .start_done (sdone_b_q[REQ_I]),
      .start_err  (serr_b_q[REQ_I]),
      .start_pos  (spos_b_q[REQ_I*POS_W+:POS_W]),
      .start_line (req_line),
      .out_valid  (unpk_exe_valid),
      .out_err    (unpk_exe_err),
      .out_hdr    (unpk_exe_hdr),
      .out_data   (unpk_exe_data)
  );

  dsl_rx_unpk_mask u_mask (
      .clk       (clk),
      .cont_body (body_a_q),
      .start_body(body_b_q),
      .cont_here (cont_req),
      .cont_done (cont_done),
      .cont_midx (cont_midx),
      .cont_mval (cont_mval),
      .cont_lo   (cs_lo_q),
      .cont_hi   (cs_hi_q),
      .cont_rd   (cs_rd_q),
      .cont_wrp  (cs_wrp_q),
      .start_here(st_b_q[REQ_I]),
      .start_done(sdone_b_q[REQ_I]),
      .start_midx(smidx_b_q),
      .start_lo  (slo_b_q),
      .start_hi  (shi_b_q),
      .start_rd  (srd_b_q),
      .start_wrp (swrp_b_q),
      .out_mask  (unpk_exe_mask)
  );

  wire rsp_err_unused;

  dsl_rx_unpk_line #(
      .HDR_QUANTA  (1),
      .FORCE_STATUS(1)
  ) u_line_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lnk_loss   (lnk_loss),
      .start_body (body_b_q),
      .cont_here  (cont_rsp),
      .cont_done  (cont_done),
      .cont_err   (cs_err_q),
      .cont_line  (cont_line),
      .cont_enable(cont_enable),
      .start_here (st_b_q[RSP_I]),
      .start_done (sdone_b_q[RSP_I]),
      .start_err  (serr_b_q[RSP_I]),
      .start_pos  (spos_b_q[RSP_I*POS_W+:POS_W]),
      .start_line (rsp_line),
      .out_valid  (unpk_trk_valid),
      .out_err    (rsp_err_unused),
      .out_hdr    (unpk_trk_hdr),
      .out_data   (unpk_trk_data)
  );

  dsl_rx_unpk_mgt u_mgt (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_loss  (lnk_loss),
      .cont_body (body_a_q),
      .start_body(body_b_q),
      .cont_here (cont_mgt),
      .cont_done (cont_done),
      .cont_err  (cs_err_q),
      .cont_kidx (cont_kidx),
      .cont_kval (cont_kval),
      .start_here(st_b_q[MGT_I]),
      .start_done(sdone_b_q[MGT_I]),
      .start_err (serr_b_q[MGT_I]),
      .start_pos (spos_b_q[MGT_I*POS_W+:POS_W]),
      .out_valid (unpk_mgt_valid),
      .out_msg   (unpk_mgt_msg)
  );

  // ==========================================================================
  // Malformed event count
  // ==========================================================================
  // Several malformed messages can meet in one flit, so they are counted out
  // one per cycle from a small saturating backlog
  reg  [PEND_W-1:0] mal_pend_q;
  reg               mal_evt_q;
  wire [  PEND_W:0] mal_total = {1'b0, mal_pend_q} + {{(PEND_W + 1 - MAL_W) {1'b0}}, mal_b_q};
  wire              mal_any = (mal_total != {(PEND_W + 1) {1'b0}});
  wire [  PEND_W:0] mal_left = mal_total - {{PEND_W{1'b0}}, mal_any};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mal_pend_q <= {PEND_W{1'b0}};
      mal_evt_q  <= 1'b0;
    end else begin
      mal_pend_q <= mal_left[PEND_W] ? {PEND_W{1'b1}} : mal_left[PEND_W-1:0];
      mal_evt_q  <= mal_any;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign unpk_crd_ret_valid = crd_valid_q;
  assign unpk_crd_ret_vc    = crd_vc_q;
  assign unpk_crd_ret_cnt   = crd_cnt_q;
  assign unpk_crd_msg       = {unpk_mgt_valid, unpk_trk_valid, unpk_exe_valid};
  assign unpk_evt_malformed = mal_evt_q;

endmodule
