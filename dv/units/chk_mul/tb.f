-f rtl/chk/mrm_chk_mul.f
dv/units/chk_mul/mrm_chk_mul_harness.sv
dv/units/chk_mul/mrm_chk_dot_harness.sv
dv/units/chk_mul/mrm_chk_mul_tb.sv
