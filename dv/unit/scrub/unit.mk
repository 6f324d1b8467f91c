# ----------------------------------------------------------------------------
# unit.mk : scrub unit testbench build and test list
# ----------------------------------------------------------------------------

SCRUB_TOP        := tb_hf_scrub
SCRUB_FILES      := dv/unit/scrub/scrub.f
SCRUB_CPP        :=
SCRUB_KIND       := sv
SCRUB_TESTS      := slots:1 slots:2 demand:1 demand:2 uncorr:1 handover:1 handover:2 patrol:1 wrap:1 hold:1 hold:2 \
                    enables:1 enables:2 reset:1 reset:2 init:1 random:1 random:2 random:3

SCRUB_KNOWN_FAIL :=
