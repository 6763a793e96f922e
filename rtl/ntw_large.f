-f rtl/ntw.f
rtl/builds/ntw_large.sv
