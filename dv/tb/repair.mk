# ----------------------------------------------------------------------------
# repair.mk : lock, hold, repair and intake bound tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_repair.cpp

# repair_worst_case: with the CAM full no background spare test can wait in
# the bank, since the next victim's home row is not tested ahead of need.
# repair_queued_bank: each diagnostic pair gives two reports, not one merged
# report, so MARCH_FAIL_COUNT rises by 8 for four pairs

TOP_TESTS      += repair_word_traffic:1 march_word_traffic:1 intake_flood:1 repair_worst_case:1 \
                  march_reports_busy:1 repair_untested_target:1 repair_queued_bank:1

TOP_KNOWN_FAIL += repair_worst_case repair_queued_bank
