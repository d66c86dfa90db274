rtl/aud_rx_pkg.sv
rtl/aud_rx_reo_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_rx_reo_issue.sv
rtl/aud_rx_reo_sweep.sv
formal/rx_reo_sweep_check.sv
