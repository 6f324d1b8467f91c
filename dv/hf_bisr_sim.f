-f rtl/hf_core.f
dv/sram/hf_sram_wrap.sv
dv/formal/hf_remap_cam_sva.sv
dv/formal/hf_remap_sva.sv
dv/formal/hf_bank_race_sva.sv
