# ----------------------------------------------------------------------------
# unit.mk : RAM wrapper testbench on the macro models
# ----------------------------------------------------------------------------

SRAM_TOP        := tb_hf_sram_wrap
SRAM_FILES      := dv/unit/sram/sram.f
SRAM_CPP        :=
SRAM_KIND       := sv
SRAM_TESTS      := sweep:1 bits:1 random:1 random:2
SRAM_KNOWN_FAIL :=
