-f rtl/aud_rx_reo.f
rtl/aud_fifo.sv
rtl/aud_rx_store_free.sv
rtl/aud_rx_store.sv
formal/rx_reo_check.sv
