# simulator, synthesis and elaboration commands; the Makefile calls these only

SIM_TOOL  := poppy
SYN_TOOL  := gatesyn

# Each run builds and simulates on its own thread, because the parallel runs of make test
# already fill the cores. With one build thread beside it, 23 top-level rows run eight at a
# time took half as much CPU time again. The scheduler's testbench keeps the build thread,
# which took 10 to 45 % off the CPU time of its runs.
SIM_THREADS = $(if $(filter tb_sched,$(SIM_TOP)),--build-threads 1,--build-threads 0)

# with SIM_FIRST_ERROR set, a run ends at its first error, which is all a mutant run needs
SIM_STOP = $(if $(SIM_FIRST_ERROR),--stop-after-errors 1)

# $(call sim_run,FILE_LISTS,TOP,SEED,EXTRA) compiles and runs one test, exit 1 on $error
sim_run = $(SIM_TOOL) sim $(SIM_THREADS) $(SIM_STOP) -I include --timescale 1ns/1ps $(1) --top $(2) --seed $(3) $(4)

# $(call sim_compile,FILE_LISTS,TOP,EXTRA) compiles one test without running it
sim_compile = $(SIM_TOOL) elab -I include --timescale 1ns/1ps $(1) --top $(2) $(filter -G%,$(3))

# random two-state start of the design under test
sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# $(call elab_run,FILE_LIST,TOP,TRUSTED) reads the whole design and refuses latches, loops, undriven and multiply driven nets
elab_run = $(SYN_TOOL) lint --top $(2) --rules chip --no-latches --check-all -I include $(foreach f,$(3),--ours $(f)) -f $(1)


# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR,PARAMS) at the slow corner, worst paths in the log
synth_run = $(SYN_TOOL) $(CURDIR)/tools/synth.tcl $(1) $(2) $(3) $(4) "$(5)" $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS := $(foreach g,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(g))
ASAP7_MACRO_LIBS := $(foreach m,fakeregfile_128x64 fakeregfile_64x64 fakeram7_2048x39,$(ASAP7_LIB_DIR)/$(m).lib)

check_tools = for t in $(SIM_TOOL) $(SYN_TOOL); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# layout of one unit: synthesis with stages for the equivalence checker, the
# reference it proves against, and the place-and-route tool under the flow

PNR_TOOL := laypnr
EQV_TOOL := eqcheck

# $(call layout_synth_run,TOP,FILE_LIST,SDC,OUT_DIR,PARAMS,THREADS)
layout_synth_run = $(SYN_TOOL) $(CURDIR)/tools/synth_layout.tcl $(1) $(2) $(3) $(4) "$(5)" $(6) \
  $(or $(layout_synth_effort_$(1)),medium) $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)

# the scheduler's pick misses the clock at medium effort, and high gains
# about 80 ps of it in the synthesis estimate
layout_synth_effort_bhm_sched := high

# $(call layout_ref_run,TOP,FILE_LIST,OUT_FILE,PARAMS)
layout_ref_run = $(SYN_TOOL) ref --top $(1) -I include -D SYNTHESIS=1 $(foreach p,$(4),-G $(p)) \
  $(foreach l,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS),--lib $(l)) -o $(3) -f $(2)

# the flow runs the place-and-route tool in place of OpenROAD
layout_flow_vars = OPENROAD_EXE=$(shell command -v $(PNR_TOOL))

# $(call equiv_run,WORK_DIR,TOP) proves WORK_DIR/in/net.v against WORK_DIR/in/ref.v
equiv_run = EQUIV_THREADS=$(PNR_CORES) bash $(CURDIR)/tools/equiv.sh $(1) $(2) $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)

# $(call gate_sim_run,FILES,TOP,SEED,EXTRA) runs a netlist from unknown values, without specify paths
gate_sim_run = $(SIM_TOOL) sim -I include --timescale 1ns/1ps -nospecify -D GATE_NETLIST $(1) --top $(2) --seed $(3) $(4)
