# ----------------------------------------------------------------------------
# scrub.mk : scrub, error log, interrupt and mode tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_scrub.cpp

# scrub_rmw_race moves a word into a spare during the race on seeds 1, 28
# and 33, and flips bits of the moved word in its spare on each of them.

TOP_TESTS      += scrub_flip_during_rmw:1 scrub_rmw_race:1 scrub_rmw_race:2 scrub_rmw_race:28 \
                  scrub_rmw_race:33 scrub_patrol_order:1 \
                  scrub_demand_queue:1 scrub_writeback:1 scrub_recur:1 scrub_ue:1 \
                  scrub_known_pair:1 scrub_mapped_word:1 scrub_locked_word:1 \
                  log_ue_in_ce_flood:1 log_boot_stuck_column:1 log_cam_full_unrepaired:1 \
                  irq_sources:1 irq_deferred:1 errlog_overflow:1 save_restore:1 \
                  reset_mid_scrub:1 reset_mid_scrub:2 mode_policy_switch:1 \
                  mode_detect_only_switch:1 mode_scrub_off:1 mode_march_change:1 \
                  mode_scrub_interval:1 scrub_throughput:1 scrub_interval_change:1 \
                  scrub_demand_stuck_bit:1 scrub_demand_stuck_bit:2

TOP_KNOWN_FAIL +=
