rtl/aud_rx_pkg.sv
rtl/aud_fifo.sv
rtl/aud_ram_sp.sv
rtl/aud_ram_1r1w.sv
rtl/aud_rx_in_front.sv
rtl/aud_rx_in_post.sv
rtl/aud_rx_in.sv
