// ============================================================================
// dsl_rx_unpk_chk.sv : packing rules and delivery checks for dsl_rx_unpk
// ============================================================================

module dsl_rx_unpk_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lnk_loss,
    input logic         chk_unpk_valid,
    input logic [991:0] chk_unpk_flit,
    input logic         unpk_crd_ret_valid,
    input logic [  1:0] unpk_crd_ret_vc,
    input logic [  2:0] unpk_crd_msg,
    input logic         unpk_trk_valid,
    input logic         unpk_exe_valid,
    input logic         unpk_exe_err,
    input logic [127:0] unpk_exe_hdr,
    input logic [255:0] unpk_exe_mask,
    input logic         unpk_mgt_valid,
    // Deliveries from a continuation and from a new message, per VC
    input logic [  2:0] deliver_cont,
    input logic [  2:0] deliver_start,
    // Line writes per line VC (REQ, RSP) and their window shifts
    input logic [  1:0] line_start,
    input logic [  1:0] line_cont,
    input logic [  9:0] line_shift,
    input logic [  4:0] cont_shift,
    // Request continuation completing before the loss gate, and a request
    // start completing
    input logic         mask_cont_last,
    input logic         mask_start_last,
    // Continuation state, and the line quanta that each line decodes from
    // the range registered beside it
    input logic [  3:0] cont_lim,
    input logic [  5:0] cont_k0,
    input logic [  5:0] cont_dend,
    input logic [ 63:0] line_enable
);

  localparam int BODY_QUANTA = 15;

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

  // Tests that feed rule violations on purpose switch the rule checks off
  bit rules_on;
  initial rules_on = !$test$plusargs("dsl_rx_unpk_chk_rules_off");

  function automatic bit listed(input logic [5:0] opcode);
    return opcode inside {6'h10, 6'h11, 6'h12, 6'h13, 6'h20, 6'h21, 6'h22,
                          6'h30, 6'h31, 6'h32, 6'h33};
  endfunction

  function automatic int header_quanta(input logic [1:0] vc);
    case (vc)
      2'd1:    return 2;
      2'd2:    return 1;
      default: return 4;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Independent walk of every verified flit
  // --------------------------------------------------------------------------
  int rem_q;
  logic [1:0] vc_q;
  int rem_d;
  logic [1:0] vc_d;
  logic rule1_ok;
  logic rule2_ok;
  logic rule3_ok;
  int segments;
  int last_start_pos[4];
  logic [63:0] opcode_start;
  logic [15:0] response_start;
  int new_span;

  always_comb begin
    int pos;
    int len;
    int hq;
    logic [1:0] vc;
    logic [63:0] quantum;
    logic stop;
    int starts[4];
    int completes[4];

    rule1_ok = 1'b1;
    rule2_ok = 1'b1;
    rule3_ok = 1'b1;
    quantum = 64'd0;
    vc = 2'd0;
    len = 0;
    hq = 0;
    starts = '{default: 0};
    completes = '{default: 0};
    last_start_pos = '{default: -1};
    opcode_start = '0;
    response_start = '0;
    new_span = 1;
    rem_d = 0;
    vc_d = vc_q;
    segments = 0;
    pos = 0;
    stop = 1'b0;
    if (rem_q > 0) begin
      segments = 1;
      if (rem_q <= BODY_QUANTA) begin
        completes[vc_q] = completes[vc_q] + 1;
        pos = rem_q;
      end else begin
        pos   = BODY_QUANTA;
        rem_d = rem_q - BODY_QUANTA;
      end
    end
    for (int step = 0; step < BODY_QUANTA; step++) begin
      if (!stop && pos < BODY_QUANTA) begin
        quantum = chk_unpk_flit[32+64*pos+:64];
        vc = quantum[5:4];
        len = int'(quantum[11:6]);
        hq = header_quanta(vc);
        if (quantum == 64'd0 || !listed(quantum[5:0]) || len < hq) begin
          stop = 1'b1;
        end else if (pos + hq > BODY_QUANTA) begin
          rule1_ok = 1'b0;
          stop = 1'b1;
        end else begin
          starts[vc] = starts[vc] + 1;
          last_start_pos[vc] = pos;
          opcode_start[quantum[5:0]] = 1'b1;
          if (vc == 2'd2) begin
            response_start[{quantum[1:0], quantum[45:44]}] = 1'b1;
          end
          segments = segments + 1;
          if (pos + len <= BODY_QUANTA) begin
            completes[vc] = completes[vc] + 1;
            pos = pos + len;
          end else begin
            rem_d = pos + len - BODY_QUANTA;
            vc_d  = vc;
            stop  = 1'b1;
            new_span = 1 + (rem_d + BODY_QUANTA - 1) / BODY_QUANTA;
          end
        end
      end
    end
    rule2_ok = (starts[1] <= 1) && (starts[2] <= 1) && (starts[3] <= 1);
    rule3_ok = (completes[1] <= 1) && (completes[2] <= 1) && (completes[3] <= 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q <= 0;
      vc_q  <= 2'd0;
    end else if (lnk_loss) begin
      rem_q <= 0;
    end else if (chk_unpk_valid) begin
      rem_q <= rem_d;
      vc_q  <= vc_d;
    end
  end

  wire flit_in = chk_unpk_valid && !lnk_loss;

  a_header_fits :
  assert property (@(posedge clk) disable iff (!armed || !rules_on) flit_in |-> rule1_ok)
  else $error("dsl_rx_unpk_chk: a message header does not fit in the body where it starts");

  a_one_start_per_vc :
  assert property (@(posedge clk) disable iff (!armed || !rules_on) flit_in |-> rule2_ok)
  else $error("dsl_rx_unpk_chk: two messages of one VC start in a flit");

  a_one_completion_per_vc :
  assert property (@(posedge clk) disable iff (!armed || !rules_on) flit_in |-> rule3_ok)
  else $error("dsl_rx_unpk_chk: two messages of one VC complete in a flit");

  // --------------------------------------------------------------------------
  // Deliveries
  // --------------------------------------------------------------------------
  a_credit_per_delivery :
  assert property (@(posedge clk) disable iff (!armed)
                   unpk_crd_msg == {unpk_mgt_valid, unpk_trk_valid, unpk_exe_valid})
  else $error("dsl_rx_unpk_chk: unpk_crd_msg does not match the deliveries");

  a_credit_return_vc :
  assert property (@(posedge clk) disable iff (!armed) unpk_crd_ret_valid |-> unpk_crd_ret_vc != 2'd0)
  else $error("dsl_rx_unpk_chk: credit return without a VC");

  a_quiet_after_loss :
  assert property (@(posedge clk) disable iff (!armed)
                   lnk_loss |=> !unpk_exe_valid && !unpk_trk_valid && !unpk_mgt_valid)
  else $error("dsl_rx_unpk_chk: delivery in the cycle after a link loss");

  // The byte range of a delivered request, from its own header
  logic [  5:0] exe_opcode;
  logic [  7:0] exe_nbm1;
  logic [  7:0] exe_lo;
  logic [  8:0] exe_hi;
  logic [255:0] exe_range;

  always_comb begin
    exe_opcode = unpk_exe_hdr[5:0];
    exe_nbm1   = unpk_exe_hdr[51:44];
    exe_lo     = (exe_opcode == 6'h13) ? (unpk_exe_hdr[71:64] & ~exe_nbm1) : unpk_exe_hdr[71:64];
    exe_hi     = {1'b0, exe_lo} + {1'b0, exe_nbm1};
    for (int i = 0; i < 256; i++) begin
      exe_range[i] = (i >= int'(exe_lo)) && (i <= int'(exe_hi));
    end
  end

  a_read_mask_zero :
  assert property (@(posedge clk) disable iff (!armed)
                   unpk_exe_valid && !unpk_exe_err && exe_opcode == 6'h10 |-> unpk_exe_mask == '0)
  else $error("dsl_rx_unpk_chk: read delivered with a byte mask");

  a_write_mask_range :
  assert property (@(posedge clk) disable iff (!armed)
                   unpk_exe_valid && !unpk_exe_err && exe_opcode inside {6'h11, 6'h13}
                   |-> unpk_exe_mask == exe_range)
  else $error("dsl_rx_unpk_chk: write mask differs from its byte range");

  a_partial_mask_inside :
  assert property (@(posedge clk) disable iff (!armed)
                   unpk_exe_valid && !unpk_exe_err && exe_opcode == 6'h12
                   |-> (unpk_exe_mask & ~exe_range) == '0)
  else $error("dsl_rx_unpk_chk: partial write mask outside its byte range");

  // One register per VC holds the delivered message, so a continuation and a
  // new message of one VC never complete at the same edge
  a_one_delivery_per_vc :
  assert property (@(posedge clk) disable iff (!armed) (deliver_cont & deliver_start) == 3'b000)
  else $error("dsl_rx_unpk_chk: two deliveries of one VC at one edge");

  // A start and a continuation that meet in one line register share one
  // rotation, so they must be the same message and carry the same shift
  a_meet_same_shift_req :
  assert property (@(posedge clk) disable iff (!armed)
                   line_start[0] && line_cont[0] |-> line_shift[4:0] == cont_shift)
  else $error("dsl_rx_unpk_chk: request start and continuation differ in their shift");

  a_meet_same_shift_rsp :
  assert property (@(posedge clk) disable iff (!armed)
                   line_start[1] && line_cont[1] |-> line_shift[9:5] == cont_shift)
  else $error("dsl_rx_unpk_chk: response start and continuation differ in their shift");

  // The line range of a continuation is formed a cycle early from the next
  // parse state. Body quantum b is written when it lies under the limit and
  // before the data end, at line quantum (15 + b + shift) mod 32.
  logic [31:0] enable_expected;
  always_comb begin
    enable_expected = '0;
    for (int b = 0; b < BODY_QUANTA; b++) begin
      if ((b < int'(cont_lim)) && (b + int'(cont_k0) < int'(cont_dend))) begin
        enable_expected[(BODY_QUANTA + b + int'(cont_shift)) % 32] = 1'b1;
      end
    end
  end

  a_cont_range_req :
  assert property (@(posedge clk) disable iff (!armed)
                   line_cont[0] && !line_start[0] |-> line_enable[31:0] == enable_expected)
  else $error("dsl_rx_unpk_chk: request line quanta %h, continuation state gives %h",
              line_enable[31:0], enable_expected);

  a_cont_range_rsp :
  assert property (@(posedge clk) disable iff (!armed)
                   line_cont[1] && !line_start[1] |-> line_enable[63:32] == enable_expected)
  else $error("dsl_rx_unpk_chk: response line quanta %h, continuation state gives %h",
              line_enable[63:32], enable_expected);

  // The mask range is chosen before the loss gate
  a_mask_one_range :
  assert property (@(posedge clk) disable iff (!armed) !(mask_cont_last && mask_start_last))
  else $error("dsl_rx_unpk_chk: request continuation and start complete together");

  a_request_opcode :
  assert property (@(posedge clk) disable iff (!armed) unpk_exe_valid |-> exe_opcode[5:4] == 2'd1)
  else $error("dsl_rx_unpk_chk: a message of another VC reached ib_exe");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_rsp_last_quantum :
  cover property (@(posedge clk) armed && flit_in && last_start_pos[2] == 14);
  c_req_last_fit :
  cover property (@(posedge clk) armed && flit_in && last_start_pos[1] == 13);
  c_mgt_last_fit :
  cover property (@(posedge clk) armed && flit_in && last_start_pos[3] == 11);
  c_four_segments :
  cover property (@(posedge clk) armed && flit_in && segments == 4);
  c_req_start_meets_cont :
  cover property (@(posedge clk) armed && line_start[0] && line_cont[0]);
  c_rsp_start_meets_cont :
  cover property (@(posedge clk) armed && line_start[1] && line_cont[1]);
  c_loss_mid_message :
  cover property (@(posedge clk) armed && lnk_loss && rem_q > 0);

  // Every opcode starts on its own VC, as the walk reads it from the flit
  c_opc_rd :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h10]);
  c_opc_wr :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h11]);
  c_opc_wrp :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h12]);
  c_opc_atm :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h13]);
  c_opc_rd_rsp :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h20]);
  c_opc_wr_rsp :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h21]);
  c_opc_atm_rsp :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h22]);
  c_opc_mgt_req :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h30]);
  c_opc_mgt_rsp :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h31]);
  c_opc_mgt_ntf :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h32]);
  c_opc_mgt_ntf_ack :
  cover property (@(posedge clk) armed && flit_in && opcode_start[6'h33]);

  // Error responses received, by response opcode and status
  c_rsp_in_rd_slverr :
  cover property (@(posedge clk) armed && flit_in && response_start[{2'd0, 2'd2}]);
  c_rsp_in_rd_decerr :
  cover property (@(posedge clk) armed && flit_in && response_start[{2'd0, 2'd3}]);
  c_rsp_in_wr_slverr :
  cover property (@(posedge clk) armed && flit_in && response_start[{2'd1, 2'd2}]);
  c_rsp_in_wr_decerr :
  cover property (@(posedge clk) armed && flit_in && response_start[{2'd1, 2'd3}]);
  c_rsp_in_atm_slverr :
  cover property (@(posedge clk) armed && flit_in && response_start[{2'd2, 2'd2}]);
  c_rsp_in_atm_decerr :
  cover property (@(posedge clk) armed && flit_in && response_start[{2'd2, 2'd3}]);

  // Message spans and shared flits
  c_span_two_flits :
  cover property (@(posedge clk) armed && flit_in && new_span == 2);
  c_span_three_flits :
  cover property (@(posedge clk) armed && flit_in && new_span == 3);
  c_three_vc_starts :
  cover property (@(posedge clk) armed && flit_in && last_start_pos[1] >= 0 &&
                  last_start_pos[2] >= 0 && last_start_pos[3] >= 0);

endmodule

bind dsl_rx_unpk dsl_rx_unpk_chk u_dsl_rx_unpk_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_loss          (lnk_loss),
    .chk_unpk_valid    (chk_unpk_valid),
    .chk_unpk_flit     (chk_unpk_flit),
    .unpk_crd_ret_valid(unpk_crd_ret_valid),
    .unpk_crd_ret_vc   (unpk_crd_ret_vc),
    .unpk_crd_msg      (unpk_crd_msg),
    .unpk_trk_valid    (unpk_trk_valid),
    .unpk_exe_valid    (unpk_exe_valid),
    .unpk_exe_err      (unpk_exe_err),
    .unpk_exe_hdr      (unpk_exe_hdr),
    .unpk_exe_mask     (unpk_exe_mask),
    .unpk_mgt_valid    (unpk_mgt_valid),
    .deliver_cont      ({u_mgt.deliver_cont, u_line_rsp.deliver_cont, u_line_req.deliver_cont}),
    .deliver_start     ({u_mgt.deliver_start, u_line_rsp.deliver_start, u_line_req.deliver_start}),
    .line_start        ({u_line_rsp.start_here, u_line_req.start_here}),
    .line_cont         ({u_line_rsp.cont_here, u_line_req.cont_here}),
    .line_shift        ({u_line_rsp.line_shift, u_line_req.line_shift}),
    .cont_shift        (u_parse.cs_shift_q),
    .mask_cont_last    (u_mask.cont_last),
    .mask_start_last   (u_mask.deliver_start),
    .cont_lim          (u_parse.cont_lim),
    .cont_k0           (u_parse.cont_k0),
    .cont_dend         (u_parse.cont_dend),
    .line_enable       ({u_line_rsp.line_enable, u_line_req.line_enable})
);
