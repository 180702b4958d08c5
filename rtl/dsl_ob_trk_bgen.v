// ============================================================================
// dsl_ob_trk_bgen.v : B generator with per-ID worst status
// ============================================================================

module dsl_ob_trk_bgen (
    input wire clk,
    input wire rst_n,

    // Tag information, written at allocation
    input wire       info_wr_valid,
    input wire [7:0] info_wr_tag,
    input wire [7:0] info_wr_id,
    input wire       info_wr_last,

    // Deliverable write tags
    input  wire       dlv_valid,
    input  wire [7:0] dlv_tag,
    output wire       dlv_ready,
    output wire [7:0] stat_tag,
    input  wire [1:0] stat_status,

    // Retire and free
    output wire       ret_valid,
    output wire [7:0] ret_tag,
    output wire [7:0] ret_id,
    output wire       free_valid,
    output wire [7:0] free_tag,

    // B
    output wire       b_valid,
    input  wire       b_ready,
    output wire [7:0] b_id,
    output wire [1:0] b_resp
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_TAGS = NUM_WTAGS;
  localparam integer NUM_IDS = 1 << AXI_SID_W;

  // --------------------------------------------------------------------------
  // Tag information and per-ID status
  // --------------------------------------------------------------------------
  reg     [AXI_SID_W-1:0] id_q         [0:NUM_TAGS-1];
  reg     [ NUM_TAGS-1:0] last_q;
  reg     [          1:0] worst_q      [ 0:NUM_IDS-1];

  reg                     w1_valid_q;
  reg     [    TAG_W-1:0] w1_tag_q;
  reg                     b_valid_q;
  reg     [AXI_SID_W-1:0] b_id_q;
  reg     [          1:0] b_resp_q;

  wire    [AXI_SID_W-1:0] w1_id;
  wire                    w1_last;
  wire    [          1:0] w1_worst_old;
  wire    [          1:0] w1_worst;
  wire                    w1_fire;

  integer                 i;

  always @(posedge clk) begin
    if (info_wr_valid) begin
      id_q[info_wr_tag]   <= info_wr_id;
      last_q[info_wr_tag] <= info_wr_last;
    end
  end

  // --------------------------------------------------------------------------
  // Piece stage
  // --------------------------------------------------------------------------
  // Response codes order by severity as numbers (DECERR 3 > SLVERR 2 > OKAY 0)
  assign w1_id        = id_q[w1_tag_q];
  assign w1_last      = last_q[w1_tag_q];
  assign w1_worst_old = worst_q[w1_id];
  assign w1_worst     = (stat_status > w1_worst_old) ? stat_status : w1_worst_old;
  assign stat_tag     = w1_tag_q;

  assign w1_fire      = w1_valid_q & (~w1_last | ~b_valid_q | b_ready);
  assign dlv_ready    = ~w1_valid_q | w1_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w1_tag_q   <= {TAG_W{1'b0}};
    end else if (dlv_ready) begin
      w1_valid_q <= dlv_valid;
      w1_tag_q   <= dlv_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_IDS; i = i + 1) begin
        worst_q[i] <= AXI_RESP_OKAY;
      end
    end else if (w1_fire) begin
      worst_q[w1_id] <= w1_last ? AXI_RESP_OKAY : w1_worst;
    end
  end

  // --------------------------------------------------------------------------
  // B register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= {AXI_SID_W{1'b0}};
      b_resp_q  <= AXI_RESP_OKAY;
    end else if (w1_fire && w1_last) begin
      b_valid_q <= 1'b1;
      b_id_q    <= w1_id;
      b_resp_q  <= w1_worst;
    end else if (b_ready) begin
      b_valid_q <= 1'b0;
    end
  end

  assign b_valid    = b_valid_q;
  assign b_id       = b_id_q;
  assign b_resp     = b_resp_q;

  assign ret_valid  = w1_fire;
  assign ret_tag    = w1_tag_q;
  assign ret_id     = w1_id;
  assign free_valid = w1_fire;
  assign free_tag   = w1_tag_q;

endmodule
