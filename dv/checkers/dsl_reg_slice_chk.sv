// ============================================================================
// dsl_reg_slice_chk.sv : assertions for dsl_reg_slice
// ============================================================================

module dsl_reg_slice_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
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

  // Reference queue of the two entries
  logic [WIDTH-1:0] model_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (out_valid && out_ready && model_q.size() > 0) begin
        void'(model_q.pop_front());
      end
      if (in_valid && in_ready) begin
        model_q.push_back(in_data);
      end
    end
  end

  // Occupancy, ready and order
  always @(negedge clk) begin
    if (checking) begin
      assert (model_q.size() <= 2)
      else $error("dsl_reg_slice: %0d entries held", model_q.size());
      assert (in_ready == (model_q.size() < 2))
      else $error("dsl_reg_slice: in_ready %0b with %0d entries", in_ready, model_q.size());
      assert (out_valid == (model_q.size() > 0))
      else $error("dsl_reg_slice: out_valid %0b with %0d entries", out_valid, model_q.size());
      if (out_valid && model_q.size() > 0) begin
        assert (out_data == model_q[0])
        else $error("dsl_reg_slice: out_data out of order");
      end
    end
  end

  // Output handshake
  assert property (@(posedge clk) disable iff (!checking)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("dsl_reg_slice: output dropped or changed while stalled");

endmodule

bind dsl_reg_slice dsl_reg_slice_chk #(
    .WIDTH(WIDTH)
) u_dsl_reg_slice_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
