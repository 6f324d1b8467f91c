# ----------------------------------------------------------------------------
# unit.mk : register file, error log and interrupt testbench
# ----------------------------------------------------------------------------

REGS_TOP        := tb_hf_regs
REGS_FILES      := dv/unit/regs/regs.f
REGS_CPP        :=
REGS_KIND       := sv
REGS_TESTS      := map:1 log:1 log:2 irq:1 irq:2 counters:1 counters:2 reset:1 reset:2 \
                   random:1 random:2 random:3 alloc:1
REGS_KNOWN_FAIL :=
