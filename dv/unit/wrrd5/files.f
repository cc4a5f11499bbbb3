// Unit testbench of the write path and the read return path at server-ddr5 (after
// rtl/ard_rtl.f), with the C++ model's DDR5 codec as the reference (the DPI entry points of the
// DDR5 data-path bench).
+incdir+dv/unit/wrrd5
dv/model/ard_model.cpp
dv/unit/dpath5/dpath5_model.cpp
dv/unit/wrrd5/wrrd5_if.sv
dv/unit/wrrd5/wrrd5_tb_pkg.sv
dv/unit/wrrd5/tb_wrrd5.sv
