rtl/aud_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_rcp_table.sv
rtl/aud_rcp_recip.sv
rtl/aud_rcp_ops.sv
rtl/aud_rcp.sv
