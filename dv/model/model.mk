# =============================================================================
# model.mk : reference model self-test
# =============================================================================

UNIT_TESTS += model-selftest

model-selftest:
	$(PYTHON) dv/model/selftest.py
