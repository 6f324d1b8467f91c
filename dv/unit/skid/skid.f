+incdir+rtl/include
rtl/common/hf_skid.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/skid/tb_hf_skid.sv
