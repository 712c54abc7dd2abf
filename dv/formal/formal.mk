# FORMAL PROOFS
formal:
	@echo "formal: this flow is not set up yet"
	@exit 1
