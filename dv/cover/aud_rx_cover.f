dv/cover/aud_rx_cover.sv
