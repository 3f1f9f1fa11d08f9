# Formal proofs: one SymbiYosys proof per unit (formal/<unit>.sby: k-induction with yices or
# boolector, or PDR), results under build/formal/.
# The target fails on any failed, errored, timed-out or undecided property.
BUILD ?= build
SBY ?= sby
FORMAL_UNITS := vc_tap_fsm vc_tpc vc_engine vc_rstgen vc_bus_sync
FORMAL_DIR := $(abspath $(BUILD)/formal)

.PHONY: formal
formal:
	@for tool in $(SBY) yosys yosys-smtbmc yices-smt2 boolector yosys-abc python3; do \
	  command -v $$tool > /dev/null || { echo "FORMAL-FAIL: $$tool not found"; exit 1; }; \
	done
	@mkdir -p $(FORMAL_DIR)
	@for unit in $(FORMAL_UNITS); do \
	  (cd formal && $(SBY) -f -d $(FORMAL_DIR)/$$unit $$unit.sby > $(FORMAL_DIR)/$$unit.log 2>&1) \
	    || true; \
	done
	@python3 formal/proof_report.py $(FORMAL_DIR) $(FORMAL_UNITS)
