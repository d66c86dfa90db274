[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D AUD_RX_N_STA=1 -D AUD_RX_N_SLOT=16 -D AUD_RX_N_PAGE=8 aud_rx_pkg.sv aud_ram_1r1w.sv aud_rx_store_free.sv aud_rx_store.sv rx_store_free_check.sv --top rx_store_free_check
prep -top rx_store_free_check

[files]
../rtl/aud_rx_pkg.sv
../rtl/aud_ram_1r1w.sv
../rtl/aud_rx_store_free.sv
../rtl/aud_rx_store.sv
rx_store_free_check.sv
