# ----------------------------------------------------------------------------
# model.mk : build and check the Murphi protocol models
# ----------------------------------------------------------------------------

# ============================================================================
# Settings
# ============================================================================

MODEL_DIR      ?= build/model
MODEL_SRC      := dv/model
MODEL_RUMUR    ?= rumur
MODEL_CC       ?= gcc
MODEL_CFLAGS   := -O2 -mcx16
MODEL_TIMEOUT  := 300

# Unpacked states take more memory and about half the time per state.
MODEL_RUMUR_FLAGS := --quiet --deadlock-detection stuck --pack-state off

# The seen-state set is allocated whole up front. Growing it stops every
# thread, and on a loaded machine that stretched a one-minute run past five.
MODEL_SET_SIZE ?= 1073741824

# ============================================================================
# Cases
# ============================================================================

# Each case is a model with some options overridden. A case with an expected
# message must fail with it, which replays a counterexample of a rule the
# specification replaced. Those run on one thread so that the trace is the
# shortest one.
MODEL_CASES := own pipe pipe_writes pipe_pair pipe_pair_scrub pipe_chain pipe_pair_chain \
               own_raw own_element own_cancel own_rehome own_restore \
               pipe_held pipe_close pipe_pair_rmw pipe_chain_held pipe_chain_wait pipe_chain_bank \
               pipe_pair_chain_order pipe_pair_chain_late pipe_pair_chain_late_order

# Cases that fail on the settled rules, each with its reason. They are
# reported and do not fail the target.
MODEL_KNOWN_FAIL :=

model_own_SRC               := hf_ownership.m

model_own_raw_SRC           := hf_ownership.m
model_own_raw_SET           := MIGRATE_UE_RULE=0
model_own_raw_EXPECT        := maintenance degraded a word

model_own_element_SRC       := hf_ownership.m
model_own_element_SET       := MIGRATE_UE_RULE=1
model_own_element_EXPECT    := no silent data error

model_own_cancel_SRC        := hf_ownership.m
model_own_cancel_SET        := CANCEL_KEEPS_UE=false
model_own_cancel_EXPECT     := no silent data error

model_own_rehome_SRC        := hf_ownership.m
model_own_rehome_SET        := REHOME_PROVEN_ONLY=false
model_own_rehome_EXPECT     := spare without a faulty cell retired

model_own_restore_SRC       := hf_ownership.m
model_own_restore_SET       := RESTORE_CORRECTED=false
model_own_restore_EXPECT    := maintenance degraded a word

# The pipeline model runs one kind of maintenance work at a time, because
# all of them together run far past five minutes.
model_pipe_SRC              := hf_bank_pipe.m

model_pipe_writes_SRC       := hf_bank_pipe.m
model_pipe_writes_SET       := SCRUB_SLOTS=0 HOST_WRITES=2

model_pipe_pair_SRC         := hf_bank_pipe.m
model_pipe_pair_SET         := PAIRS=1 SCRUB_SLOTS=0 HOST_WRITES=2

model_pipe_pair_scrub_SRC   := hf_bank_pipe.m
model_pipe_pair_scrub_SET   := PASS_ELEMENTS=0 PAIRS=1

# The repair chain keeps the plain 2-cycle gap, with no allowance for a
# partial write in the gap.
model_pipe_chain_SRC        := hf_bank_pipe.m
model_pipe_chain_SET        := PASS_ELEMENTS=0 CHAINS=1 SCRUB_SLOTS=0 HOST_WRITES=2 RMW_GAP=0

model_pipe_pair_chain_SRC   := hf_bank_pipe.m
model_pipe_pair_chain_SET   := PASS_ELEMENTS=0 PAIRS=1 CHAINS=1 SCRUB_SLOTS=0 HOST_WRITES=1

model_pipe_held_SRC         := hf_bank_pipe.m
model_pipe_held_SET         := HELD_FIRST=false READ_AT_CLOSE=false SCRUB_SLOTS=0
model_pipe_held_EXPECT      := held on a locked word

model_pipe_close_SRC        := hf_bank_pipe.m
model_pipe_close_SET        := READ_AT_CLOSE=false PASS_ELEMENTS=0 PAIRS=1 SCRUB_SLOTS=0
model_pipe_close_EXPECT     := host write held on a locked word

model_pipe_pair_rmw_SRC     := hf_bank_pipe.m
model_pipe_pair_rmw_SET     := RMW_GAP=0 PASS_ELEMENTS=0 PAIRS=1 SCRUB_SLOTS=0
model_pipe_pair_rmw_EXPECT  := chain gap exceeded

model_pipe_chain_held_SRC    := hf_bank_pipe.m
model_pipe_chain_held_SET    := CHAIN_BEHIND_HELD=false PASS_ELEMENTS=0 PAIRS=1 SCRUB_SLOTS=0
model_pipe_chain_held_EXPECT := host write held on a locked word

model_pipe_chain_wait_SRC    := hf_bank_pipe.m
model_pipe_chain_wait_SET    := CHAIN_TAKES_LOCK=false PASS_ELEMENTS=0 PAIRS=1 SCRUB_SLOTS=0 HOST_WRITES=0
model_pipe_chain_wait_EXPECT := chain gap exceeded

model_pipe_chain_bank_SRC    := hf_bank_pipe.m
model_pipe_chain_bank_SET    := CHAIN_KEEPS_BANK=false PASS_ELEMENTS=0 PAIRS=1
model_pipe_chain_bank_EXPECT := a chain continued after another sequence

