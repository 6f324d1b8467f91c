# ----------------------------------------------------------------------------
# bank_arb.sby : arbitration bounds of one bank
# ----------------------------------------------------------------------------

[tasks]
hold
gap
repair
chain
search
gap_search
repair_search
chain_search
cover

[options]
hold: mode prove
hold: depth 3
gap: mode prove
gap: depth 3
repair: mode prove
repair: depth 3
chain: mode prove
chain: depth 3
search: mode bmc
search: depth 22
gap_search: mode bmc
gap_search: depth 12
repair_search: mode bmc
repair_search: depth 24
chain_search: mode bmc
chain_search: depth 16
cover: mode cover
cover: depth 24

[engines]
hold: smtbmc yices
gap: smtbmc yices
search: smtbmc yices
gap_search: smtbmc yices
cover: smtbmc yices
repair: smtbmc yices
chain: smtbmc yices
repair_search: smtbmc yices
chain_search: smtbmc yices

[script]
hold: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Repair=0 -G Gap=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
gap: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Repair=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
repair: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Hold=0 -G Gap=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
chain: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Hold=0 -G Repair=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
search: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Lemmas=0 -G Repair=0 -G Gap=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
gap_search: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Lemmas=0 -G Hold=0 -G Repair=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
repair_search: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Lemmas=0 -G Hold=0 -G Gap=0 -G ChainTotal=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
chain_search: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv -G Lemmas=0 -G Hold=0 -G Gap=0 -G Repair=0 hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
cover: read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_bank_arb_fv hf_pkg.sv hf_bank_arb.sv hf_bank_wif.sv hf_bank_arb_fv.sv
prep -top hf_bank_arb_fv

[files]
rtl/include/hf_assert.svh
rtl/pkg/hf_pkg.sv
rtl/bank/hf_bank_arb.sv
rtl/bank/hf_bank_wif.sv
dv/formal/hf_bank_arb_fv.sv
