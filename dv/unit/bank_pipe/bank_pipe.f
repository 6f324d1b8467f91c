+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/ecc/hf_ecc_pkg.sv
rtl/ecc/hf_ecc_enc.sv
rtl/ecc/hf_ecc_syndrome.sv
rtl/ecc/hf_ecc_correct.sv
rtl/bank/hf_bank_arb.sv
rtl/bank/hf_bank_fault.sv
rtl/bank/hf_bank_wif.sv
rtl/bank/hf_bank_pipe.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/bank_pipe/tb_hf_bank_pipe.sv
dv/formal/hf_bank_race_sva.sv
