# Layout of one block on the ASAP7 platform of OpenROAD-flow-scripts

# Block
#
# BLOCK picks the block, and the caller passes its netlist as SYNTH_NETLIST_FILES.
# mimo_s_small is build S at two antennas, 16-QAM and K=4, qrd and qrd2 are the
# QRD at four and at two antennas, jobdma is the DMA of the full build J, and
# sorter is the sorter of the full build, the only place of its halves at K=16.
# Each block names its top, the top's parameters and its RAM macros. Its units
# are the modules that synthesis keeps, so that each is proved equal to its
# own RTL. Units of SYNTH_KEEP_MODULES are built where they stand, and units of
# SYNTH_SHARED_MODULES, which repeat many times, once for all their places.
# The QRD's CORDIC passes and CORDICs are units of their own, because the QRD
# with them is too large for one proof. At four antennas its stages, the last
# stage and their pass chains are units too, because the QRD's own logic
# around the passes did not decide within an hour in one proof. In the small
# build the phase multiplies of pilot tracking (the rotator's, each pair's R
# rotation and pilot tap) and the pilot unit's parts are units, because the
# layer stage with its R rotation did not decide within an hour in one proof.
#
# A leaf is a unit that holds one operator on at most 24 input bits, a squarer,
# a product by constants or a slice of a product, whose netlist the proof of
# the unit above did not match structurally. It is checked on every input value
# instead, and the units above it are proved with the leaf as a black box. The
# R rotation's products by a phasor part are split into a low and a high byte
# slice, and the pilot tap's products by PQ are leaves whole. The squarers are
# leaves only where the stages are units: at two antennas no output of the
# QRD reads them, so synthesis leaves them out and they have no module.
#
# A hinted unit's proof is guided by the stages of its own module synthesized
# alone. The QRD's top at four antennas, which holds the tone code and the cut,
# ran out of its memory share without them. The passes and chains took two to
# six times the CPU time with such hints, so the other units go without.
BLOCK ?= mimo_s_small
CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

block_top_mimo_s_small = ank_mimo_s
block_top_qrd          = ank_qrd
block_top_qrd2         = ank_qrd
block_top_jobdma       = ank_jobdma
block_top_sorter       = ank_sorter

block_params_mimo_s_small = N_ANT 2 QAM_MAX 1 KMAX 4
block_params_qrd          = N_ANT 4
block_params_qrd2         = N_ANT 2

qrd_units                 = ank_qrd ank_qrd_pass
qrd_shared                = ank_cordic_vec ank_cordic_rot
block_units_mimo_s_small  = ank_regs ank_ingest ank_col_scale $(qrd_units) ank_rstore ank_rotate \
                            ank_rotate_phase ank_layer ank_layer_rrot ank_layer_rrot_low \
                            ank_layer_rrot_high ank_pilot_tap ank_pilot_tap_pq ank_llr ank_out \
                            ank_pilot ank_pilot_acc ank_pilot_cordic ank_pilot_table
block_units_qrd           = $(qrd_units) ank_qrd_stage ank_qrd_last ank_qrd_chain ank_qrd_square
block_units_qrd2          = $(qrd_units)
block_shared_mimo_s_small = $(qrd_shared)
block_shared_qrd          = $(qrd_shared)
block_shared_qrd2         = $(qrd_shared)
block_leaves_mimo_s_small = ank_col_scale ank_layer_rrot_low ank_layer_rrot_high ank_pilot_tap_pq
block_leaves_qrd          = ank_qrd_square
block_hinted_qrd          = ank_qrd

block_macros_mimo_s_small = fakeram7_128x64 fakeram7_256x32 fakeregfile_128x64
block_macros_jobdma       = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

ifeq ($(block_top_$(BLOCK)),)
$(error BLOCK must be one of mimo_s_small, qrd, qrd2, jobdma or sorter)
endif

export PLATFORM         = asap7
export DESIGN_NAME      = $(block_top_$(BLOCK))
export DESIGN_NICKNAME  = $(BLOCK)
export VERILOG_TOP_PARAMS = $(block_params_$(BLOCK))
export SYNTH_KEEP_MODULES = $(block_units_$(BLOCK))
export SYNTH_SHARED_MODULES = $(block_shared_$(BLOCK))
export EQ_LEAF_MODULES  = $(block_leaves_$(BLOCK))
export EQ_HINTED_MODULES = $(block_hinted_$(BLOCK))
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(CONFIG_DIR)../ank.sdc

# Corners
export CORNER           = WC
export CORNERS          = WC BC

# Macros
MACRO_NAMES             = $(block_macros_$(BLOCK))
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# RAM macros are placed by script, in back-to-back columns whose pin sides
# face channels of cells, with each pin column at the track phase that routes
# clean
ifneq ($(MACRO_NAMES),)
export MACRO_PLACEMENT_TCL = $(CONFIG_DIR)macro_columns.tcl
endif

# Floorplan and placement
export CORE_UTILIZATION  ?= 50
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# The reset joins timing once placement has buffered it
export PRE_CTS_TCL      = $(CONFIG_DIR)reset_timing.tcl

# The DMA's many port paths need more hold buffers than the flow's repair adds
ifeq ($(BLOCK),jobdma)
export POST_CTS_TCL     = $(CONFIG_DIR)hold_repair.tcl
endif

# Slack of each corner and unrouted nets beside the flow's own report
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)final_report.tcl

# Threads: every core, up to the caller's limit
MAX_CORES ?= $(shell nproc)
export NUM_CORES := $(shell cores=$$(nproc); echo $$(( cores < $(MAX_CORES) ? cores : $(MAX_CORES) )))
