+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/ecc/hf_ecc_pkg.sv
rtl/ecc/hf_ecc_enc.sv
rtl/ecc/hf_ecc_syndrome.sv
rtl/ecc/hf_ecc_correct.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/ecc/tb_hf_ecc.sv
