# Layout and sign-off commands of the Pumlumon-DCLS flow

PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 4
PNR_EQ_WALL ?= 3600
PNR_GATE_TEST ?= test_egress
PNR_GATE_FILTER ?= egress_sustained
PNR_PORTS_large := 0 1
PNR_PORTS_small := 0
LAYPNR := $(shell command -v laypnr)
ASAP7_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SLOW_LIB_FILES = $(SLOW_LIBS:%=$(LIB_DIR)/asap7sc7p5t_%.lib)

# Run every step of one build, so that one report shows all that fails
pnr-%:
	@status=0; \
	for step in synth layout eq gate xstart; do \
	  start=$$SECONDS; \
	  $(MAKE) --no-print-directory pnr-$$step-$* || status=1; \
	  echo "pnr: $* $$step ended in $$((SECONDS - start)) s"; \
	done; \
	exit $$status

# Synthesize with the inner stages that guide the equivalence check
# The sources are copied first, so that every later step of the build, the
# proof included, reads the same text while the tree goes on changing.
pnr-synth-%: synth-libs
	@out=$(PNR_DIR)/$*/synth; rm -rf $$out $(PNR_DIR)/$*/rtl && mkdir -p $$out; \
	cp -r $(SRC)/rtl $(PNR_DIR)/$*/rtl; \
	echo "pnr: $* synthesis"; start=$$SECONDS; \
	gatesyn --top $(call top_of,$*) $(addprefix --lib ,$(SLOW_LIB_FILES)) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	  --same-polarity --threads $(PNR_CORES) --sdc $(SDC) --stages $$out/stages \
	  --stat $$out/stat.txt -o $$out/$(call top_of,$*).v -F $(PNR_DIR)/$*/rtl/$*.f > $$out/synth.log 2>&1 \
	  || { tail -20 $$out/synth.log; echo "pnr: $* synthesis FAILED, log in $$out/synth.log"; exit 1; }; \
	echo $$((SECONDS - start)) > $$out/seconds; \
	sed -n 's/^Note: \[FLOW-040\] /  estimate: /p' $$out/synth.log

# Place and route under the stock flow, from the netlist above
pnr-layout-%:
	@out=$(PNR_DIR)/$*/flow; rm -rf $$out && mkdir -p $$out && cd $$out; \
	echo "pnr: $* layout on $(PNR_CORES) threads, log in $$out/flow.log"; \
	test -x "$(LAYPNR)" || { echo "pnr: laypnr is not on PATH"; exit 1; }; \
	start=$$SECONDS; \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SRC)/syn/config.mk \
	  FLOW_HOME=$(FLOW_HOME) WORK_HOME=$$out PML_BUILD=$* \
	  PML_NETLIST=$(PNR_DIR)/$*/synth/$(call top_of,$*).v \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1; \
	status=$$?; echo $$((SECONDS - start)) > seconds; echo $$status > rc; \
	if [ $$status -ne 0 ]; then tail -30 flow.log; echo "pnr: $* layout FAILED (exit $$status)"; exit 1; fi
	@cd $(PNR_DIR)/$*/flow && \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SRC)/syn/config.mk \
	  FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(PNR_DIR)/$*/flow PML_BUILD=$* \
	  PML_NETLIST=$(PNR_DIR)/$*/synth/$(call top_of,$*).v PML_SIGNOFF_DIR=$(PNR_DIR)/$*/signoff \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) RUN_SCRIPT=$(SRC)/syn/signoff.tcl \
	  RUN_LOG_NAME_STEM=signoff run > signoff.log 2>&1 \
	  || { tail -20 signoff.log; echo "pnr: $* sign-off timing FAILED, log in $$PWD/signoff.log"; exit 1; }; \
	sed 's/^/  /' $(PNR_DIR)/$*/signoff/signoff.txt

