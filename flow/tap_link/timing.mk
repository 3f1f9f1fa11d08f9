# vc_tap_link timing sign-off fragment: the stock OpenROAD flow on IHP SG13G2 with
# flow/tap_link/config.mk to the routed layout, then flow/tap_link/report_timing.tcl at the
# synthesized, placed, clock-tree and routed stages (both corners). Needs FLOW_HOME, PDK_ROOT.

TL_WORK ?= $(abspath $(BUILD)/pnr_tap_link)
TL_CORES ?= 2
TL_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/flow/tap_link/config.mk PROJECT_ROOT=$(CURDIR) WORK_HOME=$(TL_WORK) \
  NUM_CORES=$(TL_CORES)
TL_STAGES := 1_synth 3_place 4_cts 6_final

.PHONY: timing-tap_link

timing-tap_link:
	@for var in FLOW_HOME PDK_ROOT; do \
	  if [ -z "$${!var:-}" ]; then echo "TIMING-FAIL $$var is not set"; exit 1; fi; done
	@mkdir -p $(TL_WORK)
	@$(TL_FLOW) finish > $(TL_WORK)/flow.log 2>&1 || \
	  { tail -n 30 $(TL_WORK)/flow.log; echo "TIMING-FAIL flow, see $(TL_WORK)/flow.log"; exit 1; }
	@status=0; \
	for stage in $(TL_STAGES); do \
	  log=$(TL_WORK)/timing_$$stage.log; \
	  $(TL_FLOW) run RUN_SCRIPT=$(CURDIR)/flow/tap_link/report_timing.tcl \
	    RUN_LOG_NAME_STEM=timing_$$stage TIMING_STAGE=$$stage > $$log 2>&1 || status=1; \
	  grep -E '^(TARGET|TIMING|INFO)' $$log || { echo "TIMING-FAIL $$stage printed nothing"; status=1; }; \
	  grep -q "^TIMING-PASS $$stage" $$log || status=1; \
	done; \
	exit $$status
