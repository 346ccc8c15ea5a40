+incdir+dv/tb
dv/tb/mrm_tb_if.sv
dv/tb/mrm_tb_pkg.sv
dv/tb_verify/mrm_tbv_stream_if.sv
dv/tb_verify/mrm_tbv_pkg.sv
dv/tb_verify/mrm_tbv_top.sv
