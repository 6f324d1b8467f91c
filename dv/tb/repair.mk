# ----------------------------------------------------------------------------
# repair.mk : lock, hold, repair and intake bound tests
# ----------------------------------------------------------------------------

TOP_TB_CPP     += dv/tb/tests_repair.cpp

TOP_TESTS      += repair_word_traffic:1 march_word_traffic:1 intake_flood:1 repair_worst_case:1 \
                  march_reports_busy:1 repair_untested_target:1 repair_queued_bank:1 \
                  repair_queued_bank_target:1 repair_flagged_syndrome:1 pairs_two_banks:1 \
                  pairs_eight_banks:1 pairs_eight_banks:2 pair_reports_crowded:1 \
                  pair_reports_crowded:2 \
                  pair_parks_pass:1 pair_report_overtakes:1 chain_victims_home_faulty:1 \
                  chain_freed_spare_faulty:1 chain_copy_uncorrectable:1 \
                  repair_behind_pass:1 repair_behind_alloc:1 chain_background_waiting:1 \
                  pair_behind_repair:1 repair_behind_pass_idle:1 lock_full_table:1 \
                  chain_victim_unprepared:1 repair_held_resumes:1 pair_behind_recur:1 \
                  restore_cancel_swept_spare_bad:1 restore_cancel_unswept_spare_bad:1 \
                  sweep_migration_swept_row_bad:1 sweep_migration_unswept_row_bad:1 \
                  restore_cancel_skip_home_bad:1 restore_cancel_skip_home_bad:2 \
                  restore_cancel_skip_unprepared:1 restore_cancel_skip_unprepared:2 \
                  repair_target_test_chain:1 repair_target_test_chain:2 \
                  repair_target_retest_link:1 repair_pass_found_worst:1 \
                  repair_pass_found_worst:2 repair_pass_found_crowd:1

# The design serves the words queued in one bank one after another, so a
# word with pairs and repairs of its bank ahead of it misses the 256 cycles
# of the repair bound without queue terms.
TOP_KNOWN_FAIL += repair_queued_bank_target

# A pass-found two-fault word waits out diagnosis without room, past 256 cycles
TOP_KNOWN_FAIL += repair_pass_found_worst

# After a target spare fails its test on the repair path, the design starts
# the further target test 4 cycles after the failing test's last access
# instead of in its close cycle.
TOP_KNOWN_FAIL += repair_target_retest_link

# ============================================================================
# Random repair seeds
# ============================================================================

# The random repair tests on 16 seeds, outside CI, with the longest repair
# and the longest host hold over all of them. Run with make -j4 repair-seeds.
REPAIR_SEED_TESTS   := repair_random
REPAIR_SEEDS        ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
REPAIR_SEED_TIMEOUT ?= 1800
REPAIR_SEED_RESULTS  = $(foreach seed,$(REPAIR_SEEDS),$(addprefix $(BUILD)/repair-seeds/$(seed)/,\
                         $(addsuffix .result,$(REPAIR_SEED_TESTS))))

.PHONY: repair-seeds

repair-seeds: $(REPAIR_SEED_RESULTS)
	@cat $^
	@for result in $^; do \
	  log=$${result%.result}.log; seed=$$(basename $$(dirname $$result)); \
	  grep -h -E '^(METRIC random_|longest repair)' $$log | sed "s/^/seed $$seed: /"; \
	done > $(BUILD)/repair-seeds/metrics.txt
	@awk '{ seed = $$2; sub(":", "", seed) } \
	  $$3 == "METRIC" && $$4 == "random_repair_worst_latency_cycles" && $$5 > latency { latency = $$5; at = seed } \
	  $$3 == "METRIC" && $$4 == "random_host_hold_worst_cycles" && $$5 > hold { hold = $$5; held = seed } \
	  END { printf "worst repair latency %d cycles (seed %s), longest host hold %d cycles (seed %s)\n", \
	    latency, at, hold, held }' $(BUILD)/repair-seeds/metrics.txt | tee $(BUILD)/repair-seeds/summary.txt
	@! grep -q -v '^PASS' $^

$(foreach seed,$(REPAIR_SEEDS),$(eval $(call long_run_rule,repair-seeds/$(seed),$(seed),$(REPAIR_SEED_TIMEOUT),)))
