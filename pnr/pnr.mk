# layout of the design unit by unit, outside CI: make pnr, or make pnr-bhm_scrub

PNR_HOME := $(CURDIR)/pnr
PNR_CORES ?= 3

# every unit of rtl/ is in exactly one of these layouts
PNR_UNITS ?= bhm_scrub bhm_refresh bhm_temp_filter bhm_init bhm_power bhm_errlog bhm_regs \
  bhm_retention bhm_timing bhm_dlq bhm_host_port bhm_phy_port bhm_rob bhm_txq bhm_sched bhm_cbc

# units past 40,000 cells at the default sizes
PNR_REDUCED := NUM_BANKS=8 ROW_BITS=13 QUEUE_DEPTH=32
PNR_PARAMS_bhm_txq := $(PNR_REDUCED)
PNR_PARAMS_bhm_sched := $(PNR_REDUCED)
PNR_PARAMS_bhm_cbc := $(PNR_REDUCED)

PNR_MACROS_bhm_retention := fakeram7_2048x39
PNR_MACROS_bhm_host_port := fakeregfile_64x64
PNR_MACROS_bhm_rob := fakeregfile_128x64

.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))

# synthesis with stages, the flow from the netlist on, the report check, and
# the routed netlist proved against the RTL
pnr-%:
	@rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*/synth $(BUILD)/pnr/$*/results/asap7/$*/base $(BUILD)/pnr/$*/equiv/in
	$(call layout_synth_run,$*,$(CURDIR)/$(RTL_LIST),$(PNR_HOME)/bhm_unit.sdc,$(CURDIR)/$(BUILD)/pnr/$*/synth,$(PNR_PARAMS_$*),$(PNR_CORES)) \
	  > $(BUILD)/pnr/$*/synth/synth.log 2>&1 || { tail -n 20 $(BUILD)/pnr/$*/synth/synth.log; exit 1; }
	@cp $(BUILD)/pnr/$*/synth/$*.v $(BUILD)/pnr/$*/results/asap7/$*/base/1_2_yosys.v
	@cp $(PNR_HOME)/bhm_unit.sdc $(BUILD)/pnr/$*/results/asap7/$*/base/1_2_yosys.sdc
	cd $(BUILD)/pnr/$* && MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_HOME)/config.mk \
	  PNR_HOME=$(PNR_HOME) PNR_UNIT=$* PNR_NETLIST=$(CURDIR)/$(BUILD)/pnr/$*/synth/$*.v \
	  PNR_SDC=$(PNR_HOME)/bhm_unit.sdc PNR_MACROS="$(PNR_MACROS_$*)" \
	  NUM_CORES=$(PNR_CORES) $(layout_flow_vars) \
	  -o results/asap7/$*/base/1_2_yosys.v -o results/asap7/$*/base/1_2_yosys.sdc finish > flow.log 2>&1 \
	  || { tail -n 30 flow.log; exit 1; }
	set -o pipefail; python3 scripts/pnr_check.py $(BUILD)/pnr/$* $* | tee $(BUILD)/pnr/$*/check.txt
	$(MAKE) --no-print-directory pnr-equiv-$*

# the routed netlist of a finished layout proved against the RTL of its unit
pnr-equiv-%:
	@rm -rf $(BUILD)/pnr/$*/equiv
	@mkdir -p $(BUILD)/pnr/$*/equiv/in
	$(call layout_ref_run,$*,$(RTL_LIST),$(BUILD)/pnr/$*/equiv/in/ref.v,$(PNR_PARAMS_$*)) > $(BUILD)/pnr/$*/equiv/ref.log 2>&1
	@cp $(BUILD)/pnr/$*/results/asap7/$*/base/6_final.v $(BUILD)/pnr/$*/equiv/in/net.v
	@cp -r $(BUILD)/pnr/$*/synth/stages $(BUILD)/pnr/$*/equiv/in/stages
	$(call equiv_run,$(BUILD)/pnr/$*/equiv,$*) > $(BUILD)/pnr/$*/equiv/run.log 2>&1 \
	  || { tail -n 5 $(BUILD)/pnr/$*/equiv/run.log; exit 1; }
	@grep -h "Verdict" $(BUILD)/pnr/$*/equiv/run.log
