// ============================================================================
// macros_bb.v : black-box declarations of the SRAM macros
// ============================================================================

// Declarations only, the macros have no body here, and one file holds all of them
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

(* blackbox *)
module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    output wire [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
    output wire [63:0] rd_out,
    input  wire [ 6:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule

(* blackbox *)
module fakeram_256x64 (
    output wire [63:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule


(* blackbox *)
module fakeregfile_128x64 (
    output wire [63:0] rdata_out,
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire [63:0] wdata_in,
    input  wire        wclk
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    output wire [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [ 5:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire [63:0] wdata_in,
    input  wire        wclk
);
endmodule

(* blackbox *)
module fakeregfile_32x46 (
    output wire [45:0] rdata_out,
    input  wire [ 4:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [ 4:0] waddr_in,
    input  wire        wen_in,
    input  wire [45:0] wmask_in,
    input  wire [45:0] wdata_in,
    input  wire        wclk
);
endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */
