# Inbound executor as a unit (dsl_ib_exe, 128 slots): writes of one source
# reach the AW port in arrival order, each once. A slot is taken only while
# free and released only while held, free and held slots add up to the slot
# count, and each release returns one REQ credit. The contexts (u_ctx), the
# data and firewall memories, the window match and the firewall clear are
# cut free. Bounded: 11 cycles from reset.

[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -I. -USYNTHESIS ib_exe_unit_fv.sv dsl_ib_exe.v dsl_ib_exe_ctx.v dsl_ib_exe_free.v dsl_ib_exe_fw.v dsl_ib_exe_list.v dsl_ib_exe_rfq.v dsl_ib_exe_wr.v dsl_ram_1p.v dsl_rf_1r1w.v dsl_fifo.v dsl_rr_arb.v --top ib_exe_unit_fv
hierarchy -top ib_exe_unit_fv
cutpoint w:dut.ctx_avail w:dut.ctx_index w:dut.ar_head_wait w:dut.aw_head_wait w:dut.aw_busy w:dut.atm_pending w:dut.err_count w:dut.m_axi_bready w:dut.m_axi_rready w:dut.cand_valid w:dut.cand_has_line w:dut.cand_line w:dut.cand_line_status w:dut.rsp_src w:dut.rsp_tag w:dut.rsp_gen w:dut.rsp_kind w:dut.rsp_status w:dut.rsp_offset w:dut.rsp_len w:dut.rsp_stale w:dut.out_data w:dut.stale_staged w:dut.exe_evt_stray
cutpoint w:dut.data_row_rdata w:dut.u_fw.fw_rdata w:dut.u_fw.sweep_active_q w:dut.u_fw.arr_hit
proc
setundef -undriven -anyseq
opt_clean
prep -top ib_exe_unit_fv
memory_map
opt_clean

[files]
dv/formal/ib_exe_unit_fv.sv
rtl/dsl_ib_exe.v
rtl/dsl_ib_exe_ctx.v
rtl/dsl_ib_exe_free.v
rtl/dsl_ib_exe_fw.v
rtl/dsl_ib_exe_list.v
rtl/dsl_ib_exe_rfq.v
rtl/dsl_ib_exe_wr.v
rtl/common/dsl_ram_1p.v
rtl/common/dsl_rf_1r1w.v
rtl/common/dsl_fifo.v
rtl/common/dsl_rr_arb.v
rtl/include/dsl_defs.vh
