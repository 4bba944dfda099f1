# Ankogel-MIMO build and test entry points

TOP     ?= ank_mimo_s
RTL_F   ?= rtl/ank_mimo_s.f
SEED    ?= 1
BUILD   ?= build
ONLY    ?=
JOBS    ?= $(shell nproc)
# Generated vectors, kept for every stage and test that runs the same case
VECTORS ?= $(BUILD)/vectors

include tools/tools.mk
include tools/targets.mk
include tools/gatesim.mk
include tools/pnr.mk
include dv/coverage/coverage.mk

# The build J tests start their own top from a random state
SIM_RANDOM_J = $(subst $(TOP),ank_mimo_j,$(SIM_RANDOM))

.PHONY: all lint lint-verilator lint-slang test long accuracy elab formal formal-long model mutants pnr clean print-tools

all: lint test elab

# Lint: Verilator with every warning, then slang, on the full and the small build of
# build S and build J, and on the eight-antenna build S. Each run is a target of its
# own, so make -j runs them side by side, the longest first.
SMALL_BUILD = N_ANT=2 QAM_MAX=1 KMAX=4
EIGHT_BUILD = N_ANT=8
TOP_J       = ank_mimo_j
RTL_F_J     = rtl/ank_mimo_j.f
LINT_BUILDS = eight full j small j_small

lint_top    = $(if $(filter j%,$(1)),$(TOP_J),$(TOP))
lint_files  = $(if $(filter j%,$(1)),$(RTL_F_J),$(RTL_F))
lint_params = $(if $(filter eight,$(1)),$(EIGHT_BUILD),$(if $(filter %small,$(1)),$(SMALL_BUILD)))

LINT_VERILATOR = $(addprefix lint-verilator-,$(LINT_BUILDS))
LINT_SLANG     = $(addprefix lint-slang-,$(LINT_BUILDS))

.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)

lint: lint-verilator lint-slang

lint-verilator: $(LINT_VERILATOR)

lint-slang: $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	verilator --lint-only -Wall --top-module $(call lint_top,$*) \
		$(addprefix -G,$(call lint_params,$*)) -f $(call lint_files,$*) rtl/lint.vlt

$(LINT_SLANG): lint-slang-%:
	slang --top $(call lint_top,$*) $(addprefix -G ,$(call lint_params,$*)) -f $(call lint_files,$*)

# Model tests, unit benches and top-level tests
test:
	SIM="$(SIM)" SIM_RANDOM="$(SIM_RANDOM)" SIM_RANDOM_J="$(SIM_RANDOM_J)" SIM_SMALL="$(SMALL_PARAMS)" SIM_EIGHT="$(EIGHT_PARAMS)" python3 dv/run_tests.py --build $(BUILD)/test --seed $(SEED) \
		--jobs $(JOBS) --vectors $(VECTORS) $(if $(ONLY),--only $(ONLY))

# Long runs outside CI: the throughput measurement over 16 full packets
long:
	SIM="$(SIM)" SIM_RANDOM="$(SIM_RANDOM)" SIM_RANDOM_J="$(SIM_RANDOM_J)" SIM_SMALL="$(SMALL_PARAMS)" SIM_EIGHT="$(EIGHT_PARAMS)" python3 dv/run_tests.py \
		--build $(BUILD)/long --seed $(SEED) --no-units \
		--list dv/tb/tests_long.txt,dv/tbj/tests_long.txt --timeout 7200 --jobs $(JOBS) --gen-jobs $(JOBS) \
		$(if $(ONLY),--only $(ONLY))

# Error-rate and LLR agreement targets on the RTL, outside CI, on the full build,
# on the eight-stream build, on the full build with priors and on drifting packets
# with pilot tracking, the last two at the full build's SNR. Then the float model
# with priors against the exact soft-in soft-out detector, reported. SNR=dB skips the search of the full build,
# SNR_EIGHT=dB that of the eight-stream build.
accuracy:
	SIM="$(SIM)" python3 dv/model/accuracy.py --vectors 200000 --jobs $(JOBS) \
		--build $(BUILD)/accuracy $(if $(SNR),--snr $(SNR))
	SIM="$(SIM)" SIM_EIGHT="$(EIGHT_PARAMS)" python3 dv/model/accuracy.py --n-ant 8 \
		--vectors 200000 --jobs $(JOBS) --build $(BUILD)/accuracy_eight \
		$(if $(SNR_EIGHT),--snr $(SNR_EIGHT))
	SIM="$(SIM)" python3 dv/model/accuracy.py --apriori --vectors 200000 --jobs $(JOBS) \
		--build $(BUILD)/accuracy_apriori \
		$(if $(SNR),--snr $(SNR),--snr-from $(BUILD)/accuracy/summary.json)
	SIM="$(SIM)" python3 dv/model/accuracy.py --pilot --vectors 200000 --jobs $(JOBS) \
		--build $(BUILD)/accuracy_pilot \
		$(if $(SNR),--snr $(SNR),--snr-from $(BUILD)/accuracy/summary.json)
	SIM="$(SIM)" python3 dv/model/accuracy.py --kauto --vectors 200000 --jobs $(JOBS) \
		--build $(BUILD)/accuracy_kauto \
		$(if $(SNR),--snr $(SNR),--snr-from $(BUILD)/accuracy/summary.json)
	python3 dv/model/accuracy.py --siso --vectors 20000 --jobs $(JOBS) --build $(BUILD)/accuracy_siso

# Synthesis reads the whole design: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB) > $(BUILD)/elab/elab.log 2>&1 || (tail -40 $(BUILD)/elab/elab.log; exit 1)
	tail -5 $(BUILD)/elab/elab.log

# Proofs, one task per processor. A task gets 10 minutes of CPU time, so that one
# slowed by other jobs is not cut short, and at most half an hour of wall time.
formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --cpu-timeout 600 --timeout 1800 \
		--jobs $(JOBS) $(if $(ONLY),--only $(ONLY))

# Proofs of dv/formal/long_proofs.txt, outside CI. A task gets an hour of CPU time, so
# one starved by other jobs is not cut short, and at most three hours of wall time.
formal-long:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal-long --long --cpu-timeout 3600 \
		--timeout 10800 $(if $(ONLY),--only $(ONLY))

# Murphi models of the build J ring and retire path, outside CI
model:
	python3 dv/model_check/run_model.py --build $(BUILD)/model

# Planted faults, each on a copy of the RTL
mutants:
	SIM="$(SIM)" python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) \
		--vectors $(VECTORS) $(if $(ONLY),--only $(ONLY))

clean:
	rm -rf $(BUILD)

# CI stages side by side under one jobserver, so that each stage's tail overlaps the
# others' work: make -k -j N --output-sync=recurse ci. Each stage prints its output
# whole when it ends, then its time; a failed stage fails ci.
CI_STAGES = coverage formal test mutants lint elab
CI_TARGETS = $(addprefix ci-,$(CI_STAGES))

.PHONY: ci $(CI_TARGETS)

ci: $(CI_TARGETS)

$(CI_TARGETS): ci-%:
	@python3 .ci/stage.py $* $(MAKE) --no-print-directory $*

# Commands the flow needs on the machine
print-tools:
	@echo verilator verilator_coverage lcov g++ slang sby yosys eqy python3 $(firstword $(SIM)) $(ELAB_TOOL)
