// ============================================================================
// dsl_rr_arb_chk.sv : assertions for dsl_rr_arb
// ============================================================================

module dsl_rr_arb_chk #(
    parameter int REQUESTERS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [REQUESTERS-1:0] req,
    input logic [REQUESTERS-1:0] grant,
    input logic                  accept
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

  // Grant shape
  assert property (@(posedge clk) disable iff (!checking) $onehot0(grant))
  else $error("dsl_rr_arb: grant %b is not one-hot", grant);

  assert property (@(posedge clk) disable iff (!checking) (grant & ~req) == '0)
  else $error("dsl_rr_arb: grant %b without request %b", grant, req);

  assert property (@(posedge clk) disable iff (!checking) (req != '0) |-> (grant != '0))
  else $error("dsl_rr_arb: requests %b and no grant", req);

  // Fairness. A requester that holds its request loses at most
  // REQUESTERS-1 accepted grants before it wins.
  int losses[REQUESTERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        losses[i] <= 0;
      end
    end else begin
      for (int i = 0; i < REQUESTERS; i++) begin
        if (!req[i] || (accept && grant[i])) begin
          losses[i] <= 0;
        end else if (accept) begin
          assert (!checking || losses[i] < REQUESTERS - 1)
          else $error("dsl_rr_arb: requester %0d passed over %0d times", i, losses[i] + 1);
          losses[i] <= losses[i] + 1;
        end
      end
    end
  end

endmodule

bind dsl_rr_arb dsl_rr_arb_chk #(
    .REQUESTERS(REQUESTERS)
) u_dsl_rr_arb_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .req   (req),
    .grant (grant),
    .accept(accept)
);
