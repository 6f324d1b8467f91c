# ----------------------------------------------------------------------------
# formal.mk : proofs of the remap CAM, the bank races and arbitration
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

FORMAL_DIR     ?= $(BUILD)/formal
FORMAL_SRC     := dv/formal
FORMAL_TIMEOUT ?= 600

# The cover task of the remap control reaches its re-home only at step 37,
# which takes yices about 600 s of processor time alone and more on a busy
# machine, so it gets a budget of its own.
FORMAL_TIMEOUT_remap_ctl_cover ?= 1500

# ============================================================================
# Proofs
# ============================================================================

# Each job is a .sby file and one of its tasks. Proof tasks must end PASS by
# induction or PDR, and cover tasks must reach every cover statement.
FORMAL_JOBS := remap_ctl:cover remap_cam:prove remap_cam:cover remap_ctl:prove \
               bank_race:safety bank_race:progress bank_race:cover bank_arb:hold bank_arb:gap \
               bank_arb:repair bank_arb:chain bank_arb:cover

formal_sby  = $(word 1,$(subst :, ,$(1)))
formal_task = $(word 2,$(subst :, ,$(1)))
formal_name = $(call formal_sby,$(1))_$(call formal_task,$(1))

FORMAL_RESULTS := $(foreach job,$(FORMAL_JOBS),$(FORMAL_DIR)/$(call formal_name,$(job)).result)

# Any status other than PASS fails the target, an undecided proof included.
# Each process may take FORMAL_TIMEOUT seconds of processor time, or the
# job's own FORMAL_TIMEOUT_<job>, and the job four times as long on the wall
# clock.
define formal_rule
$(FORMAL_DIR)/$(call formal_name,$(1)).result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $$@ $(FORMAL_DIR)/$(call formal_name,$(1))
	@echo "formal $(call formal_name,$(1))"
	@start=$$$$(date +%s); \
	( $$(call run_limited,$(or $(FORMAL_TIMEOUT_$(call formal_name,$(1))),$(FORMAL_TIMEOUT))) $(FORMAL_SBY) -f $(FORMAL_SRC)/$(call formal_sby,$(1)).sby \
	  -d $(FORMAL_DIR)/$(call formal_name,$(1)) $(call formal_task,$(1)) ) \
	  > $(FORMAL_DIR)/$(call formal_name,$(1)).log 2>&1; \
	rc=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	status=$$$$(cut -d ' ' -f 1 $(FORMAL_DIR)/$(call formal_name,$(1))/status 2>/dev/null); \
	if [ $$$$rc -eq 124 ]; then status="TIMEOUT"; fi; \
	if [ $$$$rc -ne 0 ] || [ "$$$$status" != PASS ]; then \
	  echo "FAIL formal $(call formal_name,$(1)): $$$${status:-no status}, see $(FORMAL_DIR)/$(call formal_name,$(1)).log"; \
	  grep -E 'failed assertion|unreached cover|ERROR' $(FORMAL_DIR)/$(call formal_name,$(1)).log | head -n 5; \
	  exit 1; \
	fi; \
	echo "PASS formal $(call formal_name,$(1)) seconds=$$$$seconds" > $$@
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rule,$(job))))

# ============================================================================
# Planted faults
# ============================================================================

# Each fault is one edit of a copy of the arbiter, with the proof task that
# must not pass on it and the bounded search of the bounds alone that must
# fail. This runs by hand, outside CI.
PLANTED_FAULTS := late_claim close_unheld chain_unclaimed take_when_full refill_behind_path

planted_late_claim         := s/{NumMntSrc{!seq_late}}/{NumMntSrc{1\x27b1}}/
planted_close_unheld       := s/close_held\[i\] = chain_close\[i\] \&\& host_wr_valid_i \&\& wr_lock_hit;/close_held[i] = 1\x27b0;/
planted_chain_unclaimed    := s/assign claim_chain = claim \& chain_req;/assign claim_chain = claim \& chain_req \& owner;/
planted_take_when_full     := s/take_full\[i\] = takes_lock\[i\] \&\& wif_full_i;/take_full[i] = takes_lock[i] \&\& wr_same_row[i] \&\& host_wr_partial_i \&\& wif_full_i;/
planted_refill_behind_path := s/!(path_offered \&\& !wr_waiter_q);/1\x27b1;/

