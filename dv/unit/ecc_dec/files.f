// Unit testbench of the decoder ard_ecc_dec (after rtl/ard_rtl.f).
+incdir+dv/unit/ecc_dec
dv/unit/ecc_dec/ecc_dec_if.sv
dv/unit/ecc_dec/tb_ecc_dec_pkg.sv
dv/unit/ecc_dec/tb_ecc_dec_cfg.sv
dv/unit/ecc_dec/tb_ecc_dec.sv
