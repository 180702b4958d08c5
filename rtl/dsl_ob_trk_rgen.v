// ============================================================================
// dsl_ob_trk_rgen.v : reorder SRAM and R beat generator
// ============================================================================

module dsl_ob_trk_rgen (
    input wire clk,
    input wire rst_n,

    // Tag information, written at allocation
    input  wire       info_wr_valid,
    input  wire [7:0] info_wr_tag,
    input  wire [7:0] info_wr_id,
    input  wire [7:0] info_wr_beat_addr,
    input  wire [2:0] info_wr_size,
    input  wire [7:0] info_wr_beats_m1,
    input  wire [7:0] info_wr_wrap_mask,
    input  wire       info_wr_last,
    output wire       info_wr_ready,

    // Response data from the receive side, written one cycle later
    input wire          line_wr_valid,
    input wire [   7:0] line_wr_tag,
    input wire [2047:0] line_wr_data,

    // Deliverable read tags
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

    // R
    output wire          r_valid,
    input  wire          r_ready,
    output wire [   7:0] r_id,
    output wire [1023:0] r_data,
    output wire [   1:0] r_resp,
    output wire          r_last
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Tag information word
  // --------------------------------------------------------------------------
  localparam integer INFO_W = 32;
  localparam integer IF_ADDR_LSB = 0;
  localparam integer IF_SIZE_LSB = 8;
  localparam integer IF_BEATS_LSB = 11;
  localparam integer IF_WRAP_LSB = 19;
  localparam integer IF_LAST = 22;
  localparam integer IF_ID_LSB = 23;
  localparam integer IF_SPARE = 31;
  localparam integer WRAP_CODE_W = 3;
  localparam integer HALF_W = LINE_W / 2;

  // The wrap mask is 2^k - 1 with k in 1..8, kept as k - 1
  function automatic [WRAP_CODE_W-1:0] wrap_code;
    input [7:0] mask;
    begin
      case (mask)
        8'h01:   wrap_code = 3'd0;
        8'h03:   wrap_code = 3'd1;
        8'h07:   wrap_code = 3'd2;
        8'h0F:   wrap_code = 3'd3;
        8'h1F:   wrap_code = 3'd4;
        8'h3F:   wrap_code = 3'd5;
        8'h7F:   wrap_code = 3'd6;
        default: wrap_code = 3'd7;
      endcase
    end
  endfunction

  function automatic [7:0] wrap_mask;
    input [WRAP_CODE_W-1:0] code;
    integer k;
    begin
      wrap_mask = 8'd0;
      for (k = 0; k < 8; k = k + 1) begin
        wrap_mask[k] = (k <= code);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg                    wb_valid0_q;
  reg                    wb_valid1_q;
  reg  [      TAG_W-1:0] wb_tag0_q;
  reg  [      TAG_W-1:0] wb_tag1_q;
  reg  [     INFO_W-1:0] wb_data0_q;
  reg  [     INFO_W-1:0] wb_data1_q;
  wire [     INFO_W-1:0] wb_push_data;
  wire                   wb_hit;
  wire                   wb_write;

  // Tag waiting for its information read
  wire                   i1_valid;
  wire [      TAG_W-1:0] i1_tag;
  wire [            1:0] i1_status;
  reg                    iland_q;
  reg  [      TAG_W-1:0] iland_tag_q;
  reg  [            1:0] iland_status_q;

  // Tag with information, waiting for r1
  reg                    r0_valid_q;
  reg  [      TAG_W-1:0] r0_tag_q;
  reg  [            1:0] r0_status_q;
  reg  [     INFO_W-1:0] r0_info_q;

  // Tag with information, reading its line until the line is captured
  reg                    r1_valid_q;
  reg  [      TAG_W-1:0] r1_tag_q;
  reg  [            1:0] r1_status_q;
  reg  [     INFO_W-1:0] r1_info_q;
  reg                    land_q;
  reg  [            1:0] land_status_q;
  reg                    spec_ok_q;

  reg                    out_valid_q;
  reg  [     HALF_W-1:0] out_beat_q;
  reg  [     HALF_W-1:0] out_other_q;
  reg  [      TAG_W-1:0] out_tag_q;
  reg  [  AXI_SID_W-1:0] out_id_q;
  reg  [            7:0] out_addr_q;
  reg  [            2:0] out_size_q;
  reg  [            7:0] out_cnt_q;
  reg  [            7:0] out_mask_q;
  reg                    out_last_q;
  reg  [            1:0] out_resp_q;

  wire [     INFO_W-1:0] info_rdata;
  wire [     LINE_W-1:0] line_rdata;
  wire [            7:0] r1_addr;
  wire [            2:0] r1_size;
  wire [            7:0] r1_beats_m1;
  wire [WRAP_CODE_W-1:0] r1_wrap;
  wire                   r1_last;
  wire [  AXI_SID_W-1:0] r1_id;
  // Spare bit of the information word
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   r1_spare;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registered line write
  reg                    lw_valid_q;
  reg  [      TAG_W-1:0] lw_tag_q;
  reg  [     LINE_W-1:0] lw_data_q;

  wire                   info_issue;
  wire                   r0_move;
  wire                   beat_fire;
  wire                   out_end;
  wire                   out_free;
  wire                   capture;
  wire                   spec_slot;
  wire                   issue;
  wire [            7:0] beat_step;
  wire [            7:0] beat_next;

  // --------------------------------------------------------------------------
  // Information write buffer
  // --------------------------------------------------------------------------
  // Reads of the information RAM win over allocation writes, which wait in
  // two registers. A read issues at most every other cycle, so a write waits
  // at most a few cycles, and a read of a tag whose write still waits is held
  // back. Allocation of a read tag waits while both registers are full.
  assign wb_push_data = {
    1'b0,
    info_wr_id,
    info_wr_last,
    wrap_code(info_wr_wrap_mask),
    info_wr_beats_m1,
    info_wr_size,
    info_wr_beat_addr
  };
  assign wb_hit = (wb_valid0_q & (wb_tag0_q == i1_tag)) | (wb_valid1_q & (wb_tag1_q == i1_tag));
  assign wb_write = wb_valid0_q & ~info_issue;
  assign info_wr_ready = ~wb_valid1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid0_q <= 1'b0;
      wb_valid1_q <= 1'b0;
    end else if (wb_write) begin
      wb_valid0_q <= wb_valid1_q | info_wr_valid;
      wb_valid1_q <= wb_valid1_q & info_wr_valid;
    end else if (info_wr_valid) begin
      wb_valid0_q <= 1'b1;
      wb_valid1_q <= wb_valid0_q;
    end
  end

  always @(posedge clk) begin
    if (wb_write) begin
      if (wb_valid1_q) begin
        wb_tag0_q  <= wb_tag1_q;
        wb_data0_q <= wb_data1_q;
        wb_tag1_q  <= info_wr_tag;
        wb_data1_q <= wb_push_data;
      end else begin
        wb_tag0_q  <= info_wr_tag;
        wb_data0_q <= wb_push_data;
      end
    end else if (info_wr_valid) begin
      if (wb_valid0_q) begin
        wb_tag1_q  <= info_wr_tag;
        wb_data1_q <= wb_push_data;
      end else begin
        wb_tag0_q  <= info_wr_tag;
        wb_data0_q <= wb_push_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Information read
  // --------------------------------------------------------------------------
  // The information is read ahead of the line, so the two RAM ports are
  // contended separately (allocation writes, receive-side writes). The read
  // lands in r0, which must be empty in the landing cycle.
  assign r0_move    = r0_valid_q & (~r1_valid_q | capture);
  assign info_issue = i1_valid & ~iland_q & (~r0_valid_q | r0_move) & ~wb_hit;

  // The tag tables see only the skid register's state as ready, so RREADY
  // does not reach their delivery rings in the same cycle
  dsl_reg_slice #(
      .WIDTH(TAG_W + 2)
  ) u_dlv_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dlv_valid),
      .in_ready (dlv_ready),
      .in_data  ({dlv_status, dlv_tag}),
      .out_valid(i1_valid),
      .out_ready(info_issue),
      .out_data ({i1_status, i1_tag})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iland_q    <= 1'b0;
      r0_valid_q <= 1'b0;
    end else begin
      iland_q <= info_issue;
      if (iland_q) begin
        r0_valid_q <= 1'b1;
      end else if (r0_move) begin
        r0_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (info_issue) begin
      iland_tag_q    <= i1_tag;
      iland_status_q <= i1_status;
    end
    if (iland_q) begin
      r0_tag_q <= iland_tag_q;
      r0_status_q <= iland_status_q;
      r0_info_q <= info_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Line read
  // --------------------------------------------------------------------------
  // The line lands one cycle after the read and must be captured then,
  // because a receive-side write may follow. A read is issued when the output
  // register is free at the landing edge for sure, or, once per tag, when it
  // is free only if RREADY stays high for one more cycle. A landing line that
  // finds the register still busy is dropped and read again once the register
  // is free.
  assign beat_fire = out_valid_q & r_ready;
  assign out_end = beat_fire & (out_cnt_q == 8'd0);
  assign out_free = ~out_valid_q | out_end;
  assign capture = land_q & out_free;

  assign spec_slot = spec_ok_q & out_valid_q &
      ((beat_fire & (out_cnt_q == 8'd1)) | (~beat_fire & (out_cnt_q == 8'd0)));

  assign issue = r1_valid_q & ~land_q & ~lw_valid_q & (out_free | spec_slot);

  assign r1_addr = r1_info_q[IF_ADDR_LSB+:8];
  assign r1_size = r1_info_q[IF_SIZE_LSB+:3];
  assign r1_beats_m1 = r1_info_q[IF_BEATS_LSB+:8];
  assign r1_wrap = r1_info_q[IF_WRAP_LSB+:WRAP_CODE_W];
  assign r1_last = r1_info_q[IF_LAST];
  assign r1_id = r1_info_q[IF_ID_LSB+:AXI_SID_W];
  assign r1_spare = r1_info_q[IF_SPARE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      land_q     <= 1'b0;
      spec_ok_q  <= 1'b1;
    end else begin
      if (!r1_valid_q || capture) begin
        r1_valid_q <= r0_valid_q;
      end
      land_q <= issue;
      if (land_q) begin
        spec_ok_q <= capture;
      end
    end
  end

  always @(posedge clk) begin
    if (r0_move) begin
      r1_tag_q <= r0_tag_q;
      r1_status_q <= r0_status_q;
      r1_info_q <= r0_info_q;
    end
    if (issue) begin
      land_status_q <= r1_status_q;
    end
  end

  // --------------------------------------------------------------------------
  // Line write register
  // --------------------------------------------------------------------------
  // The macros sit away from the match logic, so the write is registered and
  // reaches them one cycle after the response. The tag stays outstanding
  // until its commit one cycle later still, so no read of the line can come
  // first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= line_wr_valid;
    end
  end

  // Captured in every cycle, so the late write decision drives no enable
  always @(posedge clk) begin
    lw_tag_q  <= line_wr_tag;
    lw_data_q <= line_wr_data;
  end

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  dsl_ram_1p #(
      .WIDTH    (INFO_W),
      .DEPTH    (NUM_RTAGS),
      .COL_WIDTH(INFO_W),
      .MACRO    ("fakeram7_256x32")
  ) u_info_ram (
      .clk   (clk),
      .en    (wb_write | info_issue),
      .we    (wb_write),
      .addr  (wb_write ? wb_tag0_q : i1_tag),
      .col_we(1'b1),
      .wdata (wb_data0_q),
      .rdata (info_rdata)
  );

  dsl_ram_1p #(
      .WIDTH    (LINE_W),
      .DEPTH    (NUM_RTAGS),
      .COL_WIDTH(256),
      .MACRO    ("fakeram7_256x256")
  ) u_line_ram (
      .clk   (clk),
      .en    (lw_valid_q | issue),
      .we    (lw_valid_q),
      .addr  (lw_valid_q ? lw_tag_q : r1_tag_q),
      .col_we({(LINE_W / 256) {1'b1}}),
      .wdata (lw_data_q),
      .rdata (line_rdata)
  );

  // --------------------------------------------------------------------------
  // Output register and beat sequence
  // --------------------------------------------------------------------------
  assign beat_step = 8'd1 << out_size_q;
  assign beat_next = (out_addr_q & ~out_mask_q) | ((out_addr_q + beat_step) & out_mask_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (capture) begin
      out_valid_q <= 1'b1;
    end else if (out_end) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      out_beat_q <= r1_addr[7] ? line_rdata[HALF_W+:HALF_W] : line_rdata[0+:HALF_W];
      out_other_q <= r1_addr[7] ? line_rdata[0+:HALF_W] : line_rdata[HALF_W+:HALF_W];
      out_tag_q <= r1_tag_q;
      out_id_q <= r1_id;
      out_addr_q <= r1_addr;
      out_size_q <= r1_size;
      out_cnt_q <= r1_beats_m1;
      out_mask_q <= wrap_mask(r1_wrap);
      out_last_q <= r1_last;
      out_resp_q <= land_status_q;
    end else if (beat_fire) begin
      out_cnt_q  <= out_cnt_q - 1'b1;
      out_addr_q <= beat_next;
      if (beat_next[7] != out_addr_q[7]) begin
        out_beat_q  <= out_other_q;
        out_other_q <= out_beat_q;
      end
    end
  end

  // Byte lane = address mod 128, so bit 7 of the beat address picks the
  // half. The halves are swapped as the beat address crosses, so R data
  // leaves a register without the 1024-bit select.
  assign r_valid = out_valid_q;
  assign r_id    = out_id_q;
  assign r_resp  = out_resp_q;
  assign r_last  = out_last_q & (out_cnt_q == 8'd0);
  assign r_data  = out_beat_q;

  // --------------------------------------------------------------------------
  // Retire and free registers
  // --------------------------------------------------------------------------
  // Both follow RREADY, so they leave toward the tag tables one cycle late
  reg                 ret_valid_q;
  reg [    TAG_W-1:0] ret_tag_q;
  reg [AXI_SID_W-1:0] ret_id_q;
  reg                 free_valid_q;
  reg [    TAG_W-1:0] free_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q  <= 1'b0;
      free_valid_q <= 1'b0;
    end else begin
      ret_valid_q  <= capture;
      free_valid_q <= out_end;
    end
  end

  always @(posedge clk) begin
    ret_tag_q  <= r1_tag_q;
    ret_id_q   <= r1_id;
    free_tag_q <= out_tag_q;
  end

  assign ret_valid  = ret_valid_q;
  assign ret_tag    = ret_tag_q;
  assign ret_id     = ret_id_q;
  assign free_valid = free_valid_q;
  assign free_tag   = free_tag_q;

endmodule
