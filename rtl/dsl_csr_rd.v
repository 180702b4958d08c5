// ============================================================================
// dsl_csr_rd.v : register read multiplexer outside the windows
// ============================================================================

module dsl_csr_rd (
    rd_addr,
    dev_words,
    ntf_words,
    tmr_words,
    irq_words,
    fw_words,
    cnt_words,
    rd_data
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = REG_ADDR_W - 2;
  localparam integer NTF_ALL_WORDS = NTF_ENTRIES * REG_NTF_WORDS;
  localparam integer NTF_IDX_LSB = $clog2(REG_NTF_STRIDE);
  localparam integer NTF_IDX_W = $clog2(NTF_ENTRIES);
  localparam integer NTF_PART_W = NTF_IDX_LSB - 2;
  localparam integer NTF_REGION_LSB = NTF_IDX_LSB + NTF_IDX_W;

  localparam [REG_ADDR_W-NTF_REGION_LSB-1:0] NTF_REGION = REG_NTF_REG[REG_ADDR_W-1:NTF_REGION_LSB];

  input wire [REG_ADDR_W-1:0] rd_addr;
  input wire [REG_DEV_WORDS*REG_DATA_W-1:0] dev_words;
  input wire [NTF_ALL_WORDS*REG_DATA_W-1:0] ntf_words;
  input wire [REG_TMR_WORDS*REG_DATA_W-1:0] tmr_words;
  input wire [REG_IRQ_WORDS*REG_DATA_W-1:0] irq_words;
  input wire [REG_FW_WORDS*REG_DATA_W-1:0] fw_words;
  input wire [CNT_NUM*REG_DATA_W-1:0] cnt_words;
  output reg [REG_DATA_W-1:0] rd_data;

  // Word offset of the address from a group base, and group membership. Only
  // the word address of the base and the low bits of the count matter.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [WORD_W-1:0] word_offset;
    input [REG_ADDR_W-1:0] addr;
    input [REG_ADDR_W-1:0] base;
    begin
      word_offset = addr[REG_ADDR_W-1:2] - base[REG_ADDR_W-1:2];
    end
  endfunction

  function automatic in_group;
    input [REG_ADDR_W-1:0] addr;
    input [REG_ADDR_W-1:0] base;
    input integer words;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      in_group = (addr[1:0] == 2'b00) && (addr[REG_ADDR_W-1:2] >= base[REG_ADDR_W-1:2]) &&
          ({2'b00, addr[REG_ADDR_W-1:2]} < {2'b00, base[REG_ADDR_W-1:2]} + words[REG_ADDR_W-1:0]);
    end
  endfunction

  wire [    WORD_W-1:0] dev_index;
  wire [    WORD_W-1:0] tmr_index;
  wire [    WORD_W-1:0] irq_index;
  wire [    WORD_W-1:0] fw_index;
  wire [    WORD_W-1:0] cnt_index;
  wire [ NTF_IDX_W-1:0] ntf_entry;
  wire [NTF_PART_W-1:0] ntf_part;
  wire                  ntf_hit;

  assign dev_index = word_offset(rd_addr, REG_DEV_VENDOR);
  assign tmr_index = word_offset(rd_addr, REG_TMO_TICK);
  assign irq_index = word_offset(rd_addr, REG_IRQ_STATUS);
  assign fw_index = word_offset(rd_addr, REG_FW_ROW);
  assign cnt_index = word_offset(rd_addr, REG_CNT_CRC);
  assign ntf_entry = rd_addr[NTF_IDX_LSB+:NTF_IDX_W];
  assign ntf_part = rd_addr[2+:NTF_PART_W];
  assign ntf_hit   = (rd_addr[REG_ADDR_W-1:NTF_REGION_LSB] == NTF_REGION) &&
      (rd_addr[1:0] == 2'b00) && ({1'b0, ntf_part} < REG_NTF_WORDS[NTF_PART_W:0]);

  always @* begin
    rd_data = {REG_DATA_W{1'b0}};
    if (in_group(rd_addr, REG_DEV_VENDOR, REG_DEV_WORDS)) begin
      rd_data = dev_words[dev_index*REG_DATA_W+:REG_DATA_W];
    end else if (ntf_hit) begin
      rd_data = ntf_words[(ntf_entry*REG_NTF_WORDS+{29'd0, ntf_part})*REG_DATA_W+:REG_DATA_W];
    end else if (in_group(rd_addr, REG_TMO_TICK, REG_TMR_WORDS)) begin
      rd_data = tmr_words[tmr_index*REG_DATA_W+:REG_DATA_W];
    end else if (in_group(rd_addr, REG_IRQ_STATUS, REG_IRQ_WORDS)) begin
      rd_data = irq_words[irq_index*REG_DATA_W+:REG_DATA_W];
    end else if (in_group(rd_addr, REG_FW_ROW, REG_FW_WORDS)) begin
      rd_data = fw_words[fw_index*REG_DATA_W+:REG_DATA_W];
    end else if (in_group(rd_addr, REG_CNT_CRC, CNT_NUM)) begin
      rd_data = cnt_words[cnt_index*REG_DATA_W+:REG_DATA_W];
    end
  end

endmodule
