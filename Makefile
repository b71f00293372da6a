# Chinon-DMC build and check targets

include tools/flow.mk

BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
RESULTS = $(BUILD)/results
BUILDS = large small
MACROS = dv/models/macros.f

# Hold one slot of the CI job pool while a lint or elab step runs
SLOT = python3 dv/job_slots.py run

.PHONY: all ci lint test elab model synth formal clean

all: lint test elab

ci: lint test elab formal mutants

$(RESULTS):
	@mkdir -p $@

# Verilator and slang on each shipped build
lint: | $(RESULTS)
	@rm -f $(RESULTS)/lint.txt
	@for b in $(BUILDS); do \
	  echo "lint: verilator -Wall on the $$b build"; \
	  if $(SLOT) lint_verilator_$$b 30 verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/$$b.f -f $(MACROS) \
	       --top-module chn_dmc > $(BUILD)/lint_verilator_$$b.log 2>&1; \
	  then echo "PASS lint_verilator_$$b" >> $(RESULTS)/lint.txt; \
	  else echo "FAIL lint_verilator_$$b" >> $(RESULTS)/lint.txt; cat $(BUILD)/lint_verilator_$$b.log | head -40; fi; \
	  echo "lint: slang on the $$b build"; \
	  if $(SLOT) lint_slang_$$b 10 slang --top chn_dmc -f rtl/$$b.f -f $(MACROS) -Wextra --error-limit=50 \
	       > $(BUILD)/lint_slang_$$b.log 2>&1 && ! grep -q "warning:" $(BUILD)/lint_slang_$$b.log; \
	  then echo "PASS lint_slang_$$b" >> $(RESULTS)/lint.txt; \
	  else echo "FAIL lint_slang_$$b" >> $(RESULTS)/lint.txt; cat $(BUILD)/lint_slang_$$b.log | head -40; fi; \
	done
	@cat $(RESULTS)/lint.txt
	@! grep -q FAIL $(RESULTS)/lint.txt

# Self-checking unit and top-level tests
test: | $(RESULTS)
	@python3 dv/run_tests.py --list dv/tests.list --known dv/known_issues.list \
	  --template '$(SIM_TEMPLATE)' --outdir $(BUILD)/test --jobs $(JOBS) \
	  --random-start='$(SIM_RANDOM_START)' --random-module='$(SIM_RANDOM_MODULE)' \
	  $(if $(ONLY),--only $(ONLY)) | tee $(BUILD)/test.log
	@grep -E "^(PASS|FAIL|KNOWN-FAIL) " $(BUILD)/test.log | awk '{print $$1, $$2}' > $(RESULTS)/test.txt
	@tail -1 $(BUILD)/test.log | grep -q " 0 failed"

# Synthesis lint of the whole design
elab: | $(RESULTS)
	@rm -f $(RESULTS)/elab.txt
	@for b in $(BUILDS); do \
	  echo "elab: synthesis lint on the $$b build"; \
	  if $(SLOT) elab_$$b 60 $(call ELAB_RUN,-f rtl/$$b.f -f $(MACROS)) > $(BUILD)/elab_$$b.log 2>&1; \
	  then echo "PASS elab_$$b" >> $(RESULTS)/elab.txt; \
	  else echo "FAIL elab_$$b" >> $(RESULTS)/elab.txt; tail -40 $(BUILD)/elab_$$b.log; fi; \
	done
	@cat $(RESULTS)/elab.txt
	@! grep -q FAIL $(RESULTS)/elab.txt

# Full-size synthesis and timing, outside CI
synth:
	@bash tools/synth.sh large $(BUILD)/synth_large

# Layout, sign-off check and equivalence of the units in syn/pnr/units.list, outside CI
.PHONY: pnr gates
pnr:
	@bash tools/pnr.sh $(BUILD)/pnr $(UNIT)

