-f rtl/ntw.f
rtl/builds/ntw_small.sv
