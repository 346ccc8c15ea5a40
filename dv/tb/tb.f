+incdir+dv/tb
dv/tb/mrm_tb_if.sv
dv/tb/mrm_tb_pkg.sv
dv/tb/mrm_tb_top.sv
