rtl/aud_rx_pkg.sv
rtl/aud_rx_reo_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
rtl/aud_rx_reo_issue.sv
rtl/aud_rx_reo_sweep.sv
rtl/aud_rx_reo_read.sv
rtl/aud_rx_reo_block.sv
rtl/aud_rx_reo_first.sv
rtl/aud_rx_reo_step.sv
rtl/aud_rx_reo_queue.sv
rtl/aud_rx_reo_park.sv
rtl/aud_rx_reo.sv
rtl/aud_rx_store_free.sv
rtl/aud_rx_store.sv
dv/unit/rx_reo/tb_aud_rx_reo.sv
