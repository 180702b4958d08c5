// ============================================================================
// dsl_csr_chk.sv : assertions for dsl_csr
// ============================================================================

`include "dsl_apb_chk.sv"

module dsl_csr_chk #(
    parameter int OB_WINDOWS = 32,
    parameter int IB_WINDOWS = 32,
    parameter int BASE_W     = 36,
    parameter int CNT_NUM    = 21,
    parameter int CNT_W      = 16,
    parameter int CNT_MULTI  = 11,
    parameter int IRQ_W      = 15
) (
    input logic                         clk,
    input logic                         rst_n,
    // APB
    input logic                         apb_psel,
    input logic                         apb_penable,
    input logic                         apb_pwrite,
    input logic [                 15:0] apb_paddr,
    input logic [                 31:0] apb_pwdata,
    input logic [                  3:0] apb_pstrb,
    input logic [                  2:0] apb_pprot,
    input logic                         apb_pready,
    input logic [                 31:0] apb_prdata,
    input logic                         apb_pslverr,
    // Management port
    input logic                         mgt_csr_req_valid,
    input logic                         mgt_csr_req_ready,
    input logic [                  2:0] mgt_csr_req_op,
    input logic [                 15:0] mgt_csr_req_addr,
    input logic [                 31:0] mgt_csr_req_wdata,
    input logic [                 31:0] mgt_csr_req_mgr,
    input logic                         csr_mgt_rsp_valid,
    input logic [                  1:0] csr_mgt_rsp_status,
    // Firewall port
    input logic                         csr_exe_fw_req,
    input logic                         csr_exe_fw_we,
    input logic [                  9:0] csr_exe_fw_row,
    input logic [                 63:0] csr_exe_fw_wdata,
    input logic                         exe_csr_fw_done,
    // Configuration
    input logic                         cfg_id_set,
    input logic [OB_WINDOWS*BASE_W-1:0] cfg_obw_mask,
    input logic [IB_WINDOWS*BASE_W-1:0] cfg_ibw_mask,
    input logic                         irq,
    // Internal state
    input logic                         mgt_in_commit,
    input logic                         apb_ready_q,
    input logic                         apb_commit,
    input logic                         mgt_commit,
    input logic [                 31:0] dev_id_q,
    input logic [            IRQ_W-1:0] irq_status_q,
    input logic [            IRQ_W-1:0] irq_enable_q,
    input logic [          CNT_NUM-1:0] cnt_clear,
    input logic [       CNT_NUM*32-1:0] cnt_words,
    // Management compare-and-write
    input logic [                  2:0] mgt_op,
    input logic [                 31:0] mgt_mgr,
    input logic [                 15:0] mgt_addr,
    input logic [                  2:0] mgt_access,
    input logic [                 31:0] mgt_reset,
    input logic [                 31:0] mgt_rd_data,
    input logic [                 31:0] mgt_cur,
    input logic [                 31:0] mgt_value,
    input logic [                 31:0] mgt_wdata,
    input logic [                  1:0] mgt_status,
    input logic [                 15:0] sw_addr,
    input logic [                 31:0] sw_wdata,
    input logic [                 31:0] sw_wmask,
    input logic [                 15:0] win_addr,
    input logic [                 31:0] win_wdata,
    input logic [                 31:0] win_wmask,
    input logic                         win_commit,
    input logic [                 31:0] port_owner
);

  // ==========================================================================
  // Claim registers: compare-and-write against the reset value only
  // ==========================================================================
  localparam logic [2:0] OP_CWRITE = 3'd2;
  localparam logic [2:0] OP_RESET = 3'd3;
  localparam logic [2:0] ACC_CLAIM = 3'd2;
  localparam logic [15:0] PORT_OWNER = 16'h000C;
  localparam logic [31:0] OWNER_FREE = 32'h0000_0000;

  assert property (@(posedge clk) disable iff (!armed)
                   mgt_commit && mgt_op == OP_CWRITE && mgt_access == ACC_CLAIM |-> mgt_rd_data == mgt_reset)
  else $error("dsl_csr: conditional write of a claim register not at its reset value");

  assert property (@(posedge clk) disable iff (!armed)
                   mgt_in_commit && mgt_access == ACC_CLAIM |-> mgt_cur == mgt_rd_data)
  else $error("dsl_csr: claim register compared against a stale value");

  assert property (@(posedge clk) disable iff (!armed)
                   mgt_commit && mgt_addr == PORT_OWNER && port_owner != OWNER_FREE |->
                   mgt_op == OP_RESET && mgt_mgr == port_owner && mgt_value == OWNER_FREE)
  else $error("dsl_csr: owned port taken by manager %08h", mgt_mgr);

  // ==========================================================================
  // Management write registered in the read cycle
  // ==========================================================================
  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] ACC_W1C = 3'd4;
  localparam logic [1:0] ST_OK = 2'd0;

  assert property (@(posedge clk) disable iff (!armed) mgt_commit |-> mgt_in_commit)
  else $error("dsl_csr: management write outside its commit cycle");

  assert property (@(posedge clk) disable iff (!armed)
                   mgt_in_commit |-> mgt_commit == (mgt_status == ST_OK && mgt_op != OP_READ))
  else $error("dsl_csr: management write enable %0d against status %0d", mgt_commit, mgt_status);

  assert property (@(posedge clk) disable iff (!armed)
                   mgt_commit |-> mgt_value == ((mgt_op != OP_RESET) ? mgt_wdata :
                                                ((mgt_access == ACC_W1C) ? 32'hFFFF_FFFF : mgt_reset)))
  else $error("dsl_csr: management write value %08h differs from the operation", mgt_value);

  assert property (@(posedge clk) disable iff (!armed)
                   mgt_commit |-> sw_addr == mgt_addr && sw_wdata == mgt_value && sw_wmask == '1)
  else $error("dsl_csr: write port holds %04h %08h in a management commit", sw_addr, sw_wdata);

  // The window copy of the write port must equal it in every write
  assert property (@(posedge clk) disable iff (!armed)
                   apb_commit || mgt_commit |->
                   win_addr == sw_addr && win_wdata == sw_wdata && win_wmask == sw_wmask)
  else $error("dsl_csr: window write copy %04h %08h differs", win_addr, win_wdata);

  assert property (@(posedge clk) disable iff (!armed) win_commit == mgt_in_commit)
  else $error("dsl_csr: window copy of the commit state differs");

  // ==========================================================================
  // APB port: at most one wait state, and only in a management commit cycle
  // ==========================================================================
  dsl_apb_chk #(
      .ADDR_W  (16),
      .DATA_W  (32),
      .MAX_WAIT(1)
  ) u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .pready (apb_pready),
      .prdata (apb_prdata),
      .pslverr(apb_pslverr)
  );

  assert property (@(posedge clk) disable iff (!armed) apb_ready_q && !apb_pready |-> mgt_in_commit)
  else $error("dsl_csr: wait state outside a management commit cycle");

  assert property (@(posedge clk) disable iff (!armed) !(apb_psel && apb_penable) |-> !apb_pslverr)
  else $error("dsl_csr: PSLVERR outside an access phase");

  assert property (@(posedge clk) disable iff (!armed) !(apb_commit && mgt_commit))
  else $error("dsl_csr: APB and management write in one cycle");

  // ==========================================================================
  // Management port
  // ==========================================================================
  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(mgt_csr_req_valid && mgt_csr_req_ready) -
          int'(csr_mgt_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!armed) mgt_csr_req_valid && !mgt_csr_req_ready |=>
                   mgt_csr_req_valid && $stable(
      {mgt_csr_req_op, mgt_csr_req_addr, mgt_csr_req_wdata, mgt_csr_req_mgr}
  ))
  else $error("dsl_csr: management request dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!armed) outstanding >= 0 && outstanding <= 1)
  else $error("dsl_csr: %0d management operations outstanding", outstanding);

  assert property (@(posedge clk) disable iff (!armed) csr_mgt_rsp_valid |-> outstanding == 1)
  else $error("dsl_csr: response without an accepted request");

  assert property (@(posedge clk) disable iff (!armed) mgt_csr_req_ready |->
                   outstanding == int'(csr_mgt_rsp_valid))
  else $error("dsl_csr: ready while an operation is in progress");

  assert property (@(posedge clk) disable iff (!armed) csr_mgt_rsp_valid |-> !$isunknown(
      csr_mgt_rsp_status
  ))
  else $error("dsl_csr: response status unknown");

  // ==========================================================================
  // Firewall request held until done
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!armed) csr_exe_fw_req && !exe_csr_fw_done |=>
                   csr_exe_fw_req && $stable(
      {csr_exe_fw_we, csr_exe_fw_row, csr_exe_fw_wdata}
  ))
  else $error("dsl_csr: firewall request dropped or changed before done");

  assert property (@(posedge clk) disable iff (!armed) exe_csr_fw_done |=> !csr_exe_fw_req)
  else $error("dsl_csr: firewall request still high after done");

  assert property (@(posedge clk) disable iff (!armed) exe_csr_fw_done |-> csr_exe_fw_req)
  else $error("dsl_csr: firewall done without a request");

  // Assertions start at the first reset, because before it the flops hold
  // random values that nothing has defined yet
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

  // ==========================================================================
  // Configuration and interrupt invariants
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!armed) cfg_id_set == (dev_id_q != 32'hFFFF_FFFF))
  else $error("dsl_csr: cfg_id_set does not follow the identifier");

  // Previous-cycle values are kept in flops here rather than taken from
  // $past inside an implication.
  logic irq_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_expected <= 1'b0;
    end else begin
      irq_expected <= |(irq_status_q & irq_enable_q);
    end
  end

  assert property (@(posedge clk) disable iff (!armed) irq == irq_expected)
  else $error("dsl_csr: irq is not the registered OR of enabled status");

  // A window mask is a run of ones from address bit 47 down
  for (genvar w = 0; w < OB_WINDOWS; w++) begin : g_ob_mask
    logic [BASE_W-1:0] inverse;
    assign inverse = ~cfg_obw_mask[w*BASE_W+:BASE_W];
    assert property (@(posedge clk) disable iff (!armed) cfg_obw_mask[w*BASE_W+BASE_W-1] &&
                     ((inverse & (inverse + 1'b1)) == '0))
    else $error("dsl_csr: outbound window %0d mask malformed", w);
  end

  for (genvar w = 0; w < IB_WINDOWS; w++) begin : g_ib_mask
    logic [BASE_W-1:0] inverse;
    assign inverse = ~cfg_ibw_mask[w*BASE_W+:BASE_W];
    assert property (@(posedge clk) disable iff (!armed) cfg_ibw_mask[w*BASE_W+BASE_W-1] &&
                     ((inverse & (inverse + 1'b1)) == '0))
    else $error("dsl_csr: inbound window %0d mask malformed", w);
  end

  // Counters only grow, by at most one, until cleared, and stick at the top.
  // The counter that also takes flushed responses grows by up to three. A
  // test that preloads a counter turns the step check off.
  bit cnt_step_check;

  initial cnt_step_check = !$test$plusargs("dsl_csr_cnt_preload");

  for (genvar i = 0; i < CNT_NUM; i++) begin : g_cnt
    logic [CNT_W-1:0] value;
    logic [CNT_W-1:0] last_value;
    logic             last_clear;
    logic             last_valid;

    localparam int Step = (i == CNT_MULTI) ? 3 : 1;

    logic [CNT_W-1:0] step;

    assign value = cnt_words[i*32+:CNT_W];
    assign step  = value - last_value;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_value <= '0;
        last_clear <= 1'b0;
        last_valid <= 1'b0;
      end else begin
        last_value <= value;
        last_clear <= cnt_clear[i];
        last_valid <= 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!armed || !cnt_step_check)
                     last_valid && !last_clear |->
                     (value >= last_value) && (step <= CNT_W'(Step)))
    else $error("dsl_csr: counter %0d stepped from %0h to %0h", i, last_value, value);

    assert property (@(posedge clk) disable iff (!armed)
                     last_valid && !last_clear && (&last_value) |-> &value)
    else $error("dsl_csr: counter %0d left saturation without a clear", i);

    assert property (@(posedge clk) disable iff (!armed) cnt_words[i*32+CNT_W+:32-CNT_W] == '0)
    else $error("dsl_csr: counter %0d reads bits above its width", i);
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================
  // An access phase in the first cycle after reset
  logic rst_q;
  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  c_apb_first_cycle :
  cover property (@(posedge clk) armed && !rst_q && apb_psel);

  // Each interrupt class raised
  c_irq_attach :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[0]));
  c_irq_detach :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[1]));
  c_irq_retrain :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[2]));
  c_irq_fw_done :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[3]));
  c_irq_timeout :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[4]));
  c_irq_denied :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[5]));
  c_irq_nowin :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[6]));
  c_irq_dstmis :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[7]));
  c_irq_malformed :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[8]));
  c_irq_mgt_bad :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[9]));
  c_irq_axi_err :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[10]));
  c_irq_crc :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[11]));
  c_irq_ntf_tmo :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[12]));
  c_irq_abort :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[13]));
  c_irq_stale :
  cover property (@(posedge clk) armed && $past(rst_n) && $rose(irq_status_q[14]));

endmodule

bind dsl_csr dsl_csr_chk #(
    .OB_WINDOWS(NUM_OB_WIN),
    .IB_WINDOWS(NUM_IB_WIN),
    .BASE_W    (WIN_W),
    .CNT_NUM   (CNT_NUM),
    .CNT_W     (CNT_W),
    .CNT_MULTI (CNT_EXE_STALE),
    .IRQ_W     (IRQ_W)
) u_dsl_csr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pprot         (apb_pprot),
    .apb_pready        (apb_pready),
    .apb_prdata        (apb_prdata),
    .apb_pslverr       (apb_pslverr),
    .mgt_csr_req_valid (mgt_csr_req_valid),
    .mgt_csr_req_ready (mgt_csr_req_ready),
    .mgt_csr_req_op    (mgt_csr_req_op),
    .mgt_csr_req_addr  (mgt_csr_req_addr),
    .mgt_csr_req_wdata (mgt_csr_req_wdata),
    .mgt_csr_req_mgr   (mgt_csr_req_mgr),
    .csr_mgt_rsp_valid (csr_mgt_rsp_valid),
    .csr_mgt_rsp_status(csr_mgt_rsp_status),
    .csr_exe_fw_req    (csr_exe_fw_req),
    .csr_exe_fw_we     (csr_exe_fw_we),
    .csr_exe_fw_row    (csr_exe_fw_row),
    .csr_exe_fw_wdata  (csr_exe_fw_wdata),
    .exe_csr_fw_done   (exe_csr_fw_done),
    .cfg_id_set        (cfg_id_set),
    .cfg_obw_mask      (cfg_obw_mask),
    .cfg_ibw_mask      (cfg_ibw_mask),
    .irq               (irq),
    .mgt_in_commit     (mgt_in_commit),
    .apb_ready_q       (apb_ready_q),
    .apb_commit        (apb_commit),
    .mgt_commit        (mgt_commit),
    .dev_id_q          (dev_id_q),
    .irq_status_q      (irq_status_q),
    .irq_enable_q      (irq_enable_q),
    .cnt_clear         (cnt_clear),
    .cnt_words         (cnt_words),
    .mgt_op            (u_mgt.op_q),
    .mgt_mgr           (u_mgt.mgr_q),
    .mgt_addr          (mgt_addr),
    .mgt_access        (mgt_attr[REG_DATA_W+:ACC_W]),
    .mgt_reset         (mgt_attr[0+:REG_DATA_W]),
    .mgt_rd_data       (mgt_rd_data),
    .mgt_cur           (u_mgt.cur_q),
    .mgt_value         (mgt_value),
    .mgt_wdata         (u_mgt.wdata_q),
    .mgt_status        (u_mgt.status),
    .sw_addr           (sw_addr),
    .sw_wdata          (sw_wdata),
    .sw_wmask          (sw_wmask),
    .win_addr          (win_addr_q),
    .win_wdata         (win_wdata_q),
    .win_wmask         (win_wmask_q),
    .win_commit        (win_commit_q),
    .port_owner        (port_owner_q)
);
