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
    input  wire [1:0] dlv_status,
    output wire       dlv_ready,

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

  localparam integer INFO_W = AXI_SID_W + 1;

  // --------------------------------------------------------------------------
  // Tag information and per-ID status
  // --------------------------------------------------------------------------
  reg     [          1:0] worst_q        [0:NUM_IDS-1];

  reg                     w1_valid_q;
  reg     [    TAG_W-1:0] w1_tag_q;
  reg     [          1:0] w1_status_q;
  reg                     w1_land_q;
  reg     [   INFO_W-1:0] w1_info_hold_q;
  reg                     b_valid_q;
  reg     [AXI_SID_W-1:0] b_id_q;
  reg     [          1:0] b_resp_q;

  wire    [   INFO_W-1:0] info_rdata;
  wire    [   INFO_W-1:0] w1_info;
  wire    [AXI_SID_W-1:0] w1_id;
  wire                    w1_last;
  wire    [          1:0] w1_worst_old;
  wire    [          1:0] w1_worst;
  wire                    w1_fire;
  wire                    w1_load;
  wire                    dlv_fire;
  reg                     skid_valid_q;
  reg     [    TAG_W-1:0] skid_tag_q;
  reg     [          1:0] skid_status_q;
  wire                    in_valid;
  wire    [    TAG_W-1:0] in_tag;
  wire    [          1:0] in_status;
  wire                    in_take;

  integer                 i;

  // Read when the tag is taken for delivery, held while B stalls
  dsl_rf_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_128x64")
  ) u_info_file (
      .clk  (clk),
      .we   (info_wr_valid),
      .waddr(info_wr_tag),
      .wmask({INFO_W{1'b1}}),
      .wdata({info_wr_last, info_wr_id}),
      .re   (in_take),
      .raddr(in_tag),
      .rdata(info_rdata)
  );

  assign w1_info = w1_land_q ? info_rdata : w1_info_hold_q;

  always @(posedge clk) begin
    w1_info_hold_q <= w1_info;
  end

  // --------------------------------------------------------------------------
  // Piece stage
  // --------------------------------------------------------------------------
  // Response codes order by severity as numbers (DECERR 3 > SLVERR 2 > OKAY 0)
  assign w1_id        = w1_info[AXI_SID_W-1:0];
  assign w1_last      = w1_info[AXI_SID_W];
  assign w1_worst_old = worst_q[w1_id];
  assign w1_worst     = (w1_status_q > w1_worst_old) ? w1_status_q : w1_worst_old;

  assign w1_fire      = w1_valid_q & (~w1_last | ~b_valid_q | b_ready);
  assign w1_load      = ~w1_valid_q | w1_fire;

  // Delivery skid. The tag tables see only its state as ready, so BREADY
  // does not reach their delivery rings in the same cycle.
  assign dlv_ready    = ~skid_valid_q;
  assign dlv_fire     = dlv_valid & dlv_ready;
  assign in_valid     = skid_valid_q | dlv_valid;
  assign in_tag       = skid_valid_q ? skid_tag_q : dlv_tag;
  assign in_status    = skid_valid_q ? skid_status_q : dlv_status;
  assign in_take      = in_valid & w1_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (w1_load) begin
      skid_valid_q <= 1'b0;
    end else if (dlv_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (dlv_fire && !w1_load) begin
      skid_tag_q    <= dlv_tag;
      skid_status_q <= dlv_status;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w1_tag_q <= {TAG_W{1'b0}};
      w1_status_q <= 2'd0;
      w1_land_q <= 1'b0;
    end else begin
      w1_land_q <= in_take;
      if (w1_load) begin
        w1_valid_q <= in_valid;
        w1_tag_q <= in_tag;
        w1_status_q <= in_status;
      end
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

  assign b_valid = b_valid_q;
  assign b_id    = b_id_q;
  assign b_resp  = b_resp_q;

  // --------------------------------------------------------------------------
  // Retire and free register
  // --------------------------------------------------------------------------
  // Both follow BREADY, so they leave toward the tag tables one cycle late
  reg                 ret_valid_q;
  reg [    TAG_W-1:0] ret_tag_q;
  reg [AXI_SID_W-1:0] ret_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= w1_fire;
    end
  end

  always @(posedge clk) begin
    ret_tag_q <= w1_tag_q;
    ret_id_q  <= w1_id;
  end

  assign ret_valid  = ret_valid_q;
  assign ret_tag    = ret_tag_q;
  assign ret_id     = ret_id_q;
  assign free_valid = ret_valid_q;
  assign free_tag   = ret_tag_q;

endmodule
