export KNP_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM = asap7

# the whole design for make synth, one unit at a time for make pnr
KNP_UNIT ?= knp_ifu
export DESIGN_NAME = $(KNP_UNIT)
export DESIGN_NICKNAME = $(KNP_UNIT)

export VERILOG_FILES = $(addprefix $(KNP_ROOT)/, \
    $(shell cat $(KNP_ROOT)/rtl/knp_ifu.f) \
    $(filter-out %stubs.sv,$(shell cat $(KNP_ROOT)/syn/knp_syn.f)))
export SDC_FILE = $(KNP_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The flattened design did not map within the memory of the machine, so the
# whole design keeps its module hierarchy and ABC maps one module at a time
# with the speed script. The netlist is still timed as a whole. The micro-op
# cache alone did not map flat within 85 minutes, and maps hierarchically in
# about an hour.
ifneq ($(filter $(KNP_UNIT),knp_ifu knp_uc),)
export SYNTH_HIERARCHICAL = 1
endif

# The L0 BTB (64 entries compared at once) and the micro-op queue (16 writes
# and 8 reads a cycle) are flop arrays by design, yet Yosys still lists them
# as memories of up to 12,288 bits. Every array read through one port sits
# behind knp_ram_sp and is on macros above 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 12288
export ADDER_MAP_FILE :=

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC

# macros that knp_ram_macro can select
KNP_FAKERAMS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x34 \
    fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram_32x46 \
    fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach ram,$(KNP_FAKERAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(KNP_FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# utilization and placement density per unit, as unit:utilization:density
# The aligner was stopped twice in detailed routing at 40% and 0.60, with
# 5,955 violations at 90% of the router's first pass, and gets 30% and 0.50
# so that its cells are spread over more routing tracks.
# The ITLB's global routing ended congested at 40% and 0.60 after the
# timing repair had buffered its lookup paths, and it gets 30% and 0.50 too.
# The BPU has 3,727 port bits, which need a die perimeter of 358 um at the
# pin spacing of the flow (two tracks on M4 and M5). Its utilization is set
# by the pins instead of the cells, and the core comes out at 91 um square.
KNP_FLOORPLANS = \
    knp_ifu:40:0.55 \
    knp_regs:40:0.60 \
    knp_align:30:0.50 \
    knp_dec:40:0.60 \
    knp_uq:40:0.60 \
    knp_ftq:40:0.60 \
    knp_bpu:17:0.60 \
    knp_itlb:30:0.50 \
    knp_icache:40:0.55 \
    knp_btb:40:0.55 \
    knp_perc:40:0.55 \
    knp_ind:40:0.55 \
    knp_uc:40:0.55
KNP_FLOORPLAN = $(subst :, ,$(filter $(KNP_UNIT):%,$(KNP_FLOORPLANS)))
ifeq ($(words $(KNP_FLOORPLAN)),3)
export CORE_UTILIZATION = $(word 2,$(KNP_FLOORPLAN))
export PLACE_DENSITY = $(word 3,$(KNP_FLOORPLAN))
else
$(error no floorplan for unit $(KNP_UNIT) in syn/config.mk)
endif
export MACRO_PLACE_HALO = 2 2

# Macro grids per unit, as unit:rows. The macro placer pushes its macro
# clusters against the nearest core edges as its last step, even with a
# fence inside the core, and the pins of those edges are then left behind
# the macros. In the perceptron, 28 hold buffers of such pins found no site
# within reach of detailed placement. A lower utilization alone would give a
# larger core with the macros still on its edges. These units therefore have
# their macros placed by syn/pnr_macro_grid.tcl in rows of column pairs,
# and the halos stay as they are. The macros of one master form a block, and
# the blocks are stacked up the core with the largest macro at the bottom.
# A list of rows (2,1,1) gives the rows of each block in that order.
# The perceptron's 16 macros stand in 3 rows of 3 pairs, which at 40%
# leaves channels of about 18 um between the pairs and beside the core edges
# and about 25 um above and below. The BTB's 16 macros stand in 2 rows of 4
# pairs, with channels of 24.6 um beside the pairs and 50.4 um above and
# below. The I-cache stacks its 256x256 data macros in 2 rows of 2 pairs
# (channels of 63.9 um) under one row of 4 pairs each of predecode and tag
# macros (36.6 um), with 24.2 um above and below every block. The micro-op
# cache's 288 macros of 32x46 stand in 16 rows of 9 pairs, with channels of
# 18.7 um beside the pairs and 46.2 um above and below.
KNP_MACRO_GRIDS = \
    knp_perc:3 \
    knp_btb:2 \
    knp_icache:2,1,1 \
    knp_uc:16
export KNP_MACRO_ROWS = $(word 2,$(subst :, ,$(filter $(KNP_UNIT):%,$(KNP_MACRO_GRIDS))))
ifneq ($(KNP_MACRO_ROWS),)
export MACRO_PLACEMENT_TCL = $(KNP_ROOT)/syn/pnr_macro_grid.tcl
endif

# Hold is repaired after clock tree synthesis and after global routing, and
# not after detailed routing. The routed wires of knp_perc left 67 macro
# write-data pins 6.4 ps short of the 50 ps hold time of the macros, so the
# units with macros repair hold to a margin of 20 ps.
ifneq ($(filter $(KNP_UNIT),knp_icache knp_btb knp_perc knp_ind knp_uc),)
export HOLD_SLACK_MARGIN = 20
endif

# The router's last iterations rarely clear a violation left by then and take
# minutes each, so it stops after ten. A violation left at the end fails
# make pnr.
export DETAILED_ROUTE_END_ITERATION = 10
