# Pumlumon-DCLS build targets

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
SRC ?= $(ROOT)
BUILD ?= $(ROOT)/build
BUILDS := large small
SEED ?= 1
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
CI_STEPS := lint test elab mutants formal coverage

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci

top_of = pml_top_$1

include $(ROOT)/tools/flow.mk

.PHONY: ci lint test elab mutants synth model coverage formal pnr clean lists test-jobs job formal-jobs FORCE

# Run every step, so that one report shows all that fails
ci:
	@status=0; summary=; \
	for step in $(CI_STEPS); do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory $$step; then result=passed; else result=FAILED; status=1; fi; \
	  summary="$$summary$$step $$result in $$((SECONDS - start)) s, "; \
	done; \
	echo "ci: $${summary%, }"; \
	exit $$status

# Check the file lists against the RTL tree
lists:
	@cd $(SRC)/rtl && status=0; \
	for list in $(BUILDS:%=%.f); do \
	  for file in $$(grep -v '^[-+]' $$list); do \
	    test -f $$file || { echo "lists: $$list names $$file, which does not exist"; status=1; }; \
	  done; \
	done; \
	for file in $$(find . -name '*.sv' | sed 's#^\./##' | sort); do \
	  grep -qx "$$file" $(BUILDS:%=%.f) || { echo "lists: $$file is in no file list"; status=1; }; \
	done; \
	exit $$status

# Lint each shipped build
lint: lists $(BUILDS:%=lint-%)

lint-%:
	@$(call lint_build,$(SRC)/rtl/$*.f,$(call top_of,$*),$(BUILD)/lint/$*)

# Elaborate each build in synthesis, refusing latches, loops and bad drivers
elab: lists $(BUILDS:%=elab-%)

elab-%:
	@$(call elab_build,$(SRC)/rtl/$*.f,$(call top_of,$*),$(BUILD)/elab/$*)

