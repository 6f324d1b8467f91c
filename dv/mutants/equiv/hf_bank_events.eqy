# ----------------------------------------------------------------------------
# hf_bank_events.eqy : bank event queue against its mutant
# ----------------------------------------------------------------------------

# run.py fills in the two trees. Formal cells are removed, so a mutant that
# changes only assertion logic is proved equal.

[gold]
plugin -i slang
read_slang -I {gold}/rtl/include {gold}/rtl/ecc/hf_ecc_pkg.sv {gold}/rtl/pkg/hf_pkg.sv {gold}/rtl/bank/hf_bank_events.sv --top hf_bank_events
prep -top hf_bank_events
chformal -remove
opt_clean

[gate]
plugin -i slang
read_slang -I {gate}/rtl/include {gate}/rtl/ecc/hf_ecc_pkg.sv {gate}/rtl/pkg/hf_pkg.sv {gate}/rtl/bank/hf_bank_events.sv --top hf_bank_events
prep -top hf_bank_events
chformal -remove
opt_clean

[strategy sby]
use sby
depth 10
engine smtbmc yices
