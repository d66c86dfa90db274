[options]
mode bmc
depth 17

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D AUD_RX_N_STA=1 -D AUD_RX_N_SLOT=16 -D AUD_RX_N_PAGE=4 -D AUD_RX_PARK_DEPTH=8 aud_rx_pkg.sv aud_rx_reo_pkg.sv aud_fifo.sv aud_ram_1r1w.sv aud_rx_store_free.sv aud_rx_store.sv aud_rx_reo_issue.sv aud_rx_reo_sweep.sv aud_rx_reo_read.sv aud_rx_reo_block.sv aud_rx_reo_first.sv aud_rx_reo_step.sv aud_rx_reo_queue.sv aud_rx_reo_park.sv aud_rx_reo.sv rx_reo_check.sv --top rx_reo_check
prep -top rx_reo_check

[files]
../rtl/aud_rx_pkg.sv
../rtl/aud_rx_reo_pkg.sv
../rtl/aud_fifo.sv
../rtl/aud_ram_1r1w.sv
../rtl/aud_rx_store_free.sv
../rtl/aud_rx_store.sv
../rtl/aud_rx_reo_issue.sv
../rtl/aud_rx_reo_sweep.sv
../rtl/aud_rx_reo_read.sv
../rtl/aud_rx_reo_block.sv
../rtl/aud_rx_reo_first.sv
../rtl/aud_rx_reo_step.sv
../rtl/aud_rx_reo_queue.sv
../rtl/aud_rx_reo_park.sv
../rtl/aud_rx_reo.sv
rx_reo_check.sv
