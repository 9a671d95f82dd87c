# tier-2 models, target run and engine unit test
MODEL_TESTS += model-tlc-channel model-t2-reference

.PHONY: model-tlc-channel model-t2-reference
model-tlc-channel:
	$(PYTHON) dv/model/tlc_channel.py

model-t2-reference:
	$(PYTHON) dv/model/t2_reference.py

MODEL_TESTS += model-t2

.PHONY: model-t2
model-t2:
	$(PYTHON) dv/model/t2_model.py
