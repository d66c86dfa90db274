rtl/aud_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_csr_cnt.sv
rtl/aud_csr.sv
