# vc_rail_seq timing sign-off fragment: the stock OpenROAD flow on IHP SG13G2 with
# flow/rail_seq/config.mk to the routed layout, then flow/rail_seq/report_timing.tcl at the
# synthesized, placed, clock-tree and routed stages (both corners). Needs FLOW_HOME, PDK_ROOT.

RS_WORK ?= $(abspath $(BUILD)/pnr_rail_seq)
RS_CORES ?= 2
RS_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/flow/rail_seq/config.mk PROJECT_ROOT=$(CURDIR) WORK_HOME=$(RS_WORK) \
  NUM_CORES=$(RS_CORES)
RS_STAGES := 1_synth 3_place 4_cts 6_final

.PHONY: timing-rail_seq

timing-rail_seq:
	@for var in FLOW_HOME PDK_ROOT; do \
	  if [ -z "$${!var:-}" ]; then echo "TIMING-FAIL $$var is not set"; exit 1; fi; done
	@mkdir -p $(RS_WORK)
	@$(RS_FLOW) finish > $(RS_WORK)/flow.log 2>&1 || \
	  { tail -n 30 $(RS_WORK)/flow.log; echo "TIMING-FAIL flow, see $(RS_WORK)/flow.log"; exit 1; }
	@status=0; \
	for stage in $(RS_STAGES); do \
	  log=$(RS_WORK)/timing_$$stage.log; \
	  $(RS_FLOW) run RUN_SCRIPT=$(CURDIR)/flow/rail_seq/report_timing.tcl \
	    RUN_LOG_NAME_STEM=timing_$$stage TIMING_STAGE=$$stage > $$log 2>&1 || status=1; \
	  grep -E '^(TARGET|TIMING|INFO)' $$log || { echo "TIMING-FAIL $$stage printed nothing"; status=1; }; \
	  grep -q "^TIMING-PASS $$stage" $$log || status=1; \
	done; \
	exit $$status
