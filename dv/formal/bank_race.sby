# ----------------------------------------------------------------------------
# bank_race.sby : scrub watch, write table and lock of one bank
# ----------------------------------------------------------------------------

[tasks]
safety
progress
cover

[options]
safety: mode prove
safety: depth 3
progress: mode prove
progress: depth 4
cover: mode cover
cover: depth 20

[engines]
safety: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices

[script]
safety: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_race_fv -G Progress=0 hf_pkg.sv hf_ecc_pkg.sv hf_ecc_enc.sv hf_ecc_syndrome.sv hf_ecc_correct.sv hf_bank_arb.sv hf_bank_fault.sv hf_bank_wif.sv hf_bank_pipe.sv hf_bank_race_sva.sv hf_bank_race_fv.sv
progress: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_race_fv -G Progress=1 hf_pkg.sv hf_ecc_pkg.sv hf_ecc_enc.sv hf_ecc_syndrome.sv hf_ecc_correct.sv hf_bank_arb.sv hf_bank_fault.sv hf_bank_wif.sv hf_bank_pipe.sv hf_bank_race_sva.sv hf_bank_race_fv.sv
cover: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_race_fv -G Progress=1 hf_pkg.sv hf_ecc_pkg.sv hf_ecc_enc.sv hf_ecc_syndrome.sv hf_ecc_correct.sv hf_bank_arb.sv hf_bank_fault.sv hf_bank_wif.sv hf_bank_pipe.sv hf_bank_race_sva.sv hf_bank_race_fv.sv
prep -top hf_bank_race_fv
progress: chformal -assert2assume c:u_pipe.u_race_sva.* c:EntryHome_F
progress: cutpoint w:u_pipe.c_status

[files]
rtl/include/hf_assert.svh
rtl/pkg/hf_pkg.sv
rtl/ecc/hf_ecc_pkg.sv
rtl/ecc/hf_ecc_enc.sv
rtl/ecc/hf_ecc_syndrome.sv
rtl/ecc/hf_ecc_correct.sv
rtl/bank/hf_bank_arb.sv
rtl/bank/hf_bank_fault.sv
rtl/bank/hf_bank_wif.sv
rtl/bank/hf_bank_pipe.sv
dv/formal/hf_bank_race_sva.sv
dv/formal/hf_bank_race_fv.sv
