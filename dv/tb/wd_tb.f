+incdir+../model
+incdir+.
../model/wd_model_pkg.sv
wd_tb_if.sv
wd_tb_pkg.sv
wd_tb_top.sv
