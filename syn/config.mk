# Keene-TLB on ASAP7 with the stock flow
KT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
KT_F ?= $(KT_ROOT)/rtl/kt.f

KT_TOP ?= kt_top

export PLATFORM = asap7
export DESIGN_NAME = $(KT_TOP)
export DESIGN_NICKNAME = $(KT_TOP)

# Source files of a file list, through its nested -f lists
kt_list_files = $(foreach list,$(shell sed -n 's/^-f //p' $(1)),$(call kt_list_files,$(KT_ROOT)/$(list))) \
  $(shell sed -n '/^[^-+/].*\.sv$$/p' $(1))

export VERILOG_FILES = $(addprefix $(KT_ROOT)/,$(call kt_list_files,$(KT_F))) $(KT_EXTRA_FILES)
export SDC_FILE = $(KT_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# Units that are laid out or budgeted alone stay modules of their own in the
# full design, even below the keep size, so that make budgets finds their
# ports by name. The slang front end names each module after its first
# instance, and Yosys stops on a name it does not find, so the list applies
# to the full design only.
ifeq ($(KT_TOP),kt_top)
  export SYNTH_KEEP_MODULES = kt_regs$$kt_top.u_regs kt_power$$kt_top.u_power \
    kt_fault$$kt_top.u_fault kt_inv$$kt_top.u_inv kt_inv_ring$$kt_top.u_ring \
    kt_ctx$$kt_top.u_ctx kt_ptw$$kt_top.u_ptw kt_l2tlb$$kt_top.u_l2tlb \
    $(foreach port,0 1 2 3,kt_utlb$$kt_top.g_port[$(port)].u_utlb)
endif

# A unit synthesized alone has interface ports, which become flat ports
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# The superpage array, the L2 metadata and the micro-TLB entry and write-data
# arrays are flops by design, because they are searched in parallel or flash
# cleared. We raise the memory limit above the largest of them (6,400 bits in
# the superpage array) so that Yosys maps them to flops rather than stopping.
# The only RAMs are the way macros instantiated through kt_ram_sp.
export SYNTH_MEMORY_MAX_BITS = 8192

# L2 way arrays
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan, for the layout run
export CORE_UTILIZATION ?= 40

# kt_ctx alone has about 13,800 interface pins, more than the edge of its
# die takes on one layer pair at two tracks a pin. Its pins use two layer
# pairs at one track, on a slightly larger die.
ifeq ($(KT_TOP),kt_ctx)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
  export CORE_UTILIZATION = 30
endif
export MACRO_PLACE_HALO = 2 2

# The resets are buffered from placement on, so a layout times them
export KT_TIME_RESET = 1

# Setup and hold at each corner, after the flow's own final report
export POST_FINAL_REPORT_TCL = $(KT_ROOT)/syn/pnr_corners.tcl
