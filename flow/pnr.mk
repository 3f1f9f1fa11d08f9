# Release sign-off, outside the per-landing CI: the stock OpenROAD flow on IHP SG13G2 with
# flow/config.mk, the routed-layout check (flow/check_pnr.tcl), the gate-level test of the
# synthesized and the final netlist in Icarus with the IHP cell models, and the glitch test of
# the final netlist with its SDF delays (flow/write_sdf.tcl, tb/gate/tb_gate_sdf.sv).
# Needs FLOW_HOME (OpenROAD-flow-scripts' flow directory) and PDK_ROOT in the environment.

PNR_WORK ?= $(abspath $(BUILD)/pnr)
PNR_CORES ?= $(or $(NPROC),2)
# The flow's own target: empty for the whole flow, or a stage such as synth.
PNR_TARGET ?=
PNR_STAGE = ihp-sg13g2/vestige_clamp/base
PNR_RESULTS = $(PNR_WORK)/results/$(PNR_STAGE)
PNR_LOGS = $(PNR_WORK)/logs/$(PNR_STAGE)
# The flow runs in a clean make environment: this Makefile's flags are not the flow's.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/flow/config.mk PROJECT_ROOT=$(CURDIR) WORK_HOME=$(PNR_WORK) \
  NUM_CORES=$(PNR_CORES)
GATE_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_BUILD ?= $(abspath $(BUILD)/pnr)/gate
# 1_2_yosys.v is the synthesized netlist; 6_final.v is the routed one with its clock tree,
# buffers and resized cells.
GATE_NETLISTS := 1_2_yosys 6_final
GATE_TESTS := reset_from_x top_sequence
# The flow writes no SDF of its own: flow/write_sdf.tcl writes one per corner from the final
# database and its parasitics.
SDF_CORNERS := slow fast

.PHONY: pnr pnr-tools pnr-flow pnr-check pnr-gate pnr-sdf

pnr: pnr-tools
	@$(MAKE) pnr-flow
	@status=0; \
	for step in pnr-check pnr-gate pnr-sdf; do $(MAKE) $$step || status=1; done; \
	if [ $$status = 0 ]; then echo "PNR-PASS"; else echo "PNR-FAIL"; fi; \
	exit $$status

pnr-tools:
	@status=0; \
	for var in FLOW_HOME PDK_ROOT; do \
	  if [ -z "$${!var:-}" ]; then echo "PNR-FAIL $$var is not set"; status=1; fi; \
	done; \
	for tool in iverilog vvp; do \
	  command -v $$tool > /dev/null || { echo "PNR-FAIL $$tool not found"; status=1; }; \
	done; \
	exit $$status

pnr-flow: pnr-tools
	@mkdir -p $(PNR_WORK)
	@echo "PNR flow running, log $(PNR_WORK)/flow.log"
	@$(PNR_FLOW) $(PNR_TARGET) > $(PNR_WORK)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_WORK)/flow.log; echo "PNR-FAIL flow, see $(PNR_WORK)/flow.log"; exit 1; }

pnr-check: pnr-tools
	@rm -f $(PNR_LOGS)/check_pnr.log
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/flow/check_pnr.tcl RUN_LOG_NAME_STEM=check_pnr \
	  > /dev/null 2>&1 || true
	@grep -E '^(TARGET|PNR-CHECK|Startpoint|Endpoint|Warning|Error)|slack' \
	  $(PNR_LOGS)/check_pnr.log || { echo "PNR-FAIL check printed nothing"; exit 1; }
	@grep -q '^PNR-CHECK-PASS' $(PNR_LOGS)/check_pnr.log

