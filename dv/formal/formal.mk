# proofs
# proof UNIT_TASK is task TASK of dv/formal/UNIT.sby

# the longest first, so that they start at once
FORMAL_PROOFS := \
  rob_bmc \
  sched_bmc \
  replay_bmc \
  replay_cover \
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
FORMAL_TIMEOUT ?= 360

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