# A pair and a repair chain of one bank started in any order, as before
# diagnosis served them in the order it found them.
model_pipe_pair_chain_order_SRC    := hf_bank_pipe.m
model_pipe_pair_chain_order_SET    := DIAG_ORDER=false PASS_ELEMENTS=0 PAIRS=1 CHAINS=1 SCRUB_SLOTS=0 HOST_WRITES=0
model_pipe_pair_chain_order_EXPECT := repair start waited too long

# An older entry that turns multi-fault after a younger pair has started,
# and the same as before a repair waited for every running pair of its bank
# (protocol models, case 15).
model_pipe_pair_chain_late_SRC    := hf_bank_pipe.m
model_pipe_pair_chain_late_SET    := LATE_MULTI=true PASS_ELEMENTS=0 PAIRS=1 CHAINS=1 SCRUB_SLOTS=0 HOST_WRITES=1

model_pipe_pair_chain_late_order_SRC    := hf_bank_pipe.m
model_pipe_pair_chain_late_order_SET    := REPAIR_AFTER_PAIR=false LATE_MULTI=true PASS_ELEMENTS=0 PAIRS=1 CHAINS=1 SCRUB_SLOTS=0 HOST_WRITES=0
model_pipe_pair_chain_late_order_EXPECT := repair start waited too long

model_option = -e 's/^\(  $(word 1,$(subst =, ,$(1))) *:\) [^;]*;/\1 $(word 2,$(subst =, ,$(1)));/'

MODEL_RESULTS := $(foreach c,$(MODEL_CASES),$(MODEL_DIR)/$(c).result)

# ============================================================================
# Targets
# ============================================================================

.PHONY: model model-results model-tools

# Every case runs, so that each model's time is printed, and the target fails
# afterwards if any case failed.
model: | model-tools
	@rc=0; $(MAKE) --no-print-directory -k model-results || rc=1; \
	echo "---- protocol models"; \
	for c in $(MODEL_CASES); do \
	  if [ -f $(MODEL_DIR)/$$c.result ]; then cat $(MODEL_DIR)/$$c.result; \
	  elif [ -f $(MODEL_DIR)/$$c.fail ]; then cat $(MODEL_DIR)/$$c.fail; \
	  else echo "FAIL model $$c: no result"; rc=1; fi; \
	done; \
	exit $$rc

model-results: $(MODEL_RESULTS)

model-tools:
	@command -v $(MODEL_RUMUR) > /dev/null || { echo "FAIL model: $(MODEL_RUMUR) not found (apt package rumur)"; exit 1; }
	@command -v $(MODEL_CC) > /dev/null || { echo "FAIL model: $(MODEL_CC) not found"; exit 1; }

# A known failure that shows its expected message is reported as KNOWN, and
# one that passes as FIXED, which fails the target until the list is updated.
$(MODEL_DIR)/%.result: $(MODEL_SRC)/hf_ownership.m $(MODEL_SRC)/hf_bank_pipe.m dv/model/model.mk | model-tools
	@mkdir -p $(MODEL_DIR)
	@rm -f $@ $(MODEL_DIR)/$*.fail
	@sed -e '' $(foreach s,$(model_$*_SET),$(call model_option,$(s))) $(MODEL_SRC)/$(model_$*_SRC) > $(MODEL_DIR)/$*.m
	@$(foreach s,$(model_$*_SET),grep -q '^  $(word 1,$(subst =, ,$(s))) *: $(word 2,$(subst =, ,$(s)));' $(MODEL_DIR)/$*.m || { echo "FAIL model $*: option $(s) not applied" | tee $(MODEL_DIR)/$*.fail; exit 1; };)
	@$(MODEL_RUMUR) $(MODEL_RUMUR_FLAGS) --set-capacity $(MODEL_SET_SIZE) $(if $(model_$*_EXPECT),--threads 1) -o $(MODEL_DIR)/$*.c $(MODEL_DIR)/$*.m \
	  || { echo "FAIL model $*: the model did not translate" | tee $(MODEL_DIR)/$*.fail; exit 1; }
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread \
	  || { echo "FAIL model $*: the checker did not compile" | tee $(MODEL_DIR)/$*.fail; exit 1; }
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(MODEL_DIR)/$*.log | tail -n 1); \
	expect='$(model_$*_EXPECT)'; \
	known='$(filter $*,$(MODEL_KNOWN_FAIL))'; \
	if [ $$rc -eq 124 ]; then \
	  echo "FAIL model $*: ran past $(MODEL_TIMEOUT) s seconds=$$seconds" | tee $(MODEL_DIR)/$*.fail; exit 1; \
	elif [ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$*.log; then \
	  if [ -n "$$known" ]; then \
	    echo "FIXED model $*: passes, remove it from MODEL_KNOWN_FAIL seconds=$$seconds" | tee $(MODEL_DIR)/$*.fail; exit 1; \
	  elif [ -n "$$expect" ]; then \
	    echo "FAIL model $*: no counterexample \"$$expect\" seconds=$$seconds" | tee $(MODEL_DIR)/$*.fail; exit 1; \
	  fi; \
	  echo "PASS model $* states=$$states seconds=$$seconds" | tee $@; \
	elif [ -n "$$expect" ] && [ $$rc -ne 0 ] && grep -q "$$expect" $(MODEL_DIR)/$*.log; then \
	  if [ -n "$$known" ]; then \
	    echo "KNOWN model $* fails \"$$expect\" states=$$states seconds=$$seconds" | tee $@; \
	  else \
	    echo "PASS model $* counterexample \"$$expect\" states=$$states seconds=$$seconds" | tee $@; \
	  fi; \
	else \
	  echo "FAIL model $*: see $(MODEL_DIR)/$*.log seconds=$$seconds" | tee $(MODEL_DIR)/$*.fail; \
	  grep -m 3 'failed\|error\|deadlock\|not hit' $(MODEL_DIR)/$*.log; exit 1; \
	fi
