export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

# BUILD VARIANT
# Flow variant r builds a block as it is instantiated in Linhares-PSD-R, and every other flow
# variant as in Linhares-PSD-C.
LH_VARIANT = $(if $(filter r,$(FLOW_VARIANT)),r,c)
LH_VARIANT_BLOCKS = lh_ring lh_sched lh_cstore lh_out
ifneq ($(filter $(LH_VARIANT_BLOCKS),$(DESIGN_NAME)),)
export VERILOG_TOP_PARAMS = Variant lh_pkg::Variant$(if $(filter r,$(LH_VARIANT)),R,C)
else ifeq ($(LH_VARIANT),r)
$(error $(DESIGN_NAME) is the same in both variants and has no flow variant r)
endif

# STAGE PAIRS
# The five stage pairs of the transform differ by their Stage parameter, and flow variants s1 to
# s5 build them.
LH_STAGE = $(patsubst s%,%,$(filter s1 s2 s3 s4 s5,$(FLOW_VARIANT)))
ifeq ($(DESIGN_NAME),lh_fft_pair)
ifeq ($(LH_STAGE),)
$(error lh_fft_pair is built as flow variant s1 to s5)
endif
export VERILOG_TOP_PARAMS = Stage $(LH_STAGE)
endif

# UNIT GLUE
# Flow variant glue builds the logic of lh_fft or lh_of that lies outside the submodules, which
# are blocks of their own.
LH_GLUE_PARTS_lh_fft = lh_fft_input lh_fft_pair lh_fft_split lh_fft_isplit lh_fft_energy
LH_GLUE_PARTS_lh_of = lh_of_fetch lh_of_product lh_of_peak lh_of_refine lh_of_check
ifeq ($(FLOW_VARIANT),glue)
ifeq ($(LH_GLUE_PARTS_$(DESIGN_NAME)),)
$(error $(DESIGN_NAME) has no flow variant glue)
endif
export LH_GLUE_PARTS = $(LH_GLUE_PARTS_$(DESIGN_NAME))
export SYNTH_BLACKBOXES = $(LH_GLUE_PARTS)
export SYNTH_CANONICALIZE_TCL = $(LH_ROOT)/pnr/glue.tcl
endif

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(shell sed -n 's@^\(rtl/.*\.sv\)$$@$(LH_ROOT)/\1@p' $(LH_ROOT)/rtl/lh_psd_$(LH_VARIANT).f)
export VERILOG_FILES += $(LH_ROOT)/rtl/prim/lh_sram_1p_tiles.sv $(LH_ROOT)/rtl/prim/lh_sram_2p_tiles.sv
export VERILOG_INCLUDE_DIRS = $(LH_ROOT)/rtl/include
export VERILOG_DEFINES = -D LH_SRAM_MACROS
export SDC_FILE = $(LH_ROOT)/pnr/constraint.sdc

# SRAM MACROS
include $(LH_ROOT)/syn/sram.mk

# CORNERS
# Synthesis maps to the slow library, and every later step times the slow and fast corners.
export CORNERS = slow fast
export LIB_FILES = $(SLOW_LIB_FILES)

# FLOORPLAN
# The buffers that synthesis inserts, about half of the cells of the larger units, are removed
# at the floorplan and the design is buffered again for its placed wires. The utilization below
# still counts them.
export REMOVE_ABC_BUFFERS = 1
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40
export PDN_TCL = $(LH_ROOT)/pnr/pdn.tcl
export PRE_IO_PLACEMENT_TCL = $(LH_ROOT)/pnr/io.tcl

# The platform's 17.5 um margin left the outer supply ring 1.3 um from the die edge. A Metal3
# pin on the right edge in line with a row rail was then too close to the rail's via stack to
# the ring, and 100 such spacing violations in lh_out -R survived every routing pass.
export CORE_MARGIN = 20

# ROUTING
# The platform derates Metal2 to Metal5 by only 5%, so global routing found no overflow where
# the detailed router could not fit the wires. With the platform setting and a density of 0.60,
# lh_out -R still had 72,656 violations after two passes, most of them Metal2 shorts and
# spacing. At a 50% derating and the density and utilization above it fell to 322 in four.
export FASTROUTE_TCL =
export ROUTING_LAYER_ADJUSTMENT = 0.5

# The 350 signal pins of a ring macro are on one edge, and 208 of them are tied off. With
# the platform's 40 um halo the macro placer stacked the macros 80 um apart with that edge facing
# the next macro, so the tie cells and drivers were placed outside the closed channel. The global
# router detoured their nets (slews up to 14 ns, and a hold slack of -9 ns at a macro clock pin)
# and overflowed after hold repair. The rows are set 200 um apart, and the placement blockage is
# narrowed to 10 um so that cells can be placed next to the pins.
ifeq ($(DESIGN_NAME),lh_ring)
export MACRO_PLACE_HALO = 40 100
export MACRO_BLOCKAGE_HALO = 10
endif

# TIMING REPAIR
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2

# Repaired to 0.2 ns, the data inputs of the FIR history macro in lh_front ended at -0.107 ns
# after routing, because the macro's hold time of 0.86 ns grows with the routed input slew. A
# 0.4 ns margin everywhere made lh_out -C reach the resizer's buffer limit at 8,647 hold buffers.
ifeq ($(DESIGN_NAME),lh_front)
export HOLD_SLACK_MARGIN = 0.4
endif
export SKIP_LAST_GASP = 1

# FINISH
# Decap cells break rule M1.b of the PDK's KLayout deck, so the rows are filled with fill cells
# alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export POST_FINAL_REPORT_TCL = $(LH_ROOT)/pnr/final.tcl
