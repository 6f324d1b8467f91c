+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/scrub/hf_scrub_demand.sv
rtl/scrub/hf_scrub.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/scrub/tb_hf_scrub.sv
