rtl/aud_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
rtl/aud_ing_occ.sv
rtl/aud_ing.sv
