# ----------------------------------------------------------------------------
# cover.mk : held reports, passed-over pairs, cut and waiting chains
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_cover.cpp

TOP_TESTS      += cover_march_reports_held:1 cover_pair_passed_over:1 cover_chain_cut_victim_test:1 \
                  cover_chain_waits:1

TOP_KNOWN_FAIL +=
