# Layout sign-off check on hand-made report sets

.PHONY: test-pnr-check

test-pnr-check:
	@echo "test: layout sign-off check on hand-made report sets"
	$(PYTHON) dv/tests/test_pnr_check.py --out $(BUILD_DIR)/pnr_check

TESTS += test-pnr-check
