// ============================================================================
// dsl_rr_arb.v : round-robin arbiter with registered pointer
// ============================================================================

module dsl_rr_arb #(
    parameter REQUESTERS = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [REQUESTERS-1:0] req,
    output wire [REQUESTERS-1:0] grant,
    input  wire                  accept
);

  // Lowest set bit, one-hot
  function automatic [REQUESTERS-1:0] lowest_one;
    input [REQUESTERS-1:0] value;
    integer i;
    reg seen;
    begin
      lowest_one = {REQUESTERS{1'b0}};
      seen       = 1'b0;
      for (i = 0; i < REQUESTERS; i = i + 1) begin
        lowest_one[i] = value[i] & ~seen;
        seen          = seen | value[i];
      end
    end
  endfunction

  // Bits strictly above the one-hot position
  function automatic [REQUESTERS-1:0] above_one;
    input [REQUESTERS-1:0] value;
    integer i;
    reg seen;
    begin
      above_one = {REQUESTERS{1'b0}};
      seen      = 1'b0;
      for (i = 0; i < REQUESTERS; i = i + 1) begin
        above_one[i] = seen;
        seen         = seen | value[i];
      end
    end
  endfunction

  // Requesters at or above mask_q win first, then the rest from 0
  reg  [REQUESTERS-1:0] mask_q;
  wire [REQUESTERS-1:0] req_masked;

  assign req_masked = req & mask_q;
  assign grant      = (|req_masked) ? lowest_one(req_masked) : lowest_one(req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {REQUESTERS{1'b1}};
    end else if (accept & (|req)) begin
      mask_q <= above_one(grant);
    end
  end

endmodule
