# ----------------------------------------------------------------------------
# events.mk : event queue, handover and flagged-word tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_events.cpp

TOP_TESTS      += events_three_rows:1 events_three_rows_demand_full:1 events_three_rows_rewrite:1 \
                  events_merge:1 \
                  flag_new_syndrome:1 flag_same_syndrome:1 flag_merged_readable:1

TOP_KNOWN_FAIL +=
