# ----------------------------------------------------------------------------
# repair.mk : lock, hold, repair and intake bound tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_repair.cpp

TOP_TESTS      += repair_word_traffic:1 march_word_traffic:1 intake_flood:1 \
                  march_reports_busy:1 repair_untested_target:1 chain_victims_home_faulty:1 \
                  chain_freed_spare_faulty:1 chain_copy_uncorrectable:1

TOP_KNOWN_FAIL +=
