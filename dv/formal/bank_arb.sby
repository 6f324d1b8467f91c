# ----------------------------------------------------------------------------
# bank_arb.sby : arbitration bounds of one bank
# ----------------------------------------------------------------------------

[tasks]
hold
gap
search
gap_search
cover

[options]
hold: mode prove
hold: depth 3
gap: mode prove
gap: depth 3
search: mode bmc
search: depth 22
gap_search: mode bmc
gap_search: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
hold: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Repair=0 -G Gap=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
gap: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Repair=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
search: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Lemmas=0 -G Repair=0 -G Gap=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
gap_search: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Lemmas=0 -G Hold=0 -G Repair=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
cover: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
prep -top hf_bank_arb_fv

[files]
rtl/include/hf_assert.svh
rtl/pkg/hf_pkg.sv
rtl/bank/hf_bank_arb.sv
rtl/bank/hf_bank_wif.sv
dv/formal/hf_bank_arb_fv.sv
