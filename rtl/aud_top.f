rtl/aud_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_csr_cnt.sv
rtl/aud_csr.sv
rtl/aud_fifo.sv
rtl/aud_ing_occ.sv
rtl/aud_ing.sv
rtl/aud_ram_sp.sv
rtl/aud_buf_pkg.sv
rtl/aud_buf_wbuf.sv
rtl/aud_buf_banks.sv
rtl/aud_buf_free.sv
rtl/aud_buf_qstate.sv
rtl/aud_buf_reader.sv
rtl/aud_buf_next.sv
rtl/aud_buf_walk.sv
rtl/aud_buf.sv
rtl/aud_rcp_table.sv
rtl/aud_rcp_recip.sv
rtl/aud_rcp_ops.sv
rtl/aud_rcp.sv
rtl/aud_atf_pkg.sv
rtl/aud_atf_twt.sv
rtl/aud_atf_cfg.sv
rtl/aud_atf_pend.sv
rtl/aud_atf_ring.sv
rtl/aud_atf.sv
rtl/aud_agg_pkg.sv
rtl/aud_agg_stream.sv
rtl/aud_agg_post.sv
rtl/aud_agg_fetch.sv
rtl/aud_agg_open.sv
rtl/aud_agg_ops.sv
rtl/aud_agg_close.sv
rtl/aud_agg_lane.sv
rtl/aud_agg_sweep.sv
rtl/aud_agg.sv
rtl/aud_bat_pkg.sv
rtl/aud_bat_win.sv
rtl/aud_bat_rx.sv
rtl/aud_bat_walk.sv
rtl/aud_bat_del.sv
rtl/aud_bat.sv
rtl/aud_top.sv
