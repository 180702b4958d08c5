// ============================================================================
// dsl_rx_unpk_parse.v : receive unpacker, message parse and steering
// ============================================================================

module dsl_rx_unpk_parse (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lnk_loss,
    input  wire         chk_unpk_valid,
    input  wire [991:0] chk_unpk_flit,
    output wire         crd_valid,
    output wire [  1:0] crd_vc,
    output wire [  7:0] crd_cnt,
    output wire         evt_malformed,
    output wire [959:0] cont_body,
    output wire [  2:0] cont_valid,
    output wire         cont_done,
    output wire         cont_err,
    output wire [  3:0] cont_lim,
    output wire [  4:0] cont_first,
    output wire [  5:0] cont_end,
    output wire [  5:0] cont_k0,
    output wire [  5:0] cont_dend,
    output wire [  7:0] cont_lo,
    output wire [  7:0] cont_hi,
    output wire         cont_rd,
    output wire         cont_wrp,
    output wire [959:0] start_body,
    output wire [  2:0] start_here,
    output wire [  2:0] start_done,
    output wire [  2:0] start_err,
    output wire [ 11:0] start_pos,
    output wire [  9:0] line_shift,
    output wire [  3:0] start_mbase,
    output wire [  7:0] start_lo,
    output wire [  7:0] start_hi,
    output wire         start_rd,
    output wire         start_wrp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = QPOS_W;
  localparam integer REM_W = QLEN_W;
  localparam integer SLOTS = 3;
  localparam integer LINE_VCS = 2;
  localparam integer SHIFT_W = 5;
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
  localparam integer RF_MBASE = RF_WRP + 1;
  localparam integer RF_DEND = RF_MBASE + POS_W;
  localparam integer REC_W = RF_DEND + 6;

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

  // Opcode and length field of a quantum, checked as a message start
  function automatic start_ok;
    input [MQ_OPC_W-1:0] opcode;
    input [QLEN_W-1:0] len;
    input [6:0] pos;
    reg [2:0] hdr_quanta;
    begin
      hdr_quanta = header_quanta(opcode[5:4]);
      start_ok = opcode_listed(opcode) && (len >= {3'd0, hdr_quanta}) &&
          ((pos + {4'd0, hdr_quanta}) <= 7'd15);
    end
  endfunction

  // ==========================================================================
  // Stage A: flit register, credit field, next start per position
  // ==========================================================================
  reg                          valid_a_q;
  reg  [           BODY_W-1:0] body_a_q;
  reg  [BODY_QUANTA*POS_W-1:0] next_a_q;
  reg                          crd_valid_q;
  reg  [             VC_W-1:0] crd_vc_q;
  reg  [           CCNT_W-1:0] crd_cnt_q;

  wire [BODY_QUANTA*POS_W-1:0] in_next;
  wire [             VC_W-1:0] in_cvc = chk_unpk_flit[FH_CVC_LSB+:VC_W];

  genvar p;
  generate
    for (p = 0; p < BODY_QUANTA; p = p + 1) begin : g_predecode
      localparam [6:0] P7 = p;
      wire [MQ_OPC_W-1:0] opcode = chk_unpk_flit[BODY_LSB+p*QUANT_W+MQ_OPC_LSB+:MQ_OPC_W];
      wire [  QLEN_W-1:0] len = chk_unpk_flit[BODY_LSB+p*QUANT_W+MQ_LEN_LSB+:QLEN_W];
      wire [         6:0] msg_end = P7 + {1'b0, len};
      wire                ok = start_ok(opcode, len, P7);
      assign in_next[p*POS_W+:POS_W] = (!ok || (msg_end >= 7'd15)) ? BODY_END : msg_end[3:0];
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
      next_a_q <= in_next;
    end
  end

  // Header bits other than the credit field belong to rx_chk
  wire                         unused_header = &{1'b0, chk_unpk_flit[FH_CVC_LSB-1:0]};

  // Pad, ok, spill and remaining length per position
  // Only the next start feeds the chained selects ahead of the others, so
  // these are decoded from the body register beside the chain, not stored.
  wire [      BODY_QUANTA-1:0] pad_a;
  wire [      BODY_QUANTA-1:0] ok_a;
  wire [      BODY_QUANTA-1:0] spill_a;
  wire [BODY_QUANTA*REM_W-1:0] rem_a;

  generate
    for (p = 0; p < BODY_QUANTA; p = p + 1) begin : g_start
      localparam [6:0] P7 = p;
      wire [QUANT_W-1:0] quantum = body_a_q[p*QUANT_W+:QUANT_W];
      wire [ QLEN_W-1:0] len = quantum[MQ_LEN_LSB+:QLEN_W];
      wire [        6:0] msg_end = P7 + {1'b0, len};
      assign pad_a[p] = ~|quantum;
      assign ok_a[p] = start_ok(quantum[MQ_OPC_LSB+:MQ_OPC_W], len, P7);
      assign spill_a[p] = ok_a[p] && (msg_end > 7'd15);
      assign rem_a[p*REM_W+:REM_W] = spill_a[p] ? (msg_end[5:0] - BODY_REM) : {REM_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Message start records, one per position
  // ==========================================================================
  // Entry 15 of every table stands for the end of the body
  wire [   (BODY_QUANTA+1)*VC_W-1:0] rec_vc;
  wire [              BODY_QUANTA:0] rec_err;
  wire [(BODY_QUANTA+1)*SHIFT_W-1:0] rec_shift;
  wire [      (BODY_QUANTA+1)*8-1:0] rec_lo;
  wire [      (BODY_QUANTA+1)*8-1:0] rec_hi;
  wire [              BODY_QUANTA:0] rec_rd;
  wire [              BODY_QUANTA:0] rec_wrp;
  wire [  (BODY_QUANTA+1)*POS_W-1:0] rec_mbase;
  wire [      (BODY_QUANTA+1)*6-1:0] rec_dend;
  wire [(BODY_QUANTA+1)*QUANT_W-1:0] body_ext = {{QUANT_W{1'b0}}, body_a_q};

  generate
    for (p = 0; p < BODY_QUANTA; p = p + 1) begin : g_record
      dsl_rx_unpk_pos #(
          .POS(p)
      ) u_pos (
          .head_q0  (body_ext[p*QUANT_W+:QUANT_W]),
          .head_q1  (body_ext[(p+1)*QUANT_W+:QUANT_W]),
          .pos_vc   (rec_vc[p*VC_W+:VC_W]),
          .pos_err  (rec_err[p]),
          .pos_shift(rec_shift[p*SHIFT_W+:SHIFT_W]),
          .pos_lo   (rec_lo[p*8+:8]),
          .pos_hi   (rec_hi[p*8+:8]),
          .pos_rd   (rec_rd[p]),
          .pos_wrp  (rec_wrp[p]),
          .pos_mbase(rec_mbase[p*POS_W+:POS_W]),
          .pos_dend (rec_dend[p*6+:6])
      );
    end
  endgenerate

  // Records packed per position: dend, mbase, wrp, rd, hi, lo, shift, err
  wire [(BODY_QUANTA+1)*REC_W-1:0] rec_all;

  generate
    for (p = 0; p <= BODY_QUANTA; p = p + 1) begin : g_pack
      assign rec_all[p*REC_W+:REC_W] = {
        rec_dend[p*6+:6],
        rec_mbase[p*POS_W+:POS_W],
        rec_wrp[p],
        rec_rd[p],
        rec_hi[p*8+:8],
        rec_lo[p*8+:8],
        rec_shift[p*SHIFT_W+:SHIFT_W],
        rec_err[p]
      };
    end
  endgenerate

  assign rec_vc[BODY_QUANTA*VC_W+:VC_W]          = VC_NONE;
  assign rec_err[BODY_QUANTA]                    = 1'b0;
  assign rec_shift[BODY_QUANTA*SHIFT_W+:SHIFT_W] = {SHIFT_W{1'b0}};
  assign rec_lo[BODY_QUANTA*8+:8]                = 8'd0;
  assign rec_hi[BODY_QUANTA*8+:8]                = 8'd0;
  assign rec_rd[BODY_QUANTA]                     = 1'b0;
  assign rec_wrp[BODY_QUANTA]                    = 1'b0;
  assign rec_mbase[BODY_QUANTA*POS_W+:POS_W]     = {POS_W{1'b0}};
  assign rec_dend[BODY_QUANTA*6+:6]              = 6'd0;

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
  reg  [ SHIFT_W-1:0] cs_shift_q;

  wire [16*POS_W-1:0] next_ext = {BODY_END, next_a_q};
  wire [16*REM_W-1:0] rem_ext = {{REM_W{1'b0}}, rem_a};
  wire [        15:0] pad_ext = {1'b1, pad_a};
  wire [        15:0] ok_ext = {1'b0, ok_a};
  wire [        15:0] spill_ext = {1'b0, spill_a};

  wire                cont_on = (rem_q != {REM_W{1'b0}});
  wire                cont_full = (rem_q >= BODY_REM);
  wire                cont_last = cont_on && (rem_q <= BODY_REM);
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
      assign slot_spill[i] = spill_ext[slot[i]];
      assign slot_vc[i] = rec_vc[slot[i]*VC_W+:VC_W];
      assign slot_rec[i] = rec_all[slot[i]*REC_W+:REC_W];
      assign slot_rule3[i] = slot_ok[i] && !slot_spill[i] && cont_live && cont_last &&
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
  // Parse state update
  // ==========================================================================
  // The continuation shift places the stage A body behind the stage B body
  // in one 32-quantum window, so a message that starts in one flit and runs
  // on in the next is rotated by its start shift as a whole.
  wire parse = valid_a_q && !lnk_loss;
  wire spill_now = parse && spill_any;

  // Next state as if no loss came, for the line range below
  wire spill_open = valid_a_q && spill_any;
  wire [REM_W-1:0] rem_open = valid_a_q ? rem_next : rem_q;
  wire [SHIFT_W-1:0] shift_open = spill_open ? spill_rec[RF_SHIFT+:SHIFT_W] :
      ((valid_a_q && cont_full) ? (cs_shift_q + BODY_REM[SHIFT_W-1:0]) : cs_shift_q);
  wire [REM_W-1:0] k0_open = spill_open ? (BODY_REM - {2'd0, spill_pos}) :
      ((valid_a_q && cont_full) ? (cs_k0_q + BODY_REM) : cs_k0_q);
  wire [5:0] dend_open = spill_open ? spill_rec[RF_DEND+:6] : cs_dend_q;

  // Loss gate
  wire [REM_W-1:0] rem_d = lnk_loss ? {REM_W{1'b0}} : rem_open;
  wire [VC_W-1:0] vc_d = lnk_loss ? VC_NONE : (spill_now ? spill_vc : cs_vc_q);
  wire drop_d = !lnk_loss && (spill_now ? !spill_keep : cs_drop_q);
  wire [SHIFT_W-1:0] shift_d = lnk_loss ? cs_shift_q : shift_open;
  wire [REM_W-1:0] k0_d = lnk_loss ? cs_k0_q : k0_open;
  wire [5:0] dend_d = lnk_loss ? cs_dend_q : dend_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q      <= {REM_W{1'b0}};
      cs_vc_q    <= VC_NONE;
      cs_k0_q    <= {REM_W{1'b0}};
      cs_drop_q  <= 1'b0;
      cs_err_q   <= 1'b0;
      cs_lo_q    <= 8'd0;
      cs_hi_q    <= 8'd0;
      cs_rd_q    <= 1'b0;
      cs_wrp_q   <= 1'b0;
      cs_dend_q  <= 6'd0;
      cs_shift_q <= {SHIFT_W{1'b0}};
    end else begin
      rem_q      <= rem_d;
      cs_vc_q    <= vc_d;
      cs_drop_q  <= drop_d;
      cs_shift_q <= shift_d;
      cs_k0_q    <= k0_d;
      cs_dend_q  <= dend_d;
      if (spill_now) begin
        cs_err_q <= spill_rec[RF_ERR];
        cs_lo_q  <= spill_rec[RF_LO+:8];
        cs_hi_q  <= spill_rec[RF_HI+:8];
        cs_rd_q  <= spill_rec[RF_RD];
        cs_wrp_q <= spill_rec[RF_WRP];
      end
    end
  end

  // ==========================================================================
  // Continuation outputs
  // ==========================================================================
  // The flags, the limit, the line range and the line shifts are registered
  // copies taken from the next parse state, because the parse state itself
  // fans out across the whole loop and would leave the partition too late.
  reg  [         MSG_VCS-1:0] cont_valid_q;
  reg                         cont_done_q;
  reg  [           POS_W-1:0] cont_lim_q;
  reg  [         SHIFT_W-1:0] cont_first_q;
  reg  [           SHIFT_W:0] cont_end_q;
  reg  [LINE_VCS*SHIFT_W-1:0] line_shift_q;
  wire [         MSG_VCS-1:0] cont_valid_d;
  wire [           POS_W-1:0] cont_lim_d;
  wire [           POS_W-1:0] cont_lim_open;
  wire [           REM_W-1:0] cont_left_d;
  wire [           POS_W-1:0] cont_count_d;
  wire [         SHIFT_W-1:0] cont_first_d;
  wire [           SHIFT_W:0] cont_end_d;

  generate
    for (v = 0; v < MSG_VCS; v = v + 1) begin : g_cont_vc
      localparam [VC_W-1:0] VC = v + 1;
      assign cont_valid_d[v] = chk_unpk_valid && !lnk_loss && (rem_d != {REM_W{1'b0}}) &&
          !drop_d && (vc_d == VC);
    end
  endgenerate

  assign cont_lim_d = (rem_d >= BODY_REM) ? BODY_END : rem_d[POS_W-1:0];
  assign cont_lim_open = (rem_open >= BODY_REM) ? BODY_END : rem_open[POS_W-1:0];

  // Line range of a continuation. The body quanta under the limit that still
  // hold data of the message land on cont_count line quanta from cont_first,
  // modulo the line, with the shift of the continuation. A line that takes a
  // start writes every quantum, so the range only serves lines whose shift is
  // this one.
  // The range is formed from the state without the loss gate to keep
  // lnk_loss off the range arithmetic. After a loss every continuation flag
  // is clear, so the range of that cycle is never used.
  assign cont_left_d = (dend_open > k0_open) ? (dend_open - k0_open) : {REM_W{1'b0}};
  assign cont_count_d = (cont_left_d < {2'b00, cont_lim_open}) ? cont_left_d[POS_W-1:0] :
      cont_lim_open;
  assign cont_first_d = shift_open + BODY_REM[SHIFT_W-1:0];
  assign cont_end_d = {1'b0, cont_first_d} + {2'b00, cont_count_d};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_valid_q <= {MSG_VCS{1'b0}};
      cont_done_q  <= 1'b0;
      cont_lim_q   <= {POS_W{1'b0}};
      cont_first_q <= {SHIFT_W{1'b0}};
      cont_end_q   <= {(SHIFT_W + 1) {1'b0}};
    end else begin
      cont_valid_q <= cont_valid_d;
      cont_done_q  <= (rem_d != {REM_W{1'b0}}) && (rem_d <= BODY_REM);
      cont_lim_q   <= cont_lim_d;
      cont_first_q <= cont_first_d;
      cont_end_q   <= cont_end_d;
    end
  end

  // A line rotates by the start shift when a new message is written and by
  // the continuation shift otherwise
  always @(posedge clk) begin
    line_shift_q <= {
      (parse && st_here[RSP_I]) ? st_rec[RSP_I][RF_SHIFT+:SHIFT_W] : shift_d,
      (parse && st_here[REQ_I]) ? st_rec[REQ_I][RF_SHIFT+:SHIFT_W] : shift_d
    };
  end

  // ==========================================================================
  // Stage B: start records
  // ==========================================================================
  reg [       BODY_W-1:0] body_b_q;
  reg [      MSG_VCS-1:0] st_b_q;
  reg [      MSG_VCS-1:0] sdone_b_q;
  reg [      MSG_VCS-1:0] serr_b_q;
  reg [MSG_VCS*POS_W-1:0] spos_b_q;
  reg [        POS_W-1:0] smbase_b_q;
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
      smbase_b_q <= st_rec[REQ_I][RF_MBASE+:POS_W];
      slo_b_q    <= st_rec[REQ_I][RF_LO+:8];
      shi_b_q    <= st_rec[REQ_I][RF_HI+:8];
      srd_b_q    <= st_rec[REQ_I][RF_RD];
      swrp_b_q   <= st_rec[REQ_I][RF_WRP];
    end
  end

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
  assign crd_valid     = crd_valid_q;
  assign crd_vc        = crd_vc_q;
  assign crd_cnt       = crd_cnt_q;
  assign evt_malformed = mal_evt_q;

  assign cont_body     = body_a_q;
  assign cont_valid    = cont_valid_q;
  assign cont_done     = cont_done_q;
  assign cont_err      = cs_err_q;
  assign cont_lim      = cont_lim_q;
  assign cont_first    = cont_first_q;
  assign cont_end      = cont_end_q;
  assign cont_k0       = cs_k0_q;
  assign cont_dend     = cs_dend_q;
  assign cont_lo       = cs_lo_q;
  assign cont_hi       = cs_hi_q;
  assign cont_rd       = cs_rd_q;
  assign cont_wrp      = cs_wrp_q;

  assign start_body    = body_b_q;
  assign start_here    = st_b_q;
  assign start_done    = sdone_b_q;
  assign start_err     = serr_b_q;
  assign start_pos     = spos_b_q;
  assign line_shift    = line_shift_q;
  assign start_mbase   = smbase_b_q;
  assign start_lo      = slo_b_q;
  assign start_hi      = shi_b_q;
  assign start_rd      = srd_b_q;
  assign start_wrp     = swrp_b_q;
endmodule
