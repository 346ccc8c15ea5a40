dv/units/common/mrm_fifo_harness.sv
dv/units/common/mrm_ram_1r1w_harness.sv
dv/units/common/mrm_ram_sp_harness.sv
dv/units/common/mrm_common_tb.sv
