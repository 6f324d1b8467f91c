# ----------------------------------------------------------------------------
# unit.mk : skid buffer testbench build and test list
# ----------------------------------------------------------------------------

SKID_TOP        := tb_hf_skid
SKID_FILES      := dv/unit/skid/skid.f
SKID_CPP        :=
SKID_KIND       := sv
SKID_TESTS      := stream:1 random:1 random:2 random:3 reset:1 reset:2
SKID_KNOWN_FAIL :=
