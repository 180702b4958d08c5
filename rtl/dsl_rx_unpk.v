// ============================================================================
// dsl_rx_unpk.v : receive unpacker, parse and assembly per VC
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
  localparam integer REQ_I = 0;
  localparam integer RSP_I = 1;
  localparam integer MGT_I = 2;

  // ==========================================================================
  // Parse, stages A and B
  // ==========================================================================
  wire [BODY_W-1:0] cont_body;
  wire [       2:0] cont_valid;
  wire              cont_done;
  wire              cont_err;
  wire [       3:0] cont_lim;
  wire [       4:0] cont_first;
  wire [       5:0] cont_end;
  wire [       5:0] cont_k0;
  wire [       5:0] cont_dend;
  wire [       7:0] cont_lo;
  wire [       7:0] cont_hi;
  wire              cont_rd;
  wire              cont_wrp;
  wire [BODY_W-1:0] start_body;
  wire [       2:0] start_here;
  wire [       2:0] start_done;
  wire [       2:0] start_err;
  wire [      11:0] start_pos;
  wire [       9:0] line_shift;
  wire [       3:0] start_mbase;
  wire [       7:0] start_lo;
  wire [       7:0] start_hi;
  wire              start_rd;
  wire              start_wrp;

  dsl_rx_unpk_parse u_parse (
      .clk           (clk),
      .rst_n         (rst_n),
      .lnk_loss      (lnk_loss),
      .chk_unpk_valid(chk_unpk_valid),
      .chk_unpk_flit (chk_unpk_flit),
      .crd_valid     (unpk_crd_ret_valid),
      .crd_vc        (unpk_crd_ret_vc),
      .crd_cnt       (unpk_crd_ret_cnt),
      .evt_malformed (unpk_evt_malformed),
      .cont_body     (cont_body),
      .cont_valid    (cont_valid),
      .cont_done     (cont_done),
      .cont_err      (cont_err),
      .cont_lim      (cont_lim),
      .cont_first    (cont_first),
      .cont_end      (cont_end),
      .cont_k0       (cont_k0),
      .cont_dend     (cont_dend),
      .cont_lo       (cont_lo),
      .cont_hi       (cont_hi),
      .cont_rd       (cont_rd),
      .cont_wrp      (cont_wrp),
      .start_body    (start_body),
      .start_here    (start_here),
      .start_done    (start_done),
      .start_err     (start_err),
      .start_pos     (start_pos),
      .line_shift    (line_shift),
      .start_mbase   (start_mbase),
      .start_lo      (start_lo),
      .start_hi      (start_hi),
      .start_rd      (start_rd),
      .start_wrp     (start_wrp)
  );

  // ==========================================================================
  // Requests
  // ==========================================================================
  dsl_rx_unpk_line #(
      .HDR_QUANTA  (REQ_HDR_QUANTA),
      .FORCE_STATUS(0)
  ) u_line_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_loss  (lnk_loss),
      .cont_body (cont_body),
      .cont_valid(cont_valid[REQ_I]),
      .cont_done (cont_done),
      .cont_err  (cont_err),
      .cont_first(cont_first),
      .cont_end  (cont_end),
      .start_body(start_body),
      .start_here(start_here[REQ_I]),
      .start_done(start_done[REQ_I]),
      .start_err (start_err[REQ_I]),
      .start_pos (start_pos[REQ_I*POS_W+:POS_W]),
      .line_shift(line_shift[0+:5]),
      .out_valid (unpk_exe_valid),
      .out_err   (unpk_exe_err),
      .out_hdr   (unpk_exe_hdr),
      .out_data  (unpk_exe_data)
  );

  dsl_rx_unpk_mask u_mask (
      .clk        (clk),
      .lnk_loss   (lnk_loss),
      .cont_body  (cont_body),
      .start_body (start_body),
      .cont_valid (cont_valid[REQ_I]),
      .cont_done  (cont_done),
      .cont_lim   (cont_lim),
      .cont_k0    (cont_k0),
      .cont_dend  (cont_dend),
      .cont_lo    (cont_lo),
      .cont_hi    (cont_hi),
      .cont_rd    (cont_rd),
      .cont_wrp   (cont_wrp),
      .start_here (start_here[REQ_I]),
      .start_done (start_done[REQ_I]),
      .start_mbase(start_mbase),
      .start_lo   (start_lo),
      .start_hi   (start_hi),
      .start_rd   (start_rd),
      .start_wrp  (start_wrp),
      .out_mask   (unpk_exe_mask)
  );

  // ==========================================================================
  // Responses and management messages
  // ==========================================================================
  wire rsp_err_unused;

  dsl_rx_unpk_line #(
      .HDR_QUANTA  (1),
      .FORCE_STATUS(1)
  ) u_line_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_loss  (lnk_loss),
      .cont_body (cont_body),
      .cont_valid(cont_valid[RSP_I]),
      .cont_done (cont_done),
      .cont_err  (cont_err),
      .cont_first(cont_first),
      .cont_end  (cont_end),
      .start_body(start_body),
      .start_here(start_here[RSP_I]),
      .start_done(start_done[RSP_I]),
      .start_err (start_err[RSP_I]),
      .start_pos (start_pos[RSP_I*POS_W+:POS_W]),
      .line_shift(line_shift[5+:5]),
      .out_valid (unpk_trk_valid),
      .out_err   (rsp_err_unused),
      .out_hdr   (unpk_trk_hdr),
      .out_data  (unpk_trk_data)
  );

  dsl_rx_unpk_mgt u_mgt (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_loss  (lnk_loss),
      .cont_body (cont_body),
      .start_body(start_body),
      .cont_valid(cont_valid[MGT_I]),
      .cont_done (cont_done),
      .cont_err  (cont_err),
      .cont_lim  (cont_lim),
      .cont_k0   (cont_k0),
      .start_here(start_here[MGT_I]),
      .start_done(start_done[MGT_I]),
      .start_err (start_err[MGT_I]),
      .start_pos (start_pos[MGT_I*POS_W+:POS_W]),
      .out_valid (unpk_mgt_valid),
      .out_msg   (unpk_mgt_msg)
  );

  assign unpk_crd_msg = {unpk_mgt_valid, unpk_trk_valid, unpk_exe_valid};

endmodule
