-f rtl/hf_core.f
dv/sram/hf_sram_wrap.sv