# Each netlist is compiled with the cell models and run per test; a run passes on exit code 0,
# its own PASS line and no FAIL text. Icarus' "sorry: ifnone" notes on the models' specify
# blocks are expected under -gno-specify and are not errors.
pnr-gate: pnr-tools
	@mkdir -p $(GATE_BUILD)
	@status=0; \
	for netlist in $(GATE_NETLISTS); do \
	  stem=$(GATE_BUILD)/$$netlist; \
	  if [ ! -f $(PNR_RESULTS)/$$netlist.v ]; then \
	    echo "PNR-FAIL gate $$netlist: no $(PNR_RESULTS)/$$netlist.v"; status=1; continue; fi; \
	  if ! iverilog -g2012 -gno-specify -s tb_gate -o $$stem.vvp $(GATE_CELLS)/sg13g2_udp.v \
	      $(GATE_CELLS)/sg13g2_stdcell.v $(PNR_RESULTS)/$$netlist.v tb/gate/tb_gate.sv \
	      > $$stem.build.log 2>&1; then \
	    grep -v 'sorry: ifnone' $$stem.build.log | tail -n 10; \
	    echo "PNR-FAIL gate $$netlist: did not compile"; status=1; continue; fi; \
	  for test in $(GATE_TESTS); do \
	    log=$$stem.$$test.log; rc=0; \
	    vvp -n $$stem.vvp +TEST=$$test > $$log 2>&1 || rc=$$?; \
	    if [ $$rc = 0 ] && grep -q "^PASS tb_gate.$$test" $$log && ! grep -q FAIL $$log; then \
	      echo "TARGET pnr_gate_$${netlist}_$$test $$(grep -m1 '^PASS' $$log)"; \
	    else \
	      echo "TARGET pnr_gate_$${netlist}_$$test FAIL $$(grep -m1 -E 'FAIL|rror' $$log)"; \
	      status=1; fi; \
	  done; \
	done; \
	exit $$status

# The routed netlist (6_final_sdf.v, written with the SDF from the final database) with the SDF
# delays of each corner, compiled with the cells' specify blocks and wire delays (no -gno-specify;
# Icarus ignores the timing checks, which the layout check times instead). A run passes on exit
# code 0, its PASS line, a TARGET line with zero runts, no FAIL text and no error or warning
# from the SDF annotation.
pnr-sdf: pnr-tools
	@mkdir -p $(GATE_BUILD)
	@rm -f $(PNR_LOGS)/write_sdf.log
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/flow/write_sdf.tcl RUN_LOG_NAME_STEM=write_sdf \
	  > /dev/null 2>&1 || true
	@grep -E '^SDF-' $(PNR_LOGS)/write_sdf.log || { echo "PNR-FAIL sdf: write_sdf printed nothing"; exit 1; }
	@status=0; stem=$(GATE_BUILD)/6_final_sdf; \
	if ! grep -q '^SDF-WRITTEN netlist ' $(PNR_LOGS)/write_sdf.log; then \
	  echo "PNR-FAIL sdf: no netlist written"; exit 1; fi; \
	if ! iverilog -g2012 -gspecify -ginterconnect -s tb_gate_sdf -o $$stem.vvp \
	    $(GATE_CELLS)/sg13g2_udp.v $(GATE_CELLS)/sg13g2_stdcell.v $(PNR_RESULTS)/6_final_sdf.v \
	    tb/gate/tb_gate_sdf.sv > $$stem.build.log 2>&1; then \
	  grep -v -e 'sorry: ifnone' -e 'Timing checks are not supported' $$stem.build.log | tail -n 10; \
	  echo "PNR-FAIL sdf: did not compile"; exit 1; fi; \
	for corner in $(SDF_CORNERS); do \
	  sdf=$(PNR_RESULTS)/6_final_$$corner.sdf; log=$$stem.$$corner.log; rc=0; \
	  if ! grep -q "^SDF-WRITTEN $$corner " $(PNR_LOGS)/write_sdf.log || [ ! -s $$sdf ]; then \
	    echo "TARGET pnr_sdf_$$corner FAIL no SDF for corner $$corner"; status=1; continue; fi; \
	  vvp -n $$stem.vvp +SDF=$$sdf > $$log 2>&1 || rc=$$?; \
	  grep -E '^(RUNT|TRANSITION|INFO)' $$log | sed "s/^/$$corner: /"; \
	  if [ $$rc = 0 ] && grep -q '^PASS tb_gate_sdf.glitch' $$log \
	      && grep -q '^TARGET pnr_sdf_runts count=0 ' $$log && ! grep -q FAIL $$log \
	      && ! grep -Eqi 'error|sdf warning' $$log; then \
	    echo "TARGET pnr_sdf_$$corner $$(grep -m1 '^TARGET' $$log | cut -d' ' -f3-) PASS"; \
	  else \
	    echo "TARGET pnr_sdf_$$corner FAIL $$(grep -a -m1 -Ei 'FAIL|error|sdf warning' $$log)"; \
	    status=1; fi; \
	done; \
	exit $$status
