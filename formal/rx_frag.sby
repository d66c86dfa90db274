[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D AUD_RX_N_STA=2 -D AUD_RX_N_SLOT=8 -D AUD_RX_N_FCTX=2 aud_rx_pkg.sv aud_fifo.sv aud_ram_1r1w.sv aud_rx_frag.sv rx_frag_check.sv --top rx_frag_check
prep -top rx_frag_check

[files]
../rtl/aud_rx_pkg.sv
../rtl/aud_fifo.sv
../rtl/aud_ram_1r1w.sv
../rtl/aud_rx_frag.sv
rx_frag_check.sv
