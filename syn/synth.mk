# SYNTHESIS
# The flow runs on copies of the sources in build/synth, so nothing lands in the tree.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_TOP ?= bt_l2
SYNTH_DIR := $(abspath $(BUILD)/synth)
SYNTH_FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_DIR)/config.mk SYNTH_DIR=$(SYNTH_DIR) \
  SYNTH_TOP=$(SYNTH_TOP)

synth:
	@$(MAKE) --no-print-directory synth-flow
	@$(MAKE) --no-print-directory synth-timing

# Yosys through the flow scripts, writing the netlist and synth_stat.txt
synth-flow:
	@[[ -f $(FLOW_HOME)/Makefile ]] || { echo "synth: no flow scripts in $(FLOW_HOME)"; exit 1; }
	@rm -rf $(SYNTH_DIR)/src $(SYNTH_DIR)/flow $(SYNTH_DIR)/sta
	@mkdir -p $(SYNTH_DIR)/src $(SYNTH_DIR)/flow $(SYNTH_DIR)/sta
	@python3 scripts/flist.py rtl/bt_l2.f rtl/lib/synth.f > $(SYNTH_DIR)/sources.txt
	@while read -r file; do \
	  mkdir -p $(SYNTH_DIR)/src/$$(dirname $$file); cp $$file $(SYNTH_DIR)/src/$$file; \
	  echo $(SYNTH_DIR)/src/$$file; \
	done < $(SYNTH_DIR)/sources.txt > $(SYNTH_DIR)/files.txt
	@cp syn/config.mk syn/share_bank.tcl syn/constraints.sdc $(SYNTH_DIR)/
	@echo "synth: flow synthesis, log in $(SYNTH_DIR)/flow/synth.log"
	@cd $(SYNTH_DIR)/flow && TMPDIR=/tmp TERM=xterm /usr/bin/time -v -o $(SYNTH_DIR)/flow/time.txt \
	  $(SYNTH_FLOW) synth > $(SYNTH_DIR)/flow/synth.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/flow/synth.log; echo "synth: flow failed"; exit 1; }

# Timing of the netlist that synth-flow left: OpenSTA at both corners as synthesized, then
# OpenROAD after repair_design, then the report. It can be run again on its own.
flow_value = $$($(SYNTH_FLOW) --no-print-directory print-$(1) | sed -n 's/^$(1): //p')

synth-timing:
	@netlist=$(SYNTH_DIR)/flow/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v; \
	  [[ -f $$netlist ]] || { echo "synth: no netlist $$netlist, run make synth-flow first"; exit 1; }
	@rm -rf $(SYNTH_DIR)/sta && mkdir -p $(SYNTH_DIR)/sta
	@cp syn/constraints.sdc syn/sta.tcl syn/buffered.tcl $(SYNTH_DIR)/
	@cd $(SYNTH_DIR)/flow && \
	  wc_libs="$(call flow_value,WC_LIB_FILES)" && bc_libs="$(call flow_value,BC_LIB_FILES)" && \
	  lefs="$(call flow_value,TECH_LEF) $(call flow_value,SC_LEF) $(call flow_value,ADDITIONAL_LEFS)" && \
	  dont_use="$(call flow_value,DONT_USE_CELLS)" && rc_file="$(call flow_value,PLATFORM_DIR)/setRC.tcl" && \
	  netlist=$(SYNTH_DIR)/flow/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v && \
	  [[ -n "$$wc_libs" && -n "$$bc_libs" && -n "$$lefs" && -f "$$rc_file" ]] \
	    || { echo "synth: the flow gave no corner libraries, LEFs or RC file"; exit 1; }; \
	  for check in setup hold; do \
	    libs="$$wc_libs"; [[ $$check == setup ]] || libs="$$bc_libs"; \
	    echo "synth: $$check timing, log in $(SYNTH_DIR)/sta/$$check.log"; \
	    TOP=$(SYNTH_TOP) NETLIST=$$netlist REPORT_DIR=$(SYNTH_DIR)/sta \
	    SDC_FILE=$(SYNTH_DIR)/constraints.sdc LIBS="$$libs" CHECK=$$check \
	    /usr/bin/time -v -o $(SYNTH_DIR)/sta/$$check.time sta -no_splash -exit $(SYNTH_DIR)/sta.tcl \
	    > $(SYNTH_DIR)/sta/$$check.log 2>&1 \
	    || { tail -n 30 $(SYNTH_DIR)/sta/$$check.log; echo "synth: $$check timing failed"; exit 1; }; \
	  done; \
	  echo "synth: buffered timing, log in $(SYNTH_DIR)/sta/buffered.log"; \
	  TOP=$(SYNTH_TOP) NETLIST=$$netlist REPORT_DIR=$(SYNTH_DIR)/sta SDC_FILE=$(SYNTH_DIR)/constraints.sdc \
	  LEFS="$$lefs" WC_LIBS="$$wc_libs" BC_LIBS="$$bc_libs" DONT_USE="$$dont_use" RC_FILE=$$rc_file \
	  /usr/bin/time -v -o $(SYNTH_DIR)/sta/buffered.time openroad -no_init -no_splash -exit $(SYNTH_DIR)/buffered.tcl \
	  > $(SYNTH_DIR)/sta/buffered.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/sta/buffered.log; echo "synth: buffered timing failed"; exit 1; }
	@python3 scripts/synth_report.py --top $(SYNTH_TOP) \
	  --stat $(SYNTH_DIR)/flow/reports/asap7/$(SYNTH_TOP)/base/synth_stat.txt \
	  --sta $(SYNTH_DIR)/sta --time $(SYNTH_DIR)/flow/time.txt | tee $(SYNTH_DIR)/report.txt
