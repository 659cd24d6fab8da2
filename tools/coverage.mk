# Verilator coverage runs of the test jobs

# The including Makefile defines TEST_JOBS and the job_* functions first, and
# this file mirrors that job list with one Verilator model per file list and
# top, shared by every test module that runs on it.

COV_DIR := $(BUILD)/coverage
COV_SEED ?= $(SEED)
COV_OPT ?= -O1
COV_TIMEOUT ?= $(TEST_TIMEOUT)
COV_LIMIT ?= 90
COV_SCRIPT := $(PYTHON) $(ROOT)/dv/coverage/coverage.py
COV_EXCLUSIONS ?= $(ROOT)/dv/coverage/exclusions.txt
COV_KNOWN ?= $(ROOT)/dv/coverage/known_differences.txt

# Verilator messages that fail the test that was running, message in the last group
COV_ERRORS := '^(\[[0-9]+\] )?%(Error|Fatal)[^:]*: (.*)'

COV_VERILATE := verilator --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --coverage-line --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style $(COV_OPT)
# Code that runs once (coverage set-up, initial values) is compiled without
# optimisation: its largest function took the Large model over 15 minutes at -O1
COV_SLOW_OPT ?= -O0
COV_MAKE_OPT := OPT_FAST=$(COV_OPT) OPT_SLOW=$(COV_SLOW_OPT) OPT_GLOBAL=$(COV_OPT)
COV_RUNTIME_OBJS := verilated verilated_dpi verilated_vpi verilated_cov verilated_covergroup verilated_threads

# Name one model per file list and top
cov_model = $(if $(call job_is_top,$1),top-$(call job_set,$1),$(call job_word,$1,2)-$(notdir $(basename $(call job_list,$1))))
COV_MODELS :=

define cov_declare
ifeq ($$(filter $2,$$(COV_MODELS)),)
COV_MODELS += $2
COV_LIST_$2 := $$(call job_list,$1)
COV_TOP_$2 := $$(call job_top,$1)
endif
COV_MODEL_$1 := $2
endef

$(foreach job,$(TEST_JOBS),$(eval $(call cov_declare,$(job),$(call cov_model,$(job)))))

.PHONY: coverage coverage-jobs coverage-models

# Build and run every job under Verilator, then merge and check the totals
coverage:
	@start=$$SECONDS; \
	echo "coverage: $(words $(TEST_JOBS)) jobs on $(words $(COV_MODELS)) Verilator models, $(JOBS) cores, seed $(COV_SEED)"; \
	mkdir -p $(COV_DIR) && cat $(wildcard $(KNOWN) $(COV_KNOWN)) /dev/null > $(COV_DIR)/known.txt; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) coverage-jobs; \
	status=0; \
	$(RUN_TESTS) total --known $(COV_DIR)/known.txt $(TEST_JOBS:%=$(COV_DIR)/run/%) || status=1; \
	$(COV_SCRIPT) report --root $(SRC) --out $(COV_DIR) --limit $(COV_LIMIT) \
	  --exclusions $(COV_EXCLUSIONS) $(foreach build,$(BUILDS),--build $(build)) $(TEST_JOBS:%=$(COV_DIR)/run/%) \
	  || status=1; \
	echo "coverage: $$( [ $$status -eq 0 ] && echo passed || echo FAILED ) in $$((SECONDS - start)) s"; \
	exit $$status

# Start the longest jobs first, so that none of them is left running alone at
# the end. COV_FIRST, set by the including Makefile, names them.
COV_ORDER := $(filter $(TEST_JOBS),$(COV_FIRST)) $(filter-out $(COV_FIRST),$(TEST_JOBS))

coverage-jobs: $(COV_ORDER:%=$(COV_DIR)/run/%/rc)

# Start no top-level job before every top model is built. The Large model
# compiles longest, and without this the Small jobs take every core first and
# the longest Large jobs start last.
COV_TOP_MODELS := $(foreach build,$(BUILDS),$(COV_DIR)/model/top-$(build)/Vtop)
$(foreach job,$(filter top/%,$(COV_ORDER)),$(COV_DIR)/run/$(job)/rc): | $(COV_TOP_MODELS)

coverage-models: $(COV_MODELS:%=$(COV_DIR)/model/%/Vtop)