# Prove the routed netlist equal to the RTL
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below the folder that it runs in. Both
# designs start from their resets held for six cycles, longer than the reset
# synchronizers, because many data registers have no reset and eqcheck finds
# no relation between the registers without one.
pnr-eq-%: synth-libs
	@dir=$(PNR_DIR)/$*; eq=$$dir/eq; rm -rf $$eq && mkdir -p $$eq; \
	routed=$$dir/flow/results/asap7/pml_$*/base/6_final.v; \
	test -f $$routed || { echo "pnr: $* has no routed netlist, so the equivalence check FAILED"; exit 1; }; \
	cp $$routed $$eq/routed.v; \
	echo "pnr: $* equivalence of the routed netlist, log in $$eq/eqcheck.log"; \
	gatesyn ref --top $(call top_of,$*) $(addprefix --lib ,$(SLOW_LIB_FILES)) -o $$eq/ref.v \
	  --findings $$eq/ref.findings -F $(PNR_DIR)/$*/rtl/$*.f > $$eq/ref.log 2>&1 \
	  || { tail -20 $$eq/ref.log; echo "pnr: $* reference FAILED"; exit 1; }; \
	{ echo "input_paths:"; \
	  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
	  echo "  - ['eq/routed.v', 'eq/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call top_of,$*)'"; \
	  echo "verilog_design2_top: '$(call top_of,$*)'"; \
	  echo "liberty_files: [$$(echo $(SLOW_LIB_FILES:%='%') | tr ' ' ',')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk'$(foreach port,$(PNR_PORTS_$*),, 'i_cop_clk[$(port)]')]"; \
	  echo "control_rule: off"; \
	  echo "reset: {i_rst_n: 0$(foreach port,$(PNR_PORTS_$*),, 'i_cop_rst_n[$(port)]': 0)}"; \
	  echo "reset_cycles: 6"; \
	  echo "hints: ['synth/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "report_json: 'eq/report.json'"; } > $$eq/job.yaml; \
	cd $$dir && start=$$SECONDS; \
	eqcheck --config eq/job.yaml > eq/eqcheck.log 2>&1; status=$$?; \
	echo $$((SECONDS - start)) > eq/seconds; echo $$status > eq/rc; \
	tail -3 eq/eqcheck.log | sed 's/^/  /'; \
	if [ $$status -ne 0 ]; then echo "pnr: $* equivalence FAILED (exit $$status)"; exit 1; fi

# Gate-level file list: the netlist, the cell models and no timing checks
define gate_list
mkdir -p $1 && { echo "-nospecify"; echo $2; ls $(ASAP7_MODELS)/*RVT*.v $(ASAP7_MODELS)/empty.v; } > $1/netlist.f
endef

# Run one top-level test on the synthesized netlist
pnr-gate-%:
	@dir=$(PNR_DIR)/$*/gate; netlist=$(PNR_DIR)/$*/synth/$(call top_of,$*).v; \
	test -f $$netlist || { echo "pnr: $* has no synthesized netlist, so the gate-level test FAILED"; exit 1; }; \
	echo "pnr: $* gate-level $(PNR_GATE_TEST) $(PNR_GATE_FILTER)"; \
	$(call gate_list,$(PNR_DIR)/$*/lists,$$netlist)
	@$(MAKE) --no-print-directory FILTER='$(PNR_GATE_FILTER)' pnr-gate-job-$*
	@$(RUN_TESTS) job --errors $(SIM_ERRORS) --set $* --modules $(PNR_GATE_TEST) \
	  --name pnr/$*/gate $(PNR_DIR)/$*/gate
	@$(RUN_TESTS) total $(PNR_DIR)/$*/gate | tail -1 | sed 's/^test:/pnr: $* gate-level/'

pnr-gate-job-%:
	@$(call sim_job,$(PNR_DIR)/$*/gate,$(PNR_DIR)/$*/lists/netlist.f,$(call top_of,$*),$(PNR_GATE_TEST),$(SRC)/dv/tests:$(SRC)/dv,$*)

# Check the control outputs of the routed netlist from an unknown start
# The run is four-state, so it takes none of the random two-state start of
# the other tests.
pnr-xstart-%:
	@dir=$(PNR_DIR)/$*/xstart; netlist=$(PNR_DIR)/$*/flow/results/asap7/pml_$*/base/6_final.v; \
	test -f $$netlist || { echo "pnr: $* has no routed netlist, so the X-start test FAILED"; exit 1; }; \
	echo "pnr: $* X-start on the routed netlist"; \
	rm -rf $$dir && $(call gate_list,$$dir,$$netlist) && cd $$dir && start=$$SECONDS && \
	PY=$$($(PYTHON) -m cocotb_tools.config --python-bin) && \
	LIBPY=$$(cocotb-config --libpython) && \
	ENTRY=$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point) && \
	VPI=$$(cocotb-config --lib-name-path vpi icarus) && \
	COCOTB_TEST_MODULES=test_xstart COCOTB_TOPLEVEL=$(call top_of,$*) COCOTB_RANDOM_SEED=$(SEED) \
	PML_BUILD=$* PYGPI_PYTHON_BIN=$$PY GPI_USERS="$$LIBPY;$$ENTRY" PYTHONPATH=$(SRC)/dv/gate \
	PYTHONPYCACHEPREFIX=$(BUILD)/pycache PYTHONUNBUFFERED=1 \
	timeout -k 30 $(TEST_TIMEOUT) poppy sim -F netlist.f --top $(call top_of,$*) \
	  --timescale 1ns/1ps -vpi $$VPI --seed $(SEED) --threads 1 > sim.log 2>&1; \
	status=$$?; echo $$((SECONDS - start)) > seconds; echo $$status > rc
	@$(RUN_TESTS) job --errors $(SIM_ERRORS) --set $* --modules test_xstart \
	  --name pnr/$*/xstart $(PNR_DIR)/$*/xstart
	@$(RUN_TESTS) total $(PNR_DIR)/$*/xstart | tail -1 | sed 's/^test:/pnr: $* X-start/'

# Print the figures of both builds
pnr-report:
	@$(PYTHON) $(ROOT)/tools/pnr_report.py --sdc $(SDC) $(BUILDS:%=$(PNR_DIR)/%)
