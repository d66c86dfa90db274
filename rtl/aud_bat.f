rtl/aud_pkg.sv
rtl/aud_bat_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
rtl/aud_bat_win.sv
rtl/aud_bat_rx.sv
rtl/aud_bat_walk.sv
rtl/aud_bat_del.sv
rtl/aud_bat.sv
