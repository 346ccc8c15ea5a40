# Bounded proof of FIFO occupancy and flow control, 24 cycles deep
[options]
mode bmc
depth 24

[engines]
smtbmc boolector

[script]
read_slang -Iinclude --top mrm_fifo_formal mrm_fifo.v mrm_fifo_formal.sv
prep -top mrm_fifo_formal

[files]
include/mrm_ram_macros.vh ../../rtl/include/mrm_ram_macros.vh
../../rtl/common/mrm_fifo.v
mrm_fifo_formal.sv
