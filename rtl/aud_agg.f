rtl/aud_pkg.sv
rtl/aud_ram_1r1w.sv
rtl/aud_fifo.sv
rtl/aud_agg_pkg.sv
rtl/aud_agg_stream.sv
rtl/aud_agg_post.sv
rtl/aud_agg_fetch.sv
rtl/aud_agg_open.sv
rtl/aud_agg_ops.sv
rtl/aud_agg_close.sv
rtl/aud_agg_lane.sv
rtl/aud_agg_sweep.sv
rtl/aud_agg.sv
