# ----------------------------------------------------------------------------
# unit.mk : ECC unit testbench build and test list
# ----------------------------------------------------------------------------

ECC_TOP        := tb_hf_ecc
ECC_FILES      := dv/unit/ecc/ecc.f
ECC_CPP        :=
ECC_KIND       := sv
ECC_TESTS      := hmatrix:1 encode:1 encode:2 single:1 single:2 double:1 double:2 \
                  pair:1 pair:2 pair_same:1 random:1 random:2 random:3
ECC_KNOWN_FAIL :=
