+incdir+rtl/include
rtl/common/dsl_rst_sync.v
rtl/common/dsl_ram_1p.v
rtl/common/dsl_rf_1r1w.v
rtl/common/dsl_fifo.v
rtl/common/dsl_reg_slice.v
rtl/common/dsl_crc32.v
rtl/common/dsl_rr_arb.v
rtl/common/dsl_free_list.v
rtl/dsl_csr.v
rtl/dsl_csr_mgt.v
rtl/dsl_csr_win.v
rtl/dsl_csr_win_ob.v
rtl/dsl_csr_win_ib.v
rtl/dsl_csr_rd.v
rtl/dsl_csr_cnt.v
rtl/dsl_lnk.v
rtl/dsl_tx_rply.v
rtl/dsl_rx_chk.v
rtl/dsl_crd.v
rtl/dsl_ob_axi.v
rtl/dsl_ob_axi_dec.v
rtl/dsl_ob_axi_wbuf.v
rtl/dsl_ob_trk.v
rtl/dsl_ob_trk_ring.v
rtl/dsl_ob_trk_abort.v
rtl/dsl_ob_trk_tags.v
rtl/dsl_ob_trk_cmp.v
rtl/dsl_ob_trk_rgen.v
rtl/dsl_ob_trk_bgen.v
rtl/dsl_tx_pack.v
rtl/dsl_tx_pack_ctl.v
rtl/dsl_tx_pack_req.v
rtl/dsl_tx_pack_queue.v
rtl/dsl_tx_pack_rsp.v
rtl/dsl_tx_pack_mgt.v
rtl/dsl_tx_pack_fill.v
rtl/dsl_tx_pack_line.v
rtl/dsl_tx_pack_rsp_data.v
rtl/dsl_tx_pack_rot.v
rtl/dsl_tx_pack_cont.v
rtl/dsl_tx_pack_body.v
rtl/dsl_rx_unpk.v
rtl/dsl_rx_unpk_parse.v
rtl/dsl_rx_unpk_pos.v
rtl/dsl_rx_unpk_rot.v
rtl/dsl_rx_unpk_line.v
rtl/dsl_rx_unpk_mask.v
rtl/dsl_rx_unpk_mgt.v
rtl/dsl_ib_exe.v
rtl/dsl_ib_exe_fw.v
rtl/dsl_ib_exe_ctx.v
rtl/dsl_ib_exe_wr.v
rtl/dsl_ib_exe_rfq.v
rtl/dsl_ib_exe_free.v
rtl/dsl_ib_exe_list.v
rtl/dsl_mgt.v
rtl/dsl_mgt_ntf.v
rtl/dsl_top.v
