MODEL_TESTS += model-codec model-gen-codes

.PHONY: model-codec model-gen-codes
model-codec:
	$(PYTHON) dv/model/codec.py

model-gen-codes:
	$(PYTHON) dv/model/gen_codes.py --check
