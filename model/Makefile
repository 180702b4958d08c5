# ============================================================================
# Makefile : rumur protocol models
# ============================================================================

BUILD       ?= ../build/model
RUMUR       ?= rumur
CC          ?= cc
CFLAGS      ?= -O2 -mcx16
THREADS     ?= 2
TIME_LIMIT  ?= 300

MODELS      := replay handshake tx_rply owner
RUMUR_FLAGS := --threads $(THREADS) --deadlock-detection stuck --quiet

# Variants that must fail: name, model, constant, value
VARIANTS    := handshake_no_silence handshake_old_resume handshake_round_restarts_tmo \
               owner_any_reset owner_reordered

variant_model_handshake_no_silence := handshake
variant_const_handshake_no_silence := SILENT
variant_value_handshake_no_silence := false

variant_model_handshake_old_resume := handshake
variant_const_handshake_old_resume := FOLLOW_ROUND
variant_value_handshake_old_resume := false

variant_model_handshake_round_restarts_tmo := handshake
variant_const_handshake_round_restarts_tmo := WHOLE_BOUND
variant_value_handshake_round_restarts_tmo := false

variant_model_owner_any_reset := owner
variant_const_owner_any_reset := OWNER_RESET
variant_value_owner_any_reset := false

variant_model_owner_reordered := owner
variant_const_owner_reordered := IN_ORDER
variant_value_owner_reordered := false

.PHONY: all run models variants check-tools clean

all: run

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------

check-tools:
	@command -v $(RUMUR) >/dev/null 2>&1 || \
	  { echo "error: $(RUMUR) not found (install the Debian package rumur)" >&2; exit 1; }
	@command -v $(CC) >/dev/null 2>&1 || \
	  { echo "error: C compiler $(CC) not found" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Verifiers
# ----------------------------------------------------------------------------

$(BUILD)/%: %.m | check-tools
	@mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/$*.c $<
	$(CC) $(CFLAGS) -o $@ $(BUILD)/$*.c -lpthread

$(BUILD)/variant_%.m: | check-tools
	@mkdir -p $(BUILD)
	sed 's/^\(  *$(variant_const_$*) *: *\)[a-z]*;/\1$(variant_value_$*);/' \
	  $(variant_model_$*).m > $@
	@grep -q '^ *$(variant_const_$*) *: *$(variant_value_$*);' $@ || \
	  { echo "error: constant $(variant_const_$*) not found" >&2; exit 1; }

$(BUILD)/variant_%: $(BUILD)/variant_%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

run: models variants

# A model passes only when the verifier exits 0 and reports no error.
models: $(addprefix $(BUILD)/,$(MODELS))
	@status=0; \
	for model in $(MODELS); do \
	  start=$$(date +%s); \
	  timeout $(TIME_LIMIT) $(BUILD)/$$model > $(BUILD)/$$model.log 2>&1; \
	  code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(BUILD)/$$model.log | tail -n 1); \
	  if [ $$code -eq 0 ] && grep -q 'No error found' $(BUILD)/$$model.log; then \
	    printf '%-10s pass  %-40s %4d s\n' $$model "$$states" $$seconds; \
	  else \
	    [ $$code -eq 124 ] && echo "$$model: time limit of $(TIME_LIMIT) s reached"; \
	    printf '%-10s FAIL  %-40s %4d s (exit %d, log %s)\n' $$model "$$states" $$seconds $$code $(BUILD)/$$model.log; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# A variant passes only when the verifier finishes and reports an error.
variants: $(addprefix $(BUILD)/variant_,$(VARIANTS))
	@status=0; \
	for variant in $(VARIANTS); do \
	  timeout $(TIME_LIMIT) $(BUILD)/variant_$$variant > $(BUILD)/variant_$$variant.log 2>&1; \
	  code=$$?; \
	  if [ $$code -ne 0 ] && [ $$code -ne 124 ] && grep -q 'error(s) found' $(BUILD)/variant_$$variant.log; then \
	    reason=$$(grep -m 1 -E 'Assertion failed|invariant .* failed|liveness property .* violated|deadlock' \
	      $(BUILD)/variant_$$variant.log | sed 's/^[[:space:]]*//'); \
	    printf '%-22s counterexample found: %s\n' $$variant "$$reason"; \
	  else \
	    printf '%-22s FAIL  no counterexample (exit %d, log %s)\n' $$variant $$code $(BUILD)/variant_$$variant.log; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
