# ----------------------------------------------------------------------------
# march.mk : March coverage, boot March and element tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_march.cpp

TOP_TESTS      += march_cov_stuck:1 march_cov_stuck:2 march_cov_transition:1 \
                  march_cov_transition:2 march_cov_coupling:1 march_cov_coupling:2 \
                  march_cov_coupling:3 boot_march_repair_order:1 boot_march_stuck_column:1 \
                  boot_march_cam_overflow:1 march_transition_restore:1 \
                  march_correctable_restore:1 march_coupling_idempotent:1 march_host_hold:1 \
                  march_throughput:1

TOP_KNOWN_FAIL +=
