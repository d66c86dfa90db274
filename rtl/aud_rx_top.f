rtl/aud_rx_pkg.sv
rtl/aud_fifo.sv
rtl/aud_ram_sp.sv
rtl/aud_ram_1r1w.sv
rtl/aud_rx_in_front.sv
rtl/aud_rx_in_post.sv
rtl/aud_rx_in.sv
rtl/aud_rx_score_ctx.sv
rtl/aud_rx_score_radio.sv
rtl/aud_rx_score.sv
rtl/aud_rx_frag.sv
rtl/aud_rx_store_free.sv
rtl/aud_rx_store.sv
rtl/aud_rx_reo_pkg.sv
rtl/aud_rx_reo_issue.sv
rtl/aud_rx_reo_sweep.sv
rtl/aud_rx_reo_read.sv
rtl/aud_rx_reo_block.sv
rtl/aud_rx_reo_first.sv
rtl/aud_rx_reo_step.sv
rtl/aud_rx_reo_queue.sv
rtl/aud_rx_reo_park.sv
rtl/aud_rx_reo.sv
rtl/aud_rx_out_pkg.sv
rtl/aud_rx_out_queue.sv
rtl/aud_rx_out_buf.sv
rtl/aud_rx_out_rel.sv
rtl/aud_rx_out.sv
rtl/aud_rx_csr_cnt.sv
rtl/aud_rx_csr.sv
rtl/aud_rx_top.sv