# Smoke test and reset check on the synthesized netlists, synthesized again where the RTL is newer
gates:
	@for b in $(BUILDS); do \
	  netlist=$(BUILD)/synth_$$b/chn_dmc.v; \
	  if [ ! -f $$netlist ] || [ -n "$$(find rtl -type f -newer $$netlist)" ]; then \
	    bash tools/synth.sh $$b $(BUILD)/synth_$$b || exit 1; \
	  fi; \
	done
	@status=0; \
	bash tools/gates.sh large $(BUILD)/synth_large/chn_dmc.v $(BUILD)/gates_large || status=1; \
	bash tools/gates.sh small $(BUILD)/synth_small/chn_dmc.v $(BUILD)/gates_small || status=1; \
	exit $$status

# Formal proofs at small sizes: one proof of each property in CI, every proof and cover run
# before a release
.PHONY: formal_full
formal: | $(RESULTS)
	@bash formal/run.sh $(BUILD)/formal ci | tee $(BUILD)/formal.log
	@grep -E "^(PASS|FAIL) " $(BUILD)/formal.log > $(RESULTS)/formal.txt
	@tail -1 $(BUILD)/formal.log | grep -q " 0 failed"

formal_full: | $(RESULTS)
	@bash formal/run.sh $(BUILD)/formal_full full | tee $(BUILD)/formal_full.log
	@grep -E "^(PASS|FAIL) " $(BUILD)/formal_full.log > $(RESULTS)/formal_full.txt
	@tail -1 $(BUILD)/formal_full.log | grep -q " 0 failed"

# Ordering models, outside CI
model:
	@bash model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Line, branch and cover-point coverage under Verilator, per shipped build
.PHONY: coverage
coverage: | $(RESULTS)
	@python3 dv/coverage.py --list dv/tests.list --known dv/known_issues.list \
	  --waivers dv/coverage_waivers.txt --plan doc/interface.rst --outdir $(BUILD)/coverage \
	  $(foreach b,$(BUILDS),--build $(b)=dv/tb/tb_$(b).f) --jobs $(JOBS) \
	  --result $(RESULTS)/coverage.txt $(if $(ONLY),--only $(ONLY)) | tee $(BUILD)/coverage.log
	@tail -1 $(BUILD)/coverage.log | grep -q " 0 failed"

# Planted one-line faults, each run against the tests that must catch it. A survivor listed in
# mutants/equivalent.tsv is reported as equivalent by proof, not rerun, and make mutant_proofs
# runs those faults with their equivalence proofs.
MUTANT_RUN = python3 mutants/run.py --table mutants/table.tsv --waivers mutants/waivers.tsv \
	  --added mutants/added_tests.tsv --equivalent mutants/equivalent.tsv \
	  --tests dv/tests.list --template '$(SIM_TEMPLATE)' \
	  --random-start='$(SIM_RANDOM_START)' --random-module='$(SIM_RANDOM_MODULE)' \
	  --jobs $(JOBS) $(if $(MUTANT_SCRATCH),--scratch $(MUTANT_SCRATCH)) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(ONLY),--only $(ONLY))

.PHONY: mutants mutant_proofs
mutants: | $(RESULTS)
	@$(MUTANT_RUN) --outdir $(BUILD)/mutants | tee $(BUILD)/mutants.log
	@grep -E "^(PASS|FAIL|WAIVED|NOT-RERUN) " $(BUILD)/mutants.log | awk '{print $$1, $$2}' > $(RESULTS)/mutants.txt
	@tail -1 $(BUILD)/mutants.log | grep -q " 0 failed"

mutant_proofs: | $(RESULTS)
	@$(MUTANT_RUN) --outdir $(BUILD)/mutant_proofs --prove-equivalent --equivalent-only \
	  | tee $(BUILD)/mutant_proofs.log
	@grep -E "^(PASS|FAIL|WAIVED|NOT-RERUN) " $(BUILD)/mutant_proofs.log | awk '{print $$1, $$2}' > $(RESULTS)/mutant_proofs.txt
	@tail -1 $(BUILD)/mutant_proofs.log | grep -q " 0 failed"

# Unit splits proved equal to the code before them, outside CI
.PHONY: split_proofs
split_proofs: | $(RESULTS)
	@bash formal/eqv/splits.sh $(BUILD)/split_proofs | tee $(BUILD)/split_proofs.log
	@grep -E "^(PASS|FAIL) " $(BUILD)/split_proofs.log > $(RESULTS)/split_proofs.txt
	@tail -1 $(BUILD)/split_proofs.log | grep -q " 0 failed"
