rtl/aud_rx_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
rtl/aud_rx_store_free.sv
rtl/aud_rx_store.sv
