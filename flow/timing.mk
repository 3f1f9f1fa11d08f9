# Timing runs of the companion blocks: the stock OpenROAD flow on IHP SG13G2 with
# flow/<name>/config.mk up to the block's last stage, then flow/<name>/report_timing.tcl at each
# reported stage (both corners); a stage passes on its TIMING-PASS line. Needs FLOW_HOME, PDK_ROOT.

TIMING_BLOCKS := $(patsubst flow/%/config.mk,%,$(wildcard flow/*/config.mk))
TIMING_CORES ?= 2
# The flow target each block is taken to, and the stages whose timing is reported and judged.
TIMING_END_tap_link := finish
TIMING_STAGES_tap_link := 1_synth 3_place 4_cts 6_final
TIMING_END_rail_seq := cts
TIMING_STAGES_rail_seq := 1_synth 3_place 4_cts
TIMING_END_mbist := cts
TIMING_STAGES_mbist := 4_cts
timing_work = $(abspath $(BUILD)/timing_$(1))
timing_flow = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/flow/$(1)/config.mk PROJECT_ROOT=$(CURDIR) \
  WORK_HOME=$(call timing_work,$(1)) NUM_CORES=$(TIMING_CORES)

.PHONY: $(addprefix timing-,$(TIMING_BLOCKS))

$(addprefix timing-,$(TIMING_BLOCKS)): timing-%:
	@for var in FLOW_HOME PDK_ROOT; do \
	  if [ -z "$${!var:-}" ]; then echo "TIMING-FAIL $$var is not set"; exit 1; fi; done
	@mkdir -p $(call timing_work,$*)
	@$(call timing_flow,$*) $(TIMING_END_$*) > $(call timing_work,$*)/flow.log 2>&1 || \
	  { tail -n 30 $(call timing_work,$*)/flow.log; \
	    echo "TIMING-FAIL flow, see $(call timing_work,$*)/flow.log"; exit 1; }
	@status=0; \
	for stage in $(TIMING_STAGES_$*); do \
	  log=$(call timing_work,$*)/timing_$$stage.log; \
	  $(call timing_flow,$*) run RUN_SCRIPT=$(CURDIR)/flow/$*/report_timing.tcl \
	    RUN_LOG_NAME_STEM=timing_$$stage TIMING_STAGE=$$stage > $$log 2>&1 || status=1; \
	  grep -E '^(TARGET|TIMING|INFO|CELLS)' $$log || { echo "TIMING-FAIL $$stage printed nothing"; status=1; }; \
	  grep -q "^TIMING-PASS $$stage" $$log || status=1; \
	done; \
	exit $$status
