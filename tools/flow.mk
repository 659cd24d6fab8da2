# Tool commands of the Pumlumon-DCLS flow

PYTHON ?= python3
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120
LIB_DIR = $(BUILD)/lib
SDC := $(SRC)/syn/pml_core.sdc

# Lint one build with Verilator and slang (list, top, output folder)
define lint_build
mkdir -p $3; status=0; \
echo "lint: $2, Verilator -Wall"; \
verilator --lint-only -Wall --assert --top-module $2 -F $1 $(SRC)/rtl/lint.vlt > $3/verilator.log 2>&1 \
  || { grep -E '^%(Warning|Error)' $3/verilator.log; status=1; }; \
echo "lint: $2, slang"; \
slang --quiet --top $2 -F $1 -f $(SRC)/rtl/lint_slang.f -Wextra -Werror > $3/slang.log 2>&1 \
  || { grep -E '(error|warning):' $3/slang.log; status=1; }; \
if [ $$status -ne 0 ]; then echo "lint: $2 FAILED, logs in $3"; fi; \
exit $$status
endef

# Elaborate one build with gatesyn lint (list, top, output folder)
# Every warning counts as a finding, as do the refusals of the chip rules.
define elab_build
mkdir -p $3; echo "elab: $2"; \
gatesyn --run-record $3/run.json lint --top $2 --rules chip --no-latches --portable -F $1 > $3/elab.log 2>&1; \
status=$$?; \
if [ $$status -ne 0 ] || grep -qE '^(ERROR|Warning)' $3/elab.log; then \
  grep -vE '^(generated-by|Note: \[BASE-00[89]\])' $3/elab.log; \
  echo "elab: $2 FAILED (exit $$status), log in $3/elab.log"; exit 1; \
fi
endef

# Run one job in Poppy with cocotb (folder, list, top, modules, Python path,
# parameter set)
# A failed test still exits 0, so run_tests.py reads results.xml and the log,
# where SIM_ERRORS matches a $error, a $fatal or a failed assertion.
SIM_ERRORS := '^(ERROR|FATAL):\s*(.*)'

define sim_job
rm -rf $1 && mkdir -p $1 && cd $1 && start=$$SECONDS && \
PY=$$($(PYTHON) -m cocotb_tools.config --python-bin) && \
LIBPY=$$(cocotb-config --libpython) && \
ENTRY=$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point) && \
VPI=$$(cocotb-config --lib-name-path vpi icarus) && \
COCOTB_TEST_MODULES=$4 COCOTB_TOPLEVEL=$3 COCOTB_RANDOM_SEED=$(SEED) \
$(if $(FILTER),COCOTB_TEST_FILTER='$(FILTER)') \
PML_BUILD=$6 PYGPI_PYTHON_BIN=$$PY GPI_USERS="$$LIBPY;$$ENTRY" PYTHONPATH=$5 \
PYTHONPYCACHEPREFIX=$(BUILD)/pycache PYTHONUNBUFFERED=1 \
timeout -k 30 $(TEST_TIMEOUT) poppy sim -F $2 $(if $(shell grep -s '^--top' $2),,--top $3) \
  --timescale 1ns/1ps -vpi $$VPI --seed $(SEED) --threads 1 \
  --two-state=random:$(SEED) --two-state-module $3 > sim.log 2>&1; \
status=$$?; echo $$((SECONDS - start)) > seconds; echo $$status > rc
endef

# Unpack the slow-corner libraries into the build folder, each through a file
# of its own, so that two make runs started together do not share one
synth-libs:
	@mkdir -p $(LIB_DIR)
	@for lib in $(SLOW_LIBS); do \
	  source=$(ASAP7_LIBS)/asap7sc7p5t_$$lib.lib; \
	  target=$(LIB_DIR)/asap7sc7p5t_$$lib.lib; \
	  if [ -f $$target ]; then continue; fi; \
	  part=$$target.$$$$.part; \
	  if [ -f $$source.gz ]; then gunzip -c $$source.gz > $$part; \
	  elif [ -f $$source ]; then cp $$source $$part; \
	  else echo "synth: $$source is missing"; exit 1; fi; \
	  mv -f $$part $$target; \
	done

