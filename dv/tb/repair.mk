# ----------------------------------------------------------------------------
# repair.mk : lock, hold, repair and intake bound tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_repair.cpp

TOP_TESTS      += repair_word_traffic:1 march_word_traffic:1 intake_flood:1 \
                  march_reports_busy:1 repair_untested_target:1

# Fail on the design, each with its reason
# repair_word_traffic: a sequence waits on host beats to its word without
#   limit, so neither the diagnostic pair nor the March element ever takes
#   the lock of a word under back-to-back traffic (interface section 7)
# march_word_traffic: the same, the element never starts on the word
# intake_flood: uncorrectable bank events starve the other intake sources,
#   so the element reports of the diagnostic pair wait for the whole flood
#   and the repair in bank 2 does not complete (interface section 8.2)
TOP_KNOWN_FAIL += repair_word_traffic march_word_traffic intake_flood
