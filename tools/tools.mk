# Team tool commands, included by the top-level Makefile

# Simulator
SIM          ?= poppy sim
SIM_VERSION   = poppy --version
SIM_RANDOM    = --two-state=random:$(SEED) --two-state-module $(TOP)

# make test keeps each bench's compiled build in one folder for all its tests. The
# planted faults stay out of it, because every faulty copy builds once and would
# only replace make test's entry of the same name.
SIM_CACHE     = --cache $(BUILD)/sim-cache

test: SIM += $(SIM_CACHE)

# Build parameters of the small build and of the eight-antenna build
SMALL_PARAMS  = -G N_ANT=2 -G QAM_MAX=1 -G KMAX=4
EIGHT_PARAMS  = -G N_ANT=8

# Macro models stay black boxes, so only their ports are read
MACRO_NAMES   = $(basename $(notdir $(file < rtl/macros.f)))
BLACKBOXES    = $(addprefix --blackbox ,$(MACRO_NAMES))

# Synthesis front end for make elab: build S full, small and at eight antennas,
# then build J full and small
ELAB_TOOL     = gatesyn
elab_check    = gatesyn lint --top $(1) --rules chip --no-latches --no-async \
                --rising-only --no-three-state --portable $(BLACKBOXES) -f $(2) $(3)
ELAB          = { $(call elab_check,ank_mimo_s,rtl/ank_mimo_s.f) && \
                  $(call elab_check,ank_mimo_s,rtl/ank_mimo_s.f,$(SMALL_PARAMS)) && \
                  $(call elab_check,ank_mimo_s,rtl/ank_mimo_s.f,$(EIGHT_PARAMS)) && \
                  $(call elab_check,ank_mimo_j,rtl/ank_mimo_j.f) && \
                  $(call elab_check,ank_mimo_j,rtl/ank_mimo_j.f,$(SMALL_PARAMS)); }
