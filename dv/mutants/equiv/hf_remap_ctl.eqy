# ----------------------------------------------------------------------------
# hf_remap_ctl.eqy : remap control against its mutant
# ----------------------------------------------------------------------------

# run.py fills in the two trees. The checks are left out of the read and the
# formal cells removed, so a mutant that changes only the logic of a bound
# check is proved equal.

[gold]
plugin -i slang
read_slang -D HF_NO_SVA -I {gold}/rtl/include {gold}/rtl/pkg/hf_pkg.sv {gold}/rtl/remap/hf_remap_pkg.sv {gold}/rtl/remap/hf_remap_ctl.sv --top hf_remap_ctl
prep -top hf_remap_ctl
chformal -remove
opt_clean

[gate]
plugin -i slang
read_slang -D HF_NO_SVA -I {gate}/rtl/include {gate}/rtl/pkg/hf_pkg.sv {gate}/rtl/remap/hf_remap_pkg.sv {gate}/rtl/remap/hf_remap_ctl.sv --top hf_remap_ctl
prep -top hf_remap_ctl
chformal -remove
opt_clean

[strategy sby]
use sby
depth 10
engine smtbmc yices
