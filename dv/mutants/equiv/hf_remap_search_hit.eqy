# ----------------------------------------------------------------------------
# hf_remap_search_hit.eqy : remap with its registered search hit unmatched
# ----------------------------------------------------------------------------

# run.py fills in the two trees. The remap is read whole, at eight entries,
# with the checks left out and the formal cells removed. The registered
# search hit of the CAM, under each of its names, is left unmatched, so a
# mutant of that register alone is proved equal when every output and every
# other register of the remap stays equal to the baseline. The control's
# state register is left unmatched as well, so that the partitions that read
# the search hit hold the state register with its reset, and the proof sees
# that a reset leaves the control idle, where it does not read the hit. Only
# the registers, their next values and the ports are matched, which keeps
# the partitions few.

[gold]
plugin -i slang
read_slang -D HF_NO_SVA -G NumEntries=8 -I {gold}/rtl/include {gold}/rtl/pkg/hf_pkg.sv {gold}/rtl/remap/hf_remap_pkg.sv {gold}/rtl/remap/hf_remap_cam.sv {gold}/rtl/remap/hf_remap_seq.sv {gold}/rtl/remap/hf_remap_ctl.sv {gold}/rtl/remap/hf_remap.sv --top hf_remap
prep -top hf_remap
flatten
chformal -remove
opt_clean

[gate]
plugin -i slang
read_slang -D HF_NO_SVA -G NumEntries=8 -I {gate}/rtl/include {gate}/rtl/pkg/hf_pkg.sv {gate}/rtl/remap/hf_remap_pkg.sv {gate}/rtl/remap/hf_remap_cam.sv {gate}/rtl/remap/hf_remap_seq.sv {gate}/rtl/remap/hf_remap_ctl.sv {gate}/rtl/remap/hf_remap.sv --top hf_remap
prep -top hf_remap
flatten
chformal -remove
opt_clean

[match *]
nodefault
gold-nomatch *search_hit*
gate-nomatch *search_hit*
gold-nomatch u_ctl.state_q
gate-nomatch u_ctl.state_q
gold-match *_q
gold-match *_d
gold-match *_o

[strategy sby]
use sby
depth 4
engine smtbmc yices