proof_late_claim           := hold
proof_close_unheld         := hold
proof_chain_unclaimed      := gap
proof_take_when_full       := chain
proof_refill_behind_path   := repair
search_late_claim          := search
search_close_unheld        := search
search_chain_unclaimed     := gap_search
search_take_when_full      := chain_search
search_refill_behind_path  := repair_search
planted_no_held_entry      := s/ \&\& !(lock_valid_q \&\& wif_last_free_i \&\& !wr_waiter_q)//

define planted_rule
.PHONY: formal-planted-$(1)
formal-planted-$(1): formal-tools
	@rm -rf $(FORMAL_DIR)/planted/$(1)
	@mkdir -p $(FORMAL_DIR)/planted/$(1)/rtl/bank $(FORMAL_DIR)/planted/$(1)/rtl/pkg \
	  $(FORMAL_DIR)/planted/$(1)/rtl/include $(FORMAL_DIR)/planted/$(1)/dv/formal
	@cp rtl/include/hf_assert.svh $(FORMAL_DIR)/planted/$(1)/rtl/include/
	@cp rtl/pkg/hf_pkg.sv $(FORMAL_DIR)/planted/$(1)/rtl/pkg/
	@cp rtl/bank/hf_bank_wif.sv $(FORMAL_DIR)/planted/$(1)/rtl/bank/
	@cp $(FORMAL_SRC)/bank_arb.sby $(FORMAL_SRC)/hf_bank_arb_fv.sv $(FORMAL_DIR)/planted/$(1)/dv/formal/
	@sed -e "$$(planted_$(1))" rtl/bank/hf_bank_arb.sv > $(FORMAL_DIR)/planted/$(1)/rtl/bank/hf_bank_arb.sv
	@! cmp -s rtl/bank/hf_bank_arb.sv $(FORMAL_DIR)/planted/$(1)/rtl/bank/hf_bank_arb.sv || \
	  { echo "FAIL planted $(1): the edit did not apply"; exit 1; }
	@cd $(FORMAL_DIR)/planted/$(1) && \
	  timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f dv/formal/bank_arb.sby -d proof $(proof_$(1)) > proof.log 2>&1; \
	  status=$$$$(cut -d ' ' -f 1 proof/status 2>/dev/null); \
	  if [ "$$$$status" = PASS ]; then echo "FAIL planted $(1): the $(proof_$(1)) proof passes"; exit 1; fi; \
	  timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f dv/formal/bank_arb.sby -d search $(search_$(1)) > search.log 2>&1; \
	  status=$$$$(cut -d ' ' -f 1 search/status 2>/dev/null); \
	  if [ "$$$$status" != FAIL ]; then echo "FAIL planted $(1): the search finds no violation"; exit 1; fi; \
	  echo "PASS planted $(1): $(proof_$(1)) proof fails, search fails:"; \
	  grep -h 'failed assertion' proof.log search.log | sed 's/.*summary: *//'
endef

$(foreach fault,$(PLANTED_FAULTS),$(eval $(call planted_rule,$(fault))))

# ============================================================================
# Targets
# ============================================================================

.PHONY: formal formal-tools formal-planted

formal-planted: $(addprefix formal-planted-,$(PLANTED_FAULTS))

# The tool check runs inside the recipe, so that the proofs start at once
# when formal is the first goal of a make -j with other goals.
formal:
	@$(MAKE) --no-print-directory formal-tools
	@$(MAKE) --no-print-directory -k $(FORMAL_RESULTS); status=$$?; \
	cat $(FORMAL_RESULTS) 2>/dev/null; \
	passed=$$(cat $(FORMAL_RESULTS) 2>/dev/null | wc -l); \
	echo "$$passed of $(words $(FORMAL_JOBS)) formal jobs passed"; \
	test $$status -eq 0 && test $$passed -eq $(words $(FORMAL_JOBS))
	@echo "=== make formal passed"

formal-tools:
	@test -n "$(FORMAL_SBY)" && command -v $(FORMAL_SBY) > /dev/null || { echo "FAIL formal: proof tool '$(FORMAL_SBY)' not found"; exit 1; }
