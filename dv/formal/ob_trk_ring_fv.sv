// ============================================================================
// ob_trk_ring_fv.sv : order proof of the tag ring
// ============================================================================

module ob_trk_ring_fv #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             pick
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic             next_valid;
  logic [WIDTH-1:0] next_data;

  dsl_ob_trk_ring #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO("fakeregfile_128x64")
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .next_valid(next_valid),
      .next_data (next_data)
  );

  // ==========================================================================
  // Tracked entry
  // ==========================================================================
  // One entry, picked freely at its push, is followed through the queue. It
  // must leave exactly when every entry ahead of it has left, with its data.
  wire push = push_valid;
  wire pop  = pop_valid && pop_ready;

  logic [COUNT_W-1:0] held_q;
  logic               tracked_q;
  logic               done_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [  WIDTH-1:0] data_q;

  wire take = push && pick && !tracked_q && !done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q    <= '0;
      tracked_q <= 1'b0;
      done_q    <= 1'b0;
      ahead_q   <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(push) - COUNT_W'(pop);
      if (take) begin
        tracked_q <= 1'b1;
        data_q    <= push_data;
        ahead_q   <= held_q - COUNT_W'(pop);
      end else if (tracked_q && pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
          done_q    <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Head look-ahead of the previous cycle
  logic             next_valid_q;
  logic [WIDTH-1:0] next_data_q;
  logic             ahead_ok_q;

  always_ff @(posedge clk) begin
    next_valid_q <= next_valid;
    next_data_q  <= next_data;
    ahead_ok_q   <= rst_n;
  end

  // The ring is never offered more tags than it holds
  always_comb begin
    if (rst_n) begin
      assume (!push_valid || held_q < COUNT_W'(DEPTH) || pop);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      assert (!pop_valid || held_q != '0);
      if (tracked_q) begin
        assert (ahead_q < held_q);
      end
      if (tracked_q && pop && ahead_q == '0) begin
        assert (pop_data == data_q);
      end
      if (ahead_ok_q) begin
        assert (pop_valid == next_valid_q);
        assert (!pop_valid || pop_data == next_data_q);
      end
    end
  end

endmodule
