# ----------------------------------------------------------------------------
# remap_cam.sby : remap CAM invariants at four entries
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
prove: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D HF_FORMAL -D HF_NO_SVA -I . --top hf_remap_cam_fv -G NumEntries=8 hf_pkg.sv hf_remap_pkg.sv hf_remap_cam.sv hf_remap_cam_sva.sv hf_remap_cam_fv.sv
prep -top hf_remap_cam_fv

[files]
rtl/include/hf_assert.svh
rtl/pkg/hf_pkg.sv
rtl/remap/hf_remap_pkg.sv
rtl/remap/hf_remap_cam.sv
dv/formal/hf_remap_cam_sva.sv
dv/formal/hf_remap_cam_fv.sv
