# Line and branch coverage of rtl/ in Verilator

COVERAGE_JOBS ?= $(JOBS)
COV_DIR       := $(BUILD)/coverage
COV_SCRIPT    := python3 dv/coverage/run_coverage.py
COV_SOURCES    = $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv dv/tb/* dv/tbj/* dv/unit/*/* \
                 dv/formal/*/*.sv dv/formal/*/files.f) $(COV_DIR)/exclusions.vlt
COV_RUN_INPUTS = $(wildcard dv/model/*.py dv/tests/cases/*.json dv/tb/tests.txt dv/tbj/tests.txt)

# Verilator writes the C++ only, so its compiles share make's job slots. Keep the default
# target flags, because gcc 12 miscompiles under -march=native.
#
# Modules stay classes of their own (-fno-inline), so the instances of a module share
# its code. Flattened, the eight-antenna top-level bench came to 348 MB of C++ behind
# a 14 MB header that every file reads. Kept apart it comes to 140 MB and builds in
# under half the CPU time, with the same coverage data point for point. Each
# compile spends about half a second before it reaches its own code, so the files
# are joined into four groups. Verilator joins them only where a group would take
# about ten files or more, so the smallest benches keep theirs apart.
COV_VERILATOR  = verilator --cc --exe --main --timing --assert --coverage-line \
                 --x-initial unique -Wno-fatal -Wno-lint -Wno-style -fno-inline \
                 --output-split 10000 --output-split-cfuncs 1000 --output-groups 4 \
                 --prefix Vtb -o Vtb

# The design's classes compile at -O1 on the top-level benches, which run 102 tests. Their
# runs took 3.7 to 4.4 times less CPU time than at -O0, and the compiles about a third
# more. The unit benches run one test each, the longest 43 s at -O0, so they stay at
# -O0. The testbench classes (tb_*) always compile at -O0, in a group of their own that
# run_coverage.py regroup splits off Verilator's groups. Their initial blocks become
# coroutines of up to 77,000 lines, on which gcc spends five times as long at -O1 as at
# -O0, and the runs spend little time in them.
COV_O1_BENCHES = tb_top tb_top_small tb_top_eight tb_top_j
cov_opt        = $(if $(filter $(notdir $(@D)),$(COV_O1_BENCHES)),-O1,-O0)
COV_CXX        = OPT_FAST=$(cov_opt) OPT_SLOW=-O0 OPT_GLOBAL=-O0

# The runtime is compiled once, at -O2, which took a sixth off a top-level run at -O0
# for about 10 s more compile time
COV_RUNTIME_CXX = OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2

# Under make -j the builds and runs take the caller's job slots, else COVERAGE_JOBS
COV_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(COVERAGE_JOBS))

.PHONY: coverage coverage-runs

coverage:
	mkdir -p $(COV_DIR)
	$(COV_SCRIPT) exclusions --out $(COV_DIR)/exclusions.vlt
	$(COV_SCRIPT) rules --out $(COV_DIR) > $(COV_DIR)/rules.mk
	$(MAKE) -k $(COV_JOBS) COV_RULES=$(COV_DIR)/rules.mk coverage-runs; \
		runs=$$?; $(COV_SCRIPT) check --out $(COV_DIR) && exit $$runs

ifdef COV_RULES
include $(COV_RULES)

coverage-runs: $(addsuffix /result,$(addprefix $(COV_DIR)/,$(COV_TESTS)))

# The simulator's runtime is the same for every bench, so it is compiled once, from the
# makefile of a small bench verilated for it alone (top, file list), and every bench
# links that copy in place of its own. It waits for no other build, so make starts it
# among the first jobs.
define cov_runtime
	rm -rf $(@D)
	mkdir -p $(@D)/bench
	$(COV_VERILATOR) --top-module $(1) -f $(2) $(COV_DIR)/exclusions.vlt --Mdir $(@D)/bench \
		> $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
	+$(MAKE) -C $(@D)/bench -f Vtb.mk -f $(abspath dv/coverage/runtime.mk) $(COV_RUNTIME_CXX) \
		RUNTIME_DIR=$(abspath $(@D)) runtime >> $(@D)/build.log 2>&1 \
		|| { tail -20 $(@D)/build.log; exit 1; }
	touch $@
endef

# C++ of one bench and parameter set: top, file list, parameters
define cov_verilate
	rm -rf $(@D)
	mkdir -p $(@D)
	$(COV_VERILATOR) --top-module $(1) -f $(2) $(3) $(COV_DIR)/exclusions.vlt \
		--Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
	$(COV_SCRIPT) regroup --out $(@D) >> $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
endef

# Its build, with the shared runtime
define cov_compile
	+$(MAKE) -C $(@D) -f Vtb.mk -f $(abspath dv/coverage/bench.mk) $(COV_CXX) \
		VM_GLOBAL_FAST= VM_GLOBAL_SLOW= \
		VK_USER_OBJS="$$(echo $(abspath $(COV_DIR))/runtime/*.o)" >> $(@D)/build.log 2>&1 \
		|| { tail -20 $(@D)/build.log; exit 1; }
endef

# Run of one test on its bench's build
define cov_run
	$(COV_SCRIPT) run --test $(1) --binary $< --out $(@D) --seed $(SEED) --vectors $(VECTORS)
endef
endif
