+incdir+dv/unit/cim5
+incdir+dv/unit/cim5_rec
dv/unit/cim5/cim5_tb_pkg.sv
dv/unit/cim5_rec/cim5r_tb_pkg.sv
dv/unit/cim5_rec/tb_cim5_rec.sv
