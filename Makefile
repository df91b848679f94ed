# =============================================================================
# Makefile : lint, test, elaboration and model checking
# =============================================================================
TPZ_ROOT := $(CURDIR)
export TPZ_ROOT

BUILDS   := base wide
BUILD    := $(TPZ_ROOT)/build

include $(TPZ_ROOT)/tools/tools.mk

.PHONY: mutants ci lint lint-verilator lint-slang test test-verilator test-long test-known test-range elab model clean

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The six targets run side by side, each with its own share of the cores, and
# the output of each is printed whole when it ends. A failed target fails ci.
# Coverage gets a job per core, because its two top-level testbench builds
# take a quarter of its jobs each and are the longest steps of ci.
CORES          := $(shell nproc)
share           = $(shell echo $$(( $(CORES) / $(1) > 0 ? $(CORES) / $(1) : 1 )))
CI_JOBS_test     ?= $(call share,4)
CI_JOBS_coverage ?= $(CORES)
CI_JOBS_formal   ?= $(call share,4)
CI_JOBS_mutants  ?= 1
CI_TARGETS       := lint elab test mutants coverage formal

ci:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(words $(CI_TARGETS)) --output-sync=target \
	  $(addprefix ci-,$(CI_TARGETS)); status=$$?; \
	echo "ci: $$(( $$(date +%s) - start )) s, exit $$status"; exit $$status

ci-%:
	@begin=$$(date +%s); \
	JOBS=$(or $(CI_JOBS_$*),1) $(MAKE) --no-print-directory $*; status=$$?; \
	echo "ci $*: $$(( $$(date +%s) - begin )) s, exit $$status"; exit $$status

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall --top-module tpz_top_$$b \
	    $(TPZ_ROOT)/syn/lint/waivers.vlt -f $(TPZ_ROOT)/rtl/tpz_$$b.f || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint slang $$b"; \
	  slang --quiet --top tpz_top_$$b -f $(TPZ_ROOT)/rtl/tpz_$$b.f || exit 1; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@bash $(TPZ_ROOT)/dv/run_tests.sh $(TPZ_ROOT)/dv/tests/ci.list

test-verilator:
	@bash $(TPZ_ROOT)/dv/run_tests.sh $(TPZ_ROOT)/dv/tests/verilator.list

test-long:
	@bash $(TPZ_ROOT)/dv/run_tests.sh $(TPZ_ROOT)/dv/tests/long.list

test-known:
	@bash $(TPZ_ROOT)/dv/run_tests.sh $(TPZ_ROOT)/dv/tests/known.list

test-range:
	@bash $(TPZ_ROOT)/dv/run_tests.sh $(TPZ_ROOT)/dv/tests/range.list

# -----------------------------------------------------------------------------
# Binning and back-end rates, outside CI
# -----------------------------------------------------------------------------
rates:
	@bash $(TPZ_ROOT)/dv/rates/run.sh

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults applied to copies of the RTL
# -----------------------------------------------------------------------------
mutants:
	@bash $(TPZ_ROOT)/dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Coverage: lines, branches and test-plan cover points, both builds in Verilator
# -----------------------------------------------------------------------------
.PHONY: coverage
coverage:
	@bash $(TPZ_ROOT)/dv/coverage/run.sh

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  if ! $(call ELAB_CMD,$$b) > $(BUILD)/elab/$$b.log 2>&1 || \
	     grep -q -E '^(ERROR|Error)' $(BUILD)/elab/$$b.log; then \
	    grep -E '^(ERROR|Error|Warning)' $(BUILD)/elab/$$b.log | head -40; exit 1; \
	  fi; \
	done

# -----------------------------------------------------------------------------
# Synthesis, outside CI
# -----------------------------------------------------------------------------
synth:
	@for b in $(BUILDS); do \
	  echo "synth $$b"; \
	  bash $(call SYNTH_CMD,$$b,$(TPZ_ROOT)/rtl/tpz_$$b.f,$(TPZ_ROOT)/syn/constraints.sdc,$(BUILD)/synth/$$b) || exit 1; \
	done

# -----------------------------------------------------------------------------
# Layout of each unit, equivalence of the routed netlists, outside CI
# -----------------------------------------------------------------------------
PNR_BLOCK_UNITS := tpz_regs tpz_setup tpz_walker tpz_list_writer tpz_heap tpz_pass_seq \
                   tpz_list_reader tpz_raster tpz_depth tpz_order tpz_blend           \
                   tpz_tile_buffer tpz_ldst tpz_axi_fabric
