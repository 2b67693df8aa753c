-f rtl/large.f
rtl/top/aly_top_small.sv
