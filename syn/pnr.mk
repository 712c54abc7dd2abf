# PLACE AND ROUTE
# make pnr UNIT=<unit> runs one line of syn/pnr/units.txt through the OpenROAD flow, and make pnr
# with no UNIT runs every line in turn. Each run lands in build/pnr/<unit>.
PNR_TABLE := syn/pnr/units.txt
PNR_UNITS := $(shell awk '!/^\#/ && NF {print $$1}' $(PNR_TABLE))
PNR_ROOT := $(abspath $(BUILD)/pnr)
UNIT ?=
PNR_STEP ?= finish

.PHONY: pnr-checks gate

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
	set -- $$line; top=$$2; flist=$$3; utilization=$$4; blackboxes=$${5//,/ }; shift 5; \
	[[ $$blackboxes != - ]] || blackboxes=""; \
	dir=$(PNR_ROOT)/$(UNIT); rm -rf $$dir; mkdir -p $$dir/src $$dir/flow; \
	echo "$$*" > $$dir/params.txt; echo "$$blackboxes" > $$dir/blackboxes.txt; \
	tree="$$(git rev-parse --short=12 HEAD 2>/dev/null || echo unknown)"; \
	[[ -z "$$(git status --porcelain -- rtl syn 2>/dev/null)" ]] || tree="$$tree+changes"; \
	echo "$$tree" > $$dir/tree.txt; \
	python3 scripts/flist.py $$flist rtl/lib/synth.f > $$dir/sources.txt || exit 1; \
	while read -r file; do \
	  mkdir -p $$dir/src/$$(dirname $$file); cp $$file $$dir/src/$$file; echo $$dir/src/$$file; \
	done < $$dir/sources.txt > $$dir/files.txt; \
	python3 syn/pnr/boundary.py --top $$top --flist $$flist --params $$* --blackboxes $$blackboxes \
	  > $$dir/boundary.txt || { echo "pnr: $(UNIT) port classes failed"; exit 1; }; \
	cp syn/config.mk $$dir/synth_config.mk; \
	cp syn/pnr/config.mk syn/pnr/constraints.sdc syn/pnr/glue.tcl $$dir/; \
	cp syn/share_bank.tcl $$dir/; \
	echo "pnr: $(UNIT) ($$top $$*), log in $$dir/flow/flow.log"; \
	cd $$dir/flow && TMPDIR=/tmp TERM=xterm /usr/bin/time -v -o $$dir/flow/time.txt \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$$dir/config.mk PNR_DIR=$$dir PNR_UNIT=$(UNIT) \
	  PNR_TOP=$$top CORE_UTILIZATION=$$utilization $(PNR_STEP) > $$dir/flow/flow.log 2>&1 \
	  || { tail -n 30 $$dir/flow/flow.log; echo "pnr: $(UNIT) flow failed"; exit 1; }
	@$(MAKE) --no-print-directory pnr-checks UNIT=$(UNIT)
endif

# Both corners, the untimed registers and endpoints and the unrouted nets of a finished run, and its
# line of the report.
pnr-checks:
	@line="$$(awk -v unit=$(UNIT) '$$1 == unit' $(PNR_TABLE))"; \
	[[ -n "$$line" ]] || { echo "pnr: $(UNIT) is not in $(PNR_TABLE)"; exit 1; }; \
	set -- $$line; top=$$2; dir=$(PNR_ROOT)/$(UNIT); \
	flow="make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$$dir/config.mk PNR_DIR=$$dir PNR_UNIT=$(UNIT) PNR_TOP=$$top"; \
	wc_libs="$$(cd $$dir/flow && $$flow --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	bc_libs="$$(cd $$dir/flow && $$flow --no-print-directory print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')"; \
	[[ -n "$$wc_libs" && -n "$$bc_libs" ]] || { echo "pnr: no corner libraries"; exit 1; }; \
	echo "pnr: $(UNIT) corner checks, log in $$dir/final.txt"; \
	PNR_RESULTS=$$dir/flow/results/asap7/$(UNIT)/base PNR_BOUNDARY=$$dir/boundary.txt \
	  PNR_WC_LIBS="$$wc_libs" PNR_BC_LIBS="$$bc_libs" \
	  openroad -no_init -no_splash -exit syn/pnr/final_checks.tcl > $$dir/final.txt 2>&1 \
	  || { tail -n 30 $$dir/final.txt; echo "pnr: $(UNIT) corner checks failed"; exit 1; }
	@python3 scripts/pnr_report.py --table $(PNR_TABLE) --runs $(PNR_ROOT) --unit $(UNIT)

# GATE-LEVEL TEST
# make gate first proves the reset X check on a small unit (gate-unit): GATE_UNIT is synthesized
# through the same flow, its netlist must pass the check, and a copy of it with a planted X must
# fail it. It then synthesizes bt_l2 at GATE_SETS sets per bank (the netlist only, without the
# timing steps of make synth), runs the same check on one bank of that netlist (gate-bank), checks
# in Icarus that every control output of the block is known after reset from an all-X start, and
# runs GATE_TEST of dv/tests.txt in Verilator against the netlist. GATE_REUSE=1 keeps the
# netlists of the last run.
GATE_SETS ?= 16
GATE_TEST ?= top_flows_small
GATE_REUSE ?= 0
GATE_UNIT ?= bt_maint
GATE_UNIT_PARAMS ?= SETS_PER_BANK 16
GATE_DIR := $(abspath $(BUILD)/gate)
GATE_NETLIST := $(GATE_DIR)/synth/flow/results/asap7/bt_l2/base/1_2_yosys.v
GATE_UNIT_DIR := $(GATE_DIR)/unit/$(GATE_UNIT)
GATE_UNIT_NETLIST := $(GATE_UNIT_DIR)/synth/flow/results/asap7/$(GATE_UNIT)/base/1_2_yosys.v
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB_CELLS := $(foreach group,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 \
  SIMPLE_RVT_TT_201020,$(GATE_CELLS)/asap7sc7p5t_$(group).v)
# Icarus leaves out the specify blocks of the cell models. Every delay and timing-check limit in
# them is zero, and with them the compiler took more than 15.6 GB on the 16-set netlist.
GATE_ICARUS = iverilog -g2012 -gno-specify $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
  dv/ramsyn/macro_models.sv

.PHONY: gate-unit gate-unit-check gate-bank

gate-unit:
	@[[ -f $(FLOW_HOME)/Makefile ]] || { echo "gate: no flow scripts in $(FLOW_HOME)"; exit 1; }
	@if [[ $(GATE_REUSE) != 1 || ! -f $(GATE_UNIT_NETLIST) ]]; then \
	  $(MAKE) --no-print-directory synth-flow BUILD=$(GATE_UNIT_DIR) SYNTH_TOP=$(GATE_UNIT) \
	    SYNTH_PARAMS="$(GATE_UNIT_PARAMS)" || exit 1; \
	fi
	@$(MAKE) --no-print-directory gate-unit-check

# The check of one module of a netlist, GATE_UNIT of GATE_UNIT_NETLIST, in GATE_UNIT_DIR. Every
# port of GATE_UNIT_CLOCKS takes the one clock, and GATE_UNIT_SKIP names outputs that are data
# although their names end like a valid.
GATE_UNIT_CLOCKS ?= clk
GATE_UNIT_SKIP ?=

gate-unit-check:
	@[[ -f $(GATE_UNIT_NETLIST) ]] || { echo "gate: no netlist $(GATE_UNIT_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_UNIT_DIR)
	@echo "gate: reset X check of $(GATE_UNIT) in Icarus, log in $(GATE_UNIT_DIR)/sim.log"
	@python3 dv/gate/unit_x.py tb --netlist $(GATE_UNIT_NETLIST) --top $(GATE_UNIT) \
	  --clock $(GATE_UNIT_CLOCKS) $(if $(GATE_UNIT_SKIP),--skip '$(GATE_UNIT_SKIP)') --out $(GATE_UNIT_DIR)/tb.sv
	@/usr/bin/time -v -o $(GATE_UNIT_DIR)/build.time $(GATE_ICARUS) -s tb_gate_unit -o $(GATE_UNIT_DIR)/sim \
	  $(GATE_UNIT_DIR)/tb.sv $(GATE_UNIT_NETLIST) > $(GATE_UNIT_DIR)/build.log 2>&1 \
	  || { tail -n 20 $(GATE_UNIT_DIR)/build.log; echo "gate: Icarus build failed"; exit 1; }
	@/usr/bin/time -v -o $(GATE_UNIT_DIR)/sim.time vvp -n $(GATE_UNIT_DIR)/sim > $(GATE_UNIT_DIR)/sim.log 2>&1; \
	  rm -f $(GATE_UNIT_DIR)/sim; grep -E "^(FAIL|[0-9]+ control)" $(GATE_UNIT_DIR)/sim.log; \
	  grep -qx "TEST PASSED" $(GATE_UNIT_DIR)/sim.log || { echo "gate: X check of $(GATE_UNIT) failed"; exit 1; }
	@echo "gate: the same check on a copy with a planted X, log in $(GATE_UNIT_DIR)/planted.log"
	@python3 dv/gate/unit_x.py plant --netlist $(GATE_UNIT_NETLIST) --top $(GATE_UNIT) \
	  $(if $(GATE_UNIT_SKIP),--skip '$(GATE_UNIT_SKIP)') --out $(GATE_UNIT_DIR)/planted.v
	@$(GATE_ICARUS) -s tb_gate_unit -o $(GATE_UNIT_DIR)/planted $(GATE_UNIT_DIR)/tb.sv \
	  $(GATE_UNIT_DIR)/planted.v > $(GATE_UNIT_DIR)/planted_build.log 2>&1 \
	  || { tail -n 20 $(GATE_UNIT_DIR)/planted_build.log; echo "gate: Icarus build failed"; exit 1; }
	@vvp -n $(GATE_UNIT_DIR)/planted > $(GATE_UNIT_DIR)/planted.log 2>&1; \
	  rm -f $(GATE_UNIT_DIR)/planted $(GATE_UNIT_DIR)/planted.v; \
	  grep -m 1 "^FAIL" $(GATE_UNIT_DIR)/planted.log; grep -E "^[0-9]+ control" $(GATE_UNIT_DIR)/planted.log; \
	  grep -q "^FAIL" $(GATE_UNIT_DIR)/planted.log && grep -qx "TEST FAILED" $(GATE_UNIT_DIR)/planted.log \
	  || { echo "gate: the check missed the planted X"; exit 1; }

# One bank of the bt_l2 netlist through the same check, with its neighbours replaced by idle
# inputs. The Icarus build of a bank takes about 7.3 GB, where the whole block does not fit.
# The line-valid bits of the tag-read response are registered without reset and qualified by
# its valid, so they are not checked.
gate-bank:
	@[[ -f $(GATE_DIR)/netlist.v ]] || { echo "gate: no netlist, run make gate-netlist first"; exit 1; }
	@$(MAKE) --no-print-directory gate-unit-check GATE_UNIT=bt_bank GATE_UNIT_NETLIST=$(GATE_DIR)/netlist.v \
	  GATE_UNIT_DIR=$(GATE_DIR)/bank GATE_UNIT_CLOCKS=clk,clk_free GATE_UNIT_SKIP=tag_rsp_line_valid

# The netlist, the bank check, the X check and the netlist test can also be run on their own, in
# this order.
.PHONY: gate-netlist gate-x gate-test

gate: gate-unit
	@$(MAKE) --no-print-directory gate-netlist
	@$(MAKE) --no-print-directory gate-bank
	@$(MAKE) --no-print-directory gate-x
	@$(MAKE) --no-print-directory gate-test
	@echo "gate: passed"

gate-netlist:
	@[[ -f $(FLOW_HOME)/Makefile ]] || { echo "gate: no flow scripts in $(FLOW_HOME)"; exit 1; }
	@if [[ $(GATE_REUSE) != 1 || ! -f $(GATE_NETLIST) ]]; then \
	  $(MAKE) --no-print-directory synth-flow BUILD=$(BUILD)/gate SYNTH_SETS=$(GATE_SETS) || exit 1; \
	fi
	@[[ -f $(GATE_NETLIST) ]] || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@sed 's/^module bt_l2(/module bt_l2_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/netlist.v
	@grep -q '^module bt_l2_netlist(' $(GATE_DIR)/netlist.v || { echo "gate: no bt_l2 module in the netlist"; exit 1; }

# The Icarus compiler takes about 10 KB per cell (measured on unit netlists), so the X check
# refuses to start when the machine has less memory available than that. A compiler stopped by
# the kernel stalls every other job on the machine first.
GATE_STAT := $(GATE_DIR)/synth/flow/reports/asap7/bt_l2/base/synth_stat.txt

gate-x:
	@[[ -f $(GATE_DIR)/netlist.v ]] || { echo "gate: no netlist, run make gate-netlist first"; exit 1; }
	@cells=$$(awk '$$NF == "cells" {count = $$1} END {print count}' $(GATE_STAT) 2>/dev/null); \
	  [[ -n "$$cells" ]] || { echo "gate: no cell count in $(GATE_STAT)"; exit 1; }; \
	  need=$$((cells * 10 / 1024)); available=$$(awk '/^MemAvailable/ {print int($$2 / 1024)}' /proc/meminfo); \
	  echo "gate: $$cells cells, about $$need MB for the Icarus build, $$available MB available"; \
	  [[ $$available -ge $$need ]] || { echo "gate: not enough memory for the X check"; exit 1; }
	@rm -rf $(GATE_DIR)/x && mkdir -p $(GATE_DIR)/x
	@echo "gate: reset X check in Icarus, log in $(GATE_DIR)/x/sim.log"
	@/usr/bin/time -v -o $(GATE_DIR)/x/build.time $(GATE_ICARUS) -o $(GATE_DIR)/x/sim \
	  dv/gate/tb_gate_x.sv $(GATE_DIR)/netlist.v > $(GATE_DIR)/x/build.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/x/build.log; echo "gate: Icarus build failed"; exit 1; }
	@/usr/bin/time -v -o $(GATE_DIR)/x/sim.time vvp -n $(GATE_DIR)/x/sim > $(GATE_DIR)/x/sim.log 2>&1; \
	  grep -E "^(FAIL|l2_ready|[0-9]+ control)" $(GATE_DIR)/x/sim.log; \
	  grep -qx "TEST PASSED" $(GATE_DIR)/x/sim.log || { echo "gate: X check failed"; exit 1; }

# Verilator took about 20 KB per cell on unit netlists. Counting the four banks once, as one large
# module with four instances is expected to be built once, the test refuses to start on less memory.
gate-test:
	@[[ -f $(GATE_DIR)/netlist.v ]] || { echo "gate: no netlist, run make gate-netlist first"; exit 1; }
	@cells=$$(awk '$$NF == "cells" {count = $$1} END {print count}' $(GATE_STAT) 2>/dev/null); \
	  bank=$$(awk '/^=== bt_bank ===/ {found = 1} found && $$NF == "cells" {print $$1; exit}' $(GATE_STAT) 2>/dev/null); \
	  [[ -n "$$cells" && -n "$$bank" ]] || { echo "gate: no cell counts in $(GATE_STAT)"; exit 1; }; \
	  need=$$(((cells - 3 * bank) * 20 / 1024)); available=$$(awk '/^MemAvailable/ {print int($$2 / 1024)}' /proc/meminfo); \
	  echo "gate: $$((cells - 3 * bank)) distinct cells, about $$need MB for the Verilator build, $$available MB available"; \
	  [[ $$available -ge $$need ]] || { echo "gate: not enough memory for the netlist test"; exit 1; }
	@rm -rf $(GATE_DIR)/test && mkdir -p $(GATE_DIR)/test
	@line="$$(awk -v name=$(GATE_TEST) '$$1 == name' dv/tests.txt)"; \
	[[ -n "$$line" ]] || { echo "gate: $(GATE_TEST) is not in dv/tests.txt"; exit 1; }; \
	set -- $$line; shift 3; seed=1; plusargs=""; \
	for arg in "$$@"; do \
	  case $$arg in +verilator+seed+*) seed=$${arg#+verilator+seed+};; *) plusargs="$$plusargs $$arg";; esac; \
	done; \
	python3 scripts/flist.py dv/gate/tb_gate.f > $(GATE_DIR)/test/files.f || exit 1; \
	echo "gate: $(GATE_TEST) in Verilator, log in $(GATE_DIR)/test/sim.log"; \
	/usr/bin/time -v -o $(GATE_DIR)/test/verilator.time verilator --cc --exe --main --timing --assert \
	  -Wno-fatal -O3 --x-assign unique --x-initial unique --top-module tb_top --Mdir $(GATE_DIR)/test/obj \
	  -o sim +define+BT_TB_SETS_PER_BANK=$(GATE_SETS) +define+BT_GATE_SETS_PER_BANK=$(GATE_SETS) \
	  -f $(GATE_DIR)/test/files.f $(GATE_DIR)/netlist.v \
	  $(GATE_COMB_CELLS) > $(GATE_DIR)/test/build.log 2>&1 \
	  && /usr/bin/time -v -o $(GATE_DIR)/test/compile.time make -C $(GATE_DIR)/test/obj -f Vtb_top.mk \
	  -j $(JOBS) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1 >> $(GATE_DIR)/test/build.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/test/build.log; echo "gate: Verilator build failed"; exit 1; }; \
	/usr/bin/time -v -o $(GATE_DIR)/test/time.txt $(GATE_DIR)/test/obj/sim +verilator+rand+reset+2 \
	  +verilator+seed+$$seed $$plusargs > $(GATE_DIR)/test/sim.log 2>&1; status=$$?; \
	tail -n 5 $(GATE_DIR)/test/sim.log; \
	if [[ $$status != 0 ]] || ! grep -q "TEST PASSED" $(GATE_DIR)/test/sim.log \
	  || grep -qE "^%(Error|Fatal)|Assertion failed" $(GATE_DIR)/test/sim.log; then \
	  echo "gate: $(GATE_TEST) failed against the netlist"; exit 1; \
	fi
