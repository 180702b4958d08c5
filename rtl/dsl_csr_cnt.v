// ============================================================================
// dsl_csr_cnt.v : saturating event counters, clear on write
// ============================================================================

module dsl_csr_cnt #(
    parameter integer NUM   = 17,
    parameter integer WIDTH = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [      NUM-1:0] cnt_event,
    input  wire [      NUM-1:0] cnt_clear,
    input  wire [    WIDTH-1:0] cnt_clear_mask,
    output wire [NUM*WIDTH-1:0] cnt_value
);

  genvar i;

  generate
    for (i = 0; i < NUM; i = i + 1) begin : g_cnt
      reg  [WIDTH-1:0] count_q;
      wire [WIDTH-1:0] count_base;
      wire             count_full;

      // An event in the clearing cycle is counted after the clear
      assign count_base = cnt_clear[i] ? (count_q & ~cnt_clear_mask) : count_q;
      assign count_full = &count_base;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {WIDTH{1'b0}};
        end else if (cnt_event[i] && !count_full) begin
          count_q <= count_base + {{(WIDTH - 1) {1'b0}}, 1'b1};
        end else begin
          count_q <= count_base;
        end
      end

      assign cnt_value[i*WIDTH+:WIDTH] = count_q;
    end
  endgenerate

endmodule
