# TOP-LEVEL TESTS
.PHONY: test-top accept-top

test-top:
	$(PYTHON) dv/tests/run_top.py --build $(BUILD)/top $(if $(TESTS),--tests $(TESTS))

accept-top:
	$(PYTHON) dv/tests/run_top.py --build $(BUILD)/top --accept $(if $(TESTS),--tests $(TESTS))
