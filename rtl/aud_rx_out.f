rtl/aud_rx_pkg.sv
rtl/aud_fifo.sv
rtl/aud_rx_out_pkg.sv
rtl/aud_rx_out_queue.sv
rtl/aud_rx_out_buf.sv
rtl/aud_rx_out_rel.sv
rtl/aud_rx_out.sv
