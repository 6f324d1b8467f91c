+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/axi/hf_axi_pkg.sv
rtl/common/hf_fifo.sv
rtl/axi/hf_axi_cmd.sv
rtl/axi/hf_axi_beat.sv
rtl/axi/hf_axi_rd.sv
rtl/axi/hf_axi_wr.sv
rtl/axi/hf_axi_port.sv
dv/unit/common/hf_tb_pkg.sv
dv/unit/axi_port/tb_hf_axi_port.sv
