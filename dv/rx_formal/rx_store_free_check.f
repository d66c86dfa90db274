-f rtl/aud_rx_store.f
formal/rx_store_free_check.sv
