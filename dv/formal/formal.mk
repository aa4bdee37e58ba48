# formal proofs and their assertion testbenches

FORMAL_JOBS ?= 4

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)
