-f rtl/aud_rx_frag.f
formal/rx_frag_check.sv
