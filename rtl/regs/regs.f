rtl/regs/mrm_regs_counter.v
rtl/regs/mrm_regs_events.v
rtl/regs/mrm_regs_commands.v
rtl/regs/mrm_regs.v
