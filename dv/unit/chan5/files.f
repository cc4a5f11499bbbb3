// Unit testbench of the DDR5 parts of the channel module (after rtl/ard_rtl.f): the DFI command
// adapter, the timing adapter and the scrub walker at DDR5 (and at DDR4).
+incdir+dv
dv/unit/chan5/chan5_tb_pkg.sv
dv/unit/chan5/tb_chan5.sv
