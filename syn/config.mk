# OpenROAD flow configuration for Spreadwing-BDM on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(SW_TOP)
export DESIGN_NICKNAME = $(SW_TOP)_$(BUILD)

export VERILOG_FILES = $(SW_VERILOG_FILES)
export VERILOG_DEFINES = -D SW_MACROS -D SW_NUM_CHANNELS=$(SW_CHANNELS)
export VERILOG_TOP_PARAMS = NumChannels $(SW_CHANNELS) MaxDepth $(SW_DEPTH)
export SDC_FILE = $(SW_ROOT)/syn/constraints.sdc

# A unit synthesized alone keeps its interface ports
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# Macros the RAM wrappers can choose from
SW_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x28 fakeram_32x46 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(SW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Clock tree. By default a leaf buffer serves up to four macros within 333 um, and in the ingest
# unit such a leaf reached its macros 150 ps after the registers at BC, which every register and
# port feeding a macro then had to make up in hold buffers. Clusters of at most two within 60 um
# moved the worst port-to-macro hold slack at BC before repair from -137 to -89 ps. A cluster size
# of one crashes clock_tree_synthesis.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
  -macro_clustering_max_diameter 60

# Hold is repaired on estimated parasitics, and the extraction after routing moved some short
# register-to-register paths by a few picoseconds (sw_esn0 missed hold at BC by 2 ps), so we
# repair to a 20 ps margin
export HOLD_SLACK_MARGIN = 20

# The sample ring macro (fakeram7_2048x39) is 167 um tall, more than the side of a square core
# for the ingest unit alone at 40% utilization (143 um), so that core is twice as tall as wide
ifeq ($(SW_TOP),sw_ingest)
  export CORE_ASPECT_RATIO = 2
endif

# Alone, the ingest unit brings both context ports (about 2,700 pins) and its hold buffers into the
# channels between the context macros, and at 40 or 30 % with 2 um halos global routing overflowed
# there. 25 % with 5 um halos routes globally with no overflow.
ifeq ($(SW_TOP),sw_ingest)
  export CORE_UTILIZATION = 25
  export MACRO_PLACE_HALO = 5 5
endif

# After clock tree synthesis the ingest unit has about 2,500 hold endpoints with 0 to 5 ps of
# slack. Repairing them to any margin runs into the resizer's buffer limit before the paths into
# the macros are fixed, so this layout repairs hold to zero and relies on the routed check.
ifeq ($(SW_TOP),sw_ingest)
  export HOLD_SLACK_MARGIN = 0
endif

# The RS syndrome unit alone runs into the same buffer limit on its syndrome macro's write data,
# with 2,193 hold buffers and -31 ps left at a 20 ps margin, and the acquisition step unit on its
# state macro's write data, with 4,526 buffers and -41 ps left, so both also repair hold to zero.
# The Viterbi traceback, the report formatter and the RS write-back alone reach the limit on
# paths from their input ports with 0 to 6 ps left, and repair to zero as well.
ifneq ($(filter sw_rs_syndrome sw_acq_step sw_vit_traceback sw_report_formatter sw_rs_writeback,$(SW_TOP)),)
  export HOLD_SLACK_MARGIN = 0
endif

# Acquisition's step unit alone brings 4,341 port bits to the die edge, which need a perimeter of
# about 417 um, against 355 um for a square core at 40 %. At 25 % the perimeter is about 450 um.
ifeq ($(SW_TOP),sw_acq_step)
  export CORE_UTILIZATION = 25
endif
