# Synthesis of mrm_corr for placement, ASAP7 RVT, slow corner. place.sh
# fills in the sizes and the output folder.
read_slang -G LANES=@LANES@ -G WMAX=@WMAX@ -G SWIN=@SWIN@ -G OPEN=@OPEN@ --std 1364-2005 -Irtl/include --top mrm_corr rtl/common/mrm_ram_1r1w.v rtl/corr/mrm_corr_issue.v rtl/corr/mrm_corr_window.v rtl/corr/mrm_corr_lanes.v rtl/corr/mrm_corr.v
hierarchy -check -top mrm_corr
synth -top mrm_corr -flatten -noabc
dfflibmap -liberty @OUT@/lib/seq.lib
setundef -zero

# Map the generic gates as the full-size script does, without yosys-abc
techmap -map syn/corr/cells.v
opt_clean -purge
tee -o @OUT@/stat.txt stat -liberty @OUT@/lib/seq.lib -liberty @OUT@/lib/invbuf.lib -liberty @OUT@/lib/simple.lib -liberty @OUT@/lib/ao.lib
write_verilog -noattr @OUT@/mrm_corr.v
