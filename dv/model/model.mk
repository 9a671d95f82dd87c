MODEL_TESTS += model-codec model-gen-codes

.PHONY: model-codec model-gen-codes
model-codec:
	$(PYTHON) dv/model/codec.py

model-gen-codes:
	$(PYTHON) dv/model/gen_codes.py --check

MODEL_TESTS += model-t1-tables

.PHONY: model-t1-tables
model-t1-tables:
	$(PYTHON) dv/model/t1_gen_tables.py --check

MODEL_TESTS += model-read

.PHONY: model-read
model-read:
	$(PYTHON) dv/model/read_model_test.py

MODEL_TESTS += model-ladder-cases

.PHONY: model-ladder-cases
model-ladder-cases:
	$(PYTHON) dv/model/gen_ladder_cases.py --check

# soft-rung trace of the tracker run's drifted upper pages, kept out of make test
.PHONY: soft-trace
soft-trace:
	$(PYTHON) dv/model/soft_trace.py
