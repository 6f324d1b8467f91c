# ----------------------------------------------------------------------------
# campaign.mk : Poisson fault campaign under both repair policies
# ----------------------------------------------------------------------------

TOP_TB_CPP      += dv/tb/tests_campaign.cpp

# ============================================================================
# Campaign
# ============================================================================

# Four configurations, printed and not gated, outside CI. Run with
# make -j3 campaign. CAMPAIGN_CYCLES replaces the exposure of one March pass.
CAMPAIGN_TESTS   := campaign_ue_only_h10 campaign_spare_while_last_h10 \
                    campaign_ue_only_h11 campaign_spare_while_last_h11
CAMPAIGN_SEED    ?= 1
CAMPAIGN_TIMEOUT ?= 3600
CAMPAIGN_CYCLES  ?=
CAMPAIGN_DIR      = $(BUILD)/campaign
CAMPAIGN_LOGS     = $(addprefix $(CAMPAIGN_DIR)/,$(addsuffix .log,$(CAMPAIGN_TESTS)))

.PHONY: campaign

# One column per configuration, one row per figure
campaign: $(addprefix $(BUILD)/campaign/,$(addsuffix .result,$(CAMPAIGN_TESTS)))
	@grep -h '^CASE ' $(CAMPAIGN_LOGS) || true
	@grep -h -E '^campaign_[a-z_0-9]+: ' $(CAMPAIGN_LOGS) || true
	@awk '/^METRIC campaign_/ { \
	    split($$2, part, "_h1"); config = "h1" substr(part[2], 1, 1); \
	    policy = part[1]; sub(/^campaign_/, "", policy); column = policy "_" config; \
	    figure = substr(part[2], 3); \
	    if (!(column in seen)) { seen[column] = 1; columns[++width] = column } \
	    if (!(figure in known)) { known[figure] = 1; figures[++height] = figure } \
	    value[figure, column] = $$3 } \
	  END { \
	    printf "%-28s", "figure"; for (c = 1; c <= width; ++c) printf " %24s", columns[c]; printf "\n"; \
	    for (f = 1; f <= height; ++f) { \
	      printf "%-28s", figures[f]; \
	      for (c = 1; c <= width; ++c) { \
	        cell = ((figures[f], columns[c]) in value) ? value[figures[f], columns[c]] : "-"; \
	        printf " %24s", cell } \
	      printf "\n" } }' $(CAMPAIGN_LOGS) | tee $(CAMPAIGN_DIR)/table.txt
	@cat $^
	@! grep -q -v '^PASS' $^

$(eval $(call long_run_rule,campaign,$(CAMPAIGN_SEED),$(CAMPAIGN_TIMEOUT),$(if $(CAMPAIGN_CYCLES),+campaign_cycles=$(CAMPAIGN_CYCLES))))
