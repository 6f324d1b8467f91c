-f rtl/hf_core.f
rtl/sram/hf_sram_wrap.sv
