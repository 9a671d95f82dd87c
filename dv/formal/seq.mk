# proofs of the slot allocators, the channel credit count and the job table's done bit
# Each runs SymbiYosys on its .sby file and passes only on the engine's PASS. Any other verdict,
# a time-out or a crash fails, and the engine's summary lines are printed either way.
SEQ_PROOFS := seq-recovery fb-slots chan-credits job-done
SEQ_PROOF_LIMIT := 600

PROVE_TARGETS += $(addprefix prove-,$(SEQ_PROOFS))

.PHONY: $(addprefix prove-,$(SEQ_PROOFS))

$(addprefix prove-,$(SEQ_PROOFS)): prove-%:
	@mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	timeout $(SEQ_PROOF_LIMIT) sby -f dv/formal/$(subst -,_,$*).sby -d $(BUILD)/formal/$* \
	  > $(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	verdict=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$*.log | tail -1); \
	grep -E 'summary: (engine_|successful|failed|counterexample)' $(BUILD)/formal/$*.log | \
	  sed 's/^.*summary: /  /'; \
	if [ $$rc -eq 0 ] && [ "$$verdict" = PASS ]; then \
	  echo "PASS: prove-$*: $$verdict, $$(sed -n 's/.*summary: \(successful proof .*\)\.$$/\1/p' \
	    $(BUILD)/formal/$*.log | tail -1), depth $$(sed -n 's/^depth //p' \
	    dv/formal/$(subst -,_,$*).sby) ($$secs s)"; \
	else \
	  echo "FAIL: prove-$*: $${verdict:-no verdict}, exit $$rc, see $(BUILD)/formal/$*.log ($$secs s)"; \
	  exit 1; \
	fi
