# ----------------------------------------------------------------------------
# schedule.mk : long test runs started first under make -j
# ----------------------------------------------------------------------------

# Bench and run of each, roughly longest first, from the run times of a full
# make test. The list only orders the runs, and a run that leaves the test
# lists is ignored.
LONG_RUNS := top/reset_mid_init-1 top/random_traffic-1 top/random_traffic-2 \
             top/march_cov_stuck-1 top/march_cov_stuck-2 top/march_cov_transition-1 \
             top/march_cov_transition-2 top/march_cov_coupling-1 top/march_cov_coupling-2 \
             top/march_cov_coupling-3 top/throughput_mixed-1 top/throughput_write-1 \
             top/throughput_read-1 top/boot_march_cam_overflow-1 top/boot_march_cam_records-1 \
             top/march_throughput-1 top/reset_mid_traffic-2 top/reset_mid_traffic-1 \
             top/repair_latency_contention-1 top/repair_write_during_window-1
