# Full-size synthesis of mrm_corr on ASAP7 RVT, slow corner
read_slang --std 1364-2005 -Irtl/include --top mrm_corr rtl/common/mrm_ram_1r1w.v rtl/corr/mrm_corr_issue.v rtl/corr/mrm_corr_window.v rtl/corr/mrm_corr_lanes.v rtl/corr/mrm_corr.v
hierarchy -check -top mrm_corr
synth -top mrm_corr -flatten -noabc
dfflibmap -liberty build/corr/syn/lib/seq.lib
setundef -zero

# Map the generic gates onto fixed cells. yosys-abc crashes on this design
# (its mappers and its gate mode alike), so the logic is neither restructured
# nor sized here.
techmap -map syn/corr/cells.v
opt_clean -purge
tee -o build/corr/syn/stat.txt stat -liberty build/corr/syn/lib/seq.lib -liberty build/corr/syn/lib/invbuf.lib -liberty build/corr/syn/lib/simple.lib -liberty build/corr/syn/lib/ao.lib
write_verilog -noattr build/corr/syn/mrm_corr.v
