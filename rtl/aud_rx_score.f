rtl/aud_rx_pkg.sv
rtl/aud_fifo.sv
rtl/aud_ram_1r1w.sv
rtl/aud_rx_score_ctx.sv
rtl/aud_rx_score_radio.sv
rtl/aud_rx_score.sv
