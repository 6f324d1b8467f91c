# ----------------------------------------------------------------------------
# remap_ctl.sby : remap control keeps the CAM contract at eight entries
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_remap_fv -G NumEntries=8 hf_pkg.sv hf_remap_pkg.sv hf_remap_cam.sv hf_remap_seq.sv hf_remap_ctl.sv hf_remap.sv hf_remap_cam_sva.sv hf_remap_sva.sv hf_remap_fv.sv
prep -top hf_remap_fv

[files]
rtl/include/hf_assert.svh
rtl/pkg/hf_pkg.sv
rtl/remap/hf_remap_pkg.sv
rtl/remap/hf_remap_cam.sv
rtl/remap/hf_remap_seq.sv
rtl/remap/hf_remap_ctl.sv
rtl/remap/hf_remap.sv
dv/formal/hf_remap_cam_sva.sv
dv/formal/hf_remap_sva.sv
dv/formal/hf_remap_fv.sv
