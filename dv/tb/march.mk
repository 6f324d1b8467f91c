# ----------------------------------------------------------------------------
# march.mk : March coverage, boot March and element tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_march.cpp

TOP_TESTS      += march_cov_stuck:1 march_cov_stuck:2 march_cov_transition:1 \
                  march_cov_transition:2 march_cov_coupling:1 march_cov_coupling:2 \
                  march_cov_coupling:3 boot_march_repair_order:1 boot_march_stuck_column:1 \
                  boot_march_cam_overflow:1 march_transition_restore:1 \
                  march_correctable_restore:1 march_coupling_idempotent:1 march_host_hold:1 \
                  march_throughput:1 boot_march_cam_records:1 restore_during_boot_march:1 \
                  restore_cancel_before_go:1 restore_cancel_before_go:2 \
                  restore_cancel_during_sweep:1 restore_cancel_during_sweep:2 \
                  restore_full_during_boot_march:1 restore_full_during_boot_march:2 \
                  restore_full_cancel_during_boot_march:1 restore_full_cancel_during_boot_march:2

# ============================================================================
# Whole transparent pass
# ============================================================================

# One pass over every word and free spare per fault family, and one
# fault-free pass that wraps into the next, outside CI. No test of make test
# reaches the end of a pass, so hf_tmarch.PassWrap_C is excluded from the
# coverage gate and left to march_pass_wrap here. Run with make -j4
# march-pass to have the four side by side.
MARCH_PASS_TESTS   := march_pass_stuck march_pass_transition march_pass_coupling march_pass_wrap
MARCH_PASS_SEED    ?= 1
MARCH_PASS_TIMEOUT ?= 3600
MARCH_PASS_DIR      = $(BUILD)/march-pass

.PHONY: march-pass

march-pass: $(addprefix $(BUILD)/march-pass/,$(addsuffix .result,$(MARCH_PASS_TESTS)))
	@grep -h -E '^(MISS|FINDING) ' $(addprefix $(MARCH_PASS_DIR)/,$(addsuffix .log,$(MARCH_PASS_TESTS))) || true
	@grep -h -E '^METRIC (march_pass_|pass_)' \
	  $(addprefix $(MARCH_PASS_DIR)/,$(addsuffix .log,$(MARCH_PASS_TESTS))) | tee $(MARCH_PASS_DIR)/metrics.txt
	@cat $^
	@! grep -q -v '^PASS' $^

$(eval $(call long_run_rule,march-pass,$(MARCH_PASS_SEED),$(MARCH_PASS_TIMEOUT),))
