# ----------------------------------------------------------------------------
# unit.mk : AXI port unit testbench build and test list
# ----------------------------------------------------------------------------

AXI_PORT_TOP        := tb_hf_axi_port
AXI_PORT_FILES      := dv/unit/axi_port/axi_port.f
AXI_PORT_CPP        :=
AXI_PORT_KIND       := sv
AXI_PORT_TESTS      := basic:1 latency:1 stream:1 outstanding:1 outstanding:2 enable:1 \
                       reset:1 reset:2 narrow:1 narrow:2 errors:1 errors:2 detect:1 hot:1 \
                       random:1 random:2 random:3 random:4
AXI_PORT_KNOWN_FAIL :=
