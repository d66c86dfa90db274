-f rtl/aud_rx_top.f
dv/rx_top/tb_aud_rx_top.sv
-f dv/cover/aud_rx_cover.f
