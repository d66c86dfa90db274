rtl/aud_pkg.sv
rtl/aud_atf_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
rtl/aud_atf_twt.sv
rtl/aud_atf_sta.sv
rtl/aud_atf_wram.sv
rtl/aud_atf_decide.sv
rtl/aud_atf_walk.sv
rtl/aud_atf_stage.sv
rtl/aud_atf.sv
