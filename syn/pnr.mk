# PLACE AND ROUTE
pnr:
	@echo "pnr: this flow is not set up yet"
	@exit 1
