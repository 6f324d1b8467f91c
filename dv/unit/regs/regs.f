+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/remap/hf_remap_pkg.sv
rtl/tmarch/hf_march_pkg.sv
rtl/regs/hf_reg_pkg.sv
rtl/regs/hf_reg_counter.sv
rtl/regs/hf_reg_counters.sv
rtl/regs/hf_reg_log.sv
rtl/regs/hf_reg_irq.sv
rtl/regs/hf_reg_rdata.sv
rtl/regs/hf_regs.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/regs/tb_hf_regs.sv