# Synthesize one top (list, top, output folder, further options, label)
define synth_run
{ mkdir -p $3 && echo "synth: $2$(if $5, $5)" && \
gatesyn $(ROOT)/tools/synth.tcl -top $2 -list $1 -libs $(LIB_DIR) -out $3 -sdc $(SDC) \
  -threads $(JOBS) $4 > $3/synth.log 2>&1 \
  || { tail -20 $3/synth.log; echo "synth: $2 FAILED, log in $3/synth.log"; exit 1; }; }
endef

# Synthesize a top, report its named paths, and fail on a negative worst
# slack, a layout estimate that misses the clock or one that is not given
define synth_top
$(call synth_run,$1,$2,$3) && \
sed -n 's/^Note: \[FLOW-040\] /  estimate: /p' $3/synth.log && \
sed 's/^/  /' $3/summary.txt && \
echo "  reports in $3" && \
status=0 && \
if grep -qE 'not found|no path' $3/summary.txt; then echo "synth: $2 lacks a named path"; status=1; fi && \
slack=$$(sed -n 's/^worst slack (ps) *//p' $3/summary.txt) && \
if [ -z "$$slack" ]; then echo "synth: $2 gives no worst slack"; status=1; \
elif awk -v slack="$$slack" 'BEGIN { exit !(slack < 0) }'; then \
  echo "synth: $2 worst slack $$slack ps, target not negative, MISSED"; status=1; \
else echo "synth: $2 worst slack $$slack ps, target not negative, met"; fi && \
if grep -q '^Note: \[FLOW-040\] .* is met with ' $3/synth.log; then echo "synth: $2 layout estimate meets the clock"; \
else echo "synth: $2 layout estimate does not meet the clock, or is missing, MISSED"; status=1; fi && \
exit $$status
endef

# Measure the sparse buffer at M and at the window, without the 64-register
# file (data and check arrays) and the flags that mark its written registers.
# The scrub codeword register and its decoder are left out as well, because
# the scrubber reads only the file.
CSR_SOURCES := pkg/pml_pkg.sv common/pml_ram_ar.sv common/pml_ecc_enc.sv common/pml_word_enc.sv \
               common/pml_word_syn.sv common/pml_word_fix.sv common/pml_word_dec.sv chan/pml_csr.sv
CSR_KEEP := -keep 'pml_ram_ar pml_word_dec' \
            -measure 'u_file/* u_file_check/* written_r* scrub_word_r* u_scrub_dec/*'

define synth_csr
mkdir -p $1 && \
printf '$(SRC)/rtl/%s\n' $(CSR_SOURCES) > $1/csr.f && \
status=0 && \
$(foreach build,$(BUILDS),\
  { $(call synth_run,$1/csr.f,pml_csr,$1/$(build)_m,$(CSR_KEEP) $(addprefix -param ,$(CSR_PARAMS_$(build)) SLOTS=$(CSR_M_$(build))),$(CSR_PARAMS_$(build)) SLOTS=$(CSR_M_$(build))) && \
  $(call synth_run,$1/csr.f,pml_csr,$1/$(build)_n,$(CSR_KEEP) $(addprefix -param ,$(CSR_PARAMS_$(build)) SLOTS=$(CSR_N_$(build))),$(CSR_PARAMS_$(build)) SLOTS=$(CSR_N_$(build))) && \
  awk -v build=$(build) -v limit=$(CSR_RATIO_LIMIT) \
    '/area remaining/ { area[FILENAME ~ /_m\// ? "m" : "n"] = $$4 } \
    END { ratio = 100 * area["m"] / area["n"]; \
      printf "synth: %s sparse buffer %.1f um2 at M, %.1f um2 at N, ratio %.1f%%, target %d%% %s\n", \
        build, area["m"], area["n"], ratio, limit, ratio <= limit ? "met" : "MISSED"; \
      exit ratio > limit }' \
    $1/$(build)_m/summary.txt $1/$(build)_n/summary.txt; } || status=1; ) \
exit $$status
endef
