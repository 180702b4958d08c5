// ============================================================================
// dsl_ib_exe_rfq_chk.sv : assertions for the register-file queue
// ============================================================================

module dsl_ib_exe_rfq_chk #(
    parameter int WIDTH      = 16,
    parameter int DEPTH      = 128,
    parameter int ADDR_WIDTH = 7,
    parameter int COUNT_W    = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
    input logic [   COUNT_W-1:0] count,
    input logic                  file_we,
    input logic [ADDR_WIDTH-1:0] file_waddr,
    input logic                  file_re,
    input logic [ADDR_WIDTH-1:0] file_raddr,
    input logic [           1:0] buf_count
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

  if (ADDR_WIDTH != $clog2(DEPTH)) begin : g_bad_addr_width
    $fatal(1, "dsl_ib_exe_rfq: ADDR_WIDTH %0d is not the derived value", ADDR_WIDTH);
  end
  if (COUNT_W != $clog2(DEPTH + 1)) begin : g_bad_count_width
    $fatal(1, "dsl_ib_exe_rfq: COUNT_W %0d is not the derived value", COUNT_W);
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  logic [WIDTH-1:0] model_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop_valid && pop_ready) begin
        assert (!checking || model_q.size() > 0)
        else $error("dsl_ib_exe_rfq: pop from an empty queue");
        if (model_q.size() > 0) begin
          void'(model_q.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        model_q.push_back(push_data);
      end
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      assert (int'(count) == model_q.size())
      else $error("dsl_ib_exe_rfq: count %0d, expected %0d", count, model_q.size());
      assert (push_ready == (model_q.size() < DEPTH))
      else $error("dsl_ib_exe_rfq: push_ready %0b with %0d entries", push_ready, model_q.size());
      assert (!pop_valid || model_q.size() > 0)
      else $error("dsl_ib_exe_rfq: pop_valid with no entry");
      if (pop_valid && model_q.size() > 0) begin
        assert (pop_data == model_q[0])
        else $error("dsl_ib_exe_rfq: pop_data out of order");
      end
      assert (buf_count <= 2'd2)
      else $error("dsl_ib_exe_rfq: output buffer over two entries");
    end
  end

  // ==========================================================================
  // Handshake, progress and file port use
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!checking)
                   pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("dsl_ib_exe_rfq: pop side dropped or changed while stalled");

  // The count follows every push and pop
  assert property (@(posedge clk) disable iff (!checking)
                   1 |=> count == $past(count) + COUNT_W'($past(push_valid && push_ready)) -
                                  COUNT_W'($past(pop_valid && pop_ready)))
  else $error("dsl_ib_exe_rfq: count does not follow the pushes and pops");

  assert property (@(posedge clk) disable iff (!checking) pop_valid |-> count != '0)
  else $error("dsl_ib_exe_rfq: entry offered from an empty queue");

  // A waiting entry reaches the output within two cycles
  assert property (@(posedge clk) disable iff (!checking)
                   count != '0 && !pop_valid |=> ##[0:1] pop_valid)
  else $error("dsl_ib_exe_rfq: entry not prefetched");

  assert property (@(posedge clk) disable iff (!checking)
                   file_we && file_re |-> file_waddr != file_raddr)
  else $error("dsl_ib_exe_rfq: file read and write of one address in one cycle");

endmodule

bind dsl_ib_exe_rfq dsl_ib_exe_rfq_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .COUNT_W   (COUNT_W)
) u_dsl_ib_exe_rfq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .file_we   (file_we),
    .file_waddr(wr_ptr_q),
    .file_re   (file_re),
    .file_raddr(rd_ptr_q),
    .buf_count (buf_count_q)
);
