-f rtl/stsgen/stsgen.f
dv/units/stsgen/mrm_stsgen_tb.sv
