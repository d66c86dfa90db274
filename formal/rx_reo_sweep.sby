[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D AUD_RX_N_STA=1 aud_rx_pkg.sv aud_rx_reo_pkg.sv aud_ram_1r1w.sv aud_rx_reo_issue.sv aud_rx_reo_sweep.sv rx_reo_sweep_check.sv --top rx_reo_sweep_check
prep -top rx_reo_sweep_check

[files]
../rtl/aud_rx_pkg.sv
../rtl/aud_rx_reo_pkg.sv
../rtl/aud_ram_1r1w.sv
../rtl/aud_rx_reo_issue.sv
../rtl/aud_rx_reo_sweep.sv
rx_reo_sweep_check.sv
