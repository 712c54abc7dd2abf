# FORMAL PROOFS
# Every proof of dv/formal/proofs.tsv runs with SymbiYosys, two at a time. formal-faults plants
# the faults of dv/formal/faults.tsv in copies of the units and expects each proof to fail.
FORMAL_JOBS ?= 2

.PHONY: formal-faults

formal:
	@mkdir -p $(BUILD)/formal
	@python3 dv/formal/run.py --build $(abspath $(BUILD)/formal) --jobs $(FORMAL_JOBS) $(PROOFS)

formal-faults:
	@mkdir -p $(BUILD)/formal
	@python3 dv/formal/run.py --faults --build $(abspath $(BUILD)/formal) --jobs $(FORMAL_JOBS) \
	  $(PROOFS)
