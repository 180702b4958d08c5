// ============================================================================
// dsl_csr_mgt.v : management operations on the register space
// ============================================================================

module dsl_csr_mgt (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_op,
    req_addr,
    req_wdata,
    req_mgr,
    rsp_valid,
    rsp_status,
    rsp_rdata,
    rd_addr,
    rd_data,
    rd_mapped,
    rd_access,
    rd_reset,
    apb_write_done,
    fw_done,
    fw_busy,
    commit,
    wr_load,
    wr_en,
    wr_data
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OP_W = 3;
  localparam integer STATUS_W = 2;
  localparam [REG_DATA_W-1:0] ALL_ONES = {REG_DATA_W{1'b1}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_COMMIT = 2'd2;
  localparam [1:0] ST_POST = 2'd3;

  input wire clk;
  input wire rst_n;

  // Request and response
  input wire req_valid;
  output wire req_ready;
  input wire [OP_W-1:0] req_op;
  input wire [REG_ADDR_W-1:0] req_addr;
  input wire [REG_DATA_W-1:0] req_wdata;
  input wire [MG_MGR_W-1:0] req_mgr;
  output wire rsp_valid;
  output wire [STATUS_W-1:0] rsp_status;
  output wire [REG_DATA_W-1:0] rsp_rdata;

  // Register read port and attributes of rd_addr
  output wire [REG_ADDR_W-1:0] rd_addr;
  input wire [REG_DATA_W-1:0] rd_data;
  input wire rd_mapped;
  input wire [ACC_W-1:0] rd_access;
  input wire [REG_DATA_W-1:0] rd_reset;

  // Hazards
  input wire apb_write_done;
  input wire fw_done;
  input wire fw_busy;

  // Write port, loaded in the last read cycle and used in the commit cycle
  output wire commit;
  output wire wr_load;
  output wire wr_en;
  output wire [REG_DATA_W-1:0] wr_data;

  // ==========================================================================
  // Operation state
  // ==========================================================================
  // One operation at a time: read the register, then compare and write it in
  // the commit cycle while APB waits, then read the result for the response.
  // The read is repeated when an APB write or a firewall result lands in the
  // same cycle, so the compare never sees a stale value.
  reg  [           1:0] state_q;
  reg                   ready_q;
  reg  [      OP_W-1:0] op_q;
  reg  [REG_ADDR_W-1:0] addr_q;
  reg  [REG_DATA_W-1:0] wdata_q;
  reg  [  MG_MGR_W-1:0] mgr_q;
  reg  [REG_DATA_W-1:0] cur_q;
  reg  [  STATUS_W-1:0] status_q;
  reg                   rsp_valid_q;
  reg  [REG_DATA_W-1:0] rsp_rdata_q;
  reg                   wr_en_q;
  wire                  accept;
  wire                  read_hold;
  wire                  load;
  wire                  writable;
  wire                  fw_refused;
  wire [  STATUS_W-1:0] status;
  wire [  STATUS_W-1:0] status_read;
  wire                  write_early;
  wire [REG_DATA_W-1:0] value;

  assign accept     = req_valid && ready_q;
  assign read_hold  = apb_write_done || fw_done;
  assign load       = (state_q == ST_READ) && !read_hold;
  // The attributes are decoded from addr_q, which holds still for the
  // whole operation, so they are used as they stand
  assign writable   = rd_mapped && (rd_access != ACC_RO);
  assign fw_refused = ((rd_access == ACC_FW) || (rd_access == ACC_FWCMD)) && fw_busy;

  // ==========================================================================
  // Commit decision
  // ==========================================================================
  // Status of an operation on the value read. Every operation but a read
  // writes when its status is OK.
  function automatic [STATUS_W-1:0] verdict;
    input [OP_W-1:0] op;
    input mapped;
    input writable_reg;
    input [ACC_W-1:0] access;
    input refused;
    input [REG_DATA_W-1:0] current;
    input [REG_DATA_W-1:0] reset_value;
    input [MG_MGR_W-1:0] mgr;
    begin
      verdict = MGT_ST_OK;
      case (op)
        MGT_OP_READ: begin
          if (!mapped) begin
            verdict = MGT_ST_BADADDR;
          end
        end
        MGT_OP_WRITE: begin
          if (!writable_reg) begin
            verdict = MGT_ST_BADADDR;
          end else if (access == ACC_CLAIM) begin
            verdict = MGT_ST_DENIED;
          end else if (refused) begin
            verdict = MGT_ST_FAILED;
          end else begin
            verdict = MGT_ST_OK;
          end
        end
        MGT_OP_CWRITE: begin
          if (!writable_reg) begin
            verdict = MGT_ST_BADADDR;
          end else if (refused || (current != reset_value)) begin
            verdict = MGT_ST_FAILED;
          end else begin
            verdict = MGT_ST_OK;
          end
        end
        MGT_OP_RESET: begin
          if (!writable_reg) begin
            verdict = MGT_ST_BADADDR;
          end else if ((access == ACC_CLAIM) && (mgr != current)) begin
            verdict = MGT_ST_DENIED;
          end else if (refused) begin
            verdict = MGT_ST_FAILED;
          end else begin
            verdict = MGT_ST_OK;
          end
        end
        default: verdict = MGT_ST_FAILED;
      endcase
    end
  endfunction

  // The status is taken in the commit cycle from the value read
  assign status = verdict(op_q, rd_mapped, writable, rd_access, fw_refused, cur_q, rd_reset, mgr_q);

  // The write enable is registered in the last read cycle, from the same
  // read data that cur_q takes, and the write value is loaded into the write
  // registers of dsl_csr in that cycle, so the attribute decode and the
  // compare stay off the window ports. Neither an APB write nor a firewall
  // result lands in that cycle, so the register, its attributes and fw_busy
  // are the ones of the commit cycle. The value depends on the operation
  // registers alone and holds still until the response.
  assign status_read = verdict(
      op_q, rd_mapped, writable, rd_access, fw_refused, rd_data, rd_reset, mgr_q
  );
  assign write_early = (status_read == MGT_ST_OK) && (op_q != MGT_OP_READ);
  assign value = (op_q != MGT_OP_RESET) ? wdata_q : ((rd_access == ACC_W1C) ? ALL_ONES : rd_reset);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      ready_q     <= 1'b0;
      op_q        <= MGT_OP_READ;
      addr_q      <= {REG_ADDR_W{1'b0}};
      wdata_q     <= {REG_DATA_W{1'b0}};
      mgr_q       <= {MG_MGR_W{1'b0}};
      cur_q       <= {REG_DATA_W{1'b0}};
      status_q    <= MGT_ST_OK;
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= {REG_DATA_W{1'b0}};
      wr_en_q     <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      wr_en_q     <= load && write_early;
      case (state_q)
        ST_IDLE: begin
          ready_q <= 1'b1;
          if (accept) begin
            state_q <= ST_READ;
            ready_q <= 1'b0;
            op_q    <= req_op;
            addr_q  <= req_addr;
            wdata_q <= req_wdata;
            mgr_q   <= req_mgr;
          end
        end
        ST_READ: begin
          cur_q <= rd_data;
          if (!read_hold) begin
            state_q <= ST_COMMIT;
          end
        end
        ST_COMMIT: begin
          status_q <= status;
          state_q  <= ST_POST;
        end
        default: begin
          rsp_valid_q <= 1'b1;
          rsp_rdata_q <= rd_data;
          ready_q     <= 1'b1;
          state_q     <= ST_IDLE;
        end
      endcase
    end
  end

  assign req_ready  = ready_q;
  assign rsp_valid  = rsp_valid_q;
  assign rsp_status = status_q;
  assign rsp_rdata  = rsp_rdata_q;
  assign rd_addr    = addr_q;
  assign commit     = (state_q == ST_COMMIT);
  assign wr_load    = load;
  assign wr_en      = wr_en_q;
  assign wr_data    = value;

endmodule
