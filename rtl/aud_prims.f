rtl/aud_ram_sp.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
