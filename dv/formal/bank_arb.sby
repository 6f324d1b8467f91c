# ----------------------------------------------------------------------------
# bank_arb.sby : arbitration bounds of one bank
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
prep -top hf_bank_arb_fv

[files]
rtl/include/hf_assert.svh
rtl/pkg/hf_pkg.sv
rtl/bank/hf_bank_arb.sv
rtl/bank/hf_bank_wif.sv
dv/formal/hf_bank_arb_fv.sv
