# proofs
# proof UNIT_TASK is task TASK of dv/formal/UNIT.sby, and mutant_equiv proves the waived
# mutants in FORMAL_EQUIV_MUTANTS equivalent to the design

# the longest first, so that they start at once
FORMAL_PROOFS := \
  rob_bmc \
  replay_two \
  sched_bmc \
  txq_bmc \
  replay_bmc \
  replay_cover \
  txq_cover \
  mutant_equiv \
  dlq_bmc \
  dlq_d8 \
  dlq_full \
  timing_b8 \
  bresp_d4 \
  wdb_d4 \
  fifo_d3 \
  fifo_d4 \
  fifo_d8 \
  rr_arb_n4 \
  rr_arb_n5 \
  rr_arb_n16 \
  age_matrix_n4 \
  age_matrix_n8

# a proof that runs longer than this fails
FORMAL_TIMEOUT ?= 900

FORMAL_DIR := $(BUILD)/formal

formal_task = $(lastword $(subst _, ,$(1)))
formal_unit = $(patsubst %_$(call formal_task,$(1)),%,$(1))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	  $(MAKE) -s -k -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS)); status=$$?; \
	  echo "formal: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	  exit $$status

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* dv/formal/$(call formal_unit,$*).sby \
	    $(call formal_task,$*) > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(FORMAL_DIR)/$*.log; then result=PASS; \
	  elif [ $$rc -eq 124 ]; then result=TIMEOUT; \
	  else result="FAIL (rc $$rc)"; fi; \
	  printf "%-8s %-24s %4d s\n" "$$result" "$*" $$seconds; \
	  if [ "$$result" != PASS ]; then grep -E "failed assertion|ERROR|error:" $(FORMAL_DIR)/$*.log | head -n 5; exit 1; fi

# waived mutants that are equivalent to the design
FORMAL_EQUIV_MUTANTS := 61

formal-mutant_equiv:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); status=0; \
	  for id in $(FORMAL_EQUIV_MUTANTS); do \
	    timeout $(FORMAL_TIMEOUT) python3 dv/formal/mutant_equiv.py --id $$id \
	      --build $(FORMAL_DIR)/mutant_equiv >> $(FORMAL_DIR)/mutant_equiv.log 2>&1 || status=1; \
	  done; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	  printf "%-8s %-24s %4d s\n" "$$result" mutant_equiv $$seconds; \
	  if [ $$status -ne 0 ]; then cat $(FORMAL_DIR)/mutant_equiv.log; exit 1; fi
