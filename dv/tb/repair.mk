# ----------------------------------------------------------------------------
# repair.mk : lock, hold, repair and intake bound tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_repair.cpp

TOP_TESTS      += repair_word_traffic:1 march_word_traffic:1 intake_flood:1 \
                  march_reports_busy:1 repair_untested_target:1

# Fail on the design, each with its reason
# intake_flood: uncorrectable bank events starve the other intake sources,
#   so the element reports of the diagnostic pair wait for the whole flood
#   and the repair in bank 2 does not complete (interface section 8.2)
TOP_KNOWN_FAIL += intake_flood
