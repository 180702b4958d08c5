// ============================================================================
// dsl_fifo_chk.sv : assertions for dsl_fifo
// ============================================================================

module dsl_fifo_chk #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 4,
    parameter int ADDR_WIDTH  = 2,
    parameter int COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  // Checks start one cycle after the first reset. The reset record is a
  // queue because it starts empty, while a flag would start random. The
  // flopped enable keeps rst_n an asynchronous net only, as in the design.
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

  // Parameters
  if (DEPTH < 2) begin : g_bad_depth
    $fatal(1, "dsl_fifo: DEPTH %0d below 2", DEPTH);
  end
  if (ADDR_WIDTH != $clog2(DEPTH)) begin : g_bad_addr_width
    $fatal(1, "dsl_fifo: ADDR_WIDTH %0d is not the derived value", ADDR_WIDTH);
  end
  if (COUNT_WIDTH != $clog2(DEPTH + 1)) begin : g_bad_count_width
    $fatal(1, "dsl_fifo: COUNT_WIDTH %0d is not the derived value", COUNT_WIDTH);
  end

  // Reference queue. A refused push (push_valid without push_ready) adds
  // nothing, so a FIFO that stored it fails the order check.
  logic [WIDTH-1:0] model_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop_valid && pop_ready) begin
        assert (!checking || model_q.size() > 0)
        else $error("dsl_fifo: pop from an empty FIFO");
        if (model_q.size() > 0) begin
          void'(model_q.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        model_q.push_back(push_data);
      end
    end
  end

  // Occupancy and flags
  always @(negedge clk) begin
    if (checking) begin
      assert (int'(count) == model_q.size())
      else $error("dsl_fifo: count %0d, expected %0d", count, model_q.size());
      assert (push_ready == (model_q.size() < DEPTH))
      else $error("dsl_fifo: push_ready %0b with %0d entries", push_ready, model_q.size());
      assert (pop_valid == (model_q.size() > 0))
      else $error("dsl_fifo: pop_valid %0b with %0d entries", pop_valid, model_q.size());
      if (pop_valid && model_q.size() > 0) begin
        assert (pop_data == model_q[0])
        else $error("dsl_fifo: pop_data out of order");
      end
    end
  end

  // Output handshake
  assert property (@(posedge clk) disable iff (!checking)
                   pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("dsl_fifo: pop side dropped or changed while stalled");

endmodule

bind dsl_fifo dsl_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .ADDR_WIDTH (ADDR_WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_dsl_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
