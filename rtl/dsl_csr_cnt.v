// ============================================================================
// dsl_csr_cnt.v : saturating event counters, clear on write
// ============================================================================

module dsl_csr_cnt #(
    parameter integer NUM    = 21,
    parameter integer WIDTH  = 16,
    parameter integer INC_W  = 2,
    parameter integer DATA_W = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ NUM*INC_W-1:0] cnt_inc,
    input  wire [       NUM-1:0] cnt_clear,
    input  wire [     WIDTH-1:0] cnt_clear_mask,
    output wire [NUM*DATA_W-1:0] cnt_value
);

  genvar i;

  generate
    for (i = 0; i < NUM; i = i + 1) begin : g_cnt
      reg  [WIDTH-1:0] count_q;
      wire [WIDTH-1:0] count_base;
      wire [  WIDTH:0] count_sum;

      // An event in the clearing cycle is counted after the clear
      assign count_base = cnt_clear[i] ? (count_q & ~cnt_clear_mask) : count_q;
      assign count_sum  = {1'b0, count_base} + {{(WIDTH + 1 - INC_W) {1'b0}}, cnt_inc[i*INC_W+:INC_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {WIDTH{1'b0}};
        end else if (count_sum[WIDTH]) begin
          count_q <= {WIDTH{1'b1}};
        end else begin
          count_q <= count_sum[WIDTH-1:0];
        end
      end

      assign cnt_value[i*DATA_W+:DATA_W] = {{(DATA_W - WIDTH) {1'b0}}, count_q};
    end
  endgenerate

endmodule