# Compile the Verilator runtime once for every model
$(COV_DIR)/runtime/done:
	@rm -rf $(@D) && mkdir -p $(@D) && cd $(@D) && \
	echo "coverage: Verilator runtime" && \
	printf 'module coverage_runtime;\nendmodule\n' > coverage_runtime.sv && \
	$(COV_VERILATE) --top-module coverage_runtime -Mdir obj coverage_runtime.sv \
	  $$(cocotb-config --share)/lib/verilator/verilator.cpp > verilate.log 2>&1 && \
	$(MAKE) --no-print-directory -C obj -f Vtop.mk $(COV_MAKE_OPT) $(COV_RUNTIME_OBJS:%=%.o) > make.log 2>&1 \
	  || { tail -20 verilate.log make.log; echo "coverage: Verilator runtime FAILED"; exit 1; }
	@touch $@

# Verilate one model, then compile it on the jobs that make grants
# The runtime objects are copied in after Verilator writes Vtop.mk, so that they
# are newer than it and are not compiled again.
.SECONDEXPANSION:
$(COV_DIR)/model/%/Vtop: $(COV_DIR)/runtime/done $$(COV_LIST_$$*) $(wildcard $(SRC)/rtl/*/*.sv) \
    $$(wildcard $$(dir $$(COV_LIST_$$*))*.sv)
	@rm -rf $(@D) && mkdir -p $(@D) && start=$$SECONDS && \
	echo "coverage: verilating $(COV_TOP_$*) from $(patsubst $(SRC)/%,%,$(COV_LIST_$*))" && \
	LIB=$$(cocotb-config --lib-dir) && \
	cd $(@D) && $(COV_VERILATE) -Mdir obj -F $(COV_LIST_$*) \
	  $(if $(shell grep -s '^--top' $(COV_LIST_$*)),,--top-module $(COV_TOP_$*)) \
	  -LDFLAGS "-Wl,-rpath,$$LIB -L$$LIB -lcocotbvpi_verilator" \
	  $$(cocotb-config --share)/lib/verilator/verilator.cpp > verilate.log 2>&1 \
	  || { grep -E '^%Error' verilate.log | head -20; echo "coverage: $* FAILED to verilate, log in $(@D)"; exit 1; }
	@cp $(COV_RUNTIME_OBJS:%=$(COV_DIR)/runtime/obj/%.o) $(COV_RUNTIME_OBJS:%=$(COV_DIR)/runtime/obj/%.d) $(@D)/obj/
	+@$(MAKE) --no-print-directory -C $(@D)/obj -f Vtop.mk $(COV_MAKE_OPT) > $(@D)/make.log 2>&1 \
	  || { grep -E 'error' $(@D)/make.log | head -20; echo "coverage: $* FAILED to compile, log in $(@D)"; exit 1; }
	@ln -sf obj/Vtop $@
	@echo "coverage: model $* built"

# Run one job on its model; a failed job never stops make, so that every job runs
$(COV_DIR)/run/%/rc: $$(COV_DIR)/model/$$(COV_MODEL_$$*)/Vtop FORCE
	@rm -rf $(@D) && mkdir -p $(@D) && cd $(@D) && start=$$SECONDS && \
	COCOTB_TEST_MODULES=$(call job_module,$*) COCOTB_TOPLEVEL=$(call job_top,$*) \
	COCOTB_RANDOM_SEED=$(COV_SEED) $(if $(FILTER),COCOTB_TEST_FILTER='$(FILTER)') \
	PML_BUILD=$(call job_set,$*) PYGPI_PYTHON_BIN=$$($(PYTHON) -m cocotb_tools.config --python-bin) \
	GPI_USERS="$$(cocotb-config --libpython);$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point)" \
	PYTHONPATH=$(call job_dir,$*):$(SRC)/dv PYTHONPYCACHEPREFIX=$(COV_DIR)/pycache PYTHONUNBUFFERED=1 \
	timeout -k 30 $(COV_TIMEOUT) $(COV_DIR)/model/$(COV_MODEL_$*)/Vtop \
	  +verilator+rand+reset+2 +verilator+seed+$(COV_SEED) +verilator+error+limit+100000 \
	  +verilator+coverage+file+coverage.dat > sim.log 2>&1; \
	status=$$?; \
	echo $$((SECONDS - start)) > seconds; echo $$status > rc
	@$(RUN_TESTS) job --known $(COV_DIR)/known.txt --errors $(COV_ERRORS) --set $(call job_set,$*) \
	  --modules $(call job_module,$*) --name $* $(@D)
