# ----------------------------------------------------------------------------
# repair.mk : lock, hold, repair and intake bound tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_repair.cpp

TOP_TESTS      += repair_word_traffic:1 march_word_traffic:1 intake_flood:1 \
                  march_reports_busy:1 repair_untested_target:1

# Fail on the design, each with its reason
# intake_flood: the uncorrectable read of the two-fault word in bank 2 gets
#   no diagnostic pair while the pairs of the flood words in banks 6 and 7
#   run back to back, so the word is not served from a spare within 256
#   cycles of its read (interface sections 8.1 and 8.2)
TOP_KNOWN_FAIL += intake_flood
