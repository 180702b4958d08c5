// ============================================================================
// dsl_csr.v : APB4 and management register block
// ============================================================================

module dsl_csr (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq,
    cfg_node_id,
    cfg_id_set,
    cfg_link_en,
    cfg_obw_en,
    cfg_obw_base,
    cfg_obw_mask,
    cfg_obw_dst,
    cfg_obw_rbase,
    cfg_ibw_en,
    cfg_ibw_base,
    cfg_ibw_mask,
    cfg_tmo_tick,
    cfg_abort_bound,
    cfg_quarantine,
    cfg_replay_tmo,
    cfg_retrain_limit,
    cfg_ack_count,
    cfg_ack_timer,
    cfg_param_interval,
    cfg_retrain_tmo,
    cfg_ntf_registrant,
    cfg_ntf_route,
    cfg_ntf_interval,
    cfg_ntf_timeout,
    csr_exe_fw_req,
    csr_exe_fw_we,
    csr_exe_fw_row,
    csr_exe_fw_wdata,
    exe_csr_fw_done,
    exe_csr_fw_rdata,
    mgt_csr_req_valid,
    mgt_csr_req_ready,
    mgt_csr_req_op,
    mgt_csr_req_addr,
    mgt_csr_req_wdata,
    mgt_csr_req_mgr,
    csr_mgt_rsp_valid,
    csr_mgt_rsp_status,
    csr_mgt_rsp_rdata,
    lnk_state,
    lnk_attach,
    lnk_detach,
    chk_evt_crc,
    chk_evt_seq,
    chk_evt_dup,
    rply_evt_replay,
    rply_evt_retrain,
    unpk_evt_malformed,
    trk_evt_stale,
    trk_evt_timeout,
    exe_evt_denied,
    exe_evt_nowin,
    exe_evt_dstmis,
    exe_evt_stale,
    exe_evt_stray,
    pack_evt_rsp_flush,
    trk_evt_abort,
    mgt_evt_bad,
    mgt_evt_ntf_sent,
    mgt_evt_ntf_resent,
    mgt_evt_ntf_tmo,
    axi_evt_decerr,
    axi_evt_slverr
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STRB_W = REG_DATA_W / 8;
  localparam integer PROT_W = 3;
  localparam integer OP_W = 3;
  localparam integer STATUS_W = 2;
  localparam integer ATTR_W = 1 + ACC_W + REG_DATA_W;
  localparam integer NTF_ALL_WORDS = NTF_ENTRIES * REG_NTF_WORDS;
  localparam integer NTF_IDX_LSB = $clog2(REG_NTF_STRIDE);
  localparam integer NTF_IDX_W = $clog2(NTF_ENTRIES);
  localparam integer NTF_PART_W = NTF_IDX_LSB - 2;
  localparam integer NTF_REGION_LSB = NTF_IDX_LSB + NTF_IDX_W;
  localparam integer NTF_ROUTE_W = NTF_ROUTE_WORDS * REG_DATA_W;
  localparam integer CNT_INC_W = 2;
  localparam integer OBW_REGION_LSB = $clog2(REG_OBW_STRIDE) + $clog2(NUM_OB_WIN);
  localparam integer OBW_PART_W = $clog2(REG_OBW_STRIDE) - 2;
  localparam integer IBW_REGION_LSB = $clog2(REG_IBW_STRIDE) + $clog2(NUM_IB_WIN);
  localparam integer IBW_PART_W = $clog2(REG_IBW_STRIDE) - 2;

  localparam [REG_ADDR_W-NTF_REGION_LSB-1:0] NTF_REGION = REG_NTF_REG[REG_ADDR_W-1:NTF_REGION_LSB];
  localparam [REG_ADDR_W-OBW_REGION_LSB-1:0] OBW_REGION = REG_OBW_CTRL[REG_ADDR_W-1:OBW_REGION_LSB];
  localparam [REG_ADDR_W-IBW_REGION_LSB-1:0] IBW_REGION = REG_IBW_CTRL[REG_ADDR_W-1:IBW_REGION_LSB];
  localparam [NTF_PART_W-1:0] NTF_PART_REG = 0;
  localparam [NTF_PART_W-1:0] NTF_PART_TIMING = 5;

  localparam [REG_DATA_W-1:0] ALL_ONES = {REG_DATA_W{1'b1}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB4
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [REG_ADDR_W-1:0] apb_paddr;
  input wire [REG_DATA_W-1:0] apb_pwdata;
  input wire [STRB_W-1:0] apb_pstrb;
  // PPROT is accepted and ignored, every access is allowed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PROT_W-1:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire apb_pready;
  output wire [REG_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;
  output wire irq;

  // Configuration
  output wire [NODE_W-1:0] cfg_node_id;
  output wire cfg_id_set;
  output wire cfg_link_en;
  output wire [NUM_OB_WIN-1:0] cfg_obw_en;
  output wire [NUM_OB_WIN*WIN_W-1:0] cfg_obw_base;
  output wire [NUM_OB_WIN*WIN_W-1:0] cfg_obw_mask;
  output wire [NUM_OB_WIN*NODE_W-1:0] cfg_obw_dst;
  output wire [NUM_OB_WIN*WIN_W-1:0] cfg_obw_rbase;
  output wire [NUM_IB_WIN-1:0] cfg_ibw_en;
  output wire [NUM_IB_WIN*WIN_W-1:0] cfg_ibw_base;
  output wire [NUM_IB_WIN*WIN_W-1:0] cfg_ibw_mask;
  output wire [TMO_TICK_W-1:0] cfg_tmo_tick;
  output wire [ABORT_BOUND_W-1:0] cfg_abort_bound;
  output wire [QUARANTINE_W-1:0] cfg_quarantine;
  output wire [REPLAY_TMO_W-1:0] cfg_replay_tmo;
  output wire [RETRAIN_LIMIT_W-1:0] cfg_retrain_limit;
  output wire [ACK_COAL_COUNT_W-1:0] cfg_ack_count;
  output wire [ACK_COAL_TIMER_W-1:0] cfg_ack_timer;
  output wire [PARAM_INTERVAL_W-1:0] cfg_param_interval;
  output wire [RETRAIN_TMO_W-1:0] cfg_retrain_tmo;

  // Notification table, entry n at n times the field width
  output wire [NTF_ENTRIES*REG_DATA_W-1:0] cfg_ntf_registrant;
  output wire [NTF_ENTRIES*NTF_ROUTE_W-1:0] cfg_ntf_route;
  output wire [NTF_ENTRIES*NTF_TIMING_INTERVAL_W-1:0] cfg_ntf_interval;
  output wire [NTF_ENTRIES*NTF_TIMING_TIMEOUT_W-1:0] cfg_ntf_timeout;

  // Firewall indirect access
  output wire csr_exe_fw_req;
  output wire csr_exe_fw_we;
  output wire [FW_ROW_IDX_W-1:0] csr_exe_fw_row;
  output wire [FW_ROW_W-1:0] csr_exe_fw_wdata;
  input wire exe_csr_fw_done;
  input wire [FW_ROW_W-1:0] exe_csr_fw_rdata;

  // Management port
  input wire mgt_csr_req_valid;
  output wire mgt_csr_req_ready;
  input wire [OP_W-1:0] mgt_csr_req_op;
  input wire [MG_PADDR_W-1:0] mgt_csr_req_addr;
  input wire [REG_DATA_W-1:0] mgt_csr_req_wdata;
  input wire [MG_MGR_W-1:0] mgt_csr_req_mgr;
  output wire csr_mgt_rsp_valid;
  output wire [STATUS_W-1:0] csr_mgt_rsp_status;
  output wire [REG_DATA_W-1:0] csr_mgt_rsp_rdata;

  // Link state and events
  input wire [LST_W-1:0] lnk_state;
  input wire lnk_attach;
  input wire lnk_detach;
  input wire chk_evt_crc;
  input wire chk_evt_seq;
  input wire chk_evt_dup;
  input wire rply_evt_replay;
  input wire rply_evt_retrain;
  input wire unpk_evt_malformed;
  input wire trk_evt_stale;
  input wire trk_evt_timeout;
  input wire exe_evt_denied;
  input wire exe_evt_nowin;
  input wire exe_evt_dstmis;
  input wire exe_evt_stale;
  input wire exe_evt_stray;
  input wire [CNT_INC_W-1:0] pack_evt_rsp_flush;
  input wire trk_evt_abort;
  input wire mgt_evt_bad;
  input wire mgt_evt_ntf_sent;
  input wire mgt_evt_ntf_resent;
  input wire mgt_evt_ntf_tmo;
  input wire axi_evt_decerr;
  input wire axi_evt_slverr;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic [REG_DATA_W-1:0] merge;
    input [REG_DATA_W-1:0] old_value;
    input [REG_DATA_W-1:0] new_value;
    input [REG_DATA_W-1:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function automatic [REG_DATA_W-1:0] strobe_mask;
    input [STRB_W-1:0] strobe;
    integer b;
    begin
      strobe_mask = {REG_DATA_W{1'b0}};
      for (b = 0; b < STRB_W; b = b + 1) begin
        strobe_mask[b*8+:8] = {8{strobe[b]}};
      end
    end
  endfunction

  // Only the word address of the base and the low bits of the count matter
  /* verilator lint_off UNUSEDSIGNAL */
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

  // Register attributes: mapped, access type and reset value
  function automatic [ATTR_W-1:0] reg_attr;
    input [REG_ADDR_W-1:0] addr;
    reg                  mapped;
    reg [     ACC_W-1:0] access;
    reg [REG_DATA_W-1:0] reset_value;
    reg [NTF_PART_W-1:0] ntf_slot;
    reg [OBW_PART_W-1:0] obw_part;
    reg [IBW_PART_W-1:0] ibw_part;
    begin
      mapped      = 1'b1;
      access      = ACC_RW;
      reset_value = {REG_DATA_W{1'b0}};
      ntf_slot    = addr[2+:NTF_PART_W];
      obw_part    = addr[2+:OBW_PART_W];
      ibw_part    = addr[2+:IBW_PART_W];
      case (addr)
        REG_DEV_VENDOR, REG_DEV_VERSION, REG_EVT_STATUS, REG_LINK_STATUS, REG_FW_STATUS: begin
          access = ACC_RO;
        end
        REG_DEV_ID:         reset_value = RST_DEV_ID;
        REG_PORT_OWNER: begin
          access      = ACC_CLAIM;
          reset_value = RST_PORT_OWNER;
        end
        REG_LINK_CTRL:      reset_value = RST_LINK_CTRL;
        REG_TMO_TICK:       reset_value = RST_TMO_TICK;
        REG_ABORT_BOUND:    reset_value = RST_ABORT_BOUND;
        REG_QUARANTINE:     reset_value = RST_QUARANTINE;
        REG_REPLAY_TMO:     reset_value = RST_REPLAY_TMO;
        REG_RETRAIN_LIMIT:  reset_value = RST_RETRAIN_LIMIT;
        REG_RETRAIN_TMO:    reset_value = RST_RETRAIN_TMO;
        REG_ACK_COAL:       reset_value = RST_ACK_COAL;
        REG_PARAM_INTERVAL: reset_value = RST_PARAM_INTERVAL;
        REG_IRQ_STATUS:     access = ACC_W1C;
        REG_IRQ_ENABLE:     reset_value = RST_IRQ_ENABLE;
        REG_FW_ROW, REG_FW_DATA_LO, REG_FW_DATA_HI: begin
          access = ACC_FW;
        end
        REG_FW_CMD:         access = ACC_FWCMD;
        default: begin
          if ((addr[REG_ADDR_W-1:NTF_REGION_LSB] == NTF_REGION) && (addr[1:0] == 2'b00) &&
              ({1'b0, ntf_slot} < REG_NTF_WORDS[NTF_PART_W:0])) begin
            if (ntf_slot == NTF_PART_REG) begin
              access      = ACC_CLAIM;
              reset_value = RST_NTF_REG;
            end else if (ntf_slot == NTF_PART_TIMING) begin
              reset_value = RST_NTF_TIMING;
            end else begin
              reset_value = RST_NTF_ROUTE;
            end
          end else if (in_group(addr, REG_CNT_CRC, CNT_NUM)) begin
            access = ACC_RC;
          end else if ((addr[REG_ADDR_W-1:OBW_REGION_LSB] == OBW_REGION) && (addr[1:0] == 2'b00) &&
                       ({1'b0, obw_part} < REG_OBW_WORDS[OBW_PART_W:0])) begin
            reset_value = (obw_part == 0) ? RST_WIN_CTRL : RST_WIN_BASE;
          end else if ((addr[REG_ADDR_W-1:IBW_REGION_LSB] == IBW_REGION) && (addr[1:0] == 2'b00) &&
                       ({1'b0, ibw_part} < REG_IBW_WORDS[IBW_PART_W:0])) begin
            reset_value = (ibw_part == 0) ? RST_WIN_CTRL : RST_WIN_BASE;
          end else begin
            mapped = 1'b0;
            access = ACC_RO;
          end
        end
      endcase
      reg_attr = {mapped, access, reset_value};
    end
  endfunction

  // ==========================================================================
  // Event inputs
  // ==========================================================================
  reg  [  CNT_NUM-1:0] evt_q;
  reg  [CNT_INC_W-1:0] flush_q;
  reg                  abort_q;
  wire [  CNT_NUM-1:0] evt_in;

  assign evt_in[CNT_CRC]        = chk_evt_crc;
  assign evt_in[CNT_SEQ]        = chk_evt_seq;
  assign evt_in[CNT_DUP]        = chk_evt_dup;
  assign evt_in[CNT_REPLAY]     = rply_evt_replay;
  assign evt_in[CNT_RETRAIN]    = rply_evt_retrain;
  assign evt_in[CNT_MALFORMED]  = unpk_evt_malformed;
  assign evt_in[CNT_TRK_STALE]  = trk_evt_stale;
  assign evt_in[CNT_TIMEOUT]    = trk_evt_timeout;
  assign evt_in[CNT_DENIED]     = exe_evt_denied;
  assign evt_in[CNT_NOWIN]      = exe_evt_nowin;
  assign evt_in[CNT_DSTMIS]     = exe_evt_dstmis;
  assign evt_in[CNT_EXE_STALE]  = exe_evt_stale;
  assign evt_in[CNT_MGT_BAD]    = mgt_evt_bad;
  assign evt_in[CNT_DECERR]     = axi_evt_decerr;
  assign evt_in[CNT_SLVERR]     = axi_evt_slverr;
  assign evt_in[CNT_ATTACH]     = lnk_attach;
  assign evt_in[CNT_DETACH]     = lnk_detach;
  assign evt_in[CNT_STRAY]      = exe_evt_stray;
  assign evt_in[CNT_NTF_SENT]   = mgt_evt_ntf_sent;
  assign evt_in[CNT_NTF_RESENT] = mgt_evt_ntf_resent;
  assign evt_in[CNT_NTF_TMO]    = mgt_evt_ntf_tmo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q   <= {CNT_NUM{1'b0}};
      flush_q <= {CNT_INC_W{1'b0}};
      abort_q <= 1'b0;
    end else begin
      evt_q   <= evt_in;
      flush_q <= pack_evt_rsp_flush;
      abort_q <= trk_evt_abort;
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================
  wire [REG_DEV_WORDS*REG_DATA_W-1:0] dev_words;
  wire [NTF_ALL_WORDS*REG_DATA_W-1:0] ntf_words;
  wire [REG_TMR_WORDS*REG_DATA_W-1:0] tmr_words;
  wire [REG_IRQ_WORDS*REG_DATA_W-1:0] irq_words;
  wire [ REG_FW_WORDS*REG_DATA_W-1:0] fw_words;
  wire [      CNT_NUM*REG_DATA_W-1:0] cnt_words;
  wire [              REG_DATA_W-1:0] apb_rd_main;
  wire [              REG_DATA_W-1:0] apb_rd_win;
  wire [              REG_DATA_W-1:0] mgt_rd_main;
  wire [              REG_DATA_W-1:0] mgt_rd_win;
  wire [              REG_DATA_W-1:0] apb_rd_data;
  wire [              REG_DATA_W-1:0] mgt_rd_data;
  wire [              REG_ADDR_W-1:0] mgt_addr;
  wire [                  ATTR_W-1:0] mgt_attr;
  wire                                mgt_in_commit;
  wire                                mgt_load;
  wire                                mgt_commit;
  wire [              REG_DATA_W-1:0] mgt_value;

  dsl_csr_rd u_rd_apb (
      .rd_addr  (apb_paddr),
      .dev_words(dev_words),
      .ntf_words(ntf_words),
      .tmr_words(tmr_words),
      .irq_words(irq_words),
      .fw_words (fw_words),
      .cnt_words(cnt_words),
      .rd_data  (apb_rd_main)
  );

  dsl_csr_rd u_rd_mgt (
      .rd_addr  (mgt_addr),
      .dev_words(dev_words),
      .ntf_words(ntf_words),
      .tmr_words(tmr_words),
      .irq_words(irq_words),
      .fw_words (fw_words),
      .cnt_words(cnt_words),
      .rd_data  (mgt_rd_main)
  );

  // Groups return zero outside their own addresses
  assign apb_rd_data = apb_rd_main | apb_rd_win;
  assign mgt_rd_data = mgt_rd_main | mgt_rd_win;

  // ==========================================================================
  // APB access
  // ==========================================================================
  // Address, data and the error are captured in every cycle that is not the
  // last of an access, so PRDATA and PSLVERR come from flops.
  reg                   apb_ready_q;
  reg  [REG_ADDR_W-1:0] apb_addr_q;
  reg                   apb_write_q;
  reg  [REG_DATA_W-1:0] apb_wdata_q;
  reg  [    STRB_W-1:0] apb_strb_q;
  reg  [REG_DATA_W-1:0] apb_rdata_q;
  reg                   apb_err_q;
  reg                   apb_fw_q;
  reg                   fw_busy_q;
  wire [    ATTR_W-1:0] apb_attr;
  wire                  apb_mapped;
  wire [     ACC_W-1:0] apb_access;
  wire                  apb_capture;
  wire                  apb_done;
  wire                  apb_fw_refused;
  wire                  apb_armed;
  wire                  apb_commit;

  assign apb_attr       = reg_attr(apb_paddr);
  assign apb_mapped     = apb_attr[ATTR_W-1];
  assign apb_access     = apb_attr[REG_DATA_W+:ACC_W];

  // A management commit cycle costs an APB access one wait state
  assign apb_pready     = apb_ready_q && !mgt_in_commit;
  assign apb_capture    = apb_psel && !(apb_penable && apb_pready);
  assign apb_done       = apb_psel && apb_penable && apb_pready;
  assign apb_fw_refused = apb_fw_q && fw_busy_q;
  assign apb_armed      = apb_pready && apb_write_q && !apb_err_q && !apb_fw_refused;
  assign apb_commit     = apb_psel && apb_penable && apb_armed;
  assign apb_pslverr    = apb_err_q || apb_fw_refused;
  assign apb_prdata     = apb_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_addr_q  <= {REG_ADDR_W{1'b0}};
      apb_write_q <= 1'b0;
      apb_wdata_q <= {REG_DATA_W{1'b0}};
      apb_strb_q  <= {STRB_W{1'b0}};
      apb_rdata_q <= {REG_DATA_W{1'b0}};
      apb_err_q   <= 1'b0;
      apb_fw_q    <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
      if (apb_capture) begin
        apb_addr_q  <= apb_paddr;
        apb_write_q <= apb_pwrite;
        apb_wdata_q <= apb_pwdata;
        apb_strb_q  <= apb_pstrb;
        apb_err_q   <= !apb_mapped || (apb_pwrite && (apb_access == ACC_RO));
        apb_fw_q    <= apb_pwrite && ((apb_access == ACC_FW) || (apb_access == ACC_FWCMD));
        if (!apb_pwrite) begin
          apb_rdata_q <= apb_rd_data;
        end
      end else if (apb_done) begin
        apb_write_q <= 1'b0;
        apb_err_q   <= 1'b0;
        apb_fw_q    <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Management operations
  // ==========================================================================
  assign mgt_attr = reg_attr(mgt_addr);

  dsl_csr_mgt u_mgt (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (mgt_csr_req_valid),
      .req_ready     (mgt_csr_req_ready),
      .req_op        (mgt_csr_req_op),
      .req_addr      (mgt_csr_req_addr),
      .req_wdata     (mgt_csr_req_wdata),
      .req_mgr       (mgt_csr_req_mgr),
      .rsp_valid     (csr_mgt_rsp_valid),
      .rsp_status    (csr_mgt_rsp_status),
      .rsp_rdata     (csr_mgt_rsp_rdata),
      .rd_addr       (mgt_addr),
      .rd_data       (mgt_rd_data),
      .rd_mapped     (mgt_attr[ATTR_W-1]),
      .rd_access     (mgt_attr[REG_DATA_W+:ACC_W]),
      .rd_reset      (mgt_attr[0+:REG_DATA_W]),
      .apb_write_done(apb_done && apb_write_q),
      .fw_done       (exe_csr_fw_done),
      .fw_busy       (fw_busy_q),
      .commit        (mgt_in_commit),
      .wr_load       (mgt_load),
      .wr_en         (mgt_commit),
      .wr_data       (mgt_value)
  );

  // ==========================================================================
  // Software write port
  // ==========================================================================
  // APB and management never write in the same cycle: APB waits during the
  // commit cycle.
  wire                  sw_from_mgt;
  wire                  sw_we;
  wire [REG_ADDR_W-1:0] sw_addr;
  wire [REG_DATA_W-1:0] sw_wdata;
  wire [REG_DATA_W-1:0] sw_wmask;

  assign sw_from_mgt = mgt_in_commit;
  assign sw_we       = apb_commit || mgt_commit;
  assign sw_addr     = sw_from_mgt ? mgt_addr : apb_addr_q;
  assign sw_wdata    = sw_from_mgt ? mgt_value : apb_wdata_q;
  assign sw_wmask    = sw_from_mgt ? ALL_ONES : strobe_mask(apb_strb_q);

  // Window write registers
  // The window partitions take their own copy of the write port, so that the
  // fanout of the registers here stays off the partition outputs. The copy
  // takes the management write in its last read cycle and the APB write in
  // every capture cycle. An APB access completes only after a capture cycle
  // that is not the last read cycle, and an access phase in the commit cycle
  // captures again, so the copy equals the write port in every write. The
  // commit cycle follows the last read cycle, so the windows also arm APB
  // from a copy of the commit state of their own.
  reg                   win_commit_q;
  reg  [REG_ADDR_W-1:0] win_addr_q;
  reg  [REG_DATA_W-1:0] win_wdata_q;
  reg  [REG_DATA_W-1:0] win_wmask_q;
  wire                  win_apb_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_commit_q <= 1'b0;
    end else begin
      win_commit_q <= mgt_load;
    end
  end

  assign win_apb_armed = apb_ready_q && !win_commit_q && apb_write_q && !apb_err_q &&
      !apb_fw_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_addr_q  <= {REG_ADDR_W{1'b0}};
      win_wdata_q <= {REG_DATA_W{1'b0}};
      win_wmask_q <= {REG_DATA_W{1'b0}};
    end else if (mgt_load) begin
      win_addr_q  <= mgt_addr;
      win_wdata_q <= mgt_value;
      win_wmask_q <= ALL_ONES;
    end else if (apb_capture) begin
      win_addr_q  <= apb_paddr;
      win_wdata_q <= apb_pwdata;
      win_wmask_q <= strobe_mask(apb_pstrb);
    end
  end

  // Every signal is an argument, so a continuous assignment that calls this
  // is evaluated again whenever the write port changes
  function automatic sw_hit;
    input we;
    input [REG_ADDR_W-1:0] write_addr;
    input [REG_ADDR_W-1:0] addr;
    begin
      sw_hit = we && (write_addr == addr);
    end
  endfunction

  // ==========================================================================
  // Device and link registers
  // ==========================================================================
  reg  [  REG_DATA_W-1:0] dev_id_q;
  reg                     id_set_q;
  reg  [  REG_DATA_W-1:0] port_owner_q;
  reg                     link_en_q;
  reg  [EVT_ATTACH_W-1:0] attach_count_q;
  reg  [EVT_DETACH_W-1:0] detach_count_q;
  reg  [  REG_DATA_W-1:0] dev_vendor_word;
  reg  [  REG_DATA_W-1:0] dev_version_word;
  reg  [  REG_DATA_W-1:0] evt_status_word;
  reg  [  REG_DATA_W-1:0] link_ctrl_word;
  reg  [  REG_DATA_W-1:0] link_status_word;
  wire [  REG_DATA_W-1:0] dev_id_next;
  wire [  REG_DATA_W-1:0] link_ctrl_next;

  always @* begin
    dev_vendor_word                                              = {REG_DATA_W{1'b0}};
    dev_vendor_word[DEV_VENDOR_ID_LSB+:DEV_VENDOR_ID_W]          = DEV_VENDOR_ID_VAL;
    dev_vendor_word[DEV_CLASS_LSB+:DEV_CLASS_W]                  = DEV_CLASS_VAL;
    dev_version_word                                             = {REG_DATA_W{1'b0}};
    dev_version_word[DEV_VERSION_LSB+:DEV_VERSION_W]             = DEV_VERSION_VAL;
    dev_version_word[DEV_PORTS_LSB+:DEV_PORTS_W]                 = DEV_PORTS_VAL;
    evt_status_word                                              = {REG_DATA_W{1'b0}};
    evt_status_word[EVT_ATTACH_LSB+:EVT_ATTACH_W]                = attach_count_q;
    evt_status_word[EVT_DETACH_LSB+:EVT_DETACH_W]                = detach_count_q;
    evt_status_word[EVT_STATE_LSB+:EVT_STATE_W]                  = lnk_state;
    link_ctrl_word                                               = {REG_DATA_W{1'b0}};
    link_ctrl_word[LINK_CTRL_EN]                                 = link_en_q;
    link_status_word                                             = {REG_DATA_W{1'b0}};
    link_status_word[LINK_STATUS_STATE_LSB+:LINK_STATUS_STATE_W] = lnk_state;
  end

  // The identifier flag is loaded with the identifier, never a cycle late
  assign dev_id_next    = sw_hit(sw_we, sw_addr, REG_DEV_ID) ?
      merge(dev_id_q, sw_wdata, sw_wmask) : dev_id_q;
  assign link_ctrl_next = merge(link_ctrl_word, sw_wdata, sw_wmask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_id_q       <= RST_DEV_ID;
      id_set_q       <= 1'b0;
      port_owner_q   <= RST_PORT_OWNER;
      link_en_q      <= RST_LINK_CTRL[LINK_CTRL_EN];
      attach_count_q <= {EVT_ATTACH_W{1'b0}};
      detach_count_q <= {EVT_DETACH_W{1'b0}};
    end else begin
      dev_id_q <= dev_id_next;
      id_set_q <= (dev_id_next != RST_DEV_ID);
      if (sw_hit(sw_we, sw_addr, REG_PORT_OWNER)) begin
        port_owner_q <= merge(port_owner_q, sw_wdata, sw_wmask);
      end
      if (sw_hit(sw_we, sw_addr, REG_LINK_CTRL)) begin
        link_en_q <= link_ctrl_next[LINK_CTRL_EN];
      end
      if (evt_q[CNT_ATTACH]) begin
        attach_count_q <= attach_count_q + 1'b1;
      end
      if (evt_q[CNT_DETACH]) begin
        detach_count_q <= detach_count_q + 1'b1;
      end
    end
  end

  assign dev_words[0*REG_DATA_W+:REG_DATA_W] = dev_vendor_word;
  assign dev_words[1*REG_DATA_W+:REG_DATA_W] = dev_version_word;
  assign dev_words[2*REG_DATA_W+:REG_DATA_W] = dev_id_q;
  assign dev_words[3*REG_DATA_W+:REG_DATA_W] = port_owner_q;
  assign dev_words[4*REG_DATA_W+:REG_DATA_W] = evt_status_word;
  assign dev_words[5*REG_DATA_W+:REG_DATA_W] = link_ctrl_word;
  assign dev_words[6*REG_DATA_W+:REG_DATA_W] = link_status_word;

  assign cfg_node_id = dev_id_q[DEV_ID_NODE_LSB+:NODE_W];
  assign cfg_id_set = id_set_q;
  assign cfg_link_en = link_en_q;

  // ==========================================================================
  // Notification table
  // ==========================================================================
  wire                  ntf_we;
  wire [ NTF_IDX_W-1:0] ntf_entry;
  wire [NTF_PART_W-1:0] ntf_part;

  assign ntf_we    = sw_we && (sw_addr[REG_ADDR_W-1:NTF_REGION_LSB] == NTF_REGION);
  assign ntf_entry = sw_addr[NTF_IDX_LSB+:NTF_IDX_W];
  assign ntf_part  = sw_addr[2+:NTF_PART_W];

  genvar n;
  genvar k;

  generate
    for (n = 0; n < NTF_ENTRIES; n = n + 1) begin : g_ntf
      reg  [REG_DATA_W-1:0] registrant_q;
      reg  [REG_DATA_W-1:0] timing_q;
      wire                  sel;

      assign sel = ntf_we && (ntf_entry == n[NTF_IDX_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          registrant_q <= RST_NTF_REG;
          timing_q     <= RST_NTF_TIMING;
        end else if (sel && (ntf_part == NTF_PART_REG)) begin
          registrant_q <= merge(registrant_q, sw_wdata, sw_wmask);
        end else if (sel && (ntf_part == NTF_PART_TIMING)) begin
          timing_q <= merge(timing_q, sw_wdata, sw_wmask);
        end
      end

      for (k = 0; k < NTF_ROUTE_WORDS; k = k + 1) begin : g_route
        reg [REG_DATA_W-1:0] route_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            route_q <= RST_NTF_ROUTE;
          end else if (sel && (ntf_part == k + 1)) begin
            route_q <= merge(route_q, sw_wdata, sw_wmask);
          end
        end

        assign ntf_words[(n*REG_NTF_WORDS+k+1)*REG_DATA_W+:REG_DATA_W] = route_q;
      end

      assign ntf_words[(n*REG_NTF_WORDS+0)*REG_DATA_W+:REG_DATA_W] = registrant_q;
      assign ntf_words[(n*REG_NTF_WORDS+5)*REG_DATA_W+:REG_DATA_W] = timing_q;

      assign cfg_ntf_registrant[n*REG_DATA_W+:REG_DATA_W] = registrant_q;
      assign cfg_ntf_route[n*NTF_ROUTE_W+:NTF_ROUTE_W] =
          ntf_words[(n*REG_NTF_WORDS+1)*REG_DATA_W+:NTF_ROUTE_W];
      assign cfg_ntf_interval[n*NTF_TIMING_INTERVAL_W+:NTF_TIMING_INTERVAL_W] =
          timing_q[NTF_TIMING_INTERVAL_LSB+:NTF_TIMING_INTERVAL_W];
      assign cfg_ntf_timeout[n*NTF_TIMING_TIMEOUT_W+:NTF_TIMING_TIMEOUT_W] =
          timing_q[NTF_TIMING_TIMEOUT_LSB+:NTF_TIMING_TIMEOUT_W];
    end
  endgenerate

  // ==========================================================================
  // Link and tag timing
  // ==========================================================================
  reg  [      TMO_TICK_W-1:0] tmo_tick_q;
  reg  [   ABORT_BOUND_W-1:0] abort_bound_q;
  reg  [    QUARANTINE_W-1:0] quarantine_q;
  reg  [    REPLAY_TMO_W-1:0] replay_tmo_q;
  reg  [ RETRAIN_LIMIT_W-1:0] retrain_limit_q;
  reg  [   RETRAIN_TMO_W-1:0] retrain_tmo_q;
  reg  [ACK_COAL_COUNT_W-1:0] ack_count_q;
  reg  [ACK_COAL_TIMER_W-1:0] ack_timer_q;
  reg  [PARAM_INTERVAL_W-1:0] param_interval_q;
  reg  [      REG_DATA_W-1:0] tmr_word         [0:REG_TMR_WORDS-1];
  wire [      REG_DATA_W-1:0] tmr_next         [0:REG_TMR_WORDS-1];

  always @* begin
    tmr_word[0] = {{(REG_DATA_W - TMO_TICK_W) {1'b0}}, tmo_tick_q};
    tmr_word[1] = {{(REG_DATA_W - ABORT_BOUND_W) {1'b0}}, abort_bound_q};
    tmr_word[2] = {{(REG_DATA_W - QUARANTINE_W) {1'b0}}, quarantine_q};
    tmr_word[3] = {{(REG_DATA_W - REPLAY_TMO_W) {1'b0}}, replay_tmo_q};
    tmr_word[4] = {{(REG_DATA_W - RETRAIN_LIMIT_W) {1'b0}}, retrain_limit_q};
    tmr_word[5] = {{(REG_DATA_W - RETRAIN_TMO_W) {1'b0}}, retrain_tmo_q};
    tmr_word[6] = {REG_DATA_W{1'b0}};
    tmr_word[6][ACK_COAL_COUNT_LSB+:ACK_COAL_COUNT_W] = ack_count_q;
    tmr_word[6][ACK_COAL_TIMER_LSB+:ACK_COAL_TIMER_W] = ack_timer_q;
    tmr_word[7] = {{(REG_DATA_W - PARAM_INTERVAL_W) {1'b0}}, param_interval_q};
  end

  generate
    for (k = 0; k < REG_TMR_WORDS; k = k + 1) begin : g_tmr
      assign tmr_next[k]                         = merge(tmr_word[k], sw_wdata, sw_wmask);
      assign tmr_words[k*REG_DATA_W+:REG_DATA_W] = tmr_word[k];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_tick_q       <= RST_TMO_TICK[TMO_TICK_W-1:0];
      abort_bound_q    <= RST_ABORT_BOUND[ABORT_BOUND_W-1:0];
      quarantine_q     <= RST_QUARANTINE[QUARANTINE_W-1:0];
      replay_tmo_q     <= RST_REPLAY_TMO[REPLAY_TMO_W-1:0];
      retrain_limit_q  <= RST_RETRAIN_LIMIT[RETRAIN_LIMIT_W-1:0];
      retrain_tmo_q    <= RST_RETRAIN_TMO[RETRAIN_TMO_W-1:0];
      ack_count_q      <= RST_ACK_COAL[ACK_COAL_COUNT_LSB+:ACK_COAL_COUNT_W];
      ack_timer_q      <= RST_ACK_COAL[ACK_COAL_TIMER_LSB+:ACK_COAL_TIMER_W];
      param_interval_q <= RST_PARAM_INTERVAL[PARAM_INTERVAL_W-1:0];
    end else begin
      if (sw_hit(sw_we, sw_addr, REG_TMO_TICK)) begin
        tmo_tick_q <= tmr_next[0][TMO_TICK_W-1:0];
      end
      if (sw_hit(sw_we, sw_addr, REG_ABORT_BOUND)) begin
        abort_bound_q <= tmr_next[1][ABORT_BOUND_W-1:0];
      end
      if (sw_hit(sw_we, sw_addr, REG_QUARANTINE)) begin
        quarantine_q <= tmr_next[2][QUARANTINE_W-1:0];
      end
      if (sw_hit(sw_we, sw_addr, REG_REPLAY_TMO)) begin
        replay_tmo_q <= tmr_next[3][REPLAY_TMO_W-1:0];
      end
      if (sw_hit(sw_we, sw_addr, REG_RETRAIN_LIMIT)) begin
        retrain_limit_q <= tmr_next[4][RETRAIN_LIMIT_W-1:0];
      end
      if (sw_hit(sw_we, sw_addr, REG_RETRAIN_TMO)) begin
        retrain_tmo_q <= tmr_next[5][RETRAIN_TMO_W-1:0];
      end
      if (sw_hit(sw_we, sw_addr, REG_ACK_COAL)) begin
        ack_count_q <= tmr_next[6][ACK_COAL_COUNT_LSB+:ACK_COAL_COUNT_W];
        ack_timer_q <= tmr_next[6][ACK_COAL_TIMER_LSB+:ACK_COAL_TIMER_W];
      end
      if (sw_hit(sw_we, sw_addr, REG_PARAM_INTERVAL)) begin
        param_interval_q <= tmr_next[7][PARAM_INTERVAL_W-1:0];
      end
    end
  end

  assign cfg_tmo_tick       = tmo_tick_q;
  assign cfg_abort_bound    = abort_bound_q;
  assign cfg_quarantine     = quarantine_q;
  assign cfg_replay_tmo     = replay_tmo_q;
  assign cfg_retrain_limit  = retrain_limit_q;
  assign cfg_retrain_tmo    = retrain_tmo_q;
  assign cfg_ack_count      = ack_count_q;
  assign cfg_ack_timer      = ack_timer_q;
  assign cfg_param_interval = param_interval_q;

  // ==========================================================================
  // Firewall indirect access
  // ==========================================================================
  // Writes to these registers are refused while a row access is in flight,
  // so the request fields below stay stable until the done pulse.
  reg  [FW_ROW_IDX_W-1:0] fw_row_q;
  reg  [    FW_ROW_W-1:0] fw_data_q;
  reg                     fw_write_q;
  reg                     fw_done_q;
  reg  [  REG_DATA_W-1:0] fw_row_word;
  reg  [  REG_DATA_W-1:0] fw_cmd_word;
  reg  [  REG_DATA_W-1:0] fw_status_word;
  wire [FW_ROW_IDX_W-1:0] fw_row_next;
  wire [  REG_DATA_W-1:0] fw_cmd_next;
  wire                    fw_start;
  wire                    fw_finish;

  always @* begin
    fw_row_word                    = {REG_DATA_W{1'b0}};
    fw_row_word[FW_ROW_IDX_W-1:0]  = fw_row_q;
    fw_cmd_word                    = {REG_DATA_W{1'b0}};
    fw_cmd_word[FW_CMD_WRITE]      = fw_write_q;
    fw_status_word                 = {REG_DATA_W{1'b0}};
    fw_status_word[FW_STATUS_BUSY] = fw_busy_q;
    fw_status_word[FW_STATUS_DONE] = fw_done_q;
  end

  assign fw_row_next = (fw_row_q & ~sw_wmask[FW_ROW_IDX_W-1:0]) |
      (sw_wdata[FW_ROW_IDX_W-1:0] & sw_wmask[FW_ROW_IDX_W-1:0]);
  assign fw_cmd_next = merge(fw_cmd_word, sw_wdata, sw_wmask);
  assign fw_start = sw_hit(sw_we, sw_addr, REG_FW_CMD) && fw_cmd_next[FW_CMD_START];
  assign fw_finish = fw_busy_q && exe_csr_fw_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_row_q   <= RST_FW_ROW[FW_ROW_IDX_W-1:0];
      fw_data_q  <= {RST_FW_DATA, RST_FW_DATA};
      fw_write_q <= RST_FW_CMD[FW_CMD_WRITE];
      fw_busy_q  <= 1'b0;
      fw_done_q  <= 1'b0;
    end else begin
      if (sw_hit(sw_we, sw_addr, REG_FW_ROW)) begin
        fw_row_q <= fw_row_next;
      end
      if (sw_hit(sw_we, sw_addr, REG_FW_DATA_LO)) begin
        fw_data_q[0+:REG_DATA_W] <= merge(fw_data_q[0+:REG_DATA_W], sw_wdata, sw_wmask);
      end else if (fw_finish && !fw_write_q) begin
        fw_data_q[0+:REG_DATA_W] <= exe_csr_fw_rdata[0+:REG_DATA_W];
      end
      if (sw_hit(sw_we, sw_addr, REG_FW_DATA_HI)) begin
        fw_data_q[REG_DATA_W+:REG_DATA_W] <=
            merge(fw_data_q[REG_DATA_W+:REG_DATA_W], sw_wdata, sw_wmask);
      end else if (fw_finish && !fw_write_q) begin
        fw_data_q[REG_DATA_W+:REG_DATA_W] <= exe_csr_fw_rdata[REG_DATA_W+:REG_DATA_W];
      end
      if (sw_hit(sw_we, sw_addr, REG_FW_CMD)) begin
        fw_write_q <= fw_cmd_next[FW_CMD_WRITE];
      end
      if (fw_start) begin
        fw_busy_q <= 1'b1;
        fw_done_q <= 1'b0;
      end else if (fw_finish) begin
        fw_busy_q <= 1'b0;
        fw_done_q <= 1'b1;
      end
    end
  end

  assign fw_words[0*REG_DATA_W+:REG_DATA_W] = fw_row_word;
  assign fw_words[1*REG_DATA_W+:REG_DATA_W] = fw_data_q[0+:REG_DATA_W];
  assign fw_words[2*REG_DATA_W+:REG_DATA_W] = fw_data_q[REG_DATA_W+:REG_DATA_W];
  assign fw_words[3*REG_DATA_W+:REG_DATA_W] = fw_cmd_word;
  assign fw_words[4*REG_DATA_W+:REG_DATA_W] = fw_status_word;

  assign csr_exe_fw_req   = fw_busy_q;
  assign csr_exe_fw_we    = fw_write_q;
  assign csr_exe_fw_row   = fw_row_q;
  assign csr_exe_fw_wdata = fw_data_q;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  reg  [IRQ_W-1:0] irq_status_q;
  reg  [IRQ_W-1:0] irq_enable_q;
  reg              irq_q;
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear;
  wire [IRQ_W-1:0] irq_enable_next;

  assign irq_set[IRQ_ATTACH] = evt_q[CNT_ATTACH];
  assign irq_set[IRQ_DETACH] = evt_q[CNT_DETACH];
  assign irq_set[IRQ_RETRAIN] = evt_q[CNT_RETRAIN];
  assign irq_set[IRQ_FW_DONE] = fw_finish;
  assign irq_set[IRQ_TIMEOUT] = evt_q[CNT_TIMEOUT];
  assign irq_set[IRQ_DENIED] = evt_q[CNT_DENIED];
  assign irq_set[IRQ_NOWIN] = evt_q[CNT_NOWIN];
  assign irq_set[IRQ_DSTMIS] = evt_q[CNT_DSTMIS];
  assign irq_set[IRQ_MALFORMED] = evt_q[CNT_MALFORMED];
  assign irq_set[IRQ_MGT_BAD] = evt_q[CNT_MGT_BAD];
  assign irq_set[IRQ_AXI_ERR] = evt_q[CNT_DECERR] || evt_q[CNT_SLVERR];
  assign irq_set[IRQ_CRC] = evt_q[CNT_CRC];
  assign irq_set[IRQ_NTF_TMO] = evt_q[CNT_NTF_TMO];
  assign irq_set[IRQ_ABORT] = abort_q;
  assign irq_set[IRQ_STALE] = evt_q[CNT_TRK_STALE] || evt_q[CNT_EXE_STALE] || (flush_q != 0);

  // A new event wins over a clear of the same bit
  assign irq_clear = sw_hit(sw_we, sw_addr, REG_IRQ_STATUS) ?
      (sw_wdata[IRQ_W-1:0] & sw_wmask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  assign irq_enable_next = (irq_enable_q & ~sw_wmask[IRQ_W-1:0]) |
      (sw_wdata[IRQ_W-1:0] & sw_wmask[IRQ_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= RST_IRQ_STATUS[IRQ_W-1:0];
      irq_enable_q <= RST_IRQ_ENABLE[IRQ_W-1:0];
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (sw_hit(sw_we, sw_addr, REG_IRQ_ENABLE)) begin
        irq_enable_q <= irq_enable_next;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_words[0*REG_DATA_W+:REG_DATA_W] = {{(REG_DATA_W - IRQ_W) {1'b0}}, irq_status_q};
  assign irq_words[1*REG_DATA_W+:REG_DATA_W] = {{(REG_DATA_W - IRQ_W) {1'b0}}, irq_enable_q};
  assign irq = irq_q;

  // ==========================================================================
  // Event counters
  // ==========================================================================
  wire [          CNT_NUM-1:0] cnt_clear;
  wire [CNT_NUM*CNT_INC_W-1:0] cnt_inc;

  // Flushed responses add to the inbound stale count, up to three per cycle
  generate
    for (k = 0; k < CNT_NUM; k = k + 1) begin : g_cnt_in
      assign cnt_clear[k] = sw_hit(sw_we, sw_addr, REG_CNT_CRC + 4 * k);
      if (k == CNT_EXE_STALE) begin : g_stale
        assign cnt_inc[k*CNT_INC_W+:CNT_INC_W] = flush_q + {{(CNT_INC_W - 1) {1'b0}}, evt_q[k]};
      end else begin : g_single
        assign cnt_inc[k*CNT_INC_W+:CNT_INC_W] = {{(CNT_INC_W - 1) {1'b0}}, evt_q[k]};
      end
    end
  endgenerate

  dsl_csr_cnt #(
      .NUM   (CNT_NUM),
      .WIDTH (CNT_W),
      .INC_W (CNT_INC_W),
      .DATA_W(REG_DATA_W)
  ) u_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .cnt_inc       (cnt_inc),
      .cnt_clear     (cnt_clear),
      .cnt_clear_mask(sw_wmask[CNT_W-1:0]),
      .cnt_value     (cnt_words)
  );

  // ==========================================================================
  // Windows
  // ==========================================================================
  dsl_csr_win #(
      .OB_WINDOWS(NUM_OB_WIN),
      .IB_WINDOWS(NUM_IB_WIN),
      .BASE_W    (WIN_W),
      .DST_W     (NODE_W),
      .ADDR_W    (REG_ADDR_W),
      .DATA_W    (REG_DATA_W)
  ) u_win (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .sw_apb_armed(win_apb_armed),
      .sw_mgt_we   (mgt_commit),
      .sw_addr     (win_addr_q),
      .sw_wdata    (win_wdata_q),
      .sw_wmask    (win_wmask_q),
      .rd_addr_apb (apb_paddr),
      .rd_data_apb (apb_rd_win),
      .rd_addr_mgt (mgt_addr),
      .rd_data_mgt (mgt_rd_win),
      .obw_en      (cfg_obw_en),
      .obw_base    (cfg_obw_base),
      .obw_mask    (cfg_obw_mask),
      .obw_dst     (cfg_obw_dst),
      .obw_rbase   (cfg_obw_rbase),
      .ibw_en      (cfg_ibw_en),
      .ibw_base    (cfg_ibw_base),
      .ibw_mask    (cfg_ibw_mask)
  );

endmodule