# Find the test jobs, one per unit test module and parameter set and one per
# top-level test module and build, named kind/place/module[/set]
UNIT_TESTS := $(sort $(patsubst $(SRC)/dv/unit/%.py,%,$(wildcard $(SRC)/dv/unit/*/test_*.py)))
TOP_TESTS := $(sort $(basename $(notdir $(wildcard $(SRC)/dv/tests/test_*.py))))

job_word = $(word $2,$(subst /, ,$1))
job_is_top = $(filter top,$(call job_word,$1,1))
job_module = $(call job_word,$1,3)
job_set = $(call job_word,$1,$(if $(call job_is_top,$1),2,4))
job_dir = $(if $(call job_is_top,$1),$(SRC)/dv/tests,$(SRC)/dv/unit/$(call job_word,$1,2))

# A unit test module without lists of its own takes those of its unit.
unit_name = $(patsubst test_%,%,$(call job_module,$1))
unit_base = $(if $(wildcard $(foreach end,.f _large.f _small.f,$(call job_dir,$1)/$(call unit_name,$1)$(end))),$(call unit_name,$1),$(call job_word,$1,2))
unit_sets = $(or $(strip $(foreach set,large small,$(if $(wildcard $(call job_dir,$1)/$(call unit_base,$1)_$(set).f),$(set)))),default)
unit_list = $(call job_dir,$1)/$(call unit_base,$1)$(if $(filter default,$(call job_set,$1)),,_$(call job_set,$1)).f
unit_wrapper = $(basename $(notdir $(wildcard $(call job_dir,$1)/tb_$(call unit_base,$1).sv)))
unit_top = $(or $(shell sed -n 's/^--top[ =]//p' $(call unit_list,$1) 2>/dev/null),$(call unit_wrapper,$1),$(filter pml_%,$(call unit_base,$1)),pml_$(call unit_base,$1))

job_list = $(if $(call job_is_top,$1),$(SRC)/rtl/$(call job_set,$1).f,$(call unit_list,$1))
job_top = $(if $(call job_is_top,$1),$(call top_of,$(call job_set,$1)),$(call unit_top,$1))

TEST_JOBS := $(foreach build,$(BUILDS),$(foreach test,$(TOP_TESTS),top/$(build)/$(test))) \
             $(foreach test,$(UNIT_TESTS),$(foreach set,$(call unit_sets,unit/$(test)),unit/$(test)/$(set)))

RUN_TESTS := $(PYTHON) $(ROOT)/dv/run_tests.py
KNOWN ?= $(ROOT)/dv/known_failures.txt

# Run every test job in parallel, then count the results
test:
	@echo "test: $(words $(TEST_JOBS)) jobs on $(JOBS) cores, seed $(SEED)"
	@$(MAKE) --no-print-directory -j$(JOBS) test-jobs
	@$(RUN_TESTS) total --known $(KNOWN) $(TEST_JOBS:%=$(BUILD)/test/%)

test-jobs: $(TEST_JOBS:%=$(BUILD)/test/%/rc)

# Run one named job
job:
	@test -n "$(JOB)" || { echo "job: name one of $(TEST_JOBS)"; exit 1; }
	@$(MAKE) --no-print-directory $(BUILD)/test/$(JOB)/rc

# A job records its end and never stops make, so that every job runs.
$(BUILD)/test/%/rc: FORCE
	@$(call sim_job,$(BUILD)/test/$*,$(call job_list,$*),$(call job_top,$*),$(call job_module,$*),$(call job_dir,$*):$(SRC)/dv,$(call job_set,$*))
	@$(RUN_TESTS) job --known $(KNOWN) --errors $(SIM_ERRORS) --set $(call job_set,$*) \
	  --modules $(call job_module,$*) --name $* $(BUILD)/test/$*

FORCE:

# Run the deliberate one-line faults, each against its test in a copy of the tree
mutants:
	@$(PYTHON) $(ROOT)/dv/mutants/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants

# Synthesize both builds and measure the sparse buffer
# Every part runs, so that one report shows all that misses.
synth:
	@status=0; \
	for part in $(BUILDS) csr; do \
	  $(MAKE) --no-print-directory synth-$$part || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "synth: FAILED"; else echo "synth: every target met"; fi; \
	exit $$status

synth-%: synth-libs
	@$(call synth_top,$(SRC)/rtl/$*.f,$(call top_of,$*),$(BUILD)/synth/$*)

# Sparse-buffer sizes of each build, M and the window N
CSR_PARAMS_large := XLEN=64 WINDOW=8
CSR_M_large := 2
CSR_N_large := 8
CSR_PARAMS_small := XLEN=32 WINDOW=4
CSR_M_small := 1
CSR_N_small := 4
CSR_RATIO_LIMIT := 45

synth-csr: synth-libs
	@$(call synth_csr,$(BUILD)/synth/csr)

# Run the protocol models, outside CI
model:
	@test -f $(SRC)/model/Makefile || { echo "model: model/Makefile does not exist yet"; exit 1; }
	$(MAKE) -C $(SRC)/model

# Proofs, and simulations of the same properties at the sizes of each build.
# A job is prove/<proof> or sim/<unit>_<build>.
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard $(SRC)/formal/*.sby))))
FORMAL_SIMS := $(sort $(basename $(notdir $(wildcard $(SRC)/formal/sim/*.f))))
FORMAL_JOBS := $(FORMAL_PROOFS:%=prove/%) $(FORMAL_SIMS:%=sim/%)

formal_set = $(lastword $(subst _, ,$1))
formal_unit = $(patsubst %_$(call formal_set,$1),%,$1)

formal:
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs and $(words $(FORMAL_SIMS)) simulations on $(JOBS) cores"
	@$(MAKE) --no-print-directory -j$(JOBS) formal-jobs
	@$(RUN_TESTS) total $(FORMAL_JOBS:%=$(BUILD)/formal/%) | sed 's/^test:/formal:/'

formal-jobs: $(FORMAL_JOBS:%=$(BUILD)/formal/%/rc)

# A proof passes only when every one of its tasks ends in PASS
$(BUILD)/formal/prove/%/rc: FORCE
	@rm -rf $(@D) && mkdir -p $(@D) && cd $(SRC)/formal && start=$$SECONDS; \
	sby -f --prefix $(@D)/run $*.sby > $(@D)/sby.log 2>&1; status=$$?; \
	tasks=$$(sed -n 's/.*\/run_\{0,1\}\([^]/]*\)\] DONE (\([A-Z]*\).*/\1 \2/p' $(@D)/sby.log); \
	if [ $$status -ne 0 ] || [ -z "$$tasks" ] || echo "$$tasks" | grep -qv 'PASS$$'; then status=1; fi; \
	if [ $$status -eq 0 ]; then row=pass; else row=fail; fi; \
	failed=$$(sed -n 's/.*failed assertion .*\.\(a_[a-z_]*\) .* step \([0-9]*\).*/\1 at step \2/p' $(@D)/sby.log | sort -u); \
	detail=$$(echo $$tasks$${failed:+, failed: $$failed}); \
	printf 'prove.%s\t%s\t%s\n' $* $$row "$$detail" > $(@D)/results.tsv; \
	echo $$status > $@; \
	echo "formal: prove/$* $$row in $$((SECONDS - start)) s ($$detail), log in $(@D)/sby.log"

$(BUILD)/formal/sim/%/rc: FORCE
	@$(call sim_job,$(@D),$(SRC)/formal/sim/$*.f,pml_$(call formal_unit,$*),test_sva_$(call formal_unit,$*),$(SRC)/formal/sim,$(call formal_set,$*))
	@$(RUN_TESTS) job --known $(KNOWN) --set $(call formal_set,$*) --modules test_sva_$(call formal_unit,$*) --name formal/sim/$* $(@D) | sed 's/^test:/formal:/'

# Lay out, prove and simulate each build, the Small one first, outside CI.
# Each build runs to its end, and the report closes with every figure.
pnr:
	@status=0; \
	for build in small large; do \
	  $(MAKE) --no-print-directory pnr-$$build || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Line and branch coverage under Verilator, longest jobs first
COV_FIRST := top/large/test_stress top/small/test_stress top/large/test_selftest top/large/test_regs \
             top/large/test_counters top/large/test_held_data top/large/test_lockstep
include $(ROOT)/tools/coverage.mk

# Layout and its sign-off checks
include $(ROOT)/tools/pnr.mk