PNR_UNITS       ?= $(PNR_BLOCK_UNITS)
PNR_BUILD ?= base
PNR_OUT    = $(BUILD)/pnr/$(PNR_BUILD)

export PNR_FILELIST = $(TPZ_ROOT)/rtl/tpz_$(PNR_BUILD).f

# Parameters of a unit's top for its layout. The list writer is laid out with
# a tail store of 512 lines, every other size at its full value. The full
# store of 8,192 lines needs 74 macros but 16,384 registers of store flags,
# and the unit then takes about 280,000 cells after layout and some 90
# minutes of a run. The product keeps the full store.
PNR_PARAMS_tpz_list_writer ?= STORE_LINES=512

.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))
	@cat $(addprefix $(PNR_OUT)/,$(addsuffix /signoff.txt,$(PNR_UNITS)))

pnr-%:
	@echo "pnr $(PNR_BUILD) $*"
	@rm -f $(PNR_OUT)/$*/signoff.txt
	@PNR_PARAMS="$(PNR_PARAMS_$*)" bash $(call PNR_CMD,$*,$(PNR_OUT)/$*)
	@status=0; \
	python3 $(TPZ_ROOT)/syn/pnr/check_reports.py $* $(PNR_OUT)/$*/flow \
	  --summary $(PNR_OUT)/$*/signoff.txt || status=1; \
	if PNR_PARAMS="$(PNR_PARAMS_$*)" bash $(call EQUIV_CMD,$*,$(PNR_OUT)/$*); then \
	  echo "$* routed netlist equivalent to its RTL" >> $(PNR_OUT)/$*/signoff.txt; \
	else \
	  echo "$* routed netlist not proved equivalent" >> $(PNR_OUT)/$*/signoff.txt; status=1; \
	fi; \
	if [ -n "$(PNR_PARAMS_$*)" ]; then \
	  echo "$* laid out at reduced size: $(PNR_PARAMS_$*)" >> $(PNR_OUT)/$*/signoff.txt; \
	fi; \
	exit $$status

# -----------------------------------------------------------------------------
# Routed units of a build timed together, after make pnr, outside CI
# -----------------------------------------------------------------------------
ASSEMBLED_OUT = $(BUILD)/assembled/$(PNR_BUILD)

.PHONY: pnr-assembled
pnr-assembled:
	@echo "pnr assembled $(PNR_BUILD)"
	@rm -f $(ASSEMBLED_OUT)/signoff.txt
	@status=0; \
	bash $(call ASSEMBLED_CMD,$(PNR_BUILD),$(PNR_OUT),$(ASSEMBLED_OUT),$(PNR_BLOCK_UNITS)) || status=1; \
	python3 $(TPZ_ROOT)/syn/pnr/check_assembled.py $(PNR_BUILD) $(ASSEMBLED_OUT)/reports/assembled.rpt \
	  --units $(PNR_BLOCK_UNITS) --summary $(ASSEMBLED_OUT)/signoff.txt || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Synthesized netlist of each build in the simulator, outside CI
# -----------------------------------------------------------------------------
# Only the flat netlist is simulated, so the count of cells by unit is skipped
# unless SYNTH_UNITS asks for it
GATESIM_BUILDS ?= $(BUILDS)

.PHONY: gatesim
gatesim: $(addprefix gatesim-,$(GATESIM_BUILDS))

gatesim-%:
	@SYNTH_UNITS=$${SYNTH_UNITS:-0} bash $(call SYNTH_CMD,$*,$(TPZ_ROOT)/rtl/tpz_$*.f,$(TPZ_ROOT)/syn/constraints.sdc,$(BUILD)/gatesim/$*/synth)
	@bash $(call GATESIM_CMD,$*,$(BUILD)/gatesim/$*/synth/tpz_top_$*.v,$(BUILD)/gatesim/$*)

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	@bash $(TPZ_ROOT)/dv/protocol/run_models.sh

# -----------------------------------------------------------------------------
# Proofs, and the same properties in the unit testbenches
# -----------------------------------------------------------------------------
.PHONY: formal
formal:
	@bash $(TPZ_ROOT)/formal/run.sh

clean:
	rm -rf $(BUILD)
