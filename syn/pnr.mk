# PLACE AND ROUTE
# make pnr UNIT=<unit> runs one line of syn/pnr/units.txt through the OpenROAD flow, and make pnr
# with no UNIT runs every line in turn. Each run lands in build/pnr/<unit>.
PNR_TABLE := syn/pnr/units.txt
PNR_UNITS := $(shell awk '!/^\#/ && NF {print $$1}' $(PNR_TABLE))
PNR_ROOT := $(abspath $(BUILD)/pnr)
UNIT ?=
PNR_STEP ?= finish

pnr:
	@[[ -f $(FLOW_HOME)/Makefile ]] || { echo "pnr: no flow scripts in $(FLOW_HOME)"; exit 1; }
ifeq ($(UNIT),)
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit || status=1; \
	done; \
	python3 scripts/pnr_report.py --table $(PNR_TABLE) --runs $(PNR_ROOT) || status=1; \
	exit $$status
else
	@line="$$(awk -v unit=$(UNIT) '$$1 == unit' $(PNR_TABLE))"; \
	[[ -n "$$line" ]] || { echo "pnr: $(UNIT) is not in $(PNR_TABLE)"; exit 1; }; \
	set -- $$line; top=$$2; flist=$$3; utilization=$$4; shift 4; \
	dir=$(PNR_ROOT)/$(UNIT); rm -rf $$dir; mkdir -p $$dir/src $$dir/flow; \
	echo "$$*" > $$dir/params.txt; \
	python3 scripts/flist.py $$flist rtl/lib/synth.f > $$dir/sources.txt || exit 1; \
	while read -r file; do \
	  mkdir -p $$dir/src/$$(dirname $$file); cp $$file $$dir/src/$$file; echo $$dir/src/$$file; \
	done < $$dir/sources.txt > $$dir/files.txt; \
	python3 syn/pnr/boundary.py --top $$top --flist $$flist --params $$* > $$dir/boundary.txt \
	  || { echo "pnr: $(UNIT) port classes failed"; exit 1; }; \
	cp syn/config.mk $$dir/synth_config.mk; \
	cp syn/pnr/config.mk syn/pnr/constraints.sdc $$dir/; \
	cp syn/share_bank.tcl $$dir/; \
	echo "pnr: $(UNIT) ($$top $$*), log in $$dir/flow/flow.log"; \
	cd $$dir/flow && TMPDIR=/tmp TERM=xterm /usr/bin/time -v -o $$dir/flow/time.txt \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$$dir/config.mk PNR_DIR=$$dir PNR_UNIT=$(UNIT) \
	  PNR_TOP=$$top CORE_UTILIZATION=$$utilization $(PNR_STEP) > $$dir/flow/flow.log 2>&1 \
	  || { tail -n 30 $$dir/flow/flow.log; echo "pnr: $(UNIT) flow failed"; exit 1; }; \
	flow="make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$$dir/config.mk PNR_DIR=$$dir PNR_UNIT=$(UNIT) PNR_TOP=$$top"; \
	wc_libs="$$(cd $$dir/flow && $$flow --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	bc_libs="$$(cd $$dir/flow && $$flow --no-print-directory print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')"; \
	[[ -n "$$wc_libs" && -n "$$bc_libs" ]] || { echo "pnr: no corner libraries"; exit 1; }; \
	echo "pnr: $(UNIT) corner checks, log in $$dir/final.txt"; \
	PNR_RESULTS=$$dir/flow/results/asap7/$(UNIT)/base PNR_WC_LIBS="$$wc_libs" PNR_BC_LIBS="$$bc_libs" \
	  openroad -no_init -no_splash -exit syn/pnr/final_checks.tcl > $$dir/final.txt 2>&1 \
	  || { tail -n 30 $$dir/final.txt; echo "pnr: $(UNIT) corner checks failed"; exit 1; }
	@python3 scripts/pnr_report.py --table $(PNR_TABLE) --runs $(PNR_ROOT) --unit $(UNIT)
endif
