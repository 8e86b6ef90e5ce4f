# OpenROAD flow configuration of every unit; syn/pnr.sh sets UNIT, IST_SOURCES and IST_ROOT
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(IST_SOURCES)
export SDC_FILE = $(IST_ROOT)/syn/ist.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Slice ways on the 256x256 macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*

# Worst slack of each corner and the unrouted nets, for syn/pnr_report.py. The flow's own
# reports take the worst over both corners.
export POST_FINAL_REPORT_TCL = $(IST_ROOT)/syn/pnr/corners.tcl

# The units keep their small tables and pipeline arrays in flops by design, and only the
# slice ways are RAM macros. The PMP's copies of the cores' PMP registers infer a 6,912-bit
# memory.
export SYNTH_MEMORY_MAX_BITS = 16384

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.55

# The top gives RAS two error sources per port, one per slice and four more
ifeq ($(UNIT),ist_ras)
export VERILOG_TOP_PARAMS = NUM_ERR_SRC 28
endif

# With the IOMMU statistics the register file has 1,403 ports, seven more than the pin
# places along the edge of its die at 45% utilization
ifeq ($(UNIT),ist_regs)
export CORE_UTILIZATION = 35
endif

# Reduced sizes of the units past 40,000 cells, as in make elab
ifeq ($(UNIT),ist_core_port)
export VERILOG_TOP_PARAMS = NUM_SLICES 2 ITLB_ENTRIES 4 DTLB_ENTRIES 4 MISSQ_ENTRIES 4
endif
ifeq ($(UNIT),ist_router)
export VERILOG_TOP_PARAMS = NUM_PORTS 2 NUM_SLICES 2 GIANT_ENTRIES 4
endif
# Two walkers, because the walker with four had 40,222 cells
ifeq ($(UNIT),ist_walker)
export VERILOG_TOP_PARAMS = NUM_PORTS 2 NUM_SLICES 2 MISSQ_ENTRIES 4 NUM_WALKERS 2
endif
ifeq ($(UNIT),ist_walk_cache)
export VERILOG_TOP_PARAMS = S1_ENTRIES 4 G_ENTRIES 4 GPA_ENTRIES 4
endif
# The slice did not route within the machine's memory at its default size, on eight
# 256x256 macros, so it is laid out with 64 sets on the platform's 64x256 macros. Its
# logic is the same at either size apart from the set index width.
# At 45% utilization and a 2 um halo the router found overflow beside the macro data pins,
# so the slice keeps the platform's 10 um halo for pin escape and a lower utilization.
ifeq ($(UNIT),ist_slice)
export VERILOG_TOP_PARAMS = NUM_SETS 64
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.50
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
endif
