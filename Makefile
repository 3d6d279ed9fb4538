# Stancha-TNR build targets. Tool-specific recipes live in tools/flow.mk.

ROOT      := $(abspath .)
BUILD     := $(ROOT)/build
RTL_LIST  := rtl/stn_top.f
MACROS    := $(wildcard dv/macros/*.v)
PYTHON    ?= python3

# Shipped builds: name and parameter overrides
BUILDS    := default ppc2 width256 width8192 reads2 reads16 range1 range3
P_default   :=
P_ppc2      := PIXELS_PER_CLOCK=2
P_width256  := MAX_WIDTH=256 MAX_HEIGHT=256
P_width8192 := MAX_WIDTH=8192
P_reads2    := MAX_READS=2
P_reads16   := MAX_READS=16
P_range1    := SEARCH_RANGE=1
P_range3    := SEARCH_RANGE=3

# Demosaic block: its file list and shipped builds
DM_RTL_LIST    := rtl/stn_dm_top.f
DM_BUILDS      := dm_default dm_ppc2 dm_width256 dm_width8192
P_dm_default   :=
P_dm_ppc2      := PIXELS_PER_CLOCK=2
P_dm_width256  := MAX_WIDTH=256
P_dm_width8192 := MAX_WIDTH=8192

# HDR merge block: its file list and shipped builds
HDR_RTL_LIST    := rtl/stn_hdr_top.f
HDR_BUILDS      := hdr_default hdr_ppc2 hdr_width256 hdr_width8192
P_hdr_default   :=
P_hdr_ppc2      := PIXELS_PER_CLOCK=2
P_hdr_width256  := MAX_WIDTH=256
P_hdr_width8192 := MAX_WIDTH=8192

# Local tone mapper: its file list and shipped builds
LTM_RTL_LIST    := rtl/stn_ltm_top.f
LTM_BUILDS      := ltm_default ltm_ppc2 ltm_width256 ltm_width8192
P_ltm_default   :=
P_ltm_ppc2      := PIXELS_PER_CLOCK=2
P_ltm_width256  := MAX_WIDTH=256
P_ltm_width8192 := MAX_WIDTH=8192

# The ingress alone at the tone mapper's 16-bit pixels
INGRESS_FILES   := rtl/common/stn_fifo.v rtl/units/stn_ingress.v

.PHONY: all ci lint lint-verilator lint-slang format test elab formal coverage synth mutants clean

all: lint test elab

# The README's test command: everything CI runs. The phases run side by side on one budget of
# job slots, make's jobserver, from which the test, coverage, proof and mutant runners take a slot
# for each simulation, compile, proof or mutant. Each phase's output is printed whole as it ends.
# The case folders of the CI list are prepared once, before test, coverage and mutants start, and
# each of those copies them (CASE_INPUTS) instead of running the case builders again.
CI_PHASES := lint test elab coverage formal mutants
CI_JOBS   ?= $(shell nproc)
CI_LOGS   := $(BUILD)/ci
CI_CASES  := $(CI_LOGS)/cases
.PHONY: ci-cases $(addprefix ci-,$(CI_PHASES))

ci:
	@rm -rf $(CI_LOGS)
	@mkdir -p $(CI_LOGS)
	@date +%s > $(CI_LOGS)/start
	@$(MAKE) --no-print-directory -j$(CI_JOBS) --output-sync=target $(addprefix ci-,$(CI_PHASES)) || true
	@echo
	@passed=0; failed=0; \
	for phase in $(CI_PHASES); do \
	  code=; seconds=; read -r code seconds 2>/dev/null < $(CI_LOGS)/$$phase.status; \
	  if [ "$$code" = 0 ]; then passed=$$((passed + 1)); result=passed; \
	  else failed=$$((failed + 1)); result="FAILED (exit $${code:-none})"; fi; \
	  printf 'ci: %-9s %-18s %5s s\n' $$phase "$$result" "$${seconds:--}"; \
	done; \
	echo "ci: $$(( $$(date +%s) - $$(cat $(CI_LOGS)/start) )) s on $(CI_JOBS) job slots, logs in build/ci"; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]

# One phase, its output kept in build/ci and its exit code and seconds in a status file
$(addprefix ci-,$(CI_PHASES)): ci-%:
	@start=$$(date +%s); $(MAKE) --no-print-directory $* CASE_INPUTS=$(CI_CASES) > $(CI_LOGS)/$*.log 2>&1; \
	  echo "$$? $$(( $$(date +%s) - start ))" > $(CI_LOGS)/$*.status
	@echo "==== make $* (exit $$(cut -d' ' -f1 $(CI_LOGS)/$*.status))"
	@cat $(CI_LOGS)/$*.log

# A case whose preparation fails here is prepared and reported by each phase that runs it
ci-test ci-coverage ci-mutants: ci-cases
ci-cases:
	@start=$$(date +%s); $(PYTHON) dv/run_tests.py --list dv/tests/ci.txt --prepare-only --cases $(CI_CASES) \
	  > $(CI_LOGS)/cases.log 2>&1; echo "==== case folders in $$(( $$(date +%s) - start )) s: $$(tail -1 $(CI_LOGS)/cases.log)"

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G$$p"; done; \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall -Irtl/include rtl/stn_lint.vlt -f $(RTL_LIST) $(MACROS) --top-module stn_top $$params; \
	done
	@set -e; for b in $(DM_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G$$p"; done; \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall -Irtl/include rtl/stn_lint.vlt -f $(DM_RTL_LIST) $(MACROS) --top-module stn_dm_top $$params; \
	done
	@set -e; for b in $(HDR_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G$$p"; done; \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall -Irtl/include rtl/stn_lint.vlt -f $(HDR_RTL_LIST) $(MACROS) --top-module stn_hdr_top $$params; \
	done
	@set -e; for b in $(LTM_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G$$p"; done; \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall -Irtl/include rtl/stn_lint.vlt -f $(LTM_RTL_LIST) $(MACROS) --top-module stn_ltm_top $$params; \
	done
	@echo "verilator lint: stn_ingress PIXEL_W=16"
	@verilator --lint-only -Wall -Irtl/include rtl/stn_lint.vlt $(INGRESS_FILES) --top-module stn_ingress -GPIXEL_W=16

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "slang lint: $$b"; \
	  slang -q -Irtl/include -f $(RTL_LIST) $(MACROS) --top stn_top $$params; \
	done
	@set -e; for b in $(DM_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "slang lint: $$b"; \
	  slang -q -Irtl/include -f $(DM_RTL_LIST) $(MACROS) --top stn_dm_top $$params; \
	done
	@set -e; for b in $(HDR_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "slang lint: $$b"; \
	  slang -q -Irtl/include -f $(HDR_RTL_LIST) $(MACROS) --top stn_hdr_top $$params; \
	done
	@set -e; for b in $(LTM_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "slang lint: $$b"; \
	  slang -q -Irtl/include -f $(LTM_RTL_LIST) $(MACROS) --top stn_ltm_top $$params; \
	done
	@echo "slang lint: stn_ingress PIXEL_W=16"
	@slang -q -Irtl/include $(INGRESS_FILES) --top stn_ingress -G PIXEL_W=16

# Verible formatting of the RTL in place, with the project's settings
format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace rtl/stn_top.v rtl/stn_dm_top.v rtl/stn_hdr_top.v rtl/stn_ltm_top.v rtl/units/*.v rtl/common/*.v

# Case folders prepared beforehand, which the test, coverage and mutant runners copy
CASE_FLAGS = $(if $(CASE_INPUTS),--inputs $(CASE_INPUTS))

print-params:
	@echo $(P_$(B))

test:
	$(PYTHON) dv/model/selftest.py
	$(PYTHON) dv/model/dm_selftest.py
	$(PYTHON) dv/model/hdr_selftest.py
	$(PYTHON) dv/model/ltm_selftest.py
	$(PYTHON) dv/run_tests.py --list dv/tests/ci.txt $(CASE_FLAGS)

# Line and branch coverage of the RTL on Verilator over the CI tests
coverage:
	$(PYTHON) dv/coverage/run_coverage.py $(CASE_FLAGS)

# Proofs at small sizes
formal:
	bash formal/run_formal.sh

# Deliberate one-line faults of the units whose own tests pass
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(CASE_FLAGS)

include tools/flow.mk

clean:
	rm -rf $(BUILD)
