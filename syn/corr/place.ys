# Reduced-size synthesis of mrm_corr for placement, ASAP7 RVT, slow corner
read_slang -G LANES=16 -G WMAX=128 -G SWIN=32 --std 1364-2005 -Irtl/include --top mrm_corr rtl/common/mrm_ram_1r1w.v rtl/corr/mrm_corr_issue.v rtl/corr/mrm_corr_window.v rtl/corr/mrm_corr_lanes.v rtl/corr/mrm_corr.v
hierarchy -check -top mrm_corr
synth -top mrm_corr -flatten -noabc
dfflibmap -liberty build/corr/place/lib/seq.lib
setundef -zero

# Map the generic gates as the full-size script does, without yosys-abc
techmap -map syn/corr/cells.v
opt_clean -purge
tee -o build/corr/place/stat.txt stat -liberty build/corr/place/lib/seq.lib -liberty build/corr/place/lib/invbuf.lib -liberty build/corr/place/lib/simple.lib -liberty build/corr/place/lib/ao.lib
write_verilog -noattr build/corr/place/mrm_corr.v
