# equivalence proofs of surviving mutant rows, each on the module that holds the row's line
MUTANT_PROVE = $(PYTHON) dv/mutants/prove_equivalent.py --root $(BUILD)/proofs \
  dv/mutants/mutants.tsv

.PHONY: mutant-proofs mutant-proof-31 mutant-proof-49 mutant-proof-65 mutant-proof-76 \
  mutant-proof-95 mutant-proof-110 mutant-proof-111 mutant-proof-124 mutant-proof-125

# these take seconds, so they run with the unit tests
UNIT_TESTS += mutant-proof-49 mutant-proof-65 mutant-proof-76

# The extra loop step of rows 49 and 76 indexes past an array, which slang rejects unless told to
# warn.
mutant-proof-49:
	$(MUTANT_PROVE) 49 --top cel_log_stats --build large --slang=-Wno-error=index-oob
	$(MUTANT_PROVE) 49 --top cel_log_stats --build small --slang=-Wno-error=index-oob

mutant-proof-76:
	$(MUTANT_PROVE) 76 --top cel_secded_enc --build large --slang=-Wno-error=index-oob
	$(MUTANT_PROVE) 76 --top cel_secded_enc --build small --slang=-Wno-error=index-oob

# Row 65 changes a field that the sequencer stores and no later step reads, so the step's two
# versions are compared on states that differ in that field wherever it is stale. The sequencer
# around the step is then cut at its children and flip-flops, and its two copies must pass such
# states between the step, the state and hold tables and the two bypass words, equal elsewhere.
MUTANT_CUT_65 := --top cel_recovery_seq --method cut \
  --harness dv/mutants/cel_seq_hold_relation_pkg.sv \
  --relate u_step.o_state:state u_step.i_state:state bypass_state_r.q:state_pair bypass_state_r.d:state_pair \
  u_state_ram.o_rdata:state u_state_ram.i_wdata:state u_hold_ram.o_rdata:hold \
  u_hold_ram.i_wdata:hold

mutant-proof-65:
	$(MUTANT_PROVE) 65 --top cel_seq_step --build large --method relational \
	  --harness dv/formal/cel_seq_step_hold_proof.sv
	$(MUTANT_PROVE) 65 --top cel_seq_step --build small --method relational \
	  --harness dv/formal/cel_seq_step_hold_proof.sv
	$(MUTANT_PROVE) 65 --build large $(MUTANT_CUT_65)
	$(MUTANT_PROVE) 65 --build small $(MUTANT_CUT_65)

# Row 95 moves the threshold index of a leading one at bit 1 to a table entry that holds the
# same magnitude. Yosys reads the table as a ROM, which the equiv method does not take, so ABC
# compares the whole bank.
mutant-proof-95:
	$(MUTANT_PROVE) 95 --top cel_t1_lfsr_bank --build large --method sec
	$(MUTANT_PROVE) 95 --top cel_t1_lfsr_bank --build small --method sec

# Tier 2's pass 1 is too wide for equiv_simple, so its miter goes to ABC. This takes about 8 and 3
# minutes for the two builds and stays out of the unit tests.
mutant-proof-31:
	$(MUTANT_PROVE) 31 --top cel_t2_pass1 --build large --method sec
	$(MUTANT_PROVE) 31 --top cel_t2_pass1 --build small --method sec

mutant-proofs: mutant-proof-31 mutant-proof-49 mutant-proof-65 mutant-proof-76 mutant-proof-95 \
  mutant-proof-110 mutant-proof-111 mutant-proof-124 mutant-proof-125

# Rows 110, 124 and 125 change only a valid output that the tier-2 engine and its edge FIFO leave
# unconnected, so each version is cut at its children and flip-flops and compared with that
# output free, and the parents are shown to give equal outputs whatever the child drives there.
T2_BANK_VALIDS := $(foreach s,0 1,$(foreach m,app store hard,'g_bank[$(s)].u_$(m).o_valid:free'))

mutant-proof-110:
	$(MUTANT_PROVE) 110 --top cel_t2_pass1 --build large --method cut \
	  --relate row_valid_r.q:free row_valid_r.d:free o_row_valid.q:free \
	  o_row_valid.d:free o_row_valid:free
	$(MUTANT_PROVE) 110 --top cel_t2_pass1 --build small --method cut \
	  --relate row_valid_r.q:free row_valid_r.d:free o_row_valid.q:free \
	  o_row_valid.d:free o_row_valid:free
	$(MUTANT_PROVE) 110 --top cel_t2_engine --build large --method cut \
	  --relate u_pass1.o_row_valid:free
	$(MUTANT_PROVE) 110 --top cel_t2_engine --build small --method cut \
	  --relate u_pass1.o_row_valid:free

T2_PART_VALIDS := $(foreach p,0 1 2 3,'g_part[$(p)].u_part.o_valid:free')
T2_FIFO_VALIDS := 'g_slot[0].u_ram.o_valid:free' 'g_slot[1].u_ram.o_valid:free'

# the parents of the tier-2 RAMs, which leave every valid output of their RAMs open
mutant-t2-valids-%:
	$(MUTANT_PROVE) $* --top cel_t2_engine --build large --method cut --relate $(T2_BANK_VALIDS)
	$(MUTANT_PROVE) $* --top cel_t2_engine --build small --method cut --relate $(T2_BANK_VALIDS)
	$(MUTANT_PROVE) $* --top cel_t2_edge_fifo --build large --method cut --relate $(T2_FIFO_VALIDS)
	$(MUTANT_PROVE) $* --top cel_t2_edge_fifo --build small --method cut --relate $(T2_FIFO_VALIDS)

mutant-proof-124: mutant-t2-valids-124
	$(MUTANT_PROVE) 124 --top cel_t2_ecc_ram --build large --method cut --relate o_valid:free
	$(MUTANT_PROVE) 124 --top cel_t2_ecc_ram --build small --method cut --relate o_valid:free

# row 125 reaches the same valid output through the parts of the RAM
mutant-proof-125: mutant-t2-valids-125
	$(MUTANT_PROVE) 125 --top cel_t2_ram_part --build large --method cut --relate o_valid:free
	$(MUTANT_PROVE) 125 --top cel_t2_ram_part --build small --method cut --relate o_valid:free
	$(MUTANT_PROVE) 125 --top cel_t2_ecc_ram --build large --method cut \
	  --relate $(T2_PART_VALIDS) o_valid:free
	$(MUTANT_PROVE) 125 --top cel_t2_ecc_ram --build small --method cut \
	  --relate $(T2_PART_VALIDS) o_valid:free

# Row 111 picks the same value on a tie of the two magnitudes. Pass 1 cut at its flip-flops is
# compared whole by ABC, which takes about 1.5 and 4 CPU minutes for the two builds.
mutant-proof-111:
	$(MUTANT_PROVE) 111 --top cel_t2_pass1 --build large --method cut
	$(MUTANT_PROVE) 111 --top cel_t2_pass1 --build small --method cut
