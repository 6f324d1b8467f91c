+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/sram/hf_sram_wrap.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_64x25.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/sram/tb_hf_sram_wrap.sv
