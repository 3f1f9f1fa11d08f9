# vestige-clamp build: lint, simulation tests, elaboration check, coverage;
# formal, mutants and pnr come from their folders' fragments. Every product
# goes under build/. Benches are found through their tests.list files.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD := build
TOP := vestige_clamp
NPROC := $(shell nproc 2>/dev/null || echo 2)
# Benches build side by side, each with its own Verilator jobs.
TB_JOBS ?= $(shell echo $$(( $(NPROC) > 2 ? $(NPROC) / 2 : 1 )))
VL_JOBS ?= 2
RUN_JOBS ?= $(NPROC)
# A bench build that hangs fails after this many seconds instead of holding CI.
BUILD_TIMEOUT ?= 1800

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_LINT ?= verible-verilog-lint

RTL_FILELIST := rtl/files.f
# Every RTL source of every block: a bench rebuilds when any of them changes.
RTL_SRCS := $(shell find rtl -type f -name '*.sv' 2>/dev/null | sort)
# Companion blocks: rtl/<name>/files.f names everything block vc_<name> needs
# (the common primitives of rtl/common/ included); tb/<name>/ holds its benches,
# whose files.f lists are complete. rtl/common/ is no block of its own.
COMPANIONS := $(filter-out common,$(patsubst rtl/%/files.f,%,$(wildcard rtl/*/files.f)))
BLOCKS := $(TOP) $(addprefix vc_,$(COMPANIONS))
filelist_of = $(if $(filter $(TOP),$(1)),$(RTL_FILELIST),rtl/$(patsubst vc_%,%,$(1))/files.f)
waivers_of = $(if $(filter $(TOP),$(1)),$(LINT_WAIVERS),$(wildcard rtl/$(patsubst vc_%,%,$(1))/lint_waivers.vlt))
CHECKERS := $(sort $(wildcard tb/checkers/*.sv))
TB_SRCS := $(shell find tb -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \
             -o -name '*.cpp' -o -name '*.h' \) 2>/dev/null | sort)
FORMAT_SRCS := $(shell find rtl tb -type f \( -name '*.sv' -o -name '*.svh' \) 2>/dev/null | sort)
LINT_WAIVERS := rtl/lint_waivers.vlt
VERIBLE_RULES := scripts/verible_lint.rules

TEST_LISTS := $(sort $(shell find tb -name tests.list 2>/dev/null))
LONG_LISTS := $(sort $(shell find tb -name tests_long.list 2>/dev/null))

# slang: the default warnings plus -Wextra, all as errors, less these two:
#   useless-cast: the IR_LEN'(...) opcode casts are identities at the default
#     IR_LEN but needed for every other IR_LEN.
#   case-redundant-default: a default arm in a unique case is the house's
#     X-safe coding; unique still flags overlapping arms.
SLANG_FLAGS := -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror

# Verilator 5.052 reports an elaboration $error/$fatal (a failed parameter
# check) as a USERERROR/USERFATAL warning; these make it stop the build.
VL_USER_ERRORS := -Werror-USERERROR -Werror-USERFATAL

# Bench compile, as the test conventions give it. The generated C++ is built
# at -O0: one bench's largest file took 310 s of CPU at Verilator's default -Os
# and 47 s at -O0, and the build, not the run, is most of the test time.
# Every bench carries coverage counters (see coverage below).
COV_FLAGS := --coverage-line --coverage-user
VL_CFLAGS_OPT ?= -O0
VL_TB_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
  $(VL_USER_ERRORS) -MAKEFLAGS OPT_FAST=$(VL_CFLAGS_OPT)

# Elaboration parameter sets: the defaults and one narrow configuration.
ELAB_SETS := default narrow
ELAB_PARAMS_default :=
ELAB_PARAMS_narrow := -G NUM_PINS=13 -G PINS_PER_CTRL=4 -G CMD_DEPTH=16 -G NUM_FIELDS=4 \
  -G RST_CYCLES=3 -G CTRL_PRESET=1 -G IR_LEN=6

.PHONY: all lint lint-verilator lint-slang lint-format lint-verible test test-long elab coverage coverage-report \
  clean

all: lint test elab

# ----------------------------------------------------------------------
# lint: all four checks run; any failure fails the target
# ----------------------------------------------------------------------
lint:
	@status=0; \
	for check in lint-verilator lint-slang lint-format lint-verible; do \
	  if $(MAKE) $$check; then echo "LINT-PASS $$check"; \
	  else echo "LINT-FAIL $$check"; status=1; fi; \
	done; \
	exit $$status

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	$(foreach blk,$(BLOCKS),echo "LINT verilator $(blk)"; \
	  $(VERILATOR) --lint-only -Wall $(VL_USER_ERRORS) $(call waivers_of,$(blk)) \
	    -f $(call filelist_of,$(blk)) --top-module $(blk) -Mdir $(BUILD)/lint/verilator_$(blk) \
	    || status=1;) \
	exit $$status

lint-slang:
	@status=0; \
	$(foreach blk,$(BLOCKS),echo "LINT slang $(blk)"; \
	  $(SLANG) -f $(call filelist_of,$(blk)) --top $(blk) $(SLANG_FLAGS) || status=1;) \
	exit $$status

lint-format:
	@status=0; \
	for file in $(FORMAT_SRCS); do \
	  if ! $(VERIBLE_FORMAT) --column_limit=100 --verify "$$file" >/dev/null 2>&1; then \
	    echo "FORMAT: $$file would be reformatted (verible-verilog-format --column_limit=100)"; \
	    status=1; \
	  fi; \
	done; \
	[ -n "$(FORMAT_SRCS)" ] || { echo "FORMAT: no source files found"; status=1; }; \
	exit $$status

# Verible only warns about a missing or unreadable rules file, so both are
# checked here; the reasons for the configured rules are in the rules file.
lint-verible:
	@mkdir -p $(BUILD)/lint
	@[ -f $(VERIBLE_RULES) ] || { echo "VERIBLE: $(VERIBLE_RULES) not found"; exit 1; }
	$(VERIBLE_LINT) --ruleset=default --rules_config=$(VERIBLE_RULES) \
	  $(filter rtl/%,$(FORMAT_SRCS)) 2>&1 | tee $(BUILD)/lint/verible.log
	@! grep -E 'Invalid flag|partial version|No such file' $(BUILD)/lint/verible.log

# ----------------------------------------------------------------------
# test: build every bench named in a tests.list, run every line
# ----------------------------------------------------------------------
list_tbs = $(shell awk '$$0 !~ /^[[:space:]]*(#|$$)/ {print $$1}' $(1) | sort -u)

# A bench's sources are the files.f beside the list that names it (the test
# runner fails a name that two directories claim).
$(foreach list,$(TEST_LISTS) $(LONG_LISTS),$(foreach tb,$(call list_tbs,$(list)),\
  $(if $(TB_DIR_$(tb)),,$(eval TB_DIR_$(tb) := $(patsubst %/,%,$(dir $(list)))))))
TBS := $(sort $(foreach list,$(TEST_LISTS),$(call list_tbs,$(list))))
LONG_TBS := $(sort $(TBS) $(foreach list,$(LONG_LISTS),$(call list_tbs,$(list))))

# The OpenOCD peer's bench top is a wrapper with a remote_bitbang server.
tb_top = $(if $(filter openocd,$(1)),vc_openocd_top,$(1))
# A companion's bench (under tb/<name>/) reads only its own complete files.f;
# the first block's benches read its file list and bound checkers first.
tb_block = $(filter $(COMPANIONS),$(word 2,$(subst /, ,$(TB_DIR_$(1)))))
tb_sources = $(if $(call tb_block,$(1)),,-f $(RTL_FILELIST) $(CHECKERS)) -f $(TB_DIR_$(1))/files.f

define tb_rule
$(BUILD)/$(1)/built.ok: $(RTL_FILELIST) $(RTL_SRCS) $(CHECKERS) $(TB_SRCS) Makefile
	@rm -f $$@
	@mkdir -p $(BUILD)/$(1)
	@echo "BUILD $(1)"
	@if timeout --kill-after=30 $(BUILD_TIMEOUT) $(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) $(VL_EXTRA_FLAGS) \
	    -j $(VL_JOBS) $(call tb_sources,$(1)) \
	    --top-module $(call tb_top,$(1)) -Mdir $(BUILD)/$(1) -o V$(1) \
	    > $(BUILD)/$(1)/build.log 2>&1; then touch $$@; \
	  else echo "BUILD-FAIL $(1): see $(BUILD)/$(1)/build.log"; tail -n 15 $(BUILD)/$(1)/build.log; \
	    exit 1; fi
endef
$(foreach tb,$(LONG_TBS),$(eval $(call tb_rule,$(tb))))

.PHONY: tb-builds
tb-builds: $(foreach tb,$(BUILD_TBS),$(BUILD)/$(tb)/built.ok)

test: LISTS = $(TEST_LISTS)
test: BUILD_TBS = $(TBS)
test-long: LISTS = $(TEST_LISTS) $(LONG_LISTS)
test-long: BUILD_TBS = $(LONG_TBS)
test test-long:
	@$(MAKE) -k -j$(TB_JOBS) tb-builds BUILD_TBS="$(BUILD_TBS)" || true
	@bash scripts/run_tests.sh $(BUILD) $(RUN_JOBS) $(LISTS)

# ----------------------------------------------------------------------
# elab: Yosys (read_slang) on the defaults and one narrow parameter set of
# the first block, and on each companion block's defaults (elab-<name>)
# ----------------------------------------------------------------------
elab: $(foreach set,$(ELAB_SETS),elab-$(set)) $(addprefix elab-,$(COMPANIONS))

$(foreach name,$(COMPANIONS),$(eval ELAB_TOP_$(name) := vc_$(name))\
  $(eval ELAB_LIST_$(name) := rtl/$(name)/files.f))
# The linking module also at the ends of its N_TAPS range.
ifneq ($(filter tap_link,$(COMPANIONS)),)
$(foreach set,n1 n8,$(eval ELAB_TOP_tap_link_$(set) := vc_tap_link)\
  $(eval ELAB_LIST_tap_link_$(set) := rtl/tap_link/files.f))
ELAB_PARAMS_tap_link_n1 := -G N_TAPS=1
ELAB_PARAMS_tap_link_n8 := -G N_TAPS=8
elab: elab-tap_link_n1 elab-tap_link_n8
endif

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "ELAB $(or $(ELAB_TOP_$*),$(TOP)) $(ELAB_PARAMS_$*)"
	@ELAB_TOP=$(or $(ELAB_TOP_$*),$(TOP)) ELAB_FILELIST=$(or $(ELAB_LIST_$*),$(RTL_FILELIST)) \
	  ELAB_PARAMS="$(ELAB_PARAMS_$*)" ELAB_NETLIST=$(BUILD)/elab/$*.il \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c scripts/elab.tcl > /dev/null 2>&1 \
	  || { grep -E 'ERROR|Warning' $(BUILD)/elab/$*.log || tail -n 20 $(BUILD)/elab/$*.log; \
	       echo "ELAB-FAIL $*: see $(BUILD)/elab/$*.log"; exit 1; }
	@if grep -q '^Warning' $(BUILD)/elab/$*.log; then grep '^Warning' $(BUILD)/elab/$*.log; \
	  echo "ELAB-FAIL $*: Yosys warnings, see $(BUILD)/elab/$*.log"; exit 1; fi
	@grep -q '^ELAB-CLEAN' $(BUILD)/elab/$*.log \
	  || { echo "ELAB-FAIL $*: check script did not finish"; exit 1; }
	@echo "ELAB-PASS $*"

# ----------------------------------------------------------------------
# coverage: every bench is built with line and branch coverage (Verilator
# 5.052 puts if/else and ?: arms in the branch points and case arms in the
# line points) and SVA cover points, so the test runs are the coverage runs;
# coverage-report merges them, RTL only. One build serves both targets.
# ----------------------------------------------------------------------
COV_LIMIT := 90
coverage-report:
	@bash scripts/coverage.sh $(BUILD) $(COV_LIMIT)

coverage:
	@status=0; \
	$(MAKE) test || status=1; \
	$(MAKE) coverage-report || status=1; \
	exit $$status

# ----------------------------------------------------------------------
# Fragments of the formal proofs, the mutant runs and the layout flow; each
# brings its own target (formal, mutants, pnr) and may be absent.
-include formal/formal.mk
-include mutants/mutants.mk
-include flow/pnr.mk
-include flow/timing.mk

# ----------------------------------------------------------------------
clean:
	rm -rf $(BUILD)/logs $(BUILD)/lint $(BUILD)/elab \
	  $(addprefix $(BUILD)/,$(LONG_TBS))
