# Team tool commands, included by the top-level Makefile

# Simulator
SIM          ?= poppy sim
SIM_VERSION   = poppy --version
SIM_RANDOM    = --two-state=random:$(SEED) --two-state-module $(TOP)

# Synthesis front end for make elab
ELAB_TOOL     = gatesyn
ELAB          = gatesyn lint --top $(TOP) --rules chip --no-latches \
                --ours rtl/macros.f.ours -f $(RTL_F)
