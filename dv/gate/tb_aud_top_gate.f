rtl/aud_pkg.sv
dv/top/tb_aud_top.sv
