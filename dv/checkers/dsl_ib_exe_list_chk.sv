// ============================================================================
// dsl_ib_exe_list_chk.sv : assertions for the per-ID context lists
// ============================================================================

module dsl_ib_exe_list_chk #(
    parameter int PEND_SLOTS = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         app_linked,
    input logic [  6:0] app_tail,
    input logic         park,
    input logic [PEND_SLOTS-1:0] pend_valid,
    input logic [127:0] is_tail,
    input logic         s2_valid,
    input logic [  6:0] s2_id,
    input logic [127:0] list_valid
);

  // Checks start one cycle after the first reset
  // Time 0 is skipped, because there each port copy of rst_n starts at its
  // own random value and can show an edge that the design never saw.
  logic reset_seen[$];
  logic active_q;
  logic checking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      if ($time != 0 && reset_seen.size() == 0) begin
        reset_seen.push_back(1'b1);
      end
    end else begin
      active_q <= 1'b1;
    end
  end

  assign checking = active_q && (reset_seen.size() != 0);

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The tail found for an append is the tail of a live list
  assert property (@(posedge clk) disable iff (!checking) app_linked |-> is_tail[app_tail])
  else $error("dsl_ib_exe_list: append after a context that is not a tail");

  assert property (@(posedge clk) disable iff (!checking) s2_valid |-> list_valid[s2_id])
  else $error("dsl_ib_exe_list: pop of an empty list");

  // Pending heads: the slots fill in order and a park always finds one free
  assert property (@(posedge clk) disable iff (!checking) (pend_valid & (pend_valid + 1'b1)) == '0)
  else $error("dsl_ib_exe_list: pending slot used with a lower slot free");
  assert property (@(posedge clk) disable iff (!checking) park |-> !(&pend_valid))
  else $error("dsl_ib_exe_list: pending head lost, every slot taken");

endmodule

bind dsl_ib_exe_list dsl_ib_exe_list_chk #(
    .PEND_SLOTS(PEND_SLOTS)
) u_dsl_ib_exe_list_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .app_linked   (app_linked),
    .app_tail     (app_tail),
    .park         (park),
    .pend_valid   (pend_valid_q),
    .is_tail      (is_tail_q),
    .s2_valid     (s2_valid_q),
    .s2_id        (s2_id_q),
    .list_valid   (valid_q)
);
