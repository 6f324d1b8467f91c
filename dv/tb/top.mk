# ----------------------------------------------------------------------------
# top.mk : top-level testbench build and test list
# ----------------------------------------------------------------------------

TOP_TB_TOP     := hf_bisr
TOP_TB_FILES   := dv/hf_bisr_sim.f
TOP_TB_CPP     := dv/tb/tb_main.cpp dv/tb/tests.cpp dv/tb/ref_model.cpp dv/tb/hsiao.cpp \
                  dv/tb/sram_cells.cpp dv/tb/axi_master.cpp dv/tb/apb_master.cpp \
                  dv/tb/cover.cpp
TOP_TB_KIND    := cpp

TOP_TESTS      := reset_init:1 reset_init:2 reset_mid_init:1 init_hold:1 reset_mid_traffic:1 \
                  reset_mid_traffic:2 registers:1 init_ctrl:1 random_traffic:1 \
                  random_traffic:2 id_order:1 partial_race:1 partial_race:2 partial_race:3 \
                  narrow:1 narrow:2 narrow_merge:1 zero_strobe:1 address_edges:1 backdoor:1 \
                  ue_read:1 ue_partial_write:1 unsupported:1 lock_early_last:1 detect_only:1 \
                  corrected_reads:1 counter_clear:1 counter_clear:2 fault_random:1 \
                  fault_random:2 limits:1 latency:1 bank_share:1 throughput_read:1 \
                  throughput_write:1 throughput_mixed:1 repair_latency:1 repair_latency:2 \
                  repair_read_found_pair:1 repair_latency_contention:1 \
                  repair_write_during_window:1 cam_full_unrepaired:1 march_host_write_locked:1 \
                  lock_hold_back_to_back:1 cancel_home_row_faulty:1 \
                  cancel_spare_uncorrectable:1 cancel_races_burst:1 soft_ue_no_rehome:1 \
                  spare_turns_faulty:1 restore_before_init:1 sweep_with_allocations:1 \
                  sweep_with_allocations:2 ue_in_ce_flood:1 \
                  model_single_meets_second:1 model_spare_failed_after_test:1 \
                  repair_random:1 repair_random:2 \
                  cancel_not_cancellable:1 reset_mid_repair:1 table_save_overlap:1 \
                  remap_alloc_ignored:1 repair_merged_reports:1 fault_set_collision:1 \
                  spare_retest_pacing:1 \
                  repair_detect_only:1

# Tests that fail on the design, each with its reason
TOP_KNOWN_FAIL :=

# ============================================================================
# Long runs outside CI
# ============================================================================

# $(call long_run_rule,DIR,SEED,TIMEOUT,ARGS): one result line for each test
# run into $(BUILD)/DIR, from the top-level testbench of make test
define long_run_rule
$$(BUILD)/$(1)/%.result: $$(BUILD)/test/top/built
	@mkdir -p $$(@D)
	@if [ ! -f $$(BUILD)/test/top/built ]; then \
	  echo "FAIL $$*: testbench did not build" > $$@; exit 0; \
	fi; \
	start=$$$$(date +%s); \
	timeout $(3) $$(call SIM_BINARY,$$(BUILD)/test/top/obj) +test=$$* +seed=$(2) \
	  $$(call sim_seed_args,$(2)) $(4) > $$(@D)/$$*.log 2>&1; \
	rc=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc -eq 124 ]; then \
	  echo "FAIL $$* seed=$(2): wall-clock time-out after $(3) s" > $$@; \
	elif [ $$$$rc -eq 0 ] && grep -q '^PASS ' $$(@D)/$$*.log; then \
	  echo "PASS $$* seed=$(2) seconds=$$$$seconds" > $$@; \
	else \
	  echo "FAIL $$* seed=$(2) seconds=$$$$seconds:$$$$(grep -m1 '^FAIL ' $$(@D)/$$*.log | sed 's/^FAIL [^:]*://')" > $$@; \
	fi
endef

-include dv/tb/march.mk
-include dv/tb/repair.mk
-include dv/tb/scrub.mk
-include dv/tb/events.mk
-include dv/tb/cover.mk
-include dv/tb/campaign.mk
